// Small limiter instance with free requests, caps and resets for the window proof.
module lrp_safety_formal #(
    parameter int unsigned WindowCycles = 8,
    parameter int unsigned RingDepth = 4,
    parameter int unsigned TimeBits = 7,
    parameter int unsigned CapBits = 3,
    parameter bit RegisteredFire = 1'b0  // fire as the sequencer does, from permit_next_o
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic [CapBits-1:0] cap_i,
    input logic               request_i
);
  logic permit;
  logic permit_next;
  logic fire;
  logic fire_q;
  logic started_q = 1'b0;

  // Every trace begins in reset. Later resets are free.
  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // A free request is either granted by permit_o in its cycle, or registered with permit_next_o
  // into a trigger flop as in the sequencer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fire_q <= 1'b0;
    end else begin
      fire_q <= request_i && permit_next;
    end
  end

  assign fire = RegisteredFire ? fire_q : request_i && permit;

  lrp_safety #(
      .WindowCycles(WindowCycles),
      .RingDepth   (RingDepth),
      .TimeBits    (TimeBits),
      .CapBits     (CapBits)
  ) u_safety (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cap_i        (cap_i),
      .fire_i       (fire),
      .permit_o     (permit),
      .permit_next_o(permit_next)
  );

  lrp_safety_check #(
      .WindowCycles(WindowCycles),
      .RingDepth   (RingDepth),
      .CapBits     (CapBits)
  ) u_check (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .cap_i (cap_i),
      .fire_i(fire)
  );

endmodule
