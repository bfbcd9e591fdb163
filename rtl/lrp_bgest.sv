// Pile-up correction and per-channel ambient level of the readout stream.
module lrp_bgest
  import lrp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input snapshot_t    [NumBuffers-1:0] snapshots_i,
    input frame_shots_t [NumBuffers-1:0] frame_shots_i,

    // OUT-OF-WINDOW AND PRE-WINDOW COUNTS
    output buffer_t                                             oow_read_buffer_o,
    output channel_t                                            oow_read_channel_o,
    input  logic     [OutOfWindowWidth-1:0]                     oow_read_count_i,
    input  logic     [      NumWindows-1:0][PreWindowWidth-1:0] prewin_read_counts_i,

    // READOUT
    input  logic          in_valid_i,
    output logic          in_ready_o,
    input  readout_beat_t in_i,

    // VALUES
    output logic        out_valid_o,
    input  logic        out_ready_i,
    output value_beat_t out_o,

    // CHANNEL INFOS
    output logic          info_valid_o,
    input  logic          info_ready_i,
    output channel_info_t info_o
);
  `include "lrp_assert.svh"

  localparam int unsigned TauWidth = $clog2(DeadTimeMax + 1);
  localparam int unsigned SpanWidth = TauWidth + (1 << ZoomShiftWidth) - 1;
  localparam int unsigned SpreadFracBits = 16;
  localparam int unsigned SpreadWidth = PreWindowWidth + SpreadFracBits;
  localparam int unsigned LaneWidth = $clog2(BinsPerGroup);
  localparam int unsigned SegmentGroupWidth = $clog2(SegmentBins / BinsPerGroup);
  localparam int unsigned NearGroupWidth = $clog2((DeadTimeMax >> LaneWidth) + 1);  // below tau_f
  localparam int unsigned AmbientSumWidth = ValueWidth + BinWidth;  // 1,024 values
  localparam int unsigned AmbientLowWidth = 32;
  localparam int unsigned AmbientHighWidth = AmbientSumWidth - AmbientLowWidth;
  localparam int unsigned BlockWidth = ValueWidth + 6;
  localparam int unsigned BlockGroups = 16;  // 64 bins
  localparam int unsigned BlockGroupWidth = $clog2(BlockGroups);
  localparam int unsigned PendingWidth = 3;
  localparam logic [BlockWidth-1:0] BlockMax = '1;

  // What travels beside the correction pipeline
  typedef struct packed {
    buffer_t                   buffer;
    channel_t                  channel;
    group_t                    group;
    count_t [BinsPerGroup-1:0] counts;
    shift_t                    shift;
    logic                      windowed;
    logic                      fine;
    logic                      corrected;
    logic [BinsPerGroup-1:0]   in_ambient;
    logic                      block_valid;
    logic                      saturated;
    logic                      ue;
    logic                      last_in_channel;
    logic                      last_in_frame;
  } tag_t;

  // What travels beside the values after correction
  typedef struct packed {
    buffer_t  buffer;
    channel_t channel;
    group_t   group;
    shift_t   shift;
    logic     windowed;
    logic     fine;
    logic     block_valid;
    logic     saturated;
    logic     clamped;
    logic     ue;
    logic     last_in_channel;
    logic     last_in_frame;
  } meta_t;

  logic advance;

  // PER-BUFFER AMBIENT WINDOW END
  // The end is registered from the snapshot, which is written at the boundary and read only
  // after the frame has closed.
  logic [BinWidth:0] ambient_end_q[NumBuffers];

  always_ff @(posedge clk_i) begin
    for (int buffer = 0; buffer < NumBuffers; buffer++) begin
      ambient_end_q[buffer] <= (BinWidth + 1)'(snapshots_i[buffer].profile.ambient_start) +
          snapshots_i[buffer].profile.ambient_length;
    end
  end

  // PER-BUFFER FINE CHANNELS
  // Registered from the snapshot like the ambient end, so the input stage's hold, and with it
  // in_ready_o, depends on no input port.
  logic [NumChannels-1:0] fine_channels_q[NumBuffers];

  always_ff @(posedge clk_i) begin
    for (int buffer = 0; buffer < NumBuffers; buffer++) begin
      for (int channel = 0; channel < NumChannels; channel++) begin
        fine_channels_q[buffer][channel] <= snapshots_i[buffer].binning == BinningZoom &&
            snapshots_i[buffer].profile.fine_pileup &&
            (snapshots_i[buffer].windows[channel][0].valid ||
             snapshots_i[buffer].windows[channel][1].valid);
      end
    end
  end

  // INPUT STAGE
  // A fine-window beat whose pre-window rate is not formed yet waits here, and the stages
  // behind it take bubbles.
  logic          in_valid_q;
  readout_beat_t in_q;
  shift_t        in_shift_q;  // s_c of the beat's channel
  logic          hold;
  logic          pass;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else if (advance && !hold) begin
      in_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && !hold) begin
      in_q       <= in_i;
      in_shift_q <= snapshots_i[in_i.buffer].shifts[in_i.channel];
    end
  end

  assign pass = in_valid_q && !hold;

  // CHANNEL SHOTS
  // The shift is registered with the beat, so only the 8:1 select of S_c sits ahead of the
  // correction's first stage. The ambient job selects again from the shift in its tag.
  shot_count_t channel_shots;

  assign channel_shots = frame_shots_i[in_q.buffer].fired[in_shift_q];

  // CHANNEL SETTINGS
  // Only the binning, pile-up, ambient and window fields of the snapshot are used.
  /* verilator lint_off UNUSEDSIGNAL */
  snapshot_t        snapshot;
  /* verilator lint_on UNUSEDSIGNAL */
  channel_windows_t windows;
  tag_t             tag_in;

  assign snapshot = snapshots_i[in_q.buffer];
  assign windows  = snapshot.windows[in_q.channel];

  always_comb begin
    tag_in = '0;
    tag_in.buffer = in_q.buffer;
    tag_in.channel = in_q.channel;
    tag_in.group = in_q.group;
    tag_in.counts = in_q.counts;
    tag_in.shift = in_shift_q;
    tag_in.windowed = snapshot.binning == BinningZoom && (windows[0].valid || windows[1].valid);
    tag_in.fine = fine_channels_q[in_q.buffer][in_q.channel];
    tag_in.corrected = tag_in.windowed ? tag_in.fine : snapshot.profile.pileup_enable;
    tag_in.block_valid = windows[in_q.group[GroupWidth-1]].valid;
    tag_in.saturated = in_q.saturated;
    tag_in.ue = in_q.ue;
    tag_in.last_in_channel = in_q.last_in_channel;
    tag_in.last_in_frame = in_q.last_in_frame;
    for (int lane = 0; lane < BinsPerGroup; lane++) begin
      logic [BinWidth:0] bin;
      bin = {1'b0, in_q.group, LaneWidth'(lane)};
      tag_in.in_ambient[lane] = bin >= (BinWidth + 1)'(snapshot.profile.ambient_start) &&
          bin < ambient_end_q[in_q.buffer];
    end
  end

  // PRE-WINDOW RATES
  // The rates of channel c + 1 are formed while channel c streams. The first fine channel of a
  // frame cannot be formed ahead, because its counts are final only once its buffer is read.
  logic                       fine_frame;
  logic                       spread_needed;
  logic                       spread_known;
  logic                       spread_ready;
  logic     [SpreadWidth-1:0] spread;
  logic     [  SpanWidth-1:0] span;
  logic                       prefetch;
  logic                       flush;
  logic                       ambient_reading;
  buffer_t                    prewin_read_buffer;
  channel_t                   prewin_read_channel;
  buffer_t                    ambient_read_buffer;
  channel_t                   ambient_read_channel;

  assign fine_frame = snapshot.binning == BinningZoom && snapshot.profile.fine_pileup;
  assign spread_needed = in_valid_q && tag_in.fine &&
      in_q.group[SegmentGroupWidth-1:NearGroupWidth] == '0;
  assign hold = spread_needed && !spread_ready;
  assign prefetch = advance && pass && fine_frame && in_q.group == '0 && in_q.channel != '1;
  assign flush = advance && pass && in_q.last_in_frame;

  lrp_bgest_prewin u_prewin (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .snapshots_i       (snapshots_i),
      .demand_i          (hold && !spread_known),
      .demand_buffer_i   (in_q.buffer),
      .demand_channel_i  (in_q.channel),
      .prefetch_i        (prefetch),
      .prefetch_buffer_i (in_q.buffer),
      .prefetch_channel_i(in_q.channel + 1'b1),
      .flush_i           (flush),
      .port_free_i       (!ambient_reading),
      .read_buffer_o     (prewin_read_buffer),
      .read_channel_o    (prewin_read_channel),
      .read_counts_i     (prewin_read_counts_i),
      .lookup_buffer_i   (in_q.buffer),
      .lookup_channel_i  (in_q.channel),
      .lookup_window_i   (in_q.group[GroupWidth-1]),
      .lookup_known_o    (spread_known),
      .lookup_ready_o    (spread_ready),
      .lookup_spread_o   (spread),
      .lookup_span_o     (span)
  );

  // The ambient unit reads N in one cycle of its job, and the rate unit waits for that cycle.
  assign oow_read_buffer_o  = ambient_reading ? ambient_read_buffer : prewin_read_buffer;
  assign oow_read_channel_o = ambient_reading ? ambient_read_channel : prewin_read_channel;

  // CORRECTION
  logic                      corrected_valid;
  value_t [BinsPerGroup-1:0] corrected_values;
  logic                      corrected_clamped;
  tag_t                      tag_out;

  logic   [    TauWidth-1:0] dead_time;

  assign dead_time = TauWidth'(tag_in.fine ? snapshot.profile.fine_dead_time :
      snapshot.profile.dead_time);

  lrp_bgest_coates #(
      .TagWidth($bits(tag_t))
  ) u_coates (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .advance_i   (advance),
      .valid_i     (pass),
      .group_i     (in_q.group),
      .counts_i    (in_q.counts),
      .shots_i     (channel_shots),
      .dead_time_i (dead_time),
      .segmented_i (tag_in.fine),
      .spread_i    (spread_ready ? spread : '0),
      .span_i      (span),
      .zoom_shift_i(snapshot.profile.zoom_shift),
      .tag_i       (tag_in),
      .valid_o     (corrected_valid),
      .values_o    (corrected_values),
      .clamped_o   (corrected_clamped),
      .tag_o       (tag_out)
  );

  // STAGE 1: VALUE SELECT
  logic                      valid_1_q;
  value_t [BinsPerGroup-1:0] values_1_q;
  value_t [BinsPerGroup-1:0] ambient_1_q;
  meta_t                     meta_1_q;

  always_ff @(posedge clk_i) begin
    if (advance) begin
      meta_1_q.buffer <= tag_out.buffer;
      meta_1_q.channel <= tag_out.channel;
      meta_1_q.group <= tag_out.group;
      meta_1_q.shift <= tag_out.shift;
      meta_1_q.windowed <= tag_out.windowed;
      meta_1_q.fine <= tag_out.fine;
      meta_1_q.block_valid <= tag_out.block_valid;
      meta_1_q.saturated <= tag_out.saturated;
      meta_1_q.clamped <= tag_out.corrected && corrected_clamped;
      meta_1_q.ue <= tag_out.ue;
      meta_1_q.last_in_channel <= tag_out.last_in_channel;
      meta_1_q.last_in_frame <= tag_out.last_in_frame;
      for (int lane = 0; lane < BinsPerGroup; lane++) begin
        value_t value;
        value = tag_out.corrected ? corrected_values[lane] :
            ValueWidth'(tag_out.counts[lane]) << ValueFracBits;
        values_1_q[lane]  <= value;
        ambient_1_q[lane] <= (tag_out.windowed || tag_out.in_ambient[lane]) ? value : '0;
      end
    end
  end

  // STAGE 2: PAIR SUMS
  logic                      valid_2_q;
  value_t [BinsPerGroup-1:0] values_2_q;
  logic   [    ValueWidth:0] pair_low_2_q;
  logic   [    ValueWidth:0] pair_high_2_q;
  meta_t                     meta_2_q;

  always_ff @(posedge clk_i) begin
    if (advance) begin
      values_2_q    <= values_1_q;
      meta_2_q      <= meta_1_q;
      pair_low_2_q  <= (ValueWidth + 1)'(ambient_1_q[0]) + ambient_1_q[1];
      pair_high_2_q <= (ValueWidth + 1)'(ambient_1_q[2]) + ambient_1_q[3];
    end
  end

  // STAGE 3: GROUP SUM
  logic                      valid_3_q;
  value_t [BinsPerGroup-1:0] values_3_q;
  logic   [  ValueWidth+1:0] group_sum_3_q;
  meta_t                     meta_3_q;

  always_ff @(posedge clk_i) begin
    if (advance) begin
      values_3_q    <= values_2_q;
      meta_3_q      <= meta_2_q;
      group_sum_3_q <= (ValueWidth + 2)'(pair_low_2_q) + pair_high_2_q;
    end
  end

  // STAGE 4: CHANNEL ACCUMULATORS
  // Each accumulator holds the channel's total up to and including the beat in stage 4. The
  // window sum is kept as a 32-bit low part, its last carry and a high part, so that no add is
  // wider than 32 bits. The ambient unit adds the last carry.
  // Stage 4 keeps the whole record, though its flags are already in the accumulators.
  logic                          valid_4_q;
  value_t [    BinsPerGroup-1:0] values_4_q;
  /* verilator lint_off UNUSEDSIGNAL */
  meta_t                         meta_4_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   [ AmbientLowWidth-1:0] ambient_low_q;
  logic                          ambient_carry_q;  // not yet in ambient_high_q
  logic   [AmbientHighWidth-1:0] ambient_high_q;
  logic   [      BlockWidth-1:0] block_sum_q;
  logic   [      BlockWidth-1:0] block_min_q;
  logic                          saturated_q;
  logic                          clamped_q;
  logic                          ue_q;
  logic                          first_3;
  logic                          block_first_3;

  assign first_3       = meta_3_q.group == '0;
  assign block_first_3 = meta_3_q.group[BlockGroupWidth-1:0] == '0;

  always_ff @(posedge clk_i) begin
    if (advance) begin
      values_4_q <= values_3_q;
      meta_4_q   <= meta_3_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ambient_low_q   <= '0;
      ambient_carry_q <= 1'b0;
      ambient_high_q  <= '0;
      block_sum_q     <= '0;
      saturated_q     <= 1'b0;
      clamped_q       <= 1'b0;
      ue_q            <= 1'b0;
    end else if (advance && valid_3_q) begin
      {ambient_carry_q, ambient_low_q} <= (AmbientLowWidth + 1)'(first_3 ? '0 : ambient_low_q) +
          (AmbientLowWidth + 1)'(group_sum_3_q);
      ambient_high_q <= first_3 ? '0 : ambient_high_q + AmbientHighWidth'(ambient_carry_q);
      block_sum_q <= (block_first_3 ? '0 : block_sum_q) + BlockWidth'(group_sum_3_q);
      saturated_q <= (first_3 ? 1'b0 : saturated_q) || meta_3_q.saturated;
      clamped_q <= (first_3 ? 1'b0 : clamped_q) || meta_3_q.clamped;
      ue_q <= (first_3 ? 1'b0 : ue_q) || meta_3_q.ue;
    end
  end

  // LEAST BLOCK OF THE VALID WINDOWS
  logic                  block_end_4;
  logic [BlockWidth-1:0] block_candidate;
  logic [BlockWidth-1:0] block_min_next;

  assign block_end_4 = meta_4_q.group[BlockGroupWidth-1:0] == BlockGroupWidth'(BlockGroups - 1);
  assign block_candidate = meta_4_q.block_valid ? block_sum_q : BlockMax;

  always_comb begin
    if (meta_4_q.group == group_t'(BlockGroups - 1)) begin
      block_min_next = block_candidate;
    end else if (block_candidate < block_min_q) begin
      block_min_next = block_candidate;
    end else begin
      block_min_next = block_min_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_min_q <= BlockMax;
    end else if (advance && valid_4_q && block_end_4) begin
      block_min_q <= block_min_next;
    end
  end

  // STAGE VALIDS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_1_q <= 1'b0;
      valid_2_q <= 1'b0;
      valid_3_q <= 1'b0;
      valid_4_q <= 1'b0;
    end else if (advance) begin
      valid_1_q <= corrected_valid;
      valid_2_q <= valid_1_q;
      valid_3_q <= valid_2_q;
      valid_4_q <= valid_3_q;
    end
  end

  // AMBIENT JOB
  logic job_valid;
  logic job_ready;
  logic ambient_valid;
  logic ambient_ready;
  channel_info_t ambient_info;

  assign job_valid = advance && valid_4_q && meta_4_q.last_in_channel;

  lrp_bgest_ambient u_ambient (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .snapshots_i        (snapshots_i),
      .job_valid_i        (job_valid),
      .job_ready_o        (job_ready),
      .job_buffer_i       (meta_4_q.buffer),
      .job_channel_i      (meta_4_q.channel),
      .job_windowed_i     (meta_4_q.windowed),
      .job_fine_i         (meta_4_q.fine),
      .job_shots_i        (frame_shots_i[meta_4_q.buffer].fired[meta_4_q.shift]),
      .job_sum_i          ({ambient_high_q, ambient_low_q}),
      .job_sum_carry_i    (ambient_carry_q),
      .job_block_min_i    (block_min_next),
      .job_saturated_i    (saturated_q),
      .job_clamped_i      (clamped_q),
      .job_ue_i           (ue_q),
      .job_last_in_frame_i(meta_4_q.last_in_frame),
      .oow_read_o         (ambient_reading),
      .oow_read_buffer_o  (ambient_read_buffer),
      .oow_read_channel_o (ambient_read_channel),
      .oow_read_count_i   (oow_read_count_i),
      .info_valid_o       (ambient_valid),
      .info_ready_i       (ambient_ready),
      .info_o             (ambient_info)
  );

  // OUTPUT FIFO
  // Two entries with a registered full flag, so the pipeline's advance never depends on
  // out_ready_i in the same cycle.
  localparam int unsigned OutDepth = 2;

  value_beat_t out_entry_q[OutDepth];
  logic out_head_q;
  logic out_tail_q;
  logic [1:0] out_count_q;
  logic out_push;
  logic out_pop;
  value_beat_t out_beat;

  always_comb begin
    out_beat                 = '0;
    out_beat.buffer          = meta_4_q.buffer;
    out_beat.channel         = meta_4_q.channel;
    out_beat.group           = meta_4_q.group;
    out_beat.values          = values_4_q;
    out_beat.windowed        = meta_4_q.windowed;
    out_beat.last_in_channel = meta_4_q.last_in_channel;
    out_beat.last_in_frame   = meta_4_q.last_in_frame;
  end

  assign advance  = out_count_q != 2'(OutDepth) && !(valid_4_q && meta_4_q.last_in_channel &&
      !job_ready);
  assign out_push = advance && valid_4_q;

  // The ready takes its own copy of the advance condition, because behind the enable tree of
  // the stages it was the unit's latest path by the layout estimate. The keep attribute stops
  // synthesis from joining the copy with advance again.
  (* keep *)
  logic ready_advance;

  assign ready_advance = out_count_q != 2'(OutDepth) &&
      !(valid_4_q && meta_4_q.last_in_channel && !job_ready);
  assign in_ready_o = ready_advance && !hold;

  assign out_pop = out_valid_o && out_ready_i;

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
      out_entry_q[out_tail_q] <= out_beat;
    end
  end

  assign out_valid_o = out_count_q != '0;
  assign out_o       = out_entry_q[out_head_q];

  // INFO ORDER
  // A channel's info leaves only after the channel's last value beat has been accepted.
  logic [PendingWidth-1:0] pending_q;
  logic last_accepted;
  logic info_accepted;

  assign last_accepted = out_pop && out_o.last_in_channel;
  assign info_accepted = info_valid_o && info_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_q + PendingWidth'(last_accepted) - PendingWidth'(info_accepted);
    end
  end

  assign info_valid_o  = ambient_valid && pending_q != '0;
  assign ambient_ready = info_ready_i && pending_q != '0;

  // Every channel leaves here unfiltered, so its variance level is its ambient level
  always_comb begin
    info_o             = ambient_info;
    info_o.ambient_var = ambient_info.ambient;
  end

  // ASSERTIONS
  `LRP_ASSERT(OutHeld, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_o), clk_i, rst_ni)
  `LRP_ASSERT(InfoHeld, info_valid_o && !info_ready_i |=> info_valid_o && $stable(info_o), clk_i,
              rst_ni)
  `LRP_ASSERT(OutFifoBounded, out_count_q <= 2'(OutDepth), clk_i, rst_ni)
  `LRP_ASSERT(NoPushWhenFull, out_push |-> out_count_q != 2'(OutDepth) || out_pop, clk_i, rst_ni)
  `LRP_ASSERT(PendingBounded, pending_q < PendingWidth'(OutDepth + 2), clk_i, rst_ni)
  `LRP_ASSERT(InfoMatchesChannel, info_accepted |-> pending_q != '0, clk_i, rst_ni)
  `LRP_ASSERT(JobTaken, job_valid |-> job_ready, clk_i, rst_ni)
  `LRP_ASSERT(VarianceIsAmbient, info_valid_o |-> info_o.ambient_var == info_o.ambient, clk_i,
              rst_ni)
  `LRP_ASSERT(WindowedNotClamped,
              valid_3_q && meta_3_q.windowed && !meta_3_q.fine |-> !meta_3_q.clamped, clk_i, rst_ni)
  `LRP_ASSERT_INIT(NearGroupsCoverDeadTime, ((1 << NearGroupWidth) * BinsPerGroup) > DeadTimeMax)
  `LRP_ASSERT(SpreadReadyWhenUsed, pass && spread_needed |-> spread_ready, clk_i, rst_ni)
  `LRP_ASSERT(HeldBeatStays, in_valid_q && hold |=> in_valid_q && $stable(in_q), clk_i, rst_ni)
  `LRP_ASSERT(SecondWindowInTime,
              in_valid_q && tag_in.fine && in_q.group == group_t'(1 << SegmentGroupWidth) |-> !hold,
              clk_i, rst_ni)
  `LRP_ASSERT(FineIsWindowed,
              in_valid_q && tag_in.fine |-> tag_in.windowed && snapshot.profile.fine_pileup, clk_i,
              rst_ni)
  `LRP_ASSERT_KNOWN(HoldKnown, hold, clk_i, rst_ni)
  `LRP_ASSERT(ShiftOfChannel, in_valid_q |-> in_shift_q == snapshot.shifts[in_q.channel], clk_i,
              rst_ni)

`ifndef SYNTHESIS
  // A channel whose predecessor in the same frame started its prefetch never waits.
  logic     prefetched_q;
  buffer_t  prefetched_buffer_q;
  channel_t prefetched_channel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefetched_q <= 1'b0;
    end else if (flush) begin
      prefetched_q <= 1'b0;
    end else if (prefetch) begin
      prefetched_q         <= 1'b1;
      prefetched_buffer_q  <= in_q.buffer;
      prefetched_channel_q <= in_q.channel + 1'b1;
    end
  end

  `LRP_ASSERT(
      PrefetchInTime,
      in_valid_q && in_q.group == '0 && prefetched_q && in_q.buffer == prefetched_buffer_q && in_q.channel == prefetched_channel_q |-> !hold,
      clk_i, rst_ni)

  // Every accepted beat enters the correction once, and the output keeps each channel's groups
  // in order.
  int unsigned accepted_beats;
  int unsigned passed_beats;
  logic        pushed_any;
  buffer_t     pushed_buffer;
  channel_t    pushed_channel;
  group_t      pushed_group;
  logic        pushed_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_beats <= 0;
      passed_beats   <= 0;
      pushed_any     <= 1'b0;
    end else begin
      accepted_beats <= accepted_beats + 32'(in_valid_i && in_ready_o);
      passed_beats   <= passed_beats + 32'(advance && pass);
      if (out_push) begin
        pushed_any     <= 1'b1;
        pushed_buffer  <= out_beat.buffer;
        pushed_channel <= out_beat.channel;
        pushed_group   <= out_beat.group;
        pushed_last    <= out_beat.last_in_channel;
      end
    end
  end

  `LRP_ASSERT(BeatPassesOnce, accepted_beats - passed_beats == 32'(in_valid_q), clk_i, rst_ni)
  `LRP_ASSERT(
      BeatsInOrder,
      out_push && pushed_any |-> pushed_last ? out_beat.group == '0 : out_beat.group == pushed_group + 1'b1 && out_beat.channel == pushed_channel && out_beat.buffer == pushed_buffer,
      clk_i, rst_ni)
`endif

  `LRP_ASSERT_KNOWN(OutValidKnown, out_valid_o, clk_i, rst_ni)
  `LRP_ASSERT_KNOWN(OutKnown, out_valid_o ? out_o : '0, clk_i, rst_ni)
  `LRP_ASSERT_KNOWN(InfoValidKnown, info_valid_o, clk_i, rst_ni)
  `LRP_ASSERT_KNOWN(InfoKnown, info_valid_o ? info_o : '0, clk_i, rst_ni)
  `LRP_ASSERT_KNOWN(InReadyKnown, in_ready_o, clk_i, rst_ni)
  `LRP_ASSERT(ReadyCopyMatches, ready_advance == advance, clk_i, rst_ni)

endmodule
