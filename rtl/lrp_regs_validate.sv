// Commit validation pipeline over the shadow bank.
module lrp_regs_validate
  import lrp_pkg::*;
#(
    parameter int unsigned MinFrameCycles = ProcessingCycles
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  mode_e                          mode_i,
    input  cols_e                          cols_i,
    input  profile_t                       profile_a_i,
    input  profile_t                       profile_b_i,
    input  kernel_meta_t  [NumKernels-1:0] kernel_meta_i,
    input  window_table_t                  windows_i,
    output reason_e                        reason_o,
    output logic                           profile_b_o
);
  `include "lrp_assert.svh"

  localparam int unsigned NumProfiles = 2;
  localparam int unsigned NumCodes = 15;
  localparam int unsigned SignedPeriodWidth = PeriodWidth + 1;
  localparam int unsigned ProductWidth = ShotCountWidth + PeriodWidth;
  localparam int unsigned PeriodHalfWidth = PeriodWidth / 2;
  localparam int unsigned PartialWidth = ShotCountWidth + PeriodHalfWidth;
  localparam int unsigned BinsLimitWidth = BinWidth + (1 << BinShiftWidth);
  localparam int unsigned SlotSpanWidth = CycleFieldWidth + 1;
  localparam int unsigned AmbientSumWidth = BinWidth + 2;
  localparam int unsigned MaxNmsRadius = 4;
  localparam int unsigned MaxFrameLimit = MinFrameCycles + (MaxCols + 1) * GroupsPerChannel;
  localparam int unsigned FrameLimitWidth = $clog2(MaxFrameLimit + 1);
  localparam int unsigned MarkWidth = IntensityWidth + 2;
  localparam shot_count_t FewestShots = shot_count_t'(MinSelectedShots - 1);

  typedef logic signed [SignedPeriodWidth-1:0] signed_period_t;
  typedef logic [FrameLimitWidth-1:0] frame_limit_t;

  // The filter holds a frame's channels back by COLS + 1 channel times
  function automatic frame_limit_t spatial_limit(cols_e cols);
    return frame_limit_t'(MinFrameCycles + (int'(cols_of(cols)) + 1) * GroupsPerChannel);
  endfunction

  // STAGE TYPES
  typedef struct packed {
    logic                     checked;
    logic                     gate_range;
    logic                     bins_memory;
    logic                     spad_late;
    logic                     dead_time;
    logic                     fine_dead_time;
    logic                     zero_shots;
    logic                     kernel;
    logic                     field_range;
    logic                     manual_zoom;
    logic                     spatial_weights;
    logic                     spatial_adapt;
    logic                     adapt_shots;
    logic                     adapt_marks;
    frame_limit_t             frame_limit;
    shot_count_t              shots;
    signed_period_t           min_period;
    logic [SlotSpanWidth-1:0] slot_span;
    signed_period_t           window_limit;
  } first_t;

  typedef struct packed {
    logic                              checked;
    logic                              gate_range;
    logic                              bins_memory;
    logic                              spad_late;
    logic                              dead_time;
    logic                              fine_dead_time;
    logic                              zero_shots;
    logic                              kernel;
    logic                              field_range;
    logic                              period_nonpositive;
    logic                              slot_short;
    logic                              spatial_weights;
    logic                              spatial_adapt;
    logic                              adapt_shots;
    logic                              adapt_marks;
    frame_limit_t                      frame_limit;
    logic [PartialWidth-1:0]           partial_low;         // shots x low byte of the period
    logic [PartialWidth-1:0]           partial_high;        // shots x high byte of the period
    logic [NumChannels*NumWindows-1:0] window_late;
  } second_t;

  typedef struct packed {
    logic                    checked;
    logic                    gate_range;
    logic                    bins_memory;
    logic                    spad_late;
    logic                    dead_time;
    logic                    fine_dead_time;
    logic                    zero_shots;
    logic                    kernel;
    logic                    field_range;
    logic                    period_nonpositive;
    logic                    slot_short;
    logic                    spatial_weights;
    logic                    spatial_adapt;
    logic                    adapt_shots;
    logic                    adapt_marks;
    frame_limit_t            frame_limit;
    logic [ProductWidth-1:0] product;
    logic                    zoom_window;
  } third_t;

  profile_t [NumProfiles-1:0]             profile;
  logic     [NumProfiles-1:0]             runs_zoom;
  logic     [NumProfiles-1:0]             checked;
  logic                                   spatial_any;

  first_t   [NumProfiles-1:0]             first_d;
  first_t   [NumProfiles-1:0]             first_q;
  second_t  [NumProfiles-1:0]             second_d;
  second_t  [NumProfiles-1:0]             second_q;
  third_t   [NumProfiles-1:0]             third_d;
  third_t   [NumProfiles-1:0]             third_q;
  logic     [NumProfiles-1:0][NumCodes:1] failing_d;
  logic     [NumProfiles-1:0][NumCodes:1] failing_q;
  reason_e  [NumProfiles-1:0]             lowest;
  reason_e                                reason_d;
  reason_e                                reason_q;
  logic                                   profile_b_d;
  logic                                   profile_b_q;

  assign profile[0] = profile_a_i;
  assign profile[1] = profile_b_i;
  assign checked[0] = 1'b1;
  assign checked[1] = mode_i == ModeInterleave;
  assign runs_zoom[0] = mode_i == ModeZoom
      || (mode_i == ModeInterleave && profile[0].binning == BinningZoom);
  assign runs_zoom[1] = mode_i == ModeInterleave && profile[1].binning == BinningZoom;

  // In INTERLEAVE the frame after a filtered one waits for the filter, so both profiles take the
  // longer limit when either filters
  assign spatial_any = mode_i == ModeInterleave && (profile[0].spatial || profile[1].spatial);

  // STAGE 1: SINGLE COMPARES
  always_comb begin
    for (int p = 0; p < NumProfiles; p++) begin
      kernel_meta_t meta;
      logic [AmbientSumWidth-1:0] ambient_end;
      meta = kernel_meta_i[profile[p].kernel_index];
      ambient_end = AmbientSumWidth'(profile[p].ambient_start)
          + AmbientSumWidth'(profile[p].ambient_length);

      first_d[p].checked = checked[p];
      first_d[p].gate_range = RangeWidth'(profile[p].gate_start) >= profile[p].gate_end
          || profile[p].gate_end > profile[p].range_end;
      first_d[p].bins_memory = BinsLimitWidth'(profile[p].range_end)
          > (BinsLimitWidth'(NumBins) << profile[p].bin_shift);
      first_d[p].spad_late = profile[p].spad_off_cyc > CycleFieldWidth'(SpadWindowMaxCycles)
          || profile[p].spad_on_cyc >= profile[p].spad_off_cyc;
      first_d[p].dead_time = profile[p].pileup_enable
          && profile[p].dead_time > DeadTimeWidth'(DeadTimeMax);
      first_d[p].fine_dead_time = profile[p].fine_pileup
          && (profile[p].fine_dead_time == '0
              || profile[p].fine_dead_time > DeadTimeWidth'(DeadTimeMax));
      first_d[p].zero_shots = profile[p].shots == '0;
      first_d[p].kernel = meta.length == '0 || meta.length > 5'(MaxTaps)
          || 5'(meta.centre) >= meta.length;
      first_d[p].field_range = mode_i == mode_e'(2'd3)
          || profile[p].nms_radius == '0
          || profile[p].nms_radius > 3'(MaxNmsRadius)
          || profile[p].ambient_length == '0
          || ambient_end > AmbientSumWidth'(NumBins)
          || profile[p].adapt == adapt_e'(2'd3);
      first_d[p].manual_zoom = runs_zoom[p] && profile[p].window_source == WindowManual;
      first_d[p].spatial_weights = profile[p].spatial && profile[p].weight_centre == '0
          && profile[p].weight_edge == '0 && profile[p].weight_corner == '0;

      // ceil(shots / 2^SHIFT_MAX) < 16 holds exactly when shots <= 15 << SHIFT_MAX
      first_d[p].spatial_adapt = profile[p].spatial && profile[p].adapt != AdaptOff;
      first_d[p].adapt_shots = profile[p].adapt != AdaptOff
          && profile[p].shots <= (FewestShots << profile[p].shift_max);
      first_d[p].adapt_marks = profile[p].adapt == AdaptAuto
          && (MarkWidth'(profile[p].int_high) < {profile[p].int_low, 2'b00}
              || profile[p].conf_high < profile[p].threshold_k);
      first_d[p].frame_limit = (profile[p].spatial || spatial_any) ? spatial_limit(cols_i) :
          frame_limit_t'(MinFrameCycles);
      first_d[p].shots = profile[p].shots;
      first_d[p].min_period = signed_period_t'({1'b0, profile[p].period_cyc})
          - (profile[p].dither_enable ? signed_period_t'({1'b0, profile[p].dither_amplitude})
                                      : signed_period_t'(0));
      first_d[p].slot_span = SlotSpanWidth'(profile[p].spad_off_cyc)
          + SlotSpanWidth'(profile[p].tdc_bound_cyc);
      first_d[p].window_limit = signed_period_t'({1'b0, profile[p].range_end})
          - (signed_period_t'(SegmentBins) <<< profile[p].zoom_shift);
    end
  end

  // STAGE 2: PARTIAL PRODUCTS AND WINDOW COMPARES
  // The 16 x 16 product is taken as two 16 x 8 products and joined in the next stage, because
  // the full product left too little slack in one stage.
  always_comb begin
    for (int p = 0; p < NumProfiles; p++) begin
      second_d[p].checked = first_q[p].checked;
      second_d[p].gate_range = first_q[p].gate_range;
      second_d[p].bins_memory = first_q[p].bins_memory;
      second_d[p].spad_late = first_q[p].spad_late;
      second_d[p].dead_time = first_q[p].dead_time;
      second_d[p].fine_dead_time = first_q[p].fine_dead_time;
      second_d[p].zero_shots = first_q[p].zero_shots;
      second_d[p].kernel = first_q[p].kernel;
      second_d[p].field_range = first_q[p].field_range;
      second_d[p].spatial_weights = first_q[p].spatial_weights;
      second_d[p].spatial_adapt = first_q[p].spatial_adapt;
      second_d[p].adapt_shots = first_q[p].adapt_shots;
      second_d[p].adapt_marks = first_q[p].adapt_marks;
      second_d[p].frame_limit = first_q[p].frame_limit;
      second_d[p].period_nonpositive = first_q[p].min_period <= 0;
      second_d[p].slot_short = first_q[p].min_period <= 0
          || signed_period_t'({1'b0, first_q[p].slot_span}) >= first_q[p].min_period;
      second_d[p].partial_low = PartialWidth'(first_q[p].shots)
          * PartialWidth'(first_q[p].min_period[PeriodHalfWidth-1:0]);
      second_d[p].partial_high = PartialWidth'(first_q[p].shots)
          * PartialWidth'(first_q[p].min_period[PeriodWidth-1:PeriodHalfWidth]);
      for (int c = 0; c < NumChannels; c++) begin
        for (int w = 0; w < NumWindows; w++) begin
          second_d[p].window_late[c*NumWindows+w] = first_q[p].manual_zoom
              && windows_i[c][w].valid
              && signed_period_t'({1'b0, windows_i[c][w].start}) > first_q[p].window_limit;
        end
      end
    end
  end

  // STAGE 3: PRODUCT
  always_comb begin
    for (int p = 0; p < NumProfiles; p++) begin
      third_d[p].checked = second_q[p].checked;
      third_d[p].gate_range = second_q[p].gate_range;
      third_d[p].bins_memory = second_q[p].bins_memory;
      third_d[p].spad_late = second_q[p].spad_late;
      third_d[p].dead_time = second_q[p].dead_time;
      third_d[p].fine_dead_time = second_q[p].fine_dead_time;
      third_d[p].zero_shots = second_q[p].zero_shots;
      third_d[p].kernel = second_q[p].kernel;
      third_d[p].field_range = second_q[p].field_range;
      third_d[p].period_nonpositive = second_q[p].period_nonpositive;
      third_d[p].slot_short = second_q[p].slot_short;
      third_d[p].spatial_weights = second_q[p].spatial_weights;
      third_d[p].spatial_adapt = second_q[p].spatial_adapt;
      third_d[p].adapt_shots = second_q[p].adapt_shots;
      third_d[p].adapt_marks = second_q[p].adapt_marks;
      third_d[p].frame_limit = second_q[p].frame_limit;
      third_d[p].product = ProductWidth'(second_q[p].partial_low)
          + (ProductWidth'(second_q[p].partial_high) << PeriodHalfWidth);
      third_d[p].zoom_window = |second_q[p].window_late;
    end
  end

  // STAGE 4: FAILING CODES
  always_comb begin
    for (int p = 0; p < NumProfiles; p++) begin
      failing_d[p] = '0;
      if (third_q[p].checked) begin
        failing_d[p][ReasonGateRange] = third_q[p].gate_range;
        failing_d[p][ReasonBinsMemory] = third_q[p].bins_memory;
        failing_d[p][ReasonFrameShort] = !third_q[p].zero_shots
            && (third_q[p].period_nonpositive
                || third_q[p].product < ProductWidth'(third_q[p].frame_limit));
        failing_d[p][ReasonSpadLate] = third_q[p].spad_late;
        failing_d[p][ReasonSlotShort] = third_q[p].slot_short;
        failing_d[p][ReasonDeadTime] = third_q[p].dead_time;
        failing_d[p][ReasonZeroShots] = third_q[p].zero_shots;
        failing_d[p][ReasonKernel] = third_q[p].kernel;
        failing_d[p][ReasonZoomWindow] = third_q[p].zoom_window;
        failing_d[p][ReasonFieldRange] = third_q[p].field_range;
        failing_d[p][ReasonFineDeadTime] = third_q[p].fine_dead_time;
        failing_d[p][ReasonSpatialWeights] = third_q[p].spatial_weights;
        failing_d[p][ReasonSpatialAdapt] = third_q[p].spatial_adapt;
        failing_d[p][ReasonAdaptShots] = third_q[p].adapt_shots;
        failing_d[p][ReasonAdaptMarks] = third_q[p].adapt_marks;
      end
    end
  end

  // STAGE 5: LOWEST CODE, PROFILE A FIRST
  always_comb begin
    for (int p = 0; p < NumProfiles; p++) begin
      lowest[p] = ReasonNone;
      for (int code = NumCodes; code >= 1; code--) begin
        if (failing_q[p][code]) begin
          lowest[p] = reason_e'(code);
        end
      end
    end
    if (lowest[0] != ReasonNone) begin
      reason_d = lowest[0];
      profile_b_d = 1'b0;
    end else begin
      reason_d = lowest[1];
      profile_b_d = lowest[1] != ReasonNone;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= '0;
      second_q <= '0;
      third_q <= '0;
      failing_q <= '0;
      reason_q <= ReasonNone;
      profile_b_q <= 1'b0;
    end else begin
      first_q <= first_d;
      second_q <= second_d;
      third_q <= third_d;
      failing_q <= failing_d;
      reason_q <= reason_d;
      profile_b_q <= profile_b_d;
    end
  end

  assign reason_o = reason_q;
  assign profile_b_o = profile_b_q;

  // ASSERTIONS
  `LRP_ASSERT(ProfileBOnlyWhenFailing, profile_b_q |-> reason_q != ReasonNone, clk_i, rst_ni)
  `LRP_ASSERT(InterleaveSharesLimit,
              first_q[1].checked |-> first_q[0].frame_limit == first_q[1].frame_limit, clk_i,
              rst_ni)
  `LRP_ASSERT_INIT(CodesFitReason, NumCodes < (1 << $bits(reason_e)))
  `LRP_ASSERT_INIT(FewestShotsFit, 64'(FewestShots) << (NumShifts - 1) < (64'd1 << ShotCountWidth))
  `LRP_ASSERT_INIT(FrameCyclesFitProduct, 64'(MaxFrameLimit) < (64'd1 << ProductWidth))

endmodule
