// Gated weighted sum of a channel's group and its eight neighbours, four bins per cycle.
module lrp_spatial_sum
  import lrp_pkg::*;
#(
    parameter int unsigned TagWidth = 1,
    parameter int unsigned GateLevelWidth = 21,
    localparam int unsigned NumNeighbours = 8,
    localparam int unsigned Latency = 7
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                                              advance_i,
    input  logic                                              valid_i,
    input  value_t [      BinsPerGroup-1:0]                   centre_i,
    input  value_t [     NumNeighbours-1:0][BinsPerGroup-1:0] neighbours_i,
    input  logic   [     NumNeighbours-1:0]                   present_i,
    input  logic                                              filtered_i,
    input  logic                                              gate_enable_i,
    input  logic   [    GateLevelWidth-1:0]                   gate_level_i,
    input  logic   [SpatialWeightWidth-1:0]                   weight_centre_i,
    input  logic   [SpatialWeightWidth-1:0]                   weight_edge_i,
    input  logic   [SpatialWeightWidth-1:0]                   weight_corner_i,
    input  logic   [          TagWidth-1:0]                   tag_i,
    output logic                                              valid_o,
    output value_t [      BinsPerGroup-1:0]                   values_o,
    output logic                                              clamped_o,
    output logic                                              gated_o,
    output logic   [          TagWidth-1:0]                   tag_o
);
  `include "lrp_assert.svh"

  localparam int unsigned EdgeCount = 4;
  localparam int unsigned TallyWidth = $clog2(EdgeCount + 1);
  localparam int unsigned LimitWidth = ValueWidth + 2;  // 2 x + G
  localparam int unsigned PairWidth = ValueWidth + 1;
  localparam int unsigned GroupSumWidth = ValueWidth + 2;  // E and K
  localparam int unsigned WeightSumWidth = 12;  // w[i], at most 255 x 9
  localparam int unsigned LowWidth = 13;  // low part of every multiplicand
  localparam int unsigned CentreHighWidth = ValueWidth - LowWidth;
  localparam int unsigned GroupHighWidth = GroupSumWidth - LowWidth;
  localparam int unsigned PartialWidth = WeightSumWidth + LowWidth;
  localparam int unsigned PartSumWidth = PartialWidth + 1;
  localparam int unsigned JoinedWidth = PartSumWidth + 1;
  localparam int unsigned RoundBits = 4;  // y has 12 fraction bits, values 8
  localparam int unsigned Rounding = 1 << (RoundBits - 1);
  localparam int unsigned NumHalves = 2;
  localparam int unsigned LowHalf = 0;
  localparam int unsigned HighHalf = 1;
  localparam int unsigned IdentityWeight = 1 << SpatialWeightFracBits;
  localparam int unsigned KeptLowBits = LowWidth - RoundBits;
  localparam int unsigned KeptHighBits = ValueWidth - KeptLowBits;
  localparam logic [ValueWidth-1:0] ValueMax = '1;

  // Positions NW, N, NE, W, E, SW, S, SE
  localparam logic [NumNeighbours-1:0] EdgeMask = 8'b0101_1010;
  localparam int unsigned EdgePairs[2][2] = '{'{1, 6}, '{3, 4}};
  localparam int unsigned CornerPairs[2][2] = '{'{0, 2}, '{5, 7}};

  typedef value_t [BinsPerGroup-1:0] word_t;
  typedef logic [SpatialWeightWidth-1:0] weight_t;

  typedef struct packed {
    logic [TagWidth-1:0] tag;
    weight_t             weight_centre;
    weight_t             weight_edge;
    weight_t             weight_corner;
  } meta_t;

  // STAGE VALIDS AND META
  logic [Latency:1] valid_q;
  meta_t meta_in;
  meta_t meta_q[Latency];

  // Unfiltered channels take identity weights, which give x' = x
  always_comb begin
    meta_in.tag           = tag_i;
    meta_in.weight_centre = filtered_i ? weight_centre_i : weight_t'(IdentityWeight);
    meta_in.weight_edge   = filtered_i ? weight_edge_i : '0;
    meta_in.weight_corner = filtered_i ? weight_corner_i : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (advance_i) begin
      valid_q <= {valid_q[Latency-1:1], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      meta_q[0] <= meta_in;
      for (int stage = 1; stage < Latency; stage++) begin
        meta_q[stage] <= meta_q[stage-1];
      end
    end
  end

  // STAGE 1: GATE LIMIT
  word_t                                     centre_1_q;
  word_t [NumNeighbours-1:0]                 neighbours_1_q;
  logic  [NumNeighbours-1:0]                 present_1_q;
  logic                                      gate_enable_1_q;
  logic  [ BinsPerGroup-1:0][LimitWidth-1:0] limit_1_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      centre_1_q      <= centre_i;
      neighbours_1_q  <= neighbours_i;
      present_1_q     <= filtered_i ? present_i : '0;
      gate_enable_1_q <= gate_enable_i;
      for (int lane = 0; lane < BinsPerGroup; lane++) begin
        limit_1_q[lane] <= {1'b0, centre_i[lane], 1'b0} + LimitWidth'(gate_level_i);
      end
    end
  end

  // STAGE 2: GATE COMPARES
  // 32 compares per cycle. A gated or absent neighbour enters the sums as zero.
  word_t [NumNeighbours-1:0]                    used_2_q;
  logic  [ BinsPerGroup-1:0][NumNeighbours-1:0] use_2_q;
  word_t                                        centre_2_q;
  logic                                         gated_2_q;
  logic  [ BinsPerGroup-1:0][NumNeighbours-1:0] use_bits;
  logic  [ BinsPerGroup-1:0][NumNeighbours-1:0] bright;

  always_comb begin
    for (int lane = 0; lane < BinsPerGroup; lane++) begin
      for (int position = 0; position < NumNeighbours; position++) begin
        bright[lane][position] = gate_enable_1_q &&
            LimitWidth'(neighbours_1_q[position][lane]) > limit_1_q[lane];
        use_bits[lane][position] = present_1_q[position] && !bright[lane][position];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      centre_2_q <= centre_1_q;
      use_2_q    <= use_bits;
      gated_2_q  <= |(bright & {BinsPerGroup{present_1_q}});
      for (int position = 0; position < NumNeighbours; position++) begin
        for (int lane = 0; lane < BinsPerGroup; lane++) begin
          used_2_q[position][lane] <= use_bits[lane][position] ?
              neighbours_1_q[position][lane] : '0;
        end
      end
    end
  end

  // STAGE 3: PAIR SUMS AND COUNTS
  logic  [BinsPerGroup-1:0][           1:0][PairWidth-1:0] edge_pairs_3_q;
  logic  [BinsPerGroup-1:0][           1:0][PairWidth-1:0] corner_pairs_3_q;
  logic  [BinsPerGroup-1:0][TallyWidth-1:0]                absent_edges_3_q;
  logic  [BinsPerGroup-1:0][TallyWidth-1:0]                absent_corners_3_q;
  word_t                                                   centre_3_q;
  logic                                                    gated_3_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      centre_3_q <= centre_2_q;
      gated_3_q  <= gated_2_q;
      for (int lane = 0; lane < BinsPerGroup; lane++) begin
        for (int pair = 0; pair < 2; pair++) begin
          edge_pairs_3_q[lane][pair] <= PairWidth'(used_2_q[EdgePairs[pair][0]][lane]) +
              PairWidth'(used_2_q[EdgePairs[pair][1]][lane]);
          corner_pairs_3_q[lane][pair] <= PairWidth'(used_2_q[CornerPairs[pair][0]][lane]) +
              PairWidth'(used_2_q[CornerPairs[pair][1]][lane]);
        end
        absent_edges_3_q[lane] <= TallyWidth'(EdgeCount) - TallyWidth'($countones(
            use_2_q[lane] & EdgeMask
        ));
        absent_corners_3_q[lane] <= TallyWidth'(EdgeCount) - TallyWidth'($countones(
            use_2_q[lane] & ~EdgeMask
        ));
      end
    end
  end

  // STAGE 4: GROUP SUMS AND THE CENTRE WEIGHT
  logic    [BinsPerGroup-1:0][ GroupSumWidth-1:0] edges_4_q;
  logic    [BinsPerGroup-1:0][ GroupSumWidth-1:0] corners_4_q;
  logic    [BinsPerGroup-1:0][WeightSumWidth-1:0] weight_4_q       [   NumHalves];
  word_t                                          centre_4_q;
  logic                                           gated_4_q;

  // Every lane and half loads its own copy of the weights, so a weight bit drives only one
  // multiplier. The keep attribute stops synthesis from joining the equal copies again.
  (* keep *)weight_t                                        edge_weight_4_q  [BinsPerGroup] [NumHalves];
  (* keep *)weight_t                                        corner_weight_4_q[BinsPerGroup] [NumHalves];

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      centre_4_q <= centre_3_q;
      gated_4_q  <= gated_3_q;
      for (int lane = 0; lane < BinsPerGroup; lane++) begin
        edges_4_q[lane] <= GroupSumWidth'(edge_pairs_3_q[lane][0]) +
            GroupSumWidth'(edge_pairs_3_q[lane][1]);
        corners_4_q[lane] <= GroupSumWidth'(corner_pairs_3_q[lane][0]) +
            GroupSumWidth'(corner_pairs_3_q[lane][1]);
        for (int half = 0; half < NumHalves; half++) begin
          weight_4_q[half][lane] <= WeightSumWidth'(meta_q[2].weight_centre) +
              WeightSumWidth'(meta_q[2].weight_edge) * WeightSumWidth'(absent_edges_3_q[lane]) +
              WeightSumWidth'(meta_q[2].weight_corner) *
              WeightSumWidth'(absent_corners_3_q[lane]);
          edge_weight_4_q[lane][half] <= meta_q[2].weight_edge;
          corner_weight_4_q[lane][half] <= meta_q[2].weight_corner;
        end
      end
    end
  end

  // STAGE 5: PARTIAL PRODUCTS
  // Each of the twelve products is split at bit 13 of its value, so no multiplier is wider
  // than 12 x 15 bits and the two halves stay apart until stage 7.
  localparam int unsigned NumParts = 3;  // centre, edges, corners
  logic [BinsPerGroup-1:0][NumParts-1:0][PartialWidth-1:0] low_5_q;
  logic [BinsPerGroup-1:0][NumParts-1:0][PartialWidth-1:0] high_5_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      for (int lane = 0; lane < BinsPerGroup; lane++) begin
        low_5_q[lane][0] <= PartialWidth'(weight_4_q[LowHalf][lane]) *
            PartialWidth'(centre_4_q[lane][LowWidth-1:0]);
        high_5_q[lane][0] <= PartialWidth'(weight_4_q[HighHalf][lane]) *
            PartialWidth'(centre_4_q[lane][ValueWidth-1:LowWidth]);
        low_5_q[lane][1] <= PartialWidth'(edge_weight_4_q[lane][LowHalf]) *
            PartialWidth'(edges_4_q[lane][LowWidth-1:0]);
        high_5_q[lane][1] <= PartialWidth'(edge_weight_4_q[lane][HighHalf]) *
            PartialWidth'(edges_4_q[lane][GroupSumWidth-1:LowWidth]);
        low_5_q[lane][2] <= PartialWidth'(corner_weight_4_q[lane][LowHalf]) *
            PartialWidth'(corners_4_q[lane][LowWidth-1:0]);
        high_5_q[lane][2] <= PartialWidth'(corner_weight_4_q[lane][HighHalf]) *
            PartialWidth'(corners_4_q[lane][GroupSumWidth-1:LowWidth]);
      end
    end
  end

  logic gated_5_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      gated_5_q <= gated_4_q;
    end
  end

  // STAGE 6: HALF SUMS
  // The rounding constant of (y + 8) >> 4 enters the low half.
  logic [BinsPerGroup-1:0][PartSumWidth-1:0] low_6_q;
  logic [BinsPerGroup-1:0][PartSumWidth-1:0] high_6_q;
  logic                                      gated_6_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      gated_6_q <= gated_5_q;
      for (int lane = 0; lane < BinsPerGroup; lane++) begin
        low_6_q[lane] <= PartSumWidth'(low_5_q[lane][0]) + PartSumWidth'(low_5_q[lane][1]) +
            PartSumWidth'(low_5_q[lane][2]) + PartSumWidth'(Rounding);
        high_6_q[lane] <= PartSumWidth'(high_5_q[lane][0]) + PartSumWidth'(high_5_q[lane][1]) +
            PartSumWidth'(high_5_q[lane][2]);
      end
    end
  end

  // STAGE 7: HALVES JOINED
  // The sum keeps the bits of (y + 8) from bit 13 up; bits 4 to 12 come from the low half.
  logic [BinsPerGroup-1:0][JoinedWidth-1:0] joined_7_q;
  logic [BinsPerGroup-1:0][KeptLowBits-1:0] kept_low_7_q;
  logic                                     gated_7_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      gated_7_q <= gated_6_q;
      for (int lane = 0; lane < BinsPerGroup; lane++) begin
        joined_7_q[lane] <= JoinedWidth'(high_6_q[lane]) +
            JoinedWidth'(low_6_q[lane][PartSumWidth-1:LowWidth]);
        kept_low_7_q[lane] <= low_6_q[lane][LowWidth-1:RoundBits];
      end
    end
  end

  // CLAMP
  logic [BinsPerGroup-1:0] clamp;

  always_comb begin
    for (int lane = 0; lane < BinsPerGroup; lane++) begin
      clamp[lane] = joined_7_q[lane][JoinedWidth-1:KeptHighBits] != '0;
      values_o[lane] = clamp[lane] ? ValueMax :
          {joined_7_q[lane][KeptHighBits-1:0], kept_low_7_q[lane]};
    end
  end

  assign valid_o   = valid_q[Latency];
  assign clamped_o = |clamp;
  assign gated_o   = gated_7_q;
  assign tag_o     = meta_q[Latency-1].tag;

  // ASSERTIONS
  `LRP_ASSERT_INIT(CentreSplits, CentreHighWidth <= LowWidth + 2)
  `LRP_ASSERT_INIT(GroupSplits, GroupHighWidth <= PartialWidth - WeightSumWidth + 2)
  `LRP_ASSERT_INIT(GateFitsLimit, GateLevelWidth < LimitWidth)
  logic identity_out;

  assign identity_out = meta_q[Latency-1].weight_centre == weight_t'(IdentityWeight) &&
      meta_q[Latency-1].weight_edge == '0 && meta_q[Latency-1].weight_corner == '0;

  `LRP_ASSERT(IdentityNeverClamps, valid_o && identity_out |-> !clamped_o, clk_i, rst_ni)
  `LRP_ASSERT_KNOWN(ValidKnown, valid_o, clk_i, rst_ni)

endmodule
