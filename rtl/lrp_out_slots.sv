// Slot generator of the point-stream table.
module lrp_out_slots
  import lrp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // ITEMS
    input  logic                           cmd_valid_i,
    output logic                           cmd_ready_o,
    input  item_e                          cmd_kind_i,
    input  buffer_t                        cmd_buffer_i,
    input  channel_t                       cmd_channel_i,
    input  echo_t                          cmd_echo_i,
    input  logic     [StreamDataWidth-1:0] cmd_record_i,

    // SLOTS
    output logic                          start_o,
    output logic                          elem_valid_o,
    input  logic                          elem_ready_i,
    output logic    [StreamDataWidth-1:0] elem_data_o,
    output buffer_t                       elem_buffer_o,
    output logic                          elem_last_o
);
  `include "lrp_assert.svh"

  localparam int unsigned NumSlots = NumChannels * NumEchoes;
  localparam int unsigned SlotWidth = $clog2(NumSlots) + 1;

  logic active_q;
  logic open_q;
  logic [SlotWidth-1:0] slot_q;
  logic [SlotWidth-1:0] end_q;
  logic has_record_q;
  logic frame_end_q;
  logic [StreamDataWidth-1:0] record_q;
  buffer_t buffer_q;

  logic cmd_fire;
  logic emit;
  logic finishing;
  logic [SlotWidth-1:0] cmd_end;

  // Slots up to the item's own are filled with all ones, so channels and echoes that send
  // nothing still leave their slots marked empty.
  always_comb begin
    unique case (cmd_kind_i)
      ItemEcho: cmd_end = {1'b0, cmd_channel_i, cmd_echo_i} + 1'b1;
      ItemChannelEnd: cmd_end = SlotWidth'({cmd_channel_i, 2'b00}) + SlotWidth'(NumEchoes);
      default: cmd_end = SlotWidth'(NumSlots);
    endcase
  end

  assign emit = active_q && (slot_q < end_q) && elem_ready_i;
  assign finishing = active_q && ((slot_q >= end_q) || (emit && (slot_q + 1'b1 == end_q)));
  assign cmd_ready_o = !active_q || finishing;
  assign cmd_fire = cmd_valid_i && cmd_ready_o;
  assign start_o = cmd_fire && !(open_q && !(finishing && frame_end_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= 1'b0;
      open_q       <= 1'b0;
      slot_q       <= '0;
      end_q        <= '0;
      has_record_q <= 1'b0;
      frame_end_q  <= 1'b0;
      buffer_q     <= '0;
    end else begin
      if (finishing && frame_end_q) begin
        slot_q <= '0;
        open_q <= 1'b0;
      end else if (emit) begin
        slot_q <= slot_q + 1'b1;
      end
      if (cmd_fire) begin
        active_q     <= 1'b1;
        open_q       <= 1'b1;
        end_q        <= cmd_end;
        has_record_q <= (cmd_kind_i == ItemEcho);
        frame_end_q  <= (cmd_kind_i == ItemFrameEnd);
        buffer_q     <= cmd_buffer_i;
      end else if (finishing) begin
        active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_fire) begin
      record_q <= cmd_record_i;
    end
  end

  assign elem_valid_o  = active_q && (slot_q < end_q);
  assign elem_data_o   = (has_record_q && slot_q + 1'b1 == end_q) ? record_q : '1;
  assign elem_buffer_o = buffer_q;
  assign elem_last_o   = (slot_q == SlotWidth'(NumSlots - 1));

  // ASSERTIONS
  logic [SlotWidth-1:0] slot_next;
  assign slot_next = emit ? slot_q + 1'b1 : slot_q;

  `LRP_ASSERT(
      ItemsInSlotOrder,
      cmd_fire && open_q && !(finishing && frame_end_q) |-> (cmd_kind_i == ItemEcho) ? (cmd_end > slot_next) : (cmd_end >= slot_next),
      clk_i, rst_ni)
  `LRP_ASSERT(OneFrameAtATime,
              cmd_fire && open_q && !(finishing && frame_end_q) |-> cmd_buffer_i == buffer_q,
              clk_i, rst_ni)
  `LRP_ASSERT(SlotStable, elem_valid_o && !elem_ready_i |=> elem_valid_o && $stable(elem_data_o),
              clk_i, rst_ni)

endmodule
