// Sliding-window count of limiter fires against the cap in force.
module lrp_safety_check #(
    parameter int unsigned WindowCycles = 8,
    parameter int unsigned RingDepth = 4,
    parameter int unsigned CapBits = 3
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic [CapBits-1:0] cap_i,
    input logic               fire_i
);
  localparam int unsigned CountBits = $clog2(WindowCycles + 1);
  localparam int unsigned CapLatency = 3;

  typedef logic [CountBits-1:0] window_count_t;

  // The history is never reset, so a window that spans a reset of the limiter is counted too.
  logic [WindowCycles-2:0] history_q = '0;  // fires of the previous cycles, newest in bit 0
  logic [CapLatency-1:0][CapBits-1:0] cap_q;
  window_count_t window_count;
  window_count_t allowed;

  always_ff @(posedge clk_i) begin
    history_q <= {history_q[WindowCycles-3:0], fire_i};
    cap_q     <= {cap_q[CapLatency-2:0], cap_i};
  end

  // WINDOW COUNT
  always_comb begin
    window_count = window_count_t'(fire_i);
    for (int i = 0; i < WindowCycles - 1; i++) begin
      window_count += window_count_t'(history_q[i]);
    end
  end

  // A new cap applies to triggers from the third cycle after it reaches the limiter
  assign allowed = (cap_q[CapLatency-1] > CapBits'(RingDepth)) ? window_count_t'(RingDepth) :
      window_count_t'(cap_q[CapLatency-1]);

  // PROPERTY
`ifdef FORMAL
  always_comb begin
    if (fire_i) begin
      assert (window_count <= allowed);
    end
  end
`else
  WindowWithinCap :
  assert property (@(posedge clk_i) fire_i |-> window_count <= allowed)
  else
    $error(
        "[%m] %0d fires in a window of %0d cycles, cap %0d", window_count, WindowCycles, allowed
    );
`endif

endmodule
