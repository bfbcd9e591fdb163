// Unsigned restoring divider that retires one quotient bit per cycle.
module lrp_divider #(
    parameter int unsigned DividendWidth = 32,
    parameter int unsigned DivisorWidth = 16,
    localparam int unsigned StepWidth = $clog2(DividendWidth + 1)
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     start_i,
    input  logic [DividendWidth-1:0] dividend_i,
    input  logic [ DivisorWidth-1:0] divisor_i,
    output logic                     busy_o,
    output logic                     done_o,
    output logic [DividendWidth-1:0] quotient_o,
    output logic [ DivisorWidth-1:0] remainder_o
);
  `include "lrp_assert.svh"

  // STATE
  logic                     busy_q;
  logic                     done_q;
  logic [    StepWidth-1:0] steps_q;  // quotient bits still to retire
  logic [DividendWidth-1:0] shift_q;  // dividend bits above, quotient bits below
  logic [ DivisorWidth-1:0] remainder_q;
  logic [ DivisorWidth-1:0] divisor_q;

  // ONE RESTORING STEP
  logic [   DivisorWidth:0] trial;
  logic [ DivisorWidth+1:0] difference;  // top bit is the borrow
  logic                     fits;

  assign trial      = {remainder_q, shift_q[DividendWidth-1]};
  assign difference = {1'b0, trial} - {2'b00, divisor_q};
  assign fits       = !difference[DivisorWidth+1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      done_q  <= 1'b0;
      steps_q <= '0;
    end else begin
      done_q <= 1'b0;
      if (start_i && !busy_q) begin
        busy_q  <= 1'b1;
        steps_q <= StepWidth'(DividendWidth);
      end else if (busy_q) begin
        steps_q <= steps_q - 1'b1;
        if (steps_q == StepWidth'(1)) begin
          busy_q <= 1'b0;
          done_q <= 1'b1;
        end
      end
    end
  end

  // Operand and result registers carry no reset because busy_q and done_q qualify them.
  always_ff @(posedge clk_i) begin
    if (start_i && !busy_q) begin
      shift_q     <= dividend_i;
      divisor_q   <= divisor_i;
      remainder_q <= '0;
    end else if (busy_q) begin
      shift_q     <= {shift_q[DividendWidth-2:0], fits};
      remainder_q <= fits ? difference[DivisorWidth-1:0] : trial[DivisorWidth-1:0];
    end
  end

  assign busy_o      = busy_q;
  assign done_o      = done_q;
  assign quotient_o  = shift_q;
  assign remainder_o = remainder_q;

  // ASSERTIONS
  `LRP_ASSERT_INIT(DividendWide, DividendWidth >= 2)
  `LRP_ASSERT_INIT(DivisorWide, DivisorWidth >= 1)
  `LRP_ASSERT(StartOnlyWhenIdle, start_i |-> !busy_q, clk_i, rst_ni)
  `LRP_ASSERT(DoneAfterBusy, done_q |-> $past(busy_q) && !busy_q, clk_i, rst_ni)
  `LRP_ASSERT(StepsZeroWhenIdle, !busy_q |-> steps_q == '0, clk_i, rst_ni)
  `LRP_ASSERT(RemainderBelowDivisor, done_q && divisor_q != '0 |-> remainder_q < divisor_q, clk_i,
              rst_ni)
  `LRP_ASSERT_KNOWN(BusyKnown, busy_q, clk_i, rst_ni)
  `LRP_ASSERT_KNOWN(DoneKnown, done_q, clk_i, rst_ni)

endmodule
