// Ambient and variance levels and flags of one filtered channel, one partial product per cycle.
module lrp_spatial_level
  import lrp_pkg::*;
#(
    parameter int unsigned Slots = RingSlots,
    localparam int unsigned SlotWidth = $clog2(Slots),
    localparam int unsigned NumNeighbours = 8
) (
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    input  logic                                                  start_i,
    input  logic                                                  filtered_i,
    input  logic          [     NumNeighbours-1:0]                present_i,
    input  logic          [     NumNeighbours-1:0][SlotWidth-1:0] slots_i,
    input  logic          [SpatialWeightWidth-1:0]                weight_centre_i,
    input  logic          [SpatialWeightWidth-1:0]                weight_edge_i,
    input  logic          [SpatialWeightWidth-1:0]                weight_corner_i,
    input  channel_info_t                                         own_i,
    input  ambient_t      [             Slots-1:0]                slot_ambients_i,
    input  logic          [             Slots-1:0]                slot_saturated_i,
    input  logic          [             Slots-1:0]                slot_clamped_i,
    input  logic          [             Slots-1:0]                slot_ue_i,
    output logic                                                  idle_o,
    output logic                                                  done_o,
    input  logic                                                  accept_i,
    output channel_info_t                                         result_o
);
  `include "lrp_assert.svh"

  localparam int unsigned NumTerms = NumNeighbours + 1;  // centre first
  localparam int unsigned TermWidth = $clog2(NumTerms);
  localparam int unsigned WeightSumWidth = 12;  // W_c, at most 255 x 9
  localparam int unsigned SquareWidth = 2 * WeightSumWidth;
  localparam int unsigned ChunkWidth = 17;  // half of an ambient level
  localparam int unsigned DigitWidth = 12;  // half of a squared weight
  localparam int unsigned ProductWidth = ChunkWidth + DigitWidth;
  localparam int unsigned AccWidth = 58;  // sum of W^2 a below 2^57
  localparam int unsigned HalfWidth = AccWidth / 2;
  localparam int unsigned StepWidth = TermWidth + 2;
  localparam int unsigned LastStep = NumTerms * 4 - 1;
  localparam int unsigned LevelShift = SpatialWeightFracBits;
  localparam int unsigned VarianceShift = 2 * SpatialWeightFracBits;
  localparam int unsigned TallyWidth = 3;
  localparam logic [NumNeighbours-1:0] EdgeMask = 8'b0101_1010;
  localparam ambient_t AmbientMax = '1;

  typedef enum logic [2:0] {
    StateIdle,
    StateWeights,
    StateSquares,
    StateSteps,
    StateDrain,
    StateLow,
    StateHigh,
    StateDone
  } state_e;

  typedef logic [SpatialWeightWidth-1:0] weight_t;
  typedef logic [AccWidth-1:0] acc_t;

  state_e state_q;
  logic [StepWidth-1:0] step_q;
  logic clamp_level;
  logic clamp_variance;

  // CHANNEL
  channel_info_t own_q;
  logic [NumNeighbours-1:0] present_q;
  logic [NumNeighbours-1:0][SlotWidth-1:0] slots_q;
  weight_t weight_centre_q;
  weight_t weight_edge_q;
  weight_t weight_corner_q;
  logic [WeightSumWidth-1:0] centre_weight_q;  // W_c
  logic [SquareWidth-1:0] centre_square_q;
  logic [SquareWidth-1:0] edge_square_q;
  logic [SquareWidth-1:0] corner_square_q;
  logic saturated_q;
  logic clamped_q;
  logic ue_q;
  logic [TallyWidth-1:0] absent_edges;
  logic [TallyWidth-1:0] absent_corners;
  logic [NumNeighbours-1:0] weighted;
  logic neighbours_saturated;
  logic neighbours_clamped;
  logic neighbours_ue;

  assign absent_edges   = TallyWidth'(4) - TallyWidth'($countones(present_q & EdgeMask));
  assign absent_corners = TallyWidth'(4) - TallyWidth'($countones(present_q & ~EdgeMask));

  // Flags come only from present neighbours with a nonzero weight
  always_comb begin
    neighbours_saturated = 1'b0;
    neighbours_clamped   = 1'b0;
    neighbours_ue        = 1'b0;
    for (int position = 0; position < NumNeighbours; position++) begin
      weighted[position] = present_q[position] &&
          (EdgeMask[position] ? weight_edge_q != '0 : weight_corner_q != '0);
      for (int slot = 0; slot < Slots; slot++) begin
        if (weighted[position] && slots_q[position] == SlotWidth'(slot)) begin
          neighbours_saturated = neighbours_saturated || slot_saturated_i[slot];
          neighbours_clamped   = neighbours_clamped || slot_clamped_i[slot];
          neighbours_ue        = neighbours_ue || slot_ue_i[slot];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i && state_q == StateIdle) begin
      own_q           <= own_i;
      present_q       <= filtered_i ? present_i : '0;
      slots_q         <= slots_i;
      weight_centre_q <= weight_centre_i;
      weight_edge_q   <= weight_edge_i;
      weight_corner_q <= weight_corner_i;
    end
    if (state_q == StateWeights) begin
      centre_weight_q <= WeightSumWidth'(weight_centre_q) +
          WeightSumWidth'(weight_edge_q) * WeightSumWidth'(absent_edges) +
          WeightSumWidth'(weight_corner_q) * WeightSumWidth'(absent_corners);
      saturated_q <= own_q.saturated || neighbours_saturated;
      clamped_q <= own_q.pileup_clamped || neighbours_clamped;
      ue_q <= own_q.ue || neighbours_ue;
    end
    if (state_q == StateSquares) begin
      centre_square_q <= SquareWidth'(centre_weight_q) * SquareWidth'(centre_weight_q);
      edge_square_q   <= SquareWidth'(weight_edge_q) * SquareWidth'(weight_edge_q);
      corner_square_q <= SquareWidth'(weight_corner_q) * SquareWidth'(weight_corner_q);
    end
  end

  // STEPS
  // Step s takes term s >> 2, ambient half s[0] and squared-weight half s[1]. The level sum
  // needs only the low half of the weight, so it skips odd digits.
  logic [TermWidth-1:0] term;
  logic [SlotWidth-1:0] term_slot;
  logic term_edge;
  logic term_present;
  logic [WeightSumWidth-1:0] term_weight;
  logic [SquareWidth-1:0] term_square;
  ambient_t term_ambient;
  logic step_chunk;
  logic step_digit;

  assign term       = TermWidth'(step_q >> 2);
  assign step_chunk = step_q[0];
  assign step_digit = step_q[1];

  always_comb begin
    term_slot    = '0;
    term_edge    = 1'b0;
    term_present = 1'b0;
    for (int position = 0; position < NumNeighbours; position++) begin
      if (term == TermWidth'(position + 1)) begin
        term_slot    = slots_q[position];
        term_edge    = EdgeMask[position];
        term_present = present_q[position];
      end
    end

    if (term == '0) begin
      term_weight = centre_weight_q;
      term_square = centre_square_q;
    end else if (!term_present) begin
      term_weight = '0;
      term_square = '0;
    end else if (term_edge) begin
      term_weight = WeightSumWidth'(weight_edge_q);
      term_square = edge_square_q;
    end else begin
      term_weight = WeightSumWidth'(weight_corner_q);
      term_square = corner_square_q;
    end

    // An absent term reads zero rather than a slot that may never have been written
    term_ambient = own_q.ambient;
    if (term != '0) begin
      term_ambient = '0;
      for (int slot = 0; slot < Slots; slot++) begin
        if (term_present && term_slot == SlotWidth'(slot)) begin
          term_ambient = slot_ambients_i[slot];
        end
      end
    end
  end

  // FETCH AND MULTIPLY
  logic fetch_valid_q;
  logic [ChunkWidth-1:0] chunk_q;
  logic [WeightSumWidth-1:0] level_digit_q;
  logic [DigitWidth-1:0] variance_digit_q;
  logic chunk_high_q;
  logic digit_high_q;
  logic product_valid_q;
  logic [ProductWidth-1:0] level_product_q;
  logic [ProductWidth-1:0] variance_product_q;
  logic product_chunk_high_q;
  logic product_digit_high_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_valid_q   <= 1'b0;
      product_valid_q <= 1'b0;
    end else begin
      fetch_valid_q   <= state_q == StateSteps;
      product_valid_q <= fetch_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    chunk_q <= step_chunk ? ChunkWidth'(term_ambient >> ChunkWidth) : term_ambient[ChunkWidth-1:0];
    level_digit_q <= step_digit ? '0 : term_weight;
    variance_digit_q <= step_digit ? term_square[SquareWidth-1:DigitWidth] :
        term_square[DigitWidth-1:0];
    chunk_high_q <= step_chunk;
    digit_high_q <= step_digit;

    level_product_q <= ProductWidth'(level_digit_q) * ProductWidth'(chunk_q);
    variance_product_q <= ProductWidth'(variance_digit_q) * ProductWidth'(chunk_q);
    product_chunk_high_q <= chunk_high_q;
    product_digit_high_q <= digit_high_q;
  end

  // CARRY-SAVE ACCUMULATORS
  // One full-adder level per cycle, so the 58-bit sums need no carry chain until the end.
  acc_t level_sum_q;
  acc_t level_carry_q;
  acc_t variance_sum_q;
  acc_t variance_carry_q;
  acc_t level_addend;
  acc_t variance_addend;

  assign level_addend = acc_t'(level_product_q) << (product_chunk_high_q ? ChunkWidth : 0);
  assign variance_addend = acc_t'(variance_product_q) <<
      ((product_chunk_high_q ? ChunkWidth : 0) + (product_digit_high_q ? DigitWidth : 0));

  always_ff @(posedge clk_i) begin
    if (state_q == StateSquares) begin
      level_sum_q      <= '0;
      level_carry_q    <= '0;
      variance_sum_q   <= '0;
      variance_carry_q <= '0;
    end else if (product_valid_q) begin
      level_sum_q <= level_sum_q ^ level_carry_q ^ level_addend;
      level_carry_q    <= ((level_sum_q & level_carry_q) | (level_sum_q & level_addend) |
                           (level_carry_q & level_addend)) << 1;
      variance_sum_q <= variance_sum_q ^ variance_carry_q ^ variance_addend;
      variance_carry_q <= ((variance_sum_q & variance_carry_q) |
                           (variance_sum_q & variance_addend) |
                           (variance_carry_q & variance_addend)) << 1;
    end
  end

  // RESOLVE
  logic [HalfWidth:0] level_low_q;
  logic [HalfWidth:0] variance_low_q;
  logic [HalfWidth-1:0] level_high;
  logic [HalfWidth-1:0] variance_high;
  logic [AccWidth-1:LevelShift] level_q;
  logic [AccWidth-1:VarianceShift] variance_q;

  assign level_high = level_sum_q[AccWidth-1:HalfWidth] + level_carry_q[AccWidth-1:HalfWidth] +
      HalfWidth'(level_low_q[HalfWidth]);
  assign variance_high = variance_sum_q[AccWidth-1:HalfWidth] +
      variance_carry_q[AccWidth-1:HalfWidth] + HalfWidth'(variance_low_q[HalfWidth]);

  always_ff @(posedge clk_i) begin
    if (state_q == StateLow) begin
      level_low_q <= (HalfWidth + 1)'(level_sum_q[HalfWidth-1:0]) +
          (HalfWidth + 1)'(level_carry_q[HalfWidth-1:0]);
      variance_low_q <= (HalfWidth + 1)'(variance_sum_q[HalfWidth-1:0]) +
          (HalfWidth + 1)'(variance_carry_q[HalfWidth-1:0]);
    end
    if (state_q == StateHigh) begin
      level_q    <= {level_high, level_low_q[HalfWidth-1:LevelShift]};
      variance_q <= {variance_high, variance_low_q[HalfWidth-1:VarianceShift]};
    end
  end

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StateIdle;
      step_q  <= '0;
    end else begin
      unique case (state_q)
        StateIdle: begin
          if (start_i) begin
            state_q <= filtered_i ? StateWeights : StateDone;
          end
        end
        StateWeights: state_q <= StateSquares;
        StateSquares: begin
          state_q <= StateSteps;
          step_q  <= '0;
        end
        StateSteps: begin
          step_q <= step_q + 1'b1;
          if (step_q == StepWidth'(LastStep)) begin
            state_q <= StateDrain;
          end
        end
        StateDrain: begin
          if (!fetch_valid_q && !product_valid_q) begin
            state_q <= StateLow;
          end
        end
        StateLow: state_q <= StateHigh;
        StateHigh: state_q <= StateDone;
        StateDone: begin
          if (accept_i) begin
            state_q <= StateIdle;
          end
        end
        default: state_q <= StateIdle;
      endcase
    end
  end

  // RESULT
  logic filtered_q;

  always_ff @(posedge clk_i) begin
    if (start_i && state_q == StateIdle) begin
      filtered_q <= filtered_i;
    end
  end

  assign clamp_level    = level_q[AccWidth-1:AmbientWidth+LevelShift] != '0;
  assign clamp_variance = variance_q[AccWidth-1:AmbientWidth+VarianceShift] != '0;

  always_comb begin
    result_o = own_q;
    result_o.ambient_var = own_q.ambient;
    if (filtered_q) begin
      result_o.ambient = clamp_level ? AmbientMax : level_q[LevelShift+:AmbientWidth];
      result_o.ambient_var = clamp_variance ? AmbientMax : variance_q[VarianceShift+:AmbientWidth];
      result_o.saturated = saturated_q;
      result_o.pileup_clamped = clamped_q;
      result_o.ue = ue_q;
    end
  end

  assign idle_o = state_q == StateIdle;
  assign done_o = state_q == StateDone;

  // ASSERTIONS
  `LRP_ASSERT_INIT(SquareFitsTwoDigits, SquareWidth == 2 * DigitWidth)
  `LRP_ASSERT_INIT(AmbientFitsTwoChunks, AmbientWidth == 2 * ChunkWidth)
  `LRP_ASSERT_INIT(AccumulatorSplits, AccWidth == 2 * HalfWidth)
  `LRP_ASSERT(StartOnlyWhenIdle, start_i |-> state_q == StateIdle, clk_i, rst_ni)
  `LRP_ASSERT(AcceptOnlyWhenDone, accept_i |-> state_q == StateDone, clk_i, rst_ni)
  `LRP_ASSERT(CentreWeightInRange, state_q == StateSquares |-> centre_weight_q <= 12'd2295, clk_i,
              rst_ni)
  `LRP_ASSERT_KNOWN(StateKnown, state_q, clk_i, rst_ni)

  // COVER
`ifndef SYNTHESIS
  logic [NumNeighbours-1:0] present_ue;

  always_comb begin
    for (int position = 0; position < NumNeighbours; position++) begin
      present_ue[position] = present_q[position] && slot_ue_i[slots_q[position]];
    end
  end

  `LRP_COVER(UeFromNeighbour, state_q == StateSquares && ue_q && !own_q.ue, clk_i, rst_ni)
  `LRP_COVER(UeOfUnweightedNeighbour,
             state_q == StateSquares && !ue_q && (present_ue & ~weighted) != '0, clk_i, rst_ni)
`endif

endmodule
