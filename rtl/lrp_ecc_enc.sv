// Check byte of a histogram row over its data and its address.
module lrp_ecc_enc
  import lrp_pkg::*;
(
    input  ecc_data_t  data_i,
    input  ecc_addr_t  addr_i,
    output ecc_check_t check_o
);
  `include "lrp_assert.svh"

  assign check_o = ecc_check(data_i, addr_i);

  `LRP_ASSERT_INIT(ColumnsFitCheck, $bits(EccDataColumns[0]) == EccCheckWidth)

endmodule
