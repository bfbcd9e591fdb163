// Spatial filter of the value stream over each channel's grid neighbours.
module lrp_spatial
  import lrp_pkg::*;
#(
    parameter int unsigned Channels  = NumChannels,
    parameter int unsigned Groups    = GroupsPerChannel,
    parameter int unsigned ColsLimit = MaxCols
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  snapshot_t     [NumBuffers-1:0] snapshots_i,
    input  logic                           in_valid_i,
    output logic                           in_ready_o,
    input  value_beat_t                    in_i,
    input  logic                           info_valid_i,
    output logic                           info_ready_o,
    input  channel_info_t                  info_i,
    output logic                           out_valid_o,
    input  logic                           out_ready_i,
    output value_beat_t                    out_o,
    output logic                           info_valid_o,
    input  logic                           info_ready_i,
    output channel_info_t                  info_o
);
  `include "lrp_assert.svh"

  localparam int unsigned Slots = 2 * ColsLimit + 3;
  localparam int unsigned SlotWidth = $clog2(Slots);
  localparam int unsigned GroupAddrWidth = $clog2(Groups);
  localparam int unsigned FrameCountWidth = ChannelWidth + 1;  // channels of a frame, 0 to 64
  localparam int unsigned NumNeighbours = 8;
  localparam int unsigned NumTaps = NumNeighbours + 1;
  localparam int unsigned Newest = NumNeighbours - 1;
  localparam int unsigned Centre = NumNeighbours;
  localparam int unsigned RootWidth = (AmbientWidth + AmbientFracBits) / 2;
  localparam int unsigned GateLevelWidth = GateFactorWidth + RootWidth - 12;
  localparam int unsigned ColsLogWidth = 2;
  localparam int unsigned FifoDepth = 2;
  localparam int unsigned RingLatency = 2;
  localparam int unsigned SumLatency = 7;  // lrp_spatial_sum
  localparam int unsigned OwnStages = RingLatency + SumLatency + 1;
  localparam group_t LastGroup = group_t'(Groups - 1);

  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [FrameCountWidth-1:0] frame_count_t;
  typedef logic [SpatialWeightWidth-1:0] weight_t;
  typedef logic [GateLevelWidth-1:0] gate_level_t;

  // What travels beside each group through the ring and the sums
  typedef struct packed {
    buffer_t  buffer;
    channel_t channel;
    group_t   group;
    logic     windowed;
    logic     last_in_channel;
    logic     last_in_frame;
  } tag_t;

  typedef struct packed {
    tag_t                     tag;
    logic                     filtered;
    logic [NumNeighbours-1:0] present;
    gate_level_t              gate_level;
  } meta_t;

  function automatic slot_t next_slot(slot_t slot);
    return (slot == slot_t'(Slots - 1)) ? '0 : slot + 1'b1;
  endfunction

  // FRAME SETTINGS
  // The ring frame's settings come from its snapshot one cycle late, which is early enough
  // because nothing is issued or started before the first channel is complete.
  logic                               active_q;  // a frame's input is open
  logic                               spatial_q;
  logic                               ring_busy_q;  // a spatial frame holds the ring
  logic                               epoch_q;
  buffer_t                            buffer_q;
  logic         [   ColsLogWidth-1:0] cols_log_q;
  weight_t                            weight_centre_q;
  weight_t                            weight_edge_q;
  weight_t                            weight_corner_q;
  logic         [GateFactorWidth-1:0] gain_q;
  logic         [       Channels-1:0] filterable_q;
  frame_count_t                       reach;  // COLS + 1
  cols_e                              ring_cols;
  logic         [   ColsLogWidth-1:0] cols_log;

  assign ring_cols = snapshots_i[buffer_q].cols;
  assign cols_log  = (ring_cols == Cols8) ? ColsLogWidth'(3) : ColsLogWidth'(ring_cols - 1'b1);

  always_ff @(posedge clk_i) begin
    weight_centre_q <= snapshots_i[buffer_q].profile.weight_centre;
    weight_edge_q   <= snapshots_i[buffer_q].profile.weight_edge;
    weight_corner_q <= snapshots_i[buffer_q].profile.weight_corner;
    gain_q          <= snapshots_i[buffer_q].profile.spatial_gate;
    cols_log_q      <= cols_log;
    for (int channel = 0; channel < Channels; channel++) begin
      filterable_q[channel] <= snapshots_i[buffer_q].profile.spatial &&
          snapshots_i[buffer_q].profile.channel_mask[channel] &&
          !(snapshots_i[buffer_q].binning == BinningZoom &&
            (snapshots_i[buffer_q].windows[channel][0].valid || snapshots_i[buffer_q].windows[channel][1].valid));
    end
  end

  assign reach = (frame_count_t'(1) << cols_log_q) + 1'b1;

  // MODE
  logic start_spatial;
  logic pass_beats;
  logic ring_beats;
  logic info_pass;
  logic advance;
  logic centre_ready;
  logic ring_in_ready;
  logic in_accept;
  logic ring_accept;
  logic ring_end;
  frame_count_t in_channel_q;
  slot_t in_slot_q;
  logic streaming;
  logic [1:0] modes_q;  // 1 for a spatial frame
  logic modes_head_q;
  logic modes_tail_q;
  logic [1:0] modes_count_q;
  logic modes_full;
  logic modes_pop;

  // A frame's first beat is taken on out_ready_i in either mode, so that no ready depends on the
  // input's buffer field. The ring is empty then and takes it at once.
  assign start_spatial = snapshots_i[in_i.buffer].profile.spatial;
  assign pass_beats = active_q ? !spatial_q : !ring_busy_q && !start_spatial;
  assign ring_beats = active_q ? spatial_q : !ring_busy_q && start_spatial;
  assign streaming = in_channel_q >= reach;
  assign ring_in_ready = advance && (!streaming || centre_ready);

  always_comb begin
    if (!active_q) begin
      in_ready_o = !ring_busy_q && !modes_full && out_ready_i;
    end else if (!spatial_q) begin
      in_ready_o = out_ready_i;
    end else begin
      in_ready_o = ring_in_ready;
    end
  end

  assign in_accept   = in_valid_i && in_ready_o;
  assign ring_accept = in_accept && ring_beats;

  // FRAME MODES OF THE INFOS
  // The infos of a frame follow its beats, so the mode of each started frame is queued for its
  // infos. At most two frames are open between the two streams.
  assign modes_full  = modes_count_q == 2'd2;
  assign info_pass   = modes_count_q != '0 && !modes_q[modes_head_q];
  assign modes_pop   = info_valid_i && info_ready_o && info_i.last_in_frame;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      modes_q       <= '0;
      modes_head_q  <= 1'b0;
      modes_tail_q  <= 1'b0;
      modes_count_q <= '0;
    end else begin
      if (in_accept && !active_q) begin
        modes_q[modes_tail_q] <= ring_beats;
        modes_tail_q          <= !modes_tail_q;
      end
      if (modes_pop) begin
        modes_head_q <= !modes_head_q;
      end
      modes_count_q <= modes_count_q + 2'(in_accept && !active_q) - 2'(modes_pop);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q    <= 1'b0;
      spatial_q   <= 1'b0;
      ring_busy_q <= 1'b0;
      epoch_q     <= 1'b0;
      buffer_q    <= '0;
    end else begin
      if (in_accept && !active_q) begin
        spatial_q <= ring_beats;
        if (ring_beats) begin
          ring_busy_q <= 1'b1;
          epoch_q     <= !epoch_q;
          buffer_q    <= in_i.buffer;
        end
      end
      if (in_accept) begin
        active_q <= !in_i.last_in_frame;
      end
      if (ring_end) begin
        ring_busy_q <= 1'b0;
      end
    end
  end

  // INPUT SIDE
  logic input_done_q;
  frame_count_t last_channel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_channel_q   <= '0;
      in_slot_q      <= '0;
      input_done_q   <= 1'b0;
      last_channel_q <= '0;
    end else if (ring_end) begin
      in_channel_q <= '0;
      in_slot_q    <= '0;
      input_done_q <= 1'b0;
    end else if (ring_accept && in_i.last_in_channel) begin
      in_channel_q <= in_channel_q + 1'b1;
      in_slot_q    <= next_slot(in_slot_q);
      if (in_i.last_in_frame) begin
        input_done_q   <= 1'b1;
        last_channel_q <= in_channel_q;
      end
    end
  end

  // SLOT TAGS
  // Each slot records which frame and channel it holds, so every read can be checked
  // against the neighbour it stands for.
  logic     [Slots-1:0] slot_valid_q;
  logic     [Slots-1:0] slot_epoch_q;
  buffer_t  [Slots-1:0] slot_buffer_q;
  channel_t [Slots-1:0] slot_channel_q;
  logic     [Slots-1:0] slot_windowed_q;
  logic     [Slots-1:0] slot_complete_q;
  logic     [Slots-1:0] slot_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q    <= '0;
      slot_epoch_q    <= '0;
      slot_buffer_q   <= '0;
      slot_channel_q  <= '0;
      slot_windowed_q <= '0;
      slot_complete_q <= '0;
      slot_last_q     <= '0;
    end else if (ring_accept) begin
      for (int slot = 0; slot < Slots; slot++) begin
        if (in_slot_q == slot_t'(slot)) begin
          if (in_i.group == '0) begin
            slot_valid_q[slot]    <= 1'b1;
            slot_epoch_q[slot]    <= in_accept && !active_q ? !epoch_q : epoch_q;
            slot_buffer_q[slot]   <= in_i.buffer;
            slot_channel_q[slot]  <= in_i.channel;
            slot_windowed_q[slot] <= in_i.windowed;
            slot_complete_q[slot] <= 1'b0;
            slot_last_q[slot]     <= 1'b0;
          end
          if (in_i.last_in_channel) begin
            slot_complete_q[slot] <= 1'b1;
            slot_last_q[slot]     <= in_i.last_in_frame;
          end
        end
      end
    end
  end

  // ISSUE
  // Output channel c is issued with input channel c + COLS + 1, group by group, and the last
  // COLS + 1 channels drain without input once the frame's input is complete.
  frame_count_t out_channel_q;
  slot_t out_slot_q;
  group_t out_group_q;
  logic out_done_q;
  logic drain_issue;
  logic issue;
  logic issue_last_group;
  logic centre_filtered;
  logic [NumNeighbours-1:0] centre_present;
  channel_t [NumNeighbours-1:0] centre_channels;
  slot_t [NumNeighbours-1:0] centre_slots;
  slot_t [NumTaps-1:0] read_slots;
  meta_t issue_meta;
  gate_level_t centre_gate;
  logic centre_windowed;
  logic centre_last;

  lrp_spatial_grid #(
      .Channels(Channels),
      .Slots   (Slots)
  ) u_issue_grid (
      .channel_i   (channel_t'(out_channel_q)),
      .slot_i      (out_slot_q),
      .cols_log_i  (cols_log_q),
      .filterable_i(filterable_q),
      .filtered_o  (centre_filtered),
      .present_o   (centre_present),
      .channels_o  (centre_channels),
      .slots_o     (centre_slots)
  );

  always_comb begin
    centre_windowed = 1'b0;
    centre_last     = 1'b0;
    for (int slot = 0; slot < Slots; slot++) begin
      if (out_slot_q == slot_t'(slot)) begin
        centre_windowed = slot_windowed_q[slot];
        centre_last     = slot_last_q[slot];
      end
    end
  end

  assign drain_issue = ring_busy_q && input_done_q && !out_done_q && advance && centre_ready;
  assign issue = (ring_accept && streaming) || drain_issue;
  assign issue_last_group = out_group_q == LastGroup;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_channel_q <= '0;
      out_slot_q    <= '0;
      out_group_q   <= '0;
      out_done_q    <= 1'b0;
    end else if (ring_end) begin
      out_channel_q <= '0;
      out_slot_q    <= '0;
      out_group_q   <= '0;
      out_done_q    <= 1'b0;
    end else if (issue) begin
      out_group_q <= issue_last_group ? '0 : out_group_q + 1'b1;
      if (issue_last_group) begin
        out_channel_q <= out_channel_q + 1'b1;
        out_slot_q    <= next_slot(out_slot_q);
        if (drain_issue && out_channel_q == last_channel_q) begin
          out_done_q <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int position = 0; position < NumNeighbours; position++) begin
      read_slots[position] = centre_slots[position];
    end
    read_slots[Centre]             = out_slot_q;

    issue_meta                     = '0;
    issue_meta.tag.buffer          = buffer_q;
    issue_meta.tag.channel         = channel_t'(out_channel_q);
    issue_meta.tag.group           = out_group_q;
    issue_meta.tag.windowed        = centre_windowed;
    issue_meta.tag.last_in_channel = issue_last_group;
    issue_meta.tag.last_in_frame   = issue_last_group && centre_last;
    issue_meta.filtered            = centre_filtered;
    issue_meta.present             = centre_present;
    issue_meta.present[Newest]     = centre_present[Newest] && !input_done_q;
    issue_meta.gate_level          = centre_gate;
  end

  // RING
  value_t [NumTaps-1:0][BinsPerGroup-1:0] taps;
  logic [2:1] ring_valid_q;
  meta_t ring_meta_q[2];

  lrp_spatial_ring #(
      .Slots (Slots),
      .Groups(Groups)
  ) u_ring (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .advance_i     (advance),
      .write_enable_i(ring_accept),
      .write_slot_i  (in_slot_q),
      .write_group_i (GroupAddrWidth'(in_i.group)),
      .write_values_i(in_i.values),
      .read_enable_i (issue),
      .read_group_i  (GroupAddrWidth'(out_group_q)),
      .read_slots_i  (read_slots),
      .taps_o        (taps)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_valid_q <= '0;
    end else if (advance) begin
      ring_valid_q <= {ring_valid_q[1], issue};
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      ring_meta_q[0] <= issue_meta;
      ring_meta_q[1] <= ring_meta_q[0];
    end
  end

  // SUMS
  logic sum_valid;
  value_t [BinsPerGroup-1:0] sum_values;
  logic sum_clamped;
  logic sum_gated;
  tag_t sum_tag;

  lrp_spatial_sum #(
      .TagWidth      ($bits(tag_t)),
      .GateLevelWidth(GateLevelWidth)
  ) u_sum (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .advance_i      (advance),
      .valid_i        (ring_valid_q[2]),
      .centre_i       (taps[Centre]),
      .neighbours_i   (taps[NumNeighbours-1:0]),
      .present_i      (ring_meta_q[1].present),
      .filtered_i     (ring_meta_q[1].filtered),
      .gate_enable_i  (gain_q != '0),
      .gate_level_i   (ring_meta_q[1].gate_level),
      .weight_centre_i(weight_centre_q),
      .weight_edge_i  (weight_edge_q),
      .weight_corner_i(weight_corner_q),
      .tag_i          (ring_meta_q[1].tag),
      .valid_o        (sum_valid),
      .values_o       (sum_values),
      .clamped_o      (sum_clamped),
      .gated_o        (sum_gated),
      .tag_o          (sum_tag)
  );

  // OUTPUT FIFO
  // Two entries with a registered full flag, so the pipeline's advance never depends on
  // out_ready_i in the same cycle.
  value_beat_t out_entry_q[FifoDepth];
  logic [FifoDepth-1:0] out_clamped_q;
  value_beat_t sum_beat;
  logic out_head_q;
  logic out_tail_q;
  logic [1:0] out_count_q;
  logic out_push;
  logic out_pop;
  logic ring_out_valid;
  logic clamp_full;

  always_comb begin
    sum_beat                 = '0;
    sum_beat.buffer          = sum_tag.buffer;
    sum_beat.channel         = sum_tag.channel;
    sum_beat.group           = sum_tag.group;
    sum_beat.values          = sum_values;
    sum_beat.windowed        = sum_tag.windowed;
    sum_beat.last_in_channel = sum_tag.last_in_channel;
    sum_beat.last_in_frame   = sum_tag.last_in_frame;
  end

  assign advance = out_count_q != 2'(FifoDepth);
  assign out_push = advance && sum_valid;

  // A channel's last beat waits while the clamp queue is full, so every finished channel
  // finds a place for its saturated flag.
  assign ring_out_valid = out_count_q != '0 &&
      !(out_entry_q[out_head_q].last_in_channel && clamp_full);
  assign out_pop = ring_out_valid && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_head_q  <= 1'b0;
      out_tail_q  <= 1'b0;
      out_count_q <= '0;
    end else begin
      if (out_push) begin
        out_tail_q <= !out_tail_q;
      end
      if (out_pop) begin
        out_head_q <= !out_head_q;
      end
      out_count_q <= out_count_q + 2'(out_push) - 2'(out_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_push) begin
      out_entry_q[out_tail_q]   <= sum_beat;
      out_clamped_q[out_tail_q] <= sum_clamped;
    end
  end

  // The payload select comes from a flop rather than from the input buffer's snapshot, because
  // the FIFO is empty whenever no spatial frame holds the unit.
  assign out_valid_o = ring_busy_q ? ring_out_valid : in_valid_i && pass_beats;
  assign out_o       = ring_busy_q ? out_entry_q[out_head_q] : in_i;

  // Clamps of the channel's beats that have left
  logic clamp_sticky_q;
  logic head_clamped;
  logic clamp_push;

  assign head_clamped = out_clamped_q[out_head_q];
  assign clamp_push   = out_pop && out_entry_q[out_head_q].last_in_channel;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clamp_sticky_q <= 1'b0;
    end else if (out_pop) begin
      clamp_sticky_q <= !clamp_push && (clamp_sticky_q || head_clamped);
    end
  end

  // INFOS
  logic ring_info_valid;
  logic ring_info_ready;
  channel_info_t ring_info;

  lrp_spatial_info #(
      .Channels(Channels),
      .Slots   (Slots)
  ) u_info (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ring_busy_i     (ring_busy_q),
      .epoch_i         (epoch_q),
      .buffer_i        (buffer_q),
      .cols_log_i      (cols_log_q),
      .reach_i         (reach),
      .weight_centre_i (weight_centre_q),
      .weight_edge_i   (weight_edge_q),
      .weight_corner_i (weight_corner_q),
      .gain_i          (gain_q),
      .filterable_i    (filterable_q),
      .info_valid_i    (info_valid_i && modes_count_q != '0 && !info_pass),
      .info_ready_o    (ring_info_ready),
      .info_channel_i  (info_i.channel),
      .info_ambient_i  (info_i.ambient),
      .info_windowed_i (info_i.windowed),
      .info_saturated_i(info_i.saturated),
      .info_clamped_i  (info_i.pileup_clamped),
      .info_ue_i       (info_i.ue),
      .info_last_i     (info_i.last_in_frame),
      .centre_slot_i   (out_slot_q),
      .centre_channel_i(out_channel_q),
      .centre_ready_o  (centre_ready),
      .centre_gate_o   (centre_gate),
      .clamp_push_i    (clamp_push),
      .clamp_channel_i (out_entry_q[out_head_q].channel),
      .clamp_clamped_i (clamp_sticky_q || head_clamped),
      .clamp_full_o    (clamp_full),
      .info_valid_o    (ring_info_valid),
      .info_ready_i    (info_ready_i),
      .info_o          (ring_info),
      .ring_end_o      (ring_end)
  );

  // INFO OUTPUT
  channel_info_t pass_info;

  always_comb begin
    pass_info = info_i;
    pass_info.ambient_var = info_i.ambient;
  end

  assign info_valid_o = ring_info_valid || (info_valid_i && info_pass);
  assign info_o = ring_info_valid ? ring_info : pass_info;
  assign info_ready_o = info_pass ? info_ready_i && !ring_info_valid :
      modes_count_q != '0 && ring_info_ready;

  // ASSERTIONS
  `LRP_ASSERT_INIT(RingHoldsNeighbourhood, Slots == 2 * ColsLimit + 3 && ColsLimit <= MaxCols)
  `LRP_ASSERT_INIT(GroupsPowerOfTwo, (1 << GroupAddrWidth) == Groups && Groups <= GroupsPerChannel)
  `LRP_ASSERT_INIT(OwnStagesInBudget, OwnStages <= SpatialStagesMax)
  `LRP_ASSERT_INIT(ChannelsFit, Channels <= NumChannels && Channels > 1)

  // Handshakes
  `LRP_ASSERT(OutHeld, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_o), clk_i, rst_ni)
  `LRP_ASSERT(InfoHeld, info_valid_o && !info_ready_i |=> info_valid_o && $stable(info_o), clk_i,
              rst_ni)
  `LRP_ASSERT(OutFifoBounded, out_count_q <= 2'(FifoDepth), clk_i, rst_ni)
  `LRP_ASSERT(
      PassFrameFindsRingEmpty,
      pass_beats |-> !ring_busy_q && out_count_q == '0 && !ring_valid_q[1] && !ring_valid_q[2],
      clk_i, rst_ni)
  `LRP_ASSERT(RingIdleEmpty, !ring_busy_q |-> out_count_q == '0, clk_i, rst_ni)
  `LRP_ASSERT(
      InfoModeMatches,
      info_valid_i && info_ready_o |-> !info_pass == snapshots_i[info_i.buffer].profile.spatial,
      clk_i, rst_ni)
  `LRP_ASSERT(OneInfoSource, !(ring_info_valid && info_valid_i && info_pass), clk_i, rst_ni)
  `LRP_ASSERT(ColsInRing,
              ring_busy_q && in_channel_q != '0 |-> reach <= frame_count_t'(ColsLimit + 1), clk_i,
              rst_ni)

  // Channel and group order at the ports
  frame_count_t in_expected_channel_q;
  group_t in_expected_group_q;
  frame_count_t out_expected_channel_q;
  group_t out_expected_group_q;
  frame_count_t info_expected_channel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_expected_channel_q   <= '0;
      in_expected_group_q     <= '0;
      out_expected_channel_q  <= '0;
      out_expected_group_q    <= '0;
      info_expected_channel_q <= '0;
    end else begin
      if (in_accept) begin
        in_expected_group_q <= in_i.last_in_channel ? '0 : in_i.group + 1'b1;
        in_expected_channel_q <= in_i.last_in_frame ? '0 :
            in_expected_channel_q + frame_count_t'(in_i.last_in_channel);
      end
      if (out_valid_o && out_ready_i) begin
        out_expected_group_q <= out_o.last_in_channel ? '0 : out_o.group + 1'b1;
        out_expected_channel_q <= out_o.last_in_frame ? '0 :
            out_expected_channel_q + frame_count_t'(out_o.last_in_channel);
      end
      if (info_valid_o && info_ready_i) begin
        info_expected_channel_q <= info_o.last_in_frame ? '0 : info_expected_channel_q + 1'b1;
      end
    end
  end

  `LRP_ASSERT(
      InputInOrder,
      in_accept |-> frame_count_t'(in_i.channel) == in_expected_channel_q && in_i.group == in_expected_group_q && in_i.last_in_channel == (in_i.group == LastGroup) && (!in_i.last_in_frame || in_i.last_in_channel),
      clk_i, rst_ni)
  `LRP_ASSERT(
      OutputInOrder,
      out_valid_o && out_ready_i |-> frame_count_t'(out_o.channel) == out_expected_channel_q && out_o.group == out_expected_group_q && out_o.last_in_channel == (out_o.group == LastGroup),
      clk_i, rst_ni)
  `LRP_ASSERT(
      InfosInOrder,
      info_valid_o && info_ready_i |-> frame_count_t'(info_o.channel) == info_expected_channel_q,
      clk_i, rst_ni)

  // Issue in step with the input
  `LRP_ASSERT(
      IssueInStep,
      ring_accept && streaming |-> in_i.group == out_group_q && in_channel_q == out_channel_q + reach && frame_count_t'(in_i.channel) == in_channel_q,
      clk_i, rst_ni)

  // Slot ownership: a slot is rewritten only after the last output channel that reads it
  logic [Slots-1:0] slot_pending;
  logic write_over_pending;

  always_comb begin
    write_over_pending = 1'b0;
    for (int slot = 0; slot < Slots; slot++) begin
      slot_pending[slot] = slot_valid_q[slot] && slot_epoch_q[slot] == epoch_q &&
          frame_count_t'(slot_channel_q[slot]) + reach >= out_channel_q &&
          slot_channel_q[slot] != in_i.channel;
      if (in_slot_q == slot_t'(slot) && slot_pending[slot]) begin
        write_over_pending = 1'b1;
      end
    end
  end

  `LRP_ASSERT(SlotNotOverwritten, ring_accept && active_q |-> !write_over_pending, clk_i, rst_ni)

  // Frame separation: every read slot holds this frame's neighbour, complete
  logic [NumTaps-1:0] tap_matches;

  always_comb begin
    for (int tap = 0; tap < NumTaps; tap++) begin
      tap_matches[tap] = 1'b0;
      for (int slot = 0; slot < Slots; slot++) begin
        if (read_slots[tap] == slot_t'(slot)) begin
          tap_matches[tap] = slot_valid_q[slot] && slot_epoch_q[slot] == epoch_q &&
              slot_buffer_q[slot] == buffer_q && slot_complete_q[slot] &&
              slot_channel_q[slot] == ((tap == Centre) ? channel_t'(out_channel_q) :
                                       centre_channels[tap]);
        end
      end
    end
    tap_matches[Newest] = in_valid_i && in_i.channel == centre_channels[Newest] &&
        in_i.buffer == buffer_q && in_i.group == out_group_q;
  end

  `LRP_ASSERT(ReadsOwnFrame,
              issue |-> tap_matches[Centre] && (tap_matches | ~{1'b1, issue_meta.present}) == '1,
              clk_i, rst_ni)

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      if (issue) begin
        assert (tap_matches[Centre]);
        assert ((tap_matches | ~{1'b1, issue_meta.present}) == '1);
      end
      if (ring_accept && active_q) begin
        assert (!write_over_pending);
      end
      if (out_valid_o && out_ready_i) begin
        assert (frame_count_t'(out_o.channel) == out_expected_channel_q);
        assert (out_o.group == out_expected_group_q);
      end
    end
  end
`endif

  `LRP_ASSERT_KNOWN(OutValidKnown, out_valid_o, clk_i, rst_ni)
  `LRP_ASSERT_KNOWN(OutKnown, out_valid_o ? out_o : '0, clk_i, rst_ni)
  `LRP_ASSERT_KNOWN(InfoValidKnown, info_valid_o, clk_i, rst_ni)
  `LRP_ASSERT_KNOWN(InfoKnown, info_valid_o ? info_o : '0, clk_i, rst_ni)
  `LRP_ASSERT_KNOWN(ReadyKnown, {in_ready_o, info_ready_o}, clk_i, rst_ni)

  // Cover points
  `LRP_COVER(DrainIssued, drain_issue, clk_i, rst_ni)
  `LRP_COVER(BinGated, sum_valid && sum_gated && advance, clk_i, rst_ni)
  `LRP_COVER(ValueClamped, sum_valid && sum_clamped && advance, clk_i, rst_ni)
  `LRP_COVER(ColsOneFrame, issue && cols_log_q == '0, clk_i, rst_ni)
  `LRP_COVER(ColsEightFrame, issue && cols_log_q == ColsLogWidth'(3), clk_i, rst_ni)
  `LRP_COVER(InputStalled, ring_beats && in_valid_i && !in_ready_o, clk_i, rst_ni)
  `LRP_COVER(OutputStalled, !pass_beats && out_valid_o && !out_ready_i, clk_i, rst_ni)
  `LRP_COVER(PassAfterRing, pass_beats && in_accept && !active_q && epoch_q, clk_i, rst_ni)

endmodule
