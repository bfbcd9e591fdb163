// Beat packer of one DMA stream.
module lrp_out_pack
  import lrp_pkg::*;
#(
    parameter int unsigned ElemWidth = 16,
    parameter int unsigned LaneBits = 3,
    parameter int unsigned InElems = 4,
    parameter int unsigned Capacity = 16,
    localparam int unsigned Lanes = 1 << LaneBits,
    localparam int unsigned LineWidth = AxiAddrWidth - 4,
    localparam int unsigned ElemBytes = ElemWidth / 8
) (
    input logic clk_i,
    input logic rst_ni,

    // ELEMENTS
    input  logic                                 in_valid_i,
    output logic                                 in_ready_o,
    input  logic    [InElems-1:0][ElemWidth-1:0] in_data_i,
    input  buffer_t                              in_buffer_i,
    input  logic                                 in_last_i,

    // ITERATIONS
    input  logic                 iter_valid_i,
    output logic                 iter_ready_o,
    input  logic [LineWidth-1:0] iter_line_i,
    input  logic [ LaneBits-1:0] iter_lane_i,
    input  logic [   LaneBits:0] iter_count_i,
    input  logic                 iter_pass_end_i,
    input  logic                 iter_short_i,

    // BEATS
    output logic                       out_valid_o,
    input  logic                       out_ready_i,
    output logic    [   LineWidth-1:0] out_line_o,
    output logic    [AxiDataWidth-1:0] out_data_o,
    output logic    [AxiStrbWidth-1:0] out_strb_o,
    output buffer_t                    out_buffer_o,
    output logic                       out_pass_end_o
);
  `include "lrp_assert.svh"

  localparam int unsigned LevelWidth = $clog2(Capacity + 1);

  logic [Capacity-1:0][ElemWidth-1:0] elem_q;
  logic [Capacity-1:0] last_q;
  buffer_t [Capacity-1:0] tag_q;
  logic [LevelWidth-1:0] count_q;
  logic discard_q;

  logic push;
  logic out_free;
  logic emit;
  logic [LevelWidth-1:0] discard_count;
  logic discard_end;
  logic [LevelWidth-1:0] remove;
  logic [LevelWidth-1:0] kept;

  logic out_valid_q;
  logic [LineWidth-1:0] out_line_q;
  logic [AxiDataWidth-1:0] out_data_q;
  logic [AxiStrbWidth-1:0] out_strb_q;
  buffer_t out_buffer_q;
  logic out_pass_end_q;

  // HANDSHAKES
  assign in_ready_o = (count_q <= LevelWidth'(Capacity - InElems));
  assign push = in_valid_i && in_ready_o;
  assign out_free = !out_valid_q || out_ready_i;
  assign emit = !discard_q && iter_valid_i && (count_q >= LevelWidth'(iter_count_i)) && out_free;
  assign iter_ready_o = emit;

  // DISCARD
  // After a pass that ended before its frame, the frame's remaining elements are dropped up to
  // and including the one marked last.
  always_comb begin
    discard_count = '0;
    discard_end   = 1'b0;
    for (int i = 0; i < Lanes; i++) begin
      if (!discard_end && LevelWidth'(i) < count_q) begin
        discard_count = LevelWidth'(i + 1);
        discard_end   = last_q[i];
      end
    end
  end

  always_comb begin
    if (emit) begin
      remove = LevelWidth'(iter_count_i);
    end else if (discard_q) begin
      remove = discard_count;
    end else begin
      remove = '0;
    end
    kept = count_q - remove;
  end

  // ELEMENT STORE
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Capacity; i++) begin
      int source;
      int slot;
      source = i + int'(remove);
      slot   = i - int'(kept);
      if (source < int'(count_q)) begin
        elem_q[i] <= elem_q[source];
        last_q[i] <= last_q[source];
        tag_q[i]  <= tag_q[source];
      end else if (push && slot >= 0 && slot < InElems) begin
        elem_q[i] <= in_data_i[slot];
        last_q[i] <= in_last_i && (slot == InElems - 1);
        tag_q[i]  <= in_buffer_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q   <= '0;
      discard_q <= 1'b0;
    end else begin
      count_q <= kept + (push ? LevelWidth'(InElems) : '0);
      if (emit && iter_pass_end_i && iter_short_i) begin
        discard_q <= 1'b1;
      end else if (discard_q && discard_end) begin
        discard_q <= 1'b0;
      end
    end
  end

  // BEAT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q <= emit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit) begin
      out_line_q     <= iter_line_i;
      out_buffer_q   <= tag_q[0];
      out_pass_end_q <= iter_pass_end_i;
      for (int j = 0; j < Lanes; j++) begin
        int position;
        position = j - int'(iter_lane_i);
        if (position >= 0 && position < int'(iter_count_i)) begin
          out_data_q[j*ElemWidth+:ElemWidth] <= elem_q[position];
          out_strb_q[j*ElemBytes+:ElemBytes] <= '1;
        end else begin
          out_data_q[j*ElemWidth+:ElemWidth] <= '0;
          out_strb_q[j*ElemBytes+:ElemBytes] <= '0;
        end
      end
    end
  end

  assign out_valid_o    = out_valid_q;
  assign out_line_o     = out_line_q;
  assign out_data_o     = out_data_q;
  assign out_strb_o     = out_strb_q;
  assign out_buffer_o   = out_buffer_q;
  assign out_pass_end_o = out_pass_end_q;

  // ASSERTIONS
  logic consumed_last;
  always_comb begin
    consumed_last = 1'b0;
    for (int i = 0; i < Lanes; i++) begin
      if (32'(i) < 32'(iter_count_i) && last_q[i]) begin
        consumed_last = 1'b1;
      end
    end
  end

  `LRP_ASSERT(LastOnlyAtPassEnd, emit && consumed_last |-> iter_pass_end_i && !iter_short_i, clk_i,
              rst_ni)
  `LRP_ASSERT(PassEndTakesLast,
              emit && iter_pass_end_i && !iter_short_i |-> last_q[iter_count_i-1], clk_i, rst_ni)
  `LRP_ASSERT(BeatStable, out_valid_q && !out_ready_i |=> out_valid_q && $stable(out_line_q),
              clk_i, rst_ni)
  `LRP_ASSERT(CountInRange, count_q <= LevelWidth'(Capacity), clk_i, rst_ni)
  `LRP_ASSERT_INIT(LineHoldsLanes, Lanes * ElemWidth == AxiDataWidth)

endmodule
