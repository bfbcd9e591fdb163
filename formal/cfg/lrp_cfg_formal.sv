// Frame configuration harness for the register file with every input free.
module lrp_cfg_formal
  import lrp_pkg::*;
  import lrp_regs_pkg::*;
(
    input logic                                         clk_i,
    input logic                                         rst_ni,
    input logic                   [   ApbAddrWidth-1:0] paddr_i,
    input logic                                         psel_i,
    input logic                                         penable_i,
    input logic                                         pwrite_i,
    input logic                   [   ApbDataWidth-1:0] pwdata_i,
    input logic                   [                3:0] pstrb_i,
    input logic                   [                2:0] pprot_i,
    input window_table_t                                auto_windows_i,
    input shift_table_t                                 auto_shifts_i,
    input shift_table_t           [                1:0] adapt_state_i,
    input logic                                         boundary_i,
    input buffer_t                                      boundary_buffer_i,
    input logic                                         held_i,
    input buffer_state_e          [     NumBuffers-1:0] buffer_state_i,
    input logic                                         init_done_i,
    input frame_done_t                                  frame_done_i,
    input shot_counts_t                                 shot_counts_i,
    input ingress_counts_t                              ingress_counts_i,
    input ingress_global_counts_t                       ingress_global_counts_i,
    input hist_counts_t           [     NumBuffers-1:0] hist_counts_i,
    input logic                                         desc_ready_i,
    input logic                                         load_result_valid_i,
    input dma_load_result_t                             load_result_i,
    input dma_error_t                                   dma_error_i,
    input logic                   [AgeCounterWidth-1:0] age_lower_hist_i,
    input logic                   [AgeCounterWidth-1:0] age_higher_hist_i,
    input logic                   [AgeCounterWidth-1:0] age_lower_points_i,
    input logic                   [AgeCounterWidth-1:0] age_higher_points_i
);
  `include "lrp_assert.svh"

  localparam logic [3:0] FullStrobe = 4'hF;

  // UNIT
  logic                               pready;
  logic          [  ApbDataWidth-1:0] prdata;
  logic                               pslverr;
  logic                               irq;
  logic                               enable_next;
  channel_mask_t                      first_gates_next;
  logic                               cfg_valid;
  logic          [SafetyCapWidth-1:0] safety_cap;
  profile_t                           next_profile;
  snapshot_t                          next_snapshot;
  snapshot_t     [    NumBuffers-1:0] snapshots;
  adapt_next_t                        adapt_next;
  frame_flags_t  [    NumBuffers-1:0] frame_flags;
  dma_ctrl_t                          dma_ctrl;
  logic                               desc_valid;
  dma_desc_t                          desc;

  lrp_regs u_regs (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .paddr_i                (paddr_i),
      .psel_i                 (psel_i),
      .penable_i              (penable_i),
      .pwrite_i               (pwrite_i),
      .pwdata_i               (pwdata_i),
      .pstrb_i                (pstrb_i),
      .pprot_i                (pprot_i),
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
      .next_snapshot_o        (next_snapshot),
      .snapshots_o            (snapshots),
      .adapt_next_o           (adapt_next),
      .auto_shifts_i          (auto_shifts_i),
      .adapt_state_i          (adapt_state_i),
      .boundary_i             (boundary_i),
      .boundary_buffer_i      (boundary_buffer_i),
      .held_i                 (held_i),
      .buffer_state_i         (buffer_state_i),
      .init_done_i            (init_done_i),
      .frame_done_i           (frame_done_i),
      .shot_counts_i          (shot_counts_i),
      .ingress_counts_i       (ingress_counts_i),
      .ingress_global_counts_i(ingress_global_counts_i),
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
      .age_lower_hist_i       (age_lower_hist_i),
      .age_higher_hist_i      (age_higher_hist_i),
      .age_lower_points_i     (age_lower_points_i),
      .age_higher_points_i    (age_higher_points_i)
  );

  // OBSERVED STATE
  // The commit is decoded from the bus, and only its verdict and the banks are taken from
  // inside the unit.
  cfg_bank_t shadow;
  cfg_bank_t committed;
  cfg_id_t   committed_id;
  logic      commit_accepted;
  logic      commit_decided;
  logic      commit_complete;

  assign shadow = u_regs.u_bank.shadow_q;
  assign committed = u_regs.u_bank.committed_q;
  assign committed_id = u_regs.u_bank.committed_id_q;
  assign commit_accepted = u_regs.u_bank.commit_accepted_o;
  assign commit_decided = commit_accepted || u_regs.u_bank.commit_refused_o;
  assign commit_complete = psel_i && penable_i && pwrite_i && pready
      && paddr_i[ApbAddrWidth-1:2] == RegCommit && pstrb_i == FullStrobe && pwdata_i[0];

`ifdef FORMAL
  // PREVIOUS CYCLE
  logic                       started_q = 1'b0;
  logic                       running_q = 1'b0;
  logic                       boundary_q;
  buffer_t                    boundary_buffer_q;
  snapshot_t                  next_snapshot_q;
  snapshot_t [NumBuffers-1:0] snapshots_q;
  cfg_bank_t                  shadow_q;
  cfg_bank_t                  committed_q;
  cfg_id_t                    committed_id_q;
  logic                       commit_accepted_q;
  logic                       commit_decided_q;
  logic                       commit_complete_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    running_q <= started_q && rst_ni;
    boundary_q <= boundary_i;
    boundary_buffer_q <= boundary_buffer_i;
    next_snapshot_q <= next_snapshot;
    snapshots_q <= snapshots;
    shadow_q <= shadow;
    committed_q <= committed;
    committed_id_q <= committed_id;
    commit_accepted_q <= commit_accepted;
    commit_decided_q <= commit_decided;
    commit_complete_q <= commit_complete;
  end

  // APB4 SEQUENCING
  // A transfer holds its address, direction, data and strobes from its setup cycle until its
  // completion, because the unit samples them in the setup cycle.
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

  // Reset is asserted in the first cycle and released for the rest of the trace.
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
      assume (!psel_i);
    end else begin
      assume (rst_ni);
      assume (apb_legal);
    end
  end

  // SNAPSHOTS
  always_comb begin
    if (running_q) begin
      for (int unsigned buffer = 0; buffer < NumBuffers; buffer++) begin
        if (!(boundary_q && boundary_buffer_q == buffer)) begin
          assert (snapshots[buffer] == snapshots_q[buffer]);
        end
      end
      if (boundary_q) begin
        assert (snapshots[boundary_buffer_q] == next_snapshot_q);
        assert (snapshots[boundary_buffer_q].cfg_id == committed_id_q);
      end
    end
  end

  // COMMITTED BANK
  // The unit's sampled transfer is the one held on the bus, which makes the commit decode
  // inductive.
  always_comb begin
    if (running_q) begin
      assert (u_regs.pending_q == in_transfer);
      if (in_transfer) begin
        assert (u_regs.commit_q == (pwrite_q && paddr_q[ApbAddrWidth-1:2] == RegCommit
                                    && pstrb_q == FullStrobe && pwdata_q[0]));
      end
    end
    if (started_q && rst_ni) begin
      if (commit_accepted) begin
        assert (commit_complete);
      end
    end
    if (running_q) begin
      if (!commit_accepted_q) begin
        assert (committed == committed_q);
        assert (committed_id == committed_id_q);
      end else begin
        assert (committed == shadow_q);
        assert (committed_id != committed_id_q);
      end
    end
  end

  // SHIFTS AND THE AUTO INPUTS
  // The next frame's shifts follow its ADAPT, and adapt_next carries the committed bank and the
  // next frame's profile.
  shift_table_t manual_shifts;

  always_comb begin
    for (int channel = 0; channel < NumChannels; channel++) begin
      manual_shifts[channel] = committed.shots_table[channel] < next_snapshot.profile.shift_max
          ? committed.shots_table[channel] : next_snapshot.profile.shift_max;
    end
  end

  always_comb begin
    if (running_q) begin
      assert (adapt_next.cfg_id == committed_id);
      assert (adapt_next.profile_b == next_snapshot.profile_b);
      assert (adapt_next.shift_max_a == committed.profile_a.shift_max);
      assert (adapt_next.shift_max_b == committed.profile_b.shift_max);
      assert (adapt_next.shots_table == committed.shots_table);
      unique case (next_snapshot.profile.adapt)
        AdaptManual: assert (next_snapshot.shifts == manual_shifts);
        AdaptAuto: assert (next_snapshot.shifts == auto_shifts_i);
        default: assert (next_snapshot.shifts == '0);
      endcase
    end
  end

  // REACHABILITY
  always_comb begin
    if (running_q) begin
      cover (commit_decided_q && boundary_q);
    end
  end
`endif

endmodule
