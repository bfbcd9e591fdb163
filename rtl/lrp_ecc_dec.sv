// Syndrome, correction and class of a stored histogram row read at its intended address.
module lrp_ecc_dec
  import lrp_pkg::*;
(
    input  ecc_word_t  word_i,
    input  ecc_addr_t  addr_i,
    output ecc_data_t  data_o,
    output ecc_check_t syndrome_o,
    output ecc_class_e class_o
);
  `include "lrp_assert.svh"

  ecc_data_t  read_data;
  ecc_check_t read_check;
  ecc_check_t syndrome;
  ecc_data_t  data_hit;
  logic       check_hit;

  assign read_data  = word_i[EccDataWidth-1:0];
  assign read_check = word_i[EccWordWidth-1:EccDataWidth];
  assign syndrome   = read_check ^ ecc_check(read_data, addr_i);

  // MATCH
  always_comb begin
    for (int unsigned i = 0; i < EccDataWidth; i++) begin
      data_hit[i] = syndrome == EccDataColumns[i];
    end
    check_hit = $countones(syndrome) == 1;
  end

  // CLASS
  always_comb begin
    if (syndrome == '0) begin
      class_o = EccClean;
    end else if ((data_hit != '0) || check_hit) begin
      class_o = EccCorrected;
    end else begin
      class_o = EccUncorrectable;
    end
  end

  assign data_o     = read_data ^ data_hit;
  assign syndrome_o = syndrome;

  `LRP_ASSERT_INIT(WordHoldsDataAndCheck, EccWordWidth == EccDataWidth + EccCheckWidth)

endmodule
