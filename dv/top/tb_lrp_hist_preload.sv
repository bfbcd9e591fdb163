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

  // Each address of a channel holds its 16 bins of one group, one bin per bank.
  localparam int unsigned GroupBins = NumBins / (1 << (BankAddrWidth - ChannelWidth));

  logic                                     enable_q;
  logic [BankAddrWidth-1:0]                 address_q;
  logic [     NumBanks-1:0][CountWidth-1:0] data_q;
  int                                       preload_fd;

  // RAM WRITE PORTS
  // The write port of every bank RAM of both buffers is forced while a channel is written, and
  // released after it, so the block's own writes resume unchanged.
  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_bank
    for (genvar buffer = 0; buffer < NumBuffers; buffer++) begin : gen_buffer
      always @(posedge enable_q) begin
        force tb_lrp_top.u_dut.u_hist.gen_bank[bank].gen_ram[buffer].u_ram.write_enable_i = 1'b1;
        force tb_lrp_top.u_dut.u_hist.gen_bank[bank].gen_ram[buffer].u_ram.write_addr_i = address_q;
        force tb_lrp_top.u_dut.u_hist.gen_bank[bank].gen_ram[buffer].u_ram.write_data_i =
            data_q[bank];
      end
      always @(negedge enable_q) begin
        release tb_lrp_top.u_dut.u_hist.gen_bank[bank].gen_ram[buffer].u_ram.write_enable_i;
        release tb_lrp_top.u_dut.u_hist.gen_bank[bank].gen_ram[buffer].u_ram.write_addr_i;
        release tb_lrp_top.u_dut.u_hist.gen_bank[bank].gen_ram[buffer].u_ram.write_data_i;
      end
    end
  end

  // ONE CHANNEL
  // Inputs change at the falling edge, so each rising edge writes one address in all 32 RAMs.
  task automatic write_channel(channel_t channel, logic [NumBins-1:0][CountWidth-1:0] counts);
    bin_t bin;
    $fdisplay(preload_fd, "%0d %0d", cycle_i, channel);
    for (int group = 0; group < NumBins / GroupBins; group++) begin
      @(negedge clk_i);
      for (int j = 0; j < GroupBins; j++) begin
        bin = bin_t'(group * GroupBins + j);
        data_q[bank_of(channel, bin)] = counts[bin];
        address_q = addr_of(channel, bin);
      end
      enable_q = 1'b1;
    end
    @(negedge clk_i);
    enable_q = 1'b0;
  endtask

  initial begin
    enable_q   = 1'b0;
    address_q  = '0;
    data_q     = '0;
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
