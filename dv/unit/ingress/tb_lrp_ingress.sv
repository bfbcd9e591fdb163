// Unit testbench of the ingress against a cycle model of attribution, gating and binning.
module tb_lrp_ingress;
  import lrp_pkg::*;
  import tb_lrp_pkg::*;

  localparam longint unsigned WatchdogCycles = 64'd3_000_000;
  localparam int unsigned MaxUpdateLatency = 8;
  localparam int unsigned TickMax = (1 << TickWidth) - 1;
  localparam int unsigned PreWindowMax = (1 << PreWindowWidth) - 1;

  // DUT PORTS
  logic                                                              clk;
  logic                                                              rst_n;
  logic                                                              start_valid;
  tick_t                                                             start_time;
  logic                   [        NumLanes-1:0]                     ev_valid;
  logic                   [        NumLanes-1:0][  ChannelWidth-1:0] ev_channel;
  logic                   [        NumLanes-1:0][     TickWidth-1:0] ev_time;
  snapshot_t              [      NumBuffers-1:0]                     snapshots;
  logic                                                              boundary;
  buffer_t                                                           boundary_buffer;
  logic                                                              shot_push;
  shot_ctx_t                                                         shot_ctx;
  logic                                                              shot_close;
  logic                                                              frame_close_valid;
  frame_close_t                                                      frame_close;
  hist_update_t           [        NumLanes-1:0]                     updates;
  logic                                                              close_valid;
  frame_close_t                                                      close;
  buffer_t                                                           oow_read_buffer;
  channel_t                                                          oow_read_channel;
  logic                   [OutOfWindowWidth-1:0]                     oow_read_count;
  logic                   [      NumWindows-1:0][PreWindowWidth-1:0] prewin_read_counts;
  ingress_counts_t                                                   counts;
  ingress_global_counts_t                                            global_counts;

  lrp_ingress u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .tdc_start_valid_i   (start_valid),
      .tdc_start_time_i    (start_time),
      .tdc_ev_valid_i      (ev_valid),
      .tdc_ev_channel_i    (ev_channel),
      .tdc_ev_time_i       (ev_time),
      .snapshots_i         (snapshots),
      .boundary_i          (boundary),
      .boundary_buffer_i   (boundary_buffer),
      .shot_push_i         (shot_push),
      .shot_ctx_i          (shot_ctx),
      .shot_close_i        (shot_close),
      .frame_close_valid_i (frame_close_valid),
      .frame_close_i       (frame_close),
      .updates_o           (updates),
      .close_valid_o       (close_valid),
      .close_o             (close),
      .oow_read_buffer_i   (oow_read_buffer),
      .oow_read_channel_i  (oow_read_channel),
      .oow_read_count_o    (oow_read_count),
      .prewin_read_counts_o(prewin_read_counts),
      .counts_o            (counts),
      .global_counts_o     (global_counts)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // CYCLE COUNT
  longint unsigned cycle;

  // MODEL STATE
  typedef struct {
    int unsigned buffer;
    int unsigned cfg_id;
    int unsigned slot;
  } model_tag_t;

  model_tag_t m_waiting[$];
  bit m_open;
  model_tag_t m_open_tag;
  int m_open_start;

  // per buffer, the frame being accumulated
  int unsigned exp_hist[NumBuffers][int unsigned];
  int unsigned dut_hist[NumBuffers][int unsigned];
  int unsigned exp_accepted[NumBuffers];
  int unsigned exp_gated[NumBuffers];
  int unsigned exp_oow[NumBuffers];
  int unsigned exp_missed[NumBuffers];
  int unsigned exp_oow_channel[NumBuffers][NumChannels];
  int unsigned exp_cfg_id[NumBuffers];
  int unsigned dut_accepted[NumBuffers];
  int unsigned dut_gated[NumBuffers];
  int unsigned dut_oow[NumBuffers];
  int unsigned dut_missed[NumBuffers];
  bit frame_closed[NumBuffers];  // DUT close seen, no update may follow
  bit frame_started[NumBuffers];  // boundary seen since the last reset
  frame_shots_t exp_close_shots[NumBuffers][$];
  int unsigned final_oow[NumBuffers][NumChannels];
  int unsigned exp_prewin[NumBuffers][NumChannels][NumWindows];
  int unsigned final_prewin[NumBuffers][NumChannels][NumWindows];

  bit sweep_pending[NumBuffers];
  bit sweep_done[NumBuffers];
  bit sweep_active;
  int unsigned sweep_buffer;
  int unsigned sweep_channel;

  // read in the cycle after a boundary, which must see the buffer's counts cleared
  bit probe_pending;
  bit probe_active;
  bit probe_nonzero;
  int unsigned probe_buffer;
  int unsigned probe_channel;

  // global counters
  longint unsigned exp_unattributed;
  longint unsigned exp_stray;
  longint unsigned dut_unattributed;
  longint unsigned dut_stray;
  longint unsigned exp_unattributed_at[$];  // running total per cycle, for the reset bound
  longint unsigned exp_stray_at[$];

  // latency of updates
  longint unsigned last_event_cycle;
  longint unsigned last_update_cycle;

  // COVERAGE OF THE DIRECTED CASES
  int unsigned cov_gate_start_edge;
  int unsigned cov_gate_end_edge;
  int unsigned cov_negative;
  int unsigned cov_last_bin;
  int unsigned cov_stray;
  int unsigned cov_missed;
  int unsigned cov_unattributed;
  int unsigned cov_overlap;
  int unsigned cov_fallback;
  int unsigned cov_window1;
  int unsigned cov_oow;
  int unsigned cov_four_same;
  int unsigned cov_marker_cycle_events;
  int unsigned cov_close_cycle_events;
  int unsigned cov_masked;
  int unsigned cov_frames;
  int unsigned cov_updates;
  int unsigned cov_resets;
  int unsigned cov_prewin;
  int unsigned cov_prewin_low_edge;
  int unsigned cov_prewin_below;
  int unsigned cov_prewin_top_edge;
  int unsigned cov_prewin_at_start;
  int unsigned cov_prewin_clipped;
  int unsigned cov_prewin_no_span;
  int unsigned cov_prewin_both;
  int unsigned cov_prewin_gated;
  int unsigned cov_prewin_accepted;
  int unsigned cov_prewin_oow;
  int unsigned cov_prewin_masked;
  int unsigned cov_prewin_coarse;
  int unsigned cov_prewin_four;
  int unsigned cov_prewin_abutting;
  int unsigned cov_prewin_saturated;
  int unsigned cov_prewin_dead_min;
  int unsigned cov_prewin_dead_max;
  int unsigned cov_prewin_cleared;
  int unsigned cov_prewin_reset;
  int unsigned cov_aligned;
  int unsigned cov_aligned_moved;
  int unsigned cov_aligned_first;
  int unsigned cov_aligned_last;
  int unsigned cov_aligned_below;
  int unsigned cov_aligned_past;
  int unsigned cov_aligned_windowed;
  int unsigned cov_unselected;
  int unsigned cov_unselected_lane[NumLanes];
  int unsigned cov_unselected_window;
  int unsigned cov_unselected_oow;
  int unsigned cov_unselected_aligned;
  int unsigned cov_unselected_prewin;
  int unsigned cov_unselected_four;
  int unsigned cov_selected_shift;

  function automatic int unsigned key_of(int unsigned channel, int unsigned bin);
    return channel * NumBins + bin;
  endfunction

  task automatic clear_frame(int unsigned b);
    exp_hist[b].delete();
    dut_hist[b].delete();
    exp_accepted[b] = 0;
    exp_gated[b] = 0;
    exp_oow[b] = 0;
    exp_missed[b] = 0;
    dut_accepted[b] = 0;
    dut_gated[b] = 0;
    dut_oow[b] = 0;
    dut_missed[b] = 0;
    for (int c = 0; c < NumChannels; c++) begin
      exp_oow_channel[b][c] = 0;
      for (int w = 0; w < NumWindows; w++) exp_prewin[b][c][w] = 0;
    end
  endtask

  // Length in ticks of the span before window w, clipped at delay 0
  function automatic int prewin_span(snapshot_t s, int unsigned channel, int unsigned w);
    int dead_span;
    dead_span = int'(s.profile.fine_dead_time) << s.profile.zoom_shift;
    return (dead_span < int'(s.windows[channel][w].start)) ?
        dead_span : int'(s.windows[channel][w].start);
  endfunction

  // Pre-window counts of one attributed event, from the specification, with the gate ignored
  function automatic bit [NumWindows-1:0] model_prewin(int unsigned b, int unsigned channel, int d,
                                                       int unsigned slot);
    snapshot_t s;
    int start;
    int span;
    bit [NumWindows-1:0] counted;
    s = snapshots[b];
    counted = '0;
    for (int w = 0; w < NumWindows; w++) begin
      if (!s.windows[channel][w].valid) continue;
      start = int'(s.windows[channel][w].start);
      span  = prewin_span(s, channel, w);
      if (s.binning != BinningZoom || !taken(s, channel, slot)) begin
        if (d >= start - span && d < start) begin
          if (s.binning != BinningZoom) cov_prewin_coarse++;
          else if (!s.profile.channel_mask[channel]) cov_prewin_masked++;
          else cov_unselected_prewin++;
        end
        continue;
      end
      if (span > 0 && d == start - span) cov_prewin_low_edge++;
      if (span > 0 && d == start - span - 1 && d >= 0) cov_prewin_below++;
      if (span > 0 && d == start) cov_prewin_at_start++;
      if (start == 0 && d < 0 && d >= -(int'(s.profile.fine_dead_time) << s.profile.zoom_shift))
        cov_prewin_no_span++;
      if (d >= start - span && d < start) begin
        counted[w] = 1'b1;
        if (d == start - 1) cov_prewin_top_edge++;
        if (span < (int'(s.profile.fine_dead_time) << s.profile.zoom_shift)) cov_prewin_clipped++;
        if (s.profile.fine_dead_time == 1) cov_prewin_dead_min++;
        if (s.profile.fine_dead_time == DeadTimeMax) cov_prewin_dead_max++;
        if (s.windows[channel][1-w].valid && int'(s.windows[channel][1-w].start) +
            (SegmentBins << s.profile.zoom_shift) == start) begin
          cov_prewin_abutting++;
        end
        if (exp_prewin[b][channel][w] == PreWindowMax) cov_prewin_saturated++;
        else exp_prewin[b][channel][w]++;
        cov_prewin++;
      end
    end
    if (counted == '1) cov_prewin_both++;
    return counted;
  endfunction

  // Slot n is selected for a channel with shift s when n mod 2**s = 0
  function automatic bit selected(int unsigned slot, shift_t shift);
    return slot % (1 << shift) == 0;
  endfunction

  // The channel is enabled and its shift selects the slot
  function automatic bit taken(snapshot_t s, int unsigned channel, int unsigned slot);
    return s.profile.channel_mask[channel] && selected(slot, s.shifts[channel]);
  endfunction

  // Whole-tick part of a zero offset, rounded half up
  function automatic int aligned_ticks(offset_t offset);
    return (int'(offset) + 32) >>> 6;
  endfunction

  function automatic bit window_hit(snapshot_t s, int unsigned channel, int d);
    int span;
    span = SegmentBins << s.profile.zoom_shift;
    for (int w = 0; w < NumWindows; w++) begin
      if (s.windows[channel][w].valid && d >= int'(s.windows[channel][w].start) &&
          d < int'(s.windows[channel][w].start) + span) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Gating and binning of one attributed event, from the specification
  typedef enum {
    OutcomeGated,
    OutcomeAccepted,
    OutcomeOutOfWindow
  } outcome_e;

  task automatic model_event(input int unsigned b, input int unsigned channel, input int time_value,
                             input int start, input int unsigned slot, input int unsigned lane,
                             output outcome_e outcome);
    snapshot_t s;
    int d;
    int span;
    int unsigned bin;
    int aligned;
    bit windowed;
    bit hit[NumWindows];
    bit pass;
    s = snapshots[b];
    d = time_value - start;
    windowed = s.binning == BinningZoom &&
        (s.windows[channel][0].valid || s.windows[channel][1].valid);
    pass = d >= 0 && d >= int'(s.profile.gate_start) && d < int'(s.profile.gate_end);
    if (s.shifts[channel] != 0 && selected(slot, s.shifts[channel])) cov_selected_shift++;
    if (s.profile.channel_mask[channel] && !selected(slot, s.shifts[channel])) begin
      // what the event would have been on a selected slot
      cov_unselected++;
      cov_unselected_lane[lane]++;
      if (pass && windowed) begin
        if (window_hit(s, channel, d)) cov_unselected_window++;
        else cov_unselected_oow++;
      end
      if (pass && s.profile.spatial && !windowed) cov_unselected_aligned++;
    end
    if (!pass || !taken(s, channel, slot)) begin
      exp_gated[b]++;
      if (d < 0) cov_negative++;
      if (d >= 0 && !s.profile.channel_mask[channel]) cov_masked++;
      if (d == int'(s.profile.gate_end)) cov_gate_end_edge++;
      outcome = OutcomeGated;
      return;
    end
    if (d == int'(s.profile.gate_start)) cov_gate_start_edge++;
    if (d == int'(s.profile.gate_end) - 1) cov_gate_end_edge++;
    if (s.profile.spatial && windowed) cov_aligned_windowed++;
    if (s.profile.spatial && !windowed) begin
      // alignment by the whole-tick part of the channel's zero offset
      aligned = d + aligned_ticks(s.offsets[channel]);
      if (aligned < 0 || aligned >= int'(s.profile.range_end)) begin
        exp_gated[b]++;
        if (aligned < 0) cov_aligned_below++;
        else cov_aligned_past++;
        outcome = OutcomeGated;
        return;
      end
      bin = aligned >> s.profile.bin_shift;
      check(bin < NumBins, "stimulus: aligned bin beyond memory");
      cov_aligned++;
      if (aligned != d) cov_aligned_moved++;
      if (aligned == 0) cov_aligned_first++;
      if (aligned == int'(s.profile.range_end) - 1) cov_aligned_last++;
    end else if (!windowed) begin
      bin = d >> s.profile.bin_shift;
      check(bin < NumBins, "stimulus: coarse bin beyond memory");
      if (s.binning == BinningZoom) cov_fallback++;
      if (bin == (int'(s.profile.range_end) - 1) >> s.profile.bin_shift) cov_last_bin++;
    end else begin
      span = SegmentBins << s.profile.zoom_shift;
      for (int w = 0; w < NumWindows; w++) begin
        hit[w] = s.windows[channel][w].valid && d >= int'(s.windows[channel][w].start) &&
            d < int'(s.windows[channel][w].start) + span;
      end
      if (hit[0] && hit[1]) cov_overlap++;
      if (hit[0]) begin
        bin = (d - int'(s.windows[channel][0].start)) >> s.profile.zoom_shift;
      end else if (hit[1]) begin
        bin = SegmentBins + ((d - int'(s.windows[channel][1].start)) >> s.profile.zoom_shift);
        cov_window1++;
      end else begin
        exp_oow[b]++;
        exp_oow_channel[b][channel]++;
        cov_oow++;
        outcome = OutcomeOutOfWindow;
        return;
      end
    end
    exp_accepted[b]++;
    exp_hist[b][key_of(channel, bin)]++;
    last_event_cycle = cycle;
    outcome = OutcomeAccepted;
  endtask

  // One cycle of attribution at the ports
  task automatic model_step();
    model_tag_t popped;
    int unsigned attributed_lanes;
    bit all_same;
    outcome_e outcome;
    bit [NumWindows-1:0] counted;
    int unsigned lane_hits[int unsigned];
    snapshot_t s;
    if (start_valid) begin
      if (m_waiting.size() > 0) begin
        m_open_tag = m_waiting.pop_front();
        m_open = 1'b1;
        m_open_start = start_time;
      end else begin
        exp_stray++;
        cov_stray++;
      end
    end
    attributed_lanes = 0;
    for (int l = 0; l < NumLanes; l++) begin
      if (ev_valid[l]) begin
        if (m_open) begin
          model_event(m_open_tag.buffer, ev_channel[l], ev_time[l], m_open_start, m_open_tag.slot,
                      l, outcome);
          counted = model_prewin(m_open_tag.buffer, ev_channel[l], int'(ev_time[l]) - m_open_start,
                                 m_open_tag.slot);
          for (int w = 0; w < NumWindows; w++) begin
            if (counted[w]) lane_hits[ev_channel[l]*NumWindows+w]++;
          end
          if (counted != '0) begin
            if (outcome == OutcomeGated) cov_prewin_gated++;
            if (outcome == OutcomeAccepted) cov_prewin_accepted++;
            if (outcome == OutcomeOutOfWindow) cov_prewin_oow++;
          end
          attributed_lanes++;
          if (start_valid) cov_marker_cycle_events++;
          if (shot_close) cov_close_cycle_events++;
        end else begin
          exp_unattributed++;
          cov_unattributed++;
        end
      end
    end
    all_same = ev_valid == '1;
    for (int l = 1; l < NumLanes; l++) begin
      if (ev_channel[l] != ev_channel[0] || ev_time[l] != ev_time[0]) all_same = 1'b0;
    end
    if (all_same && m_open) begin
      cov_four_same++;
      s = snapshots[m_open_tag.buffer];
      if (s.profile.channel_mask[ev_channel[0]] && !taken(s, ev_channel[0], m_open_tag.slot)) begin
        cov_unselected_four++;
      end
    end
    foreach (lane_hits[k]) if (lane_hits[k] == NumLanes) cov_prewin_four++;
    if (shot_close) begin
      if (m_open) begin
        m_open = 1'b0;
      end else if (m_waiting.size() > 0) begin
        popped = m_waiting.pop_front();
        exp_missed[popped.buffer]++;
        cov_missed++;
      end else begin
        check(1'b0, "stimulus: close with no shot");
      end
    end
    if (shot_push) begin
      m_waiting.push_back('{buffer: shot_ctx.buffer, cfg_id: shot_ctx.cfg_id,
                          slot: shot_ctx.shot_index});
    end
    if (frame_close_valid) exp_close_shots[frame_close.buffer].push_back(frame_close.shots);
    if (boundary) begin
      clear_frame(boundary_buffer);
      frame_closed[boundary_buffer] = 1'b0;
      frame_started[boundary_buffer] = 1'b1;
      probe_pending = 1'b1;
      probe_buffer = boundary_buffer;
      probe_channel = 0;
      probe_nonzero = 1'b0;
      for (int c = 0; c < NumChannels; c++) begin
        if (final_prewin[boundary_buffer][c][0] + final_prewin[boundary_buffer][c][1] != 0) begin
          probe_channel = c;
          probe_nonzero = 1'b1;
        end
      end
    end
    exp_unattributed_at.push_back(exp_unattributed);
    exp_stray_at.push_back(exp_stray);
    if (exp_unattributed_at.size() > 8) begin
      void'(exp_unattributed_at.pop_front());
      void'(exp_stray_at.pop_front());
    end
  endtask

  // DUT outputs of this cycle
  task automatic observe_step();
    int unsigned b;
    // a close is compared before the updates of its cycle, so an update beside it fails
    if (close_valid) compare_frame(close.buffer, close.shots);
    for (int l = 0; l < NumLanes; l++) begin
      if (updates[l].valid) begin
        b = updates[l].buffer;
        check(!frame_closed[b], "update after its frame close");
        check(updates[l].cfg_id == exp_cfg_id[b], $sformatf(
              "update ID %0d, expected %0d", updates[l].cfg_id, exp_cfg_id[b]));
        dut_hist[b][key_of(updates[l].channel, updates[l].bin)]++;
        last_update_cycle = cycle;
        cov_updates++;
      end
    end
    b = counts.buffer;
    if (counts.accepted != 0 || counts.gated != 0 || counts.out_of_window != 0 ||
        counts.missed_marker) begin
      check(frame_started[b] && !frame_closed[b], $sformatf(
            "count for buffer %0d outside its frame", b));
    end
    dut_accepted[b] += counts.accepted;
    dut_gated[b] += counts.gated;
    dut_oow[b] += counts.out_of_window;
    dut_missed[b] += counts.missed_marker;
    dut_unattributed += global_counts.unattributed;
    dut_stray += global_counts.stray_marker;
    check(
        counts.accepted <= NumLanes && counts.gated <= NumLanes && counts.out_of_window <= NumLanes,
        "per-cycle count above the lane count");
    if (last_event_cycle != 0) begin
      check(cycle - last_event_cycle <= MaxUpdateLatency || last_update_cycle >= last_event_cycle,
            "update later than the latency bound");
    end
  endtask

  task automatic compare_frame(int unsigned b, frame_shots_t shots);
    int unsigned mismatches;
    int unsigned expected[int unsigned];
    int unsigned observed[int unsigned];
    check(!frame_closed[b], "second close for one frame");
    frame_closed[b] = 1'b1;
    check(exp_close_shots[b].size() > 0, "close with no frame close at the input");
    if (exp_close_shots[b].size() > 0) begin
      check(shots == exp_close_shots[b].pop_front(), "close shot counts");
    end
    mismatches = 0;
    expected   = exp_hist[b];
    observed   = dut_hist[b];
    foreach (expected[k]) begin
      if (!observed.exists(k) || observed[k] != expected[k]) mismatches++;
    end
    foreach (observed[k]) begin
      if (!expected.exists(k)) mismatches++;
    end
    check(mismatches == 0, $sformatf("buffer %0d: %0d bins differ", b, mismatches));
    check(dut_accepted[b] == exp_accepted[b], $sformatf(
          "accepted %0d, expected %0d", dut_accepted[b], exp_accepted[b]));
    check(dut_gated[b] == exp_gated[b], $sformatf(
          "gated %0d, expected %0d", dut_gated[b], exp_gated[b]));
    check(dut_oow[b] == exp_oow[b], $sformatf(
          "out of window %0d, expected %0d", dut_oow[b], exp_oow[b]));
    check(dut_missed[b] == exp_missed[b], $sformatf(
          "missed %0d, expected %0d", dut_missed[b], exp_missed[b]));
    for (int c = 0; c < NumChannels; c++) begin
      final_oow[b][c] = exp_oow_channel[b][c];
      for (int w = 0; w < NumWindows; w++) final_prewin[b][c][w] = exp_prewin[b][c][w];
    end
    sweep_pending[b] = 1'b1;
    cov_frames++;
  endtask

  // READ SWEEP, one channel a cycle after each close
  task automatic sweep_sample();
    if (probe_active) begin
      check(prewin_read_counts == '0 && oow_read_count == '0, $sformatf(
            "buffer %0d channel %0d not cleared after its boundary", probe_buffer, probe_channel));
      if (probe_nonzero) cov_prewin_cleared++;
      probe_active = 1'b0;
    end else if (sweep_active) begin
      check(oow_read_count == final_oow[sweep_buffer][sweep_channel], $sformatf(
            "out-of-window count of buffer %0d channel %0d is %0d, expected %0d",
            sweep_buffer,
            sweep_channel,
            oow_read_count,
            final_oow[sweep_buffer][sweep_channel]
            ));
      for (int w = 0; w < NumWindows; w++) begin
        check(prewin_read_counts[w] == final_prewin[sweep_buffer][sweep_channel][w], $sformatf(
              "pre-window count %0d of buffer %0d channel %0d is %0d, expected %0d",
              w,
              sweep_buffer,
              sweep_channel,
              prewin_read_counts[w],
              final_prewin[sweep_buffer][sweep_channel][w]
              ));
      end
    end
  endtask

  task automatic sweep_drive();
    // a probe takes the read port for one cycle, and a sweep in progress waits for it
    if (probe_pending) begin
      probe_pending = 1'b0;
      probe_active = 1'b1;
      oow_read_buffer = buffer_t'(probe_buffer);
      oow_read_channel = channel_t'(probe_channel);
      return;
    end
    if (sweep_active) begin
      if (sweep_channel == NumChannels - 1) begin
        sweep_active = 1'b0;
        sweep_done[sweep_buffer] = 1'b1;
      end else begin
        sweep_channel++;
      end
    end
    if (!sweep_active) begin
      for (int b = 0; b < NumBuffers; b++) begin
        if (sweep_pending[b] && !sweep_active) begin
          sweep_pending[b] = 1'b0;
          sweep_active = 1'b1;
          sweep_buffer = b;
          sweep_channel = 0;
        end
      end
    end
    oow_read_buffer  = buffer_t'(sweep_buffer);
    oow_read_channel = channel_t'(sweep_channel);
  endtask

  always @(negedge clk) begin
    if (rst_n === 1'b1) begin
      model_step();
      observe_step();
      sweep_sample();
    end else if (rst_n === 1'b0) begin
      check(
          updates[0].valid == 1'b0 && updates[1].valid == 1'b0 && updates[2].valid == 1'b0 &&
            updates[3].valid == 1'b0 && !close_valid,
          "output valid in reset");
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    check_cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $error("watchdog: %0d cycles", cycle);
      $display("FAIL tb_lrp_ingress watchdog");
      $finish;
    end
  end

  // STIMULUS
  int unsigned seed;
  string       test_name;
  int unsigned next_buffer;
  int unsigned cfg_id_next;
  int unsigned p_stray;  // per mille
  int unsigned p_missing;
  int unsigned p_events;
  int unsigned p_four_same;
  int unsigned p_spatial;  // per mille of random snapshots with SPATIAL set
  bit          zoom_heavy;

  function automatic bit chance(int unsigned per_mille);
    return ($urandom % 1000) < per_mille;
  endfunction

  function automatic tick_t clamp_tick(int value);
    if (value < 0) return '0;
    if (value > TickMax) return tick_t'(TickMax);
    return tick_t'(value);
  endfunction

  // A snapshot that passes commit validation
  function automatic snapshot_t random_snapshot();
    snapshot_t   s;
    int unsigned range_limit;
    int unsigned span;
    int unsigned pick;
    int unsigned dead_span;
    bit          coarse_windows;
    int          first;
    int          whole;
    s = '0;
    s.valid = 1'b1;
    s.cfg_id = cfg_id_t'(cfg_id_next);
    cfg_id_next = (cfg_id_next % 255) + 1;
    s.binning = (zoom_heavy ? urange(0, 3) != 0 : urange(0, 1) != 0) ? BinningZoom : BinningCoarse;
    s.profile.binning = s.binning;
    s.profile.bin_shift = BinShiftWidth'(urange(0, 4));
    s.profile.zoom_shift = ZoomShiftWidth'(urange(0, 3));
    range_limit = NumBins << s.profile.bin_shift;
    if (range_limit > (1 << TickWidth)) range_limit = 1 << TickWidth;
    s.profile.range_end = range_t'(urange(range_limit / 2, range_limit));
    s.profile.gate_start = tick_t'(chance(300) ? 0 : urange(0, s.profile.range_end / 4));
    s.profile.gate_end = chance(300) ? s.profile.range_end :
        range_t'(urange(s.profile.gate_start + 1, s.profile.range_end));
    s.profile.channel_mask = chance(300) ? '1 : {$urandom, $urandom};
    // the pre-window span follows the field whatever FINE_PILEUP says, even out of its range
    pick = urange(0, 19);
    s.profile.fine_dead_time = (pick < 3) ? 8'd1 : (pick < 6) ? 8'(DeadTimeMax) :
        (pick == 6) ? 8'd0 : (pick == 7) ? 8'(urange(DeadTimeMax + 1, 255)) :
        8'(urange(1, DeadTimeMax));
    s.profile.fine_pileup = s.profile.fine_dead_time inside {[1 : DeadTimeMax]} && chance(500);
    dead_span = int'(s.profile.fine_dead_time) << s.profile.zoom_shift;
    // some coarse frames keep valid windows in their table, which must count nothing
    coarse_windows = chance(200);
    span = SegmentBins << s.profile.zoom_shift;
    for (int c = 0; c < NumChannels; c++) begin
      for (int w = 0; w < NumWindows; w++) begin
        s.windows[c][w].valid = (s.binning == BinningZoom || coarse_windows) && chance(650);
        pick = urange(0, 9);
        if (pick == 0) begin
          s.windows[c][w].start = '0;
        end else if (pick == 1 && dead_span > 1) begin
          s.windows[c][w].start = tick_t'(urange(1, dead_span - 1));
        end else begin
          s.windows[c][w].start =
              tick_t'(urange(0, (s.profile.range_end > span) ? s.profile.range_end - span : 0));
        end
      end
      // overlapping, abutting and close windows on some channels
      first = int'(s.windows[c][0].start);
      pick  = urange(0, 19);
      case (pick)
        0, 1, 2: s.windows[c][1].start = clamp_tick(first + int'(urange(0, span)));
        3: s.windows[c][1].start = clamp_tick(first + int'(span));
        4: s.windows[c][0].start = clamp_tick(int'(s.windows[c][1].start) + int'(span));
        5: s.windows[c][1].start = clamp_tick(first + int'(urange(1, dead_span + 1)));
        default: ;
      endcase
    end
    // shifts mixed over the channels, mostly small because a frame here has few slots
    if (chance(700)) begin
      for (int c = 0; c < NumChannels; c++) begin
        pick = urange(0, 9);
        if (pick < 4) s.shifts[c] = '0;
        else if (pick < 7) s.shifts[c] = shift_t'(1);
        else if (pick < 9) s.shifts[c] = shift_t'(urange(2, 3));
        else s.shifts[c] = shift_t'(urange(4, NumShifts - 1));
      end
    end
    // zero offsets of several ticks, the extremes of o_t and remainders next to half a tick
    if (p_spatial != 0 && chance(p_spatial)) begin
      s.profile.spatial = 1'b1;
      for (int c = 0; c < NumChannels; c++) begin
        pick  = urange(0, 9);
        whole = 64 * (int'(urange(0, 16)) - 8);
        case (pick)
          0: s.offsets[c] = '0;
          1: s.offsets[c] = offset_t'(urange(0, 1) != 0 ? 32767 : -32768);
          2: s.offsets[c] = offset_t'(whole + (urange(0, 1) != 0 ? 31 : 32));
          3: s.offsets[c] = offset_t'(whole - (urange(0, 1) != 0 ? 32 : 33));
          4: s.offsets[c] = offset_t'($urandom);
          default: s.offsets[c] = offset_t'(int'(urange(0, 1280)) - 640);
        endcase
      end
    end
    return s;
  endfunction

  // An event time relative to the start, biased to edges
  function automatic int event_delay(snapshot_t s, int unsigned channel);
    int unsigned pick;
    int w;
    int span;
    int ticks;
    if (s.profile.spatial && chance(300)) begin
      // events that the alignment puts on or just beyond either end of the range
      ticks = aligned_ticks(s.offsets[channel]);
      pick  = urange(0, 4);
      case (pick)
        0: return -ticks;
        1: return -ticks - 1;
        2: return int'(s.profile.range_end) - 1 - ticks;
        3: return int'(s.profile.range_end) - ticks;
        default: return int'(s.profile.gate_end) - 1 - int'(urange(0, 3));
      endcase
    end
    pick = urange(0, 19);
    w = urange(0, 1);
    span = prewin_span(s, channel, w);
    case (pick)
      0: return int'(s.profile.gate_start);
      1: return int'(s.profile.gate_start) - 1;
      2: return int'(s.profile.gate_end) - 1;
      3: return int'(s.profile.gate_end);
      4: return -int'(urange(1, 200));
      5, 10: return int'(s.profile.gate_end) - 1 - int'(urange(0, (1 << s.profile.bin_shift) - 1));
      6: return ((int'(s.profile.range_end) - 1) >> s.profile.bin_shift) << s.profile.bin_shift;
      7: return int'(s.windows[channel][w].start);
      8: return int'(s.windows[channel][w].start) + (SegmentBins << s.profile.zoom_shift) - 1;
      9: return int'(s.windows[channel][w].start) + (SegmentBins << s.profile.zoom_shift);
      11: return int'(s.windows[channel][w].start) - span;
      12: return int'(s.windows[channel][w].start) - span - 1;
      13: return int'(s.windows[channel][w].start) - 1;
      14, 15: return int'(s.windows[channel][w].start) - int'(urange(1, span + 1));
      default: return int'(urange(0, s.profile.range_end + 100));
    endcase
  endfunction

  // Inputs of one cycle, set just after the rising edge
  task automatic next_cycle();
    @(posedge clk);
    #1;
    start_valid = 1'b0;
    ev_valid = '0;
    boundary = 1'b0;
    shot_push = 1'b0;
    shot_close = 1'b0;
    frame_close_valid = 1'b0;
    sweep_drive();
  endtask

  task automatic random_events(snapshot_t s, int start, bit allow_burst);
    int unsigned channel;
    int delay;
    if (allow_burst && chance(p_four_same)) begin
      channel = urange(0, NumChannels - 1);
      delay   = event_delay(s, channel);
      for (int l = 0; l < NumLanes; l++) begin
        ev_valid[l] = 1'b1;
        ev_channel[l] = channel_t'(channel);
        ev_time[l] = clamp_tick(start + delay);
      end
      return;
    end
    for (int l = 0; l < NumLanes; l++) begin
      if (chance(p_events)) begin
        channel = urange(0, NumChannels - 1);
        ev_valid[l] = 1'b1;
        ev_channel[l] = channel_t'(channel);
        ev_time[l] = clamp_tick(start + event_delay(s, channel));
      end
    end
  endtask

  // One frame of slots, with markers and events per the TDC contract and some breaches of it
  task automatic run_frame(input int unsigned reset_after, output bit aborted);
    snapshot_t    s;
    int unsigned  b;
    int unsigned  slots;
    int unsigned  close_delay;
    int unsigned  period;
    int unsigned  fired;
    frame_shots_t shots;
    int unsigned  marker_offset;
    bit           fire;
    bit           has_marker;
    int           start;
    int unsigned  frame_cycles;
    b = next_buffer;
    frame_cycles = 0;
    aborted = 1'b0;
    while (!sweep_done[b]) begin
      next_cycle();
      if (chance(20)) random_events(snapshots[b], urange(0, 4000), 1'b0);
    end
    s = random_snapshot();
    slots = urange(2, 12);
    close_delay = urange(3, 40);
    period = close_delay + 1 + urange(0, 12);
    fired = 0;
    shots = '{fired: '0, complete: '1};
    for (int slot = 0; slot < slots; slot++) begin
      fire = chance(900);
      has_marker = !chance(p_missing);
      marker_offset = urange(1, close_delay);
      start = urange(0, 3000);
      for (int k = 0; k < period; k++) begin
        if (frame_cycles == reset_after) begin
          apply_reset(urange(1, 3));
          aborted = 1'b1;
          return;
        end
        next_cycle();
        frame_cycles++;
        if (slot == 0 && k == 0) begin
          boundary = 1'b1;
          boundary_buffer = buffer_t'(b);
          sweep_done[b] = 1'b0;
          exp_cfg_id[b] = s.cfg_id;
          next_buffer = 1 - b;
        end
        if (slot == 0 && k == 1) snapshots[b] = s;
        if (k == 0) begin
          for (int i = 0; i < NumShifts; i++) begin
            if (selected(slot, shift_t'(i))) begin
              if (fire) shots.fired[i]++;
              else shots.complete[i] = 1'b0;
            end
          end
        end
        if (k == 0 && fire) begin
          shot_push = 1'b1;
          shot_ctx  = '{buffer: buffer_t'(b), cfg_id: s.cfg_id, shot_index: shot_count_t'(slot)};
          fired++;
        end
        if (fire && has_marker && k == marker_offset) begin
          start_valid = 1'b1;
          start_time  = tick_t'(start);
        end else if (chance(p_stray)) begin
          start_valid = 1'b1;
          start_time  = tick_t'(urange(0, 3000));
        end
        // events mostly while the shot is open, a few outside it
        if (fire && k >= marker_offset && k <= close_delay) begin
          random_events(s, start, 1'b1);
        end else if (k > 0 && chance(80)) begin
          random_events(s, start, 1'b0);
        end
        if (k == close_delay) begin
          shot_close = fire;
          if (slot == slots - 1) begin
            frame_close_valid = 1'b1;
            frame_close = '{buffer: buffer_t'(b), shots: shots};
          end
        end
      end
    end
  endtask

  function automatic shift_counts_t all_fired(int unsigned slots);
    shift_counts_t counts;
    for (int i = 0; i < NumShifts; i++) counts[i] = shot_count_t'((slots + (1 << i) - 1) >> i);
    return counts;
  endfunction

  // Four lanes on one channel in every cycle of long shots, all one tick before a window start.
  // Both windows share that start, so both counts pass 65,535 and must hold there.
  task automatic run_saturation_frame();
    snapshot_t   s;
    int unsigned b;
    int unsigned channel;
    int unsigned window_start;
    int          start;
    localparam int unsigned Slots = 90;
    localparam int unsigned CloseDelay = 200;
    localparam int unsigned Period = CloseDelay + 2;
    b = next_buffer;
    while (!sweep_done[b]) next_cycle();
    s = random_snapshot();
    s.binning = BinningZoom;
    s.profile.binning = BinningZoom;
    s.profile.zoom_shift = '0;
    s.profile.fine_dead_time = 8'd1;
    s.profile.gate_start = '0;
    s.profile.gate_end = s.profile.range_end;
    channel = urange(0, NumChannels - 1);
    window_start = urange(1, 500);
    s.profile.channel_mask[channel] = 1'b1;
    s.shifts[channel] = '0;
    for (int w = 0; w < NumWindows; w++) begin
      s.windows[channel][w] = '{valid: 1'b1, start: tick_t'(window_start)};
    end
    for (int slot = 0; slot < Slots; slot++) begin
      start = urange(0, 3000);
      for (int k = 0; k < Period; k++) begin
        next_cycle();
        if (slot == 0 && k == 0) begin
          boundary = 1'b1;
          boundary_buffer = buffer_t'(b);
          sweep_done[b] = 1'b0;
          exp_cfg_id[b] = s.cfg_id;
          next_buffer = 1 - b;
        end
        if (slot == 0 && k == 1) snapshots[b] = s;
        if (k == 0) begin
          shot_push = 1'b1;
          shot_ctx  = '{buffer: buffer_t'(b), cfg_id: s.cfg_id, shot_index: shot_count_t'(slot)};
        end
        if (k == 1) begin
          start_valid = 1'b1;
          start_time  = tick_t'(start);
        end
        if (k >= 1 && k <= CloseDelay) begin
          for (int l = 0; l < NumLanes; l++) begin
            ev_valid[l] = 1'b1;
            ev_channel[l] = channel_t'(channel);
            ev_time[l] = tick_t'(start + window_start - 1);
          end
        end
        if (k == CloseDelay) begin
          shot_close = 1'b1;
          if (slot == Slots - 1) begin
            frame_close_valid = 1'b1;
            frame_close = '{
                buffer: buffer_t'(b),
                shots: '{fired: all_fired(Slots), complete: '1}
            };
          end
        end
      end
    end
  endtask

  task automatic apply_reset(int unsigned length);
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    start_valid = 1'b0;
    ev_valid = '0;
    boundary = 1'b0;
    shot_push = 1'b0;
    shot_close = 1'b0;
    frame_close_valid = 1'b0;
    repeat (length) @(posedge clk);
    #1;
    start_valid = 1'b0;
    ev_valid = '0;
    boundary = 1'b0;
    shot_push = 1'b0;
    shot_close = 1'b0;
    frame_close_valid = 1'b0;
    rst_n = 1'b1;
  endtask

  // The block resets with the ingress, so every frame in flight is dropped on both sides
  task automatic reset_model(longint unsigned reset_cycle);
    longint unsigned low;
    // the counters of the last cycles before the reset may still have been in the pipeline
    low = exp_unattributed_at.size() > 4 ? exp_unattributed_at[exp_unattributed_at.size()-5] : 0;
    check(dut_unattributed <= exp_unattributed && dut_unattributed >= low, $sformatf(
          "unattributed %0d before reset, expected %0d to %0d",
          dut_unattributed,
          low,
          exp_unattributed
          ));
    low = exp_stray_at.size() > 4 ? exp_stray_at[exp_stray_at.size()-5] : 0;
    check(dut_stray <= exp_stray && dut_stray >= low, "stray markers before reset");
    exp_unattributed = 0;
    exp_stray = 0;
    dut_unattributed = 0;
    dut_stray = 0;
    exp_unattributed_at.delete();
    exp_stray_at.delete();
    m_waiting.delete();
    m_open = 1'b0;
    // both buffers are read back after the reset, and every count must read zero
    for (int b = 0; b < NumBuffers; b++) begin
      for (int c = 0; c < NumChannels; c++) begin
        for (int w = 0; w < NumWindows; w++) begin
          if (final_prewin[b][c][w] != 0) cov_prewin_reset++;
          final_prewin[b][c][w] = 0;
        end
        final_oow[b][c] = 0;
      end
      clear_frame(b);
      exp_close_shots[b].delete();
      frame_closed[b] = 1'b0;
      frame_started[b] = 1'b0;
      sweep_pending[b] = 1'b1;
      sweep_done[b] = 1'b0;
    end
    sweep_active = 1'b0;
    probe_pending = 1'b0;
    probe_active = 1'b0;
    next_buffer = 0;
    last_event_cycle = 0;
    cov_resets++;
  endtask

  task automatic run_frames(int unsigned count, bit with_reset);
    bit aborted;
    int unsigned reset_at;
    reset_at = with_reset ? urange(1, count - 1) : count;
    for (int f = 0; f < count; f++) begin
      run_frame((f == reset_at) ? urange(5, 60) : 32'hFFFF_FFFF, aborted);
      if (aborted) reset_model(cycle);
    end
  endtask

  task automatic drain();
    repeat (200) next_cycle();
  endtask

  initial begin
    // the simulator's seed drives the stimulus unless +seed gives one
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    if (!$value$plusargs("spatial=%d", p_spatial)) p_spatial = 0;
    cycle = 0;
    start_checks("tb_lrp_ingress", 20);
    report_cycle = 1'b1;
    cfg_id_next = 1;
    rst_n = 1'bx;
    start_valid = 1'b0;
    start_time = '0;
    ev_valid = '0;
    ev_channel = '0;
    ev_time = '0;
    snapshots = '0;
    boundary = 1'b0;
    boundary_buffer = '0;
    shot_push = 1'b0;
    shot_ctx = '0;
    shot_close = 1'b0;
    frame_close_valid = 1'b0;
    frame_close = '0;
    oow_read_buffer = '0;
    oow_read_channel = '0;
    zoom_heavy = 1'b0;
    exp_cfg_id = '{default: 0};
    #2;
    rst_n = 1'b0;
    apply_reset(3);
    reset_model(cycle);
    cov_resets = 0;

    if (test_name == "all" || test_name == "directed") begin
      // breaches of the contract and edges, densely
      p_stray = 60;
      p_missing = 200;
      p_events = 500;
      p_four_same = 150;
      zoom_heavy = 1'b1;
      run_frames(300, 1'b0);
      run_saturation_frame();
      run_frames(4, 1'b0);
    end
    if (test_name == "all" || test_name == "random") begin
      // random traffic with random snapshots and resets in the middle of frames
      p_stray = 10;
      p_missing = 50;
      p_events = 700;
      p_four_same = 30;
      zoom_heavy = 1'b0;
      for (int round = 0; round < 6; round++) run_frames(150, 1'b1);
    end
    drain();
    check(dut_unattributed == exp_unattributed, $sformatf(
          "unattributed %0d, expected %0d", dut_unattributed, exp_unattributed));
    check(dut_stray == exp_stray, $sformatf("stray markers %0d, expected %0d", dut_stray, exp_stray
          ));

    // every directed case must have happened
    check(cov_gate_start_edge > 0, "no event on the gate start");
    check(cov_gate_end_edge > 0, "no event on the gate end");
    check(cov_negative > 0, "no event before the start");
    check(cov_last_bin > 0, "no event in the last bin of the range");
    check(cov_stray > 0, "no stray marker");
    check(cov_missed > 0, "no missed marker");
    check(cov_unattributed > 0, "no unattributed event");
    check(cov_overlap > 0, "no event in overlapping windows");
    check(cov_fallback > 0, "no coarse fallback in a zoom frame");
    check(cov_window1 > 0, "no event in window 1");
    check(cov_oow > 0, "no out-of-window event");
    check(cov_four_same > 0, "no four events on one channel and bin");
    check(cov_marker_cycle_events > 0, "no event in a marker cycle");
    check(cov_close_cycle_events > 0, "no event in a close cycle");
    check(cov_masked > 0, "no event on a disabled channel");
    check(test_name == "directed" || cov_resets > 0, "no reset in traffic");
    check(cov_prewin > 0, "no pre-window event");
    check(cov_prewin_low_edge > 0, "no event on the first tick of a span");
    check(cov_prewin_below > 0, "no event one tick before a span");
    check(cov_prewin_top_edge > 0, "no event one tick before a window");
    check(cov_prewin_at_start > 0, "no event on a window start after a span");
    check(cov_prewin_clipped > 0, "no event in a clipped span");
    check(cov_prewin_no_span > 0, "no event before a window at delay 0");
    check(cov_prewin_both > 0, "no event in both spans");
    check(cov_prewin_gated > 0, "no gated event in a span");
    check(cov_prewin_accepted > 0, "no accepted event in a span");
    check(cov_prewin_oow > 0, "no out-of-window event in a span");
    check(cov_prewin_masked > 0, "no event of a disabled channel in a span");
    check(cov_prewin_coarse > 0, "no event in a span of a coarse frame");
    check(cov_prewin_four > 0, "no four lanes on one pre-window count");
    check(cov_prewin_abutting > 0, "no event before a window that abuts the other");
    check(test_name == "random" || cov_prewin_saturated > 0, "no saturated pre-window count");
    check(cov_prewin_dead_min > 0, "no pre-window event at fine dead time 1");
    check(cov_prewin_dead_max > 0, "no pre-window event at fine dead time 127");
    check(cov_prewin_cleared > 0, "no boundary read of a buffer that had pre-window counts");
    check(test_name == "directed" || cov_prewin_reset > 0,
          "no reset with pre-window counts standing");
    check(cov_unselected > 0, "no event on a slot not selected for its enabled channel");
    for (int l = 0; l < NumLanes; l++) begin
      check(cov_unselected_lane[l] > 0, $sformatf("no unselected event on lane %0d", l));
    end
    check(cov_selected_shift > 0, "no event on a selected slot of a channel with a shift");
    check(cov_unselected_window > 0, "no unselected event inside a window");
    check(cov_unselected_oow > 0, "no unselected event outside both windows");
    check(cov_unselected_prewin > 0, "no unselected event in a pre-window span");
    check(test_name == "random" || cov_unselected_four > 0,
          "no four lanes with one unselected event");
    if (p_spatial != 0) begin
      check(cov_unselected_aligned > 0, "no unselected event of an aligned channel");
      check(cov_aligned_moved > 0, "no event moved by its alignment");
      check(cov_aligned_first > 0, "no aligned event on delay 0");
      check(cov_aligned_last > 0, "no aligned event on the last tick of the range");
      check(cov_aligned_below > 0, "no event aligned below delay 0");
      check(cov_aligned_past > 0, "no event aligned past the range end");
      check(cov_aligned_windowed > 0, "no windowed event in a SPATIAL frame");
    end

    $display("tb_lrp_ingress: %0d frames, %0d updates, %0d resets", cov_frames, cov_updates,
             cov_resets);
    $display("tb_lrp_ingress: %0d stray, %0d missed, %0d unattributed, %0d out of window",
             cov_stray, cov_missed, cov_unattributed, cov_oow);
    $display("tb_lrp_ingress: %0d overlap, %0d fallback, %0d four on one bin, %0d last bin",
             cov_overlap, cov_fallback, cov_four_same, cov_last_bin);
    $display("tb_lrp_ingress: %0d pre-window, %0d in both spans, %0d clipped, %0d saturated",
             cov_prewin, cov_prewin_both, cov_prewin_clipped, cov_prewin_saturated);
    $display("tb_lrp_ingress: %0d boundary reads after counts, %0d counts standing at reset",
             cov_prewin_cleared, cov_prewin_reset);
    $display("tb_lrp_ingress: %0d aligned, %0d moved, %0d on delay 0, %0d on the last tick",
             cov_aligned, cov_aligned_moved, cov_aligned_first, cov_aligned_last);
    $display("tb_lrp_ingress: %0d gated below delay 0 and %0d past the range by alignment",
             cov_aligned_below, cov_aligned_past);
    $display("tb_lrp_ingress: %0d unselected, %0d in a window, %0d out of window, %0d in a span",
             cov_unselected, cov_unselected_window, cov_unselected_oow, cov_unselected_prewin);
    $display("tb_lrp_ingress: %0d unselected on four lanes, %0d aligned", cov_unselected_four,
             cov_unselected_aligned);
    finish_checks();
  end

endmodule
