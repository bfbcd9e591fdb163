// Shared parameters, types and record formats of the ranging processor.
package lrp_pkg;

  // GEOMETRY
  localparam int unsigned NumChannels = 64;
  localparam int unsigned ChannelWidth = $clog2(NumChannels);
  localparam int unsigned NumLanes = 4;
  localparam int unsigned NumBins = 1024;
  localparam int unsigned BinWidth = $clog2(NumBins);
  localparam int unsigned BinsPerGroup = 4;
  localparam int unsigned GroupWidth = BinWidth - 2;
  localparam int unsigned SegmentBins = 512;
  localparam int unsigned NumWindows = 2;
  localparam int unsigned CountWidth = 16;
  localparam int unsigned CountMax = (1 << CountWidth) - 1;
  localparam int unsigned NumBuffers = 2;
  localparam int unsigned NumBanks = 16;
  localparam int unsigned BankDepth = 4096;
  localparam int unsigned BankAddrWidth = $clog2(BankDepth);
  localparam int unsigned NumEchoes = 4;

  // TIME
  localparam int unsigned TickWidth = 14;  // 125 ps ticks from the shot's trigger
  localparam int unsigned DelayWidth = TickWidth + 1;  // signed event minus start
  localparam int unsigned RangeWidth = TickWidth + 1;  // range and gate ends up to 2**15 - 1
  localparam int unsigned CycleFieldWidth = 12;  // SPAD and TDC settings in cycles
  localparam int unsigned SpadWindowMaxCycles = 682;  // 2**14 ticks at 3.0 ns per cycle
  localparam int unsigned ShotCountWidth = 16;
  localparam int unsigned PeriodWidth = 16;
  localparam int unsigned DitherWidth = 8;
  localparam int unsigned LfsrWidth = 16;
  localparam logic [LfsrWidth-1:0] LfsrSeed = 16'hACE1;
  localparam logic [LfsrWidth-1:0] LfsrTaps = 16'hB400;  // x^16 + x^14 + x^13 + x^11 + 1
  localparam int unsigned ProcessingCycles = 17000;  // readout, drain and tail of one frame

  // EYE SAFETY
  localparam int unsigned SafetyWindowCycles = 333500;  // 1 ms at the fastest clock, 333.5 MHz
  localparam int unsigned SafetyRingDepth = 1024;
  localparam int unsigned SafetyCapWidth = 11;  // cap of 0 to 1024 shots
  localparam int unsigned TimeWidth = 32;  // free-running cycle count

  // CONFIGURATION
  localparam int unsigned CfgIdWidth = 8;
  localparam int unsigned FrameNumberWidth = 32;
  localparam int unsigned NumKernels = 4;
  localparam int unsigned KernelIndexWidth = $clog2(NumKernels);
  localparam int unsigned MaxTaps = 16;
  localparam int unsigned TapIndexWidth = $clog2(MaxTaps);
  localparam int unsigned TapWidth = 8;  // signed
  localparam int unsigned OffsetWidth = 16;  // signed, 1/64 tick
  localparam int unsigned DeadTimeWidth = 8;
  localparam int unsigned DeadTimeMax = 127;
  localparam int unsigned ThresholdWidth = 8;  // k in UQ4.4
  localparam int unsigned MissLimitWidth = 4;
  localparam int unsigned DumpIntervalWidth = 8;
  localparam int unsigned ZoomShiftWidth = 2;
  localparam int unsigned BinShiftWidth = 3;
  localparam int unsigned SpatialWeightWidth = 8;  // spatial weights in UQ4.4
  localparam int unsigned SpatialWeightFracBits = 4;
  localparam int unsigned GateFactorWidth = 8;  // bright-neighbour gate factor g in UQ4.4

  // FIXED POINT
  localparam int unsigned ValueFracBits = 8;  // corrected and filtered values, counts
  localparam int unsigned ValueWidth = 26;  // UQ18.8 corrected value
  localparam int unsigned FilteredWidth = 40;  // SQ31.8 filtered value
  localparam int unsigned LogFracBits = 20;
  localparam int unsigned ShareFracBits = 8;  // pre-window share R_w, W, D, D' and E
  localparam int unsigned LogInputWidth = CountWidth + ShareFracBits;  // UQ16.8 D' and E
  localparam int unsigned LogWidth = 25;  // UQ5.20 log2
  localparam int unsigned LogTableBits = 9;
  localparam int unsigned AmbientFracBits = 16;
  localparam int unsigned AmbientWidth = 34;  // UQ18.16 counts per bin
  localparam int unsigned ThresholdFracBits = 16;  // B_f, V_f, sigma and T
  localparam int unsigned RunningSumWidth = 26;
  localparam int unsigned SqrtWidth = 35;  // sqrt(V_f) in UQ19.16
  localparam int unsigned DistanceWidth = 20;  // 1/64 tick
  localparam int unsigned SubBinFracBits = 6;
  localparam int unsigned IntensityWidth = 16;
  localparam int unsigned ConfidenceWidth = 8;
  localparam int unsigned MinOutOfWindowSpan = 256;  // ticks

  // SPATIAL FILTER
  localparam int unsigned MaxCols = 8;
  localparam int unsigned RingSlots = 2 * MaxCols + 3;
  localparam int unsigned GroupsPerChannel = NumBins / BinsPerGroup;
  localparam int unsigned SpatialStagesMax = 16;  // own pipeline stages, cycles

  // ADAPTIVE SHOT COUNTS
  localparam int unsigned NumShifts = 8;  // s_c of 0 to 7
  localparam int unsigned ShiftWidth = $clog2(NumShifts);
  localparam int unsigned MinSelectedShots = 16;  // fewest selected slots that validation accepts

  // APB
  localparam int unsigned ApbAddrWidth = 12;
  localparam int unsigned ApbDataWidth = 32;
  localparam int unsigned CommitCycles = 8;  // wait states of a COMMIT write

  // AXI
  localparam int unsigned StreamDataWidth = 64;
  localparam int unsigned AxiAddrWidth = 32;
  localparam int unsigned AxiDataWidth = 128;
  localparam int unsigned AxiStrbWidth = AxiDataWidth / 8;
  localparam int unsigned AxiLenWidth = 8;
  localparam int unsigned AxiMaxBurst = 16;
  localparam int unsigned AxiMaxOutstanding = 8;
  localparam int unsigned NumDmaDims = 4;
  localparam int unsigned NumDmaMods = 4;
  localparam int unsigned DmaSizeWidth = 16;
  localparam int unsigned DumpLengthWidth = 16;  // beats of a dump frame, 8,389 at most
  localparam int unsigned DmaCountWidth = 16;
  localparam int unsigned MinDumpInnerSize = 8;  // elements of the unit-stride inner dimension

  typedef logic [ChannelWidth-1:0] channel_t;
  typedef logic [ShiftWidth-1:0] shift_t;
  typedef shift_t [NumChannels-1:0] shift_table_t;  // one shift per channel, 192 bits
  typedef logic [BinWidth-1:0] bin_t;
  typedef logic [GroupWidth-1:0] group_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [TickWidth-1:0] tick_t;
  typedef logic signed [DelayWidth-1:0] delay_t;
  typedef logic [RangeWidth-1:0] range_t;
  typedef logic [CfgIdWidth-1:0] cfg_id_t;
  typedef logic [NumChannels-1:0] channel_mask_t;
  typedef logic [ShotCountWidth-1:0] shot_count_t;
  typedef logic [ValueWidth-1:0] value_t;
  typedef logic [AmbientWidth-1:0] ambient_t;
  typedef logic signed [FilteredWidth-1:0] filtered_t;
  typedef logic signed [TapWidth-1:0] tap_t;
  typedef logic [DistanceWidth-1:0] distance_t;
  typedef logic [FrameNumberWidth-1:0] frame_number_t;
  typedef logic [$clog2(NumBuffers)-1:0] buffer_t;
  typedef logic [$clog2(NumEchoes)-1:0] echo_t;

  // ENUMERATIONS
  typedef enum logic [1:0] {
    ModeCoarse     = 2'd0,
    ModeZoom       = 2'd1,
    ModeInterleave = 2'd2
  } mode_e;

  typedef enum logic {
    BinningCoarse = 1'b0,
    BinningZoom   = 1'b1
  } binning_e;

  typedef enum logic {
    WindowAuto   = 1'b0,
    WindowManual = 1'b1
  } window_source_e;

  typedef enum logic {
    InterpParabolic = 1'b0,
    InterpCentroid  = 1'b1
  } interp_e;

  typedef enum logic [1:0] {
    BufferFree         = 2'd0,
    BufferAccumulating = 2'd1,
    BufferDraining     = 2'd2,
    BufferProcessing   = 2'd3
  } buffer_state_e;

  // Grid width, 0 encodes 8 so that a MODE write of release 1.1 firmware keeps the reset width
  typedef enum logic [1:0] {
    Cols8 = 2'd0,
    Cols1 = 2'd1,
    Cols2 = 2'd2,
    Cols4 = 2'd3
  } cols_e;

  typedef enum logic [3:0] {
    ReasonNone         = 4'd0,
    ReasonGateRange    = 4'd1,
    ReasonBinsMemory   = 4'd2,
    ReasonFrameShort   = 4'd3,
    ReasonSpadLate     = 4'd4,
    ReasonSlotShort    = 4'd5,
    ReasonDeadTime     = 4'd6,
    ReasonZeroShots    = 4'd7,
    ReasonKernel       = 4'd8,
    ReasonZoomWindow   = 4'd9,
    ReasonFieldRange   = 4'd10,
    ReasonFineDeadTime = 4'd11,
    ReasonSpatialWeights = 4'd12,
    ReasonSpatialAdapt = 4'd13,
    ReasonAdaptShots   = 4'd14,
    ReasonAdaptMarks   = 4'd15
  } reason_e;

  typedef enum logic [1:0] {
    CalOffsets = 2'd0,
    CalKernels = 2'd1,
    CalWindows = 2'd2,
    CalShots   = 2'd3
  } cal_table_e;

  typedef enum logic [1:0] {
    AdaptOff    = 2'd0,
    AdaptManual = 2'd1,
    AdaptAuto   = 2'd2
  } adapt_e;

  typedef enum logic [3:0] {
    IrqFrameDone     = 4'd0,
    IrqCommitDone    = 4'd1,
    IrqCommitRefused = 4'd2,
    IrqQueueDrop     = 4'd3,
    IrqSaturation    = 4'd4,
    IrqSafetyCap     = 4'd5,
    IrqFrameHeld     = 4'd6,
    IrqIngressError  = 4'd7,
    IrqDmaError      = 4'd8,
    IrqDmaRefused    = 4'd9
  } irq_e;
  localparam int unsigned NumIrqs = 10;

  typedef enum logic {
    StreamHist   = 1'b0,
    StreamPoints = 1'b1
  } dma_stream_e;

  typedef enum logic [1:0] {
    ParamOffset = 2'd0,
    ParamStride = 2'd1,
    ParamSize   = 2'd2
  } dma_param_e;

  typedef enum logic [2:0] {
    DmaReasonNone        = 3'd0,
    DmaReasonInnerStride = 3'd1,
    DmaReasonInnerSize   = 3'd2,
    DmaReasonDims        = 3'd3,
    DmaReasonModTarget   = 3'd4,
    DmaReasonPackedAlign = 3'd5
  } dma_reason_e;

  typedef enum logic {
    DumpRaw    = 1'b0,
    DumpPacked = 1'b1
  } dump_format_e;

  // CONFIGURATION BANKS
  typedef struct packed {
    logic [BinShiftWidth-1:0]     bin_shift;
    logic [ZoomShiftWidth-1:0]    zoom_shift;
    binning_e                     binning;
    window_source_e               window_source;
    logic [MissLimitWidth-1:0]    miss_limit;
    shot_count_t                  shots;
    logic [PeriodWidth-1:0]       period_cyc;
    logic                         dither_enable;
    logic [DitherWidth-1:0]       dither_amplitude;
    channel_mask_t                channel_mask;
    logic [CycleFieldWidth-1:0]   spad_on_cyc;
    logic [CycleFieldWidth-1:0]   spad_off_cyc;
    tick_t                        gate_start;
    range_t                       gate_end;
    range_t                       range_end;
    logic [CycleFieldWidth-1:0]   tdc_bound_cyc;
    bin_t                         ambient_start;
    logic [BinWidth:0]            ambient_length;
    logic                         pileup_enable;
    logic [DeadTimeWidth-1:0]     dead_time;
    logic                         fine_pileup;
    logic [DeadTimeWidth-1:0]     fine_dead_time;    // fine bins
    logic [KernelIndexWidth-1:0]  kernel_index;
    logic [ThresholdWidth-1:0]    threshold_k;
    logic [2:0]                   nms_radius;
    interp_e                      interp;
    logic [DumpIntervalWidth-1:0] dump_interval;
    logic                         spatial;
    logic [GateFactorWidth-1:0]   spatial_gate;     // g, UQ4.4
    logic [SpatialWeightWidth-1:0]       weight_centre;    // w_c, UQ4.4
    logic [SpatialWeightWidth-1:0]       weight_edge;      // w_e
    logic [SpatialWeightWidth-1:0]       weight_corner;    // w_k
    adapt_e                       adapt;
    shift_t                       shift_max;
    logic [ConfidenceWidth-1:0]   conf_high;        // 1/8 sigma
    logic [IntensityWidth-1:0]    int_low;          // counts of echo 0 before scaling
    logic [IntensityWidth-1:0]    int_high;
  } profile_t;

  typedef struct packed {
    logic [4:0]               length;  // 1 to 16 taps
    logic [TapIndexWidth-1:0] centre;
  } kernel_meta_t;

  typedef struct packed {
    logic  valid;
    tick_t start;
  } window_t;

  typedef window_t [NumWindows-1:0] channel_windows_t;
  typedef channel_windows_t [NumChannels-1:0] window_table_t;
  typedef tap_t [MaxTaps-1:0] kernel_taps_t;
  typedef logic signed [OffsetWidth-1:0] offset_t;
  typedef offset_t [NumChannels-1:0] offset_table_t;

  typedef struct packed {
    mode_e                         mode;
    cols_e                         cols;
    profile_t                      profile_a;
    profile_t                      profile_b;
    kernel_meta_t [NumKernels-1:0] kernel_meta;
    kernel_taps_t [NumKernels-1:0] kernel_taps;
    offset_table_t                 offsets;
    window_table_t                 windows;
    shift_table_t                  shots_table;  // SHOTS calibration table, unclamped
  } cfg_bank_t;

  // What one frame runs with; written at its boundary and read by every unit downstream
  typedef struct packed {
    logic          valid;
    cfg_id_t       cfg_id;
    logic          profile_b;     // frame runs profile B
    frame_number_t frame_number;
    logic          dump;          // histogram dump frame
    logic          dma_hist;      // histogram stream enabled at the boundary
    logic          dma_points;    // point stream enabled at the boundary
    profile_t      profile;
    cols_e         cols;
    binning_e      binning;       // effective binning after the mode
    kernel_meta_t  kernel_meta;
    kernel_taps_t  kernel_taps;
    offset_table_t offsets;
    window_table_t windows;
    shift_table_t  shifts;        // s_c of every channel, all zero with ADAPT OFF
  } snapshot_t;

  // SEQUENCER TO INGRESS
  typedef struct packed {
    buffer_t     buffer;
    cfg_id_t     cfg_id;
    shot_count_t shot_index;
  } shot_ctx_t;

  // Fired shots of a frame per shift s: count[s] counts fired slots n with n mod 2**s = 0, and
  // complete[s] says that every such slot of the frame fired.
  typedef shot_count_t [NumShifts-1:0] shift_counts_t;

  typedef struct packed {
    shift_counts_t          fired;
    logic [NumShifts-1:0]   complete;
  } frame_shots_t;

  typedef struct packed {
    buffer_t      buffer;
    frame_shots_t shots;
  } frame_close_t;

  // INGRESS TO HISTOGRAM
  typedef struct packed {
    logic     valid;
    buffer_t  buffer;
    cfg_id_t  cfg_id;
    channel_t channel;
    bin_t     bin;
  } hist_update_t;

  // HISTOGRAM READOUT
  typedef struct packed {
    buffer_t                   buffer;
    channel_t                  channel;
    group_t                    group;
    count_t [BinsPerGroup-1:0] counts;
    logic                      saturated;        // channel saw a saturated bin
    logic                      ue;               // channel flagged by an uncorrectable error
    logic                      last_in_channel;
    logic                      last_in_frame;
  } readout_beat_t;

  // PROCESSING STREAM
  typedef struct packed {
    buffer_t                   buffer;
    channel_t                  channel;
    group_t                    group;
    value_t [BinsPerGroup-1:0] values;
    logic                      windowed;
    logic                      last_in_channel;
    logic                      last_in_frame;
  } value_beat_t;

  typedef struct packed {
    buffer_t                      buffer;
    channel_t                     channel;
    group_t                       group;
    filtered_t [BinsPerGroup-1:0] values;
    logic                         windowed;
    logic                         last_in_channel;
    logic                         last_in_frame;
  } filtered_beat_t;

  // Per-channel sideband, sent once a channel's last beat has passed
  typedef struct packed {
    buffer_t  buffer;
    channel_t channel;
    ambient_t ambient;         // counts per bin, UQ18.16
    ambient_t ambient_var;     // variance level a_v, equal to ambient unless filtered
    logic     windowed;
    logic     saturated;
    logic     pileup_clamped;
    logic     ue;              // flagged by an uncorrectable error, its own or a neighbour's
    logic     last_in_frame;
  } channel_info_t;

  typedef filtered_t [4:0] neighbourhood_t;  // y[i-2] .. y[i+2], index 2 is the peak

  typedef enum logic [1:0] {
    ItemEcho       = 2'd0,
    ItemChannelEnd = 2'd1,
    ItemFrameEnd   = 2'd2
  } item_e;

  typedef struct packed {
    item_e                kind;
    buffer_t              buffer;
    channel_t             channel;
    echo_t                echo;
    bin_t                 bin;
    neighbourhood_t       neighbourhood;
    filtered_t            background;      // B_f >> 8, SQ31.8
    logic [SqrtWidth-1:0] sigma;           // sqrt(V_f), UQ19.16
    logic                 windowed;
    logic                 saturated;
    logic                 pileup_clamped;
    logic                 ue;              // channel flagged: no echoes, state held
    logic [2:0]           echo_count;
  } echo_item_t;

  typedef struct packed {
    item_e                      kind;
    buffer_t                    buffer;
    channel_t                   channel;
    echo_t                      echo;
    distance_t                  distance;
    tick_t                      position;        // track centre, before the zero offset
    logic [IntensityWidth-1:0]  intensity;       // scaled to the frame's full shot count
    logic [IntensityWidth-1:0]  raw_intensity;   // I before scaling, judged by lrp_adapt
    logic [ConfidenceWidth-1:0] confidence;
    logic                       windowed;
    logic                       window;          // segment the echo lies in
    logic                       saturated;
    logic                       pileup_clamped;
    logic                       ue;              // channel flagged: no echoes, state held
    logic [2:0]                 echo_count;
  } point_item_t;

  // OUTPUT RECORDS
  typedef struct packed {
    logic                       trailer;         // 0
    logic                       windowed;
    logic                       pileup_clamped;
    logic                       saturated;
    cfg_id_t                    cfg_id;
    echo_t                      echo;
    channel_t                   channel;
    logic [ConfidenceWidth-1:0] confidence;
    logic [IntensityWidth-1:0]  intensity;
    distance_t                  distance;
  } point_record_t;

  typedef struct packed {
    logic          trailer;        // 1
    logic [5:0]    reserved;
    logic          ue;             // an uncorrectable error hit the frame's histogram
    logic          dump_cut;       // packed dump cut by a short pattern
    logic          dma_error;
    logic          dump;
    logic          profile_b;
    logic          ingress_error;
    logic          saturated;
    logic          dropped;
    logic [8:0]    point_count;
    cfg_id_t       cfg_id;
    frame_number_t frame_number;
  } trailer_record_t;

  // COUNTER INCREMENTS, TAGGED WITH THEIR BUFFER
  typedef struct packed {
    logic [NumShifts-1:0] fired;       // bit s: a fired slot whose index is a multiple of 2**s
    logic                 suppressed;
    buffer_t              buffer;
  } shot_counts_t;

  // What lrp_adapt needs of the committed bank for the next boundary
  typedef struct packed {
    cfg_id_t      cfg_id;
    logic         profile_b;      // the next frame runs profile B
    shift_t       shift_max_a;
    shift_t       shift_max_b;
    shift_table_t shots_table;    // committed SHOTS table, unclamped
  } adapt_next_t;

  typedef struct packed {
    logic [2:0] accepted;
    logic [2:0] gated;
    logic [2:0] out_of_window;
    logic       missed_marker;
    buffer_t    buffer;
  } ingress_counts_t;

  typedef struct packed {
    logic [2:0] unattributed;
    logic       stray_marker;
  } ingress_global_counts_t;

  typedef struct packed {
    logic [2:0]            dropped;
    logic [CountWidth+2:0] saturation_lost;
  } hist_counts_t;

  typedef struct packed {
    logic    valid;
    buffer_t buffer;
    logic [8:0] point_count;
    logic    dma_error;
    logic    dump_written;                   // histogram stream wrote this frame
    dump_format_e dump_format;
    logic    dump_cut;
    logic [DumpLengthWidth-1:0] dump_length; // beats of the whole dump frame
  } frame_done_t;

  typedef struct packed {
    logic                    valid;
    dma_stream_e             stream;
    logic [1:0]              resp;
    logic [AxiAddrWidth-1:0] addr;
  } dma_error_t;

  typedef struct packed {
    logic                    hist_enable;
    logic                    points_enable;
    logic [AxiAddrWidth-1:0] hist_base;
    logic [AxiAddrWidth-1:0] points_base;
  } dma_ctrl_t;

  // Per-buffer flags that the trailer reports
  typedef struct packed {
    logic dropped;
    logic saturated;
    logic ingress_error;
    logic ue;
  } frame_flags_t;

  localparam int unsigned OutOfWindowWidth = 24;
  localparam int unsigned PreWindowWidth = 16;  // saturating pre-window count
  localparam int unsigned AgeCounterWidth = 32;

  // DMA DESCRIPTORS
  typedef struct packed {
    logic [31:0]             offset;  // elements
    logic signed [31:0]      stride;  // elements
    logic [DmaSizeWidth-1:0] size;
  } dma_dim_t;

  typedef struct packed {
    logic [1:0]               target;
    dma_param_e               param;
    logic                     subtract;
    logic [31:0]              displacement;
    logic [DmaCountWidth-1:0] count;
  } dma_mod_t;

  typedef struct packed {
    dma_stream_e stream;
    logic [1:0]  index;
    logic        dim_valid;
    dma_dim_t    dim;
    logic        mod_valid;
    dma_mod_t    mod;
    logic        last;
    logic [2:0]  num_dims;
    logic [2:0]  num_mods;
    dump_format_e format;  // histogram stream only, with the last beat
  } dma_desc_t;

  typedef struct packed {
    dma_stream_e stream;
    logic        refused;
    dma_reason_e reason;
  } dma_load_result_t;

  // ECC ON THE HISTOGRAM SRAM
  // A bank row is four bank words of one channel, lane k in bits 16k+15:16k, with the lane the
  // bank address's two low bits. Its eight check bits cover the row's data and its address, the
  // buffer above the row, and are stored beside the data as bits 71:64 of the stored word.
  localparam int unsigned EccDataWidth = NumLanes * CountWidth;  // 64
  localparam int unsigned EccCheckWidth = 8;
  localparam int unsigned EccWordWidth = EccDataWidth + EccCheckWidth;  // 72
  localparam int unsigned RowLanes = 4;
  localparam int unsigned RowLaneWidth = $clog2(RowLanes);
  localparam int unsigned RowWidth = BankAddrWidth - RowLaneWidth;  // 10
  localparam int unsigned BankRows = 1 << RowWidth;  // 1,024
  localparam int unsigned EccAddrWidth = RowWidth + 1;  // row, buffer in bit 10
  localparam int unsigned EccBitWidth = $clog2(EccWordWidth);  // bit index of the stored word
  localparam int unsigned EccStepWidth = 5;  // row reads of one buffer in one cycle, 0 to 16
  localparam int unsigned EccFrameCountWidth = 16;  // per-frame CE and UE counts, saturating

  typedef logic [EccDataWidth-1:0] ecc_data_t;
  typedef logic [EccCheckWidth-1:0] ecc_check_t;
  typedef logic [EccWordWidth-1:0] ecc_word_t;
  typedef logic [RowWidth-1:0] hist_row_t;
  typedef logic [EccAddrWidth-1:0] ecc_addr_t;
  typedef logic [$clog2(NumBanks)-1:0] bank_t;

  typedef enum logic [1:0] {
    EccClean         = 2'd0,
    EccCorrected     = 2'd1,  // one data or check bit corrected
    EccUncorrectable = 2'd2   // even syndrome, or one that matches no stored bit
  } ecc_class_e;

  `include "lrp_ecc_matrix.svh"

  // Check bits of a row: the XOR of the columns of every set data and address bit. The zero
  // code word of a row is ecc_check(0, address).
  function automatic ecc_check_t ecc_check(ecc_data_t data, ecc_addr_t addr);
    ecc_check_t check;
    check = '0;
    for (int unsigned i = 0; i < EccDataWidth; i++) begin
      if (data[i]) begin
        check = check ^ EccDataColumns[i];
      end
    end
    for (int unsigned k = 0; k < EccAddrWidth; k++) begin
      if (addr[k]) begin
        check = check ^ EccAddrColumns[k];
      end
    end
    return check;
  endfunction

  function automatic ecc_addr_t ecc_addr_of(buffer_t buffer, hist_row_t row);
    return {buffer, row};
  endfunction

  // Row reads of one cycle, counted for the frame of each buffer
  typedef struct packed {
    logic [NumBuffers-1:0][EccStepWidth-1:0] ce;
    logic [NumBuffers-1:0][EccStepWidth-1:0] ue;
  } ecc_events_t;

  // One used row read and its decode, as a bank or the readout reports it
  typedef struct packed {
    logic       valid;
    buffer_t    buffer;
    bank_t      bank;
    hist_row_t  row;
    ecc_class_e ecc_class;
    ecc_check_t syndrome;
  } ecc_read_t;

  // An uncorrectable row read, for the first-UE capture
  typedef struct packed {
    logic       valid;
    buffer_t    buffer;
    bank_t      bank;
    hist_row_t  row;
    ecc_check_t syndrome;
  } ecc_capture_t;

  // ECC_INJECT as lrp_hist needs it: armed, the stored bits to flip and the row to match
  typedef struct packed {
    logic                   armed;
    logic                   double_bit;
    logic [EccBitWidth-1:0] bit_a;
    logic [EccBitWidth-1:0] bit_b;
    bank_t                  bank;
    hist_row_t              row;
    logic                   any_row;
  } ecc_inject_t;

  // Stored bits that an injection flips: bit_a, and bit_b as well when double_bit is set. An
  // index of 72 or more flips nothing.
  function automatic ecc_word_t ecc_inject_mask(ecc_inject_t inject);
    ecc_word_t mask;
    mask = '0;
    for (int unsigned i = 0; i < EccWordWidth; i++) begin
      if ((inject.bit_a == EccBitWidth'(i)) || (inject.double_bit && inject.bit_b == EccBitWidth'(i))) begin
        mask[i] = 1'b1;
      end
    end
    return mask;
  endfunction

  // BANK HASH
  // For a fixed bin the 64 channels fall four to a bank, and the four bins of an aligned group
  // use four banks, so a flat wall across all channels loads every bank equally.
  function automatic logic [$clog2(NumBanks)-1:0] bank_of(channel_t channel, bin_t bin);
    return {bin[1:0] ^ channel[1:0], bin[3:2] ^ channel[3:2]};
  endfunction

  // Columns of the channel grid
  function automatic logic [3:0] cols_of(cols_e cols);
    return (cols == Cols8) ? 4'd8 : 4'(1 << (cols - 1));
  endfunction

  // Whole-tick part of a zero offset, rounded half up, and its remainder in 1/64 tick
  localparam int unsigned OffsetTickWidth = OffsetWidth + 1 - SubBinFracBits;  // -512 to 512

  function automatic logic signed [OffsetTickWidth-1:0] offset_ticks(offset_t offset);
    logic signed [OffsetWidth:0] biased;
    biased = $signed({offset[OffsetWidth-1], offset}) + $signed((OffsetWidth + 1)'(32));
    return OffsetTickWidth'(biased >>> SubBinFracBits);
  endfunction

  // Slot n is selected for a channel with shift s when n mod 2**s = 0
  function automatic logic slot_selected(shot_count_t slot, shift_t shift);
    return (slot & ((shot_count_t'(1) << shift) - 1'b1)) == '0;
  endfunction

  function automatic logic [BankAddrWidth-1:0] addr_of(channel_t channel, bin_t bin);
    return {channel, bin[BinWidth-1:4]};
  endfunction


  // PACKED HISTOGRAM DUMPS
  localparam int unsigned PackedVersion = 1;
  localparam int unsigned PackedBeatWidth = 128;
  localparam int unsigned PackedHeaderBeats = 4;
  localparam int unsigned PackedMinBeats = 197;   // every bin zero
  localparam int unsigned PackedMaxBeats = 8389;  // every group at width 16
  localparam int unsigned RawDumpBeats = 8192;

  // Header beat 0, bit 0 first in the stream
  typedef struct packed {
    logic [15:0]               reserved_top;  // 127:112
    logic [15:0]               shots;         // profile's shots per frame
    logic [15:0]               bin_count;     // 1,024
    logic [15:0]               channel_count; // 64
    logic [1:0]                reserved_mode;
    logic [ZoomShiftWidth-1:0] zoom_shift;    // 61:60
    logic                      reserved_shift;
    logic [BinShiftWidth-1:0]  bin_shift;     // 58:56
    logic                      reserved_flags;
    logic                      fine_pileup;   // 54
    logic                      pileup;        // 53
    logic                      spatial;       // 52
    adapt_e                    adapt;         // 51:50
    binning_e                  binning;       // 49
    logic                      profile_b;     // 48
    frame_number_t             frame_number;  // 47:16
    cfg_id_t                   cfg_id;        // 15:8
    logic [7:0]                version;       // 7:0
  } packed_header_t;

  typedef struct packed {
    logic [63:0]                reserved;
    logic [DumpLengthWidth-1:0] length;       // 63:48, beats from header to trailer
    frame_number_t              frame_number; // 47:16
    cfg_id_t                    cfg_id;       // 15:8
    logic [7:0]                 version;      // 7:0
  } packed_trailer_t;

  // What the packer needs of a dump frame, sampled at its pass start
  typedef struct packed {
    packed_header_t header;
    shift_counts_t  fired;   // header beat 1
    shift_table_t   shifts;  // header beats 2 and 3
  } packed_frame_info_t;

  // Packer output: a raw readout word or a packed beat
  typedef struct packed {
    buffer_t                    buffer;
    logic                       wide;  // packed beat of 8 elements, else 4 elements in 63:0
    logic [PackedBeatWidth-1:0] data;
    logic                       last;  // last element of the frame
  } dump_element_t;

endpackage
