// Configuration banks, commit, ID allocation and frame snapshots.
module lrp_regs_bank
  import lrp_pkg::*;
  import lrp_regs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // REGISTER ACCESS
    input  word_addr_t word_i,
    input  logic       write_i,
    input  word_t      wdata_i,
    input  word_addr_t read_word_i,
    output word_t      read_data_o,

    // COMMIT
    input  logic commit_i,
    output logic commit_accepted_o,
    output logic commit_refused_o,

    // FRAME START
    input  logic                           dma_hist_i,
    input  logic                           dma_points_i,
    input  logic                           boundary_i,
    input  buffer_t                        boundary_buffer_i,
    input  window_table_t                  auto_windows_i,
    input  shift_table_t                   auto_shifts_i,
    output adapt_next_t                    adapt_next_o,
    output logic                           cfg_valid_o,
    output profile_t                       next_profile_o,
    output channel_mask_t                  first_gates_next_o,
    output snapshot_t                      next_snapshot_o,
    output snapshot_t     [NumBuffers-1:0] snapshots_o
);
  `include "lrp_assert.svh"

  localparam int unsigned CalIndexWidth = 8;
  localparam int unsigned CalTableWidth = 2;
  localparam int unsigned NumIdCandidates = 4;  // committed bank and two snapshots, plus one
  localparam int unsigned TapTableWidth = KernelIndexWidth + TapIndexWidth;
  localparam int unsigned WindowIndexWidth = ChannelWidth + $clog2(NumWindows);

  localparam kernel_meta_t KernelMetaReset = '{length: 5'd1, centre: '0};

  typedef logic [CalIndexWidth-1:0] cal_index_t;

  // CONFIGURATION STATE
  cfg_bank_t                                                  shadow_d;
  cfg_bank_t                                                  shadow_q;
  cfg_bank_t                                                  committed_d;
  cfg_bank_t                                                  committed_q;
  cfg_id_t                                                    committed_id_d;
  cfg_id_t                                                    committed_id_q;
  cfg_id_t                                                    last_id_d;
  cfg_id_t                                                    last_id_q;
  logic                                                       cfg_valid_d;
  logic                                                       cfg_valid_q;
  reason_e                                                    status_reason_d;
  reason_e                                                    status_reason_q;
  logic                                                       status_refused_d;
  logic                                                       status_refused_q;
  logic                                                       status_profile_b_d;
  logic                                                       status_profile_b_q;

  // CALIBRATION ACCESS
  logic          [  CalTableWidth-1:0]                        cal_table_d;
  logic          [  CalTableWidth-1:0]                        cal_table_q;
  cal_index_t                                                 cal_index_d;
  cal_index_t                                                 cal_index_q;
  word_t                                                      cal_read;

  // FRAME STATE
  snapshot_t     [     NumBuffers-1:0]                        snapshots_d;
  snapshot_t     [     NumBuffers-1:0]                        snapshots_q;
  buffer_t                                                    active_buffer_d;
  buffer_t                                                    active_buffer_q;
  frame_number_t                                              frame_number_d;
  frame_number_t                                              frame_number_q;
  logic                                                       profile_b_next_d;
  logic                                                       profile_b_next_q;
  logic          [    NumProfiles-1:0][DumpIntervalWidth-1:0] dump_remaining_d;
  logic          [    NumProfiles-1:0][DumpIntervalWidth-1:0] dump_remaining_q;

  // VALIDATION AND ID
  reason_e                                                    validate_reason;
  logic                                                       validate_profile_b;
  logic                                                       commit_accepted;
  cfg_id_t       [NumIdCandidates-1:0]                        id_candidate;
  logic          [NumIdCandidates-1:0]                        id_taken;
  cfg_id_t                                                    new_id;

  // NEXT FRAME
  logic                                                       next_is_b;
  profile_t                                                   next_profile;
  binning_e                                                   next_binning;
  logic                                                       next_dump;
  shift_table_t                                               manual_shifts;
  shift_table_t                                               next_shifts;
  snapshot_t                                                  next_snapshot;
  /* verilator lint_off UNUSEDSIGNAL */  // only the mask and spad_on are read
  profile_t                                                   gate_profile;
  /* verilator lint_on UNUSEDSIGNAL */

  lrp_regs_validate u_validate (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .mode_i       (shadow_q.mode),
      .cols_i       (shadow_q.cols),
      .profile_a_i  (shadow_q.profile_a),
      .profile_b_i  (shadow_q.profile_b),
      .kernel_meta_i(shadow_q.kernel_meta),
      .windows_i    (shadow_q.windows),
      .reason_o     (validate_reason),
      .profile_b_o  (validate_profile_b)
  );

  // SHADOW WRITES
  always_comb begin
    logic [ChannelWidth-1:0] channel_next;
    logic [TapTableWidth-1:0] tap_next;
    logic [WindowIndexWidth-1:0] window_next;
    channel_next = cal_index_q[ChannelWidth-1:0] + 1'b1;
    tap_next = cal_index_q[TapTableWidth-1:0] + 1'b1;
    window_next = cal_index_q[WindowIndexWidth-1:0] + 1'b1;
    shadow_d = shadow_q;
    cal_table_d = cal_table_q;
    cal_index_d = cal_index_q;

    if (write_i) begin
      if (in_block(word_i, BlockProfileA)) begin
        shadow_d.profile_a =
            profile_write(shadow_q.profile_a, word_i[ProfileIndexWidth-1:0], wdata_i);
      end
      if (in_block(word_i, BlockProfileB)) begin
        shadow_d.profile_b =
            profile_write(shadow_q.profile_b, word_i[ProfileIndexWidth-1:0], wdata_i);
      end
      for (int k = 0; k < NumKernels; k++) begin
        if (word_i == RegKernelMeta + word_addr_t'(k)) begin
          shadow_d.kernel_meta[k].length = wdata_i[4:0];
          shadow_d.kernel_meta[k].centre = wdata_i[11:8];
        end
      end
      if (word_i == RegMode) begin
        shadow_d.mode = mode_e'(wdata_i[1:0]);
        shadow_d.cols = cols_e'(wdata_i[5:4]);
      end
      if (word_i == RegCalAddr) begin
        cal_index_d = wdata_i[CalIndexWidth-1:0];
        cal_table_d = wdata_i[CalIndexWidth+CalTableWidth-1:CalIndexWidth];
      end

      // Entries wrap at the table size, and an index past it addresses modulo that size.
      if (word_i == RegCalData) begin
        unique case (cal_table_q)
          CalOffsets: begin
            shadow_d.offsets[cal_index_q[ChannelWidth-1:0]] = wdata_i[OffsetWidth-1:0];
            cal_index_d = cal_index_t'(channel_next);
          end
          CalKernels: begin
            shadow_d.kernel_taps[cal_index_q[TapTableWidth-1:TapIndexWidth]]
                [cal_index_q[TapIndexWidth-1:0]] = wdata_i[TapWidth-1:0];
            cal_index_d = cal_index_t'(tap_next);
          end
          CalWindows: begin
            shadow_d.windows[cal_index_q[WindowIndexWidth-1:1]][cal_index_q[0]] = '{
                valid: wdata_i[ApbDataWidth-1],
                start: wdata_i[TickWidth-1:0]
            };
            cal_index_d = cal_index_t'(window_next);
          end
          CalShots: begin
            shadow_d.shots_table[cal_index_q[ChannelWidth-1:0]] = wdata_i[ShiftWidth-1:0];
            cal_index_d = cal_index_t'(channel_next);
          end
        endcase
      end
    end
  end

  // CALIBRATION READ
  always_comb begin
    window_t window;
    cal_read = '0;
    window   = shadow_q.windows[cal_index_q[WindowIndexWidth-1:1]][cal_index_q[0]];
    case (cal_table_q)
      CalOffsets: cal_read[OffsetWidth-1:0] = shadow_q.offsets[cal_index_q[ChannelWidth-1:0]];
      CalKernels: begin
        cal_read[TapWidth-1:0] = shadow_q.kernel_taps[cal_index_q[TapTableWidth-1:TapIndexWidth]]
            [cal_index_q[TapIndexWidth-1:0]];
      end
      CalWindows: begin
        cal_read[TickWidth-1:0]  = window.start;
        cal_read[ApbDataWidth-1] = window.valid;
      end
      CalShots:   cal_read[ShiftWidth-1:0] = shadow_q.shots_table[cal_index_q[ChannelWidth-1:0]];
    endcase
  end

  // ID ALLOCATION
  always_comb begin
    for (int k = 0; k < NumIdCandidates; k++) begin
      id_candidate[k] = last_id_q + cfg_id_t'(k + 1);
      id_taken[k] = id_candidate[k] == committed_id_q
          || (snapshots_q[0].valid && id_candidate[k] == snapshots_q[0].cfg_id)
          || (snapshots_q[1].valid && id_candidate[k] == snapshots_q[1].cfg_id);
    end
    new_id = id_candidate[NumIdCandidates-1];
    for (int k = NumIdCandidates - 2; k >= 0; k--) begin
      if (!id_taken[k]) begin
        new_id = id_candidate[k];
      end
    end
  end

  // COMMIT
  assign commit_accepted = commit_i && validate_reason == ReasonNone;

  always_comb begin
    committed_d = committed_q;
    committed_id_d = committed_id_q;
    last_id_d = last_id_q;
    cfg_valid_d = cfg_valid_q;
    status_reason_d = status_reason_q;
    status_refused_d = status_refused_q;
    status_profile_b_d = status_profile_b_q;
    if (commit_i) begin
      status_reason_d = validate_reason;
      status_refused_d = !commit_accepted;
      status_profile_b_d = validate_profile_b;
    end
    if (commit_accepted) begin
      committed_d = shadow_q;
      committed_id_d = new_id;
      last_id_d = new_id;
      cfg_valid_d = 1'b1;
    end
  end

  // NEXT SNAPSHOT
  // The profile select and the selected profile are registered from the next-state values.
  // The select fans out to every profile bit, and in front of the snapshots and the sequencer's
  // dither it left too little slack.
  logic     next_is_b_d;
  logic     next_is_b_q;
  profile_t next_profile_d;
  profile_t next_profile_q;

  assign next_is_b_d = committed_d.mode == ModeInterleave && profile_b_next_d;
  assign next_profile_d = next_is_b_d ? committed_d.profile_b : committed_d.profile_a;
  assign next_is_b = next_is_b_q;
  assign next_profile = next_profile_q;

  always_comb begin
    unique case (committed_q.mode)
      ModeZoom: next_binning = BinningZoom;
      ModeInterleave: next_binning = next_profile.binning;
      default: next_binning = BinningCoarse;
    endcase
  end

  assign next_dump = next_profile.dump_interval != '0 && dump_remaining_q[next_is_b] == '0;

  // FRAME SHIFTS
  // An ADAPT of 3 never reaches the committed bank, so it takes the OFF branch.
  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      manual_shifts[c] = (committed_q.shots_table[c] > next_profile.shift_max)
          ? next_profile.shift_max : committed_q.shots_table[c];
    end
    unique case (next_profile.adapt)
      AdaptManual: next_shifts = manual_shifts;
      AdaptAuto:   next_shifts = auto_shifts_i;
      default:     next_shifts = '0;
    endcase
  end

  always_comb begin
    next_snapshot.valid = cfg_valid_q;
    next_snapshot.cfg_id = committed_id_q;
    next_snapshot.profile_b = next_is_b;
    next_snapshot.frame_number = frame_number_q;
    next_snapshot.dump = next_dump;
    next_snapshot.dma_hist = dma_hist_i;
    next_snapshot.dma_points = dma_points_i;
    next_snapshot.profile = next_profile;
    next_snapshot.cols = committed_q.cols;
    next_snapshot.binning = next_binning;
    next_snapshot.kernel_meta = committed_q.kernel_meta[next_profile.kernel_index];
    next_snapshot.kernel_taps = committed_q.kernel_taps[next_profile.kernel_index];
    next_snapshot.offsets = committed_q.offsets;
    if (next_binning != BinningZoom) begin
      next_snapshot.windows = '0;
    end else if (next_profile.window_source == WindowManual) begin
      next_snapshot.windows = committed_q.windows;
    end else begin
      next_snapshot.windows = auto_windows_i;
    end
    next_snapshot.shifts = next_shifts;
  end

  // FIRST GATES
  // The sequencer registers the gates of a boundary's trigger cycle one cycle ahead. A commit
  // accepted now changes the profile of that boundary, and its first frame always runs profile A.
  assign gate_profile = commit_accepted ? shadow_q.profile_a : next_profile;
  assign first_gates_next_o = (gate_profile.spad_on_cyc == '0) ? gate_profile.channel_mask : '0;

  // BOUNDARY
  // The next frame number is kept as its own net, so synthesis cannot fold the boundary into
  // the incrementer as a carry in. The boundary has a wide fan-out and should only select.
  (* keep *)
  frame_number_t frame_number_next;

  assign frame_number_next = frame_number_q + 1'b1;

  // An accepted commit restarts the alternation and the dump counts. It overrides the advance
  // of a boundary in the same cycle, whose frame still ran under the old bank.
  always_comb begin
    snapshots_d = snapshots_q;
    active_buffer_d = active_buffer_q;
    frame_number_d = frame_number_q;
    profile_b_next_d = profile_b_next_q;
    dump_remaining_d = dump_remaining_q;
    if (boundary_i) begin
      snapshots_d[boundary_buffer_i] = next_snapshot;
      active_buffer_d = boundary_buffer_i;
      frame_number_d = frame_number_next;
      profile_b_next_d = committed_q.mode == ModeInterleave && !profile_b_next_q;
      if (next_profile.dump_interval == '0) begin
        dump_remaining_d[next_is_b] = '0;
      end else if (next_dump) begin
        dump_remaining_d[next_is_b] = next_profile.dump_interval - 1'b1;
      end else begin
        dump_remaining_d[next_is_b] = dump_remaining_q[next_is_b] - 1'b1;
      end
    end
    if (commit_accepted) begin
      profile_b_next_d = 1'b0;
      dump_remaining_d = '0;
    end
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= '0;
      shadow_q.kernel_meta <= {NumKernels{KernelMetaReset}};
      committed_q <= '0;
      committed_q.kernel_meta <= {NumKernels{KernelMetaReset}};
      committed_id_q <= '0;
      last_id_q <= '0;
      cfg_valid_q <= 1'b0;
      status_reason_q <= ReasonNone;
      status_refused_q <= 1'b0;
      status_profile_b_q <= 1'b0;
      cal_table_q <= '0;
      cal_index_q <= '0;
      snapshots_q <= '0;
      active_buffer_q <= '0;
      frame_number_q <= '0;
      next_is_b_q <= 1'b0;
      next_profile_q <= '0;
      profile_b_next_q <= 1'b0;
      dump_remaining_q <= '0;
    end else begin
      shadow_q <= shadow_d;
      committed_q <= committed_d;
      committed_id_q <= committed_id_d;
      last_id_q <= last_id_d;
      cfg_valid_q <= cfg_valid_d;
      status_reason_q <= status_reason_d;
      status_refused_q <= status_refused_d;
      status_profile_b_q <= status_profile_b_d;
      cal_table_q <= cal_table_d;
      cal_index_q <= cal_index_d;
      snapshots_q <= snapshots_d;
      active_buffer_q <= active_buffer_d;
      frame_number_q <= frame_number_d;
      next_is_b_q <= next_is_b_d;
      next_profile_q <= next_profile_d;
      profile_b_next_q <= profile_b_next_d;
      dump_remaining_q <= dump_remaining_d;
    end
  end

  // READ DATA
  always_comb begin
    read_data_o = '0;
    if (in_block(read_word_i, BlockProfileA)) begin
      read_data_o = profile_word(shadow_q.profile_a, read_word_i[ProfileIndexWidth-1:0]);
    end else if (in_block(read_word_i, BlockProfileB)) begin
      read_data_o = profile_word(shadow_q.profile_b, read_word_i[ProfileIndexWidth-1:0]);
    end else if (in_block(read_word_i, BlockRunProfile)) begin
      read_data_o =
          profile_word(snapshots_q[active_buffer_q].profile, read_word_i[ProfileIndexWidth-1:0]);
    end else begin
      unique case (read_word_i)
        RegActiveId: begin
          read_data_o[CfgIdWidth-1:0] = snapshots_q[active_buffer_q].cfg_id;
          read_data_o[8] = snapshots_q[active_buffer_q].profile_b;
          read_data_o[9] = active_buffer_q;
        end
        RegCommitStatus: begin
          read_data_o[3:0] = status_reason_q;
          read_data_o[4] = status_refused_q;
          read_data_o[5] = status_profile_b_q;
          read_data_o[15:8] = committed_id_q;
          read_data_o[16] = cfg_valid_q;
        end
        RegCalAddr: begin
          read_data_o[CalIndexWidth-1:0] = cal_index_q;
          read_data_o[CalIndexWidth+CalTableWidth-1:CalIndexWidth] = cal_table_q;
        end
        RegCalData: read_data_o = cal_read;
        RegMode: begin
          read_data_o[1:0] = shadow_q.mode;
          read_data_o[5:4] = shadow_q.cols;
        end
        RegKernelMeta, RegKernelMeta + 10'd1, RegKernelMeta + 10'd2, RegKernelMeta + 10'd3: begin
          read_data_o[4:0]  = shadow_q.kernel_meta[read_word_i[KernelIndexWidth-1:0]].length;
          read_data_o[11:8] = shadow_q.kernel_meta[read_word_i[KernelIndexWidth-1:0]].centre;
        end
        default: read_data_o = '0;
      endcase
    end
  end

  // OUTPUTS
  assign commit_accepted_o = commit_accepted;
  assign commit_refused_o = commit_i && !commit_accepted;
  assign cfg_valid_o = cfg_valid_q;
  assign next_profile_o = next_profile;
  assign next_snapshot_o = next_snapshot;
  assign snapshots_o = snapshots_q;

  // Only registers feed this port, because lrp_adapt turns it into auto_shifts_i in the same
  // cycle.
  assign adapt_next_o = '{
          cfg_id: committed_id_q,
          profile_b: next_is_b_q,
          shift_max_a: committed_q.profile_a.shift_max,
          shift_max_b: committed_q.profile_b.shift_max,
          shots_table: committed_q.shots_table
      };

  // ASSERTIONS
  `LRP_ASSERT(NewIdIsFree, commit_accepted |-> new_id != committed_id_q, clk_i, rst_ni)
  `LRP_ASSERT(NewIdNotInSnapshot0,
              commit_accepted && snapshots_q[0].valid |-> new_id != snapshots_q[0].cfg_id, clk_i,
              rst_ni)
  `LRP_ASSERT(NewIdNotInSnapshot1,
              commit_accepted && snapshots_q[1].valid |-> new_id != snapshots_q[1].cfg_id, clk_i,
              rst_ni)
  `LRP_ASSERT(BoundaryNeedsConfig, boundary_i |-> cfg_valid_q, clk_i, rst_ni)
  `LRP_ASSERT(NextProfileSelect,
              next_is_b_q == (committed_q.mode == ModeInterleave && profile_b_next_q), clk_i,
              rst_ni)
  `LRP_ASSERT(NextProfileCopy,
              next_profile_q == (next_is_b_q ? committed_q.profile_b : committed_q.profile_a),
              clk_i, rst_ni)
  `LRP_ASSERT(ShadowStableInCommit, commit_i |-> $stable(shadow_q), clk_i, rst_ni)
  `LRP_ASSERT(CommittedModeRuns, cfg_valid_q |-> committed_q.mode != mode_e'(2'd3), clk_i, rst_ni)
  `LRP_ASSERT(CommittedAdaptRuns, cfg_valid_q |-> committed_q.profile_a.adapt != adapt_e'(2'd3),
              clk_i, rst_ni)
  `LRP_ASSERT(SnapshotKeepsValid, boundary_i |=> snapshots_q[$past(boundary_buffer_i)].valid,
              clk_i, rst_ni)

endmodule
