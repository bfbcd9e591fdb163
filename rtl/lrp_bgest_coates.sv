// Dead-time pile-up correction of four bins per cycle.
module lrp_bgest_coates
  import lrp_pkg::*;
#(
    parameter int unsigned TagWidth = 1,
    localparam int unsigned TauWidth = $clog2(DeadTimeMax + 1),
    localparam int unsigned SpanWidth = TauWidth + (1 << ZoomShiftWidth) - 1,
    localparam int unsigned SpreadFracBits = 16,
    localparam int unsigned SpreadWidth = PreWindowWidth + SpreadFracBits,
    localparam int unsigned Latency = 16
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             advance_i,
    input  logic                             valid_i,
    input  group_t                           group_i,
    input  count_t      [  BinsPerGroup-1:0] counts_i,
    input  shot_count_t                      shots_i,
    input  logic        [      TauWidth-1:0] dead_time_i,
    input  logic                             segmented_i,   // fine window, two segments
    input  logic        [   SpreadWidth-1:0] spread_i,      // Q_w of the beat's window
    input  logic        [     SpanWidth-1:0] span_i,        // s_w of the beat's window
    input  logic        [ZoomShiftWidth-1:0] zoom_shift_i,
    input  logic        [      TagWidth-1:0] tag_i,
    output logic                             valid_o,
    output value_t      [  BinsPerGroup-1:0] values_o,
    output logic                             clamped_o,
    output logic        [      TagWidth-1:0] tag_o
);
  `include "lrp_assert.svh"

  localparam int unsigned LaneWidth = $clog2(BinsPerGroup);
  localparam int unsigned PairWidth = CountWidth + 1;
  localparam int unsigned LaneSumWidth = CountWidth + 2;
  localparam int unsigned DelayDepth = 1 << $clog2((DeadTimeMax >> LaneWidth) + 1);
  localparam int unsigned DelayAddrWidth = $clog2(DelayDepth);
  localparam int unsigned LiveFracBits = ShareFracBits;  // W, D, D' and E
  localparam int unsigned LiveWidth = RunningSumWidth + 2;  // signed whole part of S - R - W
  localparam int unsigned UnsharedWidth = LiveWidth + LiveFracBits;  // signed S - R
  localparam int unsigned SegmentGroupWidth = $clog2(SegmentBins / BinsPerGroup);
  localparam int unsigned SegmentGroups = SegmentBins / BinsPerGroup;
  localparam int unsigned IndexWidth = SegmentGroupWidth + LaneWidth;
  localparam int unsigned SpreadHalfWidth = SpreadWidth / 2;
  localparam int unsigned SpreadProductWidth = SpreadHalfWidth + SpanWidth;
  localparam int unsigned ShareWidth = SpreadProductWidth + LiveFracBits;  // R_w
  localparam int unsigned ShareLowWidth = SpreadProductWidth - (SpreadFracBits - LiveFracBits);
  localparam logic [ShareWidth-1:0] ShareMax = (ShareWidth'(CountMax) << LiveFracBits) + ShareWidth'(3);
  localparam int unsigned ReachLowWidth = SpanWidth / 2;
  localparam int unsigned PartWidth = SpreadHalfWidth + SpanWidth - ReachLowWidth;
  localparam int unsigned EscapeWidth = CountWidth + 1;  // signed whole part of D' - h
  localparam int unsigned DifferenceWidth = LogFracBits + $clog2(CountWidth);  // L(D') - L(E)
  localparam int unsigned LnTwoQ16 = 45426;  // round(2^16 * ln 2)
  localparam int unsigned ScaleWidth = 32;  // S * 45426
  localparam int unsigned HalfWidth = 16;
  localparam int unsigned NumHalves = 2;
  localparam int unsigned LowHalf = 0;
  localparam int unsigned HighHalf = 1;
  localparam int unsigned LogHighWidth = DifferenceWidth - HalfWidth;
  localparam int unsigned CrossWidth = 2 * HalfWidth + 1;
  localparam int unsigned RoundShift = 12;  // 28 minus the 16 bits dropped below the sum
  localparam int unsigned RoundedWidth = HalfWidth + 1;
  localparam int unsigned LowSumWidth = HalfWidth + 2;
  localparam int unsigned HighSumWidth = CrossWidth - HalfWidth + LogHighWidth;
  localparam int unsigned ResultWidth = HighSumWidth + HalfWidth - RoundShift;
  localparam logic [HalfWidth-1:0] RoundBit = HalfWidth'(1 << (RoundShift - 1));
  localparam logic [ValueWidth-1:0] ValueMax = '1;
  localparam logic [LogInputWidth-1:0] LiveOne = LogInputWidth'(1 << LiveFracBits);

  typedef logic [RunningSumWidth-1:0] running_t;
  typedef running_t [BinsPerGroup-1:0] prefixes_t;
  typedef logic [LogInputWidth-1:0] live_t;  // UQ16.8

  // STAGE VALIDS AND TAGS
  logic [Latency:1] valid_q;
  logic [TagWidth-1:0] tag_q[Latency];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (advance_i) begin
      valid_q <= {valid_q[Latency-1:1], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      tag_q[0] <= tag_i;
      for (int stage = 1; stage < Latency; stage++) begin
        tag_q[stage] <= tag_q[stage-1];
      end
    end
  end

  // STAGE 1: INPUT
  group_t                         group_1_q;
  count_t      [BinsPerGroup-1:0] counts_1_q;
  shot_count_t                    shots_1_q;
  logic        [    TauWidth-1:0] tau_1_q;
  logic                           segmented_1_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      group_1_q     <= group_i;
      counts_1_q    <= counts_i;
      shots_1_q     <= shots_i;
      tau_1_q       <= dead_time_i;
      segmented_1_q <= segmented_i;
    end
  end

  // PRE-WINDOW SHARE R
  // R_w[i] depends only on the bin's place in its segment, so it is formed beside the running
  // sum and enters as S - R one stage before D.
  logic [BinsPerGroup-1:0] near_1_q;  // fine bin below tau_f
  logic [TauWidth-1:0] distance_1_q[BinsPerGroup];  // tau_f - i
  logic [SpreadWidth-1:0] spread_1_q;
  logic [SpanWidth-1:0] span_1_q;
  logic [ZoomShiftWidth-1:0] zoom_shift_1_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      spread_1_q     <= spread_i;
      span_1_q       <= span_i;
      zoom_shift_1_q <= zoom_shift_i;
      for (int lane = 0; lane < BinsPerGroup; lane++) begin
        logic [IndexWidth-1:0] index;
        index = {group_i[SegmentGroupWidth-1:0], LaneWidth'(lane)};
        near_1_q[lane] <= segmented_i && index < IndexWidth'(dead_time_i);
        distance_1_q[lane] <= dead_time_i - TauWidth'(index);
      end
    end
  end

  // Every lane loads one copy of the reach for each half of Q_w, so every copy drives one pair
  // of products. The keep attribute stops synthesis from joining the equal copies again.
  (* keep *)
  logic [SpanWidth-1:0] reach_2_q[BinsPerGroup][NumHalves];  // min((tau_f - i) << zoom_shift, s_w)
  logic [SpreadWidth-1:0] spread_2_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      spread_2_q <= spread_1_q;
      for (int lane = 0; lane < BinsPerGroup; lane++) begin
        logic [SpanWidth-1:0] reach;
        reach = SpanWidth'(distance_1_q[lane]) << zoom_shift_1_q;
        if (!near_1_q[lane]) begin
          reach = '0;
        end else if (reach >= span_1_q) begin
          reach = span_1_q;
        end
        for (int half = 0; half < NumHalves; half++) begin
          reach_2_q[lane][half] <= reach;
        end
      end
    end
  end

  // Q_w is split at bit 16 and the reach at bit 5, so each lane takes four 16 x 5-bit products.
  // Two 16 x 10-bit products here left the least slack of the unit.
  logic [PartWidth-1:0] part_3_q[BinsPerGroup][NumHalves][NumHalves];  // by Q_w half, reach half

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      for (int lane = 0; lane < BinsPerGroup; lane++) begin
        for (int half = 0; half < NumHalves; half++) begin
          logic [SpreadHalfWidth-1:0] spread;
          logic [      SpanWidth-1:0] reach;
          spread = spread_2_q[half*SpreadHalfWidth+:SpreadHalfWidth];
          reach  = reach_2_q[lane][half];
          part_3_q[lane][half][LowHalf]  <= spread * reach[ReachLowWidth-1:0];
          part_3_q[lane][half][HighHalf] <= spread * reach[SpanWidth-1:ReachLowWidth];
        end
      end
    end
  end

  // R is not summed here. The low product keeps 8 of its bits below the point, and stage 5
  // subtracts both terms from S.
  logic [SpreadProductWidth-1:0] spread_high_4_q [BinsPerGroup];  // Q_w[31:16] * reach
  logic [     ShareLowWidth-1:0] spread_carry_4_q[BinsPerGroup];  // (Q_w[15:0] * reach) >> 8

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      for (int lane = 0; lane < BinsPerGroup; lane++) begin
        spread_carry_4_q[lane] <= ShareLowWidth'(
            (SpreadProductWidth'(part_3_q[lane][LowHalf][LowHalf]) +
             (SpreadProductWidth'(part_3_q[lane][LowHalf][HighHalf]) << ReachLowWidth)) >>
            (SpreadFracBits - LiveFracBits));
        spread_high_4_q[lane] <= SpreadProductWidth'(part_3_q[lane][HighHalf][LowHalf]) +
            (SpreadProductWidth'(part_3_q[lane][HighHalf][HighHalf]) << ReachLowWidth);
      end
    end
  end

  // STAGE 2: PAIR SUMS AND SHOT SCALE
  group_t                         group_2_q;
  count_t      [BinsPerGroup-1:0] counts_2_q;
  shot_count_t                    shots_2_q;
  logic        [    TauWidth-1:0] tau_2_q;
  logic                           segmented_2_q;
  logic        [   PairWidth-1:0] pair_low_2_q;
  logic        [   PairWidth-1:0] pair_high_2_q;
  logic        [  ScaleWidth-1:0] scale_2_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      group_2_q     <= group_1_q;
      counts_2_q    <= counts_1_q;
      shots_2_q     <= shots_1_q;
      tau_2_q       <= tau_1_q;
      segmented_2_q <= segmented_1_q;
      pair_low_2_q  <= counts_1_q[0] + counts_1_q[1];
      pair_high_2_q <= counts_1_q[2] + counts_1_q[3];
      scale_2_q     <= shots_1_q * ScaleWidth'(LnTwoQ16);
    end
  end

  // STAGE 3: OFFSETS WITHIN THE GROUP
  group_t                         group_3_q;
  count_t      [BinsPerGroup-1:0] counts_3_q;
  shot_count_t                    shots_3_q;
  logic        [    TauWidth-1:0] tau_3_q;
  logic                           segmented_3_q;
  logic        [LaneSumWidth-1:0] offset_3_q    [BinsPerGroup];
  logic        [LaneSumWidth-1:0] total_3_q;
  logic        [  ScaleWidth-1:0] scale_3_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      group_3_q     <= group_2_q;
      counts_3_q    <= counts_2_q;
      shots_3_q     <= shots_2_q;
      tau_3_q       <= tau_2_q;
      segmented_3_q <= segmented_2_q;
      scale_3_q     <= scale_2_q;
      offset_3_q[0] <= '0;
      offset_3_q[1] <= LaneSumWidth'(counts_2_q[0]);
      offset_3_q[2] <= LaneSumWidth'(pair_low_2_q);
      offset_3_q[3] <= LaneSumWidth'(pair_low_2_q) + LaneSumWidth'(counts_2_q[2]);
      total_3_q     <= LaneSumWidth'(pair_low_2_q) + LaneSumWidth'(pair_high_2_q);
    end
  end

  // STAGE 4: RUNNING SUM
  // The running sum is the only add in the loop. It holds the sum of every bin of the segment
  // before the group in stage 3 and restarts at each segment's first group.
  running_t  running_q;
  running_t  running_base;
  prefixes_t prefixes;
  logic      advance_3;
  logic      segment_start_3;

  assign advance_3 = advance_i && valid_q[3];
  assign segment_start_3 = segmented_3_q ? group_3_q[SegmentGroupWidth-1:0] == '0 : group_3_q == '0;
  assign running_base = segment_start_3 ? '0 : running_q;

  always_comb begin
    for (int lane = 0; lane < BinsPerGroup; lane++) begin
      prefixes[lane] = running_base + RunningSumWidth'(offset_3_q[lane]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= '0;
    end else if (advance_3) begin
      running_q <= running_base + RunningSumWidth'(total_3_q);
    end
  end

  group_t                         group_4_q;
  count_t      [BinsPerGroup-1:0] counts_4_q;
  shot_count_t                    shots_4_q;
  logic        [    TauWidth-1:0] tau_4_q;
  logic                           segmented_4_q;
  prefixes_t                      prefixes_4_q;
  logic        [  ScaleWidth-1:0] scale_4_q;
  logic        [BinsPerGroup-1:0] head_4_q;  // i <= tau, nothing to subtract
  logic        [BinsPerGroup-1:0] from_upper_4_q;

  // Each of the four prefixes in stage 5 is chosen by its own copy of the select, because one
  // register driving all 104 select bits ahead of the window subtraction was the unit's longest
  // path in synthesis. The keep attribute stops synthesis from joining the equal copies again.
  (* keep *)
  logic        [BinsPerGroup-1:0] own_4_q;  // tau below 4, the group's own prefixes

  // The subtrahend selects are formed one stage early, because in stage 5 they sat ahead of
  // the 26-bit subtraction on the unit's longest path by the layout estimate.
  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      group_4_q     <= group_3_q;
      counts_4_q    <= counts_3_q;
      shots_4_q     <= shots_3_q;
      tau_4_q       <= tau_3_q;
      segmented_4_q <= segmented_3_q;
      prefixes_4_q  <= prefixes;
      scale_4_q     <= scale_3_q;
      for (int lane = 0; lane < BinsPerGroup; lane++) begin
        logic [BinWidth-1:0] bin;
        bin = {group_3_q, LaneWidth'(lane)};
        if (segmented_3_q) begin
          bin[BinWidth-1:IndexWidth] = '0;
        end
        own_4_q[lane]        <= (tau_3_q >> LaneWidth) == '0;
        head_4_q[lane]       <= tau_3_q == '0 || bin <= BinWidth'(tau_3_q);
        from_upper_4_q[lane] <= LaneWidth'(lane) >= tau_3_q[LaneWidth-1:0];
      end
    end
  end

  // DEAD-TIME DELAY LINE
  // Group g stores its four prefixes at address g. Group g reads group g - tau/4 and takes
  // group g - tau/4 - 1 from the previous read, so one read per cycle covers every shift.
  prefixes_t                      delayed;
  logic      [DelayAddrWidth-1:0] read_addr;

  assign read_addr = DelayAddrWidth'(group_3_q) - DelayAddrWidth'(tau_3_q >> LaneWidth);

  lrp_ram_1r1w #(
      .Depth(DelayDepth),
      .Width(BinsPerGroup * RunningSumWidth)
  ) u_delay (
      .clk_i         (clk_i),
      .read_enable_i (advance_3),
      .read_addr_i   (read_addr),
      .read_data_o   (delayed),
      .write_enable_i(advance_3),
      .write_addr_i  (DelayAddrWidth'(group_3_q)),
      .write_data_i  (prefixes)
  );

  // STAGE 5: WINDOW SUM
  // A group less than four bins behind reads its own prefixes, which the RAM does not hold yet.
  // The index is taken within the segment, so no subtrahend reaches back into window 0.
  prefixes_t                    upper;
  prefixes_t                    lower_q;
  running_t  [BinsPerGroup-1:0] subtrahend;
  logic      [   LaneWidth-1:0] tau_shift;

  assign tau_shift = tau_4_q[LaneWidth-1:0];

  always_comb begin
    for (int lane = 0; lane < BinsPerGroup; lane++) begin
      upper[lane] = own_4_q[lane] ? prefixes_4_q[lane] : delayed[lane];
    end
  end

  always_comb begin
    for (int lane = 0; lane < BinsPerGroup; lane++) begin
      if (head_4_q[lane]) begin
        subtrahend[lane] = '0;
      end else if (from_upper_4_q[lane]) begin
        subtrahend[lane] = upper[LaneWidth'(lane)-tau_shift];
      end else begin
        subtrahend[lane] = lower_q[LaneWidth'(lane)-tau_shift];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i && valid_q[4]) begin
      lower_q <= upper;
    end
  end

  count_t      [ BinsPerGroup-1:0] counts_5_q;
  running_t    [ BinsPerGroup-1:0] window_5_q;
  logic        [   ScaleWidth-1:0] scale_5_q;
  logic signed [UnsharedWidth-1:0] unshared_5_q[BinsPerGroup];  // S - R

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      counts_5_q <= counts_4_q;
      scale_5_q  <= scale_4_q;
      for (int lane = 0; lane < BinsPerGroup; lane++) begin
        window_5_q[lane] <= prefixes_4_q[lane] - subtrahend[lane];
        unshared_5_q[lane] <= signed'(UnsharedWidth'(shots_4_q) << LiveFracBits) -
            signed'(UnsharedWidth'(spread_high_4_q[lane]) << LiveFracBits) -
            signed'(UnsharedWidth'(spread_carry_4_q[lane]));
      end
    end
  end

  // STAGE 6: LIVE SHOTS D'
  // The window sum is whole, so only the whole part of S - R takes part in the subtraction, and
  // D' >= 1 depends on that part alone. The fraction of S - R is the fraction of D.
  count_t [BinsPerGroup-1:0] counts_6_q;
  live_t  [BinsPerGroup-1:0] live_6_q;
  logic   [  ScaleWidth-1:0] scale_6_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      counts_6_q <= counts_5_q;
      scale_6_q  <= scale_5_q;
      for (int lane = 0; lane < BinsPerGroup; lane++) begin
        logic signed [LiveWidth-1:0] live;
        live = unshared_5_q[lane][UnsharedWidth-1:LiveFracBits] -
            signed'(LiveWidth'(window_5_q[lane]));
        if (live < LiveWidth'(1)) begin
          live_6_q[lane] <= LiveOne;
        end else begin
          live_6_q[lane] <= {CountWidth'(live), unshared_5_q[lane][LiveFracBits-1:0]};
        end
      end
    end
  end

  // STAGE 7: ESCAPES E AND CLAMP
  // As for D', the count is whole and E >= 1 depends on the whole part alone.
  live_t [BinsPerGroup-1:0] live_7_q;
  live_t [BinsPerGroup-1:0] escape_7_q;
  logic  [BinsPerGroup-1:0] clamped_7_q;
  logic  [  ScaleWidth-1:0] scale_7_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      live_7_q  <= live_6_q;
      scale_7_q <= scale_6_q;
      for (int lane = 0; lane < BinsPerGroup; lane++) begin
        logic signed [EscapeWidth-1:0] escape;
        escape = signed'(EscapeWidth'(live_6_q[lane][LogInputWidth-1:LiveFracBits])) -
            signed'(EscapeWidth'(counts_6_q[lane]));
        clamped_7_q[lane] <= escape < EscapeWidth'(1);
        if (escape < EscapeWidth'(1)) begin
          escape_7_q[lane] <= LiveOne;
        end else begin
          escape_7_q[lane] <= {CountWidth'(escape), live_6_q[lane][LiveFracBits-1:0]};
        end
      end
    end
  end

  // STAGES 8 TO 10: LOGARITHMS
  localparam int unsigned LogLatency = 3;

  logic [LogWidth-1:0] log_live  [BinsPerGroup];
  logic [LogWidth-1:0] log_escape[BinsPerGroup];

  for (genvar lane = 0; lane < BinsPerGroup; lane++) begin : g_log
    lrp_log2 u_log_live (
        .clk_i   (clk_i),
        .enable_i(advance_i),
        .value_i (live_7_q[lane]),
        .log_o   (log_live[lane])
    );

    lrp_log2 u_log_escape (
        .clk_i   (clk_i),
        .enable_i(advance_i),
        .value_i (escape_7_q[lane]),
        .log_o   (log_escape[lane])
    );
  end

  logic [  ScaleWidth-1:0] scale_log_q  [LogLatency];
  logic [BinsPerGroup-1:0] clamped_log_q[LogLatency];

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      scale_log_q[0]   <= scale_7_q;
      clamped_log_q[0] <= clamped_7_q;
      for (int stage = 1; stage < LogLatency; stage++) begin
        scale_log_q[stage]   <= scale_log_q[stage-1];
        clamped_log_q[stage] <= clamped_log_q[stage-1];
      end
    end
  end

  // STAGE 11: LOG DIFFERENCE
  // E never exceeds D', so the difference is not negative. Both are at least one count and
  // below 2^16 counts, so the difference is below 2^24 and the top bit of the logs is dropped.
  logic [BinsPerGroup-1:0] clamped_11_q;
  logic [DifferenceWidth-1:0] difference[BinsPerGroup];

  // Every lane loads two copies of each operand, one for each half of the other operand, so
  // every operand bit drives exactly one of the four products. The keep attribute stops
  // synthesis from joining the equal copies again.
  (* keep *)
  logic [ScaleWidth-1:0] scale_11_q[BinsPerGroup][NumHalves];  // by half of the difference
  (* keep *)
  logic [DifferenceWidth-1:0] difference_11_q[BinsPerGroup][NumHalves];  // by half of the scale

  always_comb begin
    for (int lane = 0; lane < BinsPerGroup; lane++) begin
      difference[lane] = DifferenceWidth'(log_live[lane] - log_escape[lane]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      clamped_11_q <= clamped_log_q[LogLatency-1];
      for (int lane = 0; lane < BinsPerGroup; lane++) begin
        for (int half = 0; half < NumHalves; half++) begin
          scale_11_q[lane][half]      <= scale_log_q[LogLatency-1];
          difference_11_q[lane][half] <= difference[lane];
        end
      end
    end
  end

  // STAGE 12: PARTIAL PRODUCTS
  // The middle product is taken as two 16 x 8 products on the bytes of the log, and the cross
  // sum joins them. A whole 16 x 16 product here left less slack than any other of the unit.
  localparam int unsigned ByteWidth = HalfWidth / 2;
  localparam int unsigned ByteProductWidth = HalfWidth + ByteWidth;

  logic [2*HalfWidth-1:0] product_low_12_q[BinsPerGroup];  // scale low x log low
  logic [ByteProductWidth-1:0] product_mid_12_q[BinsPerGroup][NumHalves];  // scale high x log low
  logic [HalfWidth+LogHighWidth-1:0] product_side_12_q[BinsPerGroup];  // scale low x log high
  logic [HalfWidth+LogHighWidth-1:0] product_high_12_q[BinsPerGroup];  // scale high x log high
  logic [BinsPerGroup-1:0] clamped_12_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      clamped_12_q <= clamped_11_q;
      for (int lane = 0; lane < BinsPerGroup; lane++) begin
        product_low_12_q[lane] <= scale_11_q[lane][LowHalf][HalfWidth-1:0] *
            difference_11_q[lane][LowHalf][HalfWidth-1:0];
        product_mid_12_q[lane][LowHalf] <= scale_11_q[lane][LowHalf][ScaleWidth-1:HalfWidth] *
            difference_11_q[lane][HighHalf][ByteWidth-1:0];
        product_mid_12_q[lane][HighHalf] <= scale_11_q[lane][LowHalf][ScaleWidth-1:HalfWidth] *
            difference_11_q[lane][HighHalf][HalfWidth-1:ByteWidth];
        product_side_12_q[lane] <= scale_11_q[lane][HighHalf][HalfWidth-1:0] *
            difference_11_q[lane][LowHalf][DifferenceWidth-1:HalfWidth];
        product_high_12_q[lane] <= scale_11_q[lane][HighHalf][ScaleWidth-1:HalfWidth] *
            difference_11_q[lane][HighHalf][DifferenceWidth-1:HalfWidth];
      end
    end
  end

  // STAGE 13: CROSS SUM AND ROUNDING
  // The low 16 bits of the low product are the low 16 bits of the whole product and never
  // carry, so they are dropped. The rounding constant 2^27 enters as bit 11 of what is left.
  logic [CrossWidth-1:0] cross_13_q[BinsPerGroup];
  logic [RoundedWidth-1:0] rounded_13_q[BinsPerGroup];
  logic [HalfWidth+LogHighWidth-1:0] high_13_q[BinsPerGroup];
  logic [BinsPerGroup-1:0] clamped_13_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      clamped_13_q <= clamped_12_q;
      for (int lane = 0; lane < BinsPerGroup; lane++) begin
        cross_13_q[lane] <= CrossWidth'(product_mid_12_q[lane][LowHalf]) +
            (CrossWidth'(product_mid_12_q[lane][HighHalf]) << ByteWidth) +
            CrossWidth'(product_side_12_q[lane]);
        rounded_13_q[lane] <= RoundedWidth'(product_low_12_q[lane][2*HalfWidth-1:HalfWidth]) +
            RoundedWidth'(RoundBit);
        high_13_q[lane] <= product_high_12_q[lane];
      end
    end
  end

  // STAGE 14: LOW AND HIGH HALVES
  // The sum above bit 16 of the shifted product is split at bit 16, and the low half's carry
  // is added one stage later, so no add is wider than 25 bits.
  logic [ LowSumWidth-1:0] low_sum_14_q [BinsPerGroup];
  logic [HighSumWidth-1:0] high_sum_14_q[BinsPerGroup];
  logic [BinsPerGroup-1:0] clamped_14_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      clamped_14_q <= clamped_13_q;
      for (int lane = 0; lane < BinsPerGroup; lane++) begin
        low_sum_14_q[lane] <= LowSumWidth'(cross_13_q[lane][HalfWidth-1:0]) +
            LowSumWidth'(rounded_13_q[lane]);
        high_sum_14_q[lane] <= HighSumWidth'(cross_13_q[lane][CrossWidth-1:HalfWidth]) +
            HighSumWidth'(high_13_q[lane]);
      end
    end
  end

  // STAGE 15: CARRY
  logic [ ResultWidth-1:0] result_15_q  [BinsPerGroup];  // (product + 2^27) >> 28
  logic [BinsPerGroup-1:0] clamped_15_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      clamped_15_q <= clamped_14_q;
      for (int lane = 0; lane < BinsPerGroup; lane++) begin
        result_15_q[lane] <= {
          high_sum_14_q[lane] + HighSumWidth'(low_sum_14_q[lane][LowSumWidth-1:HalfWidth]),
          low_sum_14_q[lane][HalfWidth-1:RoundShift]
        };
      end
    end
  end

  // STAGE 16: SATURATION
  value_t [BinsPerGroup-1:0] values_16_q;
  logic clamped_16_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      clamped_16_q <= |clamped_15_q;
      for (int lane = 0; lane < BinsPerGroup; lane++) begin
        if (result_15_q[lane][ResultWidth-1:ValueWidth] != '0) begin
          values_16_q[lane] <= ValueMax;
        end else begin
          values_16_q[lane] <= result_15_q[lane][ValueWidth-1:0];
        end
      end
    end
  end

  assign valid_o   = valid_q[Latency];
  assign values_o  = values_16_q;
  assign clamped_o = clamped_16_q;
  assign tag_o     = tag_q[Latency-1];

  // ASSERTIONS
  `LRP_ASSERT_INIT(DelayCoversDeadTime, DelayDepth * BinsPerGroup > DeadTimeMax)
  `LRP_ASSERT_INIT(HalvesCoverLog, DifferenceWidth > HalfWidth && DifferenceWidth <= 2 * HalfWidth)
  `LRP_ASSERT_INIT(ResultHoldsProduct,
                   ResultWidth + RoundShift + HalfWidth >= ScaleWidth + DifferenceWidth + 1)
  `LRP_ASSERT_INIT(LiveHoldsCount, LogInputWidth == CountWidth + LiveFracBits)
  `LRP_ASSERT(
      GroupsAscend,
      advance_i && valid_q[3] && valid_q[4] |-> group_3_q == '0 || group_3_q == group_4_q + 1'b1,
      clk_i, rst_ni)
  `LRP_ASSERT_INIT(ShareHoldsCount, ShareWidth > PreWindowWidth)
  `LRP_ASSERT_INIT(SpreadSplitAtPoint, SpreadHalfWidth == SpreadFracBits)
  `LRP_ASSERT_INIT(IndexCoversDeadTime, (1 << IndexWidth) > DeadTimeMax)
  `LRP_ASSERT(
      SegmentStartsEmpty,
      valid_q[4] && (group_4_q == '0 || segmented_4_q && group_4_q == group_t'(SegmentGroups)) |-> prefixes_4_q[0] == '0,
      clk_i, rst_ni)
  `LRP_ASSERT(LiveAtLeastEscape,
              valid_q[7] |-> live_7_q[0] >= escape_7_q[0] && escape_7_q[0] >= LiveOne, clk_i,
              rst_ni)
  `LRP_ASSERT_KNOWN(ValidKnown, valid_q, clk_i, rst_ni)

  for (genvar lane = 0; lane < BinsPerGroup; lane++) begin : g_share_checks
    logic [IndexWidth-1:0] index_4;
    logic [ShareWidth-1:0] share_4;
    assign index_4 = {group_4_q[SegmentGroupWidth-1:0], LaneWidth'(lane)};
    assign share_4 = (ShareWidth'(spread_high_4_q[lane]) << LiveFracBits) +
        ShareWidth'(spread_carry_4_q[lane]);
    `LRP_ASSERT(ShareOnlyNearStart,
                valid_q[4] && (!segmented_4_q || index_4 >= IndexWidth'(tau_4_q)) |-> share_4 == '0,
                clk_i, rst_ni)
    `LRP_ASSERT(ShareBelowCount, valid_q[4] |-> share_4 <= ShareMax, clk_i, rst_ni)
  end

endmodule
