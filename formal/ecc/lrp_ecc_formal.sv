// Codec harness: one encoded row decoded clean, with one or two flipped bits and at a wrong row.
module lrp_ecc_formal
  import lrp_pkg::*;
#(
    localparam int unsigned AddrBitWidth = $clog2(EccAddrWidth)
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input ecc_data_t                    data_i,
    input ecc_addr_t                    addr_i,
    input logic      [ EccBitWidth-1:0] flip_a_i,
    input logic      [ EccBitWidth-1:0] flip_b_i,
    input logic      [AddrBitWidth-1:0] addr_bit_a_i,
    input logic      [AddrBitWidth-1:0] addr_bit_b_i
);
  `include "lrp_assert.svh"

  // REFERENCE COLUMNS
  // Built from the rule of the specification, not from the generated matrix, so that a wrong
  // column in the matrix fails the reference check even where the code stays SEC-DED.
  typedef logic [EccDataWidth-1:0][EccCheckWidth-1:0] data_columns_t;
  typedef logic [EccAddrWidth-1:0][EccCheckWidth-1:0] addr_columns_t;

  function automatic int unsigned weight_of(int unsigned value);
    int unsigned count;
    count = 0;
    for (int unsigned i = 0; i < EccCheckWidth; i++) begin
      count += (value >> i) & 1;
    end
    return count;
  endfunction

  function automatic data_columns_t reference_data_columns();
    data_columns_t columns;
    int unsigned   next;
    columns = '0;
    next = 0;
    for (int unsigned weight = 3; weight <= 5; weight += 2) begin
      for (int unsigned value = 0; value < (1 << EccCheckWidth); value++) begin
        if (weight_of(value) == weight && next < EccDataWidth) begin
          columns[next] = EccCheckWidth'(value);
          next++;
        end
      end
    end
    return columns;
  endfunction

  function automatic addr_columns_t reference_addr_columns();
    addr_columns_t columns;
    int unsigned   seen;
    int unsigned   next;
    columns = '0;
    seen = 0;
    next = 0;
    for (int unsigned value = 0; value < (1 << EccCheckWidth); value++) begin
      if (weight_of(value) == 5) begin
        // The first eight of weight 5 are data columns
        if (seen >= 8 && next < EccAddrWidth) begin
          columns[next] = EccCheckWidth'(value);
          next++;
        end
        seen++;
      end
    end
    return columns;
  endfunction

  localparam data_columns_t DataColumns = reference_data_columns();
  localparam addr_columns_t AddrColumns = reference_addr_columns();

  function automatic ecc_check_t reference_check(ecc_data_t data, ecc_addr_t addr);
    ecc_check_t check;
    check = '0;
    for (int unsigned i = 0; i < EccDataWidth; i++) begin
      if (data[i]) check ^= DataColumns[i];
    end
    for (int unsigned k = 0; k < EccAddrWidth; k++) begin
      if (addr[k]) check ^= AddrColumns[k];
    end
    return check;
  endfunction

  // Syndrome of one flipped stored bit
  function automatic ecc_check_t reference_syndrome(logic [EccBitWidth-1:0] position);
    ecc_check_t syndrome;
    syndrome = '0;
    for (int unsigned i = 0; i < EccDataWidth; i++) begin
      if (position == EccBitWidth'(i)) syndrome = DataColumns[i];
    end
    for (int unsigned j = 0; j < EccCheckWidth; j++) begin
      if (position == EccBitWidth'(EccDataWidth + j)) syndrome = EccCheckWidth'(1 << j);
    end
    return syndrome;
  endfunction

  // ENCODE
  ecc_check_t check;
  ecc_word_t  word;

  lrp_ecc_enc u_enc (
      .data_i (data_i),
      .addr_i (addr_i),
      .check_o(check)
  );

  assign word = {check, data_i};

  // FAULTS
  ecc_word_t single_mask;
  ecc_word_t double_mask;
  ecc_addr_t addr_mask;
  ecc_word_t single_word;
  ecc_word_t double_word;
  ecc_addr_t wrong_addr;

  always_comb begin
    single_mask = '0;
    double_mask = '0;
    for (int unsigned i = 0; i < EccWordWidth; i++) begin
      single_mask[i] = flip_a_i == EccBitWidth'(i);
      double_mask[i] = flip_a_i == EccBitWidth'(i) || flip_b_i == EccBitWidth'(i);
    end
    addr_mask = '0;
    for (int unsigned k = 0; k < EccAddrWidth; k++) begin
      addr_mask[k] = addr_bit_a_i == AddrBitWidth'(k) || addr_bit_b_i == AddrBitWidth'(k);
    end
  end

  assign single_word = word ^ single_mask;
  assign double_word = word ^ double_mask;
  assign wrong_addr  = addr_i ^ addr_mask;

  // DECODE
  ecc_data_t  clean_data;
  ecc_check_t clean_syndrome;
  ecc_class_e clean_class;
  ecc_data_t  single_data;
  ecc_check_t single_syndrome;
  ecc_class_e single_class;
  ecc_data_t  double_data;
  ecc_class_e double_class;
  ecc_data_t  wrong_data;
  ecc_class_e wrong_class;

  lrp_ecc_dec u_dec_clean (
      .word_i    (word),
      .addr_i    (addr_i),
      .data_o    (clean_data),
      .syndrome_o(clean_syndrome),
      .class_o   (clean_class)
  );

  lrp_ecc_dec u_dec_single (
      .word_i    (single_word),
      .addr_i    (addr_i),
      .data_o    (single_data),
      .syndrome_o(single_syndrome),
      .class_o   (single_class)
  );

  lrp_ecc_dec u_dec_double (
      .word_i    (double_word),
      .addr_i    (addr_i),
      .data_o    (double_data),
      .syndrome_o(),
      .class_o   (double_class)
  );

  lrp_ecc_dec u_dec_wrong (
      .word_i    (word),
      .addr_i    (wrong_addr),
      .data_o    (wrong_data),
      .syndrome_o(),
      .class_o   (wrong_class)
  );

  // PROPERTIES
  // Inputs out of range leave the case open: an index of 72 or more flips nothing, and equal
  // indices make a single flip or a one-bit address difference.
  logic single_in_range;
  logic double_in_range;
  logic addr_in_range;
  logic encoded_per_rule;
  logic clean_decoded;
  ecc_check_t single_syndrome_expected;
  logic single_corrected;
  logic double_detected;
  logic wrong_row_detected;

  assign single_in_range = 32'(flip_a_i) < EccWordWidth;
  assign double_in_range = single_in_range && 32'(flip_b_i) < EccWordWidth && flip_a_i != flip_b_i;
  assign addr_in_range = 32'(addr_bit_a_i) < EccAddrWidth && 32'(addr_bit_b_i) < EccAddrWidth;

  assign encoded_per_rule = check == reference_check(data_i, addr_i);
  assign clean_decoded = clean_class == EccClean && clean_data == data_i && clean_syndrome == '0;
  assign single_syndrome_expected = reference_syndrome(flip_a_i);
  assign single_corrected = !single_in_range || (single_class == EccCorrected
      && single_data == data_i && single_syndrome == single_syndrome_expected);
  assign double_detected = !double_in_range || (double_class == EccUncorrectable
      && double_data == double_word[EccDataWidth-1:0]);
  assign wrong_row_detected = !addr_in_range || (wrong_class == EccUncorrectable
      && wrong_data == data_i);

  `LRP_ASSERT(EncodedPerRule, encoded_per_rule, clk_i, rst_ni)
  `LRP_ASSERT(CleanDecoded, clean_decoded, clk_i, rst_ni)
  `LRP_ASSERT(SingleCorrected, single_corrected, clk_i, rst_ni)
  `LRP_ASSERT(DoubleDetected, double_detected, clk_i, rst_ni)
  `LRP_ASSERT(WrongRowDetected, wrong_row_detected, clk_i, rst_ni)

`ifdef FORMAL
  always_comb begin
    assume (single_in_range);
    assume (double_in_range);
    assume (addr_in_range);
    assert (encoded_per_rule);
    assert (clean_decoded);
    assert (single_corrected);
    assert (double_detected);
    assert (wrong_row_detected);
  end

  // Reachability of the cases
  always_comb begin
    cover (32'(flip_a_i) == EccWordWidth - 1 && single_class == EccCorrected);
    cover (32'(flip_a_i) < EccDataWidth && single_class == EccCorrected && data_i != '0);
    cover (32'(flip_a_i) >= EccDataWidth && 32'(flip_b_i) < EccDataWidth
           && double_class == EccUncorrectable);
    cover (addr_bit_a_i == addr_bit_b_i && 32'(addr_bit_a_i) == EccAddrWidth - 1
           && wrong_class == EccUncorrectable);
    cover (addr_bit_a_i != addr_bit_b_i && wrong_class == EccUncorrectable);
  end
`endif

endmodule
