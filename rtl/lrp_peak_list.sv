// Sorted list of a channel's four strongest candidates, with a held copy for the threshold.
module lrp_peak_list
  import lrp_pkg::*;
#(
    localparam int unsigned NumCandidates  = 2,
    localparam int unsigned NeighbourCount = $size(neighbourhood_t)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic advance_i,

    // CANDIDATES OF ONE GROUP
    input logic                                                   group_valid_i,
    input logic                                                   channel_end_i,
    input buffer_t                                                buffer_i,
    input channel_t                                               channel_i,
    input logic                                                   windowed_i,
    input logic           [NumCandidates-1:0]                     candidate_valid_i,
    input bin_t           [NumCandidates-1:0]                     candidate_bin_i,
    input neighbourhood_t [NumCandidates-1:0]                     candidate_values_i,
    input logic           [NumCandidates-1:0][NeighbourCount-1:0] candidate_outside_i,

    // HELD LIST
    output logic                                               held_valid_o,
    output buffer_t                                            held_buffer_o,
    output channel_t                                           held_channel_o,
    output logic                                               held_windowed_o,
    output logic           [NumEchoes-1:0]                     held_entry_valid_o,
    output bin_t           [NumEchoes-1:0]                     held_bin_o,
    output neighbourhood_t [NumEchoes-1:0]                     held_values_o,
    output logic           [NumEchoes-1:0][NeighbourCount-1:0] held_outside_o,
    input  logic                                               release_i
);
  `include "lrp_assert.svh"

  localparam int unsigned NumItems = NumEchoes + NumCandidates;
  localparam int unsigned RankWidth = $clog2(NumItems);
  localparam int unsigned PeakIndex = NeighbourCount / 2;

  // FILLING LIST
  logic           [NumEchoes-1:0]                     entry_valid_q;
  bin_t           [NumEchoes-1:0]                     entry_bin_q;
  neighbourhood_t [NumEchoes-1:0]                     entry_values_q;
  logic           [NumEchoes-1:0][NeighbourCount-1:0] entry_outside_q;

  // SPLIT COMPARE
  // The merge is a one-cycle loop, so each 40-bit compare is written as four 10-bit parts that
  // resolve side by side. Synthesis otherwise builds one ripple chain of 40 bits inside the loop.
  localparam int unsigned NumParts = 4;
  localparam int unsigned PartBits = FilteredWidth / NumParts;

  function automatic logic value_above(filtered_t value, filtered_t other, logic or_equal);
    logic [NumParts-1:0] part_above;
    logic [NumParts-1:0] part_equal;
    logic                above;
    for (int part = 0; part < NumParts; part++) begin
      part_above[part] = value[part*PartBits+:PartBits] > other[part*PartBits+:PartBits];
      part_equal[part] = value[part*PartBits+:PartBits] == other[part*PartBits+:PartBits];
    end
    // The top part carries the sign
    part_above[NumParts-1] = $signed(value[FilteredWidth-1-:PartBits]) >
        $signed(other[FilteredWidth-1-:PartBits]);
    above = or_equal;
    for (int part = 0; part < NumParts; part++) begin
      above = part_above[part] || (part_equal[part] && above);
    end
    return above;
  endfunction

  // MERGE
  // Candidates arrive in ascending bin order, so a new candidate ties in favour of every listed
  // entry, and the first of a pair ties in favour of the second.
  logic           [     NumItems-1:0]                     item_valid;
  bin_t           [     NumItems-1:0]                     item_bin;
  neighbourhood_t [     NumItems-1:0]                     item_values;
  logic           [     NumItems-1:0][NeighbourCount-1:0] item_outside;
  logic           [     NumItems-1:0][     RankWidth-1:0] item_rank;
  logic           [NumCandidates-1:0][     NumEchoes-1:0] beats_entry;
  logic                                                   first_beats_second;

  logic           [    NumEchoes-1:0]                     merged_valid;
  bin_t           [    NumEchoes-1:0]                     merged_bin;
  neighbourhood_t [    NumEchoes-1:0]                     merged_values;
  logic           [    NumEchoes-1:0][NeighbourCount-1:0] merged_outside;

  always_comb begin
    for (int e = 0; e < NumEchoes; e++) begin
      item_valid[e]   = entry_valid_q[e];
      item_bin[e]     = entry_bin_q[e];
      item_values[e]  = entry_values_q[e];
      item_outside[e] = entry_outside_q[e];
    end
    for (int c = 0; c < NumCandidates; c++) begin
      item_valid[NumEchoes+c]   = candidate_valid_i[c];
      item_bin[NumEchoes+c]     = candidate_bin_i[c];
      item_values[NumEchoes+c]  = candidate_values_i[c];
      item_outside[NumEchoes+c] = candidate_outside_i[c];
    end

    for (int c = 0; c < NumCandidates; c++) begin
      for (int e = 0; e < NumEchoes; e++) begin
        beats_entry[c][e] = candidate_valid_i[c] &&
            (!entry_valid_q[e] ||
             value_above(candidate_values_i[c][PeakIndex], entry_values_q[e][PeakIndex], 1'b0));
      end
    end
    first_beats_second = candidate_valid_i[0] &&
        (!candidate_valid_i[1] ||
         value_above(candidate_values_i[0][PeakIndex], candidate_values_i[1][PeakIndex], 1'b1));

    // Listed entries keep their order, so each one's new rank is its slot plus the candidates
    // above it. A candidate's rank counts the listed entries and the other candidate above it.
    for (int e = 0; e < NumEchoes; e++) begin
      item_rank[e] = RankWidth'(e) + RankWidth'(beats_entry[0][e]) + RankWidth'(beats_entry[1][e]);
    end
    item_rank[NumEchoes]   = RankWidth'(!first_beats_second && candidate_valid_i[1]);
    item_rank[NumEchoes+1] = RankWidth'(first_beats_second);
    for (int e = 0; e < NumEchoes; e++) begin
      item_rank[NumEchoes] = item_rank[NumEchoes]
          + RankWidth'(entry_valid_q[e] && !beats_entry[0][e]);
      item_rank[NumEchoes+1] = item_rank[NumEchoes+1]
          + RankWidth'(entry_valid_q[e] && !beats_entry[1][e]);
    end

    for (int s = 0; s < NumEchoes; s++) begin
      merged_valid[s]   = 1'b0;
      merged_bin[s]     = '0;
      merged_values[s]  = '0;
      merged_outside[s] = '0;
      for (int n = 0; n < NumItems; n++) begin
        if (item_valid[n] && item_rank[n] == RankWidth'(s)) begin
          merged_valid[s]   = 1'b1;
          merged_bin[s]     = item_bin[n];
          merged_values[s]  = item_values[n];
          merged_outside[s] = item_outside[n];
        end
      end
    end
  end

  // HELD LIST
  logic                                               held_valid_q;
  buffer_t                                            held_buffer_q;
  channel_t                                           held_channel_q;
  logic                                               held_windowed_q;
  logic           [NumEchoes-1:0]                     held_entry_valid_q;
  bin_t           [NumEchoes-1:0]                     held_bin_q;
  neighbourhood_t [NumEchoes-1:0]                     held_values_q;
  logic           [NumEchoes-1:0][NeighbourCount-1:0] held_outside_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q   <= '0;
      entry_bin_q     <= '0;
      entry_values_q  <= '0;
      entry_outside_q <= '0;
    end else if (advance_i && group_valid_i) begin
      if (channel_end_i) begin
        entry_valid_q <= '0;
      end else begin
        entry_valid_q   <= merged_valid;
        entry_bin_q     <= merged_bin;
        entry_values_q  <= merged_values;
        entry_outside_q <= merged_outside;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q       <= 1'b0;
      held_buffer_q      <= '0;
      held_channel_q     <= '0;
      held_windowed_q    <= 1'b0;
      held_entry_valid_q <= '0;
      held_bin_q         <= '0;
      held_values_q      <= '0;
      held_outside_q     <= '0;
    end else if (advance_i && group_valid_i && channel_end_i) begin
      held_valid_q       <= 1'b1;
      held_buffer_q      <= buffer_i;
      held_channel_q     <= channel_i;
      held_windowed_q    <= windowed_i;
      held_entry_valid_q <= merged_valid;
      held_bin_q         <= merged_bin;
      held_values_q      <= merged_values;
      held_outside_q     <= merged_outside;
    end else if (release_i) begin
      held_valid_q <= 1'b0;
    end
  end

  assign held_valid_o       = held_valid_q;
  assign held_buffer_o      = held_buffer_q;
  assign held_channel_o     = held_channel_q;
  assign held_windowed_o    = held_windowed_q;
  assign held_entry_valid_o = held_entry_valid_q;
  assign held_bin_o         = held_bin_q;
  assign held_values_o      = held_values_q;
  assign held_outside_o     = held_outside_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic list_sorted;
  always_comb begin
    list_sorted = 1'b1;
    for (int e = 1; e < NumEchoes; e++) begin
      if (entry_valid_q[e] && (!entry_valid_q[e-1] || $signed(
              entry_values_q[e][PeakIndex]
          ) > $signed(
              entry_values_q[e-1][PeakIndex]
          ) || entry_bin_q[e] == entry_bin_q[e-1])) begin
        list_sorted = 1'b0;
      end
    end
  end

  `LRP_ASSERT(ListSortedAndPacked, list_sorted, clk_i, rst_ni)
  `LRP_ASSERT(NoOverwriteOfHeldList, advance_i && group_valid_i && channel_end_i |-> !held_valid_q,
              clk_i, rst_ni)
  `LRP_ASSERT(ReleaseOnlyWhenHeld, release_i |-> held_valid_q, clk_i, rst_ni)
  `LRP_ASSERT(
      SecondCandidateAfterFirst,
      candidate_valid_i[1] |-> candidate_valid_i[0] && candidate_bin_i[1] > candidate_bin_i[0],
      clk_i, rst_ni)
  `LRP_ASSERT(
      CandidatesAboveListedBins,
      group_valid_i && candidate_valid_i[0] && entry_valid_q[0] |-> candidate_bin_i[0] > entry_bin_q[0],
      clk_i, rst_ni)
  `LRP_ASSERT_KNOWN(HeldValidKnown, held_valid_q, clk_i, rst_ni)
`endif

endmodule
