// Local-maximum search over one group of four filtered bins per cycle.
module lrp_peak_detect
  import lrp_pkg::*;
#(
    localparam int unsigned NumCandidates = 2,  // per group of four
    localparam int unsigned NeighbourCount = $size(neighbourhood_t)
) (
    input logic clk_i,
    input logic rst_ni,
    input snapshot_t [NumBuffers-1:0] snapshots_i,
    input logic advance_i,  // whole pipeline moves
    input logic beat_valid_i,  // beat accepted this cycle
    input filtered_beat_t beat_i,
    output logic group_valid_o,
    output logic channel_end_o,
    output buffer_t buffer_o,
    output channel_t channel_o,
    output logic windowed_o,
    output logic [NumCandidates-1:0] candidate_valid_o,
    output bin_t [NumCandidates-1:0] candidate_bin_o,
    output neighbourhood_t [NumCandidates-1:0] candidate_values_o,
    output logic [NumCandidates-1:0][NeighbourCount-1:0] candidate_outside_o
);
  `include "lrp_assert.svh"

  localparam int unsigned MaxRadius = 4;
  localparam int unsigned WindowCount = 3 * BinsPerGroup;  // previous, current and next group
  localparam int unsigned KeptCount = BinsPerGroup + NeighbourCount - 1;  // positions 2 to 9
  localparam int unsigned KeptOffset = BinsPerGroup - 2;
  localparam int unsigned SegmentGroups = SegmentBins / BinsPerGroup;

  // HELD GROUPS
  filtered_t      [BinsPerGroup-1:0] previous_q;
  logic                              current_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  filtered_beat_t                    current_q;  // last_in_frame unused, the info marks the end
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              current_first;
  logic                              current_last;
  logic                              evaluate;

  always_comb begin
    current_first = current_q.group == '0
        || (current_q.windowed && current_q.group == group_t'(SegmentGroups));
    current_last = current_q.group == '1
        || (current_q.windowed && current_q.group == group_t'(SegmentGroups - 1));
  end

  // A segment's last group is evaluated as soon as it is held, with no right context, so a
  // channel's last group never waits for the next channel.
  assign evaluate = advance_i && current_valid_q && (beat_valid_i || current_last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_valid_q <= 1'b0;
      current_q       <= '0;
      previous_q      <= '0;
    end else if (advance_i) begin
      if (evaluate) begin
        previous_q <= current_q.values;
      end
      if (beat_valid_i) begin
        current_valid_q <= 1'b1;
        current_q       <= beat_i;
      end else if (evaluate) begin
        current_valid_q <= 1'b0;
      end
    end
  end

  // COMPARE
  // The next group is read without its valid. A group is only evaluated with a beat at the
  // input or as the last of its segment, whose right context is flagged outside, so the valid
  // stays off the compare path.
  filtered_t [ WindowCount-1:0]                  window;
  logic      [ WindowCount-1:0]                  window_outside;
  logic      [             2:0]                  radius;
  logic      [BinsPerGroup-1:0][2*MaxRadius-1:0] pass_bits;

  always_comb begin
    radius = snapshots_i[current_q.buffer].profile.nms_radius;
    for (int k = 0; k < BinsPerGroup; k++) begin
      window[k]                        = previous_q[k];
      window[BinsPerGroup+k]           = current_q.values[k];
      window[2*BinsPerGroup+k]         = beat_i.values[k];
      window_outside[k]                = current_first;
      window_outside[BinsPerGroup+k]   = 1'b0;
      window_outside[2*BinsPerGroup+k] = current_last;
    end
    for (int k = 0; k < BinsPerGroup; k++) begin
      for (int d = 1; d <= MaxRadius; d++) begin
        pass_bits[k][d-1] = window_outside[BinsPerGroup+k-d] || (d > int'(radius)) ||
            ($signed(window[BinsPerGroup+k]) > $signed(window[BinsPerGroup+k-d]));
        pass_bits[k][MaxRadius+d-1] = window_outside[BinsPerGroup+k+d] || (d > int'(radius))
            || ($signed(window[BinsPerGroup+k]) >= $signed(window[BinsPerGroup+k+d]));
      end
    end
  end

  logic                                          compared_valid_q;
  logic      [BinsPerGroup-1:0][2*MaxRadius-1:0] pass_q;
  filtered_t [   KeptCount-1:0]                  kept_q;
  logic      [   KeptCount-1:0]                  kept_outside_q;
  logic                                          compared_first_q;
  logic                                          compared_last_q;
  logic                                          compared_channel_end_q;
  buffer_t                                       compared_buffer_q;
  channel_t                                      compared_channel_q;
  group_t                                        compared_group_q;
  logic                                          compared_windowed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compared_valid_q       <= 1'b0;
      pass_q                 <= '0;
      kept_q                 <= '0;
      kept_outside_q         <= '0;
      compared_first_q       <= 1'b0;
      compared_last_q        <= 1'b0;
      compared_channel_end_q <= 1'b0;
      compared_buffer_q      <= '0;
      compared_channel_q     <= '0;
      compared_group_q       <= '0;
      compared_windowed_q    <= 1'b0;
    end else if (advance_i) begin
      compared_valid_q <= evaluate;
      if (evaluate) begin
        pass_q                 <= pass_bits;
        kept_q                 <= window[KeptOffset+:KeptCount];
        kept_outside_q         <= window_outside[KeptOffset+:KeptCount];
        compared_first_q       <= current_first;
        compared_last_q        <= current_last;
        compared_channel_end_q <= current_q.last_in_channel;
        compared_buffer_q      <= current_q.buffer;
        compared_channel_q     <= current_q.channel;
        compared_group_q       <= current_q.group;
        compared_windowed_q    <= current_q.windowed;
      end
    end
  end

  // SELECT
  // Two candidates are never adjacent, so a group holds at most two, the lowest and the highest
  // set bit.
  logic [BinsPerGroup-1:0] is_candidate;
  logic [             1:0] low_index;
  logic [             1:0] high_index;

  always_comb begin
    for (int k = 0; k < BinsPerGroup; k++) begin
      is_candidate[k] = &pass_q[k];
    end
    if (compared_first_q) begin
      is_candidate[0] = 1'b0;
    end
    if (compared_last_q) begin
      is_candidate[BinsPerGroup-1] = 1'b0;
    end
    low_index  = '0;
    high_index = '0;
    for (int k = BinsPerGroup - 1; k >= 0; k--) begin
      if (is_candidate[k]) begin
        low_index = 2'(k);
      end
    end
    for (int k = 0; k < BinsPerGroup; k++) begin
      if (is_candidate[k]) begin
        high_index = 2'(k);
      end
    end
  end

  logic                                                   selected_valid_q;
  logic                                                   selected_channel_end_q;
  buffer_t                                                selected_buffer_q;
  channel_t                                               selected_channel_q;
  logic                                                   selected_windowed_q;
  logic           [NumCandidates-1:0]                     selected_candidate_q;
  bin_t           [NumCandidates-1:0]                     selected_bin_q;
  neighbourhood_t [NumCandidates-1:0]                     selected_values_q;
  logic           [NumCandidates-1:0][NeighbourCount-1:0] selected_outside_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      selected_valid_q       <= 1'b0;
      selected_channel_end_q <= 1'b0;
      selected_buffer_q      <= '0;
      selected_channel_q     <= '0;
      selected_windowed_q    <= 1'b0;
      selected_candidate_q   <= '0;
      selected_bin_q         <= '0;
      selected_values_q      <= '0;
      selected_outside_q     <= '0;
    end else if (advance_i) begin
      selected_valid_q <= compared_valid_q;
      if (compared_valid_q) begin
        selected_channel_end_q  <= compared_channel_end_q;
        selected_buffer_q       <= compared_buffer_q;
        selected_channel_q      <= compared_channel_q;
        selected_windowed_q     <= compared_windowed_q;
        selected_candidate_q[0] <= |is_candidate;
        selected_candidate_q[1] <= |is_candidate && (high_index != low_index);
        selected_bin_q[0]       <= {compared_group_q, low_index};
        selected_bin_q[1]       <= {compared_group_q, high_index};
        for (int n = 0; n < NeighbourCount; n++) begin
          selected_values_q[0][n]  <= kept_q[int'(low_index)+n];
          selected_values_q[1][n]  <= kept_q[int'(high_index)+n];
          selected_outside_q[0][n] <= kept_outside_q[int'(low_index)+n];
          selected_outside_q[1][n] <= kept_outside_q[int'(high_index)+n];
        end
      end
    end
  end

  assign group_valid_o       = selected_valid_q;
  assign channel_end_o       = selected_valid_q && selected_channel_end_q;
  assign buffer_o            = selected_buffer_q;
  assign channel_o           = selected_channel_q;
  assign windowed_o          = selected_windowed_q;
  assign candidate_valid_o   = selected_valid_q ? selected_candidate_q : '0;
  assign candidate_bin_o     = selected_bin_q;
  assign candidate_values_o  = selected_values_q;
  assign candidate_outside_o = selected_outside_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [BinsPerGroup:0] candidate_count;
  always_comb begin
    candidate_count = '0;
    for (int k = 0; k < BinsPerGroup; k++) begin
      candidate_count = candidate_count + (BinsPerGroup + 1)'(is_candidate[k]);
    end
  end

  group_t expected_group_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_group_q <= '0;
    end else if (advance_i && beat_valid_i) begin
      expected_group_q <= beat_i.group + 1'b1;
    end
  end

  `LRP_ASSERT(AtMostTwoCandidates, compared_valid_q |-> candidate_count <= 2, clk_i, rst_ni)
  `LRP_ASSERT(CandidatesNotAdjacent,
              compared_valid_q |-> (is_candidate & (is_candidate >> 1)) == '0, clk_i, rst_ni)
  `LRP_ASSERT(
      NextGroupInOrder,
      evaluate && beat_valid_i && !current_last |-> beat_i.group == current_q.group + 1'b1 && beat_i.channel == current_q.channel,
      clk_i, rst_ni)
  `LRP_ASSERT(GroupsInOrder, advance_i && beat_valid_i |-> beat_i.group == expected_group_q, clk_i,
              rst_ni)
  `LRP_ASSERT(LastInChannelIsLastGroup,
              advance_i && beat_valid_i && beat_i.last_in_channel |-> beat_i.group == '1, clk_i,
              rst_ni)
  `LRP_ASSERT(RadiusInRange, current_valid_q |-> radius >= 3'd1 && radius <= 3'(MaxRadius), clk_i,
              rst_ni)
  `LRP_ASSERT_KNOWN(GroupValidKnown, group_valid_o, clk_i, rst_ni)
`endif

endmodule
