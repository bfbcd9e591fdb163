// Drives one divider instance and checks every result against integer division.
module divider_harness #(
    parameter int unsigned DividendWidth = 8,
    parameter int unsigned DivisorWidth = 5,
    parameter bit Exhaustive = 1'b1,
    parameter int unsigned RandomCount = 0,
    parameter longint unsigned Seed = 64'h1
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic finished_o
);
  import tb_lrp_pkg::*;

  logic                     start;
  logic [DividendWidth-1:0] dividend;
  logic [ DivisorWidth-1:0] divisor;
  logic                     busy;
  logic                     done;
  logic [DividendWidth-1:0] quotient;
  logic [ DivisorWidth-1:0] remainder;

  lrp_divider #(
      .DividendWidth(DividendWidth),
      .DivisorWidth (DivisorWidth)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (start),
      .dividend_i (dividend),
      .divisor_i  (divisor),
      .busy_o     (busy),
      .done_o     (done),
      .quotient_o (quotient),
      .remainder_o(remainder)
  );

  // STIMULUS GENERATOR
  xorshift source = new(Seed);

  // REFERENCE
  function automatic void expected(input longint unsigned a, input longint unsigned b,
                                   output longint unsigned q, output longint unsigned r);
    if (b == 0) begin
      q = (64'd1 << DividendWidth) - 1;
      r = a & ((64'd1 << DivisorWidth) - 1);
    end else begin
      q = a / b;
      r = a % b;
    end
  endfunction

  bit finished = 1'b0;
  assign finished_o = finished;

  // One division: start, wait for done, compare, and hold the result for a random time. Inputs
  // change at falling edges, so the checks never race the divider's registers.
  task automatic divide(input longint unsigned a, input longint unsigned b, input bit back_to_back);
    longint unsigned q;
    longint unsigned r;
    int latency;
    dividend = DividendWidth'(a);
    divisor  = DivisorWidth'(b);
    start    = 1'b1;
    @(negedge clk_i);
    start    = 1'b0;
    dividend = DividendWidth'(source.next());
    divisor  = DivisorWidth'(source.next());
    latency = 1;  // cycles after the start cycle
    while (!done) begin
      if (!busy) begin
        report_error($sformatf("busy low before done (%0d / %0d)", a, b));
      end
      latency++;
      @(negedge clk_i);
    end
    expected(a, b, q, r);
    checks++;
    if (quotient !== DividendWidth'(q) || remainder !== DivisorWidth'(r)
        || latency != DividendWidth + 1 || busy) begin
      report_error($sformatf(
                   "%0d / %0d gave q %0d r %0d after %0d cycles, expected q %0d r %0d after %0d",
                   a,
                   b,
                   quotient,
                   remainder,
                   latency,
                   q,
                   r,
                   DividendWidth + 1
                   ));
    end
    // Results hold until the next start.
    if (!back_to_back) begin
      repeat (int'(source.next() % 3)) begin
        @(negedge clk_i);
        check(!done && quotient === DividendWidth'(q) && remainder === DivisorWidth'(r), $sformatf(
              "result of %0d / %0d not held", a, b));
      end
    end
  endtask

  initial begin
    start    = 1'b0;
    dividend = '0;
    divisor  = '0;
    @(posedge rst_ni);
    @(negedge clk_i);
    if (Exhaustive) begin
      for (longint unsigned a = 0; a < (64'd1 << DividendWidth); a++) begin
        for (longint unsigned b = 0; b < (64'd1 << DivisorWidth); b++) begin
          divide(a, b, source.next() % 2 == 0);
        end
      end
    end
    // corners
    divide((64'd1 << DividendWidth) - 1, 1, 1'b0);
    divide((64'd1 << DividendWidth) - 1, (64'd1 << DivisorWidth) - 1, 1'b0);
    divide((64'd1 << DividendWidth) - 1, 0, 1'b0);
    divide(0, (64'd1 << DivisorWidth) - 1, 1'b0);
    for (int n = 0; n < RandomCount; n++) begin
      longint unsigned a;
      longint unsigned b;
      a = source.next() >> (source.next() % 64'(DividendWidth));
      b = source.next() >> (source.next() % 64);
      divide(a & ((64'd1 << DividendWidth) - 1), b & ((64'd1 << DivisorWidth) - 1),
             source.next() % 2 == 0);
    end
    finished = 1'b1;
  end

endmodule
