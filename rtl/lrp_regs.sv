// APB4 register file of the ranging processor.
module lrp_regs
  import lrp_pkg::*;
  import lrp_regs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB4 SLAVE
    input  logic [ApbAddrWidth-1:0] paddr_i,
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [ApbDataWidth-1:0] pwdata_i,
    input  logic [             3:0] pstrb_i,
    input  logic [             2:0] pprot_i,
    output logic                    pready_o,
    output logic [ApbDataWidth-1:0] prdata_o,
    output logic                    pslverr_o,
    output logic                    irq_o,

    // CONFIGURATION
    output logic                               enable_next_o,
    output channel_mask_t                      first_gates_next_o,
    output logic                               cfg_valid_o,
    output logic          [SafetyCapWidth-1:0] safety_cap_o,
    output profile_t                           next_profile_o,
    input  window_table_t                      auto_windows_i,
    output snapshot_t                          next_snapshot_o,
    output snapshot_t     [    NumBuffers-1:0] snapshots_o,

    // ADAPTIVE SHOT COUNTS
    output adapt_next_t                    adapt_next_o,
    input  shift_table_t                   auto_shifts_i,
    input  shift_table_t [NumProfiles-1:0] adapt_state_i,  // index 0 is profile A

    // FRAME CONTROL
    input logic                           boundary_i,
    input buffer_t                        boundary_buffer_i,
    input logic                           held_i,
    input buffer_state_e [NumBuffers-1:0] buffer_state_i,
    input logic                           init_done_i,
    input frame_done_t                    frame_done_i,

    // COUNTERS
    input  shot_counts_t                            shot_counts_i,
    input  ingress_counts_t                         ingress_counts_i,
    input  ingress_global_counts_t                  ingress_global_counts_i,
    input  hist_counts_t           [NumBuffers-1:0] hist_counts_i,
    output frame_flags_t           [NumBuffers-1:0] frame_flags_o,

    // ECC
    input  ecc_events_t                                    ecc_events_i,
    input  ecc_capture_t                                   ecc_capture_i,
    input  logic         [NumBuffers-1:0][NumChannels-1:0] ecc_ue_flags_i,
    output ecc_inject_t                                    ecc_inject_o,
    input  logic                                           ecc_inject_fired_i,

    // DMA CONTROL
    output dma_ctrl_t                              dma_ctrl_o,
    output logic                                   desc_valid_o,
    input  logic                                   desc_ready_i,
    output dma_desc_t                              desc_o,
    input  logic                                   load_result_valid_i,
    input  dma_load_result_t                       load_result_i,
    input  dma_error_t                             dma_error_i,
    input  logic             [AgeCounterWidth-1:0] age_lower_hist_i,
    input  logic             [AgeCounterWidth-1:0] age_higher_hist_i,
    input  logic             [AgeCounterWidth-1:0] age_lower_points_i,
    input  logic             [AgeCounterWidth-1:0] age_higher_points_i
);
  `include "lrp_assert.svh"

  localparam logic [3:0] FullStrobe = 4'hF;
  localparam logic [SafetyCapWidth-1:0] SafetyCapReset = SafetyCapWidth'(SafetyRingDepth);
  localparam int unsigned CapLockBit = 31;
  localparam int unsigned StateIndexWidth = $clog2(StateWords);

  typedef logic [CommitCountWidth-1:0] commit_count_t;

  // SETUP PHASE
  word_addr_t                         setup_word;
  reg_access_t                        setup_info;
  logic                               sample;
  logic                               setup_error;
  logic                               setup_commit;
  logic                               setup_read;

  // ACCESS PHASE
  logic                               pending_q;  // a sampled transfer waits for completion
  word_addr_t                         word_q;
  logic                               write_q;
  word_t                              wdata_q;
  logic                               error_q;
  logic                               commit_q;
  logic                               ready_d;
  logic                               ready_q;
  word_t                              rdata_d;
  word_t                              rdata_q;
  logic                               slverr_q;
  logic                               complete;
  logic                               write_ok;
  logic                               commit_done;
  commit_count_t                      commit_count_q;

  // LOCAL REGISTERS
  logic                               enable_q;
  logic                               enable_next;
  logic          [    NumIrqBits-1:0] irq_status_q;
  logic          [    NumIrqBits-1:0] irq_enable_q;
  logic          [    NumIrqBits-1:0] irq_events;
  logic                               irq_q;
  logic                               held_q;
  logic          [SafetyCapWidth-1:0] cap_q;
  logic                               cap_lock_q;

  // ECC REGISTERS
  logic          [EccStatusWidth-1:0] ecc_status_q;
  logic          [EccStatusWidth-1:0] ecc_events;
  logic          [EccStatusWidth-1:0] ecc_clear;
  ecc_capture_t                       capture_q;  // registered with the counters' ECC events
  ecc_capture_t                       ue_capture_q;
  ecc_inject_t                        inject_q;
  logic                               ecc_ce;
  logic                               ecc_ue;
  logic                               ue_kept;  // UE set and not cleared in this cycle

  // UNIT READ DATA
  word_t                              local_read_data;
  word_t                              state_read_data;
  word_t                              bank_read_data;
  word_t                              counters_read_data;
  word_t                              dma_read_data;
  logic                               load_busy;
  logic                               commit_accepted;
  logic                               commit_refused;
  logic                               running;
  logic                               dump_cut;

  // APB4 TRANSFERS
  // A transfer is sampled in its setup phase and answered from flops in the access phase, so
  // reads return the state of the setup cycle. Side effects happen in the completion cycle.
  // A transfer whose setup fell into reset is sampled in its first access cycle instead, which
  // costs it one wait state.
  assign setup_word = paddr_i[ApbAddrWidth-1:2];
  assign setup_info = access_of(setup_word);
  assign sample = psel_i && !pending_q;
  assign setup_commit = pwrite_i && setup_word == RegCommit && pstrb_i == FullStrobe && pwdata_i[0];
  assign setup_read = sample && !pwrite_i && !setup_error;

  always_comb begin
    setup_error = !setup_info.exists;
    if (pwrite_i) begin
      if (!setup_info.writable || pstrb_i != FullStrobe) begin
        setup_error = 1'b1;
      end
      if (setup_word == RegSafetyCap && (cap_lock_q || pwdata_i[SafetyCapWidth-1:0] > cap_q)) begin
        setup_error = 1'b1;
      end
      if (setup_word == RegDmaLoad && load_busy) begin
        setup_error = 1'b1;
      end
    end
  end

  assign rdata_d = setup_read && setup_info.readable ? (local_read_data | state_read_data
      | bank_read_data | counters_read_data | dma_read_data) : '0;

  // PREADY rises for the access cycle that follows the sample, except for a commit, which
  // counts its wait states in the access phase.
  always_comb begin
    ready_d = 1'b0;
    if (sample) begin
      ready_d = !setup_commit;
    end else if (pending_q && commit_q && !ready_q) begin
      ready_d = commit_count_q == commit_count_t'(CommitCycles - 1);
    end
  end

  assign complete = pending_q && ready_q;
  assign commit_done = complete && commit_q;
  assign write_ok = complete && write_q && !error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q      <= 1'b0;
      word_q         <= '0;
      write_q        <= 1'b0;
      wdata_q        <= '0;
      error_q        <= 1'b0;
      commit_q       <= 1'b0;
      ready_q        <= 1'b0;
      rdata_q        <= '0;
      slverr_q       <= 1'b0;
      commit_count_q <= '0;
    end else begin
      ready_q  <= ready_d;
      rdata_q  <= rdata_d;
      slverr_q <= sample && setup_error;
      if (sample) begin
        pending_q      <= 1'b1;
        word_q         <= setup_word;
        write_q        <= pwrite_i;
        wdata_q        <= pwdata_i;
        error_q        <= setup_error;
        commit_q       <= setup_commit;
        commit_count_q <= '0;
      end else if (complete) begin
        pending_q <= 1'b0;
        commit_q  <= 1'b0;
      end else if (pending_q && commit_q) begin
        commit_count_q <= commit_count_q + 1'b1;
      end
    end
  end

  // The sequencer decides a boundary one cycle ahead, so it sees ENABLE as it will stand next
  assign enable_next = (write_ok && word_q == RegCtrl) ? wdata_q[0] : enable_q;

  // INTERRUPTS
  always_comb begin
    irq_events = '0;
    irq_events[IrqFrameDone] = frame_done_i.valid;
    irq_events[IrqCommitDone] = commit_accepted;
    irq_events[IrqCommitRefused] = commit_refused;
    irq_events[IrqQueueDrop] = hist_counts_i[0].dropped != '0 || hist_counts_i[1].dropped != '0;
    irq_events[IrqSaturation] = hist_counts_i[0].saturation_lost != '0
        || hist_counts_i[1].saturation_lost != '0;
    irq_events[IrqSafetyCap] = shot_counts_i.suppressed;
    irq_events[IrqFrameHeld] = held_i && !held_q;
    irq_events[IrqIngressError] = ingress_global_counts_i.stray_marker
        || ingress_global_counts_i.unattributed != '0 || ingress_counts_i.missed_marker;
    irq_events[IrqDmaError] = dma_error_i.valid;
    irq_events[IrqDmaRefused] = load_result_valid_i && load_result_i.refused;
    irq_events[IrqDumpCut] = dump_cut;
    irq_events[IrqEccCe] = ecc_events[EccStatusCe];
    irq_events[IrqEccUe] = ecc_events[EccStatusUe];
  end

  // A cut is reported when its frame completes, with FRAME_DONE
  assign dump_cut = frame_done_i.valid && frame_done_i.dump_cut;

  // LOCAL REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q <= 1'b0;
      held_q <= 1'b0;
      cap_q <= SafetyCapReset;
      cap_lock_q <= 1'b0;
    end else begin
      held_q <= held_i;
      irq_q  <= |(irq_status_q & irq_enable_q);
      if (write_ok && word_q == RegIrqStatus) begin
        irq_status_q <= (irq_status_q & ~wdata_q[NumIrqBits-1:0]) | irq_events;
      end else begin
        irq_status_q <= irq_status_q | irq_events;
      end
      if (write_ok && word_q == RegIrqEnable) begin
        irq_enable_q <= wdata_q[NumIrqBits-1:0];
      end
      enable_q <= enable_next;
      if (write_ok && word_q == RegSafetyCap) begin
        cap_q <= wdata_q[SafetyCapWidth-1:0];
        cap_lock_q <= wdata_q[CapLockBit];
      end
    end
  end

  // ECC STATUS, CAPTURE AND INJECTION
  // The capture is taken when ECC_STATUS.UE is clear after this cycle's W1C, so a UE that meets
  // the clearing write replaces the old capture and keeps the bit set.
  always_comb begin
    ecc_events = '0;
    ecc_events[EccStatusCe] = ecc_ce;
    ecc_events[EccStatusUe] = ecc_ue || capture_q.valid;
    ecc_events[EccStatusInjectFired] = ecc_inject_fired_i;
    ecc_clear = (write_ok && word_q == RegEccStatus) ? wdata_q[EccStatusWidth-1:0] : '0;
  end

  assign ue_kept = ecc_status_q[EccStatusUe] && !ecc_clear[EccStatusUe];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_status_q <= '0;
      capture_q <= '0;
      ue_capture_q <= '0;
      inject_q <= '0;
    end else begin
      ecc_status_q <= (ecc_status_q & ~ecc_clear) | ecc_events;
      capture_q <= ecc_capture_i;
      if (capture_q.valid && !ue_kept) begin
        ue_capture_q <= capture_q;
      end
      // A write in the cycle of a fire takes effect after it, since the fire used the old fields
      if (write_ok && word_q == RegEccInject) begin
        inject_q <= inject_of(wdata_q);
      end else if (ecc_inject_fired_i) begin
        inject_q.armed <= 1'b0;
      end
    end
  end

  always_comb begin
    local_read_data = '0;
    unique case (setup_word)
      RegId: local_read_data = BlockId;
      RegCtrl: local_read_data[0] = enable_q;
      RegStatus: begin
        local_read_data[0]   = cfg_valid_o;
        local_read_data[1]   = running;
        local_read_data[2]   = held_i;
        local_read_data[3]   = init_done_i;
        local_read_data[5:4] = buffer_state_i[0];
        local_read_data[7:6] = buffer_state_i[1];
      end
      RegIrqStatus: local_read_data[NumIrqBits-1:0] = irq_status_q;
      RegIrqEnable: local_read_data[NumIrqBits-1:0] = irq_enable_q;
      RegSafetyCap: begin
        local_read_data[SafetyCapWidth-1:0] = cap_q;
        local_read_data[CapLockBit] = cap_lock_q;
      end
      RegEccStatus: local_read_data[EccStatusWidth-1:0] = ecc_status_q;
      RegEccUeCapture: begin
        if (ecc_status_q[EccStatusUe]) begin
          local_read_data = capture_word(ue_capture_q);
          local_read_data[CaptureValidBit] = 1'b1;
        end
      end
      RegEccInject: local_read_data = inject_word(inject_q);
      default: local_read_data = '0;
    endcase
  end

  // AUTO STATE READ
  always_comb begin
    state_read_data = '0;
    for (int p = 0; p < NumProfiles; p++) begin
      word_addr_t first;
      first = (p == 0) ? RegAdaptStateA : RegAdaptStateB;
      if (in_range(setup_word, first, word_addr_t'(StateWords))) begin
        for (int k = 0; k < ChannelsPerStateWord; k++) begin
          state_read_data[StateFieldWidth*k+:ShiftWidth] = adapt_state_i[p][
              ChannelsPerStateWord*int'(setup_word[StateIndexWidth-1:0])+k];
        end
      end
    end
  end

  // UNITS
  lrp_regs_bank u_bank (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .word_i            (word_q),
      .write_i           (write_ok),
      .wdata_i           (wdata_q),
      .read_word_i       (setup_word),
      .read_data_o       (bank_read_data),
      .commit_i          (commit_done),
      .commit_accepted_o (commit_accepted),
      .commit_refused_o  (commit_refused),
      .dma_hist_i        (dma_ctrl_o.hist_enable),
      .dma_points_i      (dma_ctrl_o.points_enable),
      .boundary_i        (boundary_i),
      .boundary_buffer_i (boundary_buffer_i),
      .auto_windows_i    (auto_windows_i),
      .auto_shifts_i     (auto_shifts_i),
      .adapt_next_o      (adapt_next_o),
      .cfg_valid_o       (cfg_valid_o),
      .next_profile_o    (next_profile_o),
      .first_gates_next_o(first_gates_next_o),
      .next_snapshot_o   (next_snapshot_o),
      .snapshots_o       (snapshots_o)
  );

  lrp_regs_counters u_counters (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .word_i                 (word_q),
      .write_i                (write_ok),
      .read_word_i            (setup_word),
      .read_i                 (setup_read),
      .clear_bit_i            (wdata_q[0]),
      .read_data_o            (counters_read_data),
      .boundary_i             (boundary_i),
      .boundary_buffer_i      (boundary_buffer_i),
      .snapshots_i            (snapshots_o),
      .held_i                 (held_i),
      .frame_done_i           (frame_done_i),
      .shot_counts_i          (shot_counts_i),
      .ingress_counts_i       (ingress_counts_i),
      .ingress_global_counts_i(ingress_global_counts_i),
      .hist_counts_i          (hist_counts_i),
      .ecc_events_i           (ecc_events_i),
      .ecc_ue_flags_i         (ecc_ue_flags_i),
      .ecc_ce_o               (ecc_ce),
      .ecc_ue_o               (ecc_ue),
      .frame_flags_o          (frame_flags_o),
      .running_o              (running)
  );

  lrp_regs_dma u_dma (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .word_i             (word_q),
      .write_i            (write_ok),
      .read_word_i        (setup_word),
      .wdata_i            (wdata_q),
      .read_data_o        (dma_read_data),
      .load_busy_o        (load_busy),
      .dma_ctrl_o         (dma_ctrl_o),
      .desc_valid_o       (desc_valid_o),
      .desc_ready_i       (desc_ready_i),
      .desc_o             (desc_o),
      .load_result_valid_i(load_result_valid_i),
      .load_result_i      (load_result_i),
      .dma_error_i        (dma_error_i),
      .dump_cut_i         (dump_cut),
      .age_lower_hist_i   (age_lower_hist_i),
      .age_higher_hist_i  (age_higher_hist_i),
      .age_lower_points_i (age_lower_points_i),
      .age_higher_points_i(age_higher_points_i)
  );

  // OUTPUTS
  assign pready_o = ready_q;
  assign prdata_o = rdata_q;
  assign pslverr_o = slverr_q;
  assign irq_o = irq_q;
  assign enable_next_o = enable_next;
  assign safety_cap_o = cap_q;
  assign ecc_inject_o = inject_q;

  // The protection type and the byte offset carry no meaning for this slave.
  logic unused_pprot;
  logic unused_byte_offset;
  assign unused_pprot = ^pprot_i;
  assign unused_byte_offset = ^paddr_i[1:0];

  // ASSERTIONS
  `LRP_ASSERT(NotReadyInReset, !rst_ni |-> pready_o !== 1'b1, clk_i, 1'b1)
  `LRP_ASSERT(EnableNeedsSelect, penable_i |-> psel_i, clk_i, rst_ni)
  `LRP_ASSERT(SetupThenAccess, psel_i && !penable_i |=> psel_i && penable_i, clk_i, rst_ni)
  `LRP_ASSERT(
      SampledAccessHeld,
      pending_q |-> psel_i && penable_i && paddr_i[ApbAddrWidth-1:2] == word_q && pwrite_i == write_q && (!write_q || pwdata_i == wdata_q),
      clk_i, rst_ni)
  `LRP_ASSERT(ReadyOnlyInAccess, pready_o |-> pending_q, clk_i, rst_ni)
  `LRP_ASSERT(ResponseOnlyWhenReady, pslverr_o || prdata_o != '0 |-> pready_o, clk_i, rst_ni)
  `LRP_ASSERT(CommitWaitBounded, commit_count_q <= commit_count_t'(CommitCycles), clk_i, rst_ni)
  `LRP_ASSERT(CommitWaitExact, commit_done |-> commit_count_q == commit_count_t'(CommitCycles),
              clk_i, rst_ni)
  `LRP_ASSERT(OnlyCommitWaits, pending_q && !pready_o |-> commit_q, clk_i, rst_ni)
  `LRP_ASSERT(NoDataOnError, pslverr_o |-> prdata_o == '0, clk_i, rst_ni)
  `LRP_ASSERT(CapNeverRises, cap_q <= $past(cap_q), clk_i, rst_ni)
  `LRP_ASSERT(LockHolds, $past(cap_lock_q) |-> cap_lock_q && $stable(cap_q), clk_i, rst_ni)
  `LRP_ASSERT(IrqFollowsStatus, irq_q == $past(|(irq_status_q & irq_enable_q)), clk_i, rst_ni)
  `LRP_ASSERT(EnableAnnounced, enable_q == $past(enable_next), clk_i, rst_ni)
  `LRP_ASSERT(FireNeedsArmed, ecc_inject_fired_i |-> inject_q.armed, clk_i, rst_ni)
  `LRP_ASSERT(CaptureWithUe, capture_q.valid == ecc_ue, clk_i, rst_ni)
  `LRP_ASSERT(CaptureHeldWhileUe, $past(ue_kept) |-> $stable(ue_capture_q), clk_i, rst_ni)
  `LRP_ASSERT_KNOWN(PreadyKnown, pready_o, clk_i, rst_ni)

endmodule
