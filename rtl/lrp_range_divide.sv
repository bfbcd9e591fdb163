// Divide stage of ranging: the delta and confidence divisions of one echo.
module lrp_range_divide
  import lrp_pkg::*;
#(
    parameter int unsigned DividendWidth = FilteredWidth + 2 + SubBinFracBits,
    parameter int unsigned DivisorWidth = FilteredWidth + 3,
    parameter int unsigned WeightWidth = FilteredWidth,
    parameter int unsigned ConfidenceFracBits = 11,
    parameter int unsigned QuotientBits = 8,  // the delta quotient is at most 128
    localparam int unsigned ConfidenceDividendWidth = WeightWidth + ConfidenceFracBits
) (
    input logic clk_i,
    input logic rst_ni,

    // STAGE
    input  logic load_i,       // the stage takes an item
    input  logic load_echo_i,  // the item taken is an echo
    input  logic valid_i,      // the stage holds an item
    input  logic echo_i,       // the item held is an echo
    output logic complete_o,

    // OPERANDS OF THE HELD ECHO
    input logic [DividendWidth-1:0] magnitude_i,
    input logic [ DivisorWidth-1:0] denominator_i,
    input logic [  WeightWidth-1:0] peak_weight_i,
    input logic [    SqrtWidth-1:0] sigma_i,

    // RESULTS
    output logic [           QuotientBits-1:0] delta_quotient_o,
    output logic [           DivisorWidth-1:0] delta_remainder_o,
    output logic [ConfidenceDividendWidth-1:0] confidence_quotient_o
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
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SqrtWidth-1:0] confidence_remainder;  // quotient is saturated
  /* verilator lint_on UNUSEDSIGNAL */

  assign sigma_zero       = sigma_i == '0;

  // Each start waits one cycle after the load, so the stage behind has already captured the
  // previous echo's results, which stay on the divider outputs only until the next start.
  assign delta_start      = start_pending_q;
  assign confidence_start = start_pending_q && !sigma_zero;
  assign complete_o       = !echo_i || (!start_pending_q && delta_done_q && confidence_done_q);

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

  // ASSERTIONS
  `LRP_ASSERT(DivisorPositive, delta_start |-> denominator_i != '0, clk_i, rst_ni)
  `LRP_ASSERT(DeltaQuotientFits,
              delta_start |-> (magnitude_i >> QuotientBits) < DividendWidth'(denominator_i), clk_i,
              rst_ni)
  `LRP_ASSERT(DeltaWithinRange, delta_done |-> delta_quotient_q <= QuotientBits'(128), clk_i,
              rst_ni)
  `LRP_ASSERT(DividersIdleAtStart, delta_start |-> !delta_busy && !confidence_busy, clk_i, rst_ni)
  `LRP_ASSERT(NoEarlyDone, delta_done |-> !delta_done_q && valid_i, clk_i, rst_ni)

endmodule
