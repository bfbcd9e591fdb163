// Reports every output of the netlist that is unknown once the reset has been released.
module outputs_known
  import lrp_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       pready_o,
    input logic [   ApbDataWidth-1:0] prdata_o,
    input logic                       pslverr_o,
    input logic                       irq_o,
    input logic                       laser_trig_o,
    input logic [    NumChannels-1:0] spad_gate_o,
    input logic                       frame_sync_o,
    input logic                       m_axis_tvalid_o,
    input logic [StreamDataWidth-1:0] m_axis_tdata_o,
    input logic                       m_axis_tlast_o,
    input logic                       m_axi_awvalid_o,
    input logic [   AxiAddrWidth-1:0] m_axi_awaddr_o,
    input logic [    AxiLenWidth-1:0] m_axi_awlen_o,
    input logic [                2:0] m_axi_awsize_o,
    input logic [                1:0] m_axi_awburst_o,
    input logic                       m_axi_wvalid_o,
    input logic [   AxiDataWidth-1:0] m_axi_wdata_o,
    input logic [   AxiStrbWidth-1:0] m_axi_wstrb_o,
    input logic                       m_axi_wlast_o,
    input logic                       m_axi_bready_o
);
  // The synchronizer holds the reset two cycles longer inside.
  localparam int unsigned SettleCycles = 4;
  localparam int unsigned NumOutputs = 20;
  localparam int unsigned ProgressCycles = 1000;

  logic [NumOutputs-1:0] unknown;
  logic [NumOutputs-1:0] reported_q;
  int unsigned released_cycles;
  longint unsigned cycle;
  longint unsigned unknown_cycles;
  longint unsigned checked_cycles;
  string names[NumOutputs] = '{
      "pready_o", "prdata_o", "pslverr_o", "irq_o", "laser_trig_o", "spad_gate_o", "frame_sync_o",
      "m_axis_tvalid_o", "m_axis_tdata_o", "m_axis_tlast_o", "m_axi_awvalid_o", "m_axi_awaddr_o",
      "m_axi_awlen_o", "m_axi_awsize_o", "m_axi_awburst_o", "m_axi_wvalid_o", "m_axi_wdata_o",
      "m_axi_wstrb_o", "m_axi_wlast_o", "m_axi_bready_o"
  };

  assign unknown = {
    $isunknown(pready_o), $isunknown(prdata_o), $isunknown(pslverr_o), $isunknown(irq_o),
    $isunknown(laser_trig_o), $isunknown(spad_gate_o), $isunknown(frame_sync_o),
    $isunknown(m_axis_tvalid_o), $isunknown(m_axis_tdata_o), $isunknown(m_axis_tlast_o),
    $isunknown(m_axi_awvalid_o), $isunknown(m_axi_awaddr_o), $isunknown(m_axi_awlen_o),
    $isunknown(m_axi_awsize_o), $isunknown(m_axi_awburst_o), $isunknown(m_axi_wvalid_o),
    $isunknown(m_axi_wdata_o), $isunknown(m_axi_wstrb_o), $isunknown(m_axi_wlast_o),
    $isunknown(m_axi_bready_o)
  };

  initial begin
    reported_q = '0;
    released_cycles = 0;
    cycle = 0;
    unknown_cycles = 0;
    checked_cycles = 0;
  end

  // Findings are printed rather than raised as errors, so that the testbench and the checker still
  // judge the run. The gate-level target reads the count printed at the end.
  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle % ProgressCycles == 0) begin
      $display("outputs_known: cycle %0d", cycle);
    end
    if (rst_ni !== 1'b1) begin
      released_cycles <= 0;
    end else if (released_cycles < SettleCycles) begin
      released_cycles <= released_cycles + 1;
    end else begin
      checked_cycles <= checked_cycles + 1;
      if (unknown != '0) begin
        unknown_cycles <= unknown_cycles + 1;
        for (int index = 0; index < NumOutputs; index++) begin
          if (unknown[NumOutputs-1-index] && !reported_q[index]) begin
            reported_q[index] <= 1'b1;
            $display("outputs_known: %s is unknown at cycle %0d after the reset", names[index],
                     cycle);
          end
        end
      end
    end
  end

  final begin
    $display("outputs_known: %0d cycles with an unknown output after the reset, of %0d checked",
             unknown_cycles, checked_cycles);
  end

endmodule

bind lrp_top outputs_known u_outputs_known (.*);
