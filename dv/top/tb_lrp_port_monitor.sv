module tb_lrp_port_monitor
  import lrp_pkg::*;
  import tb_lrp_top_pkg::*;
(
    input logic                         clk_i,
    input longint                       cycle_i,
    input logic                         armed_i,
    input logic                         active_i,
    input logic                         quiet_i,
    input logic                         psel_i,
    input logic                         penable_i,
    input logic                         pwrite_i,
    input logic                         pready_i,
    input logic   [   ApbDataWidth-1:0] prdata_i,
    input logic                         pslverr_i,
    input logic                         irq_i,
    input logic                         laser_trig_i,
    input logic   [    NumChannels-1:0] spad_gate_i,
    input logic                         frame_sync_i,
    input logic                         m_axis_tvalid_i,
    input logic                         m_axis_tready_i,
    input logic   [StreamDataWidth-1:0] m_axis_tdata_i,
    input logic                         m_axis_tlast_i,
    input logic                         m_axi_awvalid_i,
    input logic                         m_axi_awready_i,
    input logic   [   AxiAddrWidth-1:0] m_axi_awaddr_i,
    input logic   [    AxiLenWidth-1:0] m_axi_awlen_i,
    input logic   [                2:0] m_axi_awsize_i,
    input logic   [                1:0] m_axi_awburst_i,
    input logic                         m_axi_wvalid_i,
    input logic                         m_axi_wready_i,
    input logic   [   AxiDataWidth-1:0] m_axi_wdata_i,
    input logic   [   AxiStrbWidth-1:0] m_axi_wstrb_i,
    input logic                         m_axi_wlast_i,
    input logic                         m_axi_bready_i
);

  int   irq_fd;
  logic irq_logged_q;

  // OUTPUTS QUIET IN RESET
  QuietInReset :
  assert property (@(posedge clk_i) quiet_i |->
      !pready_i && !irq_i && !laser_trig_i && spad_gate_i == '0 && !frame_sync_i &&
      !m_axis_tvalid_i && !m_axi_awvalid_i && !m_axi_wvalid_i && !m_axi_bready_i)
  else score::fail($sformatf("an output is active at %0d while the design is in reset", cycle_i));

  // KNOWN OUTPUTS
  // Every output must be known from the end of reset. The payload of a valid/ready channel is
  // checked only while its valid is high, because the stream and write data registers are not
  // reset and the protocols leave idle payload free.
  function automatic string unknown_outputs();
    string names;
    names = "";
    if ($isunknown({pready_i, prdata_i, pslverr_i})) names = {names, " apb"};
    if ($isunknown(irq_i)) names = {names, " irq"};
    if ($isunknown({laser_trig_i, frame_sync_i})) names = {names, " trigger/sync"};
    if ($isunknown(spad_gate_i)) names = {names, " spad_gate"};
    if ($isunknown({m_axis_tvalid_i, m_axi_awvalid_i, m_axi_wvalid_i, m_axi_bready_i}))
      names = {names, " valid/ready"};
    if (m_axis_tvalid_i && $isunknown({m_axis_tdata_i, m_axis_tlast_i}))
      names = {names, " tdata/tlast"};
    if (m_axi_awvalid_i && $isunknown(
            {m_axi_awaddr_i, m_axi_awlen_i, m_axi_awsize_i, m_axi_awburst_i}
        ))
      names = {names, " aw payload"};
    if (m_axi_wvalid_i && $isunknown({m_axi_wdata_i, m_axi_wstrb_i, m_axi_wlast_i}))
      names = {names, " w payload"};
    return names;
  endfunction

  OutputsKnown :
  assert property (@(posedge clk_i) disable iff (!armed_i || !active_i)
      unknown_outputs().len() == 0)
  else score::fail($sformatf("unknown output at %0d:%s", cycle_i, unknown_outputs()));

  // APB
  ReadDataZero :
  assert property (@(posedge clk_i) disable iff (!active_i)
      psel_i && penable_i && pready_i && (pwrite_i || pslverr_i) |-> prdata_i == '0)
  else score::fail($sformatf("prdata %08h on a write or error at %0d", prdata_i, cycle_i));

  // PULSES
  TriggerPulse :
  assert property (@(posedge clk_i) disable iff (!active_i) laser_trig_i |=> !laser_trig_i)
  else score::fail($sformatf("laser_trig_o high in two cycles at %0d", cycle_i));

  SyncPulse :
  assert property (@(posedge clk_i) disable iff (!active_i) frame_sync_i |=> !frame_sync_i)
  else score::fail($sformatf("frame_sync_o high in two cycles at %0d", cycle_i));

  // POINT STREAM
  StreamHold :
  assert property (@(posedge clk_i) disable iff (!active_i)
      m_axis_tvalid_i && !m_axis_tready_i |=>
      m_axis_tvalid_i && $stable(
      m_axis_tdata_i
  ) && $stable(
      m_axis_tlast_i
  ))
  else score::fail($sformatf("point stream payload changed before acceptance at %0d", cycle_i));

  // AXI4 WRITE MASTER
  AddressHold :
  assert property (@(posedge clk_i) disable iff (!active_i)
      m_axi_awvalid_i && !m_axi_awready_i |=>
      m_axi_awvalid_i && $stable(
      m_axi_awaddr_i
  ) && $stable(
      m_axi_awlen_i
  ) && $stable(
      m_axi_awsize_i
  ) && $stable(
      m_axi_awburst_i
  ))
  else score::fail($sformatf("AXI address changed before acceptance at %0d", cycle_i));

  DataHold :
  assert property (@(posedge clk_i) disable iff (!active_i)
      m_axi_wvalid_i && !m_axi_wready_i |=>
      m_axi_wvalid_i && $stable(
      m_axi_wdata_i
  ) && $stable(
      m_axi_wstrb_i
  ) && $stable(
      m_axi_wlast_i
  ))
  else score::fail($sformatf("AXI write data changed before acceptance at %0d", cycle_i));

  AddressShape :
  assert property (@(posedge clk_i) disable iff (!active_i)
      m_axi_awvalid_i |-> m_axi_awsize_i == 3'd4 && m_axi_awburst_i == 2'd1 &&
      m_axi_awaddr_i[3:0] == 4'h0 && m_axi_awlen_i < AxiMaxBurst)
  else
    score::fail($sformatf(
                "AXI address %08h len %0d size %0d burst %0d at %0d",
                m_axi_awaddr_i,
                m_axi_awlen_i,
                m_axi_awsize_i,
                m_axi_awburst_i,
                cycle_i
                ));

  // INTERRUPT LOG
  always @(posedge clk_i) begin
    if (armed_i && irq_i !== irq_logged_q) begin
      $fdisplay(irq_fd, "%0d %0d", cycle_i, irq_i);
      irq_logged_q <= irq_i;
    end
  end

  initial begin
    irq_logged_q = 1'b0;
    irq_fd = open_log("irq.txt");
  end

  final $fclose(irq_fd);

endmodule
