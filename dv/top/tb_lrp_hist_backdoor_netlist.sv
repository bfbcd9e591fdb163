module tb_lrp_hist_backdoor
  import lrp_pkg::*;
  import tb_lrp_top_pkg::*;
#(
    parameter int unsigned BankCount = NumBanks
) (
    input logic clk_i
);

  // Stands in for the backdoor on the synthesized netlist, which has no behavioural bank
  // arrays. A case that plants a fault fails there rather than run without it.
  function automatic void refuse(string what, buffer_t buffer, bank_t bank, hist_row_t row);
    score::fail($sformatf(
                "no histogram backdoor on the netlist: %s of buffer %0d bank %0d row %0d",
                what,
                buffer,
                bank,
                row
                ));
  endfunction

  task automatic flip(buffer_t buffer, bank_t bank, hist_row_t row, int unsigned bit_index);
    refuse("flip", buffer, bank, row);
  endtask

  task automatic peek(buffer_t buffer, bank_t bank, hist_row_t row, output ecc_word_t word);
    refuse("peek", buffer, bank, row);
    word = 'x;
  endtask

  task automatic poke(buffer_t buffer, bank_t bank, hist_row_t row, ecc_word_t word);
    refuse("poke", buffer, bank, row);
  endtask

  task automatic read_fault(buffer_t buffer, bank_t bank, hist_row_t row, buffer_t buffer_xor,
                            hist_row_t row_xor);
    refuse("read fault", buffer, bank, row);
  endtask

endmodule
