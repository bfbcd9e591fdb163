// Output unit: point records on AXI4-Stream and the histogram and point DMA on AXI4.
module lrp_out
  import lrp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // FRAME CONTEXT
    input snapshot_t    [NumBuffers-1:0] snapshots_i,
    input frame_flags_t [NumBuffers-1:0] frame_flags_i,
    input frame_shots_t [NumBuffers-1:0] frame_shots_i,

    // POINT ITEMS
    input  logic        point_valid_i,
    output logic        point_ready_o,
    input  point_item_t point_i,

    // HISTOGRAM DUMP
    input  logic          dump_valid_i,
    output logic          dump_ready_o,
    input  readout_beat_t dump_i,

    // COMPLETION
    output frame_done_t frame_done_o,

    // DMA CONTROL
    input  dma_ctrl_t                              dma_ctrl_i,
    input  logic                                   desc_valid_i,
    output logic                                   desc_ready_o,
    input  dma_desc_t                              desc_i,
    output logic                                   load_result_valid_o,
    output dma_load_result_t                       load_result_o,
    output dma_error_t                             dma_error_o,
    output logic             [AgeCounterWidth-1:0] age_lower_hist_o,
    output logic             [AgeCounterWidth-1:0] age_higher_hist_o,
    output logic             [AgeCounterWidth-1:0] age_lower_points_o,
    output logic             [AgeCounterWidth-1:0] age_higher_points_o,

    // AXI4-STREAM MASTER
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

  // POINT SLOTS
  logic slot_valid;
  logic slot_ready;
  logic [StreamDataWidth-1:0] slot_record;
  logic points_start;
  logic points_valid;
  logic points_ready;
  logic [StreamDataWidth-1:0] points_data;
  buffer_t points_buffer;
  logic points_last;

  // HISTOGRAM DUMP
  logic hist_take;
  logic hist_valid;
  logic hist_start;
  logic hist_open_q;
  dump_format_e hist_format;
  packed_frame_info_t frame_info;
  /* verilator lint_off UNUSEDSIGNAL */
  snapshot_t dump_snapshot;  // the header takes a few fields
  /* verilator lint_on UNUSEDSIGNAL */

  // PACKER
  logic compress_valid;
  logic compress_ready;
  logic compress_idle;
  logic element_valid;
  logic element_ready;
  dump_element_t element;
  logic element_fire;
  logic hist_cut;
  buffer_t hist_cut_buffer;

  // DUMP RESULTS
  dump_format_e [NumBuffers-1:0] dump_format_q;
  logic [NumBuffers-1:0] dump_cut_q;
  logic [NumBuffers-1:0] dump_tail_q;  // the frame's last element has left the packer
  logic [NumBuffers-1:0][DumpLengthWidth-1:0] dump_length_q;
  logic [NumBuffers-1:0][DumpLengthWidth-1:0] dump_length;
  logic [NumBuffers-1:0] dma_drained;

  // FRAMES
  logic [NumBuffers-1:0] need_hist;
  logic [NumBuffers-1:0] need_points;
  logic [NumBuffers-1:0] clear;
  logic [NumBuffers-1:0] drained;
  logic [NumBuffers-1:0] error_seen;

  always_comb begin
    for (int b = 0; b < NumBuffers; b++) begin
      need_hist[b]   = snapshots_i[b].dump && snapshots_i[b].dma_hist;
      need_points[b] = snapshots_i[b].dma_points;
      clear[b]       = frame_done_o.valid && (frame_done_o.buffer == buffer_t'(b));
    end
  end

  // HISTOGRAM DUMP
  // Beats of frames that do not dump are taken at once and dropped. A dump frame's first word
  // waits until the packer holds nothing of the frame before, and the cycle it is taken is the
  // pass start, so the format and the table of a frame are chosen together.
  assign hist_take = need_hist[dump_i.buffer];
  assign hist_valid = dump_valid_i && hist_take;
  assign compress_valid = hist_valid && (hist_open_q || compress_idle);
  assign dump_ready_o = !hist_take || (compress_ready && (hist_open_q || compress_idle));
  assign hist_start = compress_valid && compress_ready && !hist_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_open_q <= 1'b0;
    end else if (compress_valid && compress_ready) begin
      hist_open_q <= !dump_i.last_in_frame;
    end
  end

  // FRAME INFORMATION
  assign dump_snapshot = snapshots_i[dump_i.buffer];

  always_comb begin
    frame_info                      = '0;
    frame_info.header.version       = 8'(PackedVersion);
    frame_info.header.cfg_id        = dump_snapshot.cfg_id;
    frame_info.header.frame_number  = dump_snapshot.frame_number;
    frame_info.header.profile_b     = dump_snapshot.profile_b;
    frame_info.header.binning       = dump_snapshot.binning;
    frame_info.header.adapt         = dump_snapshot.profile.adapt;
    frame_info.header.spatial       = dump_snapshot.profile.spatial;
    frame_info.header.pileup        = dump_snapshot.profile.pileup_enable;
    frame_info.header.fine_pileup   = dump_snapshot.profile.fine_pileup;
    frame_info.header.bin_shift     = dump_snapshot.profile.bin_shift;
    frame_info.header.zoom_shift    = dump_snapshot.profile.zoom_shift;
    frame_info.header.channel_count = 16'(NumChannels);
    frame_info.header.bin_count     = 16'(NumBins);
    frame_info.header.shots         = 16'(dump_snapshot.profile.shots);
    frame_info.fired                = frame_shots_i[dump_i.buffer].fired;
    frame_info.shifts               = dump_snapshot.shifts;
  end

  lrp_out_compress u_compress (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (compress_valid),
      .in_ready_o (compress_ready),
      .in_i       (dump_i),
      .in_first_i (!hist_open_q),
      .format_i   (hist_format),
      .info_i     (frame_info),
      .idle_o     (compress_idle),
      .out_valid_o(element_valid),
      .out_ready_i(element_ready),
      .out_o      (element)
  );

  assign element_fire = element_valid && element_ready;

  // DUMP RESULTS
  // A packed frame's length comes with its trailer beat, which may still be in the packer when
  // a cut pass has finished, so such a frame completes only once that beat has left the packer.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dump_format_q <= {NumBuffers{DumpRaw}};
      dump_cut_q    <= '0;
      dump_tail_q   <= '0;
      dump_length_q <= '0;
    end else begin
      for (int b = 0; b < NumBuffers; b++) begin
        if (hist_start && dump_i.buffer == buffer_t'(b)) begin
          dump_format_q[b] <= hist_format;
          dump_cut_q[b]    <= 1'b0;
          dump_tail_q[b]   <= 1'b0;
        end else begin
          if (hist_cut && hist_cut_buffer == buffer_t'(b)) begin
            dump_cut_q[b] <= 1'b1;
          end
          if (element_fire && element.last && element.buffer == buffer_t'(b)) begin
            dump_tail_q[b] <= 1'b1;
            if (element.wide) begin
              dump_length_q[b] <= element.data[63:48];
            end
          end
        end
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NumBuffers; b++) begin
      dump_length[b] = (dump_format_q[b] == DumpPacked) ? dump_length_q[b] :
          DumpLengthWidth'(RawDumpBeats);
      drained[b] = dma_drained[b] &&
          (!need_hist[b] || dump_format_q[b] == DumpRaw || dump_tail_q[b]);
    end
  end

  lrp_out_stream u_stream (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .snapshots_i    (snapshots_i),
      .frame_flags_i  (frame_flags_i),
      .point_valid_i  (point_valid_i),
      .point_ready_o  (point_ready_o),
      .point_i        (point_i),
      .slot_valid_o   (slot_valid),
      .slot_ready_i   (slot_ready),
      .slot_record_o  (slot_record),
      .drained_i      (drained),
      .dma_error_i    (error_seen),
      .dump_format_i  (dump_format_q),
      .dump_cut_i     (dump_cut_q),
      .dump_length_i  (dump_length),
      .frame_done_o   (frame_done_o),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tlast_o (m_axis_tlast_o)
  );

  lrp_out_slots u_slots (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cmd_valid_i  (slot_valid),
      .cmd_ready_o  (slot_ready),
      .cmd_kind_i   (point_i.kind),
      .cmd_buffer_i (point_i.buffer),
      .cmd_channel_i(point_i.channel),
      .cmd_echo_i   (point_i.echo),
      .cmd_record_i (slot_record),
      .start_o      (points_start),
      .elem_valid_o (points_valid),
      .elem_ready_i (points_ready),
      .elem_data_o  (points_data),
      .elem_buffer_o(points_buffer),
      .elem_last_o  (points_last)
  );

  lrp_out_dma u_dma (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .dma_ctrl_i         (dma_ctrl_i),
      .desc_valid_i       (desc_valid_i),
      .desc_ready_o       (desc_ready_o),
      .desc_i             (desc_i),
      .load_result_valid_o(load_result_valid_o),
      .load_result_o      (load_result_o),
      .hist_start_i       (hist_start),
      .hist_format_o      (hist_format),
      .hist_valid_i       (element_valid),
      .hist_ready_o       (element_ready),
      .hist_data_i        (element.data[BinsPerGroup*CountWidth-1:0]),
      .hist_wide_i        (element.wide),
      .hist_wide_data_i   (element.data),
      .hist_buffer_i      (element.buffer),
      .hist_last_i        (element.last),
      .hist_cut_o         (hist_cut),
      .hist_cut_buffer_o  (hist_cut_buffer),
      .points_start_i     (points_start),
      .points_valid_i     (points_valid),
      .points_ready_o     (points_ready),
      .points_data_i      (points_data),
      .points_buffer_i    (points_buffer),
      .points_last_i      (points_last),
      .need_hist_i        (need_hist),
      .need_points_i      (need_points),
      .clear_i            (clear),
      .drained_o          (dma_drained),
      .error_seen_o       (error_seen),
      .dma_error_o        (dma_error_o),
      .age_lower_hist_o   (age_lower_hist_o),
      .age_higher_hist_o  (age_higher_hist_o),
      .age_lower_points_o (age_lower_points_o),
      .age_higher_points_o(age_higher_points_o),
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
  `LRP_ASSERT(DumpStable, dump_valid_i && !dump_ready_o |=> dump_valid_i && $stable(dump_i), clk_i,
              rst_ni)
  `LRP_ASSERT(DescHandshakeKnown, desc_valid_i |-> !$isunknown(desc_ready_o), clk_i, rst_ni)
  `LRP_ASSERT(FirstWordOnlyIdle, compress_valid && !hist_open_q |-> compress_idle, clk_i, rst_ni)
  `LRP_ASSERT(CutEndsPackedPass, hist_cut |-> dump_format_q[hist_cut_buffer] == DumpPacked, clk_i,
              rst_ni)
  `LRP_ASSERT(OneCutPerFrame, hist_cut |-> !dump_cut_q[hist_cut_buffer], clk_i, rst_ni)
  `LRP_ASSERT(
      CutFrameCompletes,
      frame_done_o.valid && frame_done_o.dump_cut |-> frame_done_o.dump_format == DumpPacked,
      clk_i, rst_ni)
  `LRP_COVER(PackedPassStart, hist_start && hist_format == DumpPacked, clk_i, rst_ni)
  `LRP_COVER(LoadAtPassStart, hist_start && load_result_valid_o, clk_i, rst_ni)
  `LRP_COVER(PackedFrameCut, frame_done_o.valid && frame_done_o.dump_cut, clk_i, rst_ni)

endmodule
