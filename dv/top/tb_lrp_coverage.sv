module tb_lrp_coverage
  import lrp_pkg::*;
  import tb_lrp_top_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input longint                       cycle_i,
    input logic                         active_i,
    input logic                         psel_i,
    input logic                         penable_i,
    input logic                         pwrite_i,
    input logic   [   ApbAddrWidth-1:0] paddr_i,
    input logic   [   ApbDataWidth-1:0] pwdata_i,
    input logic   [                3:0] pstrb_i,
    input logic                         pready_i,
    input logic   [   ApbDataWidth-1:0] prdata_i,
    input logic                         pslverr_i,
    input logic                         laser_trig_i,
    input logic                         frame_sync_i,
    input logic   [    NumChannels-1:0] spad_gate_i,
    input logic   [       NumLanes-1:0] tdc_ev_valid_i,
    input logic   [       NumLanes-1:0][ChannelWidth-1:0] tdc_ev_channel_i,
    input logic                         m_axis_tvalid_i,
    input logic                         m_axis_tready_i,
    input logic   [StreamDataWidth-1:0] m_axis_tdata_i,
    input logic                         m_axis_tlast_i,
    input logic                         m_axi_awvalid_i,
    input logic                         m_axi_awready_i,
    input logic   [   AxiAddrWidth-1:0] m_axi_awaddr_i,
    input logic                         m_axi_wvalid_i,
    input logic                         m_axi_wready_i,
    input logic                         m_axi_bvalid_i,
    input logic                         m_axi_bready_i,
    input logic   [                1:0] m_axi_bresp_i
);

  // REGISTER OFFSETS
  localparam logic [ApbAddrWidth-1:0] StatusAddr = 12'h008;
  localparam logic [ApbAddrWidth-1:0] CommitAddr = 12'h010;
  localparam logic [ApbAddrWidth-1:0] CommitStatusAddr = 12'h014;
  localparam logic [ApbAddrWidth-1:0] ModeAddr = 12'h02C;
  localparam logic [ApbAddrWidth-1:0] ProfileAAddr = 12'h040;
  localparam logic [ApbAddrWidth-1:0] ProfileBAddr = 12'h080;
  localparam logic [ApbAddrWidth-1:0] HeldCyclesAddr = 12'h108;
  localparam logic [ApbAddrWidth-1:0] StrayMarkersAddr = 12'h110;
  localparam logic [ApbAddrWidth-1:0] LastShotsAddr = 12'h128;
  localparam logic [ApbAddrWidth-1:0] LastMissedAddr = 12'h138;
  localparam logic [ApbAddrWidth-1:0] AdaptStateAAddr = 12'h180;
  localparam logic [ApbAddrWidth-1:0] AdaptStateBAddr = 12'h1A0;
  localparam logic [ApbAddrWidth-1:0] HistBaseAddr = 12'h20C;
  localparam logic [ApbAddrWidth-1:0] PointsBaseAddr = 12'h210;
  localparam logic [ApbAddrWidth-1:0] DescSelAddr = 12'h214;
  localparam logic [ApbAddrWidth-1:0] DimStrideAddr = 12'h21C;
  localparam logic [ApbAddrWidth-1:0] DimSizeAddr = 12'h220;
  localparam logic [ApbAddrWidth-1:0] ModCtrlAddr = 12'h224;
  localparam logic [ApbAddrWidth-1:0] DescCountAddr = 12'h22C;
  localparam logic [ApbAddrWidth-1:0] DmaLoadAddr = 12'h230;
  localparam logic [ApbAddrWidth-1:0] IrqStatusAddr = 12'h018;
  localparam logic [ApbAddrWidth-1:0] CounterClearAddr = 12'h114;
  localparam logic [ApbAddrWidth-1:0] LastEccAddr = 12'h154;
  localparam logic [ApbAddrWidth-1:0] LastUeMaskLoAddr = 12'h158;
  localparam logic [ApbAddrWidth-1:0] LastUeMaskHiAddr = 12'h15C;
  localparam logic [ApbAddrWidth-1:0] DumpUeMaskLoAddr = 12'h2B0;
  localparam logic [ApbAddrWidth-1:0] DumpUeMaskHiAddr = 12'h2B4;
  localparam logic [ApbAddrWidth-1:0] EccStatusAddr = 12'h300;
  localparam logic [ApbAddrWidth-1:0] EccCeCountAddr = 12'h304;
  localparam logic [ApbAddrWidth-1:0] EccUeCountAddr = 12'h308;
  localparam logic [ApbAddrWidth-1:0] EccCaptureAddr = 12'h30C;
  localparam logic [ApbAddrWidth-1:0] EccInjectAddr = 12'h310;

  localparam int BinningWord = 0;
  localparam int ShotsWord = 1;
  localparam int PeriodWord = 2;
  localparam int ProfileWords = 3;
  localparam int PileupOffset = 'h24;
  localparam int AdaptOffset = 'h38;
  localparam int StateWords = 8;
  localparam int FinePileupBit = 16;
  localparam int FineFieldsLow = 16;  // FINE_PILEUP and FINE_DEAD_TIME
  localparam int LongStallCycles = 32;
  localparam int HistStream = 0;
  localparam int PointsStream = 1;
  localparam int MaxDims = 4;
  localparam logic [1:0] RespSlverr = 2'd2;
  localparam logic [1:0] RespDecerr = 2'd3;
  localparam int TrailerUeBit = 56;
  localparam int IrqEccCeBit = 11;
  localparam int IrqEccUeBit = 12;

  typedef enum int {
    KindCoarse,
    KindZoom,
    KindInterleaveA,
    KindInterleaveB
  } frame_kind_e;

  typedef enum int {
    CornerHeldFrame,
    CornerSaturatedBin,
    CornerSuppressedSlot,
    CornerRefusedLastSlot,
    CornerZeroShotFrame,
    CornerZoomFallback,
    CornerZoomReacquired,
    CornerSlverrMidDump,
    CornerDecerrMidDump,
    CornerHistSwap,
    CornerPointsSwap,
    CornerStrayMarker,
    CornerMissedMarker,
    CornerResetUnderTraffic,
    CornerStreamStall,
    CornerStreamLongStall,
    CornerFinePileupCommit,
    CornerFinePileupZoomFrame,
    CornerFineChangeAtBoundary,
    CornerAdaptUnselectedEvent,
    CornerAdaptApply,
    CornerAdaptRiseToMax
  } corner_e;

  typedef enum int {
    EccTrailerUe,
    EccFrameCe,
    EccFrameUe,
    EccLastMask,
    EccDumpMask,
    EccStatusCe,
    EccStatusUe,
    EccStatusInjectFired,
    EccStatusClear,
    EccCeCount,
    EccUeCount,
    EccCaptureValid,
    EccIrqCe,
    EccIrqUe,
    EccInjectSingle,
    EccInjectDouble,
    EccInjectAnyRow,
    EccInjectNoBit,
    EccInjectDisarm,
    EccCounterClear
  } ecc_point_e;

  typedef struct packed {
    logic [1:0]                         mode;
    logic [1:0][ProfileWords-1:0][31:0] profile;
    logic [1:0][31:0]                   pileup;
    logic [1:0][31:0]                   adapt;
  } config_t;

  typedef struct packed {
    logic [2:0]       num_dims;
    logic [2:0]       num_mods;
    logic [3:0][31:0] stride;
    logic [3:0][15:0] size;
    logic [3:0][31:0] mod_ctrl;
  } table_t;

  typedef struct packed {
    logic hist;
    int   index;
  } burst_t;

  // COVERGROUPS
  covergroup frame_kind_cg with function sample (int kind);
    kind_cp: coverpoint kind {
      bins coarse = {KindCoarse};
      bins zoom = {KindZoom};
      bins interleave_a = {KindInterleaveA};
      bins interleave_b = {KindInterleaveB};
    }
  endgroup

  covergroup commit_reason_cg with function sample (int reason);
    reason_cp: coverpoint reason {
      bins none = {0};
      bins gate_range = {1};
      bins bins_memory = {2};
      bins frame_short = {3};
      bins spad_late = {4};
      bins slot_short = {5};
      bins dead_time = {6};
      bins zero_shots = {7};
      bins kernel = {8};
      bins zoom_window = {9};
      bins field_range = {10};
      bins fine_dead_time = {11};
      bins spatial_weights = {12};
      bins spatial_adapt = {13};
      bins adapt_shots = {14};
      bins adapt_marks = {15};
    }
  endgroup

  covergroup commit_timing_cg with function sample (int offset);
    offset_cp: coverpoint offset {
      bins cycle_before_boundary = {-1}; bins boundary_cycle = {0}; bins cycle_after_boundary = {1};
    }
  endgroup

  covergroup modifier_cg with function sample (int dimension, int field, bit subtract);
    dimension_cp: coverpoint dimension {
      bins dim0 = {0}; bins dim1 = {1}; bins dim2 = {2}; bins dim3 = {3};
    }
    field_cp: coverpoint field {bins offset = {0}; bins stride = {1}; bins size = {2};}
    direction_cp: coverpoint subtract {bins add = {0}; bins subtract = {1};}
    kind_on_dimension: cross dimension_cp, field_cp;
  endgroup

  covergroup corner_cg with function sample (int corner);
    corner_cp: coverpoint corner {
      bins held_frame = {CornerHeldFrame};
      bins saturated_bin = {CornerSaturatedBin};
      bins suppressed_slot = {CornerSuppressedSlot};
      bins refused_last_slot = {CornerRefusedLastSlot};
      bins zero_shot_frame = {CornerZeroShotFrame};
      bins zoom_fallback = {CornerZoomFallback};
      bins zoom_reacquired = {CornerZoomReacquired};
      bins slverr_mid_dump = {CornerSlverrMidDump};
      bins decerr_mid_dump = {CornerDecerrMidDump};
      bins hist_swap_at_pass_start = {CornerHistSwap};
      bins points_swap_at_pass_start = {CornerPointsSwap};
      bins stray_marker = {CornerStrayMarker};
      bins missed_marker = {CornerMissedMarker};
      bins reset_under_traffic = {CornerResetUnderTraffic};
      bins stream_stall = {CornerStreamStall};
      bins stream_long_stall = {CornerStreamLongStall};
      bins fine_pileup_commit = {CornerFinePileupCommit};
      bins fine_pileup_zoom_frame = {CornerFinePileupZoomFrame};
      bins fine_change_at_boundary = {CornerFineChangeAtBoundary};
      bins adapt_unselected_event = {CornerAdaptUnselectedEvent};
      bins adapt_apply = {CornerAdaptApply};
      bins adapt_rise_to_max = {CornerAdaptRiseToMax};
    }
  endgroup

  covergroup ecc_cg with function sample (int point);
    point_cp: coverpoint point {
      bins trailer_ue = {EccTrailerUe};
      bins frame_ce = {EccFrameCe};
      bins frame_ue = {EccFrameUe};
      bins last_ue_mask = {EccLastMask};
      bins dump_ue_mask = {EccDumpMask};
      bins status_ce = {EccStatusCe};
      bins status_ue = {EccStatusUe};
      bins status_inject_fired = {EccStatusInjectFired};
      bins status_clear = {EccStatusClear};
      bins ce_count = {EccCeCount};
      bins ue_count = {EccUeCount};
      bins capture_valid = {EccCaptureValid};
      bins irq_ecc_ce = {EccIrqCe};
      bins irq_ecc_ue = {EccIrqUe};
      bins inject_single = {EccInjectSingle};
      bins inject_double = {EccInjectDouble};
      bins inject_any_row = {EccInjectAnyRow};
      bins inject_no_bit = {EccInjectNoBit};
      bins inject_disarm = {EccInjectDisarm};
      bins counter_clear = {EccCounterClear};
    }
  endgroup

  frame_kind_cg frame_kinds;
  commit_reason_cg commit_reasons;
  commit_timing_cg commit_timing;
  modifier_cg modifiers;
  corner_cg corners;
  ecc_cg ecc_points;

  // SHADOW AND COMMITTED CONFIGURATIONS
  config_t shadow;
  config_t pending;
  bit commit_pending;
  config_t committed_by_id[int];
  config_t accepted;  // last configuration that COMMIT_STATUS showed accepted

  // FRAMES SINCE RESET
  int frames_seen;
  int trailers_seen;
  longint frame_boundary[int];
  int frame_fired[int];
  longint frame_last_trigger[int];
  longint last_sync;
  longint last_commit;
  longint fine_change_commit;  // last commit that changed a fine pile-up field
  logic [1:0][31:0] commit_pileup;  // pile-up words at the last commit write
  bit in_reset;

  // ZOOM STATE PER CHANNEL
  bit record_seen[NumChannels];
  bit record_windowed[NumChannels];
  int zoom_state[NumChannels];  // 0 none, 1 windowed, 2 fell back

  // AUTO STATE READS SINCE THE LAST COMMIT
  logic [1:0][StateWords-1:0][31:0] state_word;
  logic [1:0][StateWords-1:0] state_known;
  logic [NumChannels-1:0] shot_gates;  // gates seen since the last trigger

  // DMA
  logic [AxiAddrWidth-1:0] hist_base;
  logic [AxiAddrWidth-1:0] points_base;
  bit desc_stream;
  int desc_index;
  table_t staging[2];
  table_t loaded[2];
  bit swap_armed[2];  // accepted load, no pass start since
  bit pass_open[2];
  bit pass_seen[2];
  int hist_bursts;
  burst_t bursts[$];
  int stall_cycles;

  // SLOT TIMES
  logic [LfsrWidth-1:0] lfsr;
  bit lfsr_known;

  function automatic void clear_run();
    frames_seen   = 0;
    trailers_seen = 0;
    frame_boundary.delete();
    frame_fired.delete();
    frame_last_trigger.delete();
    committed_by_id.delete();
    shadow             = '0;
    pending            = '0;
    accepted           = '0;
    state_word         = '0;
    state_known        = '0;
    shot_gates         = '0;
    commit_pending     = 1'b0;
    last_sync          = -10;
    last_commit        = -10;
    fine_change_commit = -10;
    commit_pileup      = '0;
    hist_base          = '0;
    points_base        = '0;
    desc_stream        = 1'b0;
    desc_index         = 0;
    hist_bursts        = 0;
    stall_cycles       = 0;
    lfsr               = LfsrSeed;
    lfsr_known         = 1'b1;
    bursts.delete();
    foreach (staging[s]) begin
      staging[s]    = '0;
      loaded[s]     = '0;
      swap_armed[s] = 1'b0;
      pass_open[s]  = 1'b0;
      pass_seen[s]  = 1'b0;
    end
    foreach (zoom_state[c]) begin
      zoom_state[c]      = 0;
      record_seen[c]     = 1'b0;
      record_windowed[c] = 1'b0;
    end
  endfunction

  // DESCRIPTOR LOAD REFUSAL
  function automatic bit load_accepted(int stream, table_t entry);
    if (entry.num_dims < 1 || entry.num_dims > MaxDims || entry.num_mods > MaxDims) return 1'b0;
    if (stream == HistStream) begin
      if (entry.stride[0] != 32'd1) return 1'b0;
      if (entry.size[0] != 16'd0 && entry.size[0] < 16'd8) return 1'b0;
    end
    for (int m = 0; m < int'(entry.num_mods); m++) begin
      if (int'(entry.mod_ctrl[m][1:0]) >= int'(entry.num_dims)) return 1'b0;
      if (stream == HistStream && entry.mod_ctrl[m][1:0] == 2'd0) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void sample_table(table_t entry);
    for (int m = 0; m < int'(entry.num_mods); m++) begin
      modifiers.sample(int'(entry.mod_ctrl[m][1:0]), int'(entry.mod_ctrl[m][5:4]),
                       entry.mod_ctrl[m][8]);
    end
  endfunction

  // APB WRITES
  function automatic void on_write(logic [ApbAddrWidth-1:0] addr, logic [31:0] data);
    int index;
    if (addr == ModeAddr) shadow.mode = data[1:0];
    for (int p = 0; p < 2; p++) begin
      index = int'(addr) - int'((p == 0) ? ProfileAAddr : ProfileBAddr);
      if (index >= 0 && index < 4 * ProfileWords && index % 4 == 0)
        shadow.profile[p][index/4] = data;
      if (index == PileupOffset) shadow.pileup[p] = data;
      if (index == AdaptOffset) shadow.adapt[p] = data;
    end
    if (addr == CommitAddr && data[0]) begin
      state_known    = '0;
      pending        = shadow;
      commit_pending = 1'b1;
      last_commit    = cycle_i;
      if (last_sync == cycle_i) commit_timing.sample(0);
      else if (last_sync == cycle_i - 1) commit_timing.sample(1);

      // A commit that changes FINE_PILEUP or FINE_DEAD_TIME next to a boundary
      if (shadow.pileup[0][31:FineFieldsLow] != commit_pileup[0][31:FineFieldsLow] ||
          shadow.pileup[1][31:FineFieldsLow] != commit_pileup[1][31:FineFieldsLow]) begin
        fine_change_commit = cycle_i;
        if (last_sync == cycle_i || last_sync == cycle_i - 1)
          corners.sample(CornerFineChangeAtBoundary);
      end
      commit_pileup = shadow.pileup;
    end

    case (addr)
      HistBaseAddr:   hist_base = {data[AxiAddrWidth-1:4], 4'h0};
      PointsBaseAddr: points_base = {data[AxiAddrWidth-1:4], 4'h0};
      DescSelAddr: begin
        desc_stream = data[0];
        desc_index  = int'(data[2:1]);
      end
      DimStrideAddr:  staging[desc_stream].stride[desc_index] = data;
      DimSizeAddr:    staging[desc_stream].size[desc_index] = data[15:0];
      ModCtrlAddr:    staging[desc_stream].mod_ctrl[desc_index] = data;
      DescCountAddr: begin
        staging[desc_stream].num_dims = data[2:0];
        staging[desc_stream].num_mods = data[6:4];
      end
      DmaLoadAddr: begin
        if (load_accepted(int'(data[0]), staging[data[0]])) begin
          loaded[data[0]]     = staging[data[0]];
          swap_armed[data[0]] = 1'b1;
        end
      end
      EccStatusAddr:    if (data[2:0] != '0) ecc_points.sample(EccStatusClear);
      CounterClearAddr: if (data[0]) ecc_points.sample(EccCounterClear);
      EccInjectAddr:    on_inject_write(data);
      default:          ;
    endcase
  endfunction

  // ECC_INJECT: 6:0 BIT_A, 14:8 BIT_B, 15 DOUBLE, 30 ANY_ROW, 31 ARM
  function automatic void on_inject_write(logic [31:0] data);
    if (!data[31]) begin
      ecc_points.sample(EccInjectDisarm);
      return;
    end
    if (data[15] && data[14:8] != data[6:0]) ecc_points.sample(EccInjectDouble);
    else ecc_points.sample(EccInjectSingle);
    if (data[30]) ecc_points.sample(EccInjectAnyRow);
    if (int'(data[6:0]) >= EccWordWidth && (!data[15] || int'(data[14:8]) >= EccWordWidth))
      ecc_points.sample(EccInjectNoBit);
  endfunction

  // APB READS
  function automatic void on_read(logic [ApbAddrWidth-1:0] addr, logic [31:0] data);
    case (addr)
      CommitStatusAddr: begin
        if (commit_pending) begin
          commit_reasons.sample(int'(data[3:0]));
          if (!data[4]) committed_by_id[int'(data[15:8])] = pending;
          if (!data[4]) accepted = pending;
          if (!data[4] && (pending.pileup[0][FinePileupBit] ||
                           (pending.mode == 2'd2 && pending.pileup[1][FinePileupBit])))
            corners.sample(CornerFinePileupCommit);
          commit_pending = 1'b0;
        end
      end
      StatusAddr:       if (data[2]) corners.sample(CornerHeldFrame);
      HeldCyclesAddr:   if (data != 0) corners.sample(CornerHeldFrame);
      LastShotsAddr:    if (data[31:16] != 0) corners.sample(CornerSuppressedSlot);
      StrayMarkersAddr: if (data != 0) corners.sample(CornerStrayMarker);
      LastMissedAddr:   if (data != 0) corners.sample(CornerMissedMarker);
      IrqStatusAddr: begin
        if (data[IrqEccCeBit]) ecc_points.sample(EccIrqCe);
        if (data[IrqEccUeBit]) ecc_points.sample(EccIrqUe);
      end
      LastEccAddr: begin
        if (data[15:0] != 0) ecc_points.sample(EccFrameCe);
        if (data[31:16] != 0) ecc_points.sample(EccFrameUe);
      end
      LastUeMaskLoAddr, LastUeMaskHiAddr: if (data != 0) ecc_points.sample(EccLastMask);
      DumpUeMaskLoAddr, DumpUeMaskHiAddr: if (data != 0) ecc_points.sample(EccDumpMask);
      EccStatusAddr: begin
        if (data[0]) ecc_points.sample(EccStatusCe);
        if (data[1]) ecc_points.sample(EccStatusUe);
        if (data[2]) ecc_points.sample(EccStatusInjectFired);
      end
      EccCeCountAddr: if (data != 0) ecc_points.sample(EccCeCount);
      EccUeCountAddr: if (data != 0) ecc_points.sample(EccUeCount);
      EccCaptureAddr: if (data[31]) ecc_points.sample(EccCaptureValid);
      default: begin
        if (addr >= AdaptStateAAddr && addr <= AdaptStateBAddr + ApbAddrWidth'(4 * StateWords - 4))
          on_state_read(addr, data);
      end
    endcase
  endfunction

  // AUTO STATE
  // A word that changes between two reads with no commit between them was changed by an apply,
  // because a seeding follows only a new configuration ID.
  function automatic void on_state_read(logic [ApbAddrWidth-1:0] addr, logic [31:0] data);
    int          profile;
    int          word;
    logic [2:0]  shift_max;
    logic [2:0]  old_shift;
    logic [2:0]  new_shift;
    profile   = int'(addr >= AdaptStateBAddr);
    word      = int'(addr[4:2]);  // both tables start on 32-byte boundaries
    shift_max = accepted.adapt[profile][6:4];
    if (state_known[profile][word] && state_word[profile][word] != data) begin
      corners.sample(CornerAdaptApply);
      for (int k = 0; k < 8; k++) begin
        old_shift = state_word[profile][word][4*k+:3];
        new_shift = data[4*k+:3];
        if (new_shift > old_shift && new_shift == shift_max) corners.sample(CornerAdaptRiseToMax);
      end
    end
    state_word[profile][word]  = data;
    state_known[profile][word] = 1'b1;
  endfunction

  // SLOT SCHEDULE
  // The dither LFSR advances once per slot of every frame since reset, so frames are followed
  // in order from the first one, and an unknown profile stops the schedule for the run.
  function automatic longint last_slot_time(logic [31:0] period_word, int shots, longint boundary);
    longint slot;
    longint last;
    int     amplitude;
    int     dither;
    amplitude = int'(period_word[23:16]);
    slot = boundary;
    last = boundary;
    for (int n = 0; n < shots; n++) begin
      lfsr   = (lfsr >> 1) ^ (lfsr[0] ? LfsrTaps : '0);
      dither = 0;
      if (period_word[31])
        dither = int'((longint'(lfsr) * longint'(2 * amplitude + 1)) >>> 16) - amplitude;
      last = slot;
      slot = slot + longint'(period_word[15:0]) + longint'(dither);
    end
    return last;
  endfunction

  // FRAME END
  function automatic void on_trailer(logic [StreamDataWidth-1:0] trailer);
    int      number;
    int      profile;
    config_t frame_config;
    int      shots;
    int      fired;
    longint  last_slot;
    bit      zoom;

    number  = int'(trailer[31:0]);
    profile = int'(trailer[52]);
    trailers_seen++;
    if (trailer[50]) corners.sample(CornerSaturatedBin);
    if (trailer[TrailerUeBit]) ecc_points.sample(EccTrailerUe);
    if (trailer[51]) corners.sample(CornerMissedMarker);
    if (trailer[53]) begin
      pass_open[HistStream] = 1'b0;
      hist_bursts = 0;
    end
    pass_open[PointsStream] = 1'b0;

    zoom = 1'b0;
    if (committed_by_id.exists(int'(trailer[39:32]))) begin
      frame_config = committed_by_id[int'(trailer[39:32])];
      case (frame_config.mode)
        2'd0:    frame_kinds.sample(KindCoarse);
        2'd1:    frame_kinds.sample(KindZoom);
        2'd2:    frame_kinds.sample(profile ? KindInterleaveB : KindInterleaveA);
        default: ;
      endcase
      zoom = frame_config.mode == 2'd1 ||
          (frame_config.mode == 2'd2 && frame_config.profile[profile][BinningWord][8]);
      if (zoom && frame_config.pileup[profile][FinePileupBit])
        corners.sample(CornerFinePileupZoomFrame);

      // Slots of the frame, from its profile and the triggers seen
      shots = int'(frame_config.profile[profile][ShotsWord][15:0]);
      if (frame_fired.exists(number)) begin
        fired = frame_fired[number];
        if (fired < shots) corners.sample(CornerSuppressedSlot);
        if (fired == 0 && shots > 0) corners.sample(CornerZeroShotFrame);
        last_slot = last_slot_time(frame_config.profile[profile][PeriodWord], shots,
                                   frame_boundary[number]);
        if (lfsr_known && fired > 0 && fired < shots && frame_last_trigger[number] != last_slot)
          corners.sample(CornerRefusedLastSlot);
        if (lfsr_known && fired == shots && frame_last_trigger[number] != last_slot) begin
          $display("tb_lrp_coverage: last trigger of frame %0d at %0d, slot schedule says %0d",
                   number, frame_last_trigger[number], last_slot);
          lfsr_known = 1'b0;
        end
      end else begin
        lfsr_known = 1'b0;
      end
    end else begin
      lfsr_known = 1'b0;
    end

    // Channels that left or regained their windows between zoom frames
    foreach (record_seen[c]) begin
      if (zoom && record_seen[c]) begin
        if (record_windowed[c]) begin
          if (zoom_state[c] == 2) corners.sample(CornerZoomReacquired);
          zoom_state[c] = 1;
        end else if (zoom_state[c] == 1) begin
          corners.sample(CornerZoomFallback);
          zoom_state[c] = 2;
        end
      end
      record_seen[c]     = 1'b0;
      record_windowed[c] = 1'b0;
    end
  endfunction

  // AXI BURSTS
  function automatic void on_address(logic [AxiAddrWidth-1:0] addr);
    bit hist;
    int stream;
    hist   = (hist_base > points_base) ? addr >= hist_base : addr < points_base;
    stream = hist ? HistStream : PointsStream;
    // A table that replaces one already used by a pass counts as a swap
    if (!pass_open[stream]) begin
      if (swap_armed[stream]) begin
        swap_armed[stream] = 1'b0;
        sample_table(loaded[stream]);
        if (pass_seen[stream]) corners.sample(hist ? CornerHistSwap : CornerPointsSwap);
      end
      pass_open[stream] = 1'b1;
      pass_seen[stream] = 1'b1;
    end
    bursts.push_back('{hist: hist, index: hist ? hist_bursts : 0});
    if (hist) hist_bursts++;
  endfunction

  function automatic void on_response(logic [1:0] resp);
    burst_t burst;
    if (bursts.size() == 0) return;
    burst = bursts.pop_front();
    if (burst.hist && burst.index > 0) begin
      if (resp == RespSlverr) corners.sample(CornerSlverrMidDump);
      if (resp == RespDecerr) corners.sample(CornerDecerrMidDump);
    end
  endfunction

  // SAMPLING
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      if (!in_reset && frames_seen > trailers_seen) corners.sample(CornerResetUnderTraffic);
      in_reset = 1'b1;
      clear_run();
    end else if (active_i) begin
      in_reset = 1'b0;
      if (frame_sync_i) begin
        frame_boundary[frames_seen] = cycle_i;
        frame_fired[frames_seen]    = 0;
        frames_seen++;
        last_sync = cycle_i;
        if (last_commit == cycle_i - 1) commit_timing.sample(-1);
        if (fine_change_commit == cycle_i - 1) corners.sample(CornerFineChangeAtBoundary);
      end
      // An event for a channel whose gate stayed closed while another channel's opened
      shot_gates = laser_trig_i ? spad_gate_i : (shot_gates | spad_gate_i);
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (tdc_ev_valid_i[lane] && shot_gates != '0 && !shot_gates[tdc_ev_channel_i[lane]])
          corners.sample(CornerAdaptUnselectedEvent);
      end

      if (laser_trig_i && frames_seen > 0) begin
        frame_fired[frames_seen-1]++;
        frame_last_trigger[frames_seen-1] = cycle_i;
      end

      if (psel_i && penable_i && pready_i && !pslverr_i) begin
        if (pwrite_i && pstrb_i == 4'hF) on_write(paddr_i, pwdata_i);
        else if (!pwrite_i) on_read(paddr_i, prdata_i);
      end

      if (m_axis_tvalid_i && !m_axis_tready_i) begin
        stall_cycles++;
        if (stall_cycles == 1) corners.sample(CornerStreamStall);
        if (stall_cycles == LongStallCycles) corners.sample(CornerStreamLongStall);
      end else begin
        stall_cycles = 0;
      end
      if (m_axis_tvalid_i && m_axis_tready_i) begin
        if (m_axis_tlast_i) begin
          on_trailer(m_axis_tdata_i);
        end else begin
          record_seen[m_axis_tdata_i[49:44]] = 1'b1;
          if (m_axis_tdata_i[62]) record_windowed[m_axis_tdata_i[49:44]] = 1'b1;
        end
      end

      if (m_axi_awvalid_i && m_axi_awready_i) on_address(m_axi_awaddr_i);
      if (m_axi_bvalid_i && m_axi_bready_i) on_response(m_axi_bresp_i);
    end
  end

  initial begin
    frame_kinds    = new();
    commit_reasons = new();
    commit_timing  = new();
    modifiers      = new();
    corners        = new();
    ecc_points     = new();
    in_reset       = 1'b0;
    clear_run();
  end

endmodule
