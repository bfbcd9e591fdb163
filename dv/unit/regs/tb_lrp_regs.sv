// Unit testbench of the register file against a behavioural register model.
module tb_lrp_regs;
  timeunit 1ns; timeprecision 100ps;

  import lrp_pkg::*;
  import tb_lrp_pkg::*;

  // ADDRESSES
  localparam int AId = 'h000;
  localparam int ACtrl = 'h004;
  localparam int AStatus = 'h008;
  localparam int AActiveId = 'h00C;
  localparam int ACommit = 'h010;
  localparam int ACommitStatus = 'h014;
  localparam int AIrqStatus = 'h018;
  localparam int AIrqEnable = 'h01C;
  localparam int ASafetyCap = 'h020;
  localparam int ACalAddr = 'h024;
  localparam int ACalData = 'h028;
  localparam int AMode = 'h02C;
  localparam int AKernelMeta = 'h030;
  localparam int AProfileA = 'h040;
  localparam int AProfileB = 'h080;
  localparam int ARunProfile = 'h0C0;
  localparam int AFramesStarted = 'h100;
  localparam int AFramesDone = 'h104;
  localparam int AHeldCycles = 'h108;
  localparam int AUnattributed = 'h10C;
  localparam int AStrayMarkers = 'h110;
  localparam int ACounterClear = 'h114;
  localparam int ALfNumber = 'h120;
  localparam int ALfInfo = 'h124;
  localparam int ALfShots = 'h128;
  localparam int ALfAccepted = 'h12C;
  localparam int ALfSatLost = 'h140;
  localparam int ALfShiftShots = 'h144;
  localparam int ALfShifts = 'h160;
  localparam int AAdaptStateA = 'h180;
  localparam int AAdaptStateB = 'h1A0;
  localparam int ADmaCtrl = 'h200;
  localparam int ADmaStatus = 'h204;
  localparam int ADmaErrAddr = 'h208;
  localparam int ADmaHistBase = 'h20C;
  localparam int ADmaPointsBase = 'h210;
  localparam int ADescSel = 'h214;
  localparam int ADimOffset = 'h218;
  localparam int ADimStride = 'h21C;
  localparam int ADimSize = 'h220;
  localparam int AModCtrl = 'h224;
  localparam int AModDisp = 'h228;
  localparam int ADescCount = 'h22C;
  localparam int ADmaLoad = 'h230;
  localparam int AAgeLowerHist = 'h234;
  localparam int AAgeHigherPoints = 'h240;
  localparam int ALdNumber = 'h280;
  localparam int ALdInfo = 'h284;
  localparam int ALdLength = 'h288;
  localparam int ALdShifts = 'h290;
  localparam int ALfEcc = 'h154;
  localparam int ALfUeMaskLo = 'h158;
  localparam int ALfUeMaskHi = 'h15C;
  localparam int ALdUeMaskLo = 'h2B0;
  localparam int ALdUeMaskHi = 'h2B4;
  localparam int AEccStatus = 'h300;
  localparam int AEccCeCount = 'h304;
  localparam int AEccUeCount = 'h308;
  localparam int AEccUeCapture = 'h30C;
  localparam int AEccInject = 'h310;

  // Profile word masks, in block order
  localparam int NumProfileWords = 16;
  localparam int ProfileBytes = 4 * NumProfileWords;
  localparam int unsigned ProfileMask[NumProfileWords] = '{
      'h0000_F337,
      'h0000_FFFF,
      'h80FF_FFFF,
      'hFFFF_FFFF,
      'hFFFF_FFFF,
      'h0FFF_0FFF,
      'h7FFF_3FFF,
      'h0FFF_7FFF,
      'h07FF_03FF,
      'hFF01_FF01,
      'h0017_FF03,
      'h0000_00FF,
      'h0000_FF01,
      'h00FF_FFFF,
      'h0000_FF73,
      'hFFFF_FFFF
  };
  localparam int unsigned IdValue = 'h4C52_5015;
  localparam int IrqBitDumpCut = 10;
  localparam int IrqBitEccCe = 11;
  localparam int IrqBitEccUe = 12;
  localparam int unsigned IrqMask = 'h1FFF;
  localparam int unsigned InjectMask = 'hFFFF_FF7F;
  localparam int DmaStatusDumpCut = 17;

  localparam int KindNone = 0;
  localparam int KindRw = 1;
  localparam int KindRo = 2;
  localparam int KindWo = 3;

  localparam longint Max32 = 64'hFFFF_FFFF;
  localparam int WatchdogCycles = 2_000_000;

  // DUT PORTS
  logic                                         clk_i = 1'b0;
  logic                                         rst_ni = 1'b0;
  logic                   [   ApbAddrWidth-1:0] paddr_i = '0;
  logic                                         psel_i = 1'b0;
  logic                                         penable_i = 1'b0;
  logic                                         pwrite_i = 1'b0;
  logic                   [   ApbDataWidth-1:0] pwdata_i = '0;
  logic                   [                3:0] pstrb_i = '0;
  logic                   [                2:0] pprot_i = '0;
  logic                                         pready_o;
  logic                   [   ApbDataWidth-1:0] prdata_o;
  logic                                         pslverr_o;
  logic                                         irq_o;
  logic                                         enable_next_o;
  channel_mask_t                                first_gates_next_o;
  logic                                         cfg_valid_o;
  logic                   [ SafetyCapWidth-1:0] safety_cap_o;
  profile_t                                     next_profile_o;
  window_table_t                                auto_windows_i = '0;
  snapshot_t                                    next_snapshot_o;
  snapshot_t              [     NumBuffers-1:0] snapshots_o;
  adapt_next_t                                  adapt_next_o;
  shift_table_t                                 auto_shifts_i = '0;
  shift_table_t           [                1:0] adapt_state_i = '0;
  logic                                         boundary_i = 1'b0;
  buffer_t                                      boundary_buffer_i = '0;
  logic                                         held_i = 1'b0;
  buffer_state_e          [     NumBuffers-1:0] buffer_state_i = '0;
  logic                                         init_done_i = 1'b0;
  frame_done_t                                  frame_done_i = '0;
  shot_counts_t                                 shot_counts_i = '0;
  ingress_counts_t                              ingress_counts_i = '0;
  ingress_global_counts_t                       ingress_global_counts_i = '0;
  hist_counts_t           [     NumBuffers-1:0] hist_counts_i = '0;
  frame_flags_t           [     NumBuffers-1:0] frame_flags_o;
  dma_ctrl_t                                    dma_ctrl_o;
  logic                                         desc_valid_o;
  logic                                         desc_ready_i = 1'b0;
  dma_desc_t                                    desc_o;
  logic                                         load_result_valid_i = 1'b0;
  dma_load_result_t                             load_result_i = '0;
  dma_error_t                                   dma_error_i = '0;
  logic                   [AgeCounterWidth-1:0] age_lower_hist_i = '0;
  logic                   [AgeCounterWidth-1:0] age_higher_hist_i = '0;
  logic                   [AgeCounterWidth-1:0] age_lower_points_i = '0;
  logic                   [AgeCounterWidth-1:0] age_higher_points_i = '0;
  ecc_events_t                                  ecc_events_i = '0;
  ecc_capture_t                                 ecc_capture_i = '0;
  logic                   [     NumBuffers-1:0][NumChannels-1:0] ecc_ue_flags_i = '0;
  ecc_inject_t                                  ecc_inject_o;
  logic                                         ecc_inject_fired_i = 1'b0;

  lrp_regs dut (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .paddr_i                (paddr_i),
      .psel_i                 (psel_i),
      .penable_i              (penable_i),
      .pwrite_i               (pwrite_i),
      .pwdata_i               (pwdata_i),
      .pstrb_i                (pstrb_i),
      .pprot_i                (pprot_i),
      .pready_o               (pready_o),
      .prdata_o               (prdata_o),
      .pslverr_o              (pslverr_o),
      .irq_o                  (irq_o),
      .enable_next_o          (enable_next_o),
      .first_gates_next_o     (first_gates_next_o),
      .cfg_valid_o            (cfg_valid_o),
      .safety_cap_o           (safety_cap_o),
      .next_profile_o         (next_profile_o),
      .auto_windows_i         (auto_windows_i),
      .next_snapshot_o        (next_snapshot_o),
      .snapshots_o            (snapshots_o),
      .adapt_next_o           (adapt_next_o),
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
      .frame_flags_o          (frame_flags_o),
      .ecc_events_i           (ecc_events_i),
      .ecc_capture_i          (ecc_capture_i),
      .ecc_ue_flags_i         (ecc_ue_flags_i),
      .ecc_inject_o           (ecc_inject_o),
      .ecc_inject_fired_i     (ecc_inject_fired_i),
      .dma_ctrl_o             (dma_ctrl_o),
      .desc_valid_o           (desc_valid_o),
      .desc_ready_i           (desc_ready_i),
      .desc_o                 (desc_o),
      .load_result_valid_i    (load_result_valid_i),
      .load_result_i          (load_result_i),
      .dma_error_i            (dma_error_i),
      .age_lower_hist_i       (age_lower_hist_i),
      .age_higher_hist_i      (age_higher_hist_i),
      .age_lower_points_i     (age_lower_points_i),
      .age_higher_points_i    (age_higher_points_i)
  );

  always #5 clk_i = ~clk_i;

  // CYCLE COUNT
  longint unsigned cycle = 0;

  // RANDOM SOURCES
  // Each process draws from its own xorshift state, so the streams do not depend on the order
  // in which the simulator wakes processes.
  int unsigned seed = 1;
  int unsigned rng_main;
  int unsigned rng_drive;
  int unsigned rng_dma;

  function automatic int unsigned next_random(ref int unsigned state);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  function automatic int unsigned rnd(int unsigned range);
    return next_random(rng_main) % range;
  endfunction

  // MODEL STATE
  int unsigned m_prof                      [  2] [16];
  int unsigned m_mode;
  int unsigned m_cols;
  int unsigned m_kmeta                     [  4];
  int unsigned m_offsets                   [ 64];
  int unsigned m_taps                      [ 64];
  int unsigned m_windows                   [128];
  int unsigned m_shots                     [ 64];
  int unsigned m_cal_table;
  int unsigned m_cal_index;
  int unsigned c_prof                      [  2] [16];
  int unsigned c_mode;
  int unsigned c_cols;
  int unsigned c_kmeta                     [  4];
  int unsigned c_offsets                   [ 64];
  int unsigned c_taps                      [ 64];
  int unsigned c_windows                   [128];
  int unsigned c_shots                     [ 64];
  int unsigned c_id;
  int unsigned m_last_id;
  bit          m_cfg_valid;
  int unsigned m_status_reason;
  int unsigned m_status_refused;
  int unsigned m_status_profile;
  snapshot_t   m_snap                      [  2];
  int unsigned m_snap_words                [  2] [16];
  int unsigned m_active;
  int unsigned m_frame_number;
  bit          m_phase_b;
  int unsigned m_since_commit              [  2];
  bit          m_enable;
  int unsigned m_irq_status;
  int unsigned m_irq_enable;
  bit          m_irq;
  bit          m_held_prev;
  int unsigned m_cap;
  bit          m_lock;
  int unsigned m_commit_count;
  // The transfer sampled in its setup phase, and what it will answer
  bit          m_pending;
  bit          m_ready;
  int          m_address;
  bit          m_write;
  int unsigned m_wdata;
  bit          m_commit;
  bit          m_err;
  int unsigned m_rdata;

  // Counter order: fired, suppressed, accepted, gated, out of window, missed, dropped, lost, CE, UE
  localparam int NumFrameCounts = 10;
  localparam int CountCe = 8;
  localparam int CountUe = 9;
  longint      m_count                     [  2] [NumFrameCounts];
  bit          m_flag_dropped              [  2];
  bit          m_flag_saturated            [  2];
  bit          m_flag_ingress              [  2];
  longint      m_lf_count                  [NumFrameCounts];
  longint      m_hold_count                [NumFrameCounts];
  // Fired slots per shift s, counted independently of m_count[.][0]
  longint      m_shift_count               [  2] [ 8];
  longint      m_lf_shift                  [  8];
  longint      m_hold_shift                [  8];
  int unsigned m_lf_number;
  int unsigned m_lf_info;
  int unsigned m_hold_info;
  shift_table_t m_lf_shifts;
  shift_table_t m_hold_shifts;
  // Last-dump set, no hold set
  int unsigned m_ld_number;
  int unsigned m_ld_info;
  int unsigned m_ld_length;
  shift_table_t m_ld_shifts;
  longint      m_frames_started;
  longint      m_frames_done;
  longint      m_held_cycles;
  longint      m_unattributed;
  longint      m_stray;
  int          m_in_flight;

  int unsigned m_dma_ctrl;
  int unsigned m_hist_base;
  int unsigned m_points_base;
  int unsigned m_desc_sel;
  int unsigned m_dim_offset                [  2] [ 4];
  int unsigned m_dim_stride                [  2] [ 4];
  int unsigned m_dim_size                  [  2] [ 4];
  int unsigned m_mod_ctrl                  [  2] [ 4];
  int unsigned m_mod_disp                  [  2] [ 4];
  int unsigned m_desc_count                [  2];
  int unsigned m_format;  // FORMAT staged for the histogram stream
  dma_desc_t   m_beats                     [  $];
  bit          m_sending;
  bit          m_waiting;
  int unsigned m_load_stream;
  bit          m_dma_error;
  int unsigned m_dma_error_stream;
  int unsigned m_dma_error_resp;
  int unsigned m_dma_error_addr;
  bit          m_loaded                    [  2];
  int unsigned m_load_reason               [  2];
  bit          m_dump_cut;

  // ECC: per-buffer flag, masks of the LF, hold and LD sets, global registers, and the events
  // and capture of the last cycle, which the unit registers before use
  bit          m_flag_ue                   [  2];
  channel_mask_t m_lf_mask;
  channel_mask_t m_hold_mask;
  channel_mask_t m_ld_mask;
  int unsigned m_ecc_status;
  longint      m_ecc_ce_total;
  longint      m_ecc_ue_total;
  ecc_capture_t m_capture;
  ecc_inject_t m_inject;
  ecc_events_t m_prev_events;
  ecc_capture_t m_prev_capture;

  // Statistics that show the directed cases really happened
  int unsigned seen_commit_accepted = 0;
  int unsigned seen_commit_refused = 0;
  int unsigned seen_reason                 [ 16];
  int unsigned seen_boundary = 0;
  int unsigned seen_frame_done = 0;
  int unsigned seen_beats = 0;
  int unsigned seen_beat_stalls = 0;
  int unsigned seen_errors_apb = 0;
  int unsigned seen_id_skips = 0;
  int unsigned seen_commit_at_boundary = 0;
  int unsigned seen_setup_samples = 0;
  int unsigned seen_late_samples = 0;
  int unsigned seen_first_gates = 0;
  int unsigned seen_shift_source           [  3];
  int unsigned seen_state_reads = 0;
  int unsigned seen_shift_reads = 0;
  int unsigned seen_ld_latches = 0;
  int unsigned seen_ld_held = 0;
  int unsigned seen_cuts = 0;
  int unsigned seen_cut_kept = 0;
  int unsigned seen_align_refusals = 0;
  int unsigned seen_lf_shifts_reads = 0;
  int unsigned seen_ld_reads = 0;
  int unsigned seen_packed_beats = 0;
  int unsigned seen_ecc_ce = 0;
  int unsigned seen_ecc_ue = 0;
  int unsigned seen_ecc_kept = 0;
  int unsigned seen_ecc_clear_counted = 0;
  int unsigned seen_captures = 0;
  int unsigned seen_capture_held = 0;
  int unsigned seen_capture_at_clear = 0;
  int unsigned seen_fires = 0;
  int unsigned seen_fire_with_write = 0;
  int unsigned seen_lf_ecc_reads = 0;
  int unsigned seen_ue_mask_reads = 0;
  int unsigned seen_ld_mask_latches = 0;
  int unsigned seen_ue_flags = 0;

  // MODEL FUNCTIONS
  function automatic int kind_of(int address);
    int a;
    a = address & 'hFFC;
    if ((a >= AProfileA && a < AProfileA + ProfileBytes)
        || (a >= AProfileB && a < AProfileB + ProfileBytes))
      return KindRw;
    if (a >= ARunProfile && a < ARunProfile + ProfileBytes) return KindRo;
    if (a >= AAdaptStateA && a < AAdaptStateB + 32) return KindRo;
    if (a >= ALfShifts && a < ALfShifts + 32) return KindRo;
    if (a >= ALdShifts && a < ALdShifts + 32) return KindRo;
    case (a)
      ALfEcc, ALfUeMaskLo, ALfUeMaskHi, ALdUeMaskLo, ALdUeMaskHi, AEccCeCount, AEccUeCount,
      AEccUeCapture:
      return KindRo;
      AEccStatus, AEccInject: return KindRw;
      ACtrl, AIrqStatus, AIrqEnable, ASafetyCap, ACalAddr, ACalData, AMode, 'h030, 'h034, 'h038,
      'h03C, ADmaCtrl, ADmaStatus, ADmaHistBase, ADmaPointsBase, ADescSel, ADimOffset,
      ADimStride, ADimSize, AModCtrl, AModDisp, ADescCount:
      return KindRw;
      AId, AStatus, AActiveId, ACommitStatus, AFramesStarted, AFramesDone, AHeldCycles,
      AUnattributed, AStrayMarkers, 'h120, 'h124, 'h128, 'h12C, 'h130, 'h134, 'h138, 'h13C,
      'h140, 'h144, 'h148, 'h14C, 'h150, ADmaErrAddr, 'h234, 'h238, 'h23C, 'h240, ALdNumber,
      ALdInfo, ALdLength:
      return KindRo;
      ACommit, ACounterClear, ADmaLoad: return KindWo;
      default: return KindNone;
    endcase
  endfunction

  function automatic profile_t profile_of(int unsigned w[16]);
    profile_t p;
    p.bin_shift = w[0][2:0];
    p.zoom_shift = w[0][5:4];
    p.binning = binning_e'(w[0][8]);
    p.window_source = window_source_e'(w[0][9]);
    p.miss_limit = w[0][15:12];
    p.shots = w[1][15:0];
    p.period_cyc = w[2][15:0];
    p.dither_amplitude = w[2][23:16];
    p.dither_enable = w[2][31];
    p.channel_mask = {w[4], w[3]};
    p.spad_on_cyc = w[5][11:0];
    p.spad_off_cyc = w[5][27:16];
    p.gate_start = w[6][13:0];
    p.gate_end = w[6][30:16];
    p.range_end = w[7][14:0];
    p.tdc_bound_cyc = w[7][27:16];
    p.ambient_start = w[8][9:0];
    p.ambient_length = w[8][26:16];
    p.pileup_enable = w[9][0];
    p.dead_time = w[9][15:8];
    p.fine_pileup = w[9][16];
    p.fine_dead_time = w[9][31:24];
    p.kernel_index = w[10][1:0];
    p.threshold_k = w[10][15:8];
    p.nms_radius = w[10][18:16];
    p.interp = interp_e'(w[10][20]);
    p.dump_interval = w[11][7:0];
    p.spatial = w[12][0];
    p.spatial_gate = w[12][15:8];
    p.weight_centre = w[13][7:0];
    p.weight_edge = w[13][15:8];
    p.weight_corner = w[13][23:16];
    p.adapt = adapt_e'(w[14][1:0]);
    p.shift_max = w[14][6:4];
    p.conf_high = w[14][15:8];
    p.int_low = w[15][15:0];
    p.int_high = w[15][31:16];
    return p;
  endfunction

  // Processing time P of a frame, with or without the spatial filter
  function automatic longint frame_limit(bit filtered, int unsigned cols);
    longint columns;
    columns = (cols == 0) ? 8 : (1 << (cols - 1));
    return filtered ? 17000 + (columns + 1) * 256 : 17000;
  endfunction

  // Lowest failing reason of one profile, with integer arithmetic
  function automatic int profile_reason(int unsigned w[16], int profile, int unsigned mode,
                                        int unsigned cols, bit filtered, int unsigned kmeta[4],
                                        int unsigned windows[128]);
    int bin_shift, zoom_shift, zoom, manual, shots, period, amplitude, dither, spad_on, spad_off;
    int gate_start, gate_end, range_end, tdc_bound, ambient_start, ambient_length, pileup;
    int dead_time, fine_pileup, fine_dead_time, kernel, nms, min_period, length, centre;
    bit runs_zoom, late, spatial;
    int unsigned weights, adapt, shift_max, conf_high, int_low, int_high, k_field;
    longint selected;
    longint limit;
    bin_shift = w[0] & 7;
    zoom_shift = (w[0] >> 4) & 3;
    zoom = (w[0] >> 8) & 1;
    manual = (w[0] >> 9) & 1;
    shots = w[1] & 'hFFFF;
    period = w[2] & 'hFFFF;
    amplitude = (w[2] >> 16) & 'hFF;
    dither = (w[2] >> 31) & 1;
    spad_on = w[5] & 'hFFF;
    spad_off = (w[5] >> 16) & 'hFFF;
    gate_start = w[6] & 'h3FFF;
    gate_end = (w[6] >> 16) & 'h7FFF;
    range_end = w[7] & 'h7FFF;
    tdc_bound = (w[7] >> 16) & 'hFFF;
    ambient_start = w[8] & 'h3FF;
    ambient_length = (w[8] >> 16) & 'h7FF;
    pileup = w[9] & 1;
    dead_time = (w[9] >> 8) & 'hFF;
    fine_pileup = (w[9] >> 16) & 1;
    fine_dead_time = (w[9] >> 24) & 'hFF;
    kernel = w[10] & 3;
    nms = (w[10] >> 16) & 7;
    spatial = w[12][0];
    weights = w[13] & 'hFF_FFFF;
    adapt = w[14] & 3;
    shift_max = (w[14] >> 4) & 7;
    conf_high = (w[14] >> 8) & 'hFF;
    int_low = w[15] & 'hFFFF;
    int_high = w[15] >> 16;
    k_field = (w[10] >> 8) & 'hFF;
    selected = (longint'(shots) + (longint'(1) << shift_max) - 1) / (longint'(1) << shift_max);
    limit = frame_limit(spatial || filtered, cols);
    min_period = dither ? period - amplitude : period;
    runs_zoom = (profile == 0 && mode == 1) || (mode == 2 && zoom == 1);
    length = kmeta[kernel] & 'h1F;
    centre = (kmeta[kernel] >> 8) & 'hF;
    late = 0;
    if (runs_zoom && manual == 1) begin
      for (int i = 0; i < 128; i++) begin
        if (windows[i][31] && int'(windows[i] & 'h3FFF) + (512 << zoom_shift) > range_end) late = 1;
      end
    end
    if (gate_start >= gate_end || gate_end > range_end) return 1;
    if (longint'(range_end) > (longint'(1024) << bin_shift)) return 2;
    if (shots != 0 && longint'(shots) * longint'(min_period) < limit) return 3;
    if (spad_off > 682 || spad_on >= spad_off) return 4;
    if (spad_off + tdc_bound >= min_period || min_period <= 0) return 5;
    if (pileup == 1 && dead_time > 127) return 6;
    if (shots == 0) return 7;
    if (length == 0 || length > 16 || centre >= length) return 8;
    if (late) return 9;
    if (mode == 3 || nms < 1 || nms > 4 || ambient_length == 0
        || ambient_start + ambient_length > 1024 || adapt == 3)
      return 10;
    if (fine_pileup == 1 && (fine_dead_time == 0 || fine_dead_time > 127)) return 11;
    if (spatial && weights == 0) return 12;
    if (spatial && adapt != 0) return 13;
    if (adapt != 0 && selected < 16) return 14;
    if (adapt == 2 && (longint'(int_high) < 4 * longint'(int_low) || conf_high < k_field))
      return 15;
    return 0;
  endfunction

  function automatic void model_validate(output int unsigned reason, output int unsigned profile);
    int a, b;
    bit filtered;
    filtered = m_mode == 2 && (m_prof[0][12][0] || m_prof[1][12][0]);
    a = profile_reason(m_prof[0], 0, m_mode, m_cols, filtered, m_kmeta, m_windows);
    b = 0;
    if (m_mode == 2) b = profile_reason(m_prof[1], 1, m_mode, m_cols, filtered, m_kmeta, m_windows);
    if (a != 0) begin
      reason  = a;
      profile = 0;
    end else begin
      reason  = b;
      profile = (b != 0);
    end
  endfunction

  function automatic bit next_is_b();
    return c_mode == 2 && m_phase_b;
  endfunction

  function automatic snapshot_t model_next_snapshot();
    snapshot_t s;
    int unsigned p, n, k;
    binning_e binning;
    p = next_is_b();
    s = '0;
    s.valid = m_cfg_valid;
    s.cfg_id = c_id[7:0];
    s.profile_b = p[0];
    s.frame_number = m_frame_number;
    n = c_prof[p][11] & 'hFF;
    s.dump = n != 0 && (m_since_commit[p] % n) == 0;
    s.dma_hist = m_dma_ctrl[0];
    s.dma_points = m_dma_ctrl[1];
    s.profile = profile_of(c_prof[p]);
    s.cols = cols_e'(c_cols[1:0]);
    if (c_mode == 1) binning = BinningZoom;
    else if (c_mode == 2) binning = binning_e'(c_prof[p][0][8]);
    else binning = BinningCoarse;
    s.binning = binning;
    k = c_prof[p][10] & 3;
    s.kernel_meta.length = c_kmeta[k][4:0];
    s.kernel_meta.centre = c_kmeta[k][11:8];
    for (int t = 0; t < 16; t++) s.kernel_taps[t] = c_taps[k*16+t][7:0];
    for (int c = 0; c < 64; c++) s.offsets[c] = c_offsets[c][15:0];
    for (int c = 0; c < 64; c++) begin
      int unsigned shift_max;
      shift_max = (c_prof[p][14] >> 4) & 7;
      case (c_prof[p][14] & 3)
        1: s.shifts[c] = shift_t'((c_shots[c] < shift_max) ? c_shots[c] : shift_max);
        2: s.shifts[c] = auto_shifts_i[c];
        default: s.shifts[c] = '0;
      endcase
      for (int w = 0; w < 2; w++) begin
        if (binning == BinningCoarse) begin
          s.windows[c][w] = '0;
        end else if (c_prof[p][0][9]) begin
          s.windows[c][w].valid = c_windows[c*2+w][31];
          s.windows[c][w].start = c_windows[c*2+w][13:0];
        end else begin
          s.windows[c][w] = auto_windows_i[c][w];
        end
      end
    end
    return s;
  endfunction

  function automatic int unsigned cal_entry();
    case (m_cal_table)
      0: return m_offsets[m_cal_index%64];
      1: return m_taps[m_cal_index%64];
      2: return m_windows[m_cal_index%128];
      default: return m_shots[m_cal_index%64];
    endcase
  endfunction

  // Channel 8j + k of a shift table in bits 4k+2:4k of word j
  function automatic int unsigned shift_word(shift_table_t shifts, int unsigned j);
    int unsigned word;
    word = 0;
    for (int k = 0; k < 8; k++) word |= int'(shifts[8*j+k]) << (4 * k);
    return word;
  endfunction

  function automatic int unsigned capture_value(ecc_capture_t capture);
    return capture.buffer | (capture.bank << 1) | (capture.row << 5) | (capture.syndrome << 16)
        | (1 << 31);
  endfunction

  function automatic int unsigned inject_value(ecc_inject_t inject);
    return inject.bit_a | (inject.bit_b << 8) | (inject.double_bit << 15) | (inject.bank << 16)
        | (inject.row << 20) | (inject.any_row << 30) | (inject.armed << 31);
  endfunction

  function automatic ecc_inject_t inject_fields(int unsigned word);
    ecc_inject_t inject;
    inject.bit_a = word[6:0];
    inject.bit_b = word[14:8];
    inject.double_bit = word[15];
    inject.bank = word[19:16];
    inject.row = word[29:20];
    inject.any_row = word[30];
    inject.armed = word[31];
    return inject;
  endfunction

  function automatic int unsigned model_read(int address);
    int a;
    a = address & 'hFFC;
    if (a >= AProfileA && a < AProfileA + ProfileBytes) return m_prof[0][(a-AProfileA)/4];
    if (a >= AProfileB && a < AProfileB + ProfileBytes) return m_prof[1][(a-AProfileB)/4];
    if (a >= ARunProfile && a < ARunProfile + ProfileBytes)
      return m_snap_words[m_active][(a-ARunProfile)/4];
    if (a >= ALfShifts && a < ALfShifts + 32) return shift_word(m_hold_shifts, (a - ALfShifts) / 4);
    if (a >= ALdShifts && a < ALdShifts + 32) return shift_word(m_ld_shifts, (a - ALdShifts) / 4);
    if (a >= AAdaptStateA && a < AAdaptStateB + 32) begin
      int unsigned word, profile, first;
      profile = (a >= AAdaptStateB);
      first = 8 * ((a - (profile ? AAdaptStateB : AAdaptStateA)) / 4);
      word = 0;
      for (int k = 0; k < 8; k++) word |= int'(adapt_state_i[profile][first+k]) << (4 * k);
      return word;
    end
    case (a)
      AId: return IdValue;
      ACtrl: return m_enable;
      AStatus:
      return m_cfg_valid | ((m_in_flight != 0) << 1) | (held_i << 2) | (init_done_i << 3)
          | (buffer_state_i[0] << 4) | (buffer_state_i[1] << 6);
      AActiveId:
      return m_snap[m_active].cfg_id | (m_snap[m_active].profile_b << 8) | (m_active << 9);
      ACommitStatus:
      return m_status_reason | (m_status_refused << 4) | (m_status_profile << 5) | (c_id << 8)
          | (m_cfg_valid << 16);
      AIrqStatus: return m_irq_status;
      AIrqEnable: return m_irq_enable;
      ASafetyCap: return m_cap | (m_lock << 31);
      ACalAddr: return m_cal_index | (m_cal_table << 8);
      ACalData: return cal_entry();
      AMode: return m_mode | (m_cols << 4);
      'h030, 'h034, 'h038, 'h03C: return m_kmeta[(a-'h030)/4];
      AFramesStarted: return m_frames_started;
      AFramesDone: return m_frames_done;
      AHeldCycles: return m_held_cycles;
      AUnattributed: return m_unattributed;
      AStrayMarkers: return m_stray;
      ALfNumber: return m_lf_number;
      ALfInfo: return m_hold_info;
      ALfShots: return m_hold_count[0] | (m_hold_count[1] << 16);
      'h12C, 'h130, 'h134, 'h138, 'h13C, 'h140: return m_hold_count[2+(a-'h12C)/4];
      'h144, 'h148, 'h14C, 'h150: begin
        int n;
        n = (a - ALfShiftShots) / 4;
        return m_hold_shift[2*n] | (m_hold_shift[2*n+1] << 16);
      end
      ADmaCtrl: return m_dma_ctrl;
      ADmaStatus:
      return m_dma_error | (m_dma_error_stream << 1) | (m_dma_error_resp << 2) | (m_loaded[0] << 4)
          | (m_loaded[1] << 5) | (m_load_reason[0] << 8) | (m_load_reason[1] << 12)
          | ((m_sending || m_waiting) << 16) | (m_dump_cut << DmaStatusDumpCut);
      ADmaErrAddr: return m_dma_error_addr;
      ADmaHistBase: return m_hist_base;
      ADmaPointsBase: return m_points_base;
      ADescSel: return m_desc_sel;
      ADimOffset: return m_dim_offset[m_desc_sel&1][m_desc_sel>>1];
      ADimStride: return m_dim_stride[m_desc_sel&1][m_desc_sel>>1];
      ADimSize: return m_dim_size[m_desc_sel&1][m_desc_sel>>1];
      AModCtrl: return m_mod_ctrl[m_desc_sel&1][m_desc_sel>>1];
      AModDisp: return m_mod_disp[m_desc_sel&1][m_desc_sel>>1];
      ADescCount:
      return m_desc_count[m_desc_sel&1] | (((m_desc_sel & 1) == 0) ? (m_format << 8) : 0);
      'h234: return age_lower_hist_i;
      'h238: return age_higher_hist_i;
      'h23C: return age_lower_points_i;
      'h240: return age_higher_points_i;
      ALdNumber: return m_ld_number;
      ALdInfo: return m_ld_info;
      ALdLength: return m_ld_length;
      ALfEcc: return m_hold_count[CountCe] | (m_hold_count[CountUe] << 16);
      ALfUeMaskLo: return m_hold_mask[31:0];
      ALfUeMaskHi: return m_hold_mask[63:32];
      ALdUeMaskLo: return m_ld_mask[31:0];
      ALdUeMaskHi: return m_ld_mask[63:32];
      AEccStatus: return m_ecc_status;
      AEccCeCount: return m_ecc_ce_total;
      AEccUeCount: return m_ecc_ue_total;
      AEccUeCapture: return m_ecc_status[1] ? capture_value(m_capture) : 0;
      AEccInject: return inject_value(m_inject);
      default: return 0;
    endcase
  endfunction

  function automatic bit model_error(int address, bit write, int unsigned data, int unsigned strb);
    int k;
    k = kind_of(address);
    if (k == KindNone) return 1;
    if (!write) return 0;
    if (k == KindRo || strb != 'hF) return 1;
    if ((address & 'hFFC) == ASafetyCap && (m_lock || (data & 'h7FF) > m_cap)) return 1;
    if ((address & 'hFFC) == ADmaLoad && (m_sending || m_waiting)) return 1;
    return 0;
  endfunction

  function automatic void model_reset();
    for (int p = 0; p < 2; p++) begin
      for (int i = 0; i < NumProfileWords; i++) begin
        m_prof[p][i] = 0;
        c_prof[p][i] = 0;
      end
    end
    m_mode = 0;
    c_mode = 0;
    m_cols = 0;
    c_cols = 0;
    for (int k = 0; k < 4; k++) begin
      m_kmeta[k] = 1;
      c_kmeta[k] = 1;
    end
    for (int i = 0; i < 64; i++) begin
      m_offsets[i] = 0;
      m_taps[i] = 0;
      m_shots[i] = 0;
      c_shots[i] = 0;
      c_offsets[i] = 0;
      c_taps[i] = 0;
    end
    for (int i = 0; i < 128; i++) begin
      m_windows[i] = 0;
      c_windows[i] = 0;
    end
    m_cal_table = 0;
    m_cal_index = 0;
    c_id = 0;
    m_last_id = 0;
    m_cfg_valid = 0;
    m_status_reason = 0;
    m_status_refused = 0;
    m_status_profile = 0;
    for (int b = 0; b < 2; b++) begin
      m_snap[b] = '0;
      for (int i = 0; i < NumProfileWords; i++) m_snap_words[b][i] = 0;
      for (int i = 0; i < NumFrameCounts; i++) m_count[b][i] = 0;
      for (int i = 0; i < 8; i++) m_shift_count[b][i] = 0;
      m_flag_ue[b] = 0;
      m_flag_dropped[b] = 0;
      m_flag_saturated[b] = 0;
      m_flag_ingress[b] = 0;
      m_since_commit[b] = 0;
      m_loaded[b] = 0;
      m_load_reason[b] = 0;
    end
    m_active = 0;
    m_frame_number = 0;
    m_phase_b = 0;
    m_enable = 0;
    m_irq_status = 0;
    m_irq_enable = 0;
    m_irq = 0;
    m_held_prev = 0;
    m_cap = 1024;
    m_lock = 0;
    m_commit_count = 0;
    m_pending = 0;
    m_ready = 0;
    for (int i = 0; i < NumFrameCounts; i++) begin
      m_lf_count[i]   = 0;
      m_hold_count[i] = 0;
    end
    for (int i = 0; i < 8; i++) begin
      m_lf_shift[i]   = 0;
      m_hold_shift[i] = 0;
    end
    m_lf_mask = '0;
    m_hold_mask = '0;
    m_ld_mask = '0;
    m_ecc_status = 0;
    m_ecc_ce_total = 0;
    m_ecc_ue_total = 0;
    m_capture = '0;
    m_inject = '0;
    m_prev_events = '0;
    m_prev_capture = '0;
    m_lf_number = 0;
    m_lf_info = 0;
    m_hold_info = 0;
    m_lf_shifts = '0;
    m_hold_shifts = '0;
    m_ld_number = 0;
    m_ld_info = 0;
    m_ld_length = 0;
    m_ld_shifts = '0;
    m_format = 0;
    m_dump_cut = 0;
    m_frames_started = 0;
    m_frames_done = 0;
    m_held_cycles = 0;
    m_unattributed = 0;
    m_stray = 0;
    m_in_flight = 0;
    m_dma_ctrl = 0;
    m_hist_base = 0;
    m_points_base = 0;
    m_desc_sel = 0;
    for (int s = 0; s < 2; s++) begin
      m_desc_count[s] = 0;
      for (int i = 0; i < 4; i++) begin
        m_dim_offset[s][i] = 0;
        m_dim_stride[s][i] = 0;
        m_dim_size[s][i]   = 0;
        m_mod_ctrl[s][i]   = 0;
        m_mod_disp[s][i]   = 0;
      end
    end
    m_beats.delete();
    m_sending = 0;
    m_waiting = 0;
    m_load_stream = 0;
    m_dma_error = 0;
    m_dma_error_stream = 0;
    m_dma_error_resp = 0;
    m_dma_error_addr = 0;
  endfunction

  function automatic longint add_sat(longint value, longint increment, longint limit);
    return (value + increment > limit) ? limit : value + increment;
  endfunction

  // Writes of one completed, error-free APB transfer
  function automatic void model_write(int address, int unsigned data, int unsigned events);
    int a;
    a = address & 'hFFC;
    if (a >= AProfileA && a < AProfileA + ProfileBytes)
      m_prof[0][(a-AProfileA)/4] = data & ProfileMask[(a-AProfileA)/4];
    if (a >= AProfileB && a < AProfileB + ProfileBytes)
      m_prof[1][(a-AProfileB)/4] = data & ProfileMask[(a-AProfileB)/4];
    case (a)
      ACtrl: m_enable = data[0];
      AIrqEnable: m_irq_enable = data & IrqMask;
      AEccInject: m_inject = inject_fields(data);
      ASafetyCap: begin
        m_cap  = data & 'h7FF;
        m_lock = data[31];
      end
      ACalAddr: begin
        m_cal_index = data & 'hFF;
        m_cal_table = (data >> 8) & 3;
      end
      ACalData: begin
        case (m_cal_table)
          0: begin
            m_offsets[m_cal_index%64] = data & 'hFFFF;
            m_cal_index = (m_cal_index % 64 + 1) % 64;
          end
          1: begin
            m_taps[m_cal_index%64] = data & 'hFF;
            m_cal_index = (m_cal_index % 64 + 1) % 64;
          end
          2: begin
            m_windows[m_cal_index%128] = data & 'h8000_3FFF;
            m_cal_index = (m_cal_index % 128 + 1) % 128;
          end
          default: begin
            m_shots[m_cal_index%64] = data & 7;
            m_cal_index = (m_cal_index % 64 + 1) % 64;
          end
        endcase
      end
      AMode: begin
        m_mode = data & 3;
        m_cols = (data >> 4) & 3;
      end
      'h030, 'h034, 'h038, 'h03C: m_kmeta[(a-'h030)/4] = data & 'h0F1F;
      ADmaCtrl: m_dma_ctrl = data & 3;
      ADmaHistBase: m_hist_base = data & 'hFFFF_FFF0;
      ADmaPointsBase: m_points_base = data & 'hFFFF_FFF0;
      ADescSel: m_desc_sel = data & 7;
      ADimOffset: m_dim_offset[m_desc_sel&1][m_desc_sel>>1] = data;
      ADimStride: m_dim_stride[m_desc_sel&1][m_desc_sel>>1] = data;
      ADimSize: m_dim_size[m_desc_sel&1][m_desc_sel>>1] = data & 'hFFFF;
      AModCtrl: m_mod_ctrl[m_desc_sel&1][m_desc_sel>>1] = data & 'hFFFF_0133;
      AModDisp: m_mod_disp[m_desc_sel&1][m_desc_sel>>1] = data;
      ADescCount: begin
        m_desc_count[m_desc_sel&1] = data & 'h77;
        if ((m_desc_sel & 1) == 0) m_format = data[8];
      end
      ADmaLoad: begin
        int unsigned s;
        s = data & 1;
        m_load_stream = s;
        for (int k = 0; k < 4; k++) begin
          dma_desc_t beat;
          beat.stream = dma_stream_e'(s[0]);
          beat.index = k[1:0];
          beat.dim_valid = k < (m_desc_count[s] & 7);
          beat.dim.offset = m_dim_offset[s][k];
          beat.dim.stride = m_dim_stride[s][k];
          beat.dim.size = m_dim_size[s][k][15:0];
          beat.mod_valid = k < ((m_desc_count[s] >> 4) & 7);
          beat.mod.target = m_mod_ctrl[s][k][1:0];
          beat.mod.param = dma_param_e'(m_mod_ctrl[s][k][5:4]);
          beat.mod.subtract = m_mod_ctrl[s][k][8];
          beat.mod.displacement = m_mod_disp[s][k];
          beat.mod.count = m_mod_ctrl[s][k][31:16];
          beat.last = k == 3;
          beat.num_dims = m_desc_count[s][2:0];
          beat.num_mods = m_desc_count[s][6:4];
          beat.format = (s == 0) ? dump_format_e'(m_format[0]) : DumpRaw;
          m_beats.push_back(beat);
        end
        m_sending = 1;
        m_loaded[s] = 0;
        m_load_reason[s] = 0;
      end
      default: ;
    endcase
  endfunction

  // MODEL STEP
  // Runs at the falling edge. It checks every output against the state after the last rising
  // edge, then advances the model to the state after the next one.
  function automatic void model_step();
    bit access, complete, commit_access, commit_done, err, accepted, lf_read, counter_clear;
    bit dma_clear, cut_clear, w1c;
    int address;
    int unsigned expected_data, events, reason, profile, new_id, b;
    snapshot_t next_snapshot, old_snap[2];
    longint old_count[2][NumFrameCounts];
    longint old_shift_count[2][8];
    int unsigned old_lf_number, old_lf_info;
    longint old_lf_count[NumFrameCounts];
    channel_mask_t old_lf_mask;
    int unsigned ecc_clear, ecc_events;
    longint ce_step, ue_step;
    longint old_lf_shift[8];
    shift_table_t old_lf_shifts;
    longint increment;

    if (!rst_ni) begin
      check(pready_o === 1'b0, "pready low in reset");
      model_reset();
      return;
    end

    // OUTPUT CHECKS
    next_snapshot = model_next_snapshot();
    check(irq_o === m_irq, $sformatf("irq_o %0b expected %0b", irq_o, m_irq));
    check(cfg_valid_o === m_cfg_valid, "cfg_valid_o");
    check(safety_cap_o === m_cap[10:0], "safety_cap_o");
    check(snapshots_o[0] === m_snap[0], "snapshot 0");
    check(snapshots_o[1] === m_snap[1], "snapshot 1");
    check(next_snapshot_o === next_snapshot, $sformatf(
          "next snapshot id %0d/%0d b %0b/%0b dump %0b/%0b frame %0d/%0d",
          next_snapshot_o.cfg_id,
          next_snapshot.cfg_id,
          next_snapshot_o.profile_b,
          next_snapshot.profile_b,
          next_snapshot_o.dump,
          next_snapshot.dump,
          next_snapshot_o.frame_number,
          next_snapshot.frame_number
          ));
    check(next_profile_o === next_snapshot.profile, "next_profile_o");
    begin
      adapt_next_t expected_next;
      expected_next.cfg_id = c_id[7:0];
      expected_next.profile_b = next_is_b();
      expected_next.shift_max_a = c_prof[0][14][6:4];
      expected_next.shift_max_b = c_prof[1][14][6:4];
      for (int c = 0; c < 64; c++) expected_next.shots_table[c] = c_shots[c][2:0];
      check(adapt_next_o === expected_next, $sformatf(
            "adapt_next_o id %0d/%0d b %0b/%0b max %0d,%0d/%0d,%0d",
            adapt_next_o.cfg_id,
            expected_next.cfg_id,
            adapt_next_o.profile_b,
            expected_next.profile_b,
            adapt_next_o.shift_max_a,
            adapt_next_o.shift_max_b,
            expected_next.shift_max_a,
            expected_next.shift_max_b
            ));
    end
    check(next_snapshot_o.binning === next_snapshot.binning, $sformatf(
          "next binning %0d expected %0d mode %0d phase %0b words %h %h",
          next_snapshot_o.binning,
          next_snapshot.binning,
          c_mode,
          m_phase_b,
          c_prof[0][0],
          c_prof[1][0]
          ));
    for (int i = 0; i < 2; i++) begin
      check(
          frame_flags_o[i].dropped === m_flag_dropped[i]
            && frame_flags_o[i].saturated === m_flag_saturated[i]
            && frame_flags_o[i].ingress_error === m_flag_ingress[i]
            && frame_flags_o[i].ue === m_flag_ue[i],
          $sformatf("frame flags %0d", i));
    end
    check(ecc_inject_o === m_inject, $sformatf(
          "ecc_inject_o %h expected %h", ecc_inject_o, m_inject));
    check(
        dma_ctrl_o.hist_enable === m_dma_ctrl[0] && dma_ctrl_o.points_enable === m_dma_ctrl[1]
          && dma_ctrl_o.hist_base === m_hist_base && dma_ctrl_o.points_base === m_points_base,
        "dma_ctrl_o");
    check(desc_valid_o === m_sending, "desc_valid_o");
    if (m_sending) begin
      check(desc_o === m_beats[0], $sformatf("descriptor beat %0d", m_beats[0].index));
    end

    // APB
    // A transfer is sampled in its setup phase, or in its first access cycle when the setup fell
    // into reset. Its response and data are those of the sampling cycle.
    complete = m_pending && m_ready;
    check(pready_o === complete, $sformatf(
          "pready %0b, expected %0b at commit count %0d", pready_o, complete, m_commit_count));
    if (m_pending) begin
      check(psel_i && penable_i && int'(paddr_i) == m_address && pwrite_i == m_write,
            "access phase differs from its setup");
    end
    commit_done = complete && m_commit;
    err = 0;
    w1c = 0;
    dma_clear = 0;
    cut_clear = 0;
    lf_read = 0;
    counter_clear = 0;
    ecc_clear = 0;
    address = m_address;
    if (complete) begin
      err = m_err;
      if (err) seen_errors_apb++;
      check(pslverr_o === err, $sformatf(
            "pslverr %0b at 0x%03h write %0b", pslverr_o, address, m_write));
      check(prdata_o === m_rdata, $sformatf(
            "prdata 0x%08h expected 0x%08h at 0x%03h", prdata_o, m_rdata, address));
      if (!err && m_write && (address & 'hFFC) == AIrqStatus) w1c = 1;
      if (!err && m_write && (address & 'hFFC) == ADmaStatus) begin
        dma_clear = m_wdata[0];
        cut_clear = m_wdata[DmaStatusDumpCut];
      end
      if (!err && m_write && (address & 'hFFC) == ACounterClear) counter_clear = m_wdata[0];
      if (!err && m_write && (address & 'hFFC) == AEccStatus) ecc_clear = m_wdata & 7;
    end else begin
      check(pslverr_o === 1'b0 && prdata_o === '0, "response outside a completion");
    end
    if (m_pending && !complete) m_commit_count++;
    if (complete) m_pending = 0;
    if (psel_i && !m_pending && !complete) begin
      m_pending = 1;
      m_address = int'(paddr_i);
      m_write = pwrite_i;
      m_wdata = pwdata_i;
      m_commit = pwrite_i && (m_address & 'hFFC) == ACommit && pstrb_i == 4'hF && pwdata_i[0];
      m_err = model_error(m_address, pwrite_i, pwdata_i, pstrb_i);
      m_rdata = (pwrite_i || m_err || kind_of(m_address) == KindWo) ? 0 : model_read(m_address);
      m_commit_count = 0;
      if (!m_err && !pwrite_i && (m_address & 'hFFC) == ALfNumber) lf_read = 1;
      if (!m_err && !pwrite_i && (m_address & 'hFFC) >= AAdaptStateA
          && (m_address & 'hFFC) < AAdaptStateB + 32 && m_rdata != 0)
        seen_state_reads++;
      if (!m_err && !pwrite_i && (m_address & 'hFFC) >= ALfShiftShots
          && (m_address & 'hFFC) <= ALfShiftShots + 12 && m_rdata != 0)
        seen_shift_reads++;
      if (!m_err && !pwrite_i && (m_address & 'hFFC) >= ALfShifts
          && (m_address & 'hFFC) < ALfShifts + 32 && m_rdata != 0)
        seen_lf_shifts_reads++;
      if (!m_err && !pwrite_i && (m_address & 'hFFC) >= ALdNumber
          && (m_address & 'hFFC) < ALdShifts + 32 && m_rdata != 0)
        seen_ld_reads++;
      if (!m_err && !pwrite_i && (m_address & 'hFFC) == ALfEcc && m_rdata != 0) seen_lf_ecc_reads++;
      if (!m_err && !pwrite_i && (m_address & 'hFFC) inside {ALfUeMaskLo, ALfUeMaskHi, ALdUeMaskLo,
                                                             ALdUeMaskHi} && m_rdata != 0)
        seen_ue_mask_reads++;
      if (!penable_i) seen_setup_samples++;
      else seen_late_samples++;
      m_ready = !m_commit;
    end else begin
      m_ready = m_pending && m_commit && m_commit_count == 8;
    end

    // PRE-STATE COPIES
    old_snap = m_snap;
    old_count = m_count;
    old_shift_count = m_shift_count;
    old_lf_number = m_lf_number;
    old_lf_info = m_lf_info;
    old_lf_count = m_lf_count;
    old_lf_mask = m_lf_mask;
    old_lf_shift = m_lf_shift;
    old_lf_shifts = m_lf_shifts;

    // COMMIT
    accepted = 0;
    if (commit_done) begin
      if (boundary_i) seen_commit_at_boundary++;
      model_validate(reason, profile);
      seen_reason[reason]++;
      m_status_reason  = reason;
      m_status_refused = reason != 0;
      m_status_profile = profile;
      if (reason == 0) begin
        accepted = 1;
        seen_commit_accepted++;
        new_id = 0;
        for (int k = 1; k <= 256; k++) begin
          int unsigned candidate;
          candidate = (m_last_id + k) % 256;
          if (candidate != c_id && !(old_snap[0].valid && candidate == old_snap[0].cfg_id)
              && !(old_snap[1].valid && candidate == old_snap[1].cfg_id)) begin
            new_id = candidate;
            if (k > 1) seen_id_skips++;
            break;
          end
        end
      end else begin
        seen_commit_refused++;
      end
    end

    // FIRST GATES
    // The gates of a boundary in the next cycle, with a commit completing now already applied
    begin
      profile_t gate_profile;
      channel_mask_t expected_gates;
      gate_profile   = accepted ? profile_of(m_prof[0]) : next_snapshot.profile;
      expected_gates = (gate_profile.spad_on_cyc == '0) ? gate_profile.channel_mask : '0;
      check(first_gates_next_o === expected_gates, $sformatf(
            "first gates %h expected %h", first_gates_next_o, expected_gates));
      if (accepted && expected_gates != '0) seen_first_gates++;
    end

    // EVENTS
    events = 0;
    events[0] = frame_done_i.valid;
    events[1] = accepted;
    events[2] = commit_done && !accepted;
    events[3] = hist_counts_i[0].dropped != 0 || hist_counts_i[1].dropped != 0;
    events[4] = hist_counts_i[0].saturation_lost != 0 || hist_counts_i[1].saturation_lost != 0;
    events[5] = shot_counts_i.suppressed;
    events[6] = held_i && !m_held_prev;
    events[7] = ingress_global_counts_i.stray_marker || ingress_global_counts_i.unattributed != 0
        || ingress_counts_i.missed_marker;
    events[8] = dma_error_i.valid;
    events[9] = load_result_valid_i && load_result_i.refused;
    events[IrqBitDumpCut] = frame_done_i.valid && frame_done_i.dump_cut;
    ce_step = m_prev_events.ce[0] + m_prev_events.ce[1];
    ue_step = m_prev_events.ue[0] + m_prev_events.ue[1];
    events[IrqBitEccCe] = ce_step != 0;
    events[IrqBitEccUe] = ue_step != 0 || m_prev_capture.valid;
    if (events[IrqBitDumpCut]) seen_cuts++;
    if (events[IrqBitDumpCut] && w1c && m_wdata[IrqBitDumpCut]) seen_cut_kept++;
    m_irq = (m_irq_status & m_irq_enable) != 0;
    m_held_prev = held_i;
    if (w1c) m_irq_status = (m_irq_status & ~m_wdata) | events;
    else m_irq_status = m_irq_status | events;

    // ECC STATUS, CAPTURE AND INJECTION
    // The capture is taken when UE is clear after this cycle's W1C
    ecc_events = events[IrqBitEccCe] | (events[IrqBitEccUe] << 1) | (ecc_inject_fired_i << 2);
    if ((ecc_events & ecc_clear) != 0) seen_ecc_kept++;
    if (m_prev_capture.valid) begin
      if (!m_ecc_status[1] || ecc_clear[1]) begin
        m_capture = m_prev_capture;
        seen_captures++;
        if (m_ecc_status[1]) seen_capture_at_clear++;
      end else begin
        seen_capture_held++;
      end
    end
    m_ecc_status = (m_ecc_status & ~ecc_clear) | ecc_events;
    if (ecc_inject_fired_i) begin
      check(m_inject.armed, "fire pulse driven while disarmed");
      seen_fires++;
      if (complete && !err && m_write && (address & 'hFFC) == AEccInject) seen_fire_with_write++;
      m_inject.armed = 0;
    end

    // DESCRIPTOR HANDSHAKE
    if (m_sending && desc_ready_i) begin
      seen_beats++;
      if (m_beats[0].format == DumpPacked) seen_packed_beats++;
      if (m_beats[0].last) begin
        m_sending = 0;
        m_waiting = 1;
      end
      void'(m_beats.pop_front());
    end else if (m_sending) begin
      seen_beat_stalls++;
    end

    // REGISTER WRITES
    if (complete && !err && m_write && (address & 'hFFC) != AIrqStatus
        && (address & 'hFFC) != AEccStatus) begin
      model_write(address, m_wdata, events);
    end
    check(enable_next_o === m_enable, "enable_next_o");

    // BOUNDARY
    if (boundary_i) begin
      b = boundary_buffer_i;
      seen_boundary++;
      m_snap[b] = next_snapshot;
      m_snap_words[b] = c_prof[next_is_b()];
      m_active = b;
      m_frame_number++;
      m_since_commit[next_is_b()]++;
      m_phase_b = (c_mode == 2) ? !m_phase_b : 0;
      m_frames_started = add_sat(m_frames_started, 1, Max32);
      m_in_flight++;
      for (int i = 0; i < NumFrameCounts; i++) m_count[b][i] = 0;
      for (int i = 0; i < 8; i++) m_shift_count[b][i] = 0;
      if (next_snapshot.profile.adapt inside {AdaptOff, AdaptManual, AdaptAuto}
          && (next_snapshot.profile.adapt == AdaptOff ? auto_shifts_i != '0
                                                      : next_snapshot.shifts != '0))
        seen_shift_source[next_snapshot.profile.adapt]++;
      m_flag_dropped[b]   = 0;
      m_flag_saturated[b] = 0;
      m_flag_ingress[b]   = 0;
      m_flag_ue[b]        = 0;
    end

    if (accepted) begin
      c_prof = m_prof;
      c_mode = m_mode;
      c_cols = m_cols;
      c_kmeta = m_kmeta;
      c_offsets = m_offsets;
      c_taps = m_taps;
      c_windows = m_windows;
      c_shots = m_shots;
      c_id = new_id;
      m_last_id = new_id;
      m_cfg_valid = 1;
      m_phase_b = 0;
      m_since_commit[0] = 0;
      m_since_commit[1] = 0;
    end

    // PER-BUFFER COUNTERS
    for (int i = 0; i < 2; i++) begin
      if (shot_counts_i.buffer == i[0]) begin
        m_count[i][0] = add_sat(m_count[i][0], shot_counts_i.fired[0], 'hFFFF);
        for (int shift = 0; shift < 8; shift++) begin
          m_shift_count[i][shift] =
              add_sat(m_shift_count[i][shift], shot_counts_i.fired[shift], 'hFFFF);
        end
        m_count[i][1] = add_sat(m_count[i][1], shot_counts_i.suppressed, 'hFFFF);
      end
      if (ingress_counts_i.buffer == i[0]) begin
        m_count[i][2] = add_sat(m_count[i][2], ingress_counts_i.accepted, Max32);
        m_count[i][3] = add_sat(m_count[i][3], ingress_counts_i.gated, Max32);
        m_count[i][4] = add_sat(m_count[i][4], ingress_counts_i.out_of_window, Max32);
        m_count[i][5] = add_sat(m_count[i][5], ingress_counts_i.missed_marker, Max32);
        if (ingress_counts_i.missed_marker) m_flag_ingress[i] = 1;
      end
      m_count[i][6] = add_sat(m_count[i][6], hist_counts_i[i].dropped, Max32);
      m_count[i][7] = add_sat(m_count[i][7], hist_counts_i[i].saturation_lost, Max32);
      if (hist_counts_i[i].dropped != 0) m_flag_dropped[i] = 1;
      if (hist_counts_i[i].saturation_lost != 0) m_flag_saturated[i] = 1;
      // The per-frame ECC counts use the registered events and boundary, which keeps them in
      // step with the other counts
      m_count[i][CountCe] = add_sat(m_count[i][CountCe], ecc_events_i.ce[i], 'hFFFF);
      m_count[i][CountUe] = add_sat(m_count[i][CountUe], ecc_events_i.ue[i], 'hFFFF);
      if (ecc_events_i.ue[i] != 0) m_flag_ue[i] = 1;
    end

    // LAST FRAME
    if (frame_done_i.valid) begin
      b = frame_done_i.buffer;
      seen_frame_done++;
      m_lf_number = old_snap[b].frame_number;
      m_lf_info = old_snap[b].cfg_id | (old_snap[b].profile_b << 8) | (b << 9)
          | (old_snap[b].dump << 10) | (frame_done_i.point_count << 16);
      m_lf_count = old_count[b];
      m_lf_shift = old_shift_count[b];
      m_lf_shifts = old_snap[b].shifts;
      m_lf_mask = ecc_ue_flags_i[b];
      m_frames_done = add_sat(m_frames_done, 1, Max32);
      m_in_flight--;
      // Only a frame that the histogram stream wrote replaces the last-dump set
      if (frame_done_i.dump_written) begin
        seen_ld_latches++;
        m_ld_number = old_snap[b].frame_number;
        m_ld_info = old_snap[b].cfg_id | (frame_done_i.dump_format << 8)
            | (frame_done_i.dump_cut << 9) | (frame_done_i.dma_error << 10) | (1 << 11);
        m_ld_length = frame_done_i.dump_length;
        m_ld_shifts = old_snap[b].shifts;
        m_ld_mask = ecc_ue_flags_i[b];
        if (ecc_ue_flags_i[b] != 0) seen_ld_mask_latches++;
      end else if (m_ld_info[11]) begin
        seen_ld_held++;
      end
    end
    if (lf_read) begin
      m_hold_info  = old_lf_info;
      m_hold_count = old_lf_count;
      m_hold_shift = old_lf_shift;
      m_hold_shifts = old_lf_shifts;
      m_hold_mask = old_lf_mask;
    end

    // GLOBAL COUNTERS
    if (counter_clear) begin
      m_held_cycles = 0;
      m_unattributed = 0;
      m_stray = 0;
    end
    m_held_cycles = add_sat(m_held_cycles, held_i, Max32);
    m_unattributed = add_sat(m_unattributed, ingress_global_counts_i.unattributed, Max32);
    m_stray = add_sat(m_stray, ingress_global_counts_i.stray_marker, Max32);
    if (counter_clear) begin
      if (ce_step != 0 || ue_step != 0) seen_ecc_clear_counted++;
      m_ecc_ce_total = 0;
      m_ecc_ue_total = 0;
    end
    m_ecc_ce_total = add_sat(m_ecc_ce_total, ce_step, Max32);
    m_ecc_ue_total = add_sat(m_ecc_ue_total, ue_step, Max32);
    if (ce_step != 0) seen_ecc_ce++;
    if (ue_step != 0) seen_ecc_ue++;
    m_prev_events = ecc_events_i;
    m_prev_capture = ecc_capture_i;

    // DMA STATUS
    if (load_result_valid_i) begin
      m_waiting = 0;
      if (load_result_i.refused && load_result_i.reason == DmaReasonPackedAlign)
        seen_align_refusals++;
      m_loaded[load_result_i.stream] = !load_result_i.refused;
      m_load_reason[load_result_i.stream] = load_result_i.refused ? load_result_i.reason : 0;
    end
    if (dma_error_i.valid && !m_dma_error) begin
      m_dma_error_stream = dma_error_i.stream;
      m_dma_error_resp   = dma_error_i.resp;
      m_dma_error_addr   = dma_error_i.addr;
    end
    m_dma_error = (m_dma_error && !dma_clear) || dma_error_i.valid;
    m_dump_cut = (m_dump_cut && !cut_clear) || (frame_done_i.valid && frame_done_i.dump_cut);
  endfunction

  always @(negedge clk_i) begin
    model_step();
  end

  always @(posedge clk_i) begin
    cycle++;
    check_cycle = cycle;
    if (cycle > WatchdogCycles) begin
      $display("FAIL tb_lrp_regs watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  // INPUT DRIVER
  // Everything but APB is driven here at the rising edge. Tests either let it run frames and
  // counter traffic at random or post one-cycle requests from any thread.
  bit          auto_frames = 0;
  bit          auto_counts = 0;
  bit          auto_dma = 1;
  int unsigned boundary_odds = 200;
  int unsigned done_odds = 150;
  bit          req_boundary = 0;
  int unsigned req_boundary_buffer = 0;
  bit          req_done = 0;
  int unsigned req_done_buffer = 0;
  int unsigned req_point_count = 0;
  dump_format_e req_dump_format = DumpRaw;
  bit          req_dump_cut = 0;
  int unsigned req_dump_length = 0;
  bit          req_dma_error = 0;
  int          req_result_reason = -1;  // the next load result's reason, drawn when negative
  bit          req_events = 0;
  bit          req_suppress = 0;
  bit          req_slot = 0;
  int unsigned req_slot_fired = 0;
  bit          req_slot_suppressed = 0;
  int unsigned req_slot_buffer = 0;
  int unsigned ready_odds = 2;
  bit          big_saturation = 0;
  bit          big_shots = 0;
  // ECC requests: CE and UE reads of each buffer for one cycle, with the capture of the UE
  bit          req_ecc = 0;
  int unsigned req_ce                  [2] = '{0, 0};
  int unsigned req_ue                  [2] = '{0, 0};
  ecc_capture_t req_capture = '0;
  bit          req_fire = 0;
  bit          auto_fire = 0;
  bit          big_ecc = 0;
  int unsigned tb_next_buffer = 0;
  int unsigned tb_in_flight            [$];
  int          result_delay = -1;

  function automatic void driver_reset();
    tb_next_buffer = 0;
    tb_in_flight.delete();
    result_delay = -1;
  endfunction

  // The unit that completes frames holds the other fields of frame_done_i between completions,
  // so they are left stale here as well.
  always @(posedge clk_i) begin
    boundary_i <= 1'b0;
    frame_done_i.valid <= 1'b0;
    shot_counts_i <= '0;
    ingress_counts_i <= '0;
    ingress_global_counts_i <= '0;
    hist_counts_i <= '0;
    dma_error_i <= '0;
    load_result_valid_i <= 1'b0;
    ecc_events_i <= '0;
    ecc_capture_i <= '0;
    ecc_inject_fired_i <= 1'b0;

    if (!rst_ni) begin
      driver_reset();
      ecc_ue_flags_i <= '0;
    end else begin
      // Frames, both decisions on the buffers in flight before this edge
      int unsigned flight_before;
      flight_before = tb_in_flight.size();
      if (req_boundary) begin
        boundary_i <= 1'b1;
        boundary_buffer_i <= buffer_t'(req_boundary_buffer);
        ecc_ue_flags_i[req_boundary_buffer] <= '0;
        tb_in_flight.push_back(req_boundary_buffer);
        tb_next_buffer = req_boundary_buffer ^ 1;
        req_boundary   = 0;
      end else if (auto_frames && m_cfg_valid && flight_before < 2 && next_random(
              rng_drive
          ) % boundary_odds == 0) begin
        boundary_i <= 1'b1;
        boundary_buffer_i <= buffer_t'(tb_next_buffer);
        ecc_ue_flags_i[tb_next_buffer] <= '0;
        tb_in_flight.push_back(tb_next_buffer);
        tb_next_buffer ^= 1;
      end
      // A frame is dumped when its snapshot has dump and dma_hist set. The model's snapshot is
      // already the one of the cycle in which frame_done_i is valid.
      if (req_done) begin
        bit written;
        written = m_snap[req_done_buffer].dump && m_snap[req_done_buffer].dma_hist;
        frame_done_i.valid <= 1'b1;
        frame_done_i.buffer <= buffer_t'(req_done_buffer);
        frame_done_i.point_count <= 9'(req_point_count);
        frame_done_i.dma_error <= req_dma_error;
        frame_done_i.dump_written <= written;
        frame_done_i.dump_format <= req_dump_format;
        frame_done_i.dump_cut <= written && req_dump_format == DumpPacked && req_dump_cut;
        frame_done_i.dump_length <= 16'(req_dump_length);
        if (tb_in_flight.size() > 0) void'(tb_in_flight.pop_front());
        req_done = 0;
      end else if (auto_frames && flight_before > 0 && next_random(
              rng_drive
          ) % done_odds == 0) begin
        int unsigned r;
        bit written;
        written = m_snap[tb_in_flight[0]].dump && m_snap[tb_in_flight[0]].dma_hist;
        frame_done_i.valid <= 1'b1;
        frame_done_i.buffer <= buffer_t'(tb_in_flight[0]);
        frame_done_i.point_count <= 9'(next_random(rng_drive) % 257);
        frame_done_i.dma_error <= 1'(next_random(rng_drive));
        r = next_random(rng_drive);
        frame_done_i.dump_written <= written;
        frame_done_i.dump_format <= dump_format_e'(r[0]);
        frame_done_i.dump_cut <= written && r[0] && r[2:1] == 0;
        frame_done_i.dump_length <= r[0] ? 16'(PackedMinBeats + (r >> 3) % (PackedMaxBeats
            - PackedMinBeats + 1)) : 16'(RawDumpBeats);
        void'(tb_in_flight.pop_front());
      end

      // Counter increments
      if (auto_counts || req_events) begin
        int unsigned r;
        r = next_random(rng_drive);
        // A fired slot sets bits 0 to s, for the largest s with the slot a multiple of 2^s
        shot_counts_i.fired <= (r[0] && r[1]) ? 8'((2 << ((r >> 24) % 8)) - 1) : 8'd0;
        shot_counts_i.suppressed <= r[2] && r[3] && r[4];
        shot_counts_i.buffer <= buffer_t'(r[5]);
        r = next_random(rng_drive);
        ingress_counts_i.accepted <= 3'(r % 5);
        ingress_counts_i.gated <= 3'((r >> 4) % 5);
        ingress_counts_i.out_of_window <= 3'((r >> 8) % 5);
        ingress_counts_i.missed_marker <= (r >> 12) % 29 == 0;
        ingress_counts_i.buffer <= buffer_t'(r[20]);
        r = next_random(rng_drive);
        ingress_global_counts_i.unattributed <= (r % 13 == 0) ? 3'((r >> 4) % 5) : 3'd0;
        ingress_global_counts_i.stray_marker <= (r >> 8) % 37 == 0;
        r = next_random(rng_drive);
        for (int i = 0; i < 2; i++) begin
          hist_counts_i[i].dropped <= (r[i*8+:4] == 0) ? 3'(r[i*8+4+:3] % 5) : 3'd0;
          hist_counts_i[i].saturation_lost <= (r[16+i*4+:4] == 0) ? 19'(next_random(
              rng_drive
          )) : 19'd0;
        end
        r = next_random(rng_drive);
        if (r % 97 == 0) held_i <= !held_i;
        if ((r >> 8) % 211 == 0) begin
          dma_error_i.valid  <= 1'b1;
          dma_error_i.stream <= dma_stream_e'(r[16]);
          dma_error_i.resp   <= 2'(2 + r[17]);
          dma_error_i.addr   <= next_random(rng_drive) & 32'hFFFF_FFF0;
        end
        if ((r >> 20) % 53 == 0) begin
          age_lower_hist_i <= next_random(rng_drive);
          age_higher_points_i <= next_random(rng_drive);
          buffer_state_i[0] <= buffer_state_e'(r[28+:2]);
          buffer_state_i[1] <= buffer_state_e'(r[30+:2]);
          init_done_i <= r[27];
        end
        if ((r >> 12) % 301 == 0) begin
          for (int c = 0; c < 64; c++) begin
            auto_windows_i[c][0] <= window_t'(next_random(rng_drive));
            auto_windows_i[c][1] <= window_t'(next_random(rng_drive));
          end
        end
        if ((r >> 4) % 7 == 0) begin
          for (int c = 0; c < 64; c++) auto_shifts_i[c] <= shift_t'(next_random(rng_drive));
        end
        if ((r >> 6) % 5 == 0) begin
          for (int c = 0; c < 64; c++) begin
            adapt_state_i[0][c] <= shift_t'(next_random(rng_drive));
            adapt_state_i[1][c] <= shift_t'(next_random(rng_drive));
          end
        end
        // ECC reads: rare CE and rarer UE bursts, the capture with every UE, and a flagged
        // channel of that buffer
        r = next_random(rng_drive);
        if (r % 23 == 0) begin
          ecc_capture_t capture;
          int unsigned ue[2];
          for (int i = 0; i < 2; i++) begin
            ecc_events_i.ce[i] <= EccStepWidth'(r[8+i] ? (r >> (12 + 4 * i)) % 17 : 0);
            ue[i] = (r[10+i] && r[20+:3] == 0) ? 1 + (r >> (24 + 3 * i)) % 16 : 0;
            ecc_events_i.ue[i] <= EccStepWidth'(ue[i]);
          end
          capture = ecc_capture_t'($bits(ecc_capture_t)'(next_random(rng_drive)));
          capture.valid = ue[0] != 0 || ue[1] != 0;
          capture.buffer = (ue[0] != 0) ? 1'b0 : 1'b1;
          ecc_capture_i <= capture.valid ? capture : '0;
          for (int i = 0; i < 2; i++) begin
            if (ue[i] != 0) ecc_ue_flags_i[i][capture.row[9:4]] <= 1'b1;
          end
        end
        req_events = 0;
      end
      if (req_ecc) begin
        for (int i = 0; i < 2; i++) begin
          ecc_events_i.ce[i] <= EccStepWidth'(req_ce[i]);
          ecc_events_i.ue[i] <= EccStepWidth'(req_ue[i]);
        end
        ecc_capture_i <= req_capture;
        req_ecc = 0;
      end
      if (big_ecc) begin
        ecc_events_i.ce[0] <= EccStepWidth'(NumBanks);
        ecc_events_i.ue[0] <= EccStepWidth'(NumBanks);
        ecc_capture_i <= '{valid: 1'b1, default: '0};
      end
      // The unit fires only while ARMED, which the model already holds for this cycle
      if (req_fire || (auto_fire && m_inject.armed && next_random(rng_drive) % 40 == 0)) begin
        ecc_inject_fired_i <= 1'b1;
        req_fire = 0;
      end
      if (req_suppress) begin
        shot_counts_i.suppressed <= 1'b1;
        req_suppress = 0;
      end
      if (req_slot) begin
        shot_counts_i.fired <= 8'(req_slot_fired);
        shot_counts_i.suppressed <= req_slot_suppressed;
        shot_counts_i.buffer <= buffer_t'(req_slot_buffer);
        req_slot = 0;
      end
      if (big_shots) begin
        shot_counts_i.fired <= '1;
        shot_counts_i.suppressed <= 1'b1;
        shot_counts_i.buffer <= '0;
      end
      if (big_saturation) begin
        hist_counts_i[1].saturation_lost <= '1;
      end

      // Descriptor sink: random ready, and a result some cycles after the last beat
      if (auto_dma) begin
        desc_ready_i <= ready_odds != 0 && next_random(rng_dma) % ready_odds == 0;
        if (desc_valid_o && desc_ready_i && desc_o.last) begin
          result_delay = int'(next_random(rng_dma) % 6);
        end else if (result_delay == 0) begin
          // PACKED_ALIGN comes from the histogram stream only
          int unsigned r;
          dma_reason_e reason;
          r = next_random(rng_dma);
          reason = r[0] ? dma_reason_e'(1 + (r >> 1) % (m_load_stream[0] ? 4 : 5)) : DmaReasonNone;
          if (req_result_reason >= 0) begin
            reason = dma_reason_e'(req_result_reason);
            req_result_reason = -1;
          end
          load_result_valid_i   <= 1'b1;
          load_result_i.stream  <= m_load_stream[0] ? StreamPoints : StreamHist;
          load_result_i.refused <= reason != DmaReasonNone;
          load_result_i.reason  <= reason;
          result_delay = -1;
        end else if (result_delay > 0) begin
          result_delay--;
        end
      end
    end
  end

  // APB MASTER
  // Each task starts just after a rising edge and returns just after the rising edge that ends
  // its transfer. Signals change one time unit after the edge, with blocking assignments, so the
  // end of one transfer and the setup of the next never race.
  int unsigned last_wait_states;

  task automatic apb(input int address, input bit write, input int unsigned data,
                     input int unsigned strb, output int unsigned rdata, output bit err);
    #1;
    psel_i = 1'b1;
    penable_i = 1'b0;
    pwrite_i = write;
    paddr_i = ApbAddrWidth'(address);
    pwdata_i = write ? data : next_random(rng_main);
    pstrb_i = write ? 4'(strb) : 4'h0;
    @(posedge clk_i);
    #1;
    penable_i = 1'b1;
    last_wait_states = 0;
    forever begin
      @(negedge clk_i);
      if (pready_o) break;
      last_wait_states++;
      @(posedge clk_i);
    end
    rdata = prdata_o;
    err   = pslverr_o;
    @(posedge clk_i);
    #1;
    psel_i = 1'b0;
    penable_i = 1'b0;
  endtask

  task automatic write_reg(input int address, input int unsigned data);
    int unsigned rdata;
    bit err;
    apb(address, 1, data, 'hF, rdata, err);
  endtask

  task automatic read_reg(input int address, output int unsigned data);
    bit err;
    apb(address, 0, 0, 0, data, err);
  endtask

  task automatic expect_read(input int address, input int unsigned expected, input string what);
    int unsigned data;
    read_reg(address, data);
    check(data === expected, $sformatf("%s: read 0x%08h expected 0x%08h", what, data, expected));
  endtask

  task automatic expect_error(input int address, input bit write, input int unsigned data,
                              input int unsigned strb, input bit expected, input string what);
    int unsigned rdata;
    bit err;
    apb(address, write, data, strb, rdata, err);
    check(err === expected, $sformatf("%s: pslverr %0b expected %0b", what, err, expected));
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(posedge clk_i);
  endtask

  task automatic commit(output int unsigned status);
    write_reg(ACommit, 1);
    check(last_wait_states == CommitCycles, $sformatf("commit wait states %0d", last_wait_states));
    read_reg(ACommitStatus, status);
  endtask

  task automatic do_reset(input int cycles);
    #2;
    rst_ni = 1'b0;
    psel_i = 1'b0;
    penable_i = 1'b0;
    repeat (cycles) @(posedge clk_i);
    #1;
    rst_ni = 1'b1;
    @(posedge clk_i);
  endtask

  task automatic request_boundary(input int unsigned buffer);
    @(negedge clk_i);
    req_boundary = 1;
    req_boundary_buffer = buffer;
    @(posedge clk_i);
  endtask

  task automatic request_done(input int unsigned buffer, input int unsigned points);
    @(negedge clk_i);
    req_done = 1;
    req_done_buffer = buffer;
    req_point_count = points;
    @(posedge clk_i);
  endtask

  // CONFIGURATIONS
  // A profile that passes every check, varied by the draw
  task automatic write_valid_profile(input int profile, input bit vary);
    int unsigned base, bin_shift, range_end, gate_start, gate_end, spad_on, spad_off, tdc;
    int unsigned period, amplitude, shots, ambient_start, ambient_length;
    int unsigned k_field, spatial, adapt, shift_max, int_low, int_high, conf_high;
    base = profile ? AProfileB : AProfileA;
    bin_shift = vary ? 2 + rnd(6) : 4;
    range_end = vary ? 2000 + rnd(14000) : 10000;
    if (range_end > (1024 << bin_shift)) range_end = 1024 << bin_shift;
    gate_start = vary ? rnd(1000) : 100;
    gate_end = vary ? gate_start + 1 + rnd(range_end - gate_start) : 9000;
    spad_on = vary ? rnd(20) : 2;
    spad_off = vary ? spad_on + 1 + rnd(600) : 500;
    tdc = vary ? rnd(80) : 50;
    amplitude = vary ? rnd(64) : 20;
    period = spad_off + tdc + amplitude + 1 + (vary ? rnd(400) : 263);
    // A drawn profile may filter, so it meets the longest processing time
    shots = (vary ? 19304 : 17000) / (period - amplitude) + 1 + (vary ? rnd(300) : 0);
    ambient_start = vary ? rnd(900) : 0;
    ambient_length = vary ? 1 + rnd(1024 - ambient_start) : 64;
    write_reg(base + 'h00, bin_shift | ((vary ? rnd(4) : 1) << 4) | ((vary ? rnd(2
              ) : 0) << 8) | (3 << 12));
    write_reg(base + 'h04, shots);
    write_reg(base + 'h08, period | (amplitude << 16) | (1 << 31));
    write_reg(base + 'h0C, vary ? next_random(rng_main) : 'hFFFF_FFFF);
    write_reg(base + 'h10, vary ? next_random(rng_main) : 'hFFFF_FFFF);
    write_reg(base + 'h14, spad_on | (spad_off << 16));
    write_reg(base + 'h18, gate_start | (gate_end << 16));
    write_reg(base + 'h1C, range_end | (tdc << 16));
    write_reg(base + 'h20, ambient_start | (ambient_length << 16));
    write_reg(base + 'h24, (vary ? rnd(2) : 1) | ((vary ? rnd(128) : 40) << 8) | ((vary ? rnd(2
              ) : 0) << 16) | ((vary ? 1 + rnd(127) : 0) << 24));
    k_field = vary ? rnd(256) : 'h30;
    write_reg(base + 'h28, (vary ? rnd(4) : 0) | (k_field << 8) | ((1 + (vary ? rnd(4
              ) : 1)) << 16) | ((vary ? rnd(2) : 0) << 20));
    write_reg(base + 'h2C, vary ? rnd(5) : 0);
    spatial = vary ? rnd(2) : 0;
    write_reg(base + 'h30, vary ? spatial | (rnd(256) << 8) : 0);
    write_reg(base + 'h34, vary ? (1 + rnd('hFF_FFFF)) : 'h10);
    // A drawn ADAPT leaves at least 16 selected slots and keeps INT_HIGH and CONF_HIGH in range
    adapt = (vary && !spatial) ? rnd(3) : 0;
    shift_max = vary ? rnd(8) : 0;
    while (shift_max > 0 && shots <= (15 << shift_max)) shift_max--;
    conf_high = vary ? k_field + rnd(256 - k_field) : 0;
    int_low   = vary ? rnd('h4000) : 0;
    int_high  = vary ? 4 * int_low + rnd('h10000 - 4 * int_low) : 0;
    write_reg(base + 'h38, adapt | (shift_max << 4) | (conf_high << 8));
    write_reg(base + 'h3C, int_low | (int_high << 16));
  endtask

  task automatic write_valid_kernels();
    for (int k = 0; k < 4; k++) begin
      int unsigned length;
      length = 1 + rnd(16);
      write_reg(AKernelMeta + 4 * k, length | (rnd(length) << 8));
    end
  endtask

  task automatic write_valid_config(input int unsigned mode, input bit vary);
    write_reg(AMode, mode | ((vary ? rnd(4) : 0) << 4));
    write_valid_kernels();
    write_valid_profile(0, vary);
    write_valid_profile(1, vary);
  endtask

  task automatic commit_expect(input int unsigned reason, input int unsigned profile,
                               input string what);
    int unsigned status;
    commit(status);
    check(
        (status & 'hF) == reason && ((status >> 4) & 1) == (reason != 0)
          && (reason == 0 || ((status >> 5) & 1) == profile),
        $sformatf(
        "%s: COMMIT_STATUS 0x%08h expected reason %0d profile %0d", what, status, reason, profile));
  endtask

  // TESTS
  task automatic test_reset_values();
    int unsigned data;
    bit err;
    $display("test reset_values");
    expect_read(AId, IdValue, "ID");
    expect_read(ACtrl, 0, "CTRL");
    expect_read(AStatus, 0, "STATUS");
    expect_read(ACalData, 0, "CAL_DATA");
    expect_read(AActiveId, 0, "ACTIVE_ID");
    expect_read(ACommitStatus, 0, "COMMIT_STATUS");
    expect_read(AIrqStatus, 0, "IRQ_STATUS");
    expect_read(AIrqEnable, 0, "IRQ_ENABLE");
    expect_read(ASafetyCap, 'h400, "SAFETY_CAP");
    expect_read(ACalAddr, 0, "CAL_ADDR");
    expect_read(AMode, 0, "MODE");
    for (int k = 0; k < 4; k++) expect_read(AKernelMeta + 4 * k, 1, "KERNEL_META");
    for (int i = 0; i < NumProfileWords; i++) begin
      expect_read(AProfileA + 4 * i, 0, "profile A");
      expect_read(AProfileB + 4 * i, 0, "profile B");
      expect_read(ARunProfile + 4 * i, 0, "RUN_PROFILE");
    end
    for (int a = AFramesStarted; a <= AStrayMarkers; a += 4) expect_read(a, 0, "counter");
    for (int a = ALfNumber; a <= ALfUeMaskHi; a += 4) expect_read(a, 0, "LF");
    for (int a = AAdaptStateA; a < AAdaptStateB + 32; a += 4) expect_read(a, 0, "ADAPT_STATE");
    for (int a = ADmaCtrl; a <= AAgeHigherPoints; a += 4) begin
      if (a != ADmaLoad) expect_read(a, 0, "DMA");
    end
    for (int a = ALfShifts; a < ALfShifts + 32; a += 4) expect_read(a, 0, "LF_SHIFTS");
    for (int a = ALdNumber; a <= ALdUeMaskHi; a += 4) begin
      if (a != 'h28C) expect_read(a, 0, "last-dump set");
    end
    for (int a = AEccStatus; a <= AEccInject; a += 4) expect_read(a, 0, "ECC register");
    // Every word of the map, against the model, errors included
    for (int a = 0; a < 4096; a += 4) begin
      apb(a, 0, 0, 0, data, err);
      check(err == (kind_of(a) == KindNone), $sformatf("map error at 0x%03h", a));
    end
  endtask

  task automatic test_pslverr();
    $display("test pslverr");
    expect_error('h3F0, 0, 0, 0, 1, "read of a hole");
    expect_error(ALfEcc, 1, 0, 'hF, 1, "write to LF_ECC");
    expect_error(ALfEcc, 0, 0, 0, 0, "read of LF_ECC after LF_SHIFT_SHOTS");
    expect_error(ALfUeMaskHi, 0, 0, 0, 0, "read of LF_UE_MASK_HI before LF_SHIFTS");
    expect_error(ALfUeMaskLo, 1, 0, 'hF, 1, "write to LF_UE_MASK_LO");
    expect_error('h17C, 0, 0, 0, 0, "read of LF_SHIFTS 7, next to ADAPT_STATE_A");
    expect_error('h1C0, 0, 0, 0, 1, "read past ADAPT_STATE_B");
    expect_error(ALfShiftShots + 4, 1, 0, 'hF, 1, "write to LF_SHIFT_SHOTS");
    expect_error(AAdaptStateA + 8, 1, 0, 'hF, 1, "write to ADAPT_STATE_A");
    expect_error(AAdaptStateB + 28, 1, 0, 'hF, 1, "write to ADAPT_STATE_B");
    expect_error(ARunProfile + 'h38, 1, 0, 'hF, 1, "write to RUN_PROFILE ADAPT");
    expect_error('h118, 0, 0, 0, 1, "read of a hole after COUNTER_CLEAR");
    expect_error(AId, 1, 0, 'hF, 1, "write to ID");
    expect_error(AStatus, 1, 0, 'hF, 1, "write to STATUS");
    expect_error(ARunProfile + 4, 1, 0, 'hF, 1, "write to RUN_PROFILE");
    expect_error(ALfInfo, 1, 0, 'hF, 1, "write to LF_INFO");
    expect_error(AAgeLowerHist, 1, 0, 'hF, 1, "write to AGE");
    expect_error(ACtrl, 1, 1, 'h7, 1, "partial strobe");
    expect_error(ACtrl, 1, 1, 'h0, 1, "empty strobe");
    expect_read(ACtrl, 0, "CTRL unchanged after refused writes");
    expect_error(ACommit, 0, 0, 0, 0, "read of write-only COMMIT");
    expect_error(ACommit, 1, 1, 'h3, 1, "COMMIT with partial strobe");
    expect_error(ASafetyCap, 1, 'h401, 'hF, 1, "raise SAFETY_CAP");
    expect_error(ASafetyCap, 1, 'h7FF, 'hF, 1, "raise SAFETY_CAP to max");
    expect_error(ASafetyCap, 1, 'h400, 'hF, 0, "rewrite SAFETY_CAP");
    expect_error(ASafetyCap, 1, 'h300, 'hF, 0, "lower SAFETY_CAP");
    expect_error(ASafetyCap, 1, 'h301, 'hF, 1, "raise SAFETY_CAP after lowering");
    expect_error(ASafetyCap, 1, 'h8000_0200, 'hF, 0, "lower and lock SAFETY_CAP");
    expect_read(ASafetyCap, 'h8000_0200, "SAFETY_CAP locked");
    expect_error(ASafetyCap, 1, 'h8000_0100, 'hF, 1, "lower while locked");
    expect_error(ASafetyCap, 1, 'h200, 'hF, 1, "unlock while locked");
    expect_read(ASafetyCap, 'h8000_0200, "SAFETY_CAP still locked");
    expect_error('h003, 0, 0, 0, 0, "ID with low address bits");
    expect_error(ADmaStatus, 1, 0, 'hF, 0, "DMA_STATUS write");
    expect_error(ADmaStatus, 1, 1 << DmaStatusDumpCut, 'hF, 0, "DMA_STATUS write of DUMP_CUT");
    // Registers of packed dumps
    for (int j = 0; j < 8; j++) begin
      expect_error(ALfShifts + 4 * j, 1, 0, 'hF, 1, "write to LF_SHIFTS");
      expect_error(ALdShifts + 4 * j, 1, 0, 'hF, 1, "write to LD_SHIFTS");
    end
    expect_error(ALdNumber, 1, 0, 'hF, 1, "write to LD_NUMBER");
    expect_error(ALdInfo, 1, 0, 'hF, 1, "write to LD_INFO");
    expect_error(ALdLength, 1, 0, 'hF, 1, "write to LD_LENGTH");
    expect_error('h28C, 0, 0, 0, 1, "read between LD_LENGTH and LD_SHIFTS");
    expect_error('h28C, 1, 0, 'hF, 1, "write between LD_LENGTH and LD_SHIFTS");
    expect_error('h27C, 0, 0, 0, 1, "read before LD_NUMBER");
    expect_error(ALdUeMaskLo, 0, 0, 0, 0, "read of LD_UE_MASK_LO after LD_SHIFTS");
    expect_error(ALdUeMaskHi, 1, 0, 'hF, 1, "write to LD_UE_MASK_HI");
    expect_error('h2B8, 0, 0, 0, 1, "read past LD_UE_MASK_HI");
    // ECC registers
    expect_error('h2FC, 0, 0, 0, 1, "read before ECC_STATUS");
    expect_error('h314, 0, 0, 0, 1, "read past ECC_INJECT");
    expect_error('h314, 1, 0, 'hF, 1, "write past ECC_INJECT");
    expect_error(AEccStatus, 1, 0, 'hF, 0, "ECC_STATUS write");
    expect_error(AEccCeCount, 1, 0, 'hF, 1, "write to ECC_CE_COUNT");
    expect_error(AEccUeCount, 1, 0, 'hF, 1, "write to ECC_UE_COUNT");
    expect_error(AEccUeCapture, 1, 0, 'hF, 1, "write to ECC_UE_CAPTURE");
    expect_error(AEccInject, 1, 'h8000_0000, 'h8, 1, "ECC_INJECT with partial strobe");
    expect_read(AEccInject, 0, "ECC_INJECT unchanged by a refused write");
    expect_error('h244, 0, 0, 0, 1, "read past AGE_HIGHER_POINTS");
    expect_error(ADescCount, 1, 'h177, 'h3, 1, "DESC_COUNT with partial strobe");
  endtask

  task automatic test_commit_wait();
    int unsigned status;
    $display("test commit_wait");
    write_valid_config(0, 0);
    write_reg(ACommit, 0);
    check(last_wait_states == 0, "COMMIT write of zero has no wait state");
    write_reg(ACommit, 1);
    check(last_wait_states == CommitCycles, $sformatf("wait states %0d", last_wait_states));
    read_reg(ACommitStatus, status);
    check(status == ('h1_0000 | (1 << 8)), $sformatf("first commit status 0x%08h", status));
    expect_read(AStatus, 1, "STATUS.CFG_VALID");
  endtask

  // Each case breaks one field of a valid configuration
  task automatic test_validation();
    int unsigned status_before, status;
    snapshot_t kept_next;
    snapshot_t [NumBuffers-1:0] kept_snapshots;
    $display("test validation");
    write_valid_config(0, 0);
    commit_expect(0, 0, "baseline");
    request_boundary(0);
    request_boundary(1);
    request_done(0, 3);
    request_done(1, 4);
    read_reg(ACommitStatus, status_before);
    kept_next = next_snapshot_o;
    kept_snapshots = snapshots_o;
    for (int code = 1; code <= 15; code++) begin
      for (int variant = 0; variant < 3; variant++) begin
        int unsigned profile, base, mode;
        profile = (variant == 2) ? 1 : 0;
        mode = (variant == 2 || code == 9) ? 2 : 0;
        base = profile ? AProfileB : AProfileA;
        write_valid_config(mode, 0);
        if (code == 9) begin
          write_reg(base + 'h00, 4 | (2 << 4) | (1 << 8) | (1 << 9));
          write_reg(ACalAddr, (2 << 8) | 17);
          write_reg(ACalData, (1 << 31) | (variant == 1 ? 10000 - 2048 + 1 : 9999));
        end
        case (code)
          1: write_reg(base + 'h18, variant == 1 ? (100 | (10001 << 16)) : (9000 | (9000 << 16)));
          2: write_reg(base + 'h1C, (variant == 1 ? 16385 : 20000) | (50 << 16));
          3: begin
            write_reg(base + 'h04, variant == 1 ? 20 : 1);
            write_reg(base + 'h08, 833 | (20 << 16) | (1 << 31));
          end
          4: write_reg(base + 'h14, variant == 1 ? (600 | (600 << 16)) : (2 | (683 << 16)));
          5: write_reg(base + 'h1C, 10000 | ((variant == 1 ? 314 : 900) << 16));
          6: write_reg(base + 'h24, 1 | (128 << 8));
          7: write_reg(base + 'h04, 0);
          8: begin
            write_reg(base + 'h28, 2 | ('h30 << 8) | (2 << 16));
            write_reg(AKernelMeta + 8, variant == 1 ? (17 | (0 << 8)) : (4 | (4 << 8)));
          end
          9: ;
          10: begin
            if (variant == 1) write_reg(base + 'h20, 1000 | (25 << 16));
            else write_reg(base + 'h28, 0 | (5 << 16));
          end
          11: write_reg(base + 'h24, 1 | (40 << 8) | (1 << 16) | ((variant == 1 ? 128 : 0) << 24));
          12: begin
            // Enough shots for the filter's processing time, in both profiles in INTERLEAVE
            write_reg(AProfileA + 'h04, 30);
            write_reg(AProfileB + 'h04, 30);
            if (variant == 1) write_reg(AMode, 1 << 4);
            write_reg(base + 'h30, 1 | ((variant == 1 ? 'h40 : 0) << 8));
            write_reg(base + 'h34, variant == 1 ? 'hFF00_0000 : 0);
          end
          13: begin
            write_reg(AProfileA + 'h04, 30);
            write_reg(AProfileB + 'h04, 30);
            write_reg(base + 'h30, 1);
            write_reg(base + 'h38, variant == 1 ? (2 | ('h30 << 8)) : (1 | (1 << 4)));
          end
          14: begin
            if (variant == 0) begin
              // 21 slots over shifts of 1 select 11
              write_reg(base + 'h38, 1 | (1 << 4));
            end else if (variant == 1) begin
              write_reg(base + 'h04, 120);
              write_reg(base + 'h38, 2 | (3 << 4) | ('h30 << 8));
              write_reg(base + 'h3C, 100 | (400 << 16));
            end else begin
              write_reg(base + 'h04, 15);
              write_reg(base + 'h08, 1200 | (20 << 16) | (1 << 31));
              write_reg(base + 'h38, 1);
            end
          end
          15: begin
            write_reg(base + 'h38, 2 | ((variant == 1 ? 'h2F : 'h30) << 8));
            case (variant)
              0: write_reg(base + 'h3C, 100 | (399 << 16));
              1: write_reg(base + 'h3C, 100 | (400 << 16));
              default: write_reg(base + 'h3C, 'h4000 | ('hFFFF << 16));
            endcase
          end
          default: ;
        endcase
        commit_expect(code, profile, $sformatf("reason %0d variant %0d", code, variant));
        read_reg(ACommitStatus, status);
        check(((status >> 8) & 'h1FF) == ((status_before >> 8) & 'h1FF),
              "refused commit keeps the committed ID");
        check(next_snapshot_o === kept_next && snapshots_o === kept_snapshots,
              "refused commit leaves the committed bank and snapshots");
        idle(2);
      end
    end
    // MODE 3 is refused as a field range
    write_valid_config(0, 0);
    write_reg(AMode, 3);
    commit_expect(10, 0, "MODE 3");
    // Lowest code wins within a profile, and profile A before profile B
    write_valid_config(2, 0);
    write_reg(AProfileA + 'h04, 0);
    write_reg(AProfileA + 'h24, 1 | (200 << 8));
    commit_expect(6, 0, "dead time below zero shots");
    write_valid_config(2, 0);
    write_reg(AProfileA + 'h28, 0 | (7 << 16));
    write_reg(AProfileB + 'h18, 9000 | (9000 << 16));
    commit_expect(10, 0, "profile A before a lower code in profile B");
    write_valid_config(0, 0);
    write_reg(AProfileB + 'h18, 9000 | (9000 << 16));
    commit_expect(0, 0, "profile B ignored outside INTERLEAVE");
    // Zero or negative minimum period
    write_valid_config(0, 0);
    write_reg(AProfileA + 'h08, 20 | (30 << 16) | (1 << 31));
    commit_expect(3, 0, "negative minimum period");
    write_valid_config(0, 0);
    write_reg(AProfileA + 'h04, 0);
    write_reg(AProfileA + 'h08, 20 | (20 << 16) | (1 << 31));
    commit_expect(5, 0, "zero minimum period with zero shots");
    // Boundary values that pass
    write_valid_config(0, 0);
    write_reg(AProfileA + 'h1C, 16384 | (50 << 16));
    write_reg(AProfileA + 'h00, 4);
    write_reg(AProfileA + 'h04, 17000 / 100);
    write_reg(AProfileA + 'h08, 120 | (20 << 16) | (1 << 31));
    write_reg(AProfileA + 'h14, 0 | (49 << 16));
    write_reg(AProfileA + 'h18, 16383 | (16384 << 16));
    write_reg(AProfileA + 'h20, 1000 | (24 << 16));
    write_reg(AProfileA + 'h24, 1 | (127 << 8));
    write_reg(AProfileA + 'h28, 3 | (4 << 16));
    write_reg(AKernelMeta + 12, 16 | (15 << 8));
    commit_expect(0, 0, "limits exactly met");
    write_reg(AProfileA + 'h08, 800);
    write_reg(AProfileA + 'h04, 22);
    write_reg(AProfileA + 'h14, 681 | (682 << 16));
    write_reg(AProfileA + 'h1C, 16384 | (117 << 16));
    write_reg(AProfileA + 'h28, 3 | (1 << 16));
    commit_expect(0, 0, "latest SPAD close and longest TDC bound");
    write_reg(AProfileA + 'h1C, 16384 | (118 << 16));
    commit_expect(5, 0, "slot exactly full");
    write_reg(AProfileA + 'h18, 16383 | (16383 << 16));
    commit_expect(1, 0, "empty gate");
    test_adapt_validation();
  endtask

  // ADAPT, SHIFT_MAX and the marks: limits, code order and fields that only some settings check
  task automatic test_adapt_validation();
    int unsigned auto_word;
    auto_word = 2 | ('h30 << 8);  // AUTO, SHIFT_MAX 0, CONF_HIGH equal to K
    write_valid_config(0, 0);
    write_reg(AProfileA + 'h38, 3);
    commit_expect(10, 0, "ADAPT 3");
    write_reg(AProfileA + 'h04, 30);
    write_reg(AProfileA + 'h30, 1);
    commit_expect(10, 0, "ADAPT 3 with SPATIAL");
    write_reg(AProfileA + 'h30, 0);
    write_reg(AProfileA + 'h38, 3 | (7 << 4) | ('hFF << 8));
    write_reg(AProfileA + 'h04, 1);
    commit_expect(3, 0, "FRAME_SHORT before ADAPT 3");

    // Selected slots at 16 pass and at 15 fail, for every SHIFT_MAX
    for (int shift = 0; shift < 8; shift++) begin
      write_valid_config(0, 0);
      write_reg(AProfileA + 'h08, 1200 | (20 << 16) | (1 << 31));
      write_reg(AProfileA + 'h04, (15 << shift) + 1);
      write_reg(AProfileA + 'h38, 1 | (shift << 4));
      commit_expect(0, 0, $sformatf("MANUAL, SHIFT_MAX %0d, 16 selected slots", shift));
      write_reg(AProfileA + 'h04, 15 << shift);
      commit_expect(14, 0, $sformatf("MANUAL, SHIFT_MAX %0d, 15 selected slots", shift));
      write_reg(AProfileA + 'h38, auto_word | (shift << 4));
      commit_expect(14, 0, $sformatf("AUTO, SHIFT_MAX %0d, 15 selected slots", shift));
      write_reg(AProfileA + 'h38, shift << 4);
      commit_expect(0, 0, $sformatf("OFF, SHIFT_MAX %0d, 15 selected slots", shift));
    end

    // Marks at their limits, at full width
    write_valid_config(0, 0);
    write_reg(AProfileA + 'h38, auto_word);
    write_reg(AProfileA + 'h3C, 'h3FFF | ('hFFFC << 16));
    commit_expect(0, 0, "INT_HIGH exactly 4 INT_LOW");
    write_reg(AProfileA + 'h3C, 'h3FFF | ('hFFFB << 16));
    commit_expect(15, 0, "INT_HIGH one below 4 INT_LOW");
    write_reg(AProfileA + 'h3C, 'hFFFF | ('hFFFF << 16));
    commit_expect(15, 0, "INT_LOW whose 4 INT_LOW passes 16 bits");
    write_reg(AProfileA + 'h3C, 0);
    write_reg(AProfileA + 'h28, 0 | ('hFF << 8) | (2 << 16));
    write_reg(AProfileA + 'h38, 2 | ('hFE << 8));
    commit_expect(15, 0, "CONF_HIGH one below K");
    write_reg(AProfileA + 'h38, 2 | ('hFF << 8));
    commit_expect(0, 0, "CONF_HIGH equal to K");
    write_reg(AProfileA + 'h38, 1 | ('hFE << 8));
    write_reg(AProfileA + 'h3C, 5);
    commit_expect(0, 0, "MANUAL ignores the marks");
    write_reg(AProfileA + 'h38, 0 | ('hFE << 8));
    write_reg(AProfileA + 'h30, 1);
    write_reg(AProfileA + 'h04, 30);
    commit_expect(0, 0, "OFF ignores the marks and SPATIAL");

    // Code order within a profile and between the profiles
    write_valid_config(0, 0);
    write_reg(AProfileA + 'h04, 30);
    write_reg(AProfileA + 'h30, 1);
    write_reg(AProfileA + 'h34, 0);
    write_reg(AProfileA + 'h38, 2 | (7 << 4));
    write_reg(AProfileA + 'h3C, 1);
    commit_expect(12, 0, "code 12 before 13, 14 and 15");
    write_reg(AProfileA + 'h34, 'h10);
    commit_expect(13, 0, "code 13 before 14 and 15");
    write_reg(AProfileA + 'h30, 0);
    commit_expect(14, 0, "code 14 before 15");
    write_reg(AProfileA + 'h38, 2);
    commit_expect(15, 0, "code 15 alone");
    write_reg(AMode, 2);
    write_reg(AProfileB + 'h04, 30);
    write_reg(AProfileB + 'h30, 1);
    write_reg(AProfileB + 'h38, 1);
    commit_expect(15, 0, "profile A code 15 before profile B code 13");
    write_reg(AProfileA + 'h38, auto_word);
    write_reg(AProfileA + 'h3C, 0);
    commit_expect(13, 1, "profile B code 13");
    write_reg(AProfileB + 'h38, 3);
    commit_expect(10, 1, "profile B ADAPT 3");
    write_reg(AMode, 0);
    commit_expect(0, 0, "profile B ADAPT 3 outside INTERLEAVE");
  endtask

  // ZOOM_WINDOW over MODE and both profiles' ZOOM and MANUAL bits
  task automatic test_zoom_window();
    int unsigned buffer;
    $display("test zoom_window");
    write_valid_config(0, 0);

    // One valid manual window, one past the limit of either profile at ZOOM_SHIFT 2
    write_reg(ACalAddr, (2 << 8) | 17);
    write_reg(ACalData, (1 << 31) | (10000 - (512 << 2) + 1));
    buffer = 0;
    for (int unsigned mode = 0; mode < 4; mode++) begin
      for (int unsigned zoom = 0; zoom < 4; zoom++) begin
        for (int unsigned manual = 0; manual < 4; manual++) begin
          int unsigned zoom_a, zoom_b, manual_a, manual_b, reason, profile;
          bit runs_a, runs_b;
          string what;
          snapshot_t kept_next;
          zoom_a = zoom & 1;
          zoom_b = zoom >> 1;
          manual_a = manual & 1;
          manual_b = manual >> 1;
          what = $sformatf("MODE %0d, ZOOM A %0d B %0d, MANUAL A %0d B %0d", mode, zoom_a,
                           zoom_b, manual_a, manual_b);

          // Profile A runs zoom in ZOOM, and in INTERLEAVE by its ZOOM bit. Profile B is checked
          // only in INTERLEAVE, where it runs zoom by its ZOOM bit. A refusal of A comes first,
          // and MODE 3 refuses A with FIELD_RANGE.
          runs_a = mode == 1 || (mode == 2 && zoom_a == 1);
          runs_b = mode == 2 && zoom_b == 1;
          reason = 0;
          profile = 0;
          if (runs_a && manual_a == 1) begin
            reason = 9;
          end else if (mode == 3) begin
            reason = 10;
          end else if (runs_b && manual_b == 1) begin
            reason = 9;
            profile = 1;
          end

          write_reg(AMode, mode);
          write_reg(AProfileA + 'h00, 4 | (2 << 4) | (zoom_a << 8) | (manual_a << 9) | (3 << 12));
          write_reg(AProfileB + 'h00, 4 | (2 << 4) | (zoom_b << 8) | (manual_b << 9) | (3 << 12));
          kept_next = next_snapshot_o;
          commit_expect(reason, profile, what);
          if (reason != 0) begin
            check(next_snapshot_o === kept_next, {what, ": refused commit changed the next frame"});
            continue;
          end

          // Profile A first, then profile B after one frame in INTERLEAVE
          check(!next_snapshot_o.profile_b
                  && next_snapshot_o.binning == (runs_a ? BinningZoom : BinningCoarse)
                  && next_snapshot_o.windows === (runs_a ? auto_windows_i : window_table_t'('0)),
                {what, ": binning and windows of profile A"});
          if (mode == 2) begin
            request_boundary(buffer);
            request_done(buffer, 0);
            buffer ^= 1;
            @(negedge clk_i);
            check(next_snapshot_o.profile_b
                    && next_snapshot_o.binning == (runs_b ? BinningZoom : BinningCoarse)
                    && next_snapshot_o.windows === (runs_b ? auto_windows_i : window_table_t'('0)),
                  {what, ": binning and windows of profile B"});
            @(posedge clk_i);
          end
        end
      end
    end

    // The limit itself passes, and an invalid window is never late
    write_reg(AMode, 1);
    write_reg(AProfileA + 'h00, 4 | (2 << 4) | (1 << 8) | (1 << 9) | (3 << 12));
    write_reg(ACalAddr, (2 << 8) | 17);
    write_reg(ACalData, (1 << 31) | (10000 - (512 << 2)));
    write_reg(ACalData, 16383);
    commit_expect(0, 0, "manual window ending at range_end, invalid window past it");
    write_reg(ACalAddr, (2 << 8) | 18);
    write_reg(ACalData, (1 << 31) | 16383);
    commit_expect(9, 0, "the same window made valid");
    write_reg(ACalAddr, (2 << 8) | 18);
    write_reg(ACalData, 0);
  endtask

  // FINE_PILEUP and FINE_DEAD_TIME: read-back, refusal limits, code order and snapshot copies
  task automatic test_fine_pileup();
    localparam int unsigned Coarse = 1 | (40 << 8);  // coarse pile-up on, dead time 40
    int unsigned refused_taus [4] = '{0, 128, 200, 255};
    int unsigned accepted_taus[3] = '{1, 64, 127};
    int unsigned word;
    $display("test fine_pileup");
    do_reset(3);

    // READ-BACK
    write_reg(AProfileA + 'h24, 'hFFFF_FFFF);
    expect_read(AProfileA + 'h24, 'hFF01_FF01, "PILEUP A reserved bits");
    write_reg(AProfileB + 'h24, 'h8700_0000);
    expect_read(AProfileB + 'h24, 'h8700_0000, "PILEUP B fine dead time alone");
    word = Coarse | (1 << 16) | (99 << 24);
    write_reg(AProfileA + 'h24, word);
    expect_read(AProfileA + 'h24, word, "PILEUP A all fields");
    expect_read(AProfileB + 'h24, 'h8700_0000, "PILEUP B untouched by A");

    // LIMITS OF FINE_DEAD_TIME
    foreach (refused_taus[i]) begin
      int unsigned tau;
      tau = refused_taus[i];
      write_valid_config(0, 0);
      write_reg(AProfileA + 'h24, Coarse | (1 << 16) | (tau << 24));
      commit_expect(11, 0, $sformatf("FINE_PILEUP with tau_f %0d", tau));
      write_reg(AProfileA + 'h24, Coarse | (tau << 24));
      commit_expect(0, 0, $sformatf("FINE_PILEUP clear with tau_f %0d", tau));
    end
    foreach (accepted_taus[i]) begin
      int unsigned tau;
      tau = accepted_taus[i];
      write_valid_config(1, 0);
      write_reg(AProfileA + 'h24, Coarse | (1 << 16) | (tau << 24));
      commit_expect(0, 0, $sformatf("FINE_PILEUP with tau_f %0d in ZOOM", tau));
    end

    // ENABLE AND DEAD_TIME ARE INDEPENDENT
    write_valid_config(0, 0);
    write_reg(AProfileA + 'h24, (200 << 8) | (1 << 16));
    commit_expect(11, 0, "coarse pile-up off, DEAD_TIME 200 ignored, tau_f 0");
    write_reg(AProfileA + 'h24, (200 << 8) | (1 << 16) | (1 << 24));
    commit_expect(0, 0, "coarse pile-up off, DEAD_TIME 200 ignored, tau_f 1");
    write_reg(AProfileA + 'h24, (1 << 16) | (127 << 24));
    commit_expect(0, 0, "classic form on coarse channels with the fine pass on");

    // CODE ORDER
    write_valid_config(0, 0);
    write_reg(AProfileA + 'h24, 1 | (128 << 8) | (1 << 16));
    commit_expect(6, 0, "DEAD_TIME before FINE_DEAD_TIME");
    write_valid_config(0, 0);
    write_reg(AProfileA + 'h24, Coarse | (1 << 16) | (128 << 24));
    write_reg(AProfileA + 'h28, 0 | (5 << 16));
    commit_expect(10, 0, "FIELD_RANGE before FINE_DEAD_TIME");
    write_valid_config(2, 0);
    write_reg(AProfileA + 'h24, Coarse | (1 << 16));
    write_reg(AProfileB + 'h18, 9000 | (9000 << 16));
    commit_expect(11, 0, "profile A code 11 before profile B code 1");
    write_valid_config(2, 0);
    write_reg(AProfileB + 'h24, Coarse | (1 << 16) | (255 << 24));
    write_reg(AProfileB + 'h04, 0);
    commit_expect(7, 1, "profile B lowest code before its code 11");
    write_valid_config(2, 0);
    write_reg(AProfileB + 'h24, Coarse | (1 << 16) | (128 << 24));
    commit_expect(11, 1, "profile B code 11");
    write_valid_config(0, 0);
    write_reg(AProfileB + 'h24, Coarse | (1 << 16));
    commit_expect(0, 0, "profile B code 11 ignored outside INTERLEAVE");
    write_valid_config(1, 0);
    write_reg(AProfileB + 'h24, Coarse | (1 << 16));
    commit_expect(0, 0, "profile B code 11 ignored in ZOOM");

    // COMMITTED BANK, SNAPSHOTS AND RUN_PROFILE
    write_valid_config(2, 0);
    write_reg(AProfileA + 'h24, Coarse | (1 << 16) | (99 << 24));
    write_reg(AProfileB + 'h24, (1 << 16) | (5 << 24));
    commit_expect(0, 0, "both profiles with the fine pass");
    for (int f = 0; f < 4; f++) begin
      int unsigned expected_word;
      bit profile_b;
      profile_b = f % 2;
      expected_word = profile_b ? ((1 << 16) | (5 << 24)) : (Coarse | (1 << 16) | (99 << 24));
      @(negedge clk_i);
      check(next_profile_o.fine_pileup && next_profile_o.fine_dead_time == (profile_b ? 5 : 99),
            $sformatf("frame %0d next profile fine fields", f));
      @(posedge clk_i);
      request_boundary(f % 2);
      idle(2);
      @(negedge clk_i);
      check(
          snapshots_o[f%2].profile.fine_pileup
              && snapshots_o[f%2].profile.fine_dead_time == (profile_b ? 5 : 99),
          $sformatf("frame %0d snapshot fine fields", f));
      @(posedge clk_i);
      expect_read(ARunProfile + 'h24, expected_word, $sformatf("frame %0d RUN_PROFILE PILEUP", f));
      request_done(f % 2, 0);
    end

    // A refused commit leaves the running fields
    write_reg(AProfileA + 'h24, Coarse | (1 << 16) | (128 << 24));
    commit_expect(11, 0, "refused change of tau_f");
    request_boundary(0);
    idle(2);
    expect_read(ARunProfile + 'h24, Coarse | (1 << 16) | (99 << 24), "RUN_PROFILE after refusal");
    request_done(0, 0);
  endtask

  // SPATIAL, WEIGHTS and COLS: read-back, reason 12, the processing time with the filter, and
  // the copies in the committed bank, the snapshots and RUN_PROFILE
  task automatic test_spatial();
    int unsigned columns[4] = '{8, 1, 2, 4};
    int unsigned limit, other;
    $display("test spatial");
    do_reset(3);

    // READ-BACK
    expect_read(AMode, 0, "MODE reset");
    write_reg(AMode, 'hFFFF_FFFF);
    expect_read(AMode, 'h33, "MODE reserved bits");
    for (int c = 0; c < 4; c++) begin
      write_reg(AMode, 2 | (c << 4));
      expect_read(AMode, 2 | (c << 4), $sformatf("MODE with COLS %0d", c));
    end
    write_reg(AProfileA + 'h30, 'hFFFF_FFFF);
    write_reg(AProfileA + 'h34, 'hFFFF_FFFF);
    expect_read(AProfileA + 'h30, 'h0000_FF01, "SPATIAL A reserved bits");
    expect_read(AProfileA + 'h34, 'h00FF_FFFF, "WEIGHTS A reserved bits");
    expect_read(AProfileB + 'h30, 0, "SPATIAL B untouched by A");
    expect_read(AProfileB + 'h34, 0, "WEIGHTS B untouched by A");
    write_reg(AProfileB + 'h30, 'h0000_5A01);
    write_reg(AProfileB + 'h34, 'h0012_3456);
    expect_read(AProfileB + 'h30, 'h0000_5A01, "SPATIAL B");
    expect_read(AProfileB + 'h34, 'h0012_3456, "WEIGHTS B");
    expect_read(AProfileA + 'h30, 'h0000_FF01, "SPATIAL A untouched by B");
    expect_read(AProfileA + 'h34, 'h00FF_FFFF, "WEIGHTS A untouched by B");
    expect_error(AProfileA + 'h38, 1, 0, 'hF, 0, "write of ADAPT after WEIGHTS");
    expect_error(AProfileB + 'h3C, 0, 0, 0, 0, "read of MARKS");
    expect_error(ARunProfile + 'h30, 1, 0, 'hF, 1, "write to RUN_PROFILE SPATIAL");
    expect_error(ARunProfile + 'h34, 0, 0, 0, 0, "read of RUN_PROFILE WEIGHTS");

    // REASON 12
    write_valid_config(0, 0);
    write_reg(AProfileA + 'h04, 30);
    write_reg(AProfileA + 'h30, 1);
    write_reg(AProfileA + 'h34, 0);
    commit_expect(12, 0, "profile A filters with zero weights");
    write_reg(AProfileA + 'h34, 'hFF00_0000);
    commit_expect(12, 0, "profile A with only reserved weight bits");
    for (int k = 0; k < 3; k++) begin
      write_reg(AProfileA + 'h34, 1 << (8 * k));
      commit_expect(0, 0, $sformatf("profile A with weight %0d alone at 1/16", k));
    end
    write_reg(AProfileA + 'h34, 0);
    write_reg(AProfileA + 'h30, 'hFF00);
    commit_expect(0, 0, "zero weights with SPATIAL clear and a gate");
    write_valid_config(2, 0);
    write_reg(AProfileA + 'h04, 30);
    write_reg(AProfileB + 'h04, 30);
    write_reg(AProfileB + 'h30, 1);
    write_reg(AProfileB + 'h34, 0);
    commit_expect(12, 1, "profile B filters with zero weights in INTERLEAVE");
    write_reg(AProfileB + 'h34, 'h10);
    write_reg(AProfileA + 'h34, 0);
    commit_expect(0, 0, "profile A zero weights with SPATIAL clear, profile B filters");
    write_reg(AProfileA + 'h30, 1);
    write_reg(AProfileB + 'h18, 9000 | (9000 << 16));
    commit_expect(12, 0, "profile A code 12 before profile B code 1");
    write_reg(AProfileB + 'h18, 100 | (9000 << 16));
    write_reg(AProfileA + 'h24, 1 | (40 << 8) | (1 << 16));
    commit_expect(11, 0, "code 11 before code 12");
    write_reg(AProfileA + 'h24, 0);
    write_reg(AProfileA + 'h34, 'h10);
    write_reg(AProfileB + 'h34, 0);
    write_reg(AProfileB + 'h04, 0);
    commit_expect(7, 1, "profile B zero shots before its code 12");
    write_reg(AMode, 0);
    commit_expect(0, 0, "profile B code 12 ignored outside INTERLEAVE");

    // PROCESSING TIME PER COLS
    // One shot of exactly P cycles and of P - 1, then two dithered shots whose minimum period
    // gives P and P - 2
    for (int c = 0; c < 4; c++) begin
      limit = 17000 + (columns[c] + 1) * 256;
      write_valid_config(0, 0);
      write_reg(AMode, c << 4);
      write_reg(AProfileA + 'h30, 1);
      write_reg(AProfileA + 'h04, 1);
      write_reg(AProfileA + 'h08, limit);
      commit_expect(0, 0, $sformatf("COLS %0d, one shot of P = %0d", c, limit));
      write_reg(AProfileA + 'h08, limit - 1);
      commit_expect(3, 0, $sformatf("COLS %0d, one shot of P - 1", c));
      write_reg(AProfileA + 'h04, 2);
      write_reg(AProfileA + 'h08, (limit / 2 + 1) | (1 << 16) | (1 << 31));
      commit_expect(0, 0, $sformatf("COLS %0d, two dithered shots of P", c));
      write_reg(AProfileA + 'h08, (limit / 2) | (1 << 16) | (1 << 31));
      commit_expect(3, 0, $sformatf("COLS %0d, two dithered shots of P - 2", c));
      write_reg(AProfileA + 'h04, 1);
      write_reg(AProfileA + 'h08, limit - 1);
      write_reg(AProfileA + 'h30, 'hFF00);
      commit_expect(0, 0, $sformatf("COLS %0d, P - 1 without the filter", c));
      write_reg(AProfileA + 'h08, 16999);
      commit_expect(3, 0, $sformatf("COLS %0d, 16,999 without the filter", c));
      write_reg(AProfileA + 'h08, 17000);
      commit_expect(0, 0, $sformatf("COLS %0d, 17,000 without the filter", c));
    end

    // COLS is read from the shadow MODE
    write_valid_config(1, 0);
    write_reg(AMode, 1 | (1 << 4));
    write_reg(AProfileA + 'h30, 1);
    write_reg(AProfileA + 'h04, 1);
    write_reg(AProfileA + 'h08, 17512);
    commit_expect(0, 0, "ZOOM, one column, P met");
    write_reg(AMode, 1 | (3 << 4));
    commit_expect(3, 0, "ZOOM, four columns, one column's P");
    write_reg(AMode, 1);
    commit_expect(3, 0, "ZOOM, eight columns, one column's P");

    // Profile B filtering outside INTERLEAVE leaves profile A at 17,000
    write_valid_config(0, 0);
    write_reg(AProfileB + 'h30, 1);
    write_reg(AProfileA + 'h04, 1);
    write_reg(AProfileA + 'h08, 17000);
    commit_expect(0, 0, "COARSE, profile B filters, profile A at 17,000");

    // INTERLEAVE WITH ONE PROFILE FILTERED
    // Both profiles take P, the filtered one and the other, which runs after a filtered frame
    for (int c = 0; c < 4; c++) begin
      limit = 17000 + (columns[c] + 1) * 256;
      for (int f = 0; f < 2; f++) begin
        other = 1 - f;
        write_valid_config(2, 0);
        write_reg(AMode, 2 | (c << 4));
        write_reg(AProfileA + 'h04, 1);
        write_reg(AProfileB + 'h04, 1);
        write_reg(AProfileA + 'h08, limit);
        write_reg(AProfileB + 'h08, limit);
        write_reg((f ? AProfileB : AProfileA) + 'h30, 1);
        commit_expect(0, 0, $sformatf("INTERLEAVE COLS %0d, profile %0d filtered, both at P", c, f
                      ));
        write_reg((other ? AProfileB : AProfileA) + 'h08, limit - 1);
        commit_expect(3, other, $sformatf(
                      "INTERLEAVE COLS %0d, profile %0d filtered, the other at P - 1", c, f));
        write_reg((other ? AProfileB : AProfileA) + 'h08, limit);
        write_reg((f ? AProfileB : AProfileA) + 'h08, limit - 1);
        commit_expect(3, f, $sformatf("INTERLEAVE COLS %0d, profile %0d filtered and at P - 1", c, f
                      ));
        write_reg((other ? AProfileB : AProfileA) + 'h08, limit - 1);
        write_reg((f ? AProfileB : AProfileA) + 'h30, 0);
        commit_expect(0, 0, $sformatf("INTERLEAVE COLS %0d, no filter, both at P - 1", c));
      end
    end

    // COMMITTED BANK, SNAPSHOTS AND RUN_PROFILE
    write_valid_config(2, 0);
    write_reg(AMode, 2 | (2 << 4));
    write_reg(AProfileA + 'h04, 30);
    write_reg(AProfileB + 'h04, 30);
    write_reg(AProfileA + 'h30, 1 | ('h18 << 8));
    write_reg(AProfileA + 'h34, 'h10 | ('h04 << 8) | ('h02 << 16));
    write_reg(AProfileB + 'h30, 'h30 << 8);
    write_reg(AProfileB + 'h34, 'h0A_0B0C);
    commit_expect(0, 0, "two columns, profile A filtered");
    write_reg(AMode, 2 | (1 << 4));
    write_reg(AProfileA + 'h34, 'h20);
    for (int f = 0; f < 4; f++) begin
      bit profile_b;
      profile_b = f % 2;
      @(negedge clk_i);
      check(
          next_snapshot_o.cols == Cols2 && next_profile_o.spatial == !profile_b
            && next_profile_o.spatial_gate == (profile_b ? 'h30 : 'h18)
            && next_profile_o.weight_centre == (profile_b ? 'h0C : 'h10)
            && next_profile_o.weight_edge == (profile_b ? 'h0B : 'h04)
            && next_profile_o.weight_corner == (profile_b ? 'h0A : 'h02),
          $sformatf("frame %0d next snapshot spatial fields", f));
      @(posedge clk_i);
      request_boundary(f % 2);
      idle(2);
      @(negedge clk_i);
      check(snapshots_o[f%2].cols == Cols2 && snapshots_o[f%2].profile.spatial == !profile_b,
            $sformatf("frame %0d snapshot COLS and SPATIAL", f));
      @(posedge clk_i);
      expect_read(ARunProfile + 'h30, profile_b ? ('h30 << 8) : (1 | ('h18 << 8)), $sformatf(
                  "frame %0d RUN_PROFILE SPATIAL", f));
      expect_read(ARunProfile + 'h34, profile_b ? 'h0A_0B0C : 'h02_0410, $sformatf(
                  "frame %0d RUN_PROFILE WEIGHTS", f));
      request_done(f % 2, 0);
    end
    commit_expect(0, 0, "one column");
    request_boundary(0);
    idle(2);
    @(negedge clk_i);
    check(snapshots_o[0].cols == Cols1 && snapshots_o[0].profile.weight_centre == 'h20,
          "snapshot after the commit of one column");
    @(posedge clk_i);
    request_done(0, 0);
    write_reg(AMode, 2 | (3 << 4));
    write_reg(AProfileA + 'h04, 1);
    commit_expect(3, 0, "refused change to four columns");
    request_boundary(1);
    idle(2);
    @(negedge clk_i);
    check(snapshots_o[1].cols == Cols1, "refused commit leaves COLS");
    @(posedge clk_i);
    expect_read(AMode, 2 | (3 << 4), "shadow MODE after the refusal");
    request_done(1, 0);
  endtask

  // Shift sources of the next snapshot, the SHOTS table, adapt_next_o, ADAPT_STATE and the
  // per-shift shot counts
  task automatic check_shifts(input shift_table_t expected, input int buffer, input string what);
    @(negedge clk_i);
    if (buffer < 0) begin
      check(next_snapshot_o.shifts === expected, $sformatf("%s: next snapshot shifts", what));
    end else begin
      check(snapshots_o[buffer].shifts === expected, $sformatf(
            "%s: snapshot %0d shifts", what, buffer));
    end
    @(posedge clk_i);
  endtask

  function automatic shift_table_t clamped(int unsigned shots[64], int unsigned shift_max);
    shift_table_t result;
    for (int c = 0; c < 64; c++)
    result[c] = shift_t'((shots[c] < shift_max) ? shots[c] : shift_max);
    return result;
  endfunction

  function automatic shift_table_t random_shifts();
    shift_table_t result;
    for (int c = 0; c < 64; c++) result[c] = shift_t'(rnd(8));
    return result;
  endfunction

  task automatic test_adapt();
    int unsigned shots[64], data, number, status, id;
    int unsigned counts[2][8], suppressed[2];
    shift_table_t pattern, later;
    $display("test adapt");
    do_reset(3);

    // READ-BACK
    write_reg(AProfileA + 'h38, 'hFFFF_FFFF);
    write_reg(AProfileA + 'h3C, 'hFFFF_FFFF);
    expect_read(AProfileA + 'h38, 'h0000_FF73, "ADAPT A reserved bits");
    expect_read(AProfileA + 'h3C, 'hFFFF_FFFF, "MARKS A");
    expect_read(AProfileB + 'h38, 0, "ADAPT B untouched by A");
    expect_read(AProfileB + 'h3C, 0, "MARKS B untouched by A");
    write_reg(AProfileB + 'h38, 'h0000_5A21);
    write_reg(AProfileB + 'h3C, 'h1234_5678);
    expect_read(AProfileB + 'h38, 'h0000_5A21, "ADAPT B");
    expect_read(AProfileB + 'h3C, 'h1234_5678, "MARKS B");
    expect_read(AProfileA + 'h38, 'h0000_FF73, "ADAPT A untouched by B");
    expect_read(ARunProfile + 'h38, 0, "RUN_PROFILE ADAPT before a frame");
    expect_read(ARunProfile + 'h3C, 0, "RUN_PROFILE MARKS before a frame");

    // SHOTS TABLE
    write_reg(ACalAddr, 3 << 8);
    for (int c = 0; c < 64; c++) begin
      shots[c] = (c < 8) ? c : rnd(8);
      write_reg(ACalData, shots[c] | (next_random(rng_main) & ~32'h7));
    end
    expect_read(ACalAddr, 3 << 8, "SHOTS index wraps at 64");
    for (int c = 0; c < 64; c++) begin
      write_reg(ACalAddr, (3 << 8) | (c + ((c % 3 == 0) ? 128 : 0)));
      expect_read(ACalData, shots[c], $sformatf("SHOTS entry %0d", c));
    end
    write_reg(ACalAddr, 2 << 8);
    expect_read(ACalData, 0, "WINDOWS entry 0 apart from SHOTS");

    // MANUAL
    // 2,000 slots leave more than 15 selected at every SHIFT_MAX
    write_valid_config(0, 0);
    write_reg(AProfileA + 'h04, 2000);
    for (int shift_max = 0; shift_max < 8; shift_max++) begin
      write_reg(AProfileA + 'h38, 1 | (shift_max << 4));
      commit_expect(0, 0, $sformatf("MANUAL with SHIFT_MAX %0d", shift_max));
      @(posedge clk_i);
      #1;
      auto_shifts_i = random_shifts();
      check_shifts(clamped(shots, shift_max), -1, $sformatf("MANUAL, SHIFT_MAX %0d", shift_max));
      request_boundary(shift_max % 2);
      idle(1);
      check_shifts(clamped(shots, shift_max), shift_max % 2, $sformatf(
                   "MANUAL, SHIFT_MAX %0d", shift_max));
      expect_read(ARunProfile + 'h38, 1 | (shift_max << 4), "RUN_PROFILE ADAPT");
      request_done(shift_max % 2, 0);
    end

    // A SHOTS edit reaches the frames only through a commit
    write_reg(ACalAddr, 3 << 8);
    write_reg(ACalData, 7);
    check_shifts(clamped(shots, 7), -1, "SHOTS edit before its commit");
    @(negedge clk_i);
    check(adapt_next_o.shots_table[0] == shift_t'(shots[0]), "adapt_next_o before the commit");
    @(posedge clk_i);
    shots[0] = 7;
    commit_expect(0, 0, "SHOTS edit");
    check_shifts(clamped(shots, 7), -1, "SHOTS edit after its commit");
    @(negedge clk_i);
    check(adapt_next_o.shots_table[0] == 3'd7, "adapt_next_o after the commit");
    @(posedge clk_i);

    // AUTO
    // The boundary takes auto_shifts_i of its own cycle
    write_reg(AProfileA + 'h38, 2 | (3 << 4) | ('h30 << 8));
    commit_expect(0, 0, "AUTO");
    for (int trial = 0; trial < 4; trial++) begin
      pattern = random_shifts();
      later   = ~pattern;
      #1;
      auto_shifts_i = ~pattern;
      check_shifts(~pattern, -1, "AUTO follows auto_shifts_i");
      @(negedge clk_i);
      req_boundary = 1;
      req_boundary_buffer = trial % 2;
      @(posedge clk_i);
      #1;
      auto_shifts_i = pattern;
      @(posedge clk_i);
      #1;
      auto_shifts_i = later;
      check_shifts(pattern, trial % 2, $sformatf("AUTO boundary %0d", trial));
      idle(3);
      check_shifts(pattern, trial % 2, $sformatf("AUTO snapshot %0d held", trial));
      request_done(trial % 2, 0);
    end

    // OFF
    write_reg(AProfileA + 'h38, 0 | (7 << 4));
    commit_expect(0, 0, "OFF");
    #1;
    auto_shifts_i = random_shifts();
    check_shifts('0, -1, "OFF");
    request_boundary(0);
    idle(1);
    check_shifts('0, 0, "OFF snapshot");
    request_done(0, 0);

    // INTERLEAVE: profile A MANUAL, profile B AUTO
    write_valid_config(2, 0);
    write_reg(AProfileA + 'h04, 2000);
    write_reg(AProfileB + 'h04, 2000);
    write_reg(AProfileA + 'h38, 1 | (2 << 4));
    write_reg(AProfileB + 'h38, 2 | (5 << 4) | ('h30 << 8));
    commit_expect(0, 0, "INTERLEAVE, MANUAL and AUTO");
    read_reg(ACommitStatus, status);
    id = (status >> 8) & 'hFF;
    for (int f = 0; f < 6; f++) begin
      #1;
      auto_shifts_i = random_shifts();
      @(negedge clk_i);
      check(
          adapt_next_o.profile_b == f[0] && adapt_next_o.shift_max_a == 3'd2
              && adapt_next_o.shift_max_b == 3'd5 && adapt_next_o.cfg_id == id[7:0],
          $sformatf("frame %0d adapt_next_o", f));
      check(next_snapshot_o.shifts === (f[0] ? auto_shifts_i : clamped(shots, 2)), $sformatf(
            "frame %0d shift source", f));
      @(posedge clk_i);
      request_boundary(f % 2);
      idle(1);
      request_done(f % 2, 0);
    end
    // The ID on adapt_next_o is the committed one, ahead of the running frames
    write_reg(AProfileB + 'h38, 1 | (1 << 4));
    commit_expect(0, 0, "INTERLEAVE, both MANUAL");
    read_reg(ACommitStatus, status);
    @(negedge clk_i);
    check(
        adapt_next_o.cfg_id == status[15:8] && status[15:8] != snapshots_o[1].cfg_id
            && !adapt_next_o.profile_b && adapt_next_o.shift_max_b == 3'd1,
        "adapt_next_o after a commit");
    @(posedge clk_i);

    // ADAPT_STATE
    for (int trial = 0; trial < 4; trial++) begin
      shift_table_t state[2];
      #1;
      for (int p = 0; p < 2; p++) begin
        for (int c = 0; c < 64; c++)
        state[p][c] = shift_t'((trial == 0) ? (c + 3 * p) % 8 : rnd(8));
        adapt_state_i[p] = state[p];
      end
      for (int j = 0; j < 16; j++) begin
        int unsigned expected;
        expected = 0;
        for (int k = 0; k < 8; k++) expected |= int'(state[j/8][8*(j%8)+k]) << (4 * k);
        expect_read(AAdaptStateA + 4 * j, expected, $sformatf("ADAPT_STATE word %0d", j));
      end
    end
    // A read returns the state of its setup cycle
    fork
      read_reg(AAdaptStateB + 4, data);
      begin
        @(posedge clk_i);
        #2;
        pattern = adapt_state_i[1];
        adapt_state_i[1] = ~adapt_state_i[1];
      end
    join
    begin
      int unsigned expected;
      expected = 0;
      for (int k = 0; k < 8; k++) expected |= int'(pattern[8+k]) << (4 * k);
      check(data == expected && pattern != adapt_state_i[1], $sformatf(
            "ADAPT_STATE read 0x%08h from the setup cycle, expected 0x%08h", data, expected));
    end

    // PER-SHIFT SHOT COUNTS
    // Two frames on both buffers, their slots interleaved, each slot counted at every s that
    // divides its index
    for (int b = 0; b < 2; b++) begin
      suppressed[b] = 0;
      for (int shift = 0; shift < 8; shift++) counts[b][shift] = 0;
    end
    request_boundary(0);
    request_boundary(1);
    for (int n = 0; n < 700; n++) begin
      int unsigned b, fired;
      bit fire;
      b = n % 2;
      fire = (n % 11) != 5;
      fired = 0;
      for (int shift = 0; shift < 8; shift++) begin
        if (fire && (n / 2) % (1 << shift) == 0) begin
          fired |= 1 << shift;
          counts[b][shift]++;
        end
      end
      if (!fire) suppressed[b]++;
      @(negedge clk_i);
      req_slot = 1;
      req_slot_fired = fired;
      req_slot_suppressed = !fire;
      req_slot_buffer = b;
      @(posedge clk_i);
    end
    idle(2);
    request_done(0, 7);
    idle(1);
    read_reg(ALfNumber, number);
    request_done(1, 9);
    idle(2);
    for (int b = 0; b < 2; b++) begin
      expect_read(ALfShots, counts[b][0] | (suppressed[b] << 16), $sformatf("LF_SHOTS buffer %0d", b
                  ));
      for (int n = 0; n < 4; n++) begin
        expect_read(ALfShiftShots + 4 * n, counts[b][2*n] | (counts[b][2*n+1] << 16), $sformatf(
                    "LF_SHIFT_SHOTS %0d buffer %0d", n, b));
      end
      read_reg(ALfNumber, number);
    end
  endtask

  task automatic test_irq();
    int unsigned status;
    $display("test irq");
    write_reg(AIrqEnable, 'h3FF);
    for (int trial = 0; trial < 8; trial++) begin
      write_reg(AIrqStatus, 'h3FF);
      idle(2);
      // The write's setup is in the cycle after the call and its access in the next one
      fork
        write_reg(AIrqStatus, 'h3FF);
        begin
          @(negedge clk_i);
          req_suppress = 1;
        end
      join
      read_reg(AIrqStatus, status);
      check(status[IrqSafetyCap], "event in the clearing cycle keeps its bit set");
      idle(3);
      @(negedge clk_i);
      check(irq_o == 1'b1, "irq raised by an enabled status bit");
      @(posedge clk_i);
      write_reg(AIrqStatus, 1 << IrqSafetyCap);
      read_reg(AIrqStatus, status);
      check(!status[IrqSafetyCap], "W1C clears the bit");
    end
    write_reg(AIrqEnable, 0);
    idle(3);
    @(negedge clk_i);
    check(irq_o == 0, "irq low with every source disabled");
    @(posedge clk_i);
  endtask

  task automatic test_reset_access();
    int unsigned data;
    bit err;
    $display("test reset_access");
    auto_counts = 1;
    idle(20);
    // A read whose setup falls into reset is sampled in its first access cycle after release
    #2;
    rst_ni = 1'b0;
    @(posedge clk_i);
    #1;
    psel_i = 1'b1;
    penable_i = 1'b0;
    pwrite_i = 1'b0;
    paddr_i = ApbAddrWidth'(AId);
    @(posedge clk_i);
    #1;
    penable_i = 1'b1;
    repeat (3) begin
      @(negedge clk_i);
      check(pready_o == 1'b0, "pready low during reset");
      @(posedge clk_i);
    end
    #1;
    rst_ni = 1'b1;
    @(negedge clk_i);
    check(pready_o == 1'b0, "one wait state for an access set up in reset");
    @(posedge clk_i);
    @(negedge clk_i);
    check(pready_o == 1'b1 && pslverr_o == 1'b0, "access set up in reset completes");
    check(prdata_o == IdValue, "read set up in reset");
    @(posedge clk_i);
    #1;
    psel_i = 1'b0;
    penable_i = 1'b0;
    idle(2);
    // The same for a write
    #2;
    rst_ni = 1'b0;
    @(posedge clk_i);
    #1;
    psel_i   = 1'b1;
    pwrite_i = 1'b1;
    paddr_i  = ApbAddrWidth'(AIrqEnable);
    pwdata_i = 'h155;
    pstrb_i  = 4'hF;
    @(posedge clk_i);
    #1;
    penable_i = 1'b1;
    @(posedge clk_i);
    #1;
    rst_ni = 1'b1;
    @(negedge clk_i);
    check(pready_o == 1'b0, "one wait state for a write set up in reset");
    @(posedge clk_i);
    @(negedge clk_i);
    check(pready_o == 1'b1 && pslverr_o == 1'b0, "write set up in reset completes");
    @(posedge clk_i);
    #1;
    psel_i = 1'b0;
    penable_i = 1'b0;
    auto_counts = 0;
    expect_read(AIrqEnable, 'h155, "write set up in reset");
    // A read and a write set up in the first cycle after release take no wait state
    for (int kind = 0; kind < 2; kind++) begin
      #2;
      rst_ni = 1'b0;
      repeat (2) @(posedge clk_i);
      #1;
      rst_ni = 1'b1;
      if (kind == 0) begin
        apb(AId, 0, 0, 0, data, err);
        check(data == IdValue && !err, "read set up in the first cycle after release");
      end else begin
        apb(AIrqEnable, 1, 'h2AA, 'hF, data, err);
        check(!err, "write set up in the first cycle after release");
      end
      check(
          last_wait_states == 0, $sformatf(
          "%0d wait states for an access set up in the first cycle after release", last_wait_states
          ));
    end
    expect_read(AIrqEnable, 'h2AA, "write in the first cycle after release");
    // Back-to-back transfers, each setup right after the previous completion
    write_reg(ACtrl, 1);
    check(last_wait_states == 0, "write without wait states");
    expect_read(ACtrl, 1, "read right after the write");
    check(last_wait_states == 0, "read without wait states");
    write_reg(ACtrl, 0);
  endtask

  task automatic test_id_skip();
    int unsigned status, expected, held[2];
    bit valid[2];
    $display("test id_skip");
    do_reset(3);
    write_valid_config(0, 0);
    // Without frames every ID is free again, so the IDs run modulo 256
    for (int n = 1; n <= 300; n++) begin
      write_reg(ACommit, 1);
      if (n % 25 == 0 || (n >= 254 && n <= 258)) begin
        read_reg(ACommitStatus, status);
        check(((status >> 8) & 'hFF) == n % 256, $sformatf(
              "ID after %0d commits is %0d", n, (status >> 8) & 'hFF));
      end
    end
    // Snapshots hold IDs, then a wrap must step over them
    expected = 300 % 256;
    valid[0] = 0;
    valid[1] = 0;
    request_boundary(0);
    valid[0] = 1;
    held[0]  = expected;
    idle(2);
    write_reg(ACommit, 1);
    expected = (expected + 1) % 256;
    request_boundary(1);
    valid[1] = 1;
    held[1]  = expected;
    idle(2);
    for (int n = 0; n < 600; n++) begin
      write_reg(ACommit, 1);
      expected = (expected + 1) % 256;
      while ((valid[0] && expected == held[0]) || (valid[1] && expected == held[1])) begin
        expected = (expected + 1) % 256;
      end
      read_reg(ACommitStatus, status);
      check(((status >> 8) & 'hFF) == expected, $sformatf(
            "ID %0d expected %0d with snapshots %0d and %0d",
            (status >> 8) & 'hFF,
            expected,
            held[0],
            held[1]
            ));
      if (n == 200) begin
        request_done(0, 10);
        request_boundary(0);
        held[0] = expected;
      end
      if (n == 400) begin
        request_done(1, 10);
      end
    end
    request_done(0, 10);
    check(seen_id_skips >= 3, $sformatf("ID skips seen %0d", seen_id_skips));
  endtask

  task automatic test_commit_at_boundary();
    int unsigned status, old_id;
    $display("test commit_at_boundary");
    do_reset(3);
    write_valid_config(0, 0);
    commit_expect(0, 0, "first");
    read_reg(ACommitStatus, status);
    old_id = (status >> 8) & 'hFF;
    seen_commit_at_boundary = 0;
    for (int trial = 0; trial < 4; trial++) begin
      write_valid_config(trial % 3, 1);
      write_reg(AProfileA + 'h2C, 1);
      fork
        write_reg(ACommit, 1);
        begin
          repeat (CommitCycles) @(posedge clk_i);
          @(negedge clk_i);
          req_boundary = 1;
          req_boundary_buffer = trial % 2;
        end
      join
      @(negedge clk_i);
      check(
          snapshots_o[trial%2].cfg_id == old_id[7:0], $sformatf(
          "boundary with commit takes the old ID %0d, got %0d", old_id, snapshots_o[trial%2].cfg_id
          ));
      @(posedge clk_i);
      read_reg(ACommitStatus, status);
      if ((status & 'h10) == 0) old_id = (status >> 8) & 'hFF;
      request_boundary((trial + 1) % 2);
      @(posedge clk_i);
      @(negedge clk_i);
      check(snapshots_o[(trial+1)%2].cfg_id == old_id[7:0], "next boundary takes the new ID");
      @(posedge clk_i);
      request_done(trial % 2, 1);
      request_done((trial + 1) % 2, 1);
    end
    check(seen_commit_at_boundary == 4, $sformatf(
          "commits completing in a boundary cycle %0d", seen_commit_at_boundary));
  endtask

  task automatic test_interleave();
    int unsigned status, expect_b, frames[2], interval[2];
    $display("test interleave");
    do_reset(3);
    write_valid_config(2, 0);
    write_reg(AProfileA + 'h2C, 3);
    write_reg(AProfileB + 'h2C, 2);
    write_reg(AProfileB + 'h00, 4 | (1 << 8));
    write_reg(ADmaCtrl, 2);
    commit_expect(0, 0, "interleave");
    interval[0] = 3;
    interval[1] = 2;
    for (int round = 0; round < 3; round++) begin
      frames[0] = 0;
      frames[1] = 0;
      expect_b  = 0;
      for (int f = 0; f < 24; f++) begin
        int unsigned buffer;
        buffer = f % 2;
        @(negedge clk_i);
        check(next_snapshot_o.profile_b == expect_b, $sformatf("frame %0d profile", f));
        check(next_snapshot_o.dump == (frames[expect_b] % interval[expect_b] == 0), $sformatf(
              "frame %0d dump", f));
        check(next_snapshot_o.binning == (expect_b ? BinningZoom : BinningCoarse),
              "interleave binning from the ZOOM bit");
        @(posedge clk_i);
        request_boundary(buffer);
        frames[expect_b]++;
        expect_b ^= 1;
        idle(rnd(3));
        request_done(buffer, rnd(257));
        if (f == 10 && round == 1) begin
          write_reg(AProfileA + 'h24, 0);
          commit_expect(0, 0, "recommit restarts alternation");
          frames[0] = 0;
          frames[1] = 0;
          expect_b  = 0;
        end
      end
      write_reg(AProfileA + 'h2C, 1 + round);
      interval[0] = 1 + round;
      commit_expect(0, 0, "next round");
    end
    // Other modes run profile A only
    write_reg(AMode, 1);
    write_reg(AProfileA + 'h00, 4 | (1 << 9));
    commit_expect(0, 0, "zoom manual");
    for (int f = 0; f < 4; f++) begin
      @(negedge clk_i);
      check(next_snapshot_o.profile_b == 0 && next_snapshot_o.binning == BinningZoom,
            "zoom mode runs A");
      @(posedge clk_i);
      request_boundary(f % 2);
      request_done(f % 2, 0);
    end
  endtask

  task automatic test_lf_tear();
    int unsigned number, info, data, frame_number, buffer, points, mine;
    $display("test lf_tear");
    do_reset(3);
    write_valid_config(0, 0);
    commit_expect(0, 0, "counters");
    auto_counts  = 1;
    frame_number = 0;
    for (int f = 0; f < 40; f++) begin
      buffer = frame_number % 2;
      mine   = frame_number;
      request_boundary(buffer);
      frame_number++;
      idle(5 + rnd(30));
      points = rnd(257);
      if (f % 4 == 1) begin
        // The completion lands in the access cycle of the LF_NUMBER read
        fork
          read_reg(ALfNumber, number);
          begin
            @(negedge clk_i);
            req_done = 1;
            req_done_buffer = buffer;
            req_point_count = points;
          end
        join
        check(number == mine - 1, $sformatf("LF_NUMBER %0d read with a completion", number));
        read_reg(ALfInfo, info);
        read_reg(ALfNumber, number);
      end else if (f % 4 == 3) begin
        // The completion lands in the setup cycle of the LF_NUMBER read, which returns and holds
        // the set latched before it
        request_done(buffer, points);
        read_reg(ALfNumber, number);
        check(number == mine - 1, $sformatf("LF_NUMBER %0d read in a completion cycle", number));
        read_reg(ALfInfo, info);
        check(((info >> 9) & 1) == (buffer ^ 1), $sformatf(
              "LF_INFO 0x%08h held from the frame before the one completing", info));
        read_reg(ALfNumber, number);
      end else begin
        request_done(buffer, points);
        idle(1 + rnd(4));
        read_reg(ALfNumber, number);
      end
      check(number == mine, $sformatf("LF_NUMBER %0d after frame %0d", number, mine));
      if (f % 2 == 0) begin
        // Another frame completes between the LF_NUMBER read and the rest of the set
        request_boundary(buffer ^ 1);
        frame_number++;
        idle(3);
        request_done(buffer ^ 1, (points + 1) % 257);
      end
      read_reg(ALfInfo, info);
      check(((info >> 16) & 'h1FF) == points && ((info >> 9) & 1) == buffer, $sformatf(
            "LF_INFO 0x%08h held for frame %0d", info, mine));
      for (int a = ALfShots; a <= ALfShiftShots + 12; a += 4) read_reg(a, data);
      if (f % 2 == 0) begin
        read_reg(ALfNumber, number);
        check(number == frame_number - 1, "LF_NUMBER moves to the newer frame");
        read_reg(ALfInfo, info);
        check(((info >> 16) & 'h1FF) == (points + 1) % 257, "LF_INFO of the newer frame");
      end
      write_reg(ACounterClear, f % 2);
      for (int a = AFramesStarted; a <= AStrayMarkers; a += 4) read_reg(a, data);
    end
    auto_counts = 0;
    // The 32-bit saturation of the lost-count counter
    request_boundary(frame_number % 2);
    request_boundary((frame_number + 1) % 2);
    big_saturation = 1;
    idle(8200);
    big_saturation = 0;
    request_done(frame_number % 2, 0);
    request_done((frame_number + 1) % 2, 0);
    idle(1);
    read_reg(ALfNumber, number);
    expect_read(ALfSatLost, 'hFFFF_FFFF, "LF_SAT_LOST saturates");
  endtask

  // Counters that cannot reach their limit by traffic are preloaded through a force of the
  // counter flops, mirrored in the model, and then saturate by real increments.
  task automatic test_saturation();
    int unsigned number;
    $display("test saturation");
    do_reset(3);
    write_valid_config(0, 0);
    commit_expect(0, 0, "saturation");
    #1;
    held_i = 1'b0;
    force dut.u_counters.frames_started_q = 32'hFFFF_FFFE;
    force dut.u_counters.frames_done_q = 32'hFFFF_FFFE;
    force dut.u_counters.held_cycles_q = 32'hFFFF_FFF0;
    force dut.u_counters.unattributed_q = 32'hFFFF_FFF0;
    force dut.u_counters.stray_markers_q = 32'hFFFF_FFFE;
    m_frames_started = 'hFFFF_FFFE;
    m_frames_done = 'hFFFF_FFFE;
    m_held_cycles = 'hFFFF_FFF0;
    m_unattributed = 'hFFFF_FFF0;
    m_stray = 'hFFFF_FFFE;
    @(posedge clk_i);
    #1;
    release dut.u_counters.frames_started_q;
    release dut.u_counters.frames_done_q;
    release dut.u_counters.held_cycles_q;
    release dut.u_counters.unattributed_q;
    release dut.u_counters.stray_markers_q;
    @(posedge clk_i);
    auto_counts = 1;
    for (int f = 0; f < 4; f++) begin
      request_boundary(f % 2);
      idle(100);
      request_done(f % 2, f);
    end
    auto_counts = 0;
    #1;
    held_i = 1'b1;
    idle(20);
    #1;
    held_i = 1'b0;
    idle(2);
    expect_read(AHeldCycles, 'hFFFF_FFFF, "HELD_CYCLES saturates");
    expect_read(AFramesStarted, 'hFFFF_FFFF, "FRAMES_STARTED saturates");
    expect_read(AFramesDone, 'hFFFF_FFFF, "FRAMES_DONE saturates");
    expect_read(AUnattributed, 'hFFFF_FFFF, "UNATTRIBUTED saturates");
    expect_read(AStrayMarkers, 'hFFFF_FFFF, "STRAY_MARKERS saturates");
    write_reg(ACounterClear, 1);
    expect_read(AStrayMarkers, 0, "COUNTER_CLEAR");
    // 16-bit shot counts
    request_boundary(0);
    big_shots = 1;
    idle(65600);
    big_shots = 0;
    request_done(0, 0);
    idle(1);
    read_reg(ALfNumber, number);
    expect_read(ALfShots, 'hFFFF_FFFF, "LF_SHOTS saturates");
    for (int n = 0; n < 4; n++) begin
      expect_read(ALfShiftShots + 4 * n, 'hFFFF_FFFF, $sformatf("LF_SHIFT_SHOTS %0d saturates", n));
    end
  endtask

  task automatic test_calibration();
    int unsigned data;
    $display("test calibration");
    for (int t = 0; t < 4; t++) begin
      int size;
      size = (t == 2) ? 128 : 64;
      write_reg(ACalAddr, (t << 8) | (size - 3));
      for (int i = 0; i < 5; i++) write_reg(ACalData, next_random(rng_main));
      expect_read(ACalAddr, (t << 8) | 2, "index wraps");
      write_reg(ACalAddr, (t << 8) | (size - 3));
      for (int i = 0; i < 5; i++) read_reg(ACalData, data);
      expect_read(ACalAddr, (t << 8) | (size - 3), "reads leave the index");
    end
    // Fill every table and read it back
    for (int t = 0; t < 4; t++) begin
      write_reg(ACalAddr, t << 8);
      for (int i = 0; i < ((t == 2) ? 128 : 64); i++) write_reg(ACalData, next_random(rng_main));
      write_reg(ACalAddr, (t << 8) | 200);
      for (int i = 0; i < 8; i++) begin
        read_reg(ACalData, data);
        write_reg(ACalData, data ^ 1);
      end
    end
    write_valid_config(1, 0);
    write_reg(AProfileA + 'h00, 4 | (1 << 9));
    write_reg(ACalAddr, 2 << 8);
    for (int i = 0; i < 128; i++) write_reg(ACalData, (i % 3 == 0) ? (1 << 31) | (i * 50) : i);
    commit_expect(0, 0, "manual windows");
  endtask

  task automatic test_dma();
    int unsigned data;
    $display("test dma");
    for (int s = 0; s < 2; s++) begin
      for (int i = 0; i < 4; i++) begin
        write_reg(ADescSel, s | (i << 1));
        write_reg(ADimOffset, next_random(rng_main));
        write_reg(ADimStride, next_random(rng_main));
        write_reg(ADimSize, next_random(rng_main));
        write_reg(AModCtrl, next_random(rng_main));
        write_reg(AModDisp, next_random(rng_main));
      end
      write_reg(ADescCount, next_random(rng_main));
    end
    write_reg(ADmaHistBase, 'h1234_5678);
    write_reg(ADmaPointsBase, 'h8765_4321);
    write_reg(ADmaCtrl, 3);
    for (int n = 0; n < 40; n++) begin
      ready_odds = 1 + n % 4;
      write_reg(ADmaLoad, n);
      // Four beats and the result take longer than one transfer
      expect_error(ADmaLoad, 1, n, 'hF, 1, "DMA_LOAD while moving");
      // Edit the staging while the beats move
      write_reg(ADescSel, n & 7);
      write_reg(ADimOffset, next_random(rng_main));
      for (int k = 0; k < 30 && (m_sending || m_waiting); k++) read_reg(ADmaStatus, data);
      read_reg(ADmaStatus, data);
    end
    ready_odds = 2;
  endtask

  // PACKED HISTOGRAM DUMPS
  task automatic expect_beats(input dump_format_e format, input string what);
    int unsigned seen;
    seen = 0;
    for (int k = 0; k < 200 && (m_sending || seen == 0); k++) begin
      @(negedge clk_i);
      if (desc_valid_o && desc_ready_i) begin
        check(desc_o.format == format, $sformatf("%s: beat %0d format %0d", what, desc_o.index,
                                                 desc_o.format));
        seen++;
      end
      @(posedge clk_i);
    end
    check(seen == 4, $sformatf("%s: %0d beats", what, seen));
  endtask

  // Beats are held back while the load is written, so every beat is seen
  task automatic load_and_expect(input int unsigned stream, input dump_format_e format,
                                 input string what);
    ready_odds = 0;
    write_reg(ADmaLoad, stream);
    ready_odds = 1;
    expect_beats(format, what);
    wait_result();
  endtask

  task automatic wait_result();
    for (int k = 0; k < 100 && (m_sending || m_waiting); k++) @(posedge clk_i);
    check(!m_sending && !m_waiting, "load result arrived");
  endtask

  task automatic test_format();
    int unsigned status;
    $display("test format");
    do_reset(3);

    // STAGING
    write_reg(ADescSel, 0);
    write_reg(ADescCount, 'hFFFF_FFFF);
    expect_read(ADescCount, 'h177, "histogram DESC_COUNT with FORMAT and reserved bits");
    write_reg(ADescSel, 1);
    expect_read(ADescCount, 0, "point DESC_COUNT untouched by the histogram stream");
    write_reg(ADescCount, 'h0000_0134);
    expect_read(ADescCount, 'h34, "point DESC_COUNT reads FORMAT 0");
    write_reg(ADescSel, 0);
    expect_read(ADescCount, 'h177, "histogram FORMAT kept across a point write");
    write_reg(ADescCount, 'h0000_0012);
    expect_read(ADescCount, 'h12, "histogram FORMAT back to RAW");
    write_reg(ADescSel, 1);
    write_reg(ADescCount, 'h0000_0111);
    write_reg(ADescSel, 0);
    expect_read(ADescCount, 'h12, "point write of bit 8 leaves histogram RAW");
    write_reg(ADescSel, 6);
    expect_read(ADescCount, 'h12, "FORMAT staged per stream, not per index");
    write_reg(ADescCount, 'h0000_0112);

    // LOADS
    load_and_expect(0, DumpPacked, "PACKED histogram load");
    load_and_expect(1, DumpRaw, "point load while the histogram stream is PACKED");
    // FORMAT is copied at DMA_LOAD, so an edit while the beats move changes only the next load
    write_reg(ADescSel, 0);
    write_reg(ADescCount, 'h0000_0011);
    ready_odds = 0;
    write_reg(ADmaLoad, 0);
    write_reg(ADescCount, 'h0000_0111);
    ready_odds = 1;
    expect_beats(DumpRaw, "RAW load with FORMAT set while moving");
    wait_result();
    ready_odds = 0;
    write_reg(ADmaLoad, 0);
    write_reg(ADescCount, 'h0000_0011);
    ready_odds = 1;
    expect_beats(DumpPacked, "PACKED load with FORMAT cleared while moving");
    wait_result();

    // REASON 5
    for (int n = 0; n < 3; n++) begin
      write_reg(AIrqStatus, 'h7FF);
      req_result_reason = DmaReasonPackedAlign;
      write_reg(ADescCount, 'h0000_0111);
      write_reg(ADmaLoad, 0);
      wait_result();
      read_reg(ADmaStatus, status);
      check(((status >> 8) & 7) == DmaReasonPackedAlign && !status[4],
            $sformatf("DMA_STATUS 0x%08h after a PACKED_ALIGN refusal", status));
      read_reg(AIrqStatus, status);
      check(status[IrqDmaRefused], "PACKED_ALIGN raises DMA_REFUSED");
      // An accepted load then clears the reason
      req_result_reason = DmaReasonNone;
      write_reg(ADmaLoad, 0);
      wait_result();
      read_reg(ADmaStatus, status);
      check(((status >> 8) & 7) == 0 && status[4], $sformatf(
            "DMA_STATUS 0x%08h after an accepted PACKED load", status));
    end
    ready_odds = 2;
  endtask

  // One dump frame or ordinary frame, completed with the given dump fields
  task automatic finish_frame(input int unsigned buffer, input dump_format_e format, input bit cut,
                              input bit dma_error);
    req_dump_format = format;
    req_dump_cut = cut;
    req_dma_error = dma_error;
    req_dump_length = (format == DumpPacked) ? PackedMinBeats + rnd(PackedMaxBeats - PackedMinBeats
        + 1) : RawDumpBeats;
    request_done(buffer, rnd(257));
  endtask

  task automatic expect_shift_words(input int address, input shift_table_t shifts,
                                    input string what);
    for (int j = 0; j < 8; j++) begin
      expect_read(address + 4 * j, shift_word(shifts, j), $sformatf("%s %0d", what, j));
    end
  endtask

  // Frames 8 to 11 run with the histogram stream off, so their dumps are not written
  function automatic bit hist_on(int unsigned frame);
    return !(frame >= 8 && frame < 12);
  endfunction

  task automatic test_last_dump();
    int unsigned number, status, id, frame_number, dump_number, dump_info, dump_length;
    shift_table_t shifts[2], dump_shifts, lf_shifts;
    $display("test last_dump");
    do_reset(3);
    // AUTO takes each frame's shifts from auto_shifts_i, and every other frame dumps
    write_valid_config(0, 0);
    write_reg(AProfileA + 'h04, 2000);
    write_reg(AProfileA + 'h38, 2 | ('h30 << 8));
    write_reg(AProfileA + 'h2C, 2);
    commit_expect(0, 0, "AUTO with dumps");
    read_reg(ACommitStatus, status);
    id = (status >> 8) & 'hFF;
    dump_number = 0;
    dump_info   = 0;
    dump_length = 0;
    dump_shifts = '0;
    for (int f = 0; f < 24; f++) begin
      int unsigned buffer;
      bit cut, dma_error;
      dump_format_e format;
      frame_number = f;
      buffer = f % 2;
      write_reg(ADmaCtrl, hist_on(f) ? 3 : 2);
      auto_shifts_i = random_shifts();
      shifts[buffer] = auto_shifts_i;
      request_boundary(buffer);
      idle(2 + rnd(10));
      format = dump_format_e'(rnd(2));
      cut = format == DumpPacked && rnd(2);
      dma_error = rnd(2);
      finish_frame(buffer, format, cut, dma_error);
      // A read set up in the cycle after the completion still returns the older set
      read_reg(ALdNumber, number);
      check(number == dump_number, $sformatf("frame %0d: LD_NUMBER %0d at A + 1", f, number));
      if (f % 2 == 0 && hist_on(f)) begin
        dump_number = frame_number;
        dump_info = id | (format << 8) | (cut << 9) | (dma_error << 10) | (1 << 11);
        dump_length = req_dump_length;
        dump_shifts = shifts[buffer];
      end
      expect_read(ALdNumber, dump_number, $sformatf("frame %0d: LD_NUMBER", f));
      expect_read(ALdInfo, dump_info, $sformatf("frame %0d: LD_INFO", f));
      expect_read(ALdLength, dump_length, $sformatf("frame %0d: LD_LENGTH", f));
      expect_shift_words(ALdShifts, dump_shifts, $sformatf("frame %0d: LD_SHIFTS", f));

      // LF_SHIFTS of every frame, through the hold set
      expect_read(ALfNumber, frame_number, "LF_NUMBER");
      lf_shifts = shifts[buffer];
      if (f % 3 == 1) begin
        // The next frame completes between LF_NUMBER and the shift reads
        f++;
        frame_number = f;
        write_reg(ADmaCtrl, hist_on(f) ? 3 : 2);
        auto_shifts_i = random_shifts();
        shifts[buffer^1] = auto_shifts_i;
        request_boundary(buffer ^ 1);
        idle(2);
        finish_frame(buffer ^ 1, DumpRaw, 0, 0);
        if (f % 2 == 0 && hist_on(f)) begin
          dump_number = frame_number;
          dump_info = id | (1 << 11);
          dump_length = RawDumpBeats;
          dump_shifts = shifts[buffer^1];
        end
        idle(1);
      end
      expect_shift_words(ALfShifts, lf_shifts, $sformatf("frame %0d: LF_SHIFTS held", f));
      expect_read(ALfNumber, frame_number, "LF_NUMBER after the shift reads");
      expect_shift_words(ALfShifts, shifts[frame_number%2], $sformatf("frame %0d: LF_SHIFTS", f));
      expect_read(ALdNumber, dump_number, $sformatf("frame %0d: LD_NUMBER held", f));
      expect_read(ALdInfo, dump_info, $sformatf("frame %0d: LD_INFO held", f));
      expect_shift_words(ALdShifts, dump_shifts, $sformatf("frame %0d: LD_SHIFTS held", f));
    end
    req_dump_format = DumpRaw;
    req_dump_cut = 0;
    req_dma_error = 0;
  endtask

  task automatic test_dump_cut();
    int unsigned status, dma_status;
    $display("test dump_cut");
    do_reset(3);
    write_valid_config(0, 0);
    write_reg(AProfileA + 'h2C, 1);
    write_reg(ADmaCtrl, 1);
    commit_expect(0, 0, "every frame dumps");
    write_reg(AIrqEnable, 1 << IrqBitDumpCut);
    for (int trial = 0; trial < 12; trial++) begin
      int unsigned buffer;
      buffer = trial % 2;
      request_boundary(buffer);
      idle(3);
      case (trial % 4)
        0: begin
          // Not cut, then a RAW frame, neither sets the bit
          finish_frame(buffer, DumpPacked, 0, 0);
          idle(2);
          read_reg(AIrqStatus, status);
          read_reg(ADmaStatus, dma_status);
          check(!status[IrqBitDumpCut] && !dma_status[DmaStatusDumpCut], "uncut frame");
          request_boundary(buffer ^ 1);
          idle(2);
          finish_frame(buffer ^ 1, DumpRaw, 0, 0);
          idle(2);
          read_reg(AIrqStatus, status);
          read_reg(ADmaStatus, dma_status);
          check(!status[IrqBitDumpCut] && !dma_status[DmaStatusDumpCut], "RAW frame");
        end
        1: begin
          // First read at A + 2: a read set up at A + 1 misses the cut, one at A + 2 sees it
          finish_frame(buffer, DumpPacked, 1, trial % 3 == 0);
          read_reg(AIrqStatus, status);
          check(!status[IrqBitDumpCut], "IRQ_STATUS.DUMP_CUT at A + 1");
          read_reg(AIrqStatus, status);
          check(status[IrqBitDumpCut], "IRQ_STATUS.DUMP_CUT at A + 2");
          read_reg(ADmaStatus, dma_status);
          check(dma_status[DmaStatusDumpCut], "DMA_STATUS.DUMP_CUT");
          @(negedge clk_i);
          check(irq_o == 1'b1, "irq_o from DUMP_CUT");
          @(posedge clk_i);
        end
        2: begin
          // The W1C write completes in W and the cut's first read is W + 1, so the bits stay set
          fork
            write_reg(AIrqStatus, 1 << IrqBitDumpCut);
            begin
              @(negedge clk_i);
              req_dump_format = DumpPacked;
              req_dump_cut = 1;
              req_dump_length = PackedMaxBeats;
              req_done = 1;
              req_done_buffer = buffer;
            end
          join
          read_reg(AIrqStatus, status);
          check(status[IrqBitDumpCut], "cut with first read W + 1 keeps IRQ_STATUS.DUMP_CUT");
          request_boundary(buffer ^ 1);
          idle(2);
          fork
            write_reg(ADmaStatus, 1 << DmaStatusDumpCut);
            begin
              @(negedge clk_i);
              req_dump_format = DumpPacked;
              req_dump_cut = 1;
              req_done = 1;
              req_done_buffer = buffer ^ 1;
            end
          join
          read_reg(ADmaStatus, dma_status);
          check(dma_status[DmaStatusDumpCut], "cut with first read W + 1 keeps DMA_STATUS.DUMP_CUT");
          // ERROR's bit alone leaves DUMP_CUT set
          write_reg(ADmaStatus, 1);
          read_reg(ADmaStatus, dma_status);
          check(dma_status[DmaStatusDumpCut], "a W1C of ERROR leaves DUMP_CUT");
        end
        default: begin
          // A cut whose first read is W is cleared by the write completing in W
          finish_frame(buffer, DumpPacked, 1, 0);
          write_reg(AIrqStatus, 1 << IrqBitDumpCut);
          read_reg(AIrqStatus, status);
          check(!status[IrqBitDumpCut], "cut with first read W cleared from IRQ_STATUS");
          request_boundary(buffer ^ 1);
          idle(2);
          finish_frame(buffer ^ 1, DumpPacked, 1, 0);
          write_reg(ADmaStatus, 1 << DmaStatusDumpCut);
          read_reg(ADmaStatus, dma_status);
          check(!dma_status[DmaStatusDumpCut], "cut with first read W cleared from DMA_STATUS");
        end
      endcase
      write_reg(AIrqStatus, 'h7FF);
      write_reg(ADmaStatus, 1 | (1 << DmaStatusDumpCut));
      idle(3);
      @(negedge clk_i);
      check(irq_o == 1'b0, "irq_o low after the clears");
      @(posedge clk_i);
    end
    write_reg(AIrqEnable, 0);
    req_dump_format = DumpRaw;
    req_dump_cut = 0;
  endtask

  // ECC REGISTERS
  function automatic ecc_capture_t capture_of(int unsigned buffer, int unsigned bank,
                                              int unsigned row, int unsigned syndrome);
    ecc_capture_t capture;
    capture.valid = 1'b1;
    capture.buffer = buffer_t'(buffer);
    capture.bank = bank_t'(bank);
    capture.row = hist_row_t'(row);
    capture.syndrome = ecc_check_t'(syndrome);
    return capture;
  endfunction

  // Posts the reads of one cycle at the next falling edge, without waiting for the rising edge
  task automatic post_ecc(input int unsigned ce0, input int unsigned ue0, input int unsigned ce1,
                          input int unsigned ue1, input ecc_capture_t capture);
    @(negedge clk_i);
    req_ce = '{ce0, ce1};
    req_ue = '{ue0, ue1};
    req_capture = capture;
    req_ecc = 1;
  endtask

  task automatic request_ecc(input int unsigned ce0, input int unsigned ue0, input int unsigned ce1,
                             input int unsigned ue1, input ecc_capture_t capture);
    post_ecc(ce0, ue0, ce1, ue1, capture);
    @(posedge clk_i);
  endtask

  // Reads posted so that their events meet a register write: offset 0 lands them one cycle after
  // the write's completion, offset 1 in it, and offsets 2 and 3 one and two cycles before it
  task automatic ecc_then_write(input int offset, input int address, input int unsigned data,
                                input int unsigned ce0, input int unsigned ue0,
                                input int unsigned ce1, input int unsigned ue1,
                                input ecc_capture_t capture);
    if (offset == 0) begin
      fork
        write_reg(address, data);
        post_ecc(ce0, ue0, ce1, ue1, capture);
      join
    end else begin
      post_ecc(ce0, ue0, ce1, ue1, capture);
      repeat (offset) @(posedge clk_i);
      write_reg(address, data);
    end
  endtask

  task automatic test_ecc_status();
    int unsigned status;
    $display("test ecc_status");
    do_reset(3);
    write_reg(AIrqEnable, (1 << IrqBitEccCe) | (1 << IrqBitEccUe));
    request_ecc(3, 0, 0, 0, '0);
    idle(3);
    expect_read(AEccStatus, 1, "ECC_STATUS.CE after a CE");
    read_reg(AIrqStatus, status);
    check(status == (1 << IrqBitEccCe), $sformatf("IRQ_STATUS 0x%08h after a CE", status));
    @(negedge clk_i);
    check(irq_o == 1'b1, "irq_o from ECC_CE");
    @(posedge clk_i);
    // Each bit is cleared by its own 1 only
    write_reg(AEccStatus, 6);
    expect_read(AEccStatus, 1, "ECC_STATUS.CE kept by a W1C of the other bits");
    write_reg(AEccStatus, 1);
    expect_read(AEccStatus, 0, "ECC_STATUS.CE cleared");
    write_reg(AIrqStatus, IrqMask);
    request_ecc(0, 0, 0, 2, capture_of(1, 5, 'h2A5, 'h6C));
    idle(3);
    expect_read(AEccStatus, 2, "ECC_STATUS.UE after a UE of buffer 1");
    read_reg(AIrqStatus, status);
    check(status == (1 << IrqBitEccUe), $sformatf("IRQ_STATUS 0x%08h after a UE", status));
    write_reg(AIrqStatus, 1 << IrqBitEccUe);
    read_reg(AIrqStatus, status);
    check(status == 0, "IRQ_STATUS.ECC_UE cleared");
    expect_read(AEccStatus, 2, "ECC_STATUS.UE is not cleared through IRQ_STATUS");
    write_reg(AEccStatus, 7);
    // Events from two cycles before to one cycle after the clearing write's completion
    for (int offset = 0; offset < 4; offset++) begin
      write_reg(AEccStatus, 7);
      write_reg(AIrqStatus, IrqMask);
      idle(2);
      ecc_then_write(offset, AEccStatus, 3, offset + 1, offset % 2, 0, 0,
                     (offset % 2) ? capture_of(0, offset, offset, 1) : '0);
      idle(3);
      expect_read(AEccStatus, (offset == 0) ? 1 : (offset == 1) ? 3 : 0, $sformatf(
                  "ECC_STATUS with reads at offset %0d from the clear", offset));
      read_reg(AIrqStatus, status);
    end
    check(seen_ecc_kept > 0, "no ECC event in the cycle of its W1C");
    write_reg(AIrqEnable, 0);
    write_reg(AIrqStatus, IrqMask);
  endtask

  task automatic test_ecc_counters();
    $display("test ecc_counters");
    do_reset(3);
    // The reads of both buffers add up
    request_ecc(5, 1, 16, 2, capture_of(0, 1, 2, 3));
    request_ecc(0, 0, 1, 0, '0);
    idle(3);
    expect_read(AEccCeCount, 22, "ECC_CE_COUNT");
    expect_read(AEccUeCount, 3, "ECC_UE_COUNT");
    write_reg(ACounterClear, 0);
    expect_read(AEccCeCount, 22, "COUNTER_CLEAR of 0 keeps ECC_CE_COUNT");
    write_reg(ACounterClear, 1);
    expect_read(AEccCeCount, 0, "COUNTER_CLEAR clears ECC_CE_COUNT");
    expect_read(AEccUeCount, 0, "COUNTER_CLEAR clears ECC_UE_COUNT");
    // Reads from two cycles before to one cycle after the clear's completion
    for (int offset = 0; offset < 4; offset++) begin
      ecc_then_write(offset, ACounterClear, 1, offset + 1, 2, 7, 0, capture_of(0, 0, 0, 0));
      idle(3);
      expect_read(AEccCeCount, (offset <= 1) ? offset + 8 : 0, $sformatf(
                  "ECC_CE_COUNT after a clear at offset %0d", offset));
      expect_read(AEccUeCount, (offset <= 1) ? 2 : 0, $sformatf(
                  "ECC_UE_COUNT after a clear at offset %0d", offset));
      write_reg(ACounterClear, 1);
    end
    check(seen_ecc_clear_counted > 0, "no ECC read in the cycle of COUNTER_CLEAR");
    // 32-bit saturation, from a preload of the counter flops mirrored in the model
    #1;
    force dut.u_counters.ecc_ce_count_q = 32'hFFFF_FFF0;
    force dut.u_counters.ecc_ue_count_q = 32'hFFFF_FFFE;
    m_ecc_ce_total = 'hFFFF_FFF0;
    m_ecc_ue_total = 'hFFFF_FFFE;
    @(posedge clk_i);
    #1;
    release dut.u_counters.ecc_ce_count_q;
    release dut.u_counters.ecc_ue_count_q;
    @(posedge clk_i);
    request_ecc(16, 16, 16, 16, capture_of(1, 15, 'h3FF, 'hFF));
    idle(3);
    expect_read(AEccCeCount, 'hFFFF_FFFF, "ECC_CE_COUNT saturates");
    expect_read(AEccUeCount, 'hFFFF_FFFF, "ECC_UE_COUNT saturates");
    request_ecc(1, 1, 0, 0, capture_of(0, 0, 0, 0));
    idle(3);
    expect_read(AEccCeCount, 'hFFFF_FFFF, "ECC_CE_COUNT stays saturated");
    write_reg(ACounterClear, 1);
    expect_read(AEccUeCount, 0, "COUNTER_CLEAR after saturation");
  endtask

  task automatic test_ecc_capture();
    ecc_capture_t first, second, third;
    $display("test ecc_capture");
    do_reset(3);
    first  = capture_of(1, 9, 'h3FF, 'hA5);
    second = capture_of(0, 2, 'h001, 'h33);
    request_ecc(4, 0, 0, 0, '0);
    idle(3);
    expect_read(AEccUeCapture, 0, "a CE captures nothing");
    request_ecc(0, 0, 0, 1, first);
    idle(3);
    expect_read(AEccUeCapture, 'h80A5_7FF3, "first UE captured");
    request_ecc(0, 1, 0, 0, second);
    idle(3);
    expect_read(AEccUeCapture, capture_value(first), "capture held while UE is set");
    write_reg(AEccStatus, 1);
    expect_read(AEccUeCapture, capture_value(first), "capture held by a W1C of CE");
    write_reg(AEccStatus, 2);
    expect_read(AEccStatus, 0, "ECC_STATUS after the clears");
    expect_read(AEccUeCapture, 0, "capture reads zero while VALID is clear");
    request_ecc(0, 1, 0, 0, second);
    idle(3);
    expect_read(AEccUeCapture, capture_value(second), "next UE captured after the clear");
    // A UE from two cycles before to one cycle after the clearing write's completion
    for (int offset = 0; offset < 4; offset++) begin
      third = capture_of(offset % 2, 12 + offset, 'h100 + offset, 'h10 + offset);
      ecc_then_write(offset, AEccStatus, 2, 0, (offset % 2) ? 0 : 1, 0, offset % 2, third);
      idle(3);
      expect_read(AEccUeCapture, (offset <= 1) ? capture_value(third) : 0, $sformatf(
                  "capture with a UE at offset %0d from the clear", offset));
      expect_read(AEccStatus, (offset <= 1) ? 2 : 0, $sformatf(
                  "ECC_STATUS.UE with a UE at offset %0d from the clear", offset));
    end
    check(seen_capture_held > 0 && seen_capture_at_clear > 0, "capture cases exercised");
  endtask

  task automatic test_ecc_inject();
    int unsigned word, other;
    $display("test ecc_inject");
    do_reset(3);
    // BIT_A 5, BIT_B 71, DOUBLE, BANK 11, ROW 0x2C3, ANY_ROW
    word  = 'hEC3B_C705;
    other = 'h2150_0A40;
    write_reg(AEccInject, 'h7FFF_FFFF);
    expect_read(AEccInject, 'h7FFF_FF7F, "fields stored without ARM");
    check(!ecc_inject_o.armed && ecc_inject_o.bit_a == 7'h7F && ecc_inject_o.row == '1,
          "ecc_inject_o of a disarmed write");
    write_reg(AEccInject, word);
    expect_read(AEccInject, word, "armed");
    check(ecc_inject_o.armed && ecc_inject_o.double_bit && ecc_inject_o.bit_a == 7'd5
            && ecc_inject_o.bit_b == 7'd71 && ecc_inject_o.bank == 4'd11
            && ecc_inject_o.row == 10'h2C3 && ecc_inject_o.any_row,
          "ecc_inject_o fields");
    // A fire clears ARMED and sets INJECT_FIRED
    @(negedge clk_i);
    req_fire = 1;
    @(posedge clk_i);
    idle(2);
    expect_read(AEccInject, word & 'h7FFF_FFFF, "fire clears ARMED");
    expect_read(AEccStatus, 4, "ECC_STATUS.INJECT_FIRED");
    write_reg(AEccStatus, 4);
    expect_read(AEccStatus, 0, "INJECT_FIRED cleared");
    write_reg(AEccInject, word);
    write_reg(AEccInject, word & 'h7FFF_FFFF);
    expect_read(AEccInject, word & 'h7FFF_FFFF, "a write of ARM 0 disarms");
    // A write that completes in the fire cycle, with ARM 1 and ARM 0: the fire takes the old
    // fields, and the written fields and ARM stand after it
    for (int arm = 0; arm < 2; arm++) begin
      write_reg(AEccInject, word);
      write_reg(AEccStatus, 4);
      fork
        write_reg(AEccInject, other | (arm << 31));
        begin
          @(negedge clk_i);
          req_fire = 1;
        end
      join
      expect_read(AEccInject, other | (arm << 31), $sformatf("write of ARM %0d in the fire cycle",
                                                             arm));
      expect_read(AEccStatus, 4, "INJECT_FIRED with a write in the fire cycle");
    end
    check(seen_fire_with_write == 2, $sformatf("%0d writes in a fire cycle", seen_fire_with_write));
    // A fire in the cycle before the write's completion leaves the new ARM
    write_reg(AEccInject, word);
    post_fire_then_write(other | (1 << 31), 1);
    expect_read(AEccInject, other | (1 << 31), "write after a fire arms again");
    // A fire in the cycle after it disarms the written fields
    write_reg(AEccInject, word);
    post_fire_then_write(other | (1 << 31), 0);
    idle(2);
    expect_read(AEccInject, other, "fire after the write");
    // Reset disarms and clears the fields
    write_reg(AEccInject, word);
    do_reset(2);
    expect_read(AEccInject, 0, "ECC_INJECT after reset");
    check(!ecc_inject_o.armed, "ecc_inject_o disarmed by reset");
  endtask

  // A write of ECC_INJECT with a fire in the cycle before its completion (early) or after it
  task automatic post_fire_then_write(input int unsigned data, input bit early);
    if (early) begin
      @(negedge clk_i);
      req_fire = 1;
      @(posedge clk_i);
      write_reg(AEccInject, data);
    end else begin
      fork
        write_reg(AEccInject, data);
        begin
          @(negedge clk_i);
          @(posedge clk_i);
          @(negedge clk_i);
          req_fire = 1;
        end
      join
    end
  endtask

  // Frames on both buffers with reads tagged by buffer, overlapping frames and a completion
  // between LF_NUMBER and the rest of the set
  task automatic test_ecc_frames();
    int unsigned status, number, dump_number, ce[2], ue[2];
    channel_mask_t mask[2], dump_mask;
    $display("test ecc_frames");
    do_reset(3);
    write_valid_config(0, 0);
    write_reg(AProfileA + 'h2C, 2);
    write_reg(ADmaCtrl, 1);
    commit_expect(0, 0, "ECC frames, every other frame dumps");
    dump_number = 0;
    dump_mask = '0;
    for (int f = 0; f < 12; f += 2) begin
      // Reads in each boundary cycle belong to the new frame, those of the cycle before to the
      // frame that held the buffer before
      for (int b = 0; b < 2; b++) begin
        post_ecc(b == 0 ? 2 : 0, b == 0 ? 1 : 0, b == 1 ? 3 : 0, b == 1 ? 1 : 0,
                 capture_of(b, 0, 0, 0));
        @(posedge clk_i);
        @(negedge clk_i);
        req_boundary = 1;
        req_boundary_buffer = b;
        req_ce = '{b == 0 ? 4 : 0, b == 1 ? 5 : 0};
        req_ue = '{0, 0};
        req_capture = '0;
        req_ecc = 1;
        @(posedge clk_i);
        ce[b] = b == 0 ? 4 : 5;
        ue[b] = 0;
        mask[b] = '0;
      end
      idle(2);
      check(!frame_flags_o[0].ue && !frame_flags_o[1].ue, "frame flags ue cleared at the boundaries");
      // Reads of each buffer, and channels flagged in each
      for (int n = 0; n < 6; n++) begin
        int unsigned c0, u0, c1, u1;
        c0 = rnd(17);
        c1 = rnd(17);
        u0 = (rnd(3) == 0 && f != 4) ? 1 + rnd(16) : 0;
        u1 = (rnd(3) == 0 || n == 5) ? 1 + rnd(16) : 0;
        request_ecc(c0, u0, c1, u1, (u0 != 0 || u1 != 0) ? capture_of(u0 == 0, rnd(16), rnd(1024),
                                                                      rnd(256)) : '0);
        ce[0] += c0;
        ue[0] += u0;
        ce[1] += c1;
        ue[1] += u1;
        @(negedge clk_i);
        if (u0 != 0) mask[0][rnd(64)] = 1'b1;
        if (u1 != 0) mask[1][rnd(64)] = 1'b1;
        ecc_ue_flags_i[0] = mask[0];
        ecc_ue_flags_i[1] = mask[1];
        @(posedge clk_i);
        idle(rnd(4));
      end
      idle(2);
      @(negedge clk_i);
      check(frame_flags_o[0].ue == (ue[0] != 0) && frame_flags_o[1].ue, "frame flags ue");
      @(posedge clk_i);
      finish_frame(0, DumpRaw, 0, 0);
      if (snapshots_o[0].dump) begin
        dump_number = snapshots_o[0].frame_number;
        dump_mask = mask[0];
      end
      idle(1);
      expect_read(ALfNumber, f, "LF_NUMBER of buffer 0");
      // The frame on buffer 1 completes between LF_NUMBER and the rest of the set
      finish_frame(1, DumpRaw, 0, 0);
      if (snapshots_o[1].dump) begin
        dump_number = snapshots_o[1].frame_number;
        dump_mask = mask[1];
      end
      idle(1);
      expect_read(ALfEcc, (ue[0] << 16) | ce[0], "LF_ECC held for buffer 0");
      expect_read(ALfUeMaskLo, mask[0][31:0], "LF_UE_MASK_LO held for buffer 0");
      expect_read(ALfUeMaskHi, mask[0][63:32], "LF_UE_MASK_HI held for buffer 0");
      expect_read(ALfNumber, f + 1, "LF_NUMBER of buffer 1");
      expect_read(ALfEcc, (ue[1] << 16) | ce[1], "LF_ECC of buffer 1");
      expect_read(ALfUeMaskLo, mask[1][31:0], "LF_UE_MASK_LO of buffer 1");
      expect_read(ALfUeMaskHi, mask[1][63:32], "LF_UE_MASK_HI of buffer 1");
      expect_read(ALdNumber, dump_number, "LD_NUMBER");
      expect_read(ALdUeMaskLo, dump_mask[31:0], "LD_UE_MASK_LO");
      expect_read(ALdUeMaskHi, dump_mask[63:32], "LD_UE_MASK_HI");
      read_reg(AEccStatus, status);
      write_reg(AEccStatus, 7);
    end
    // 16-bit saturation of both per-frame counts
    request_boundary(0);
    big_ecc = 1;
    idle(4200);
    big_ecc = 0;
    idle(2);
    finish_frame(0, DumpRaw, 0, 0);
    idle(1);
    read_reg(ALfNumber, number);
    expect_read(ALfEcc, 'hFFFF_FFFF, "LF_ECC saturates");
    ecc_ue_flags_i = '0;
  endtask

  task automatic test_random(input int transfers);
    int unsigned data;
    bit err;
    $display("test random");
    auto_frames = 1;
    auto_counts = 1;
    auto_fire = 1;
    for (int n = 0; n < transfers; n++) begin
      int unsigned r, address;
      r = rnd(100);
      if (r < 4) begin
        write_valid_config(rnd(3), 1);
        write_reg(ACommit, 1);
      end else if (r < 8) begin
        write_reg(ACommit, 1);
      end else if (r < 10) begin
        write_reg(ADmaLoad, rnd(2));
      end else if (r < 12) begin
        write_reg(AIrqStatus, next_random(rng_main));
      end else if (r < 13 && n > transfers / 2) begin
        do_reset(1 + rnd(3));
      end else if (r < 15) begin
        write_reg(ADmaCtrl, rnd(4));
      end else if (r < 17) begin
        write_reg(AEccStatus, rnd(8));
      end else if (r < 18) begin
        write_reg(AEccInject, next_random(rng_main));
      end else begin
        if (rnd(10) == 0) address = rnd(4096);
        else if (rnd(12) == 0) address = AEccStatus + 4 * rnd(6);
        else if (rnd(2) == 0) address = AProfileA + 4 * rnd(64) + rnd(4);
        else if (rnd(8) == 0) address = ALdNumber + 4 * rnd(12);
        else address = 4 * rnd('h92);
        if (address == ACommit || address == ASafetyCap || address == ADmaLoad) address = ACtrl;
        apb(address, rnd(2), next_random(rng_main), (rnd(8) == 0) ? rnd(16) : 'hF, data, err);
      end
      if (rnd(4) == 0) idle(rnd(5));
    end
    auto_frames = 0;
    auto_counts = 0;
    auto_fire = 0;
  endtask

  // MAIN
  string test_name;

  initial begin
    start_checks("tb_lrp_regs", 30);
    report_cycle   = 1'b1;
    report_display = 1'b1;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    rng_main  = 32'h9E37_79B9 ^ (seed * 32'h85EB_CA6B);
    rng_drive = 32'hC2B2_AE35 ^ (seed * 32'h27D4_EB2F);
    rng_dma   = 32'h1656_67B1 ^ (seed * 32'h1B87_3593);
    if (rng_main == 0) rng_main = 1;
    if (rng_drive == 0) rng_drive = 1;
    if (rng_dma == 0) rng_dma = 1;
    for (int i = 0; i <= 15; i++) seen_reason[i] = 0;
    for (int i = 0; i < 3; i++) seen_shift_source[i] = 0;
    model_reset();
    if (!(test_name inside {"all", "reset_values", "pslverr", "commit_wait", "validation",
                            "zoom_window", "irq", "reset_access", "calibration", "dma", "id_skip",
                            "commit_at_boundary", "interleave", "lf_tear", "saturation", "fine_pileup",
                            "spatial", "adapt", "format", "last_dump", "dump_cut", "ecc_status",
                            "ecc_counters", "ecc_capture", "ecc_inject", "ecc_frames", "random"}))
        begin
      $display("FAIL tb_lrp_regs unknown test %s", test_name);
      $fatal(1, "unknown test");
    end

    repeat (4) @(posedge clk_i);
    #1;
    rst_ni = 1'b1;
    @(posedge clk_i);

    if (test_name == "all" || test_name == "reset_values") test_reset_values();
    if (test_name == "all" || test_name == "pslverr") test_pslverr();
    if (test_name == "all" || test_name == "commit_wait") test_commit_wait();
    if (test_name == "all" || test_name == "validation") test_validation();
    if (test_name == "all" || test_name == "zoom_window") test_zoom_window();
    if (test_name == "all" || test_name == "irq") test_irq();
    if (test_name == "all" || test_name == "reset_access") test_reset_access();
    if (test_name == "all" || test_name == "calibration") test_calibration();
    if (test_name == "all" || test_name == "dma") test_dma();
    if (test_name == "all" || test_name == "id_skip") test_id_skip();
    if (test_name == "all" || test_name == "commit_at_boundary") test_commit_at_boundary();
    if (test_name == "all" || test_name == "interleave") test_interleave();
    if (test_name == "all" || test_name == "lf_tear") test_lf_tear();
    if (test_name == "all" || test_name == "saturation") test_saturation();
    if (test_name == "all" || test_name == "fine_pileup") test_fine_pileup();
    if (test_name == "all" || test_name == "spatial") test_spatial();
    if (test_name == "all" || test_name == "adapt") test_adapt();
    if (test_name == "all" || test_name == "format") test_format();
    if (test_name == "all" || test_name == "last_dump") test_last_dump();
    if (test_name == "all" || test_name == "dump_cut") test_dump_cut();
    if (test_name == "all" || test_name == "ecc_status") test_ecc_status();
    if (test_name == "all" || test_name == "ecc_counters") test_ecc_counters();
    if (test_name == "all" || test_name == "ecc_capture") test_ecc_capture();
    if (test_name == "all" || test_name == "ecc_inject") test_ecc_inject();
    if (test_name == "all" || test_name == "ecc_frames") test_ecc_frames();
    if (test_name == "all" || test_name == "random") test_random(4000);
    idle(20);

    $display(
        "coverage: accepted %0d refused %0d boundaries %0d done %0d beats %0d stalls %0d apb errors %0d id skips %0d",
        seen_commit_accepted, seen_commit_refused, seen_boundary, seen_frame_done, seen_beats,
        seen_beat_stalls, seen_errors_apb, seen_id_skips);
    for (int i = 1; i <= 15; i++)
    $display("coverage: reason %0d refused %0d times", i, seen_reason[i]);
    $display("coverage: boundaries with shifts OFF %0d, MANUAL %0d, AUTO %0d",
             seen_shift_source[0], seen_shift_source[1], seen_shift_source[2]);
    $display("coverage: nonzero reads of ADAPT_STATE %0d, of LF_SHIFT_SHOTS %0d", seen_state_reads,
             seen_shift_reads);
    $display(
        "coverage: %0d transfers sampled in setup, %0d in access after a reset, %0d commits with first gates",
        seen_setup_samples, seen_late_samples, seen_first_gates);
    $display(
        "coverage: %0d last-dump latches, %0d held, %0d cuts (%0d in the cycle of their W1C), %0d PACKED_ALIGN refusals, %0d packed beats",
        seen_ld_latches, seen_ld_held, seen_cuts, seen_cut_kept, seen_align_refusals,
        seen_packed_beats);
    $display("coverage: nonzero reads of LF_SHIFTS %0d, of the last-dump set %0d",
             seen_lf_shifts_reads, seen_ld_reads);
    $display(
        "coverage: ECC cycles with CE %0d, with UE %0d, %0d status events in their W1C cycle, %0d in a COUNTER_CLEAR cycle",
        seen_ecc_ce, seen_ecc_ue, seen_ecc_kept, seen_ecc_clear_counted);
    $display(
        "coverage: %0d captures (%0d in a clearing cycle), %0d held, %0d fires (%0d with an ECC_INJECT write), %0d LD UE masks",
        seen_captures, seen_capture_at_clear, seen_capture_held, seen_fires, seen_fire_with_write,
        seen_ld_mask_latches);
    $display("coverage: nonzero reads of LF_ECC %0d, of the UE masks %0d", seen_lf_ecc_reads,
             seen_ue_mask_reads);
    if (test_name == "all") begin
      check(seen_ecc_ce > 100 && seen_ecc_ue > 50 && seen_captures > 20 && seen_capture_held > 20
              && seen_fires > 10 && seen_ld_mask_latches > 3 && seen_lf_ecc_reads > 10
              && seen_ue_mask_reads > 10, "ECC events and registers exercised");
      check(seen_ld_latches > 20 && seen_ld_held > 20 && seen_cuts > 10 && seen_cut_kept > 0
              && seen_align_refusals > 3 && seen_packed_beats > 8, "packed dump events exercised");
      check(seen_lf_shifts_reads > 0 && seen_ld_reads > 0, "packed dump registers exercised");
      check(seen_late_samples > 0, "no access set up in reset");
      check(seen_first_gates > 0, "no accepted commit with gates in the trigger cycle");
      for (int i = 1; i <= 15; i++) check(seen_reason[i] > 0, $sformatf("reason %0d exercised", i));
      for (int i = 0; i < 3; i++) begin
        check(seen_shift_source[i] > 0, $sformatf("shift source %0d exercised", i));
      end
      check(seen_state_reads > 0 && seen_shift_reads > 0, "new read-only registers exercised");
      check(seen_boundary > 50 && seen_frame_done > 50 && seen_beats > 100 && seen_beat_stalls > 10,
            "traffic exercised");
    end
    finish_checks();
  end

endmodule
