// Divide stage of ranging: the delta, confidence and intensity ratio divisions of one echo.
module lrp_range_divide
  import lrp_pkg::*;
#(
    parameter int unsigned DividendWidth = FilteredWidth + 2 + SubBinFracBits,
    parameter int unsigned DivisorWidth = FilteredWidth + 3,
    parameter int unsigned WeightWidth = FilteredWidth,
    parameter int unsigned ConfidenceFracBits = 11,
    parameter int unsigned QuotientBits = 8,  // the delta quotient is at most 64
    localparam int unsigned ConfidenceDividendWidth = WeightWidth + ConfidenceFracBits,
    localparam int unsigned RatioFracBits = 2 * ShotCountWidth,
    localparam int unsigned RatioWidth = ShotCountWidth + RatioFracBits
) (
    input logic clk_i,
    input logic rst_ni,

    // STAGE
    input  logic load_i,            // the stage takes an item
    input  logic load_echo_i,       // the item taken is an echo
    input  logic load_frame_end_i,  // the item taken ends its frame
    input  logic valid_i,           // the stage holds an item
    input  logic echo_i,            // the item held is an echo
    output logic complete_o,

    // OPERANDS OF THE HELD ECHO
    input logic          [DividendWidth-1:0] magnitude_i,
    input logic          [ DivisorWidth-1:0] denominator_i,
    input logic          [  WeightWidth-1:0] peak_weight_i,
    input logic          [    SqrtWidth-1:0] sigma_i,
    input buffer_t                           buffer_i,
    input shift_t                            shift_i,        // s_c of the echo's channel
    input shift_counts_t                     counts_i,       // count[s] of the echo's buffer

    // RESULTS
    output logic [           QuotientBits-1:0] delta_quotient_o,
    output logic [           DivisorWidth-1:0] delta_remainder_o,
    output logic [ConfidenceDividendWidth-1:0] confidence_quotient_o,
    output logic [             RatioWidth-1:0] ratio_quotient_o,
    output logic                               ratio_inexact_o,
    output logic                               ratio_zero_o
);
  `include "lrp_assert.svh"

  // START AND COMPLETION
  logic                 start_pending_q;
  logic                 delta_done_q;
  logic                 confidence_done_q;
  logic                 delta_start;
  logic                 confidence_start;
  logic                 delta_busy;
  logic                 delta_done;
  logic                 confidence_busy;
  logic                 confidence_done;
  logic                 sigma_zero;
  logic                 ratio_busy;
  logic                 divisions_done;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SqrtWidth-1:0] confidence_remainder;  // quotient is saturated
  /* verilator lint_on UNUSEDSIGNAL */

  assign sigma_zero = sigma_i == '0;

  // Each start waits one cycle after the load, so the stage behind has already captured the
  // previous echo's results, which stay on the divider outputs only until the next start.
  assign delta_start = start_pending_q;
  assign confidence_start = start_pending_q && !sigma_zero;
  assign divisions_done = delta_done_q && confidence_done_q && !ratio_busy;
  assign complete_o = !echo_i || (!start_pending_q && divisions_done);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_pending_q   <= 1'b0;
      delta_done_q      <= 1'b0;
      confidence_done_q <= 1'b0;
    end else if (load_i) begin
      start_pending_q   <= load_echo_i;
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

  // DELTA DIVISION
  // Eight restoring steps from a preloaded remainder give the quotient. Each step takes two
  // cycles, with the 44-bit subtract split into halves and the borrow registered between them,
  // to keep a subtract of that width out of one cycle.
  localparam int unsigned TrialWidth = DivisorWidth + 1;
  localparam int unsigned TrialLowBits = TrialWidth / 2;
  localparam int unsigned TrialHighBits = TrialWidth - TrialLowBits;
  localparam int unsigned StepWidth = $clog2(QuotientBits + 1);

  logic                    delta_running_q;
  logic                    delta_finished_q;
  logic                    delta_high_half_q;  // low half done, high half next
  logic [   StepWidth-1:0] delta_steps_q;  // quotient bits still to retire
  logic [DivisorWidth-1:0] delta_divisor_q;
  logic [DivisorWidth-1:0] delta_remainder_q;
  logic [QuotientBits-1:0] delta_bits_q;  // dividend bits still to bring in
  logic [QuotientBits-1:0] delta_quotient_q;
  logic [TrialLowBits-1:0] delta_low_q;
  logic                    delta_borrow_q;

  logic [  TrialWidth-1:0] delta_trial;
  logic [  TrialWidth-1:0] delta_divisor_wide;
  logic [  TrialLowBits:0] delta_low;
  logic [ TrialHighBits:0] delta_high;
  logic                    delta_fits;

  assign delta_trial = {delta_remainder_q, delta_bits_q[QuotientBits-1]};
  assign delta_divisor_wide = TrialWidth'(delta_divisor_q);
  assign delta_low = {1'b0, delta_trial[TrialLowBits-1:0]}
      - {1'b0, delta_divisor_wide[TrialLowBits-1:0]};
  assign delta_high = {1'b0, delta_trial[TrialWidth-1-:TrialHighBits]}
      - {1'b0, delta_divisor_wide[TrialWidth-1-:TrialHighBits]}
      - (TrialHighBits + 1)'(delta_borrow_q);
  assign delta_fits = !delta_high[TrialHighBits];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delta_running_q   <= 1'b0;
      delta_finished_q  <= 1'b0;
      delta_high_half_q <= 1'b0;
      delta_steps_q     <= '0;
    end else begin
      delta_finished_q <= 1'b0;
      if (delta_start && !delta_running_q) begin
        delta_running_q   <= 1'b1;
        delta_high_half_q <= 1'b0;
        delta_steps_q     <= StepWidth'(QuotientBits);
      end else if (delta_running_q) begin
        delta_high_half_q <= !delta_high_half_q;
        if (delta_high_half_q) begin
          delta_steps_q <= delta_steps_q - 1'b1;
          if (delta_steps_q == StepWidth'(1)) begin
            delta_running_q  <= 1'b0;
            delta_finished_q <= 1'b1;
          end
        end
      end
    end
  end

  // Datapath registers carry no reset because the busy and done flags qualify them.
  always_ff @(posedge clk_i) begin
    if (delta_start && !delta_running_q) begin
      delta_divisor_q   <= denominator_i;
      delta_remainder_q <= DivisorWidth'(magnitude_i >> QuotientBits);
      delta_bits_q      <= magnitude_i[QuotientBits-1:0];
      delta_quotient_q  <= '0;
    end else if (delta_running_q && !delta_high_half_q) begin
      delta_low_q    <= delta_low[TrialLowBits-1:0];
      delta_borrow_q <= delta_low[TrialLowBits];
    end else if (delta_running_q) begin
      delta_remainder_q <= delta_fits ? DivisorWidth'({delta_high[TrialHighBits-1:0], delta_low_q})
          : DivisorWidth'(delta_trial);
      delta_bits_q <= delta_bits_q << 1;
      delta_quotient_q <= {delta_quotient_q[QuotientBits-2:0], delta_fits};
    end
  end

  assign delta_busy        = delta_running_q;
  assign delta_done        = delta_finished_q;
  assign delta_quotient_o  = delta_quotient_q;
  assign delta_remainder_o = delta_remainder_q;

  // CONFIDENCE DIVISION
  lrp_divider #(
      .DividendWidth(ConfidenceDividendWidth),
      .DivisorWidth (SqrtWidth)
  ) u_confidence_divider (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (confidence_start),
      .dividend_i ({peak_weight_i, ConfidenceFracBits'(0)}),
      .divisor_i  (sigma_i),
      .busy_o     (confidence_busy),
      .done_o     (confidence_done),
      .quotient_o (confidence_quotient_o),
      .remainder_o(confidence_remainder)
  );

  // INTENSITY RATIO
  // The ratio ceil((count[0] << 32) / count[s_c]) leaves as the floored quotient in UQ16.32 and
  // a flag that the ceiling is one more. It is formed for the first echo of each buffer and
  // shift, beside the echo's own divisions, and kept for the echoes behind it. A frame end
  // clears it, because the buffer's counts change before its next frame. The quotient and
  // remainder stay on the divider until its next start, which comes only after every echo that
  // uses them has left the stage.
  logic                             ratio_valid_q;
  buffer_t                          ratio_buffer_q;
  shift_t                           ratio_shift_q;
  logic                             ratio_zero_q;
  logic                             ratio_matches;
  logic                             ratio_needed;
  logic                             ratio_start;
  logic                             ratio_done;
  shot_count_t                      ratio_divisor;
  logic        [ShotCountWidth-1:0] ratio_remainder;

  assign ratio_divisor = counts_i[shift_i];
  assign ratio_matches = ratio_valid_q && ratio_buffer_q == buffer_i && ratio_shift_q == shift_i;
  assign ratio_needed  = start_pending_q && shift_i != '0 && !ratio_matches;
  assign ratio_start   = ratio_needed && ratio_divisor != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ratio_valid_q <= 1'b0;
    end else if (load_i && load_frame_end_i) begin
      ratio_valid_q <= 1'b0;
    end else if (ratio_needed) begin
      ratio_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ratio_needed) begin
      ratio_buffer_q <= buffer_i;
      ratio_shift_q  <= shift_i;
      ratio_zero_q   <= ratio_divisor == '0;
    end
  end

  lrp_divider #(
      .DividendWidth(RatioWidth),
      .DivisorWidth (ShotCountWidth)
  ) u_ratio_divider (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (ratio_start),
      .dividend_i ({counts_i[0], RatioFracBits'(0)}),
      .divisor_i  (ratio_divisor),
      .busy_o     (ratio_busy),
      .done_o     (ratio_done),
      .quotient_o (ratio_quotient_o),
      .remainder_o(ratio_remainder)
  );

  assign ratio_inexact_o = ratio_remainder != '0;
  assign ratio_zero_o    = ratio_zero_q;

  // ASSERTIONS
  `LRP_ASSERT(DivisorPositive, delta_start |-> denominator_i != '0, clk_i, rst_ni)
  `LRP_ASSERT(DeltaQuotientFits,
              delta_start |-> (magnitude_i >> QuotientBits) < DividendWidth'(denominator_i), clk_i,
              rst_ni)
  `LRP_ASSERT(DeltaWithinRange, delta_done |-> delta_quotient_q <= QuotientBits'(64), clk_i,
              rst_ni)
  `LRP_ASSERT(DividersIdleAtStart, delta_start |-> !delta_busy && !confidence_busy, clk_i, rst_ni)
  `LRP_ASSERT(NoEarlyDone, delta_done |-> !delta_done_q && valid_i, clk_i, rst_ni)
  `LRP_ASSERT(RatioIdleAtStart, ratio_start |-> !ratio_busy, clk_i, rst_ni)
  `LRP_ASSERT(RatioDoneWithEcho, ratio_done |-> valid_i && echo_i, clk_i, rst_ni)
  // A held echo of a shifted channel leaves with the ratio of its own buffer and shift.
  `LRP_ASSERT(RatioMatchesEcho, valid_i && echo_i && complete_o && shift_i != '0 |-> ratio_matches,
              clk_i, rst_ni)

endmodule
