// Register file, sequencer and ingress at small sizes with free APB, TDC and buffer traffic.
module lrp_cfgchain_formal
  import lrp_pkg::*;
  import lrp_regs_pkg::*;
#(
    parameter int unsigned MinFrameCycles = 4,
    parameter int unsigned WindowCycles = 8,
    parameter int unsigned RingDepth = 4,
    parameter bit GuideApb = 1'b0  // covers: full-strobe writes to the sequencing words only
) (
    input logic                                                  clk_i,
    input logic                                                  rst_ni,
    input logic             [ApbAddrWidth-1:0]                   paddr_i,
    input logic                                                  psel_i,
    input logic                                                  penable_i,
    input logic                                                  pwrite_i,
    input logic             [ApbDataWidth-1:0]                   pwdata_i,
    input logic             [             3:0]                   pstrb_i,
    input logic                                                  tdc_start_valid_i,
    input logic             [   TickWidth-1:0]                   tdc_start_time_i,
    input logic             [    NumLanes-1:0]                   tdc_ev_valid_i,
    input logic             [    NumLanes-1:0][ChannelWidth-1:0] tdc_ev_channel_i,
    input logic             [    NumLanes-1:0][   TickWidth-1:0] tdc_ev_time_i,
    input window_table_t                                         auto_windows_i,
    input shift_table_t                                          auto_shifts_i,
    input shift_table_t     [ NumProfiles-1:0]                   adapt_state_i,
    input logic             [  NumBuffers-1:0]                   drain_done_i,
    input logic                                                  frame_done_valid_i,
    input buffer_t                                               frame_done_buffer_i,
    input logic                                                  init_rise_i,
    input hist_counts_t     [  NumBuffers-1:0]                   hist_counts_i,
    input logic                                                  desc_ready_i,
    input logic                                                  load_result_valid_i,
    input dma_load_result_t                                      load_result_i,
    input dma_error_t                                            dma_error_i
);
  localparam logic [3:0] FullStrobe = 4'hF;
  localparam int unsigned IntervalWidth = PeriodWidth + 1;
  localparam int unsigned SinceWidth = PeriodWidth + 2;

  localparam logic [1:0] PhaseIdle = 2'd0;
  localparam logic [1:0] PhaseRunning = 2'd1;
  localparam logic [1:0] PhaseClosing = 2'd2;
  localparam logic [1:0] PhaseClosed = 2'd3;

  typedef logic [IntervalWidth-1:0] interval_t;
  typedef logic [SinceWidth-1:0] since_t;

  // Short frames, so that the covers reach several boundaries
  defparam u_regs.u_bank.u_validate.MinFrameCycles = MinFrameCycles;

  // UNITS
  logic                                                              pready;
  logic                   [    ApbDataWidth-1:0]                     prdata;
  logic                                                              pslverr;
  logic                                                              irq;
  logic                                                              enable_next;
  channel_mask_t                                                     first_gates_next;
  logic                                                              cfg_valid;
  logic                   [  SafetyCapWidth-1:0]                     safety_cap;
  profile_t                                                          next_profile;
  snapshot_t                                                         next_snapshot;
  snapshot_t              [      NumBuffers-1:0]                     snapshots;
  frame_flags_t           [      NumBuffers-1:0]                     frame_flags;
  dma_ctrl_t                                                         dma_ctrl;
  logic                                                              desc_valid;
  dma_desc_t                                                         desc;
  logic                                                              boundary;
  buffer_t                                                           boundary_buffer;
  logic                                                              held;
  buffer_state_e          [      NumBuffers-1:0]                     buffer_state;
  logic                                                              init_done;
  frame_done_t                                                       frame_done;
  logic                                                              laser_trig;
  channel_mask_t                                                     spad_gate;
  logic                                                              frame_sync;
  logic                                                              shot_push;
  shot_ctx_t                                                         shot_ctx;
  logic                                                              shot_close;
  logic                                                              frame_close_valid;
  frame_close_t                                                      frame_close;
  shot_counts_t                                                      shot_counts;
  hist_update_t           [        NumLanes-1:0]                     updates;
  logic                                                              close_valid;
  frame_close_t                                                      close;
  logic                   [OutOfWindowWidth-1:0]                     oow_read_count;
  logic                   [      NumWindows-1:0][PreWindowWidth-1:0] prewin_read_counts;
  ingress_counts_t                                                   ingress_counts;
  ingress_global_counts_t                                            ingress_global_counts;
  adapt_next_t                                                       adapt_next;

  lrp_regs u_regs (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .paddr_i                (paddr_i),
      .psel_i                 (psel_i),
      .penable_i              (penable_i),
      .pwrite_i               (pwrite_i),
      .pwdata_i               (pwdata_i),
      .pstrb_i                (pstrb_i),
      .pprot_i                (3'b000),
      .pready_o               (pready),
      .prdata_o               (prdata),
      .pslverr_o              (pslverr),
      .irq_o                  (irq),
      .enable_next_o          (enable_next),
      .first_gates_next_o     (first_gates_next),
      .cfg_valid_o            (cfg_valid),
      .safety_cap_o           (safety_cap),
      .next_profile_o         (next_profile),
      .auto_windows_i         (auto_windows_i),
      .adapt_next_o           (adapt_next),
      .auto_shifts_i          (auto_shifts_i),
      .adapt_state_i          (adapt_state_i),
      .next_snapshot_o        (next_snapshot),
      .snapshots_o            (snapshots),
      .boundary_i             (boundary),
      .boundary_buffer_i      (boundary_buffer),
      .held_i                 (held),
      .buffer_state_i         (buffer_state),
      .init_done_i            (init_done),
      .frame_done_i           (frame_done),
      .shot_counts_i          (shot_counts),
      .ingress_counts_i       (ingress_counts),
      .ingress_global_counts_i(ingress_global_counts),
      .hist_counts_i          (hist_counts_i),
      .frame_flags_o          (frame_flags),
      .ecc_events_i           ('0),
      .ecc_capture_i          ('0),
      .ecc_ue_flags_i         ('0),
      .ecc_inject_o           (),
      .ecc_inject_fired_i     (1'b0),
      .dma_ctrl_o             (dma_ctrl),
      .desc_valid_o           (desc_valid),
      .desc_ready_i           (desc_ready_i),
      .desc_o                 (desc),
      .load_result_valid_i    (load_result_valid_i),
      .load_result_i          (load_result_i),
      .dma_error_i            (dma_error_i),
      .age_lower_hist_i       ('0),
      .age_higher_hist_i      ('0),
      .age_lower_points_i     ('0),
      .age_higher_points_i    ('0)
  );

  lrp_shot #(
      .WindowCycles(WindowCycles),
      .RingDepth   (RingDepth)
  ) u_shot (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .enable_next_i      (enable_next),
      .cfg_valid_i        (cfg_valid),
      .init_done_i        (init_done),
      .buffer_state_i     (buffer_state),
      .frame_done_i       (frame_done),
      .first_gates_next_i (first_gates_next),
      .next_snapshot_i    (next_snapshot),
      .safety_cap_i       (safety_cap),
      .laser_trig_o       (laser_trig),
      .spad_gate_o        (spad_gate),
      .frame_sync_o       (frame_sync),
      .boundary_o         (boundary),
      .zoom_boundary_o    (),
      .boundary_buffer_o  (boundary_buffer),
      .held_o             (held),
      .shot_push_o        (shot_push),
      .shot_ctx_o         (shot_ctx),
      .shot_close_o       (shot_close),
      .frame_close_valid_o(frame_close_valid),
      .frame_close_o      (frame_close),
      .shot_counts_o      (shot_counts)
  );

  lrp_ingress u_ingress (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .tdc_start_valid_i   (tdc_start_valid_i),
      .tdc_start_time_i    (tdc_start_time_i),
      .tdc_ev_valid_i      (tdc_ev_valid_i),
      .tdc_ev_channel_i    (tdc_ev_channel_i),
      .tdc_ev_time_i       (tdc_ev_time_i),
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
      .oow_read_buffer_i   ('0),
      .oow_read_channel_i  ('0),
      .oow_read_count_o    (oow_read_count),
      .prewin_read_counts_o(prewin_read_counts),
      .counts_o            (ingress_counts),
      .global_counts_o     (ingress_global_counts)
  );

  lrp_cfgchain_check u_check (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .boundary_i         (boundary),
      .boundary_buffer_i  (boundary_buffer),
      .next_snapshot_i    (next_snapshot),
      .snapshots_i        (snapshots),
      .buffer_state_i     (buffer_state),
      .laser_trig_i       (laser_trig),
      .spad_gate_i        (spad_gate),
      .shot_ctx_i         (shot_ctx),
      .shot_counts_i      (shot_counts),
      .frame_close_valid_i(frame_close_valid),
      .frame_close_i      (frame_close),
      .updates_i          (updates),
      .close_valid_i      (close_valid),
      .close_i            (close)
  );

  // HISTOGRAM BUFFERS
  // A buffer accumulates from its boundary, drains from the ingress close, is processed once its
  // drain is done and is free again in the cycle after its frame done.
  buffer_state_e [NumBuffers-1:0] state_q;
  logic                           init_done_q;

  assign buffer_state = state_q;
  assign init_done = init_done_q;
  assign frame_done = '{
          valid: frame_done_valid_i,
          buffer: frame_done_buffer_i,
          point_count: '0,
          dma_error: 1'b0,
          dump_written: 1'b0,
          dump_format: DumpRaw,
          dump_cut: 1'b0,
          dump_length: '0
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= {NumBuffers{BufferFree}};
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= init_done_q || init_rise_i;
      for (int b = 0; b < NumBuffers; b++) begin
        if (boundary && boundary_buffer == buffer_t'(b)) begin
          state_q[b] <= BufferAccumulating;
        end else if (close_valid && close.buffer == buffer_t'(b)) begin
          state_q[b] <= BufferDraining;
        end else if (state_q[b] == BufferDraining && drain_done_i[b]) begin
          state_q[b] <= BufferProcessing;
        end else if (frame_done_valid_i && frame_done_buffer_i == buffer_t'(b)) begin
          state_q[b] <= BufferFree;
        end
      end
    end
  end

  // PROFILE THAT A FRAME CAN RUN
  // What validation guarantees of an accepted profile and the sequencer relies on
  function automatic logic runnable(profile_t profile);
    logic signed [IntervalWidth:0] min_period;
    logic [CycleFieldWidth:0] span;
    min_period = $signed({2'b00, profile.period_cyc}) -
        (profile.dither_enable ? $signed({2'b00, profile.dither_amplitude}) : 0);
    span = (CycleFieldWidth + 1)'(profile.spad_off_cyc)
        + (CycleFieldWidth + 1)'(profile.tdc_bound_cyc);
    return profile.shots != '0 && profile.spad_on_cyc < profile.spad_off_cyc
        && min_period > $signed(
        {4'b0000, span}
    );
  endfunction

  // Bit s set when the slot index is a multiple of 2**s
  function automatic logic [NumShifts-1:0] level_of(shot_count_t index);
    logic [NumShifts-1:0] level;
    for (int k = 0; k < NumShifts; k++) begin
      level[k] = slot_selected(index, shift_t'(k));
    end
    return level;
  endfunction

  function automatic channel_mask_t selected_channels(channel_mask_t mask, shift_table_t shifts,
                                                      shot_count_t index);
    channel_mask_t selected;
    for (int c = 0; c < NumChannels; c++) begin
      selected[c] = mask[c] && slot_selected(index, shifts[c]);
    end
    return selected;
  endfunction

`ifdef FORMAL
  logic started_q = 1'b0;
  logic running_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    running_q <= started_q && rst_ni;
  end

  // APB4 SEQUENCING
  // A transfer holds its address, direction, data and strobes from its setup cycle until its
  // completion, because the register file samples them in the setup cycle.
  logic                    psel_q;
  logic                    penable_q;
  logic                    pready_q;
  logic [ApbAddrWidth-1:0] paddr_q;
  logic                    pwrite_q;
  logic [ApbDataWidth-1:0] pwdata_q;
  logic [             3:0] pstrb_q;
  logic                    in_transfer;
  logic                    apb_legal;

  always_ff @(posedge clk_i) begin
    psel_q    <= psel_i && rst_ni;
    penable_q <= penable_i && rst_ni;
    pready_q  <= pready;
    paddr_q   <= paddr_i;
    pwrite_q  <= pwrite_i;
    pwdata_q  <= pwdata_i;
    pstrb_q   <= pstrb_i;
  end

  assign in_transfer = psel_q && !(penable_q && pready_q);
  assign apb_legal = (penable_i == in_transfer) && (!in_transfer || (psel_i
      && paddr_i == paddr_q && pwrite_i == pwrite_q && pwdata_i == pwdata_q && pstrb_i == pstrb_q));

  // ENVIRONMENT
  // Reset is asserted in the first cycle and released for the rest of the trace. A frame done
  // comes only for a buffer in processing.
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
      assume (!psel_i);
    end else begin
      assume (rst_ni);
      assume (apb_legal);
    end
    if (frame_done_valid_i) begin
      assume (state_q[frame_done_buffer_i] == BufferProcessing);
    end
    if (GuideApb && psel_i) begin
      assume (pwrite_i && pstrb_i == FullStrobe);
      assume (paddr_i[ApbAddrWidth-1:2] inside {RegCtrl, RegCommit, RegMode} || in_block(
          paddr_i[ApbAddrWidth-1:2], BlockProfileA
      ));
    end
  end

  // REGISTER FILE LEMMAS
  // The validation pipeline sees a shadow that holds still while a commit waits, so its stages
  // agree with the shadow by the time the commit is decided.
  logic       commit_waiting;
  logic [3:0] commit_count;

  assign commit_waiting = u_regs.pending_q && u_regs.commit_q;
  assign commit_count   = 4'(u_regs.commit_count_q);

  always_comb begin
    if (started_q) begin
      assert (u_regs.pending_q == in_transfer);
      if (in_transfer) begin
        assert (u_regs.commit_q == (pwrite_q && paddr_q[ApbAddrWidth-1:2] == RegCommit
                                    && pstrb_q == FullStrobe && pwdata_q[0]));
      end
      if (commit_waiting) begin
        assert (commit_count <= 4'(CommitCycles));
        assert (!u_regs.ready_q || commit_count == 4'(CommitCycles));
        for (int p = 0; p < 2; p++) begin
          assert (u_regs.u_bank.u_validate.first_q[p].checked ==
                  u_regs.u_bank.u_validate.first_d[p].checked);
          assert (u_regs.u_bank.u_validate.first_q[p].spad_late ==
                  u_regs.u_bank.u_validate.first_d[p].spad_late);
          assert (u_regs.u_bank.u_validate.first_q[p].zero_shots ==
                  u_regs.u_bank.u_validate.first_d[p].zero_shots);
          assert (u_regs.u_bank.u_validate.first_q[p].field_range ==
                  u_regs.u_bank.u_validate.first_d[p].field_range);
          assert (u_regs.u_bank.u_validate.first_q[p].min_period ==
                  u_regs.u_bank.u_validate.first_d[p].min_period);
          assert (u_regs.u_bank.u_validate.first_q[p].slot_span ==
                  u_regs.u_bank.u_validate.first_d[p].slot_span);
          if (commit_count >= 4'd1) begin
            assert (u_regs.u_bank.u_validate.second_q[p].checked ==
                    u_regs.u_bank.u_validate.second_d[p].checked);
            assert (u_regs.u_bank.u_validate.second_q[p].spad_late ==
                    u_regs.u_bank.u_validate.second_d[p].spad_late);
            assert (u_regs.u_bank.u_validate.second_q[p].zero_shots ==
                    u_regs.u_bank.u_validate.second_d[p].zero_shots);
            assert (u_regs.u_bank.u_validate.second_q[p].field_range ==
                    u_regs.u_bank.u_validate.second_d[p].field_range);
            assert (u_regs.u_bank.u_validate.second_q[p].slot_short ==
                    u_regs.u_bank.u_validate.second_d[p].slot_short);
          end
          if (commit_count >= 4'd2) begin
            assert (u_regs.u_bank.u_validate.third_q[p].checked ==
                    u_regs.u_bank.u_validate.third_d[p].checked);
            assert (u_regs.u_bank.u_validate.third_q[p].spad_late ==
                    u_regs.u_bank.u_validate.third_d[p].spad_late);
            assert (u_regs.u_bank.u_validate.third_q[p].zero_shots ==
                    u_regs.u_bank.u_validate.third_d[p].zero_shots);
            assert (u_regs.u_bank.u_validate.third_q[p].field_range ==
                    u_regs.u_bank.u_validate.third_d[p].field_range);
            assert (u_regs.u_bank.u_validate.third_q[p].slot_short ==
                    u_regs.u_bank.u_validate.third_d[p].slot_short);
          end
          if (commit_count >= 4'd3) begin
            assert (u_regs.u_bank.u_validate.failing_q[p][ReasonSpadLate] ==
                    u_regs.u_bank.u_validate.failing_d[p][ReasonSpadLate]);
            assert (u_regs.u_bank.u_validate.failing_q[p][ReasonSlotShort] ==
                    u_regs.u_bank.u_validate.failing_d[p][ReasonSlotShort]);
            assert (u_regs.u_bank.u_validate.failing_q[p][ReasonZeroShots] ==
                    u_regs.u_bank.u_validate.failing_d[p][ReasonZeroShots]);
            assert (u_regs.u_bank.u_validate.failing_q[p][ReasonFieldRange] ==
                    u_regs.u_bank.u_validate.failing_d[p][ReasonFieldRange]);
          end
        end
        if (commit_count >= 4'd4 && u_regs.u_bank.u_validate.reason_q == ReasonNone) begin
          for (int p = 0; p < 2; p++) begin
            assert (!u_regs.u_bank.u_validate.failing_q[p][ReasonSpadLate]);
            assert (!u_regs.u_bank.u_validate.failing_q[p][ReasonSlotShort]);
            assert (!u_regs.u_bank.u_validate.failing_q[p][ReasonZeroShots]);
            assert (!u_regs.u_bank.u_validate.failing_q[p][ReasonFieldRange]);
          end
        end
      end
      if (u_regs.u_bank.cfg_valid_q) begin
        assert (u_regs.u_bank.committed_q.mode != mode_e'(2'd3));
        assert (runnable(u_regs.u_bank.committed_q.profile_a));
        if (u_regs.u_bank.committed_q.mode == ModeInterleave) begin
          assert (runnable(u_regs.u_bank.committed_q.profile_b));
        end
      end
      assert (u_regs.u_bank.next_is_b_q == (u_regs.u_bank.committed_q.mode == ModeInterleave
                                            && u_regs.u_bank.profile_b_next_q));
      assert (u_regs.u_bank.next_profile_q == (u_regs.u_bank.next_is_b_q ?
          u_regs.u_bank.committed_q.profile_b : u_regs.u_bank.committed_q.profile_a));
      for (int b = 0; b < NumBuffers; b++) begin
        if (u_check.phase_q[b] != PhaseIdle) begin
          assert (snapshots[b].valid && runnable(snapshots[b].profile));
        end
      end
    end
  end

  // SEQUENCER LEMMAS
  // The sequencer's counters agree with the slots seen on its counter port, and the copy of
  // the running frame agrees with the snapshot of its buffer.
  profile_t  frame_profile;
  buffer_t   current;
  interval_t interval;
  since_t    since_slot;
  logic [CycleFieldWidth:0] frame_close_cycles;

  assign current = u_check.current_q;
  assign frame_profile = snapshots[current].profile;
  assign interval = u_shot.base_q + interval_t'(u_shot.dither_q);
  assign since_slot = u_check.since_now + 1'b1;
  assign frame_close_cycles = (CycleFieldWidth + 1)'(frame_profile.spad_off_cyc)
      + (CycleFieldWidth + 1)'(frame_profile.tdc_bound_cyc);

  always_comb begin
    if (started_q) begin
      // Frame bookkeeping
      if (!u_check.any_frame_q) begin
        assert (current == '0 && !u_check.any_trigger_q);
        for (int b = 0; b < NumBuffers; b++) begin
          assert (u_check.phase_q[b] == PhaseIdle);
        end
      end else begin
        assert (u_check.phase_q[current] != PhaseIdle);
        assert (u_check.phase_q[~current] != PhaseRunning);
      end
      if (u_check.any_trigger_q) begin
        assert (u_check.phase_q[u_check.trigger_tag_q.buffer] != PhaseIdle);
      end

      assert (u_shot.running_q != u_shot.candidate_q || !u_check.boundary_q && !u_shot.running_q
              && !u_check.any_frame_q);
      assert (!u_shot.boundary_q || u_shot.candidate_q);
      assert (!u_shot.slot_q || u_shot.running_q);
      assert (u_shot.next_buffer_q == (u_check.any_frame_q ? ~current : '0));
      if (!u_shot.running_q) begin
        assert (!u_shot.pending_q && !u_shot.slot_q && !u_shot.fired_q && !u_shot.closing_q);
        assert (!u_shot.frame_close_q && !u_shot.shot_close_q);
        assert (!u_check.any_frame_q || u_check.phase_q[current] >= PhaseClosing);
      end else begin
        assert (u_check.any_frame_q && u_shot.frame_buffer_q == current);
        assert (u_shot.frame_q.shots == frame_profile.shots);
        assert (u_shot.frame_q.period_cyc == frame_profile.period_cyc);
        assert (u_shot.frame_q.dither_enable == frame_profile.dither_enable);
        assert (u_shot.frame_q.dither_amplitude == frame_profile.dither_amplitude);
        assert (u_shot.frame_q.channel_mask == frame_profile.channel_mask);
        assert (u_shot.frame_q.spad_on_cyc == frame_profile.spad_on_cyc);
        assert (u_shot.frame_q.spad_off_cyc == frame_profile.spad_off_cyc);
        assert (u_shot.frame_q.tdc_bound_cyc == frame_profile.tdc_bound_cyc);
        assert (u_shot.frame_q.close_cyc == frame_close_cycles);
        assert (u_shot.frame_q.last_index == frame_profile.shots - 1'b1);
        assert (u_shot.frame_q.cfg_id == u_check.frame_id_q[current]);
        assert (u_shot.frame_q.shifts == snapshots[current].shifts);
        assert (u_shot.slot_index_q == u_check.slots_now);
        assert (u_shot.fired_count_q == u_check.fired_now);
        assert (u_shot.missed_q == u_check.missed_now);
        assert (u_shot.next_level_q == level_of(u_shot.slot_index_q));
        assert (u_shot.shot_level_q == level_of(u_shot.slot_index_q - 1'b1));
        assert (u_shot.slot_index_q != '0 && u_shot.slot_index_q <= frame_profile.shots);
        assert (u_shot.last_q == (u_shot.slot_index_q == frame_profile.shots));
        assert (u_shot.fired_q == u_check.last_fired_now);
        assert (u_shot.base_q == (frame_profile.dither_enable ?
            interval_t'(frame_profile.period_cyc) - interval_t'(frame_profile.dither_amplitude) :
            interval_t'(frame_profile.period_cyc)));
        assert (u_shot.dither_q <= (frame_profile.dither_enable ?
            {frame_profile.dither_amplitude, 1'b0} : '0));
        assert (u_shot.pending_q == (u_check.since_now == '0));
        assert (since_t'(since_slot) <= since_t'(interval));
        if (!u_shot.pending_q) begin
          assert (u_shot.remaining_q == interval - interval_t'(since_slot) - 1'b1);
        end
        assert (u_shot.ahead_q == interval_t'(since_slot) + 1'b1);
        assert (u_shot.closing_q == (since_slot < since_t'(frame_close_cycles)));
        assert ((u_check.phase_q[current] == PhaseRunning) ==
                (!u_shot.last_q || since_slot <= since_t'(frame_close_cycles)));
      end

      // Latest trigger
      assert (!u_check.any_trigger_q || u_check.any_frame_q);
      if (u_shot.running_q && u_shot.fired_q) begin
        assert (u_check.any_trigger_q && u_check.since_trigger_q == since_slot);
        assert (u_check.trigger_tag_q.buffer == current);
        assert (u_check.trigger_tag_q.cfg_id == u_check.frame_id_q[current]);
        assert (u_check.trigger_close_q == frame_close_cycles);
        assert (u_check.trigger_profile_q.spad_on_cyc == frame_profile.spad_on_cyc);
        assert (u_check.trigger_profile_q.spad_off_cyc == frame_profile.spad_off_cyc);
        assert (u_check.trigger_profile_q.channel_mask == frame_profile.channel_mask);
        assert (u_check.trigger_tag_q.slot == u_shot.slot_index_q - 1'b1);
        assert (u_check.trigger_gates_q == selected_channels(
            frame_profile.channel_mask, snapshots[current].shifts, u_check.trigger_tag_q.slot
        ));
      end else if (u_check.any_trigger_q) begin
        assert (u_check.since_trigger_q > since_t'(u_check.trigger_close_q));
        assert (u_check.trigger_profile_q.spad_off_cyc <= u_check.trigger_close_q);
      end
    end
  end

  // INGRESS LEMMAS
  // At most one shot is in the ingress, the latest trigger, and every lane stage carries the
  // tag of the shot that was open when its event was attributed.
  logic shot_in_ingress;

  assign shot_in_ingress = u_ingress.queue_count_q != '0 || u_ingress.open_q;

  always_comb begin
    if (started_q) begin
      assert (u_ingress.queue_count_q <= 1);
      assert (!(u_ingress.queue_count_q != '0 && u_ingress.open_q));
      assert (shot_in_ingress == u_check.attributed.valid);
      if (u_ingress.queue_count_q != '0) begin
        assert (u_ingress.queue_q[0].buffer == u_check.trigger_tag_q.buffer);
        assert (u_ingress.queue_q[0].cfg_id == u_check.trigger_tag_q.cfg_id);
        assert (u_ingress.queue_q[0].slot == (NumShifts - 1)'(u_check.trigger_tag_q.slot));
      end
      if (u_ingress.open_q) begin
        assert (u_ingress.open_tag_q.buffer == u_check.trigger_tag_q.buffer);
        assert (u_ingress.open_tag_q.cfg_id == u_check.trigger_tag_q.cfg_id);
        assert (u_ingress.open_tag_q.slot == (NumShifts - 1)'(u_check.trigger_tag_q.slot));
      end
      assert (u_ingress.push_q == (u_check.any_trigger_q && u_check.since_trigger_q == 1));
      assert (u_ingress.close_q == (u_check.attributed.valid
                                    && u_check.since_trigger_q == u_check.trigger_close_q + 1'b1));
      if (u_check.attributed.valid) begin
        assert (u_check.phase_q[u_check.trigger_tag_q.buffer] inside {PhaseRunning, PhaseClosing});
        assert (u_check.frame_id_q[u_check.trigger_tag_q.buffer] == u_check.trigger_tag_q.cfg_id);
      end

      // Lane stages
      if (|u_ingress.lane_valid_q) begin
        assert (u_check.tag_q[1].valid && u_ingress.lane_buffer_q == u_check.tag_q[1].buffer
                && u_ingress.lane_cfg_id_q == u_check.tag_q[1].cfg_id
                && u_ingress.lane_slot_q == (NumShifts - 1)'(u_check.tag_q[1].slot));
      end
      for (int k = 1; k <= 4; k++) begin
        if (u_check.tag_q[k].valid) begin
          assert (u_check.phase_q[u_check.tag_q[k].buffer] inside {PhaseRunning, PhaseClosing});
          assert (u_check.frame_id_q[u_check.tag_q[k].buffer] == u_check.tag_q[k].cfg_id);
        end
      end

      // Close pipeline
      assert (u_ingress.frame_close_valid_q == u_check.close_q[0].valid);
      if (u_check.close_q[0].valid) begin
        assert (u_ingress.frame_close_q == u_check.close_q[0].close);
      end
      for (int j = 1; j < 6; j++) begin
        assert (u_ingress.close_valid_pipe_q[j-1] == u_check.close_q[j].valid);
        if (u_check.close_q[j].valid) begin
          assert (u_ingress.close_pipe_q[j-1] == u_check.close_q[j].close);
        end
      end
      for (int j = 0; j < 6; j++) begin
        if (u_check.close_q[j].valid) begin
          assert (u_check.phase_q[u_check.close_q[j].close.buffer] == PhaseClosing);
          for (int k = 1; k <= 4; k++) begin
            if (k < j) begin
              assert (!(u_check.tag_q[k].valid
                        && u_check.tag_q[k].buffer == u_check.close_q[j].close.buffer));
            end
          end
          if (j > 0) begin
            assert (!(u_check.attributed.valid
                      && u_check.trigger_tag_q.buffer == u_check.close_q[j].close.buffer));
          end
          for (int i = 0; i < 6; i++) begin
            if (i != j && u_check.close_q[i].valid) begin
              assert (u_check.close_q[i].close.buffer != u_check.close_q[j].close.buffer);
            end
          end
        end
      end
      for (int b = 0; b < NumBuffers; b++) begin
        if (u_check.phase_q[b] == PhaseClosing) begin
          assert (u_check.close_q[0].valid && u_check.close_q[0].close.buffer == buffer_t'(b)
                  || u_check.close_q[1].valid && u_check.close_q[1].close.buffer == buffer_t'(b)
                  || u_check.close_q[2].valid && u_check.close_q[2].close.buffer == buffer_t'(b)
                  || u_check.close_q[3].valid && u_check.close_q[3].close.buffer == buffer_t'(b)
                  || u_check.close_q[4].valid && u_check.close_q[4].close.buffer == buffer_t'(b)
                  || u_check.close_q[5].valid && u_check.close_q[5].close.buffer == buffer_t'(b));
        end
        if (u_check.phase_q[b] inside {PhaseRunning, PhaseClosing}) begin
          assert (state_q[b] == BufferAccumulating);
        end else begin
          assert (state_q[b] != BufferAccumulating);
        end
        if (u_check.phase_q[b] == PhaseIdle) begin
          assert (state_q[b] == BufferFree);
        end
      end
    end
  end

  // Lane stages, one lane at a time
  for (genvar l = 0; l < NumLanes; l++) begin : gen_lane
    always_comb begin
      if (started_q) begin
        if (u_ingress.gen_lane[l].u_lane.delay_valid_q) begin
          assert (u_check.tag_q[2].valid
                  && u_ingress.gen_lane[l].u_lane.delay_buffer_q == u_check.tag_q[2].buffer
                  && u_ingress.gen_lane[l].u_lane.delay_cfg_id_q == u_check.tag_q[2].cfg_id);
          assert (u_ingress.gen_lane[l].u_lane.delay_cfg_q.enabled ==
                  (snapshots[u_check.tag_q[2].buffer].profile.channel_mask[
                  u_ingress.gen_lane[l].u_lane.delay_channel_q] && slot_selected(
              u_check.tag_q[2].slot,
              snapshots[u_check.tag_q[2].buffer].shifts[
                  u_ingress.gen_lane[l].u_lane.delay_channel_q]
          )));
        end
        if (u_ingress.gen_lane[l].u_lane.compare_valid_q) begin
          assert (u_check.tag_q[3].valid
                  && u_ingress.gen_lane[l].u_lane.compare_buffer_q == u_check.tag_q[3].buffer
                  && u_ingress.gen_lane[l].u_lane.compare_cfg_id_q == u_check.tag_q[3].cfg_id);
          if (!u_ingress.gen_lane[l].u_lane.compare_gated_q) begin
            assert (snapshots[u_check.tag_q[3].buffer].profile.channel_mask[
                    u_ingress.gen_lane[l].u_lane.compare_channel_q]);
            assert (slot_selected(
                u_check.tag_q[3].slot,
                snapshots[u_check.tag_q[3].buffer].shifts[
                    u_ingress.gen_lane[l].u_lane.compare_channel_q]
            ));
          end
        end
      end
    end
  end

  // REACHABILITY
  always_comb begin
    if (running_q) begin
      cover (boundary && u_check.any_frame_q);
      cover (boundary && u_regs.u_bank.commit_accepted);
      cover (|{updates[0].valid, updates[1].valid, updates[2].valid, updates[3].valid});
      cover (close_valid);
    end
  end
`endif

endmodule
