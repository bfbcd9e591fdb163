module tb_lrp_hist_preload
  import lrp_pkg::*;
  import tb_lrp_top_pkg::*;
(
    input  logic                                   clk_i,
    input  longint                                 cycle_i,
    input  logic                                   request_i,
    input  channel_t                               channel_i,
    input  logic     [NumBins-1:0][CountWidth-1:0] counts_i,
    output logic                                   done_o
);

  // A channel has 16 rows in every bank, each holding four bins 16 apart.
  localparam int unsigned BlockBits = RowWidth - ChannelWidth;
  localparam int unsigned NibbleBits = BinWidth - BlockBits - RowLaneWidth;

  logic                                     enable_q;
  hist_row_t                                row_q;
  ecc_word_t [NumBanks-1:0][NumBuffers-1:0] word_q;
  int                                       preload_fd;

  // RAM WRITE PORTS
  // The write port of every bank RAM of both buffers is forced while a channel is written, and
  // released after it, so the block's own writes resume unchanged.
  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_bank
    for (genvar buffer = 0; buffer < NumBuffers; buffer++) begin : gen_buffer
      always @(posedge enable_q) begin
        force tb_lrp_top.u_dut.u_hist.gen_bank[bank].gen_ram[buffer].u_ram.write_enable_i = 1'b1;
        force tb_lrp_top.u_dut.u_hist.gen_bank[bank].gen_ram[buffer].u_ram.write_row_i = row_q;
        force tb_lrp_top.u_dut.u_hist.gen_bank[bank].gen_ram[buffer].u_ram.write_data_i =
            word_q[bank][buffer];
      end
      always @(negedge enable_q) begin
        release tb_lrp_top.u_dut.u_hist.gen_bank[bank].gen_ram[buffer].u_ram.write_enable_i;
        release tb_lrp_top.u_dut.u_hist.gen_bank[bank].gen_ram[buffer].u_ram.write_row_i;
        release tb_lrp_top.u_dut.u_hist.gen_bank[bank].gen_ram[buffer].u_ram.write_data_i;
      end
    end
  end

  // ONE CHANNEL
  // Inputs change at the falling edge, so each rising edge writes one row in all 32 RAMs, with
  // the check byte of each buffer's copy.
  task automatic write_channel(channel_t channel, logic [NumBins-1:0][CountWidth-1:0] counts);
    ecc_data_t [NumBanks-1:0] data;
    bin_t bin;
    $fdisplay(preload_fd, "%0d %0d", cycle_i, channel);
    for (int block = 0; block < (1 << BlockBits); block++) begin
      @(negedge clk_i);
      row_q = {channel, BlockBits'(block)};
      for (int nibble = 0; nibble < (1 << NibbleBits); nibble++) begin
        for (int lane = 0; lane < RowLanes; lane++) begin
          bin = {BlockBits'(block), RowLaneWidth'(lane), NibbleBits'(nibble)};
          data[bank_of(channel, bin)][lane*CountWidth+:CountWidth] = counts[bin];
        end
      end
      for (int bank = 0; bank < NumBanks; bank++) begin
        for (int buffer = 0; buffer < NumBuffers; buffer++) begin
          word_q[bank][buffer] = {
            ecc_check(data[bank], ecc_addr_of(buffer_t'(buffer), row_q)), data[bank]
          };
        end
      end
      enable_q = 1'b1;
    end
    @(negedge clk_i);
    enable_q = 1'b0;
  endtask

  initial begin
    enable_q   = 1'b0;
    row_q      = '0;
    word_q     = '0;
    done_o     = 1'b0;
    preload_fd = open_log("preload.txt");
    forever begin
      @(posedge clk_i);
      if (request_i && !done_o) begin
        write_channel(channel_i, counts_i);
        done_o = 1'b1;
      end else if (!request_i) begin
        done_o = 1'b0;
      end
    end
  end

  final $fclose(preload_fd);

endmodule
