// Iterative integer square root that retires one root bit per cycle.
module lrp_isqrt #(
    parameter int unsigned RadicandWidth = 44,
    localparam int unsigned RootWidth = RadicandWidth / 2,
    localparam int unsigned StepWidth = $clog2(RootWidth + 1)
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     start_i,
    input  logic [RadicandWidth-1:0] radicand_i,
    output logic                     busy_o,
    output logic                     done_o,
    output logic [    RootWidth-1:0] root_o
);
  `include "lrp_assert.svh"

  // STATE
  logic                     busy_q;
  logic                     done_q;
  logic [    StepWidth-1:0] steps_q;  // root bits still to retire
  logic [RadicandWidth-1:0] radicand_q;  // unused radicand bits, two per step from the top
  logic [      RootWidth:0] remainder_q;
  logic [    RootWidth-1:0] root_q;

  // ONE DIGIT STEP
  logic [    RootWidth+2:0] partial;
  logic [    RootWidth+2:0] trial;
  logic [    RootWidth+3:0] difference;  // top bit is the borrow
  logic                     fits;

  assign partial    = {remainder_q, radicand_q[RadicandWidth-1-:2]};
  assign trial      = {1'b0, root_q, 2'b01};
  assign difference = {1'b0, partial} - {1'b0, trial};
  assign fits       = !difference[RootWidth+3];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      done_q  <= 1'b0;
      steps_q <= '0;
    end else begin
      done_q <= 1'b0;
      if (start_i && !busy_q) begin
        busy_q  <= 1'b1;
        steps_q <= StepWidth'(RootWidth);
      end else if (busy_q) begin
        steps_q <= steps_q - 1'b1;
        if (steps_q == StepWidth'(1)) begin
          busy_q <= 1'b0;
          done_q <= 1'b1;
        end
      end
    end
  end

  // Datapath registers carry no reset because busy_q and done_q qualify them.
  always_ff @(posedge clk_i) begin
    if (start_i && !busy_q) begin
      radicand_q  <= radicand_i;
      remainder_q <= '0;
      root_q      <= '0;
    end else if (busy_q) begin
      radicand_q  <= {radicand_q[RadicandWidth-3:0], 2'b00};
      remainder_q <= fits ? difference[RootWidth:0] : partial[RootWidth:0];
      root_q      <= {root_q[RootWidth-2:0], fits};
    end
  end

  assign busy_o = busy_q;
  assign done_o = done_q;
  assign root_o = root_q;

  // ASSERTIONS
  `LRP_ASSERT_INIT(RadicandEven, RadicandWidth % 2 == 0 && RadicandWidth >= 4)
  `LRP_ASSERT(StartOnlyWhenIdle, start_i |-> !busy_q, clk_i, rst_ni)
  `LRP_ASSERT(DoneAfterBusy, done_q |-> $past(busy_q) && !busy_q, clk_i, rst_ni)
  `LRP_ASSERT(StepsZeroWhenIdle, !busy_q |-> steps_q == '0, clk_i, rst_ni)
  `LRP_ASSERT(RemainderBound, done_q |-> remainder_q <= {root_q, 1'b0}, clk_i, rst_ni)
  `LRP_ASSERT_KNOWN(BusyKnown, busy_q, clk_i, rst_ni)
  `LRP_ASSERT_KNOWN(DoneKnown, done_q, clk_i, rst_ni)

endmodule
