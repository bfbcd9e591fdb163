// One DMA stream from its elements to buffered bursts.
module lrp_out_path
  import lrp_pkg::*;
#(
    parameter dma_stream_e Stream = StreamHist,
    parameter int unsigned ElemWidth = 16,
    parameter int unsigned InElems = 4,
    parameter int unsigned Capacity = 16,
    parameter int unsigned FrameElements = 65536,
    parameter int unsigned BeatDepth = 32,
    parameter int unsigned QueueDepth = 8,
    parameter int unsigned MaxBurst = AxiMaxBurst,
    parameter bit Wide = 1'b0,  // takes packed beats
    parameter int unsigned WideDepth = 8,
    localparam int unsigned LaneBits = $clog2(AxiDataWidth / ElemWidth),
    localparam int unsigned ElemShift = $clog2(ElemWidth / 8),
    localparam int unsigned LineWidth = AxiAddrWidth - 4,
    localparam int unsigned LenWidth = (MaxBurst > 1) ? $clog2(MaxBurst) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // DESCRIPTORS
    input  logic             desc_valid_i,
    output logic             desc_ready_o,
    input  dma_desc_t        desc_i,
    output logic             result_valid_o,
    output dma_load_result_t result_o,

    // ELEMENTS
    input  logic                                           start_i,
    output dump_format_e                                   start_format_o,
    input  logic         [AxiAddrWidth-1:0]                base_i,
    input  logic                                           elem_valid_i,
    output logic                                           elem_ready_o,
    input  logic         [     InElems-1:0][ElemWidth-1:0] elem_data_i,
    input  logic                                           elem_wide_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [AxiDataWidth-1:0]                wide_data_i,     // only with Wide
    /* verilator lint_on UNUSEDSIGNAL */
    input  buffer_t                                        elem_buffer_i,
    input  logic                                           elem_last_i,
    output logic                                           cut_o,
    output buffer_t                                        cut_buffer_o,

    // PASS STATE
    input  logic    [NumBuffers-1:0] abort_i,
    output logic                     closed_o,
    output buffer_t                  closed_buffer_o,
    output logic    [NumBuffers-1:0] pass_done_o,

    // BURSTS
    output logic                       burst_valid_o,
    output logic    [   LineWidth-1:0] burst_line_o,
    output logic    [    LenWidth-1:0] burst_len_o,
    output buffer_t                    burst_buffer_o,
    input  logic                       burst_pop_i,
    input  logic                       read_i,
    input  logic                       skip_i,
    input  logic    [      LenWidth:0] skip_count_i,
    output logic    [AxiDataWidth-1:0] read_data_o,
    output logic    [AxiStrbWidth-1:0] read_strb_o,

    // EFFICIENCY COUNTERS
    output logic [AgeCounterWidth-1:0] age_lower_o,
    output logic [AgeCounterWidth-1:0] age_higher_o
);
  `include "lrp_assert.svh"

  // TABLE
  logic block;
  logic activate;
  logic pending;
  logic [NumDmaDims-1:0][AxiAddrWidth-1:0] offset;
  logic [NumDmaDims-1:0][AxiAddrWidth-1:0] stride;
  logic [AxiAddrWidth-1:0] one_minus_stride;
  logic [NumDmaDims-1:0][DmaSizeWidth-1:0] size_m1;
  logic unit;
  logic [NumDmaMods-1:0] mod_valid;
  dma_mod_t [NumDmaMods-1:0] mods;
  logic [1:0] outer;
  dump_format_e format;
  dump_format_e start_format;

  // SEQUENCER
  logic seq_ready;
  logic [NumDmaDims-1:0] seq_pop;
  logic [NumDmaDims-1:0][AxiAddrWidth-1:0] head_offset;
  logic [NumDmaDims-1:0][AxiAddrWidth-1:0] head_stride;
  logic [NumDmaDims-1:0][DmaSizeWidth-1:0] head_size_m1;
  logic head_unit;

  // ITERATIONS
  logic iter_valid;
  logic iter_ready;
  logic [LineWidth-1:0] iter_line;
  logic [LaneBits-1:0] iter_lane;
  logic [LaneBits:0] iter_count;
  logic iter_join;
  logic iter_wide;
  logic iter_pass_end;
  logic iter_short;

  // BEATS
  logic beat_valid;
  logic beat_ready;
  logic [LineWidth-1:0] beat_line;
  logic [AxiDataWidth-1:0] beat_data;
  logic [AxiStrbWidth-1:0] beat_strb;
  buffer_t beat_buffer;
  logic beat_pass_end;

  // PACKED BEATS
  logic pack_valid;
  logic pack_ready;
  logic token_valid;
  logic token_last;
  logic wide_in_ready;
  logic wide_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic token_take;  // only with Wide
  logic agu_cut;
  logic wide_in_valid;
  logic wide_pop;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [AxiDataWidth-1:0] wide_data;
  buffer_t wide_buffer;
  logic wide_last;

  lrp_out_table #(
      .Stream(Stream)
  ) u_table (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .desc_valid_i      (desc_valid_i),
      .desc_ready_o      (desc_ready_o),
      .desc_i            (desc_i),
      .block_i           (block),
      .result_valid_o    (result_valid_o),
      .result_o          (result_o),
      .activate_i        (activate),
      .pending_o         (pending),
      .start_format_o    (start_format),
      .offset_o          (offset),
      .stride_o          (stride),
      .one_minus_stride_o(one_minus_stride),
      .size_m1_o         (size_m1),
      .unit_o            (unit),
      .mod_valid_o       (mod_valid),
      .mod_o             (mods),
      .outer_o           (outer),
      .format_o          (format)
  );

  assign start_format_o = start_format;

  lrp_out_modseq u_modseq (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .offset_i          (offset),
      .stride_i          (stride),
      .one_minus_stride_i(one_minus_stride),
      .size_m1_i         (size_m1),
      .mod_valid_i       (mod_valid),
      .mod_i             (mods),
      .restart_i         (activate),
      .pop_i             (seq_pop),
      .ready_o           (seq_ready),
      .head_offset_o     (head_offset),
      .head_stride_o     (head_stride),
      .head_size_m1_o    (head_size_m1),
      .head_unit_o       (head_unit)
  );

  lrp_out_agu #(
      .LaneBits     (LaneBits),
      .ElemShift    (ElemShift),
      .FrameElements(FrameElements)
  ) u_agu (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start_i),
      .start_packed_i (start_format == DumpPacked),
      .base_i         (base_i),
      .table_pending_i(pending),
      .activate_o     (activate),
      .block_o        (block),
      .offset_i       (offset),
      .stride_i       (stride),
      .size_m1_i      (size_m1),
      .unit_i         (unit),
      .outer_i        (outer),
      .packed_i       (format == DumpPacked),
      .seq_ready_i    (seq_ready),
      .head_offset_i  (head_offset),
      .head_stride_i  (head_stride),
      .head_size_m1_i (head_size_m1),
      .head_unit_i    (head_unit),
      .seq_pop_o      (seq_pop),
      .token_valid_i  (token_valid),
      .token_last_i   (token_last),
      .token_take_o   (token_take),
      .cut_o          (agu_cut),
      .iter_valid_o   (iter_valid),
      .iter_ready_i   (iter_ready),
      .iter_line_o    (iter_line),
      .iter_lane_o    (iter_lane),
      .iter_count_o   (iter_count),
      .iter_join_o    (iter_join),
      .iter_wide_o    (iter_wide),
      .iter_pass_end_o(iter_pass_end),
      .iter_short_o   (iter_short),
      .age_lower_o    (age_lower_o),
      .age_higher_o   (age_higher_o)
  );

  lrp_out_pack #(
      .ElemWidth(ElemWidth),
      .LaneBits (LaneBits),
      .InElems  (InElems),
      .Capacity (Capacity)
  ) u_pack (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_valid_i     (pack_valid),
      .in_ready_o     (pack_ready),
      .in_data_i      (elem_data_i),
      .in_buffer_i    (elem_buffer_i),
      .in_last_i      (elem_last_i),
      .iter_valid_i   (iter_valid),
      .iter_ready_o   (iter_ready),
      .iter_line_i    (iter_line),
      .iter_lane_i    (iter_lane),
      .iter_count_i   (iter_count),
      .iter_join_i    (iter_join),
      .iter_wide_i    (iter_wide),
      .iter_pass_end_i(iter_pass_end),
      .iter_short_i   (iter_short),
      .wide_valid_i   (wide_valid),
      .wide_pop_o     (wide_pop),
      .wide_data_i    (wide_data),
      .wide_buffer_i  (wide_buffer),
      .wide_last_i    (wide_last),
      .cut_o          (cut_o),
      .cut_buffer_o   (cut_buffer_o),
      .out_valid_o    (beat_valid),
      .out_ready_i    (beat_ready),
      .out_line_o     (beat_line),
      .out_data_o     (beat_data),
      .out_strb_o     (beat_strb),
      .out_buffer_o   (beat_buffer),
      .out_pass_end_o (beat_pass_end)
  );

  // PACKED BEATS
  assign pack_valid = elem_valid_i && !elem_wide_i;
  assign wide_in_valid = elem_valid_i && elem_wide_i;
  assign elem_ready_o = elem_wide_i ? wide_in_ready : pack_ready;

  if (Wide) begin : gen_wide
    lrp_out_wide #(
        .Depth(WideDepth)
    ) u_wide (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .in_valid_i   (wide_in_valid),
        .in_ready_o   (wide_in_ready),
        .in_data_i    (wide_data_i),
        .in_buffer_i  (elem_buffer_i),
        .in_last_i    (elem_last_i),
        .token_valid_o(token_valid),
        .token_last_o (token_last),
        .token_take_i (token_take),
        .cut_i        (agu_cut),
        .out_valid_o  (wide_valid),
        .out_pop_i    (wide_pop),
        .out_data_o   (wide_data),
        .out_buffer_o (wide_buffer),
        .out_last_o   (wide_last)
    );
  end else begin : gen_narrow
    assign wide_in_ready = 1'b0;
    assign token_valid = 1'b0;
    assign token_last = 1'b0;
    assign wide_valid = 1'b0;
    assign wide_data = '0;
    assign wide_buffer = '0;
    assign wide_last = 1'b0;
  end

  lrp_out_burst #(
      .BeatDepth (BeatDepth),
      .QueueDepth(QueueDepth),
      .MaxBurst  (MaxBurst)
  ) u_burst (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_valid_i     (beat_valid),
      .in_ready_o     (beat_ready),
      .in_line_i      (beat_line),
      .in_data_i      (beat_data),
      .in_strb_i      (beat_strb),
      .in_buffer_i    (beat_buffer),
      .in_pass_end_i  (beat_pass_end),
      .abort_i        (abort_i),
      .closed_o       (closed_o),
      .closed_buffer_o(closed_buffer_o),
      .pass_done_o    (pass_done_o),
      .burst_valid_o  (burst_valid_o),
      .burst_line_o   (burst_line_o),
      .burst_len_o    (burst_len_o),
      .burst_buffer_o (burst_buffer_o),
      .burst_pop_i    (burst_pop_i),
      .read_i         (read_i),
      .skip_i         (skip_i),
      .skip_count_i   (skip_count_i),
      .read_data_o    (read_data_o),
      .read_strb_o    (read_strb_o)
  );

  // ASSERTIONS
  `LRP_ASSERT(ElementStable, elem_valid_i && !elem_ready_o |=> elem_valid_i && $stable(elem_data_i),
              clk_i, rst_ni)
  `LRP_ASSERT(WideOnlyWhenAllowed, elem_valid_i |-> Wide || !elem_wide_i, clk_i, rst_ni)

endmodule
