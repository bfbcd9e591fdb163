// Pipelined fixed-point log2 of a 24-bit value by table and linear interpolation.
module lrp_log2
  import lrp_pkg::*;
#(
    localparam int unsigned InputWidth = LogInputWidth,
    localparam int unsigned ExponentWidth = $clog2(InputWidth),
    localparam int unsigned MantissaWidth = 15,  // bits below the leading one
    localparam int unsigned RestWidth = MantissaWidth - LogTableBits
) (
    input  logic                  clk_i,
    input  logic                  enable_i,
    input  logic [InputWidth-1:0] value_i,
    output logic [  LogWidth-1:0] log_o
);
  `include "lrp_assert.svh"

  localparam int unsigned SlopeWidth = 12;
  localparam int unsigned ProductWidth = SlopeWidth + RestWidth;

  // NORMALIZE
  logic [ExponentWidth-1:0] exponent;
  logic [MantissaWidth-1:0] normalized;

  always_comb begin
    exponent = '0;
    for (int bit_index = 0; bit_index < InputWidth; bit_index++) begin
      if (value_i[bit_index]) begin
        exponent = ExponentWidth'(bit_index);
      end
    end
  end

  // Bits more than 15 places below the leading one are dropped.
  assign normalized = MantissaWidth'((value_i << (ExponentWidth'(InputWidth - 1) - exponent)) >>
                                     (InputWidth - 1 - MantissaWidth));

  logic [ExponentWidth-1:0] exponent_1_q;
  logic [MantissaWidth-1:0] mantissa_1_q;

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      exponent_1_q <= exponent;
      mantissa_1_q <= normalized;
    end
  end

  // TABLE
  logic [LogFracBits-1:0] base;
  logic [ SlopeWidth-1:0] slope;

  lrp_log2_table u_table (
      .index_i(mantissa_1_q[MantissaWidth-1-:LogTableBits]),
      .base_o (base),
      .slope_o(slope)
  );

  logic [ExponentWidth-1:0] exponent_2_q;
  logic [RestWidth-1:0] rest_2_q;
  logic [LogFracBits-1:0] base_2_q;
  logic [SlopeWidth-1:0] slope_2_q;

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      exponent_2_q <= exponent_1_q;
      rest_2_q     <= mantissa_1_q[RestWidth-1:0];
      base_2_q     <= base;
      slope_2_q    <= slope;
    end
  end

  // INTERPOLATE
  // The interpolated fraction stays below the next table entry, so it never carries into the
  // exponent.
  logic [ProductWidth-1:0] product;
  logic [ LogFracBits-1:0] fraction;

  assign product  = slope_2_q * rest_2_q;
  assign fraction = base_2_q + LogFracBits'(product >> RestWidth);

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      log_o <= {exponent_2_q, fraction};
    end
  end

  `LRP_ASSERT_INIT(WidthsMatch, ExponentWidth + LogFracBits == LogWidth)
  `LRP_ASSERT_INIT(RestWidthMatch, RestWidth == 6)
  `LRP_ASSERT_INIT(InputHoldsMantissa, InputWidth > MantissaWidth)

endmodule
