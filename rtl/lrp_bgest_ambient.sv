// Per-channel ambient level, computed once the channel's last bin has passed.
module lrp_bgest_ambient
  import lrp_pkg::*;
#(
    localparam int unsigned SumWidth = ValueWidth + BinWidth,  // sum of up to 1,024 values
    localparam int unsigned BlockWidth = ValueWidth + 6  // sum of 64 values
) (
    input logic clk_i,
    input logic rst_ni,

    input snapshot_t [NumBuffers-1:0] snapshots_i,

    // JOB FROM THE LAST BIN OF A CHANNEL
    input  logic                         job_valid_i,
    output logic                         job_ready_o,
    input  buffer_t                      job_buffer_i,
    input  channel_t                     job_channel_i,
    input  logic                         job_windowed_i,
    input  logic                         job_fine_i,          // windowed with FINE_PILEUP
    input  shot_count_t                  job_shots_i,
    input  logic        [  SumWidth-1:0] job_sum_i,           // ambient window of a coarse channel
    input  logic                         job_sum_carry_i,     // still to add at bit 32 of the sum
    input  logic        [BlockWidth-1:0] job_block_min_i,     // least block of a windowed channel
    input  logic                         job_saturated_i,
    input  logic                         job_clamped_i,
    input  logic                         job_ue_i,
    input  logic                         job_last_in_frame_i,

    // OUT-OF-WINDOW COUNTS
    output logic                            oow_read_o,          // count taken this cycle
    output buffer_t                         oow_read_buffer_o,
    output channel_t                        oow_read_channel_o,
    input  logic     [OutOfWindowWidth-1:0] oow_read_count_i,

    // RESULT
    output logic          info_valid_o,
    input  logic          info_ready_i,
    output channel_info_t info_o
);
  `include "lrp_assert.svh"

  localparam int unsigned SpanWidth = TickWidth + 2;
  localparam int unsigned SumLowWidth = 32;
  localparam int unsigned TauWidth = $clog2(DeadTimeMax + 1);
  localparam int unsigned DeltaWidth = TauWidth + (1 << ZoomShiftWidth) - 1;
  localparam int unsigned ByteWidth = 8;
  localparam int unsigned CountBytes = OutOfWindowWidth / ByteWidth;
  localparam int unsigned SpanBytes = 2;  // U below 2^16
  localparam int unsigned RateWidth = OutOfWindowWidth + ShotCountWidth;  // N * S
  localparam int unsigned DeadWidth = OutOfWindowWidth + DeltaWidth;  // N * Delta
  localparam int unsigned ExposureWidth = ShotCountWidth + RangeWidth;  // S * U, U below 2^15
  localparam int unsigned DividendWidth = RateWidth + AmbientFracBits + (1 << ZoomShiftWidth) - 1;
  localparam int unsigned DivisorWidth = ExposureWidth;
  localparam int unsigned CountShift = AmbientFracBits;  // plus the zoom shift
  localparam int unsigned SumShift = AmbientFracBits - ValueFracBits;
  localparam int unsigned BlockShift = AmbientFracBits - ValueFracBits - 6;  // mean of 64 bins
  localparam logic [AmbientWidth-1:0] AmbientMax = '1;

  typedef enum logic [3:0] {
    StateIdle,
    StateEnds,
    StateClip,
    StateOverlap,
    StateCover,
    StateCovered,
    StateSpan,
    StateProducts,
    StateSums,
    StateCarries,
    StateExcess,
    StateStart,
    StateDivide,
    StateHold
  } state_e;

  typedef logic [SpanWidth-1:0] span_t;

  state_e state_q;

  // JOB AND CONFIGURATION
  buffer_t buffer_q;
  channel_t channel_q;
  logic windowed_q;
  logic fine_q;
  shot_count_t shots_q;
  logic [TauWidth-1:0] tau_q;
  logic [SumWidth-1:0] sum_q;
  logic sum_carry_q;
  logic [BlockWidth-1:0] block_min_q;
  logic saturated_q;
  logic clamped_q;
  logic ue_q;
  logic last_in_frame_q;
  logic [OutOfWindowWidth-1:0] count_q;
  logic [BinWidth:0] length_q;
  logic [ZoomShiftWidth-1:0] zoom_shift_q;
  span_t gate_start_q;
  span_t gate_end_q;
  logic [NumWindows-1:0] window_valid_q;
  span_t window_start_q[NumWindows];

  // SPAN ARITHMETIC
  span_t window_end_q[NumWindows];
  span_t gate_length_q;
  span_t clip_low_q[NumWindows];
  span_t clip_high_q[NumWindows];
  span_t both_low_q;
  span_t both_high_q;
  span_t overlap_q[NumWindows];
  span_t both_clip_low_q;
  span_t both_clip_high_q;
  span_t single_q;
  span_t both_q;
  span_t covered_q;
  span_t span_q;

  // DEAD-TIME CORRECTED RATE
  logic [DeltaWidth-1:0] delta_q;
  logic [ByteWidth+ShotCountWidth-1:0] rate_part_q[CountBytes];  // byte k of N * S
  logic [ByteWidth+DeltaWidth-1:0] dead_part_q[CountBytes];  // byte k of N * Delta
  logic [ByteWidth+ShotCountWidth-1:0] exposure_part_q[SpanBytes];  // S * byte k of U
  logic [2*ByteWidth+ShotCountWidth:0] rate_low_q;  // bytes 0 and 1
  logic [2*ByteWidth+DeltaWidth:0] dead_low_q;
  logic [ExposureWidth-1:0] exposure_q;  // S * U
  logic [RateWidth-1:0] rate_q;
  logic [DeadWidth-1:0] dead_q;
  logic [DivisorWidth-1:0] excess_q;  // max(1, S * U - N * Delta)

  // Only the gate, ambient and window fields of the snapshot are used.
  logic job_accept;
  /* verilator lint_off UNUSEDSIGNAL */
  snapshot_t job_snapshot;
  /* verilator lint_on UNUSEDSIGNAL */
  channel_windows_t job_windows;

  assign job_accept   = job_valid_i && state_q == StateIdle;
  assign job_snapshot = snapshots_i[job_buffer_i];
  assign job_windows  = job_snapshot.windows[job_channel_i];

  // DIVIDER
  logic divide_start;
  logic [DividendWidth-1:0] dividend;
  logic [DivisorWidth-1:0] divisor;
  logic divider_busy;
  logic divider_done;
  logic [DividendWidth-1:0] quotient;
  // The ambient level is floored, so the remainder is not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DivisorWidth-1:0] remainder;
  /* verilator lint_on UNUSEDSIGNAL */

  logic span_wide;

  assign span_wide    = span_q >= SpanWidth'(MinOutOfWindowSpan);
  assign divide_start = state_q == StateStart && (!windowed_q || span_wide);

  always_comb begin
    if (windowed_q && fine_q) begin
      dividend = DividendWidth'(rate_q) << (CountShift + 32'(zoom_shift_q));
      divisor  = excess_q;
    end else if (windowed_q) begin
      dividend = DividendWidth'(count_q) << (CountShift + 32'(zoom_shift_q));
      divisor  = DivisorWidth'(span_q);
    end else begin
      dividend = DividendWidth'(sum_q) << SumShift;
      divisor  = DivisorWidth'(length_q);
    end
  end

  lrp_divider #(
      .DividendWidth(DividendWidth),
      .DivisorWidth (DivisorWidth)
  ) u_divider (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (divide_start),
      .dividend_i (dividend),
      .divisor_i  (divisor),
      .busy_o     (divider_busy),
      .done_o     (divider_done),
      .quotient_o (quotient),
      .remainder_o(remainder)
  );

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StateIdle;
    end else begin
      unique case (state_q)
        StateIdle: begin
          if (job_valid_i) begin
            state_q <= StateEnds;
          end
        end
        StateEnds: state_q <= StateClip;
        StateClip: state_q <= StateOverlap;
        StateOverlap: state_q <= StateCover;
        StateCover: state_q <= StateCovered;
        StateCovered: state_q <= StateSpan;
        StateSpan: state_q <= StateProducts;
        StateProducts: state_q <= StateSums;
        StateSums: state_q <= StateCarries;
        StateCarries: state_q <= StateExcess;
        StateExcess: state_q <= StateStart;
        StateStart: state_q <= divide_start ? StateDivide : StateHold;
        StateDivide: begin
          if (divider_done) begin
            state_q <= StateHold;
          end
        end
        StateHold: begin
          if (info_ready_i) begin
            state_q <= StateIdle;
          end
        end
        default: state_q <= StateIdle;
      endcase
    end
  end

  // JOB CAPTURE
  always_ff @(posedge clk_i) begin
    if (job_accept) begin
      buffer_q        <= job_buffer_i;
      channel_q       <= job_channel_i;
      windowed_q      <= job_windowed_i;
      fine_q          <= job_fine_i;
      shots_q         <= job_shots_i;
      tau_q           <= TauWidth'(job_snapshot.profile.fine_dead_time);
      sum_q           <= job_sum_i;
      sum_carry_q     <= job_sum_carry_i;
      block_min_q     <= job_block_min_i;
      saturated_q     <= job_saturated_i;
      clamped_q       <= job_clamped_i;
      ue_q            <= job_ue_i;
      last_in_frame_q <= job_last_in_frame_i;
      length_q        <= job_snapshot.profile.ambient_length;
      zoom_shift_q    <= job_snapshot.profile.zoom_shift;
      gate_start_q    <= SpanWidth'(job_snapshot.profile.gate_start);
      gate_end_q      <= SpanWidth'(job_snapshot.profile.gate_end);
      for (int window = 0; window < NumWindows; window++) begin
        window_valid_q[window] <= job_windows[window].valid;
        window_start_q[window] <= SpanWidth'(job_windows[window].start);
      end
    end else if (state_q == StateEnds) begin
      sum_q[SumWidth-1:SumLowWidth] <= sum_q[SumWidth-1:SumLowWidth] +
          (SumWidth - SumLowWidth)'(sum_carry_q);
    end
  end

  // OUT-OF-WINDOW SPAN
  // U is the gate length less the gate's overlap with each valid window, plus the part that
  // both windows cover, which was taken twice.
  always_ff @(posedge clk_i) begin
    unique case (state_q)
      StateEnds: begin
        count_q       <= oow_read_count_i;
        gate_length_q <= gate_end_q - gate_start_q;
        for (int window = 0; window < NumWindows; window++) begin
          window_end_q[window] <= window_start_q[window] +
              (SpanWidth'(SegmentBins) << zoom_shift_q);
        end
      end
      StateClip: begin
        for (int window = 0; window < NumWindows; window++) begin
          clip_low_q[window] <= (window_start_q[window] > gate_start_q) ? window_start_q[window] :
              gate_start_q;
          clip_high_q[window] <= (window_end_q[window] < gate_end_q) ? window_end_q[window] :
              gate_end_q;
        end
        both_low_q <= (window_start_q[1] > window_start_q[0]) ? window_start_q[1] :
            window_start_q[0];
        both_high_q <= (window_end_q[1] < window_end_q[0]) ? window_end_q[1] : window_end_q[0];
      end
      StateOverlap: begin
        for (int window = 0; window < NumWindows; window++) begin
          if (window_valid_q[window] && clip_high_q[window] > clip_low_q[window]) begin
            overlap_q[window] <= clip_high_q[window] - clip_low_q[window];
          end else begin
            overlap_q[window] <= '0;
          end
        end
        both_clip_low_q  <= (both_low_q > gate_start_q) ? both_low_q : gate_start_q;
        both_clip_high_q <= (both_high_q < gate_end_q) ? both_high_q : gate_end_q;
      end
      StateCover: begin
        single_q <= overlap_q[0] + overlap_q[1];
        both_q <= (&window_valid_q && both_clip_high_q > both_clip_low_q) ?
            both_clip_high_q - both_clip_low_q : '0;
      end
      StateCovered: covered_q <= single_q - both_q;
      StateSpan: begin
        span_q  <= gate_length_q - covered_q;
        delta_q <= DeltaWidth'(tau_q) << zoom_shift_q;
      end
      default: ;
    endcase
  end

  // N * S, S * U and N * Delta are summed from 16 x 8-bit products over two steps, and the
  // difference is clamped at 1 before it reaches the divider. U is at most the gate length,
  // which is below 2^15, so S * U stays below 2^31 and N * Delta at or above 2^31 already
  // makes the difference negative.
  always_ff @(posedge clk_i) begin
    unique case (state_q)
      StateProducts: begin
        for (int part = 0; part < CountBytes; part++) begin
          rate_part_q[part] <= count_q[part*ByteWidth+:ByteWidth] * shots_q;
          dead_part_q[part] <= count_q[part*ByteWidth+:ByteWidth] * delta_q;
        end
        for (int part = 0; part < SpanBytes; part++) begin
          exposure_part_q[part] <= shots_q * span_q[part*ByteWidth+:ByteWidth];
        end
      end
      StateSums: begin
        rate_low_q <= (2 * ByteWidth + ShotCountWidth + 1)'(rate_part_q[0]) +
            ((2 * ByteWidth + ShotCountWidth + 1)'(rate_part_q[1]) << ByteWidth);
        dead_low_q <= (2 * ByteWidth + DeltaWidth + 1)'(dead_part_q[0]) +
            ((2 * ByteWidth + DeltaWidth + 1)'(dead_part_q[1]) << ByteWidth);
        exposure_q <= ExposureWidth'(exposure_part_q[0]) +
            (ExposureWidth'(exposure_part_q[1]) << ByteWidth);
      end
      StateCarries: begin
        rate_q <= {
          (RateWidth - 2 * ByteWidth)'(rate_low_q[2*ByteWidth+:ShotCountWidth+1]) +
              (RateWidth - 2 * ByteWidth)'(rate_part_q[2]),
          rate_low_q[2*ByteWidth-1:0]
        };
        dead_q <= {
          (DeadWidth - 2 * ByteWidth)'(dead_low_q[2*ByteWidth+:DeltaWidth+1]) +
              (DeadWidth - 2 * ByteWidth)'(dead_part_q[2]),
          dead_low_q[2*ByteWidth-1:0]
        };
      end
      StateExcess: begin
        logic [ExposureWidth:0] excess;
        excess = {1'b0, exposure_q} - {1'b0, dead_q[ExposureWidth-1:0]};
        if (dead_q[DeadWidth-1:ExposureWidth] != '0 || excess[ExposureWidth] ||
            excess[ExposureWidth-1:0] == '0) begin
          excess_q <= DivisorWidth'(1);
        end else begin
          excess_q <= excess[ExposureWidth-1:0];
        end
      end
      default: ;
    endcase
  end

  // RESULT
  ambient_t ambient_q;

  always_ff @(posedge clk_i) begin
    if (state_q == StateStart && !divide_start) begin
      ambient_q <= AmbientWidth'(block_min_q) << BlockShift;
    end else if (state_q == StateDivide && divider_done) begin
      if (quotient[DividendWidth-1:AmbientWidth] != '0) begin
        ambient_q <= AmbientMax;
      end else begin
        ambient_q <= quotient[AmbientWidth-1:0];
      end
    end
  end

  assign job_ready_o        = state_q == StateIdle;
  assign oow_read_o         = state_q == StateEnds;
  assign oow_read_buffer_o  = buffer_q;
  assign oow_read_channel_o = channel_q;

  assign info_valid_o       = state_q == StateHold;
  always_comb begin
    info_o                = '0;
    info_o.buffer         = buffer_q;
    info_o.channel        = channel_q;
    info_o.ambient        = ambient_q;
    info_o.windowed       = windowed_q;
    info_o.saturated      = saturated_q;
    info_o.pileup_clamped = clamped_q;
    info_o.ue             = ue_q;
    info_o.last_in_frame  = last_in_frame_q;
  end

  // ASSERTIONS
  `LRP_ASSERT(DividerIdleOnStart, divide_start |-> !divider_busy, clk_i, rst_ni)
  `LRP_ASSERT(DoneOnlyWhileDividing, divider_done |-> state_q == StateDivide, clk_i, rst_ni)
  `LRP_ASSERT_INIT(BlockFitsAmbient, BlockWidth + BlockShift <= AmbientWidth)
  `LRP_ASSERT_INIT(DividendHoldsCount,
                   DividendWidth >= OutOfWindowWidth + CountShift + (1 << ZoomShiftWidth) - 1)
  `LRP_ASSERT_INIT(DividendHoldsRate, DividendWidth >= SumWidth + SumShift)
  `LRP_ASSERT_INIT(BytesCoverCount, CountBytes * ByteWidth == OutOfWindowWidth && CountBytes == 3)
  `LRP_ASSERT_INIT(BytesCoverSpan, SpanBytes * ByteWidth >= RangeWidth)
  `LRP_ASSERT_INIT(DivisorHoldsExposure, DivisorWidth >= ShotCountWidth + RangeWidth)
  `LRP_ASSERT(
      RateExact,
      state_q == StateExcess |-> 64'(rate_q) == 64'(count_q) * 64'(shots_q) && 64'(dead_q) == 64'(count_q) * 64'(delta_q) && 64'(exposure_q) == 64'(shots_q) * 64'(span_q),
      clk_i, rst_ni)
  `LRP_ASSERT(ExposureFits, state_q == StateProducts |-> (span_q >> RangeWidth) == '0, clk_i,
              rst_ni)
  `LRP_ASSERT(GateOrdered, state_q == StateSpan |-> gate_length_q >= covered_q, clk_i, rst_ni)
  `LRP_ASSERT(InfoHeldUntilTaken,
              info_valid_o && !info_ready_i |=> info_valid_o && $stable(info_o), clk_i, rst_ni)
  `LRP_ASSERT_KNOWN(StateKnown, state_q, clk_i, rst_ni)

`ifndef SYNTHESIS
  // max(1, S * U - N * Delta) on 64 bits
  logic signed [63:0] exact_difference;
  logic        [63:0] exact_excess;

  assign exact_difference = $signed(64'(exposure_q)) - $signed(64'(dead_q));
  assign exact_excess = exact_difference > 64'sd1 ? 64'(exact_difference) : 64'd1;

  `LRP_ASSERT(ExcessExact, state_q == StateStart |-> 64'(excess_q) == exact_excess, clk_i, rst_ni)
`endif

endmodule
