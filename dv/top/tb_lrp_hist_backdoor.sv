// Testbench access to the stored rows of the histogram bank RAMs.
`ifndef LRP_HIST_ROOT
`define LRP_HIST_ROOT tb_lrp_top.u_dut.u_hist
`endif

module tb_lrp_hist_backdoor
  import lrp_pkg::*;
#(
    parameter int unsigned BankCount = NumBanks
) (
    input logic clk_i
);

  typedef enum int unsigned {
    RequestFlip,
    RequestPeek,
    RequestPoke,
    RequestOverride
  } request_e;

  request_e    request_kind;
  buffer_t     request_buffer;
  bank_t       request_bank;
  hist_row_t   request_row;
  int unsigned request_bit;
  ecc_word_t   request_word;
  int unsigned request_count = 0;
  int unsigned served_count      [BankCount][NumBuffers];
  ecc_word_t   peeked_word       [BankCount][NumBuffers];

  // DISPATCH
  // A hierarchical name needs constant indices, so every RAM has its own process that serves
  // the requests addressed to it.
  for (genvar bank = 0; bank < BankCount; bank++) begin : gen_bank
    for (genvar buffer = 0; buffer < NumBuffers; buffer++) begin : gen_ram
      initial served_count[bank][buffer] = 0;

      always @(request_count) begin
        // Some simulators start the block at time 0 for the initial value, so count 0 is no
        // request.
        if (request_count != 0 && request_bank == bank_t'(bank)
            && request_buffer == buffer_t'(buffer)) begin
          unique case (request_kind)
            RequestFlip:
            `LRP_HIST_ROOT.gen_bank[bank].gen_ram[buffer].u_ram.backdoor_flip(request_row,
                                                                              request_bit);
            RequestPeek:
            peeked_word[bank][buffer] =
                `LRP_HIST_ROOT.gen_bank[bank].gen_ram[buffer].u_ram.backdoor_peek(request_row);
            RequestPoke:
            `LRP_HIST_ROOT.gen_bank[bank].gen_ram[buffer].u_ram.backdoor_poke(request_row,
                                                                              request_word);
            default:
            `LRP_HIST_ROOT.gen_bank[bank].gen_ram[buffer].u_ram.backdoor_read_override(
                request_row, request_word);
          endcase
          served_count[bank][buffer] = request_count;
        end
      end
    end
  end

  task automatic serve(request_e kind, buffer_t buffer, bank_t bank, hist_row_t row,
                       int unsigned bit_index, ecc_word_t word);
    if (int'(bank) >= BankCount) begin
      $fatal(1, "tb_lrp_hist_backdoor: bank %0d does not exist", bank);
    end
    // Calls come while the clock is low, so that none shares a time step with a rising edge.
    if (clk_i !== 1'b0) begin
      $fatal(1, "tb_lrp_hist_backdoor: called while the clock is high");
    end
    request_kind   = kind;
    request_buffer = buffer;
    request_bank   = bank;
    request_row    = row;
    request_bit    = bit_index;
    request_word   = word;
    request_count++;
    wait (served_count[bank][buffer] == request_count);
  endtask

  // TASKS
  task automatic flip(buffer_t buffer, bank_t bank, hist_row_t row, int unsigned bit_index);
    serve(RequestFlip, buffer, bank, row, bit_index, '0);
  endtask

  task automatic peek(buffer_t buffer, bank_t bank, hist_row_t row, output ecc_word_t word);
    serve(RequestPeek, buffer, bank, row, 0, '0);
    word = peeked_word[bank][buffer];
  endtask

  task automatic poke(buffer_t buffer, bank_t bank, hist_row_t row, ecc_word_t word);
    serve(RequestPoke, buffer, bank, row, 0, word);
  endtask

  task automatic read_fault(buffer_t buffer, bank_t bank, hist_row_t row, buffer_t buffer_xor,
                            hist_row_t row_xor);
    ecc_word_t word;
    peek(buffer ^ buffer_xor, bank, row ^ row_xor, word);
    serve(RequestOverride, buffer, bank, row, 0, word);
  endtask

endmodule
