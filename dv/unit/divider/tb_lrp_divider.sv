// Testbench of the divider at small exhaustive and full random widths.
module tb_lrp_divider;
  import tb_lrp_pkg::*;

  localparam int unsigned WatchdogCycles = 2_000_000;
  localparam int unsigned NumHarnesses = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.5 clk = ~clk;

  logic [NumHarnesses-1:0] finished;

  // Divisor narrower, then wider, than the dividend, both exhaustive.
  divider_harness #(
      .DividendWidth(8),
      .DivisorWidth (5),
      .Exhaustive   (1'b1),
      .RandomCount  (0),
      .Seed         (64'h9E37_79B9_7F4A_7C15)
  ) u_narrow (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .finished_o(finished[0])
  );

  divider_harness #(
      .DividendWidth(6),
      .DivisorWidth (9),
      .Exhaustive   (1'b1),
      .RandomCount  (0),
      .Seed         (64'hD1B5_4A32_D192_ED03)
  ) u_wide (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .finished_o(finished[1])
  );

  // A wide dividend over a 16-bit divisor
  divider_harness #(
      .DividendWidth(44),
      .DivisorWidth (16),
      .Exhaustive   (1'b0),
      .RandomCount  (20000),
      .Seed         (64'h2545_F491_4F6C_DD1D)
  ) u_full (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .finished_o(finished[2])
  );

  // The widths of the intensity ratio in ranging
  divider_harness #(
      .DividendWidth(48),
      .DivisorWidth (16),
      .Exhaustive   (1'b0),
      .RandomCount  (20000),
      .Seed         (64'h6A09_E667_F3BC_C908)
  ) u_ratio (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .finished_o(finished[3])
  );

  // A reset in the middle of a division must leave the divider idle.
  logic               mid_start;
  logic               mid_busy;
  logic               mid_done;
  logic        [15:0] mid_quotient;
  logic        [ 7:0] mid_remainder;
  logic               mid_rst_n = 1'b0;
  int unsigned        cuts_done = 0;

  lrp_divider #(
      .DividendWidth(16),
      .DivisorWidth (8)
  ) u_reset_dut (
      .clk_i      (clk),
      .rst_ni     (mid_rst_n),
      .start_i    (mid_start),
      .dividend_i (16'd50000),
      .divisor_i  (8'd7),
      .busy_o     (mid_busy),
      .done_o     (mid_done),
      .quotient_o (mid_quotient),
      .remainder_o(mid_remainder)
  );

  initial begin
    mid_start = 1'b0;
    repeat (3) @(posedge clk);
    mid_rst_n <= 1'b1;
    @(posedge clk);
    for (int cut = 1; cut <= 18; cut++) begin
      mid_start <= 1'b1;
      @(posedge clk);
      mid_start <= 1'b0;
      repeat (cut) @(posedge clk);
      mid_rst_n <= 1'b0;
      @(posedge clk);
      check(!mid_busy && !mid_done, $sformatf("divider not idle in reset after %0d cycles", cut));
      mid_rst_n <= 1'b1;
      @(posedge clk);
      mid_start <= 1'b1;
      @(posedge clk);
      mid_start <= 1'b0;
      @(posedge mid_done);
      #0.1;
      check(mid_quotient == 16'd7142 && mid_remainder == 8'd6, $sformatf(
            "division after reset gave q %0d r %0d", mid_quotient, mid_remainder));
      cuts_done++;
      @(posedge clk);
    end
  end

  initial begin
    start_checks("tb_lrp_divider");
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    fork
      begin
        wait (&finished);
        @(posedge clk);
      end
      begin
        repeat (WatchdogCycles) @(posedge clk);
        $fatal(1, "FAIL tb_lrp_divider watchdog after %0d cycles", WatchdogCycles);
      end
    join_any
    disable fork;
    if (cuts_done != 18) begin
      report_error($sformatf("%0d of 18 resets in a division done", cuts_done));
    end
    finish_checks();
  end

endmodule
