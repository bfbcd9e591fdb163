// DMA of the histogram and point streams onto one AXI4 write master.
module lrp_out_dma
  import lrp_pkg::*;
#(
    parameter int unsigned BeatDepth = 2 * AxiMaxBurst,
    parameter int unsigned MaxOutstanding = AxiMaxOutstanding,
    localparam int unsigned HistElems = NumChannels * NumBins,
    localparam int unsigned PointElems = NumChannels * NumEchoes,
    localparam int unsigned NumStreams = 2,
    localparam int unsigned LineWidth = AxiAddrWidth - 4,
    localparam int unsigned LenWidth = $clog2(AxiMaxBurst),
    localparam int unsigned BurstCountWidth = 6
) (
    input logic clk_i,
    input logic rst_ni,

    // DESCRIPTORS
    /* verilator lint_off UNUSEDSIGNAL */
    input dma_ctrl_t dma_ctrl_i,  // enables reach the streams through the snapshots
    /* verilator lint_on UNUSEDSIGNAL */
    input logic desc_valid_i,
    output logic desc_ready_o,
    input dma_desc_t desc_i,
    output logic load_result_valid_o,
    output dma_load_result_t load_result_o,

    // HISTOGRAM ELEMENTS
    input logic hist_start_i,
    output dump_format_e hist_format_o,  // taken by a start now
    input logic hist_valid_i,
    output logic hist_ready_o,
    input logic [BinsPerGroup-1:0][CountWidth-1:0] hist_data_i,
    input logic hist_wide_i,
    input logic [AxiDataWidth-1:0] hist_wide_data_i,
    input buffer_t hist_buffer_i,
    input logic hist_last_i,
    output logic hist_cut_o,
    output buffer_t hist_cut_buffer_o,

    // POINT SLOTS
    input  logic                          points_start_i,
    input  logic                          points_valid_i,
    output logic                          points_ready_o,
    input  logic    [StreamDataWidth-1:0] points_data_i,
    input  buffer_t                       points_buffer_i,
    input  logic                          points_last_i,

    // FRAMES
    input  logic       [NumBuffers-1:0] need_hist_i,
    input  logic       [NumBuffers-1:0] need_points_i,
    input  logic       [NumBuffers-1:0] clear_i,
    output logic       [NumBuffers-1:0] drained_o,
    output logic       [NumBuffers-1:0] error_seen_o,
    output dma_error_t                  dma_error_o,

    // EFFICIENCY COUNTERS
    output logic [AgeCounterWidth-1:0] age_lower_hist_o,
    output logic [AgeCounterWidth-1:0] age_higher_hist_o,
    output logic [AgeCounterWidth-1:0] age_lower_points_o,
    output logic [AgeCounterWidth-1:0] age_higher_points_o,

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

  // STREAM PATHS
  logic [NumStreams-1:0] desc_valid;
  logic [NumStreams-1:0] desc_ready;
  logic [NumStreams-1:0] result_valid;
  dma_load_result_t [NumStreams-1:0] result;
  logic [NumStreams-1:0] closed;
  buffer_t [NumStreams-1:0] closed_buffer;
  logic [NumStreams-1:0][NumBuffers-1:0] pass_done;
  logic [NumStreams-1:0] burst_valid;
  logic [NumStreams-1:0][LineWidth-1:0] burst_line;
  logic [NumStreams-1:0][LenWidth-1:0] burst_len;
  buffer_t [NumStreams-1:0] burst_buffer;
  logic [NumStreams-1:0] burst_pop;
  logic [NumStreams-1:0] read;
  logic [NumStreams-1:0] skip;
  logic [NumStreams-1:0][LenWidth:0] skip_count;
  logic [NumStreams-1:0][AxiDataWidth-1:0] read_data;
  logic [NumStreams-1:0][AxiStrbWidth-1:0] read_strb;
  logic [NumStreams-1:0][NumBuffers-1:0] abort;
  logic [NumStreams-1:0][NumBuffers-1:0] responded;
  logic [NumStreams-1:0][NumBuffers-1:0] discarded;
  /* verilator lint_off UNUSEDSIGNAL */
  dump_format_e points_format;  // the point stream is always raw
  logic points_cut;
  buffer_t points_cut_buffer;
  /* verilator lint_on UNUSEDSIGNAL */

  // FRAME ACCOUNTING
  logic [NumStreams-1:0][NumBuffers-1:0][BurstCountWidth-1:0] bursts_q;
  logic [NumStreams-1:0][NumBuffers-1:0] done_q;

  // DESCRIPTOR ROUTING
  always_comb begin
    for (int s = 0; s < NumStreams; s++) begin
      desc_valid[s] = desc_valid_i && (desc_i.stream == dma_stream_e'(s));
    end
  end

  assign desc_ready_o = desc_ready[desc_i.stream];
  assign load_result_valid_o = |result_valid;
  assign load_result_o = result_valid[StreamPoints] ? result[StreamPoints] : result[StreamHist];

  lrp_out_path #(
      .Stream       (StreamHist),
      .ElemWidth    (CountWidth),
      .InElems      (BinsPerGroup),
      .Capacity     (4 * BinsPerGroup),
      .FrameElements(HistElems),
      .BeatDepth    (BeatDepth),
      .Wide         (1'b1)
  ) u_hist (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .desc_valid_i   (desc_valid[StreamHist]),
      .desc_ready_o   (desc_ready[StreamHist]),
      .desc_i         (desc_i),
      .result_valid_o (result_valid[StreamHist]),
      .result_o       (result[StreamHist]),
      .start_i        (hist_start_i),
      .start_format_o (hist_format_o),
      .base_i         (dma_ctrl_i.hist_base),
      .elem_valid_i   (hist_valid_i),
      .elem_ready_o   (hist_ready_o),
      .elem_data_i    (hist_data_i),
      .elem_wide_i    (hist_wide_i),
      .wide_data_i    (hist_wide_data_i),
      .elem_buffer_i  (hist_buffer_i),
      .elem_last_i    (hist_last_i),
      .cut_o          (hist_cut_o),
      .cut_buffer_o   (hist_cut_buffer_o),
      .abort_i        (abort[StreamHist]),
      .closed_o       (closed[StreamHist]),
      .closed_buffer_o(closed_buffer[StreamHist]),
      .pass_done_o    (pass_done[StreamHist]),
      .burst_valid_o  (burst_valid[StreamHist]),
      .burst_line_o   (burst_line[StreamHist]),
      .burst_len_o    (burst_len[StreamHist]),
      .burst_buffer_o (burst_buffer[StreamHist]),
      .burst_pop_i    (burst_pop[StreamHist]),
      .read_i         (read[StreamHist]),
      .skip_i         (skip[StreamHist]),
      .skip_count_i   (skip_count[StreamHist]),
      .read_data_o    (read_data[StreamHist]),
      .read_strb_o    (read_strb[StreamHist]),
      .age_lower_o    (age_lower_hist_o),
      .age_higher_o   (age_higher_hist_o)
  );

  lrp_out_path #(
      .Stream       (StreamPoints),
      .ElemWidth    (StreamDataWidth),
      .InElems      (1),
      .Capacity     (4),
      .FrameElements(PointElems),
      .BeatDepth    (BeatDepth)
  ) u_points (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .desc_valid_i   (desc_valid[StreamPoints]),
      .desc_ready_o   (desc_ready[StreamPoints]),
      .desc_i         (desc_i),
      .result_valid_o (result_valid[StreamPoints]),
      .result_o       (result[StreamPoints]),
      .start_i        (points_start_i),
      .start_format_o (points_format),
      .base_i         (dma_ctrl_i.points_base),
      .elem_valid_i   (points_valid_i),
      .elem_ready_o   (points_ready_o),
      .elem_data_i    (points_data_i),
      .elem_wide_i    (1'b0),
      .wide_data_i    ('0),
      .elem_buffer_i  (points_buffer_i),
      .elem_last_i    (points_last_i),
      .cut_o          (points_cut),
      .cut_buffer_o   (points_cut_buffer),
      .abort_i        (abort[StreamPoints]),
      .closed_o       (closed[StreamPoints]),
      .closed_buffer_o(closed_buffer[StreamPoints]),
      .pass_done_o    (pass_done[StreamPoints]),
      .burst_valid_o  (burst_valid[StreamPoints]),
      .burst_line_o   (burst_line[StreamPoints]),
      .burst_len_o    (burst_len[StreamPoints]),
      .burst_buffer_o (burst_buffer[StreamPoints]),
      .burst_pop_i    (burst_pop[StreamPoints]),
      .read_i         (read[StreamPoints]),
      .skip_i         (skip[StreamPoints]),
      .skip_count_i   (skip_count[StreamPoints]),
      .read_data_o    (read_data[StreamPoints]),
      .read_strb_o    (read_strb[StreamPoints]),
      .age_lower_o    (age_lower_points_o),
      .age_higher_o   (age_higher_points_o)
  );

  lrp_out_axi #(
      .MaxOutstanding(MaxOutstanding)
  ) u_axi (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .burst_valid_i  (burst_valid),
      .burst_line_i   (burst_line),
      .burst_len_i    (burst_len),
      .burst_buffer_i (burst_buffer),
      .burst_pop_o    (burst_pop),
      .read_o         (read),
      .skip_o         (skip),
      .skip_count_o   (skip_count),
      .read_data_i    (read_data),
      .read_strb_i    (read_strb),
      .clear_i        (clear_i),
      .abort_o        (abort),
      .responded_o    (responded),
      .discarded_o    (discarded),
      .error_seen_o   (error_seen_o),
      .dma_error_o    (dma_error_o),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_awaddr_o (m_axi_awaddr_o),
      .m_axi_awlen_o  (m_axi_awlen_o),
      .m_axi_awsize_o (m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_wvalid_o (m_axi_wvalid_o),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_wdata_o  (m_axi_wdata_o),
      .m_axi_wstrb_o  (m_axi_wstrb_o),
      .m_axi_wlast_o  (m_axi_wlast_o),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (m_axi_bready_o),
      .m_axi_bresp_i  (m_axi_bresp_i)
  );

  // FRAME ACCOUNTING
  // A stream's part of a frame is finished once its pass has closed its last burst and every
  // burst of the pass has been answered or discarded.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bursts_q <= '0;
      done_q   <= '0;
    end else begin
      for (int s = 0; s < NumStreams; s++) begin
        for (int b = 0; b < NumBuffers; b++) begin
          bursts_q[s][b] <= bursts_q[s][b]
              + BurstCountWidth'(closed[s] && closed_buffer[s] == buffer_t'(b))
              - BurstCountWidth'(responded[s][b]) - BurstCountWidth'(discarded[s][b]);
          if (pass_done[s][b]) begin
            done_q[s][b] <= 1'b1;
          end else if (clear_i[b]) begin
            done_q[s][b] <= 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NumBuffers; b++) begin
      drained_o[b] =
          (!need_hist_i[b] || (done_q[StreamHist][b] && bursts_q[StreamHist][b] == '0)) &&
          (!need_points_i[b] || (done_q[StreamPoints][b] && bursts_q[StreamPoints][b] == '0));
    end
  end

  // ASSERTIONS
  for (genvar s = 0; s < NumStreams; s++) begin : gen_check
    for (genvar b = 0; b < NumBuffers; b++) begin : gen_buffer
      `LRP_ASSERT(BurstCountNoUnderflow,
                  !(bursts_q[s][b] == '0 && (responded[s][b] || discarded[s][b])), clk_i, rst_ni)
      `LRP_ASSERT(ClearOnlyDone, clear_i[b] |-> drained_o[b], clk_i, rst_ni)
    end
  end
  `LRP_ASSERT(OneLoadResult, $onehot0(result_valid), clk_i, rst_ni)

endmodule
