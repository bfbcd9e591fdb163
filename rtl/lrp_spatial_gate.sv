// Bright-neighbour gate level of one channel from its own ambient level.
module lrp_spatial_gate
  import lrp_pkg::*;
#(
    parameter int unsigned Slots = RingSlots,
    localparam int unsigned SlotWidth = $clog2(Slots),
    localparam int unsigned RadicandWidth = AmbientWidth + AmbientFracBits,
    localparam int unsigned RootWidth = RadicandWidth / 2,
    localparam int unsigned LevelWidth = GateFactorWidth + RootWidth - 12
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           start_i,
    input  ambient_t                       ambient_i,
    input  logic     [GateFactorWidth-1:0] gain_i,
    input  logic     [      SlotWidth-1:0] slot_i,
    output logic                           busy_o,
    output logic                           done_o,
    output logic     [      SlotWidth-1:0] slot_o,
    output logic     [     LevelWidth-1:0] level_o
);
  `include "lrp_assert.svh"

  localparam int unsigned LevelShift = 12;  // UQ4.4 times UQ.16 down to 8 fraction bits
  localparam int unsigned LowWidth = 13;
  localparam int unsigned HighWidth = RootWidth - LowWidth;
  localparam int unsigned ProductWidth = GateFactorWidth + LowWidth;
  localparam int unsigned SumWidth = GateFactorWidth + RootWidth;
  localparam ambient_t AmbientFloor = ambient_t'(1) << AmbientFracBits;

  // SQUARE ROOT
  // The floor of one count per bin keeps s at least 1 with 16 fraction bits.
  logic [RadicandWidth-1:0] radicand;
  logic root_busy;
  logic root_done;
  logic [RootWidth-1:0] root;

  assign radicand = {(ambient_i < AmbientFloor) ? AmbientFloor : ambient_i, AmbientFracBits'(0)};

  lrp_isqrt #(
      .RadicandWidth(RadicandWidth)
  ) u_isqrt (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (start_i && !busy_o),
      .radicand_i(radicand),
      .busy_o    (root_busy),
      .done_o    (root_done),
      .root_o    (root)
  );

  // GATE PRODUCT
  logic                       started_q;
  logic                       product_valid_q;
  logic                       done_q;
  logic [GateFactorWidth-1:0] gain_q;
  logic [      SlotWidth-1:0] slot_q;
  logic [   ProductWidth-1:0] low_q;
  logic [   ProductWidth-1:0] high_q;
  logic [     LevelWidth-1:0] level_q;
  logic [       SumWidth-1:0] sum;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q       <= 1'b0;
      product_valid_q <= 1'b0;
      done_q          <= 1'b0;
    end else begin
      if (start_i && !busy_o) begin
        started_q <= 1'b1;
      end else if (done_q) begin
        started_q <= 1'b0;
      end
      product_valid_q <= root_done;
      done_q          <= product_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i && !busy_o) begin
      gain_q <= gain_i;
      slot_q <= slot_i;
    end
    if (root_done) begin
      low_q  <= ProductWidth'(gain_q) * ProductWidth'(root[LowWidth-1:0]);
      high_q <= ProductWidth'(gain_q) * ProductWidth'(root[RootWidth-1:LowWidth]);
    end
    if (product_valid_q) begin
      level_q <= LevelWidth'(sum >> LevelShift);
    end
  end

  assign sum     = (SumWidth'(high_q) << LowWidth) + SumWidth'(low_q);
  assign busy_o  = started_q;
  assign done_o  = done_q;
  assign slot_o  = slot_q;
  assign level_o = level_q;

  // ASSERTIONS
  `LRP_ASSERT_INIT(HighHalfFits, HighWidth + GateFactorWidth <= ProductWidth)
  `LRP_ASSERT(RootOnlyWhenStarted, root_busy |-> started_q, clk_i, rst_ni)
  `LRP_ASSERT(DoneEndsBusy, done_q |-> started_q, clk_i, rst_ni)

endmodule
