// Register map and field packing of the APB register file.
package lrp_regs_pkg;
  import lrp_pkg::*;

  // WORDS
  localparam int unsigned WordAddrWidth = ApbAddrWidth - 2;
  localparam int unsigned CounterWidth = 32;
  localparam int unsigned PointCountWidth = 9;
  localparam int unsigned CommitCountWidth = $clog2(CommitCycles + 1);
  localparam int unsigned ProfileIndexWidth = 4;
  localparam int unsigned ProfileWords = 16;
  localparam int unsigned NumProfiles = 2;

  typedef logic [WordAddrWidth-1:0] word_addr_t;
  typedef logic [ApbDataWidth-1:0] word_t;
  typedef logic [CounterWidth-1:0] counter_t;
  typedef logic [ProfileIndexWidth-1:0] profile_index_t;
  typedef logic [WordAddrWidth-ProfileIndexWidth-1:0] block_t;

  // ID word: "LRP" in 31:8, version 1.5 in 7:4 (major) and 3:0 (minor)
  localparam word_t BlockId = 32'h4C52_5015;

  // INTERRUPTS
  // DUMP_CUT and the two ECC interrupts follow the ten interrupts of the package's irq_e
  localparam int unsigned IrqDumpCut = NumIrqs;
  localparam int unsigned IrqEccCe = NumIrqs + 1;
  localparam int unsigned IrqEccUe = NumIrqs + 2;
  localparam int unsigned NumIrqBits = NumIrqs + 3;

  // ADDRESS MAP
  localparam word_addr_t RegId = 10'h000;
  localparam word_addr_t RegCtrl = 10'h001;
  localparam word_addr_t RegStatus = 10'h002;
  localparam word_addr_t RegActiveId = 10'h003;
  localparam word_addr_t RegCommit = 10'h004;
  localparam word_addr_t RegCommitStatus = 10'h005;
  localparam word_addr_t RegIrqStatus = 10'h006;
  localparam word_addr_t RegIrqEnable = 10'h007;
  localparam word_addr_t RegSafetyCap = 10'h008;
  localparam word_addr_t RegCalAddr = 10'h009;
  localparam word_addr_t RegCalData = 10'h00A;
  localparam word_addr_t RegMode = 10'h00B;
  localparam word_addr_t RegKernelMeta = 10'h00C;  // four words
  localparam word_addr_t RegProfileA = 10'h010;  // sixteen-word blocks
  localparam word_addr_t RegProfileB = 10'h020;
  localparam word_addr_t RegRunProfile = 10'h030;
  localparam word_addr_t RegFramesStarted = 10'h040;
  localparam word_addr_t RegFramesDone = 10'h041;
  localparam word_addr_t RegHeldCycles = 10'h042;
  localparam word_addr_t RegUnattributed = 10'h043;
  localparam word_addr_t RegStrayMarkers = 10'h044;
  localparam word_addr_t RegCounterClear = 10'h045;
  localparam word_addr_t RegLfNumber = 10'h048;
  localparam word_addr_t RegLfInfo = 10'h049;
  localparam word_addr_t RegLfShots = 10'h04A;
  localparam word_addr_t RegLfAccepted = 10'h04B;
  localparam word_addr_t RegLfGated = 10'h04C;
  localparam word_addr_t RegLfOutOfWindow = 10'h04D;
  localparam word_addr_t RegLfMissed = 10'h04E;
  localparam word_addr_t RegLfDropped = 10'h04F;
  localparam word_addr_t RegLfSatLost = 10'h050;
  localparam word_addr_t RegLfShiftShots = 10'h051;  // four words, two counts each
  localparam word_addr_t RegLfEcc = 10'h055;
  localparam word_addr_t RegLfUeMaskLo = 10'h056;
  localparam word_addr_t RegLfUeMaskHi = 10'h057;
  localparam word_addr_t RegLfShifts = 10'h058;  // eight words, a nibble per channel
  localparam word_addr_t RegAdaptStateA = 10'h060;  // eight words per profile
  localparam word_addr_t RegAdaptStateB = 10'h068;
  localparam int unsigned LfShiftShotsWords = NumShifts / 2;
  localparam int unsigned ChannelsPerStateWord = 8;
  localparam int unsigned StateWords = NumChannels / ChannelsPerStateWord;
  localparam int unsigned StateFieldWidth = 4;  // one nibble per channel, shift in bits 2:0
  localparam word_addr_t RegDmaCtrl = 10'h080;
  localparam word_addr_t RegDmaStatus = 10'h081;
  localparam word_addr_t RegDmaErrAddr = 10'h082;
  localparam word_addr_t RegDmaHistBase = 10'h083;
  localparam word_addr_t RegDmaPointsBase = 10'h084;
  localparam word_addr_t RegDescSel = 10'h085;
  localparam word_addr_t RegDimOffset = 10'h086;
  localparam word_addr_t RegDimStride = 10'h087;
  localparam word_addr_t RegDimSize = 10'h088;
  localparam word_addr_t RegModCtrl = 10'h089;
  localparam word_addr_t RegModDisp = 10'h08A;
  localparam word_addr_t RegDescCount = 10'h08B;
  localparam word_addr_t RegDmaLoad = 10'h08C;
  localparam word_addr_t RegAgeLowerHist = 10'h08D;
  localparam word_addr_t RegAgeHigherHist = 10'h08E;
  localparam word_addr_t RegAgeLowerPoints = 10'h08F;
  localparam word_addr_t RegAgeHigherPoints = 10'h090;
  localparam word_addr_t RegLdNumber = 10'h0A0;
  localparam word_addr_t RegLdInfo = 10'h0A1;
  localparam word_addr_t RegLdLength = 10'h0A2;
  localparam word_addr_t RegLdShifts = 10'h0A4;  // eight words, a nibble per channel
  localparam word_addr_t RegLdUeMaskLo = 10'h0AC;
  localparam word_addr_t RegLdUeMaskHi = 10'h0AD;
  localparam word_addr_t RegEccStatus = 10'h0C0;
  localparam word_addr_t RegEccCeCount = 10'h0C1;
  localparam word_addr_t RegEccUeCount = 10'h0C2;
  localparam word_addr_t RegEccUeCapture = 10'h0C3;
  localparam word_addr_t RegEccInject = 10'h0C4;

  // DMA FIELDS
  localparam int unsigned DescFormatBit = 8;  // DESC_COUNT.FORMAT
  localparam int unsigned DumpCutBit = 17;  // DMA_STATUS.DUMP_CUT

  // ECC FIELDS
  localparam int unsigned EccStatusCe = 0;
  localparam int unsigned EccStatusUe = 1;
  localparam int unsigned EccStatusInjectFired = 2;
  localparam int unsigned EccStatusWidth = 3;
  localparam int unsigned CaptureValidBit = 31;
  localparam int unsigned InjectArmBit = 31;

  typedef logic [EccFrameCountWidth-1:0] ecc_frame_count_t;
  typedef logic [EccStepWidth-1:0] ecc_step_t;

  // PROFILE BLOCK WORDS
  localparam profile_index_t ProfileBinning = 4'd0;
  localparam profile_index_t ProfileShots = 4'd1;
  localparam profile_index_t ProfilePeriod = 4'd2;
  localparam profile_index_t ProfileChmaskLo = 4'd3;
  localparam profile_index_t ProfileChmaskHi = 4'd4;
  localparam profile_index_t ProfileSpad = 4'd5;
  localparam profile_index_t ProfileGate = 4'd6;
  localparam profile_index_t ProfileRange = 4'd7;
  localparam profile_index_t ProfileAmbient = 4'd8;
  localparam profile_index_t ProfilePileup = 4'd9;
  localparam profile_index_t ProfileDetect = 4'd10;
  localparam profile_index_t ProfileDump = 4'd11;
  localparam profile_index_t ProfileSpatial = 4'd12;
  localparam profile_index_t ProfileWeights = 4'd13;
  localparam profile_index_t ProfileAdapt = 4'd14;
  localparam profile_index_t ProfileMarks = 4'd15;

  typedef struct packed {
    logic exists;
    logic readable;
    logic writable;
  } reg_access_t;

  // Per-buffer counters of the frame in flight
  typedef struct packed {
    shift_counts_t    fired;            // fired slots per shift, LF_SHOTS.FIRED is fired[0]
    shot_count_t      suppressed;
    counter_t         accepted;
    counter_t         gated;
    counter_t         out_of_window;
    counter_t         missed;
    counter_t         dropped;
    counter_t         saturation_lost;
    ecc_frame_count_t ecc_ce;
    ecc_frame_count_t ecc_ue;
  } frame_counters_t;

  // Latched set of the last completed frame
  typedef struct packed {
    frame_number_t              number;
    cfg_id_t                    cfg_id;
    logic                       profile_b;
    buffer_t                    buffer;
    logic                       dump;
    logic [PointCountWidth-1:0] point_count;
    frame_counters_t            counters;
    shift_table_t               shifts;
    channel_mask_t              ue_mask;
  } last_frame_t;

  // Latched set of the last completed dump frame
  typedef struct packed {
    logic                       valid;      // a dump frame has completed since reset
    frame_number_t              number;
    cfg_id_t                    cfg_id;
    dump_format_e               format;
    logic                       cut;
    logic                       dma_error;
    logic [DumpLengthWidth-1:0] length;
    shift_table_t               shifts;
    channel_mask_t              ue_mask;
  } last_dump_t;

  localparam block_t BlockProfileA = block_t'(RegProfileA >> ProfileIndexWidth);
  localparam block_t BlockProfileB = block_t'(RegProfileB >> ProfileIndexWidth);
  localparam block_t BlockRunProfile = block_t'(RegRunProfile >> ProfileIndexWidth);

  // The index compare is one bit wider, because a full block of 16 words does not fit the index
  function automatic logic in_block(word_addr_t word, block_t block);
    return word[WordAddrWidth-1:ProfileIndexWidth] == block
        && {1'b0, word[ProfileIndexWidth-1:0]} < (ProfileIndexWidth + 1)'(ProfileWords);
  endfunction

  function automatic logic in_range(word_addr_t word, word_addr_t first, word_addr_t count);
    return word >= first && word < first + count;
  endfunction

  function automatic reg_access_t access_of(word_addr_t word);
    reg_access_t access;
    logic read_only_range;
    read_only_range = in_range(word, RegLfShiftShots, word_addr_t'(LfShiftShotsWords)) ||
        in_range(word, RegLfShifts, word_addr_t'(StateWords)) ||
        in_range(word, RegAdaptStateA, word_addr_t'(StateWords)) ||
        in_range(word, RegAdaptStateB, word_addr_t'(StateWords)) ||
        in_range(word, RegLdShifts, word_addr_t'(StateWords));
    if (in_block(word, BlockProfileA) || in_block(word, BlockProfileB)) begin
      access = '{exists: 1'b1, readable: 1'b1, writable: 1'b1};
    end else if (in_block(word, BlockRunProfile) || read_only_range) begin
      access = '{exists: 1'b1, readable: 1'b1, writable: 1'b0};
    end else begin
      unique case (word)
        RegCtrl, RegIrqStatus, RegIrqEnable, RegSafetyCap, RegCalAddr, RegCalData, RegMode,
        RegKernelMeta, RegKernelMeta + 10'd1, RegKernelMeta + 10'd2, RegKernelMeta + 10'd3,
        RegDmaCtrl, RegDmaStatus, RegDmaHistBase, RegDmaPointsBase, RegDescSel, RegDimOffset,
        RegDimStride, RegDimSize, RegModCtrl, RegModDisp, RegDescCount: begin
          access = '{exists: 1'b1, readable: 1'b1, writable: 1'b1};
        end
        RegId, RegStatus, RegActiveId, RegCommitStatus, RegFramesStarted, RegFramesDone,
        RegHeldCycles, RegUnattributed, RegStrayMarkers, RegLfNumber, RegLfInfo, RegLfShots,
        RegLfAccepted, RegLfGated, RegLfOutOfWindow, RegLfMissed, RegLfDropped, RegLfSatLost,
        RegDmaErrAddr, RegAgeLowerHist, RegAgeHigherHist, RegAgeLowerPoints,
        RegAgeHigherPoints, RegLdNumber, RegLdInfo, RegLdLength: begin
          access = '{exists: 1'b1, readable: 1'b1, writable: 1'b0};
        end
        RegEccStatus, RegEccInject: begin
          access = '{exists: 1'b1, readable: 1'b1, writable: 1'b1};
        end
        RegLfEcc, RegLfUeMaskLo, RegLfUeMaskHi, RegLdUeMaskLo, RegLdUeMaskHi, RegEccCeCount,
        RegEccUeCount, RegEccUeCapture: begin
          access = '{exists: 1'b1, readable: 1'b1, writable: 1'b0};
        end
        RegCommit, RegCounterClear, RegDmaLoad: begin
          access = '{exists: 1'b1, readable: 1'b0, writable: 1'b1};
        end
        default: begin
          access = '{exists: 1'b0, readable: 1'b0, writable: 1'b0};
        end
      endcase
    end
    return access;
  endfunction

  // PROFILE PACKING
  function automatic word_t profile_word(profile_t profile, profile_index_t index);
    word_t word;
    word = '0;
    unique case (index)
      ProfileBinning: begin
        word[2:0]   = profile.bin_shift;
        word[5:4]   = profile.zoom_shift;
        word[8]     = profile.binning;
        word[9]     = profile.window_source;
        word[15:12] = profile.miss_limit;
      end
      ProfileShots:    word[15:0] = profile.shots;
      ProfilePeriod: begin
        word[15:0]  = profile.period_cyc;
        word[23:16] = profile.dither_amplitude;
        word[31]    = profile.dither_enable;
      end
      ProfileChmaskLo: word = profile.channel_mask[31:0];
      ProfileChmaskHi: word = profile.channel_mask[63:32];
      ProfileSpad: begin
        word[11:0]  = profile.spad_on_cyc;
        word[27:16] = profile.spad_off_cyc;
      end
      ProfileGate: begin
        word[13:0]  = profile.gate_start;
        word[30:16] = profile.gate_end;
      end
      ProfileRange: begin
        word[14:0]  = profile.range_end;
        word[27:16] = profile.tdc_bound_cyc;
      end
      ProfileAmbient: begin
        word[9:0]   = profile.ambient_start;
        word[26:16] = profile.ambient_length;
      end
      ProfilePileup: begin
        word[0]     = profile.pileup_enable;
        word[15:8]  = profile.dead_time;
        word[16]    = profile.fine_pileup;
        word[31:24] = profile.fine_dead_time;
      end
      ProfileDetect: begin
        word[1:0]   = profile.kernel_index;
        word[15:8]  = profile.threshold_k;
        word[18:16] = profile.nms_radius;
        word[20]    = profile.interp;
      end
      ProfileDump:     word[7:0] = profile.dump_interval;
      ProfileSpatial: begin
        word[0]    = profile.spatial;
        word[15:8] = profile.spatial_gate;
      end
      ProfileWeights: begin
        word[7:0]   = profile.weight_centre;
        word[15:8]  = profile.weight_edge;
        word[23:16] = profile.weight_corner;
      end
      ProfileAdapt: begin
        word[1:0]  = profile.adapt;
        word[6:4]  = profile.shift_max;
        word[15:8] = profile.conf_high;
      end
      ProfileMarks: begin
        word[15:0]  = profile.int_low;
        word[31:16] = profile.int_high;
      end
    endcase
    return word;
  endfunction

  function automatic profile_t profile_write(profile_t profile, profile_index_t index, word_t data);
    profile_t result;
    result = profile;
    unique case (index)
      ProfileBinning: begin
        result.bin_shift     = data[2:0];
        result.zoom_shift    = data[5:4];
        result.binning       = binning_e'(data[8]);
        result.window_source = window_source_e'(data[9]);
        result.miss_limit    = data[15:12];
      end
      ProfileShots:    result.shots = data[15:0];
      ProfilePeriod: begin
        result.period_cyc       = data[15:0];
        result.dither_amplitude = data[23:16];
        result.dither_enable    = data[31];
      end
      ProfileChmaskLo: result.channel_mask[31:0] = data;
      ProfileChmaskHi: result.channel_mask[63:32] = data;
      ProfileSpad: begin
        result.spad_on_cyc  = data[11:0];
        result.spad_off_cyc = data[27:16];
      end
      ProfileGate: begin
        result.gate_start = data[13:0];
        result.gate_end   = data[30:16];
      end
      ProfileRange: begin
        result.range_end     = data[14:0];
        result.tdc_bound_cyc = data[27:16];
      end
      ProfileAmbient: begin
        result.ambient_start  = data[9:0];
        result.ambient_length = data[26:16];
      end
      ProfilePileup: begin
        result.pileup_enable  = data[0];
        result.dead_time      = data[15:8];
        result.fine_pileup    = data[16];
        result.fine_dead_time = data[31:24];
      end
      ProfileDetect: begin
        result.kernel_index = data[1:0];
        result.threshold_k  = data[15:8];
        result.nms_radius   = data[18:16];
        result.interp       = interp_e'(data[20]);
      end
      ProfileDump:     result.dump_interval = data[7:0];
      ProfileSpatial: begin
        result.spatial      = data[0];
        result.spatial_gate = data[15:8];
      end
      ProfileWeights: begin
        result.weight_centre = data[7:0];
        result.weight_edge   = data[15:8];
        result.weight_corner = data[23:16];
      end
      // ADAPT 3 is stored and read back, and validation refuses it
      ProfileAdapt: begin
        result.adapt     = adapt_e'(data[1:0]);
        result.shift_max = data[6:4];
        result.conf_high = data[15:8];
      end
      ProfileMarks: begin
        result.int_low  = data[15:0];
        result.int_high = data[31:16];
      end
    endcase
    return result;
  endfunction

  // One word of a shift table, channel 8j + k in bits 4k+2:4k
  function automatic word_t state_word(shift_table_t shifts, int unsigned index);
    word_t word;
    word = '0;
    for (int k = 0; k < ChannelsPerStateWord; k++) begin
      word[StateFieldWidth*k+:ShiftWidth] = shifts[ChannelsPerStateWord*index+k];
    end
    return word;
  endfunction

  // ECC WORDS
  function automatic word_t capture_word(ecc_capture_t capture);
    word_t word;
    word = '0;
    word[0] = capture.buffer;
    word[4:1] = capture.bank;
    word[14:5] = capture.row;
    word[23:16] = capture.syndrome;
    word[CaptureValidBit] = capture.valid;
    return word;
  endfunction

  function automatic word_t inject_word(ecc_inject_t inject);
    word_t word;
    word = '0;
    word[6:0] = inject.bit_a;
    word[14:8] = inject.bit_b;
    word[15] = inject.double_bit;
    word[19:16] = inject.bank;
    word[29:20] = inject.row;
    word[30] = inject.any_row;
    word[InjectArmBit] = inject.armed;
    return word;
  endfunction

  function automatic ecc_inject_t inject_of(word_t word);
    ecc_inject_t inject;
    inject.bit_a = word[6:0];
    inject.bit_b = word[14:8];
    inject.double_bit = word[15];
    inject.bank = word[19:16];
    inject.row = word[29:20];
    inject.any_row = word[30];
    inject.armed = word[InjectArmBit];
    return inject;
  endfunction

  // SATURATING ADDS
  function automatic counter_t add_saturating(counter_t value, counter_t increment);
    logic [CounterWidth:0] sum;
    sum = {1'b0, value} + {1'b0, increment};
    return sum[CounterWidth] ? '1 : sum[CounterWidth-1:0];
  endfunction

  function automatic ecc_frame_count_t add_saturating_ecc(ecc_frame_count_t value,
                                                          ecc_step_t increment);
    logic [EccFrameCountWidth:0] sum;
    sum = {1'b0, value} + (EccFrameCountWidth + 1)'(increment);
    return sum[EccFrameCountWidth] ? '1 : sum[EccFrameCountWidth-1:0];
  endfunction

  function automatic shot_count_t add_saturating_shots(shot_count_t value, logic increment);
    return (value == '1) ? value : value + ShotCountWidth'(increment);
  endfunction

endpackage
