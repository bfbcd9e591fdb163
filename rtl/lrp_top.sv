// Top level of the ranging processor: twelve units on one clock.
module lrp_top
  import lrp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB4 SLAVE
    input  logic [ApbAddrWidth-1:0] paddr_i,
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [ApbDataWidth-1:0] pwdata_i,
    input  logic [             3:0] pstrb_i,
    input  logic [             2:0] pprot_i,
    output logic                    pready_o,
    output logic [ApbDataWidth-1:0] prdata_o,
    output logic                    pslverr_o,
    output logic                    irq_o,

    // LASER AND SPAD
    output logic                   laser_trig_o,
    output logic [NumChannels-1:0] spad_gate_o,
    output logic                   frame_sync_o,

    // TDC
    input logic                                   tdc_start_valid_i,
    input logic [TickWidth-1:0]                   tdc_start_time_i,
    input logic [ NumLanes-1:0]                   tdc_ev_valid_i,
    input logic [ NumLanes-1:0][ChannelWidth-1:0] tdc_ev_channel_i,
    input logic [ NumLanes-1:0][   TickWidth-1:0] tdc_ev_time_i,

    // POINT STREAM
    output logic                       m_axis_tvalid_o,
    input  logic                       m_axis_tready_i,
    output logic [StreamDataWidth-1:0] m_axis_tdata_o,
    output logic                       m_axis_tlast_o,

    // AXI4 WRITE MASTER
    output logic                    m_axi_awvalid_o,
    input  logic                    m_axi_awready_i,
    output logic [AxiAddrWidth-1:0] m_axi_awaddr_o,
    output logic [ AxiLenWidth-1:0] m_axi_awlen_o,
    output logic [             2:0] m_axi_awsize_o,
    output logic [             1:0] m_axi_awburst_o,
    output logic                    m_axi_wvalid_o,
    input  logic                    m_axi_wready_i,
    output logic [AxiDataWidth-1:0] m_axi_wdata_o,
    output logic [AxiStrbWidth-1:0] m_axi_wstrb_o,
    output logic                    m_axi_wlast_o,
    input  logic                    m_axi_bvalid_i,
    output logic                    m_axi_bready_o,
    input  logic [             1:0] m_axi_bresp_i
);
  `include "lrp_assert.svh"

  logic                                                              rst_n;

  // CONFIGURATION
  snapshot_t                                                         next_snapshot;
  snapshot_t              [      NumBuffers-1:0]                     snapshots;
  profile_t                                                          next_profile;
  window_table_t                                                     auto_windows;
  adapt_next_t                                                       adapt_next;
  shift_table_t                                                      auto_shifts;
  shift_table_t           [                 1:0]                     adapt_state;
  logic                                                              enable_next;
  channel_mask_t                                                     first_gates_next;
  logic                                                              cfg_valid;
  logic                   [  SafetyCapWidth-1:0]                     safety_cap;

  // FRAME CONTROL
  logic                                                              boundary;
  logic                                                              zoom_boundary;
  buffer_t                                                           boundary_buffer;
  logic                                                              held;
  buffer_state_e          [      NumBuffers-1:0]                     buffer_state;
  logic                                                              init_done;
  frame_shots_t           [      NumBuffers-1:0]                     frame_shots;
  frame_done_t                                                       frame_done;

  // SEQUENCER TO INGRESS
  logic                                                              shot_push;
  shot_ctx_t                                                         shot_ctx;
  logic                                                              shot_close;
  logic                                                              frame_close_valid;
  frame_close_t                                                      frame_close;

  // INGRESS TO HISTOGRAM
  hist_update_t           [        NumLanes-1:0]                     hist_updates;
  logic                                                              hist_close_valid;
  frame_close_t                                                      hist_close;
  buffer_t                                                           oow_read_buffer;
  channel_t                                                          oow_read_channel;
  logic                   [OutOfWindowWidth-1:0]                     oow_read_count;
  logic                   [      NumWindows-1:0][PreWindowWidth-1:0] prewin_read_counts;

  // COUNTERS
  shot_counts_t                                                      shot_counts;
  ingress_counts_t                                                   ingress_counts;
  ingress_global_counts_t                                            ingress_global_counts;
  hist_counts_t           [      NumBuffers-1:0]                     hist_counts;
  frame_flags_t           [      NumBuffers-1:0]                     frame_flags;

  // HISTOGRAM ECC
  ecc_events_t                                                       ecc_events;
  ecc_capture_t                                                      ecc_capture;
  logic                   [      NumBuffers-1:0][   NumChannels-1:0] ecc_ue_flags;
  ecc_inject_t                                                       ecc_inject;
  logic                                                              ecc_inject_fired;

  // READOUT AND PROCESSING
  logic                                                              readout_valid;
  logic                                                              readout_ready;
  logic                                                              dump_valid;
  logic                                                              dump_ready;
  readout_beat_t                                                     readout_beat;
  logic                                                              value_valid;
  logic                                                              value_ready;
  value_beat_t                                                       value_beat;
  logic                                                              value_info_valid;
  logic                                                              value_info_ready;
  channel_info_t                                                     value_info;
  logic                                                              spatial_valid;
  logic                                                              spatial_ready;
  value_beat_t                                                       spatial_beat;
  logic                                                              spatial_info_valid;
  logic                                                              spatial_info_ready;
  channel_info_t                                                     spatial_info;
  logic                                                              filtered_valid;
  logic                                                              filtered_ready;
  filtered_beat_t                                                    filtered_beat;
  logic                                                              filtered_info_valid;
  logic                                                              filtered_info_ready;
  channel_info_t                                                     filtered_info;
  logic                                                              echo_valid;
  logic                                                              echo_ready;
  echo_item_t                                                        echo_item;
  logic                                                              point_valid;
  logic                                                              point_ready;
  point_item_t                                                       point_item;

  // DMA CONTROL
  dma_ctrl_t                                                         dma_ctrl;
  logic                                                              desc_valid;
  logic                                                              desc_ready;
  dma_desc_t                                                         desc;
  logic                                                              load_result_valid;
  dma_load_result_t                                                  load_result;
  dma_error_t                                                        dma_error;
  logic                   [ AgeCounterWidth-1:0]                     age_lower_hist;
  logic                   [ AgeCounterWidth-1:0]                     age_higher_hist;
  logic                   [ AgeCounterWidth-1:0]                     age_lower_points;
  logic                   [ AgeCounterWidth-1:0]                     age_higher_points;

  lrp_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  lrp_regs u_regs (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_n),
      .paddr_i                (paddr_i),
      .psel_i                 (psel_i),
      .penable_i              (penable_i),
      .pwrite_i               (pwrite_i),
      .pwdata_i               (pwdata_i),
      .pstrb_i                (pstrb_i),
      .pprot_i                (pprot_i),
      .pready_o               (pready_o),
      .prdata_o               (prdata_o),
      .pslverr_o              (pslverr_o),
      .irq_o                  (irq_o),
      .enable_next_o          (enable_next),
      .first_gates_next_o     (first_gates_next),
      .cfg_valid_o            (cfg_valid),
      .safety_cap_o           (safety_cap),
      .next_profile_o         (next_profile),
      .auto_windows_i         (auto_windows),
      .adapt_next_o           (adapt_next),
      .auto_shifts_i          (auto_shifts),
      .adapt_state_i          (adapt_state),
      .next_snapshot_o        (next_snapshot),
      .snapshots_o            (snapshots),
      .boundary_i             (boundary),
      .boundary_buffer_i      (boundary_buffer),
      .held_i                 (held),
      .buffer_state_i         (buffer_state),
      .init_done_i            (init_done),
      .frame_done_i           (frame_done),
      .shot_counts_i          (shot_counts),
      .ingress_counts_i       (ingress_counts),
      .ingress_global_counts_i(ingress_global_counts),
      .hist_counts_i          (hist_counts),
      .frame_flags_o          (frame_flags),
      .ecc_events_i           (ecc_events),
      .ecc_capture_i          (ecc_capture),
      .ecc_ue_flags_i         (ecc_ue_flags),
      .ecc_inject_o           (ecc_inject),
      .ecc_inject_fired_i     (ecc_inject_fired),
      .dma_ctrl_o             (dma_ctrl),
      .desc_valid_o           (desc_valid),
      .desc_ready_i           (desc_ready),
      .desc_o                 (desc),
      .load_result_valid_i    (load_result_valid),
      .load_result_i          (load_result),
      .dma_error_i            (dma_error),
      .age_lower_hist_i       (age_lower_hist),
      .age_higher_hist_i      (age_higher_hist),
      .age_lower_points_i     (age_lower_points),
      .age_higher_points_i    (age_higher_points)
  );

  lrp_shot u_shot (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .enable_next_i      (enable_next),
      .cfg_valid_i        (cfg_valid),
      .init_done_i        (init_done),
      .buffer_state_i     (buffer_state),
      .frame_done_i       (frame_done),
      .first_gates_next_i (first_gates_next),
      .next_snapshot_i    (next_snapshot),
      .safety_cap_i       (safety_cap),
      .laser_trig_o       (laser_trig_o),
      .spad_gate_o        (spad_gate_o),
      .frame_sync_o       (frame_sync_o),
      .boundary_o         (boundary),
      .zoom_boundary_o    (zoom_boundary),
      .boundary_buffer_o  (boundary_buffer),
      .held_o             (held),
      .shot_push_o        (shot_push),
      .shot_ctx_o         (shot_ctx),
      .shot_close_o       (shot_close),
      .frame_close_valid_o(frame_close_valid),
      .frame_close_o      (frame_close),
      .shot_counts_o      (shot_counts)
  );

  lrp_ingress u_ingress (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .tdc_start_valid_i   (tdc_start_valid_i),
      .tdc_start_time_i    (tdc_start_time_i),
      .tdc_ev_valid_i      (tdc_ev_valid_i),
      .tdc_ev_channel_i    (tdc_ev_channel_i),
      .tdc_ev_time_i       (tdc_ev_time_i),
      .snapshots_i         (snapshots),
      .boundary_i          (boundary),
      .boundary_buffer_i   (boundary_buffer),
      .shot_push_i         (shot_push),
      .shot_ctx_i          (shot_ctx),
      .shot_close_i        (shot_close),
      .frame_close_valid_i (frame_close_valid),
      .frame_close_i       (frame_close),
      .updates_o           (hist_updates),
      .close_valid_o       (hist_close_valid),
      .close_o             (hist_close),
      .oow_read_buffer_i   (oow_read_buffer),
      .oow_read_channel_i  (oow_read_channel),
      .oow_read_count_o    (oow_read_count),
      .prewin_read_counts_o(prewin_read_counts),
      .counts_o            (ingress_counts),
      .global_counts_o     (ingress_global_counts)
  );

  lrp_hist u_hist (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .boundary_i        (boundary),
      .boundary_buffer_i (boundary_buffer),
      .updates_i         (hist_updates),
      .close_valid_i     (hist_close_valid),
      .close_i           (hist_close),
      .frame_done_i      (frame_done),
      .buffer_state_o    (buffer_state),
      .init_done_o       (init_done),
      .frame_shots_o     (frame_shots),
      .counts_o          (hist_counts),
      .ecc_events_o      (ecc_events),
      .ecc_capture_o     (ecc_capture),
      .ecc_ue_flags_o    (ecc_ue_flags),
      .ecc_inject_i      (ecc_inject),
      .ecc_inject_fired_o(ecc_inject_fired),
      .readout_valid_o   (readout_valid),
      .readout_ready_i   (readout_ready),
      .dump_valid_o      (dump_valid),
      .dump_ready_i      (dump_ready),
      .readout_o         (readout_beat)
  );

  lrp_bgest u_bgest (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .snapshots_i         (snapshots),
      .frame_shots_i       (frame_shots),
      .oow_read_buffer_o   (oow_read_buffer),
      .oow_read_channel_o  (oow_read_channel),
      .oow_read_count_i    (oow_read_count),
      .prewin_read_counts_i(prewin_read_counts),
      .in_valid_i          (readout_valid),
      .in_ready_o          (readout_ready),
      .in_i                (readout_beat),
      .out_valid_o         (value_valid),
      .out_ready_i         (value_ready),
      .out_o               (value_beat),
      .info_valid_o        (value_info_valid),
      .info_ready_i        (value_info_ready),
      .info_o              (value_info)
  );

  lrp_spatial u_spatial (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .snapshots_i (snapshots),
      .in_valid_i  (value_valid),
      .in_ready_o  (value_ready),
      .in_i        (value_beat),
      .info_valid_i(value_info_valid),
      .info_ready_o(value_info_ready),
      .info_i      (value_info),
      .out_valid_o (spatial_valid),
      .out_ready_i (spatial_ready),
      .out_o       (spatial_beat),
      .info_valid_o(spatial_info_valid),
      .info_ready_i(spatial_info_ready),
      .info_o      (spatial_info)
  );

  lrp_mf u_mf (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .snapshots_i (snapshots),
      .in_valid_i  (spatial_valid),
      .in_ready_o  (spatial_ready),
      .in_i        (spatial_beat),
      .info_valid_i(spatial_info_valid),
      .info_ready_o(spatial_info_ready),
      .info_i      (spatial_info),
      .out_valid_o (filtered_valid),
      .out_ready_i (filtered_ready),
      .out_o       (filtered_beat),
      .info_valid_o(filtered_info_valid),
      .info_ready_i(filtered_info_ready),
      .info_o      (filtered_info)
  );

  lrp_peak u_peak (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .snapshots_i (snapshots),
      .in_valid_i  (filtered_valid),
      .in_ready_o  (filtered_ready),
      .in_i        (filtered_beat),
      .info_valid_i(filtered_info_valid),
      .info_ready_o(filtered_info_ready),
      .info_i      (filtered_info),
      .out_valid_o (echo_valid),
      .out_ready_i (echo_ready),
      .out_o       (echo_item)
  );

  lrp_range u_range (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .snapshots_i  (snapshots),
      .frame_shots_i(frame_shots),
      .in_valid_i   (echo_valid),
      .in_ready_o   (echo_ready),
      .in_i         (echo_item),
      .out_valid_o  (point_valid),
      .out_ready_i  (point_ready),
      .out_o        (point_item)
  );

  lrp_zoom u_zoom (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .snapshots_i      (snapshots),
      .point_valid_i    (point_valid && point_ready),
      .point_i          (point_item),
      .next_profile_i   (next_profile),
      .boundary_i       (zoom_boundary),
      .boundary_buffer_i(boundary_buffer),
      .auto_windows_o   (auto_windows)
  );

  lrp_adapt u_adapt (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .snapshots_i      (snapshots),
      .point_valid_i    (point_valid && point_ready),
      .point_i          (point_item),
      .frame_shots_i    (frame_shots),
      .boundary_i       (boundary),
      .boundary_buffer_i(boundary_buffer),
      .adapt_next_i     (adapt_next),
      .auto_shifts_o    (auto_shifts),
      .state_o          (adapt_state)
  );

  lrp_out u_out (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .snapshots_i        (snapshots),
      .frame_flags_i      (frame_flags),
      .frame_shots_i      (frame_shots),
      .point_valid_i      (point_valid),
      .point_ready_o      (point_ready),
      .point_i            (point_item),
      .dump_valid_i       (dump_valid),
      .dump_ready_o       (dump_ready),
      .dump_i             (readout_beat),
      .frame_done_o       (frame_done),
      .dma_ctrl_i         (dma_ctrl),
      .desc_valid_i       (desc_valid),
      .desc_ready_o       (desc_ready),
      .desc_i             (desc),
      .load_result_valid_o(load_result_valid),
      .load_result_o      (load_result),
      .dma_error_o        (dma_error),
      .age_lower_hist_o   (age_lower_hist),
      .age_higher_hist_o  (age_higher_hist),
      .age_lower_points_o (age_lower_points),
      .age_higher_points_o(age_higher_points),
      .m_axis_tvalid_o    (m_axis_tvalid_o),
      .m_axis_tready_i    (m_axis_tready_i),
      .m_axis_tdata_o     (m_axis_tdata_o),
      .m_axis_tlast_o     (m_axis_tlast_o),
      .m_axi_awvalid_o    (m_axi_awvalid_o),
      .m_axi_awready_i    (m_axi_awready_i),
      .m_axi_awaddr_o     (m_axi_awaddr_o),
      .m_axi_awlen_o      (m_axi_awlen_o),
      .m_axi_awsize_o     (m_axi_awsize_o),
      .m_axi_awburst_o    (m_axi_awburst_o),
      .m_axi_wvalid_o     (m_axi_wvalid_o),
      .m_axi_wready_i     (m_axi_wready_i),
      .m_axi_wdata_o      (m_axi_wdata_o),
      .m_axi_wstrb_o      (m_axi_wstrb_o),
      .m_axi_wlast_o      (m_axi_wlast_o),
      .m_axi_bvalid_i     (m_axi_bvalid_i),
      .m_axi_bready_o     (m_axi_bready_o),
      .m_axi_bresp_i      (m_axi_bresp_i)
  );

  // ASSERTIONS
  `LRP_ASSERT(TriggerOnlyInFrame, laser_trig_o |-> !held, clk_i, rst_n)
  `LRP_ASSERT(FrameSyncIsBoundary, frame_sync_o == boundary, clk_i, rst_n)
  `LRP_ASSERT(NoStreamDuringReset, !rst_n |-> !m_axis_tvalid_o, clk_i, 1'b1)

endmodule
