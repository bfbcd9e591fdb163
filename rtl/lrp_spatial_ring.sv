// Ring of channel slots, one RAM each, read at one group by the neighbour positions.
module lrp_spatial_ring
  import lrp_pkg::*;
#(
    parameter int unsigned Slots = RingSlots,
    parameter int unsigned Groups = GroupsPerChannel,
    localparam int unsigned SlotWidth = $clog2(Slots),
    localparam int unsigned GroupAddrWidth = $clog2(Groups),
    localparam int unsigned NumNeighbours = 8,
    localparam int unsigned NumTaps = NumNeighbours + 1,  // positions, then the centre
    localparam int unsigned Newest = NumNeighbours - 1  // SE comes from the input
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          advance_i,
    input  logic                                          write_enable_i,
    input  logic   [     SlotWidth-1:0]                   write_slot_i,
    input  logic   [GroupAddrWidth-1:0]                   write_group_i,
    input  value_t [  BinsPerGroup-1:0]                   write_values_i,
    input  logic                                          read_enable_i,
    input  logic   [GroupAddrWidth-1:0]                   read_group_i,
    input  logic   [       NumTaps-1:0][   SlotWidth-1:0] read_slots_i,
    output value_t [       NumTaps-1:0][BinsPerGroup-1:0] taps_o
);
  `include "lrp_assert.svh"

  localparam int unsigned WordWidth = BinsPerGroup * ValueWidth;

  typedef value_t [BinsPerGroup-1:0] word_t;

  // READ SELECTS
  // A slot is read when a ring position or the centre names it. The newest position takes the
  // input word, which is being written, so its slot is never read.
  logic [Slots-1:0] slot_read;
  logic [NumTaps-1:0][SlotWidth-1:0] read_slots_1_q;
  word_t newest_1_q;
  word_t [Slots-1:0] slot_words;

  always_comb begin
    slot_read = '0;
    for (int tap = 0; tap < NumTaps; tap++) begin
      if (tap != Newest) begin
        for (int slot = 0; slot < Slots; slot++) begin
          if (read_slots_i[tap] == SlotWidth'(slot)) begin
            slot_read[slot] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      read_slots_1_q <= read_slots_i;
      newest_1_q     <= write_values_i;
    end
  end

  // SLOT RAMS
  for (genvar slot = 0; slot < Slots; slot++) begin : g_slot
    lrp_ram_1r1w #(
        .Depth(Groups),
        .Width(WordWidth)
    ) u_ram (
        .clk_i         (clk_i),
        .read_enable_i (read_enable_i && slot_read[slot]),
        .read_addr_i   (read_group_i),
        .read_data_o   (slot_words[slot]),
        .write_enable_i(write_enable_i && write_slot_i == SlotWidth'(slot)),
        .write_addr_i  (write_group_i),
        .write_data_i  (write_values_i)
    );
  end

  // TAP MULTIPLEXERS
  word_t [NumTaps-1:0] taps;
  word_t [NumTaps-1:0] taps_2_q;

  always_comb begin
    for (int tap = 0; tap < NumTaps; tap++) begin
      taps[tap] = '0;
      if (tap == Newest) begin
        taps[tap] = newest_1_q;
      end else begin
        for (int slot = 0; slot < Slots; slot++) begin
          if (read_slots_1_q[tap] == SlotWidth'(slot)) begin
            taps[tap] = slot_words[slot];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      taps_2_q <= taps;
    end
  end

  assign taps_o = taps_2_q;

  // ASSERTIONS
  `LRP_ASSERT_INIT(GroupsPowerOfTwo, (1 << GroupAddrWidth) == Groups)
  logic write_slot_read;

  always_comb begin
    write_slot_read = 1'b0;
    for (int slot = 0; slot < Slots; slot++) begin
      if (write_slot_i == SlotWidth'(slot) && slot_read[slot]) begin
        write_slot_read = 1'b1;
      end
    end
  end

  `LRP_ASSERT(WriteSlotNotRead, write_enable_i && read_enable_i |-> !write_slot_read, clk_i, rst_ni)
  `LRP_ASSERT(WriteSlotInRing, write_enable_i |-> write_slot_i < SlotWidth'(Slots), clk_i, rst_ni)

endmodule
