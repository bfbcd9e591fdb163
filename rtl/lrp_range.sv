// Sub-bin interpolation, distance, intensity and confidence of each echo.
module lrp_range
  import lrp_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input snapshot_t    [NumBuffers-1:0] snapshots_i,
    input frame_shots_t [NumBuffers-1:0] frame_shots_i,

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
  localparam int unsigned LowWidth = DiffWidth / 2;
  localparam int unsigned HighWidth = DiffWidth - LowWidth;
  localparam int unsigned WeightWidth = FilteredWidth;  // max(y - Bc, 0) is below 2**40
  localparam int unsigned DeltaDividendWidth = WeightWidth + 2 + SubBinFracBits;
  localparam int unsigned DeltaDivisorWidth = WeightWidth + 3;
  localparam int unsigned NumeratorWidth = DeltaDividendWidth + 1;  // signed
  localparam int unsigned ConfidenceFracBits = 11;  // 1/8 sigma on a sigma with 16 fraction bits
  localparam int unsigned ConfidenceDividendWidth = WeightWidth + ConfidenceFracBits;
  localparam int unsigned DeltaQuotientBits = 8;  // the delta quotient is at most 64
  localparam int unsigned DeltaWidth = SubBinFracBits + 4;  // signed, -64 to 64 plus offset
  localparam int unsigned LocalBinWidth = BinWidth + 2;  // signed bin less the kernel centre
  localparam int unsigned BaseWidth = LocalBinWidth + SubBinFracBits + 1;
  localparam int unsigned MaxShift = 7;
  localparam int unsigned ScaledWidth = BaseWidth + MaxShift;
  localparam int unsigned TotalWidth = ScaledWidth + 2;
  localparam int unsigned TrackShiftWidth = OffsetWidth + 1;  // o_t << 6 of an offset
  localparam int unsigned ParabolicScale = 5;  // 32 = 2**5
  localparam int unsigned DropBits = 15;  // reduced drops of the shared weights
  localparam int unsigned ReducedWidth = 16;  // reduced weights, set by the peak weight
  localparam int unsigned ReductionWidth = $clog2(DiffWidth);
  localparam int unsigned SharedSumWidth = 2 * ReducedWidth + 3;  // five 16 x 16 products
  localparam int unsigned NeighbourCount = $size(neighbourhood_t);
  localparam int unsigned PeakIndex = NeighbourCount / 2;
  localparam int unsigned HalfWidth = 16;  // one multiplier operand
  localparam int unsigned RatioParts = 3;
  localparam int unsigned RatioWidth = RatioParts * HalfWidth;  // count[0] / count[s_c], UQ16.32
  localparam int unsigned QuarterWidth = HalfWidth / 2;  // one operand of a half product
  localparam int unsigned ProductWidth = IntensityWidth + HalfWidth;
  localparam int unsigned HalfProductWidth = IntensityWidth + QuarterWidth;
  localparam int unsigned PartialWidth = ProductWidth + 1;
  localparam int unsigned SharedHalfWidth = ReducedWidth + QuarterWidth;  // one 16 x 8 product
  localparam int unsigned HalfSumWidth = SharedHalfWidth + 4;  // signed, five half products

  // STAGES
  typedef enum int unsigned {
    StageAccept,
    StageLow,
    StageDifference,
    StageLimit,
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

  typedef logic [WeightWidth-1:0] weight_t;
  typedef logic signed [LocalBinWidth-1:0] local_bin_t;
  typedef logic signed [DiffWidth-1:0] difference_t;
  typedef logic signed [NumeratorWidth-1:0] numerator_t;
  typedef logic [DeltaDivisorWidth-1:0] denominator_t;
  typedef logic [SqrtWidth-1:0] sigma_t;
  typedef logic [IntensityWidth-1:0] intensity_t;
  typedef logic [ConfidenceWidth-1:0] confidence_t;
  typedef logic [ReductionWidth-1:0] reduction_t;
  typedef logic [DropBits-1:0] reduced_drop_t;
  typedef logic [ReducedWidth-1:0] reduced_weight_t;
  typedef logic [SharedHalfWidth-1:0] shared_half_t;
  typedef logic signed [HalfSumWidth-1:0] half_sum_t;
  typedef logic signed [SharedSumWidth-1:0] shared_sum_t;

  // STAGE RECORDS
  // Each stage carries only the fields that a later stage or the output reads.
  typedef struct packed {
    item_e      kind;
    buffer_t    buffer;
    channel_t   channel;
    echo_t      echo;
    shift_t     shift;
    logic       windowed;
    logic       window;
    logic       saturated;
    logic       pileup_clamped;
    logic       ue;
    logic [2:0] echo_count;
  } item_t;

  typedef struct packed {
    item_t          item;
    bin_t           bin;
    neighbourhood_t neighbourhood;
    filtered_t      background;
    sigma_t         sigma;
  } accept_stage_t;

  // Low halves of the differences, each with its carry (set when no borrow)
  typedef logic [LowWidth:0] low_difference_t;

  typedef struct packed {
    item_t                                item;
    interp_e                              interp;
    sigma_t                               sigma;
    local_bin_t                           local_bin;
    neighbourhood_t                       neighbourhood;
    filtered_t                            background;
    low_difference_t                      rise_low;
    low_difference_t                      fall_low;
    low_difference_t                      slope_low;
    low_difference_t [NeighbourCount-1:0] above_low;
  } low_stage_t;

  typedef struct packed {
    item_t                        item;
    interp_e                      interp;
    sigma_t                       sigma;
    local_bin_t                   local_bin;
    difference_t                  rise;       // y[i] - y[i-1]
    difference_t                  fall;       // y[i] - y[i+1]
    difference_t                  slope;      // y[i+1] - y[i-1]
    weight_t [NeighbourCount-1:0] weight;
  } difference_stage_t;

  // The outer weights are capped at the peak weight here, and the drops and weights are reduced a
  // stage later.
  typedef struct packed {
    item_t                        item;
    interp_e                      interp;
    sigma_t                       sigma;
    local_bin_t                   local_bin;
    difference_t                  rise;
    difference_t                  fall;
    difference_t                  slope;
    weight_t [NeighbourCount-1:0] weight;
    reduction_t                   drop_shift;    // fewest bits that bring both drops below 2^15
    reduction_t                   weight_shift;  // fewest bits that bring w[0] below 2^16
  } limit_stage_t;

  typedef struct packed {
    item_t                                item;
    interp_e                              interp;
    sigma_t                               sigma;
    local_bin_t                           local_bin;
    intensity_t                           intensity;
    weight_t                              peak_weight;
    numerator_t                           numerator;
    denominator_t                         denominator;
    reduced_drop_t                        rise_reduced;
    reduced_drop_t                        fall_reduced;
    reduced_weight_t [NeighbourCount-1:0] weight_reduced;
  } partial_stage_t;

  typedef struct packed {
    item_t                             item;
    interp_e                           interp;
    sigma_t                            sigma;
    local_bin_t                        local_bin;
    intensity_t                        intensity;
    weight_t                           peak_weight;
    numerator_t                        numerator;
    denominator_t                      denominator;
    shared_half_t [NeighbourCount-1:0] shared_low;   // U[-2] .. U[2] by bits 7:0 of w'[j]
    shared_half_t [NeighbourCount-1:0] shared_high;  // the same by bits 15:8
  } centroid_stage_t;

  typedef struct packed {
    item_t        item;
    interp_e      interp;
    sigma_t       sigma;
    local_bin_t   local_bin;
    intensity_t   intensity;
    weight_t      peak_weight;
    numerator_t   numerator;
    denominator_t denominator;
    half_sum_t    moment_low;    // sum(j * U[j]) of the low halves
    half_sum_t    moment_high;   // the same of the high halves
    half_sum_t    negated_low;   // -sum(j * U[j]) of the low halves
    half_sum_t    negated_high;
    half_sum_t    total_low;     // sum(U[j]) of the low halves
    half_sum_t    total_high;
  } select_stage_t;

  // Magnitude and divide stages
  typedef struct packed {
    item_t                         item;
    sigma_t                        sigma;
    local_bin_t                    local_bin;
    intensity_t                    intensity;
    weight_t                       peak_weight;
    logic                          negative;
    logic [DeltaDividendWidth-1:0] magnitude;
    denominator_t                  denominator;
  } magnitude_stage_t;

  // Intensity scaling, one step per stage from the round stage on: the ratio, its three products
  // in 8-bit halves, the products joined, then two sums that each keep only the bits above 2^16 of
  // the one before. The last sum is floor(I * K / 2^32) before saturation.
  typedef enum logic [1:0] {
    ScaleNone,  // s_c = 0, I as it is
    ScaleZero,  // count[s_c] = 0
    ScaleRatio
  } scale_e;

  typedef logic [ProductWidth-1:0] product_t;
  typedef logic [HalfProductWidth-1:0] half_product_t;
  typedef logic [PartialWidth-1:0] partial_t;

  typedef struct packed {
    item_t                 item;
    local_bin_t            local_bin;
    intensity_t            intensity;
    confidence_t           confidence;
    logic                  negative;
    denominator_t          denominator;
    logic [DeltaWidth-1:0] delta_quotient;
    denominator_t          delta_remainder;
    scale_e                scale;
    logic [RatioWidth-1:0] ratio;            // floored, UQ16.32
    logic                  inexact;          // the ceiling is one more
  } round_stage_t;

  typedef struct packed {
    item_t                          item;
    local_bin_t                     local_bin;
    intensity_t                     intensity;
    confidence_t                    confidence;
    logic                           negative;
    logic [DeltaWidth-1:0]          delta_magnitude;
    scale_e                         scale;
    half_product_t [RatioParts-1:0] low_products;     // I times bits 7:0 of each ratio part
    half_product_t [RatioParts-1:0] high_products;    // I times bits 15:8 of each ratio part
  } delta_stage_t;

  typedef struct packed {
    item_t                        item;
    local_bin_t                   local_bin;
    intensity_t                   intensity;
    confidence_t                  confidence;
    logic signed [DeltaWidth-1:0] delta_offset;  // delta + 32
    scale_e                       scale;
    partial_t                     low_sum;       // I * ratio[15:0] + ceiling
    product_t [2:1]               products;
  } base_stage_t;

  typedef struct packed {
    item_t                             item;
    intensity_t                        intensity;
    confidence_t                       confidence;
    logic signed [ScaledWidth-1:0]     scaled;
    logic [DistanceWidth-1:0]          origin;        // window start in 1/64 tick
    offset_t                           offset;
    logic signed [TrackShiftWidth-1:0] raw_shift;     // -(o_t << 6) when aligned, else 0
    scale_e                            scale;
    partial_t                          middle_sum;    // (low_sum >> 16) + products[1]
    product_t                          high_product;
  } scale_stage_t;

  typedef struct packed {
    item_t                        item;
    intensity_t                   intensity;   // I before scaling
    scale_e                       scale;
    partial_t                     high_sum;    // (middle_sum >> 16) + high_product
    confidence_t                  confidence;
    logic signed [TotalWidth-1:0] raw;         // before the offset, less o_t << 6 if aligned
    logic signed [TotalWidth-1:0] total;
  } distance_stage_t;

  logic              [NumStages-1:0] valid_q;
  logic              [NumStages-1:0] ready;
  logic              [NumStages-1:0] load;
  logic                              divide_complete;

  accept_stage_t                     accept_q;
  low_stage_t                        low_q;
  low_stage_t                        low_d;
  difference_stage_t                 difference_q;
  difference_stage_t                 difference_d;
  limit_stage_t                      limit_q;
  limit_stage_t                      limit_d;
  partial_stage_t                    partial_q;
  partial_stage_t                    partial_d;
  centroid_stage_t                   centroid_q;
  centroid_stage_t                   centroid_d;
  select_stage_t                     select_q;
  select_stage_t                     select_d;
  magnitude_stage_t                  magnitude_q;
  magnitude_stage_t                  magnitude_d;
  magnitude_stage_t                  divide_q;
  round_stage_t                      round_q;
  round_stage_t                      round_d;
  delta_stage_t                      delta_q;
  delta_stage_t                      delta_d;
  base_stage_t                       base_q;
  base_stage_t                       base_d;
  scale_stage_t                      scale_q;
  scale_stage_t                      scale_d;
  distance_stage_t                   distance_q;
  distance_stage_t                   distance_d;

  // Each stage reads only some fields of the snapshot.
  /* verilator lint_off UNUSEDSIGNAL */
  snapshot_t                         accept_snapshot;
  snapshot_t                         output_snapshot;
  /* verilator lint_on UNUSEDSIGNAL */

  // FLOW
  logic                              active_q;  // no item is taken while in reset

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

  // Each ready is taken from the valid bits ahead of its stage and not from the next ready.
  // Synthesis kept the chained form as one gate per stage on the path from the output unit's
  // ready into the peak unit.
  for (genvar s = 0; s < NumStages - 1; s++) begin : gen_ready
    if (s > int'(StageDivide)) begin : gen_after
      assign ready[s] = !(&valid_q[NumStages-1:s]) || out_ready_i;
    end else begin : gen_before
      assign ready[s] = !(&valid_q[int'(StageDivide):s]) ||
          (divide_complete && ready[int'(StageDivide)+1]);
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

  assign in_ready_o = ready[0] && active_q;

  // The stage behind the divide stage also loads while the dividers run, and its valid bit
  // stays clear until they are done.
  assign load[0] = in_ready_o && in_valid_i;
  for (genvar s = 1; s < NumStages; s++) begin : gen_load
    assign load[s] = ready[s] && valid_q[s-1];
  end

  // Stage payloads carry no reset because their valid bits qualify them.
  always_ff @(posedge clk_i) begin
    if (load[StageAccept]) begin
      accept_q.item.kind           <= in_i.kind;
      accept_q.item.buffer         <= in_i.buffer;
      accept_q.item.channel        <= in_i.channel;
      accept_q.item.echo           <= in_i.echo;
      accept_q.item.shift          <= snapshots_i[in_i.buffer].shifts[in_i.channel];
      accept_q.item.windowed       <= in_i.windowed;
      accept_q.item.window         <= in_i.windowed && in_i.bin[BinWidth-1];
      accept_q.item.saturated      <= in_i.saturated;
      accept_q.item.pileup_clamped <= in_i.pileup_clamped;
      accept_q.item.ue             <= in_i.ue;
      accept_q.item.echo_count     <= in_i.echo_count;
      accept_q.bin                 <= in_i.bin;
      accept_q.neighbourhood       <= in_i.neighbourhood;
      accept_q.background          <= in_i.background;
      accept_q.sigma               <= in_i.sigma;
    end
    if (load[StageLow]) begin
      low_q <= low_d;
    end
    if (load[StageDifference]) begin
      difference_q <= difference_d;
    end
    if (load[StageLimit]) begin
      limit_q <= limit_d;
    end
    if (load[StagePartial]) begin
      partial_q <= partial_d;
    end
    if (load[StageCentroid]) begin
      centroid_q <= centroid_d;
    end
    if (load[StageSelect]) begin
      select_q <= select_d;
    end
    if (load[StageMagnitude]) begin
      magnitude_q <= magnitude_d;
    end
    if (load[StageDivide]) begin
      divide_q <= magnitude_q;
    end
    if (load[StageRound]) begin
      round_q <= round_d;
    end
    if (load[StageDelta]) begin
      delta_q <= delta_d;
    end
    if (load[StageBase]) begin
      base_q <= base_d;
    end
    if (load[StageScale]) begin
      scale_q <= scale_d;
    end
    if (load[StageDistance]) begin
      distance_q <= distance_d;
    end
  end

  // DIVIDERS
  logic [DeltaQuotientBits-1:0] delta_quotient;
  denominator_t delta_remainder;
  logic [ConfidenceDividendWidth-1:0] confidence_quotient;
  logic [RatioWidth-1:0] ratio_quotient;
  logic ratio_inexact;
  logic ratio_zero;

  lrp_range_divide #(
      .DividendWidth     (DeltaDividendWidth),
      .DivisorWidth      (DeltaDivisorWidth),
      .WeightWidth       (WeightWidth),
      .ConfidenceFracBits(ConfidenceFracBits),
      .QuotientBits      (DeltaQuotientBits)
  ) u_divide (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .load_i               (load[StageDivide]),
      .load_echo_i          (magnitude_q.item.kind == ItemEcho),
      .load_frame_end_i     (magnitude_q.item.kind == ItemFrameEnd),
      .valid_i              (valid_q[StageDivide]),
      .echo_i               (divide_q.item.kind == ItemEcho),
      .complete_o           (divide_complete),
      .magnitude_i          (divide_q.magnitude),
      .denominator_i        (divide_q.denominator),
      .peak_weight_i        (divide_q.peak_weight),
      .sigma_i              (divide_q.sigma),
      .buffer_i             (divide_q.item.buffer),
      .shift_i              (divide_q.item.shift),
      .counts_i             (frame_shots_i[divide_q.item.buffer].fired),
      .delta_quotient_o     (delta_quotient),
      .delta_remainder_o    (delta_remainder),
      .confidence_quotient_o(confidence_quotient),
      .ratio_quotient_o     (ratio_quotient),
      .ratio_inexact_o      (ratio_inexact),
      .ratio_zero_o         (ratio_zero)
  );

  // STAGE LOGIC
  assign accept_snapshot = snapshots_i[accept_q.item.buffer];
  assign output_snapshot = snapshots_i[base_q.item.buffer];

  // DIFFERENCES AND WEIGHTS
  // Each 41-bit difference takes two stages, the low half with its carry and then the high half,
  // so that the clamp of the weights fits behind it.
  function automatic low_difference_t low_difference(logic [LowWidth-1:0] minuend,
                                                     logic [LowWidth-1:0] subtrahend);
    return {1'b0, minuend} + {1'b0, ~subtrahend} + (LowWidth + 1)'(1);
  endfunction

  function automatic difference_t joined_difference(filtered_t minuend, filtered_t subtrahend,
                                                    low_difference_t low);
    logic [HighWidth-1:0] high;
    high = HighWidth'(minuend >>> LowWidth) + ~HighWidth'(subtrahend >>> LowWidth) +
        HighWidth'(low[LowWidth]);
    return {high, low[LowWidth-1:0]};
  endfunction

  always_comb begin
    low_d.item = accept_q.item;
    low_d.interp = accept_snapshot.profile.interp;
    low_d.sigma = accept_q.sigma;
    low_d.local_bin = LocalBinWidth'($signed({1'b0, accept_q.bin})) -
        LocalBinWidth'($signed({1'b0, accept_snapshot.kernel_meta.centre})) -
        (accept_q.item.window ? LocalBinWidth'(SegmentBins) : '0);
    low_d.neighbourhood = accept_q.neighbourhood;
    low_d.background = accept_q.background;
    low_d.rise_low = low_difference(
      accept_q.neighbourhood[PeakIndex][LowWidth-1:0],
      accept_q.neighbourhood[PeakIndex-1][LowWidth-1:0]
    );
    low_d.fall_low = low_difference(
      accept_q.neighbourhood[PeakIndex][LowWidth-1:0],
      accept_q.neighbourhood[PeakIndex+1][LowWidth-1:0]
    );
    low_d.slope_low = low_difference(
      accept_q.neighbourhood[PeakIndex+1][LowWidth-1:0],
      accept_q.neighbourhood[PeakIndex-1][LowWidth-1:0]
    );
    for (int n = 0; n < NeighbourCount; n++) begin
      low_d.above_low[n] = low_difference(accept_q.neighbourhood[n][LowWidth-1:0],
                                          accept_q.background[LowWidth-1:0]);
    end
  end

  always_comb begin
    difference_t above;
    difference_d.item = low_q.item;
    difference_d.interp = low_q.interp;
    difference_d.sigma = low_q.sigma;
    difference_d.local_bin = low_q.local_bin;
    difference_d.rise = joined_difference(low_q.neighbourhood[PeakIndex],
                                          low_q.neighbourhood[PeakIndex-1], low_q.rise_low);
    difference_d.fall = joined_difference(low_q.neighbourhood[PeakIndex],
                                          low_q.neighbourhood[PeakIndex+1], low_q.fall_low);
    difference_d.slope = joined_difference(low_q.neighbourhood[PeakIndex+1],
                                           low_q.neighbourhood[PeakIndex-1], low_q.slope_low);
    for (int n = 0; n < NeighbourCount; n++) begin
      above = joined_difference(low_q.neighbourhood[n], low_q.background, low_q.above_low[n]);
      difference_d.weight[n] = above < 0 ? '0 : WeightWidth'(above);
    end
  end

  // SHARED WEIGHT REDUCTION
  // Right shift that brings a non-negative value below 2^bits, from its leading one
  function automatic reduction_t reduction(logic [DiffWidth-1:0] value, int unsigned bits);
    reduction_t shift;
    shift = '0;
    for (int b = 0; b < DiffWidth; b++) begin
      if (b >= bits && value[b]) begin
        shift = reduction_t'(b - bits + 1);
      end
    end
    return shift;
  endfunction

  function automatic weight_t capped(weight_t weight, weight_t peak_weight);
    return weight > peak_weight ? peak_weight : weight;
  endfunction

  always_comb begin
    weight_t peak_weight;
    peak_weight = difference_q.weight[PeakIndex];
    limit_d.item = difference_q.item;
    limit_d.interp = difference_q.interp;
    limit_d.sigma = difference_q.sigma;
    limit_d.local_bin = difference_q.local_bin;
    limit_d.rise = difference_q.rise;
    limit_d.fall = difference_q.fall;
    limit_d.slope = difference_q.slope;
    limit_d.weight = difference_q.weight;
    limit_d.weight[PeakIndex-2] = capped(difference_q.weight[PeakIndex-2], peak_weight);
    limit_d.weight[PeakIndex+2] = capped(difference_q.weight[PeakIndex+2], peak_weight);
    limit_d.drop_shift = reduction($unsigned(difference_q.rise | difference_q.fall), DropBits);
    limit_d.weight_shift = reduction({1'b0, peak_weight}, ReducedWidth);
  end

  // PARTIAL SUMS
  always_comb begin
    weight_t peak_weight;
    peak_weight = limit_q.weight[PeakIndex];
    partial_d.item = limit_q.item;
    partial_d.interp = limit_q.interp;
    partial_d.sigma = limit_q.sigma;
    partial_d.local_bin = limit_q.local_bin;
    partial_d.peak_weight = peak_weight;
    partial_d.numerator = NumeratorWidth'(limit_q.slope) <<< ParabolicScale;
    partial_d.denominator = DeltaDivisorWidth'(limit_q.rise) + DeltaDivisorWidth'(limit_q.fall);
    partial_d.intensity = (peak_weight >> ValueFracBits) > WeightWidth'(CountMax)
        ? IntensityWidth'(CountMax) : IntensityWidth'(peak_weight >> ValueFracBits);

    partial_d.rise_reduced = reduced_drop_t'($unsigned(limit_q.rise) >> limit_q.drop_shift);
    partial_d.fall_reduced = reduced_drop_t'($unsigned(limit_q.fall) >> limit_q.drop_shift);
    for (int n = 0; n < NeighbourCount; n++) begin
      partial_d.weight_reduced[n] = reduced_weight_t'(limit_q.weight[n] >> limit_q.weight_shift);
    end
  end

  // DROP SUM COPIES
  // Each inner product of the shared weights loads its own copy of r' + f', because one register
  // driving three multipliers was their longest path. The keep attribute stops synthesis from
  // joining the copies again.
  localparam int unsigned InnerCount = 3;

  reduced_weight_t drop_sum;
  (* keep *)
  reduced_weight_t drop_sum_q[InnerCount];

  assign drop_sum = ReducedWidth'(partial_d.rise_reduced) + ReducedWidth'(partial_d.fall_reduced);

  always_ff @(posedge clk_i) begin
    if (load[StagePartial]) begin
      for (int k = 0; k < InnerCount; k++) begin
        drop_sum_q[k] <= drop_sum;
      end
    end
  end

  // CENTROID SUMS
  always_comb begin
    reduced_weight_t [NeighbourCount-1:0] multiplier;  // f', d, d, d, r'
    centroid_d.item         = partial_q.item;
    centroid_d.interp       = partial_q.interp;
    centroid_d.sigma        = partial_q.sigma;
    centroid_d.local_bin    = partial_q.local_bin;
    centroid_d.intensity    = partial_q.intensity;
    centroid_d.peak_weight  = partial_q.peak_weight;
    centroid_d.numerator    = partial_q.numerator;
    centroid_d.denominator  = partial_q.denominator;

    // Shared weight products in 16 x 8 halves
    multiplier[PeakIndex-2] = ReducedWidth'(partial_q.fall_reduced);
    multiplier[PeakIndex+2] = ReducedWidth'(partial_q.rise_reduced);
    for (int k = 0; k < InnerCount; k++) begin
      multiplier[PeakIndex-1+k] = drop_sum_q[k];
    end
    for (int n = 0; n < NeighbourCount; n++) begin
      centroid_d.shared_low[n] = SharedHalfWidth'(multiplier[n]) *
          SharedHalfWidth'(partial_q.weight_reduced[n][QuarterWidth-1:0]);
      centroid_d.shared_high[n] = SharedHalfWidth'(multiplier[n]) *
          SharedHalfWidth'(partial_q.weight_reduced[n][ReducedWidth-1:QuarterWidth]);
    end
  end

  // SELECT
  function automatic half_sum_t half_moment(shared_half_t [NeighbourCount-1:0] half);
    return HalfSumWidth'(half[PeakIndex+1]) - HalfSumWidth'(half[PeakIndex-1])
        + (HalfSumWidth'(half[PeakIndex+2]) <<< 1) - (HalfSumWidth'(half[PeakIndex-2]) <<< 1);
  endfunction

  function automatic half_sum_t half_negated(shared_half_t [NeighbourCount-1:0] half);
    return HalfSumWidth'(half[PeakIndex-1]) - HalfSumWidth'(half[PeakIndex+1])
        + (HalfSumWidth'(half[PeakIndex-2]) <<< 1) - (HalfSumWidth'(half[PeakIndex+2]) <<< 1);
  endfunction

  function automatic half_sum_t half_total(shared_half_t [NeighbourCount-1:0] half);
    half_sum_t total;
    total = '0;
    for (int n = 0; n < NeighbourCount; n++) begin
      total += HalfSumWidth'(half[n]);
    end
    return total;
  endfunction

  always_comb begin
    select_d.item = centroid_q.item;
    select_d.interp = centroid_q.interp;
    select_d.sigma = centroid_q.sigma;
    select_d.local_bin = centroid_q.local_bin;
    select_d.intensity = centroid_q.intensity;
    select_d.peak_weight = centroid_q.peak_weight;
    select_d.numerator = centroid_q.numerator;
    select_d.denominator = centroid_q.denominator;

    // Shared weight sums, kept in halves until the magnitude stage
    select_d.moment_low = half_moment(centroid_q.shared_low);
    select_d.moment_high = half_moment(centroid_q.shared_high);
    select_d.negated_low = half_negated(centroid_q.shared_low);
    select_d.negated_high = half_negated(centroid_q.shared_high);
    select_d.total_low = half_total(centroid_q.shared_low);
    select_d.total_high = half_total(centroid_q.shared_high);
  end

  // MAGNITUDE
  // A shared moment is joined twice, once negated, so that its magnitude is a choice by the
  // sign and needs no negate behind the join.
  function automatic shared_sum_t joined_sum(half_sum_t low, half_sum_t high);
    return SharedSumWidth'(low) + (SharedSumWidth'(high) <<< QuarterWidth);
  endfunction

  always_comb begin
    shared_sum_t  shared_moment;
    shared_sum_t  shared_negated;
    shared_sum_t  shared_magnitude;
    denominator_t shared_total;
    magnitude_d.item = select_q.item;
    magnitude_d.sigma = select_q.sigma;
    magnitude_d.local_bin = select_q.local_bin;
    magnitude_d.intensity = select_q.intensity;
    magnitude_d.peak_weight = select_q.peak_weight;
    shared_moment = joined_sum(select_q.moment_low, select_q.moment_high);
    shared_negated = joined_sum(select_q.negated_low, select_q.negated_high);
    shared_magnitude = shared_moment < 0 ? shared_negated : shared_moment;
    shared_total = DeltaDivisorWidth'($unsigned(select_q.total_low)) +
        (DeltaDivisorWidth'($unsigned(select_q.total_high)) << QuarterWidth);
    if (select_q.interp == InterpCentroid) begin
      magnitude_d.denominator = shared_total;
      magnitude_d.negative = shared_moment < 0;
      magnitude_d.magnitude = DeltaDividendWidth'($unsigned(shared_magnitude)) << SubBinFracBits;
    end else begin
      magnitude_d.denominator = select_q.denominator;
      magnitude_d.negative = select_q.numerator < 0;
      magnitude_d.magnitude = DeltaDividendWidth'(select_q.numerator < 0 ? -select_q.numerator :
          select_q.numerator);
    end
  end

  // ROUND AND RATIO
  always_comb begin
    round_d.item = divide_q.item;
    round_d.local_bin = divide_q.local_bin;
    round_d.intensity = divide_q.intensity;
    round_d.negative = divide_q.negative;
    round_d.denominator = divide_q.denominator;
    round_d.delta_quotient = DeltaWidth'(delta_quotient);
    round_d.delta_remainder = delta_remainder;
    if (divide_q.sigma == '0 || confidence_quotient > ConfidenceDividendWidth'(255)) begin
      round_d.confidence = '1;
    end else begin
      round_d.confidence = ConfidenceWidth'(confidence_quotient);
    end

    // The ratio is captured here, so its products start from registers. It is unknown until
    // the first ratio after reset and is used only for ScaleRatio.
    if (divide_q.item.shift == '0) begin
      round_d.scale = ScaleNone;
    end else if (ratio_zero) begin
      round_d.scale = ScaleZero;
    end else begin
      round_d.scale = ScaleRatio;
    end
    round_d.ratio   = ratio_quotient;
    round_d.inexact = ratio_inexact;
  end

  // MULTIPLICANDS
  // Every product loads its own copy of I, because one register driving all three products was
  // the unit's longest path. The keep attribute stops synthesis from joining the copies again.
  (* keep *)
  intensity_t multiplicand_q[RatioParts];

  always_ff @(posedge clk_i) begin
    if (load[StageRound]) begin
      for (int part = 0; part < RatioParts; part++) begin
        multiplicand_q[part] <= divide_q.intensity;
      end
    end
  end

  // DELTA AND INTENSITY PRODUCTS
  // The delta is rounded half away from zero, taken on the magnitude: up when twice the
  // remainder reaches the divisor.
  always_comb begin
    logic round_up;
    intensity_t ceiling;  // I when the ceiling is one more, else 0
    round_up = {round_q.delta_remainder, 1'b0} >= {1'b0, round_q.denominator};
    delta_d.item = round_q.item;
    delta_d.local_bin = round_q.local_bin;
    delta_d.intensity = round_q.intensity;
    delta_d.confidence = round_q.confidence;
    delta_d.negative = round_q.negative;
    delta_d.delta_magnitude = round_q.delta_quotient + DeltaWidth'(round_up);

    // With K = ceil((count[0] << 32) / count[s_c]) = Q + c, the scaled intensity is
    // floor((I * Q + c * I) / 2^32), exact for I and counts below 2^16. The ceiling term c * I
    // is one more row of the lowest product, which still fits because I * 255 + I < 2^24.
    delta_d.scale = round_q.scale;
    ceiling = round_q.inexact ? round_q.intensity : '0;
    for (int part = 0; part < RatioParts; part++) begin
      delta_d.low_products[part] = multiplicand_q[part] *
          round_q.ratio[part*HalfWidth+:QuarterWidth] +
          HalfProductWidth'(part == 0 ? ceiling : '0);
      delta_d.high_products[part] = multiplicand_q[part] *
          round_q.ratio[part*HalfWidth+QuarterWidth+:QuarterWidth];
    end
  end

  // SIGNED DELTA AND JOINED PRODUCTS
  always_comb begin
    product_t [RatioParts-1:0] products;
    for (int part = 0; part < RatioParts; part++) begin
      products[part] = ProductWidth'(delta_q.low_products[part]) +
          (ProductWidth'(delta_q.high_products[part]) << QuarterWidth);
    end
    base_d.item = delta_q.item;
    base_d.local_bin = delta_q.local_bin;
    base_d.intensity = delta_q.intensity;
    base_d.confidence = delta_q.confidence;
    base_d.delta_offset = (delta_q.negative ? -$signed(delta_q.delta_magnitude) : $signed(
                           delta_q.delta_magnitude)) + DeltaWidth'(1 << (SubBinFracBits - 1));
    base_d.scale = delta_q.scale;
    base_d.low_sum = PartialWidth'(products[0]);
    base_d.products = products[2:1];
  end

  // BASE AND SCALE
  // The ingress moved an aligned channel's events by o_t = (o + 32) >>> 6 whole ticks. Its
  // distance therefore adds only the remainder o - (o_t << 6), which is o[5:0] taken as signed,
  // and its track position takes o_t << 6 off the raw distance.
  always_comb begin
    logic signed [BaseWidth-1:0] base;
    logic [ZoomShiftWidth-1:0] zoom_shift;
    logic [BinShiftWidth-1:0] bin_shift;
    logic aligned;
    offset_t offset;
    offset_t remainder;
    aligned = output_snapshot.profile.spatial && !base_q.item.windowed;
    offset = output_snapshot.offsets[base_q.item.channel];
    remainder = offset_t'($signed(offset[SubBinFracBits-1:0]));
    zoom_shift = output_snapshot.profile.zoom_shift;
    bin_shift = output_snapshot.profile.bin_shift;
    base = (BaseWidth'(base_q.local_bin) <<< SubBinFracBits) + BaseWidth'(base_q.delta_offset);
    scale_d.item = base_q.item;
    scale_d.intensity = base_q.intensity;
    scale_d.confidence = base_q.confidence;
    scale_d.origin = base_q.item.windowed
        ? {output_snapshot.windows[base_q.item.channel][base_q.item.window].start,
           SubBinFracBits'(0)} : '0;
    scale_d.scaled = base_q.item.windowed ? ScaledWidth'(base) <<< zoom_shift
        : ScaledWidth'(base) <<< bin_shift;
    scale_d.offset = aligned ? remainder : offset;
    scale_d.raw_shift = aligned ? TrackShiftWidth'(remainder) - TrackShiftWidth'(offset) : '0;
    scale_d.scale = base_q.scale;
    scale_d.middle_sum = PartialWidth'(base_q.low_sum >> HalfWidth) +
        PartialWidth'(base_q.products[1]);
    scale_d.high_product = base_q.products[2];
  end

  // DISTANCE
  always_comb begin
    distance_d.item = scale_q.item;
    distance_d.intensity = scale_q.intensity;
    distance_d.scale = scale_q.scale;
    distance_d.high_sum = PartialWidth'(scale_q.middle_sum >> HalfWidth) +
        PartialWidth'(scale_q.high_product);
    distance_d.confidence = scale_q.confidence;
    distance_d.raw = TotalWidth'(scale_q.scaled) + TotalWidth'({1'b0, scale_q.origin}) +
        TotalWidth'(scale_q.raw_shift);
    distance_d.total = TotalWidth'(scale_q.scaled) + TotalWidth'({1'b0, scale_q.origin}) +
        TotalWidth'(scale_q.offset);
  end

  // OUTPUT
  point_item_t point;

  always_comb begin
    point                = '0;
    point.kind           = distance_q.item.kind;
    point.buffer         = distance_q.item.buffer;
    point.channel        = distance_q.item.channel;
    point.echo           = distance_q.item.echo;
    point.windowed       = distance_q.item.windowed;
    point.window         = distance_q.item.window;
    point.saturated      = distance_q.item.saturated;
    point.pileup_clamped = distance_q.item.pileup_clamped;
    point.ue             = distance_q.item.ue;
    point.echo_count     = distance_q.item.echo_count;
    if (distance_q.item.kind == ItemEcho) begin
      point.raw_intensity = distance_q.intensity;
      point.confidence    = distance_q.confidence;
      unique case (distance_q.scale)
        ScaleNone: point.intensity = distance_q.intensity;
        ScaleZero: point.intensity = '0;
        default: begin
          if (distance_q.high_sum[PartialWidth-1:IntensityWidth] != '0) begin
            point.intensity = '1;
          end else begin
            point.intensity = distance_q.high_sum[IntensityWidth-1:0];
          end
        end
      endcase
      if (distance_q.total < 0) begin
        point.distance = '0;
      end else if (distance_q.total > TotalWidth'((1 << DistanceWidth) - 1)) begin
        point.distance = '1;
      end else begin
        point.distance = DistanceWidth'(distance_q.total);
      end

      // Track position in whole ticks
      if (distance_q.raw < 0) begin
        point.position = '0;
      end else if ((distance_q.raw >>> SubBinFracBits) > TotalWidth'((1 << TickWidth) - 1)) begin
        point.position = '1;
      end else begin
        point.position = distance_q.raw[SubBinFracBits+:TickWidth];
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
  // A candidate is above its left neighbour and not below its right one, so neither drop is
  // negative.
  `LRP_ASSERT(
      DropsNotNegative,
      valid_q[StageDifference] && difference_q.item.kind == ItemEcho |-> difference_q.rise > 0 && difference_q.fall >= 0,
      clk_i, rst_ni)

`ifndef SYNTHESIS
  // The reduced drops and weights keep their leading one and lose only low bits.
  logic [DiffWidth-1:0] limit_drops;
  logic                 limit_fits;

  assign limit_drops = $unsigned(limit_q.rise | limit_q.fall) >> limit_q.drop_shift;
  assign limit_fits = limit_drops < (1 << DropBits) &&
      (limit_q.weight[PeakIndex] >> limit_q.weight_shift) < (1 << ReducedWidth);

  `LRP_ASSERT(ReducedFit, valid_q[StageLimit] && limit_q.item.kind == ItemEcho |-> limit_fits,
              clk_i, rst_ni)
  `LRP_ASSERT(
      SharedDivisorPositive,
      valid_q[StagePartial] && partial_q.item.kind == ItemEcho && partial_q.interp == InterpCentroid |-> drop_sum_q[1] != '0 && partial_q.weight_reduced[PeakIndex] != '0,
      clk_i, rst_ni)

  // The distance stage sees the frame's offset exactly, unless the ingress aligned the channel.
  /* verilator lint_off UNUSEDSIGNAL */
  snapshot_t scale_snapshot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      scale_aligned;
  offset_t   scale_offset;

  assign scale_snapshot = snapshots_i[scale_q.item.buffer];
  assign scale_aligned  = scale_snapshot.profile.spatial && !scale_q.item.windowed;
  assign scale_offset   = scale_snapshot.offsets[scale_q.item.channel];

  `LRP_ASSERT(UnalignedOffset,
              valid_q[StageScale] && !scale_aligned |-> scale_q.offset == scale_offset, clk_i,
              rst_ni)
  `LRP_ASSERT(UnalignedRaw, valid_q[StageScale] && !scale_aligned |-> scale_q.raw_shift == '0,
              clk_i, rst_ni)
  `LRP_ASSERT(AlignedRemainder,
              valid_q[StageScale] && scale_aligned |-> scale_q.offset >= -32 && scale_q.offset < 32,
              clk_i, rst_ni)
  `LRP_ASSERT(
      AlignedSum,
      valid_q[StageScale] && scale_aligned |-> TrackShiftWidth'(scale_q.offset) - scale_q.raw_shift == TrackShiftWidth'(scale_offset),
      clk_i, rst_ni)
`endif
  `LRP_ASSERT_KNOWN(OutValidKnown, out_valid_o, clk_i, rst_ni)
  `LRP_ASSERT_KNOWN(InReadyKnown, in_ready_o, clk_i, rst_ni)

endmodule
