// Peak search: local maxima, top-four list, channel threshold and echo items.
module lrp_peak
  import lrp_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input snapshot_t [NumBuffers-1:0] snapshots_i,

    // FILTERED BEATS
    input  logic           in_valid_i,
    output logic           in_ready_o,
    input  filtered_beat_t in_i,

    // CHANNEL INFO
    input  logic          info_valid_i,
    output logic          info_ready_o,
    input  channel_info_t info_i,

    // ECHO ITEMS
    output logic       out_valid_o,
    input  logic       out_ready_i,
    output echo_item_t out_o
);
  `include "lrp_assert.svh"

  localparam int unsigned NumCandidates = 2;
  localparam int unsigned NeighbourCount = $size(neighbourhood_t);

  // DETECT TO LIST
  logic advance;
  logic group_valid;
  logic channel_end;
  buffer_t group_buffer;
  channel_t group_channel;
  logic group_windowed;
  logic [NumCandidates-1:0] candidate_valid;
  bin_t [NumCandidates-1:0] candidate_bin;
  neighbourhood_t [NumCandidates-1:0] candidate_values;
  logic [NumCandidates-1:0][NeighbourCount-1:0] candidate_outside;

  // LIST TO THRESHOLD
  logic held_valid;
  buffer_t held_buffer;
  channel_t held_channel;
  logic held_windowed;
  logic [NumEchoes-1:0] held_entry_valid;
  bin_t [NumEchoes-1:0] held_bin;
  neighbourhood_t [NumEchoes-1:0] held_values;
  logic [NumEchoes-1:0][NeighbourCount-1:0] held_outside;
  logic release_list;

  // The whole search holds only while a finished channel waits for the held list to empty.
  logic active_q;  // no beat is taken while in reset

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  assign advance    = !(channel_end && held_valid);
  assign in_ready_o = advance && active_q;

  lrp_peak_detect u_detect (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .snapshots_i        (snapshots_i),
      .advance_i          (advance),
      .beat_valid_i       (in_valid_i && in_ready_o),
      .beat_i             (in_i),
      .group_valid_o      (group_valid),
      .channel_end_o      (channel_end),
      .buffer_o           (group_buffer),
      .channel_o          (group_channel),
      .windowed_o         (group_windowed),
      .candidate_valid_o  (candidate_valid),
      .candidate_bin_o    (candidate_bin),
      .candidate_values_o (candidate_values),
      .candidate_outside_o(candidate_outside)
  );

  lrp_peak_list u_list (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .advance_i          (advance),
      .group_valid_i      (group_valid),
      .channel_end_i      (channel_end),
      .buffer_i           (group_buffer),
      .channel_i          (group_channel),
      .windowed_i         (group_windowed),
      .candidate_valid_i  (candidate_valid),
      .candidate_bin_i    (candidate_bin),
      .candidate_values_i (candidate_values),
      .candidate_outside_i(candidate_outside),
      .held_valid_o       (held_valid),
      .held_buffer_o      (held_buffer),
      .held_channel_o     (held_channel),
      .held_windowed_o    (held_windowed),
      .held_entry_valid_o (held_entry_valid),
      .held_bin_o         (held_bin),
      .held_values_o      (held_values),
      .held_outside_o     (held_outside),
      .release_i          (release_list)
  );

  lrp_peak_threshold u_threshold (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .snapshots_i       (snapshots_i),
      .held_valid_i      (held_valid),
      .held_buffer_i     (held_buffer),
      .held_channel_i    (held_channel),
      .held_entry_valid_i(held_entry_valid),
      .held_bin_i        (held_bin),
      .held_values_i     (held_values),
      .held_outside_i    (held_outside),
      .release_o         (release_list),
      .info_valid_i      (info_valid_i),
      .info_ready_o      (info_ready_o),
      .info_i            (info_i),
      .out_valid_o       (out_valid_o),
      .out_ready_i       (out_ready_i),
      .out_o             (out_o)
  );

  // ASSERTIONS
  `LRP_ASSERT(InStableUntilAccepted, in_valid_i && !in_ready_o |=> in_valid_i && $stable(in_i),
              clk_i, rst_ni)
  `LRP_ASSERT(InfoStableUntilAccepted, info_valid_i && !info_ready_o |=> info_valid_i && $stable
                                       (info_i), clk_i, rst_ni)
  `LRP_ASSERT(InfoWindowedMatchesList,
              info_valid_i && info_ready_o |-> info_i.windowed == held_windowed, clk_i, rst_ni)
  `LRP_ASSERT(OutStableUntilAccepted,
              out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_o), clk_i, rst_ni)
  `LRP_ASSERT_KNOWN(InReadyKnown, in_ready_o, clk_i, rst_ni)
  `LRP_ASSERT_KNOWN(OutValidKnown, out_valid_o, clk_i, rst_ni)

endmodule
