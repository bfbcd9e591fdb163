// Simulation of the small limiter instance with the window check bound in.
module tb_lrp_safety;

  localparam int unsigned WindowCycles = 8;
  localparam int unsigned RingDepth = 4;
  localparam int unsigned TimeBits = 7;
  localparam int unsigned CapBits = 3;
  localparam int unsigned Cycles = 200000;

  logic                      clk;
  logic                      rst_n;
  logic        [CapBits-1:0] cap;
  logic                      request;
  logic                      permit;
  logic                      fire;
  int unsigned               fires;
  int unsigned               refusals;
  int unsigned               resets;

  assign fire = request && permit;

  lrp_safety #(
      .WindowCycles(WindowCycles),
      .RingDepth   (RingDepth),
      .TimeBits    (TimeBits),
      .CapBits     (CapBits)
  ) u_dut (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .cap_i   (cap),
      .fire_i  (fire),
      .permit_o(permit)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Requests in bursts, caps that change now and then, resets at random
  initial begin
    fires = 0;
    refusals = 0;
    resets = 0;
    rst_n = 1'b0;
    cap = CapBits'(RingDepth);
    request = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    for (int i = 0; i < Cycles; i++) begin
      @(posedge clk);
      if (fire) fires++;
      if (request && !permit && rst_n) refusals++;
      #1;
      request = ($urandom % 4) != 0;
      if ($urandom % 500 == 0) cap = CapBits'($urandom);
      if ($urandom % 3000 == 0) begin
        rst_n = 1'b0;
        resets++;
      end else begin
        rst_n = 1'b1;
      end
    end
    if (fires < Cycles / 20 || refusals == 0 || resets == 0) begin
      $error("stimulus too weak: %0d fires, %0d refusals, %0d resets", fires, refusals, resets);
      $display("FAIL tb_lrp_safety stimulus");
    end else begin
      $display("PASS tb_lrp_safety %0d fires, %0d refusals, %0d resets", fires, refusals, resets);
    end
    $finish;
  end

endmodule
