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

  // Stands in for the preload on the synthesized netlist, whose bank RAM wrappers are no longer
  // modules to force. A case that asks for a preload fails there rather than run on empty RAMs.
  int preload_fd;

  initial begin
    done_o     = 1'b0;
    preload_fd = open_log("preload.txt");
    forever begin
      @(posedge clk_i);
      if (request_i)
        score::fail($sformatf(
                    "cycle %0d: no preload of channel %0d on the netlist", cycle_i, channel_i));
    end
  end

  final $fclose(preload_fd);

endmodule
