module tb_lrp_top;
  import lrp_pkg::*;
  import tb_lrp_top_pkg::*;

  // CLOCK, RESET AND RUN CONTROL
  logic                                           clk;
  logic                                           rst_n;
  longint                                         cycle;
  logic                                           armed;
  logic                                           active;
  logic                                           quiet;
  int                                             epoch;
  logic                                           reset_request;
  int                                             reset_cycles;
  logic                                           done;
  int                                             frames_started;
  int                                             shots_fired;
  int                                             trailers;
  int                                             outstanding;
  logic                                           preload_request;
  logic   [   ChannelWidth-1:0]                   preload_channel;
  logic   [        NumBins-1:0][  CountWidth-1:0] preload_counts;
  logic                                           preload_done;
  int                                             faults_unapplied;
  int                                             ready_percent;

  // DESIGN PORTS
  logic   [   ApbAddrWidth-1:0]                   paddr;
  logic                                           psel;
  logic                                           penable;
  logic                                           pwrite;
  logic   [   ApbDataWidth-1:0]                   pwdata;
  logic   [                3:0]                   pstrb;
  logic   [                2:0]                   pprot;
  logic                                           pready;
  logic   [   ApbDataWidth-1:0]                   prdata;
  logic                                           pslverr;
  logic                                           irq;
  logic                                           laser_trig;
  logic   [    NumChannels-1:0]                   spad_gate;
  logic                                           frame_sync;
  logic                                           tdc_start_valid;
  logic   [      TickWidth-1:0]                   tdc_start_time;
  logic   [       NumLanes-1:0]                   tdc_ev_valid;
  logic   [       NumLanes-1:0][ChannelWidth-1:0] tdc_ev_channel;
  logic   [       NumLanes-1:0][   TickWidth-1:0] tdc_ev_time;
  logic                                           m_axis_tvalid;
  logic                                           m_axis_tready;
  logic   [StreamDataWidth-1:0]                   m_axis_tdata;
  logic                                           m_axis_tlast;
  logic                                           m_axi_awvalid;
  logic                                           m_axi_awready;
  logic   [   AxiAddrWidth-1:0]                   m_axi_awaddr;
  logic   [    AxiLenWidth-1:0]                   m_axi_awlen;
  logic   [                2:0]                   m_axi_awsize;
  logic   [                1:0]                   m_axi_awburst;
  logic                                           m_axi_wvalid;
  logic                                           m_axi_wready;
  logic   [   AxiDataWidth-1:0]                   m_axi_wdata;
  logic   [   AxiStrbWidth-1:0]                   m_axi_wstrb;
  logic                                           m_axi_wlast;
  logic                                           m_axi_bvalid;
  logic                                           m_axi_bready;
  logic   [                1:0]                   m_axi_bresp;

  tb_lrp_clock_reset u_clock_reset (
      .clk_o          (clk),
      .rst_no         (rst_n),
      .cycle_o        (cycle),
      .armed_o        (armed),
      .active_o       (active),
      .quiet_o        (quiet),
      .epoch_o        (epoch),
      .reset_request_i(reset_request),
      .reset_cycles_i (reset_cycles)
  );

  // DESIGN
  // DESIGN ASSERTIONS
  // From a random initial state the design runs unreset until the first reset, so its own
  // assertions are held off until that reset has been applied.
  initial begin
    $assertoff(0, u_dut);
    wait (armed);
    $asserton(0, u_dut);
  end

  lrp_top u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .paddr_i          (paddr),
      .psel_i           (psel),
      .penable_i        (penable),
      .pwrite_i         (pwrite),
      .pwdata_i         (pwdata),
      .pstrb_i          (pstrb),
      .pprot_i          (pprot),
      .pready_o         (pready),
      .prdata_o         (prdata),
      .pslverr_o        (pslverr),
      .irq_o            (irq),
      .laser_trig_o     (laser_trig),
      .spad_gate_o      (spad_gate),
      .frame_sync_o     (frame_sync),
      .tdc_start_valid_i(tdc_start_valid),
      .tdc_start_time_i (tdc_start_time),
      .tdc_ev_valid_i   (tdc_ev_valid),
      .tdc_ev_channel_i (tdc_ev_channel),
      .tdc_ev_time_i    (tdc_ev_time),
      .m_axis_tvalid_o  (m_axis_tvalid),
      .m_axis_tready_i  (m_axis_tready),
      .m_axis_tdata_o   (m_axis_tdata),
      .m_axis_tlast_o   (m_axis_tlast),
      .m_axi_awvalid_o  (m_axi_awvalid),
      .m_axi_awready_i  (m_axi_awready),
      .m_axi_awaddr_o   (m_axi_awaddr),
      .m_axi_awlen_o    (m_axi_awlen),
      .m_axi_awsize_o   (m_axi_awsize),
      .m_axi_awburst_o  (m_axi_awburst),
      .m_axi_wvalid_o   (m_axi_wvalid),
      .m_axi_wready_i   (m_axi_wready),
      .m_axi_wdata_o    (m_axi_wdata),
      .m_axi_wstrb_o    (m_axi_wstrb),
      .m_axi_wlast_o    (m_axi_wlast),
      .m_axi_bvalid_i   (m_axi_bvalid),
      .m_axi_bready_o   (m_axi_bready),
      .m_axi_bresp_i    (m_axi_bresp)
  );

  // PEERS AND MODELS
  tb_lrp_apb_driver u_apb_driver (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .cycle_i          (cycle),
      .frame_sync_i     (frame_sync),
      .frames_started_i (frames_started),
      .trailers_i       (trailers),
      .outstanding_i    (outstanding),
      .psel_o           (psel),
      .penable_o        (penable),
      .pwrite_o         (pwrite),
      .paddr_o          (paddr),
      .pwdata_o         (pwdata),
      .pstrb_o          (pstrb),
      .pprot_o          (pprot),
      .pready_i         (pready),
      .prdata_i         (prdata),
      .pslverr_i        (pslverr),
      .reset_request_o  (reset_request),
      .reset_cycles_o   (reset_cycles),
      .preload_request_o(preload_request),
      .preload_channel_o(preload_channel),
      .preload_counts_o (preload_counts),
      .preload_done_i   (preload_done),
      .ready_percent_o  (ready_percent),
      .done_o           (done)
  );

  // HISTOGRAM PRELOAD
  tb_lrp_hist_preload u_hist_preload (
      .clk_i    (clk),
      .cycle_i  (cycle),
      .request_i(preload_request),
      .channel_i(preload_channel),
      .counts_i (preload_counts),
      .done_o   (preload_done)
  );

  // HISTOGRAM FAULTS
  tb_lrp_hist_backdoor u_hist_backdoor (.clk_i(clk));

  tb_lrp_hist_faults u_hist_faults (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .cycle_i     (cycle),
      .active_i    (active),
      .frame_sync_i(frame_sync),
      .trailer_i   (m_axis_tvalid && m_axis_tready && m_axis_tlast),
      .unapplied_o (faults_unapplied)
  );

  tb_lrp_tdc_model u_tdc_model (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .cycle_i          (cycle),
      .active_i         (active),
      .epoch_i          (epoch),
      .laser_trig_i     (laser_trig),
      .frame_sync_i     (frame_sync),
      .spad_gate_i      (spad_gate),
      .tdc_start_valid_o(tdc_start_valid),
      .tdc_start_time_o (tdc_start_time),
      .tdc_ev_valid_o   (tdc_ev_valid),
      .tdc_ev_channel_o (tdc_ev_channel),
      .tdc_ev_time_o    (tdc_ev_time)
  );

  tb_lrp_laser_monitor u_laser_monitor (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cycle_i         (cycle),
      .armed_i         (armed),
      .active_i        (active),
      .laser_trig_i    (laser_trig),
      .frame_sync_i    (frame_sync),
      .spad_gate_i     (spad_gate),
      .frames_started_o(frames_started),
      .shots_fired_o   (shots_fired)
  );

  tb_lrp_safety_monitor u_safety_monitor (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .cycle_i     (cycle),
      .active_i    (active),
      .laser_trig_i(laser_trig),
      .psel_i      (psel),
      .penable_i   (penable),
      .pwrite_i    (pwrite),
      .paddr_i     (paddr),
      .pwdata_i    (pwdata),
      .pstrb_i     (pstrb),
      .pready_i    (pready),
      .pslverr_i   (pslverr)
  );

  tb_lrp_axis_sink u_axis_sink (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cycle_i        (cycle),
      .active_i       (active),
      .ready_percent_i(ready_percent),
      .tvalid_i       (m_axis_tvalid),
      .tready_o       (m_axis_tready),
      .tdata_i        (m_axis_tdata),
      .tlast_i        (m_axis_tlast),
      .trailers_o     (trailers)
  );

  tb_lrp_axi_memory u_axi_memory (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cycle_i      (cycle),
      .active_i     (active),
      .awvalid_i    (m_axi_awvalid),
      .awready_o    (m_axi_awready),
      .awaddr_i     (m_axi_awaddr),
      .awlen_i      (m_axi_awlen),
      .awsize_i     (m_axi_awsize),
      .awburst_i    (m_axi_awburst),
      .wvalid_i     (m_axi_wvalid),
      .wready_o     (m_axi_wready),
      .wdata_i      (m_axi_wdata),
      .wstrb_i      (m_axi_wstrb),
      .wlast_i      (m_axi_wlast),
      .bvalid_o     (m_axi_bvalid),
      .bready_i     (m_axi_bready),
      .bresp_o      (m_axi_bresp),
      .outstanding_o(outstanding)
  );

  tb_lrp_port_monitor u_port_monitor (
      .clk_i          (clk),
      .cycle_i        (cycle),
      .armed_i        (armed),
      .active_i       (active),
      .quiet_i        (quiet),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .pready_i       (pready),
      .prdata_i       (prdata),
      .pslverr_i      (pslverr),
      .irq_i          (irq),
      .laser_trig_i   (laser_trig),
      .spad_gate_i    (spad_gate),
      .frame_sync_i   (frame_sync),
      .m_axis_tvalid_i(m_axis_tvalid),
      .m_axis_tready_i(m_axis_tready),
      .m_axis_tdata_i (m_axis_tdata),
      .m_axis_tlast_i (m_axis_tlast),
      .m_axi_awvalid_i(m_axi_awvalid),
      .m_axi_awready_i(m_axi_awready),
      .m_axi_awaddr_i (m_axi_awaddr),
      .m_axi_awlen_i  (m_axi_awlen),
      .m_axi_awsize_i (m_axi_awsize),
      .m_axi_awburst_i(m_axi_awburst),
      .m_axi_wvalid_i (m_axi_wvalid),
      .m_axi_wready_i (m_axi_wready),
      .m_axi_wdata_i  (m_axi_wdata),
      .m_axi_wstrb_i  (m_axi_wstrb),
      .m_axi_wlast_i  (m_axi_wlast),
      .m_axi_bready_i (m_axi_bready)
  );

  // FUNCTIONAL COVERAGE
  tb_lrp_coverage u_coverage (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cycle_i         (cycle),
      .active_i        (active),
      .psel_i          (psel),
      .penable_i       (penable),
      .pwrite_i        (pwrite),
      .paddr_i         (paddr),
      .pwdata_i        (pwdata),
      .pstrb_i         (pstrb),
      .pready_i        (pready),
      .prdata_i        (prdata),
      .pslverr_i       (pslverr),
      .laser_trig_i    (laser_trig),
      .frame_sync_i    (frame_sync),
      .spad_gate_i     (spad_gate),
      .tdc_ev_valid_i  (tdc_ev_valid),
      .tdc_ev_channel_i(tdc_ev_channel),
      .m_axis_tvalid_i (m_axis_tvalid),
      .m_axis_tready_i (m_axis_tready),
      .m_axis_tdata_i  (m_axis_tdata),
      .m_axis_tlast_i  (m_axis_tlast),
      .m_axi_awvalid_i (m_axi_awvalid),
      .m_axi_awready_i (m_axi_awready),
      .m_axi_awaddr_i  (m_axi_awaddr),
      .m_axi_wvalid_i  (m_axi_wvalid),
      .m_axi_wready_i  (m_axi_wready),
      .m_axi_bvalid_i  (m_axi_bvalid),
      .m_axi_bready_i  (m_axi_bready),
      .m_axi_bresp_i   (m_axi_bresp)
  );

  // END OF RUN
  initial begin
    wait (done);
    $display("tb_lrp_top: %0d frames started, %0d shots fired, %0d trailers since the last reset",
             frames_started, shots_fired, trailers);
    score::check(
        faults_unapplied == 0, $sformatf(
        "%0d faults or peeks were never applied, their anchors did not come", faults_unapplied));
    if (score::errors == 0 && score::checks > 0) begin
      $display("PASS tb_lrp_top %0d checks", score::checks);
    end else begin
      $display("FAIL tb_lrp_top %0d errors in %0d checks", score::errors, score::checks);
      if (score::errors == 0) $error("no check ran");
    end
    $finish;
  end

endmodule
