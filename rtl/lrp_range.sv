// Sub-bin interpolation, distance, intensity and confidence of each echo.
module lrp_range
  import lrp_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input snapshot_t [NumBuffers-1:0] snapshots_i,

    // ECHO ITEMS
    input  logic       in_valid_i,
    output logic       in_ready_o,
    input  echo_item_t in_i,

    // POINT ITEMS
    output logic        out_valid_o,
    input  logic        out_ready_i,
    output point_item_t out_o
);
  `include "lrp_assert.svh"

  // WIDTHS
  localparam int unsigned DiffWidth = FilteredWidth + 1;  // difference of two filtered values
  localparam int unsigned WeightWidth = FilteredWidth;  // max(y - B, 0) is below 2**32
  localparam int unsigned DeltaDividendWidth = WeightWidth + 2 + SubBinFracBits;
  localparam int unsigned DeltaDivisorWidth = WeightWidth + 3;  // five weights
  localparam int unsigned NumeratorWidth = DeltaDividendWidth + 1;  // signed
  localparam int unsigned ConfidenceFracBits = 3;
  localparam int unsigned ConfidenceDividendWidth = WeightWidth + ConfidenceFracBits;
  localparam int unsigned ConfidenceDivisorWidth = SqrtWidth;
  localparam int unsigned DeltaWidth = SubBinFracBits + 4;  // signed, -128 to 128 plus offset
  localparam int unsigned LocalBinWidth = BinWidth + 2;  // signed bin less the kernel centre
  localparam int unsigned BaseWidth = LocalBinWidth + SubBinFracBits + 1;
  localparam int unsigned MaxShift = 7;
  localparam int unsigned ScaledWidth = BaseWidth + MaxShift;
  localparam int unsigned TotalWidth = ScaledWidth + 2;
  localparam int unsigned ParabolicScale = 5;  // 32 = 2**5
  localparam int unsigned NeighbourCount = $size(neighbourhood_t);
  localparam int unsigned PeakIndex = NeighbourCount / 2;

  // STAGES
  typedef enum int unsigned {
    StageAccept,
    StageDifference,
    StagePartial,
    StageCentroid,
    StageSelect,
    StageMagnitude,
    StageDivide,
    StageRound,
    StageDelta,
    StageBase,
    StageScale,
    StageDistance,
    NumStages
  } stage_e;

  typedef struct packed {
    item_e                                      kind;
    buffer_t                                    buffer;
    channel_t                                   channel;
    echo_t                                      echo;
    bin_t                                       bin;
    logic                                       windowed;
    logic                                       window;
    logic                                       saturated;
    logic                                       pileup_clamped;
    logic [2:0]                                 echo_count;
    interp_e                                    interp;
    neighbourhood_t                             neighbourhood;
    filtered_t                                  background;
    logic [SqrtWidth-1:0]                       sigma;
    logic signed [LocalBinWidth-1:0]            local_bin;
    logic signed [DiffWidth-1:0]                rise;             // y[i] - y[i-1]
    logic signed [DiffWidth-1:0]                fall;             // y[i] - y[i+1]
    logic signed [DiffWidth-1:0]                slope;            // y[i+1] - y[i-1]
    logic [NeighbourCount-1:0][WeightWidth-1:0] weight;
    logic signed [DiffWidth:0]                  moment_inner;     // w[1] - w[-1]
    logic signed [DiffWidth:0]                  moment_outer;     // w[2] - w[-2]
    logic [WeightWidth:0]                       weight_low;       // w[-2] + w[-1]
    logic [WeightWidth:0]                       weight_high;      // w[1] + w[2]
    logic signed [NumeratorWidth-1:0]           numerator;
    logic [DeltaDivisorWidth-1:0]               denominator;
    logic                                       negative;
    logic [DeltaDividendWidth-1:0]              magnitude;
    logic [IntensityWidth-1:0]                  intensity;
    logic [DeltaDividendWidth-1:0]              delta_quotient;
    logic [DeltaDivisorWidth-1:0]               delta_remainder;
    logic [ConfidenceWidth-1:0]                 confidence;
    logic [DeltaWidth-1:0]                      delta_magnitude;
    logic signed [DeltaWidth-1:0]               delta_offset;     // delta + 32
    logic signed [BaseWidth-1:0]                base;
    logic signed [ScaledWidth-1:0]              scaled;
    logic [DistanceWidth-1:0]                   origin;           // window start in 1/64 tick
    offset_t                                    offset;
    logic signed [TotalWidth-1:0]               total;
  } stage_t;

  logic      [             NumStages-1:0] valid_q;
  // Each stage reads only some fields of the shared record, and synthesis removes the rest.
  /* verilator lint_off UNUSEDSIGNAL */
  stage_t    [             NumStages-1:0] stage_q;
  stage_t    [             NumStages-1:0] stage_d;  // what each stage loads from the one before
  stage_t                                 divide_stage;
  stage_t                                 last_stage;
  snapshot_t                              accept_snapshot;
  snapshot_t                              output_snapshot;
  logic      [ConfidenceDivisorWidth-1:0] confidence_remainder;  // quotient alone is saturated
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [             NumStages-1:0] ready;
  logic                                   divide_complete;

  // FLOW
  logic                                   active_q;  // no item is taken while in reset

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // A stage loads when it is empty or its item moves on. The divide stage keeps an echo until
  // both quotients are back.
  assign ready[NumStages-1] = !valid_q[NumStages-1] || out_ready_i;
  for (genvar s = 0; s < NumStages - 1; s++) begin : gen_ready
    if (s == int'(StageDivide)) begin : gen_divide
      assign ready[s] = !valid_q[s] || (divide_complete && ready[s+1]);
    end else begin : gen_plain
      assign ready[s] = !valid_q[s] || ready[s+1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      if (ready[0]) begin
        valid_q[0] <= in_valid_i && active_q;
      end
      for (int s = 1; s < NumStages; s++) begin
        if (ready[s]) begin
          valid_q[s] <= valid_q[s-1] && (s - 1 != int'(StageDivide) || divide_complete);
        end
      end
    end
  end

  // Stage payloads carry no reset because their valid bits qualify them.
  always_ff @(posedge clk_i) begin
    if (in_ready_o && in_valid_i) begin
      stage_q[0] <= stage_d[0];
    end
    for (int s = 1; s < NumStages; s++) begin
      if (ready[s] && valid_q[s-1]) begin
        stage_q[s] <= stage_d[s];
      end
    end
  end

  assign in_ready_o = ready[0] && active_q;

  // DIVIDERS
  logic                               divide_load;
  logic                               start_pending_q;
  logic                               delta_done_q;
  logic                               confidence_done_q;
  logic                               delta_start;
  logic                               confidence_start;
  logic                               delta_busy;
  logic                               delta_done;
  logic [     DeltaDividendWidth-1:0] delta_quotient;
  logic [      DeltaDivisorWidth-1:0] delta_remainder;
  logic                               confidence_busy;
  logic                               confidence_done;
  logic [ConfidenceDividendWidth-1:0] confidence_quotient;
  logic                               divide_echo;
  logic                               sigma_zero;

  assign divide_stage     = stage_q[StageDivide];
  assign divide_echo      = divide_stage.kind == ItemEcho;
  assign sigma_zero       = divide_stage.sigma == '0;
  assign divide_load      = ready[StageDivide] && valid_q[StageDivide-1];

  // Each start waits one cycle after the load, so the stage behind has already captured the
  // previous echo's results, which stay on the divider outputs only until the next start.
  assign delta_start      = start_pending_q;
  assign confidence_start = start_pending_q && !sigma_zero;
  assign divide_complete  = !divide_echo || (!start_pending_q && delta_done_q && confidence_done_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_pending_q   <= 1'b0;
      delta_done_q      <= 1'b0;
      confidence_done_q <= 1'b0;
    end else if (divide_load) begin
      start_pending_q   <= stage_d[StageDivide].kind == ItemEcho;
      delta_done_q      <= 1'b0;
      confidence_done_q <= 1'b0;
    end else begin
      start_pending_q <= 1'b0;
      if (delta_done) begin
        delta_done_q <= 1'b1;
      end
      if (confidence_done || (start_pending_q && sigma_zero)) begin
        confidence_done_q <= 1'b1;
      end
    end
  end

  lrp_divider #(
      .DividendWidth(DeltaDividendWidth),
      .DivisorWidth (DeltaDivisorWidth)
  ) u_delta_divider (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (delta_start),
      .dividend_i (divide_stage.magnitude),
      .divisor_i  (divide_stage.denominator),
      .busy_o     (delta_busy),
      .done_o     (delta_done),
      .quotient_o (delta_quotient),
      .remainder_o(delta_remainder)
  );

  lrp_divider #(
      .DividendWidth(ConfidenceDividendWidth),
      .DivisorWidth (ConfidenceDivisorWidth)
  ) u_confidence_divider (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (confidence_start),
      .dividend_i ({divide_stage.weight[PeakIndex], ConfidenceFracBits'(0)}),
      .divisor_i  (divide_stage.sigma),
      .busy_o     (confidence_busy),
      .done_o     (confidence_done),
      .quotient_o (confidence_quotient),
      .remainder_o(confidence_remainder)
  );

  // STAGE LOGIC
  assign accept_snapshot = snapshots_i[stage_q[StageAccept].buffer];
  assign output_snapshot = snapshots_i[stage_q[StageBase].buffer];

  always_comb begin
    // ACCEPT
    stage_d[StageAccept]                = stage_q[StageAccept];
    stage_d[StageAccept].kind           = in_i.kind;
    stage_d[StageAccept].buffer         = in_i.buffer;
    stage_d[StageAccept].channel        = in_i.channel;
    stage_d[StageAccept].echo           = in_i.echo;
    stage_d[StageAccept].bin            = in_i.bin;
    stage_d[StageAccept].windowed       = in_i.windowed;
    stage_d[StageAccept].window         = in_i.windowed && in_i.bin[BinWidth-1];
    stage_d[StageAccept].saturated      = in_i.saturated;
    stage_d[StageAccept].pileup_clamped = in_i.pileup_clamped;
    stage_d[StageAccept].echo_count     = in_i.echo_count;
    stage_d[StageAccept].neighbourhood  = in_i.neighbourhood;
    stage_d[StageAccept].background     = in_i.background;
    stage_d[StageAccept].sigma          = in_i.sigma;

    // DIFFERENCES AND WEIGHTS
    stage_d[StageDifference]            = stage_q[StageAccept];
    begin
      stage_t s;
      logic signed [DiffWidth-1:0] above;
      s = stage_q[StageAccept];
      s.interp = accept_snapshot.profile.interp;
      s.local_bin = LocalBinWidth'($signed({1'b0, s.bin})) -
          LocalBinWidth'($signed({1'b0, accept_snapshot.kernel_meta.centre})) -
          (s.window ? LocalBinWidth'(SegmentBins) : '0);
      s.rise = DiffWidth'($signed(s.neighbourhood[PeakIndex])) -
          DiffWidth'($signed(s.neighbourhood[PeakIndex-1]));
      s.fall = DiffWidth'($signed(s.neighbourhood[PeakIndex])) -
          DiffWidth'($signed(s.neighbourhood[PeakIndex+1]));
      s.slope = DiffWidth'($signed(s.neighbourhood[PeakIndex+1])) -
          DiffWidth'($signed(s.neighbourhood[PeakIndex-1]));
      for (int n = 0; n < NeighbourCount; n++) begin
        above = DiffWidth'($signed(s.neighbourhood[n])) - DiffWidth'($signed(s.background));
        s.weight[n] = above < 0 ? '0 : WeightWidth'(above);
      end
      stage_d[StageDifference] = s;
    end

    // PARTIAL SUMS
    begin
      stage_t s;
      s = stage_q[StageDifference];
      s.numerator = NumeratorWidth'(s.slope) <<< ParabolicScale;
      s.denominator = DeltaDivisorWidth'(s.rise) + DeltaDivisorWidth'(s.fall);
      s.moment_inner = (DiffWidth + 1)'({1'b0, s.weight[PeakIndex+1]})
          - (DiffWidth + 1)'({1'b0, s.weight[PeakIndex-1]});
      s.moment_outer = (DiffWidth + 1)'({1'b0, s.weight[PeakIndex+2]})
          - (DiffWidth + 1)'({1'b0, s.weight[PeakIndex-2]});
      s.weight_low = (WeightWidth + 1)'(s.weight[PeakIndex-2])
          + (WeightWidth + 1)'(s.weight[PeakIndex-1]);
      s.weight_high = (WeightWidth + 1)'(s.weight[PeakIndex+1])
          + (WeightWidth + 1)'(s.weight[PeakIndex+2]);
      s.intensity = (s.weight[PeakIndex] >> ValueFracBits) > WeightWidth'(CountMax)
          ? IntensityWidth'(CountMax) : IntensityWidth'(s.weight[PeakIndex] >> ValueFracBits);
      stage_d[StagePartial] = s;
    end

    // CENTROID SUMS
    begin
      stage_t s;
      s = stage_q[StagePartial];
      if (s.interp == InterpCentroid) begin
        s.numerator   = NumeratorWidth'(s.moment_inner) + (NumeratorWidth'(s.moment_outer) <<< 1);
        s.denominator = DeltaDivisorWidth'(s.weight_low) + DeltaDivisorWidth'(s.weight_high);
      end
      stage_d[StageCentroid] = s;
    end

    // SELECT
    begin
      stage_t s;
      s = stage_q[StageCentroid];
      if (s.interp == InterpCentroid) begin
        s.numerator   = s.numerator <<< SubBinFracBits;
        s.denominator = s.denominator + DeltaDivisorWidth'(s.weight[PeakIndex]);
      end
      stage_d[StageSelect] = s;
    end

    // MAGNITUDE
    begin
      stage_t s;
      s = stage_q[StageSelect];
      s.negative = s.numerator < 0;
      s.magnitude = DeltaDividendWidth'(s.numerator < 0 ? -s.numerator : s.numerator);
      stage_d[StageMagnitude] = s;
    end

    // DIVIDE
    stage_d[StageDivide] = stage_q[StageMagnitude];

    // ROUND
    // Half away from zero, taken on the magnitude: up when twice the remainder reaches the
    // divisor.
    begin
      stage_t s;
      s = stage_q[StageDivide];
      s.delta_quotient = delta_quotient;
      s.delta_remainder = delta_remainder;
      if (s.sigma == '0 || confidence_quotient > ConfidenceDividendWidth'(255)) begin
        s.confidence = '1;
      end else begin
        s.confidence = ConfidenceWidth'(confidence_quotient);
      end
      stage_d[StageRound] = s;
    end

    // DELTA
    begin
      stage_t s;
      logic   round_up;
      s = stage_q[StageRound];
      round_up = {s.delta_remainder, 1'b0} >= {1'b0, s.denominator};
      s.delta_magnitude = DeltaWidth'(s.delta_quotient) + DeltaWidth'(round_up);
      stage_d[StageDelta] = s;
    end

    // SIGNED DELTA
    begin
      stage_t s;
      s = stage_q[StageDelta];
      s.delta_offset = (s.negative ? -$signed(s.delta_magnitude) : $signed(s.delta_magnitude)) +
          DeltaWidth'(1 << (SubBinFracBits - 1));
      stage_d[StageBase] = s;
    end

    // BASE AND SCALE
    begin
      stage_t s;
      logic [ZoomShiftWidth-1:0] zoom_shift;
      logic [BinShiftWidth-1:0] bin_shift;
      s = stage_q[StageBase];
      zoom_shift = output_snapshot.profile.zoom_shift;
      bin_shift = output_snapshot.profile.bin_shift;
      s.base = (BaseWidth'(s.local_bin) <<< SubBinFracBits) + BaseWidth'(s.delta_offset);
      s.origin = s.windowed
          ? {output_snapshot.windows[s.channel][s.window].start, SubBinFracBits'(0)} : '0;
      s.scaled = s.windowed ? ScaledWidth'(s.base) <<< zoom_shift
          : ScaledWidth'(s.base) <<< bin_shift;
      s.offset = output_snapshot.offsets[s.channel];
      stage_d[StageScale] = s;
    end

    // DISTANCE
    begin
      stage_t s;
      s = stage_q[StageScale];
      s.total = TotalWidth'(s.scaled) + TotalWidth'({1'b0, s.origin}) + TotalWidth'(s.offset);
      stage_d[StageDistance] = s;
    end
  end

  // OUTPUT
  point_item_t point;

  always_comb begin
    last_stage           = stage_q[StageDistance];
    point                = '0;
    point.kind           = last_stage.kind;
    point.buffer         = last_stage.buffer;
    point.channel        = last_stage.channel;
    point.echo           = last_stage.echo;
    point.windowed       = last_stage.windowed;
    point.window         = last_stage.window;
    point.saturated      = last_stage.saturated;
    point.pileup_clamped = last_stage.pileup_clamped;
    point.echo_count     = last_stage.echo_count;
    if (last_stage.kind == ItemEcho) begin
      point.intensity  = last_stage.intensity;
      point.confidence = last_stage.confidence;
      if (last_stage.total < 0) begin
        point.distance = '0;
      end else if (last_stage.total > TotalWidth'((1 << DistanceWidth) - 1)) begin
        point.distance = '1;
      end else begin
        point.distance = DistanceWidth'(last_stage.total);
      end
    end
  end

  assign out_valid_o = valid_q[StageDistance];
  assign out_o       = point;

  // ASSERTIONS
  `LRP_ASSERT(InStableUntilAccepted, in_valid_i && !in_ready_o |=> in_valid_i && $stable(in_i),
              clk_i, rst_ni)
  `LRP_ASSERT(OutStableUntilAccepted,
              out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_o), clk_i, rst_ni)
  `LRP_ASSERT(DivisorPositive, delta_start |-> divide_stage.denominator != '0, clk_i, rst_ni)
  `LRP_ASSERT(
      DeltaWithinRange,
      valid_q[StageRound] && stage_q[StageRound].kind == ItemEcho |-> stage_q[StageRound].delta_quotient <= DeltaDividendWidth'(128),
      clk_i, rst_ni)
  `LRP_ASSERT(DividersIdleAtStart, delta_start |-> !delta_busy && !confidence_busy, clk_i, rst_ni)
  `LRP_ASSERT(NoEarlyDone, delta_done |-> !delta_done_q && valid_q[StageDivide], clk_i, rst_ni)
  `LRP_ASSERT_KNOWN(OutValidKnown, out_valid_o, clk_i, rst_ni)
  `LRP_ASSERT_KNOWN(InReadyKnown, in_ready_o, clk_i, rst_ni)

endmodule
