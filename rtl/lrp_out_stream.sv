// Point records, frame trailer and frame completion.
module lrp_out_stream
  import lrp_pkg::*;
#(
    parameter int unsigned FifoDepth = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // FRAME CONTEXT
    input snapshot_t    [NumBuffers-1:0] snapshots_i,
    input frame_flags_t [NumBuffers-1:0] frame_flags_i,

    // POINT ITEMS
    input  logic        point_valid_i,
    output logic        point_ready_o,
    input  point_item_t point_i,

    // POINT SLOTS
    output logic                       slot_valid_o,
    input  logic                       slot_ready_i,
    output logic [StreamDataWidth-1:0] slot_record_o,

    // DMA STATE
    input logic         [NumBuffers-1:0]                      drained_i,
    input logic         [NumBuffers-1:0]                      dma_error_i,
    input dump_format_e [NumBuffers-1:0]                      dump_format_i,
    input logic         [NumBuffers-1:0]                      dump_cut_i,
    input logic         [NumBuffers-1:0][DumpLengthWidth-1:0] dump_length_i,

    // COMPLETION
    output frame_done_t frame_done_o,

    // AXI4-STREAM
    output logic                       m_axis_tvalid_o,
    input  logic                       m_axis_tready_i,
    output logic [StreamDataWidth-1:0] m_axis_tdata_o,
    output logic                       m_axis_tlast_o
);
  `include "lrp_assert.svh"

  localparam int unsigned PointCountWidth = 9;
  localparam int unsigned DumpWidth = 3 + DumpLengthWidth;
  localparam int unsigned BufferWidth = $bits(buffer_t);
  localparam int unsigned EntryWidth =
      StreamDataWidth + 1 + BufferWidth + PointCountWidth + 1 + DumpWidth;

  // TRAILER FIELDS
  localparam int unsigned TrailerIdLsb = 32;
  localparam int unsigned TrailerCountLsb = 40;
  localparam int unsigned TrailerDroppedBit = 49;
  localparam int unsigned TrailerSaturatedBit = 50;
  localparam int unsigned TrailerIngressBit = 51;
  localparam int unsigned TrailerProfileBit = 52;
  localparam int unsigned TrailerDumpBit = 53;
  localparam int unsigned TrailerDmaErrorBit = 54;
  localparam int unsigned TrailerDumpCutBit = 55;
  localparam int unsigned TrailerUeBit = 56;
  localparam int unsigned TrailerFlagBit = 63;

  logic trailer_wait_q;
  buffer_t trailer_buffer_q;
  logic [PointCountWidth-1:0] trailer_count_q;
  logic [PointCountWidth-1:0] point_count_q;
  frame_done_t frame_done_q;

  logic fifo_full;
  logic fifo_empty;
  logic [StreamDataWidth-1:0] out_data;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(FifoDepth+1)-1:0] fifo_count;  // full and empty suffice here
  /* verilator lint_on UNUSEDSIGNAL */
  logic [EntryWidth-1:0] fifo_in;
  logic [EntryWidth-1:0] fifo_out;
  logic push_record;
  logic push_trailer;
  logic pop;

  logic to_slots;
  logic slots_ok;
  logic is_echo;
  logic point_fire;
  point_record_t record;
  logic [StreamDataWidth-1:0] trailer;
  /* verilator lint_off UNUSEDSIGNAL */
  snapshot_t trailer_snapshot;  // the trailer takes a few fields
  /* verilator lint_on UNUSEDSIGNAL */
  frame_flags_t trailer_flags;

  logic out_last;
  buffer_t out_buffer;
  logic [PointCountWidth-1:0] out_count;
  logic out_dma_error;
  logic [DumpWidth-1:0] trailer_dump;
  logic out_dump_written;
  dump_format_e out_dump_format;
  logic out_dump_cut;
  logic [DumpLengthWidth-1:0] out_dump_length;

  // RECORD
  always_comb begin
    record                = '0;
    record.trailer        = 1'b0;
    record.windowed       = point_i.windowed;
    record.pileup_clamped = point_i.pileup_clamped;
    record.saturated      = point_i.saturated;
    record.cfg_id         = snapshots_i[point_i.buffer].cfg_id;
    record.echo           = point_i.echo;
    record.channel        = point_i.channel;
    record.confidence     = point_i.confidence;
    record.intensity      = point_i.intensity;
    record.distance       = point_i.distance;
  end

  // ACCEPTANCE
  // Items wait while a trailer waits for its frame's write responses, so the next frame's
  // records never pass the trailer.
  assign to_slots = snapshots_i[point_i.buffer].dma_points;
  assign slots_ok = !to_slots || slot_ready_i;
  assign is_echo = (point_i.kind == ItemEcho);
  assign point_ready_o = !trailer_wait_q && slots_ok && (!is_echo || !fifo_full);
  assign point_fire = point_valid_i && point_ready_o;
  assign slot_valid_o = point_valid_i && to_slots && !trailer_wait_q && (!is_echo || !fifo_full);
  assign slot_record_o = record;
  assign push_record = point_fire && is_echo;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trailer_wait_q   <= 1'b0;
      trailer_buffer_q <= '0;
      trailer_count_q  <= '0;
      point_count_q    <= '0;
    end else begin
      if (point_fire && point_i.kind == ItemFrameEnd) begin
        trailer_wait_q   <= 1'b1;
        trailer_buffer_q <= point_i.buffer;
        trailer_count_q  <= point_count_q;
        point_count_q    <= '0;
      end else begin
        if (push_trailer) begin
          trailer_wait_q <= 1'b0;
        end
        if (push_record) begin
          point_count_q <= point_count_q + 1'b1;
        end
      end
    end
  end

  // TRAILER
  assign trailer_snapshot = snapshots_i[trailer_buffer_q];
  assign trailer_flags = frame_flags_i[trailer_buffer_q];
  assign push_trailer = trailer_wait_q && drained_i[trailer_buffer_q] && !fifo_full;

  // The trailer is assembled by bit position, because trailer_record_t in the package is one
  // bit wider than the record.
  always_comb begin
    trailer                                   = '0;
    trailer[TrailerFlagBit]                   = 1'b1;
    trailer[TrailerDmaErrorBit]               = dma_error_i[trailer_buffer_q];
    trailer[TrailerUeBit]                     = trailer_flags.ue;
    trailer[TrailerDumpCutBit]                = trailer_dump[DumpLengthWidth];
    trailer[TrailerDumpBit]                   = trailer_snapshot.dump;
    trailer[TrailerProfileBit]                = trailer_snapshot.profile_b;
    trailer[TrailerIngressBit]                = trailer_flags.ingress_error;
    trailer[TrailerSaturatedBit]              = trailer_flags.saturated;
    trailer[TrailerDroppedBit]                = trailer_flags.dropped;
    trailer[TrailerCountLsb+:PointCountWidth] = trailer_count_q;
    trailer[TrailerIdLsb+:CfgIdWidth]         = trailer_snapshot.cfg_id;
    trailer[FrameNumberWidth-1:0]             = trailer_snapshot.frame_number;
  end

  // Dump results of frames that the histogram stream did not write read as zero
  always_comb begin
    trailer_dump = '0;
    if (trailer_snapshot.dump && trailer_snapshot.dma_hist) begin
      trailer_dump = {
        1'b1,
        dump_format_i[trailer_buffer_q],
        dump_cut_i[trailer_buffer_q],
        dump_length_i[trailer_buffer_q]
      };
    end
  end

  always_comb begin
    if (push_trailer) begin
      fifo_in = {
        trailer,
        1'b1,
        trailer_buffer_q,
        trailer_count_q,
        dma_error_i[trailer_buffer_q],
        trailer_dump
      };
    end else begin
      fifo_in = {record, 1'b0, point_i.buffer, point_count_q, 1'b0, DumpWidth'(0)};
    end
  end

  // OUTPUT QUEUE
  lrp_out_fifo #(
      .Width(EntryWidth),
      .Depth(FifoDepth)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .push_i (push_record || push_trailer),
      .data_i (fifo_in),
      .pop_i  (pop),
      .data_o (fifo_out),
      .empty_o(fifo_empty),
      .full_o (fifo_full),
      .count_o(fifo_count)
  );

  assign {out_data, out_last, out_buffer, out_count, out_dma_error, out_dump_written,
          out_dump_format, out_dump_cut, out_dump_length} = fifo_out;
  assign m_axis_tvalid_o = !fifo_empty;

  // Idle payload reads zero, so the unreset FIFO storage never reaches the pins
  assign m_axis_tdata_o = fifo_empty ? '0 : out_data;
  assign m_axis_tlast_o = !fifo_empty && out_last;
  assign pop = m_axis_tvalid_o && m_axis_tready_i;

  // COMPLETION
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_done_q <= '0;
    end else begin
      frame_done_q.valid <= pop && out_last;
      if (pop && out_last) begin
        frame_done_q.buffer       <= out_buffer;
        frame_done_q.point_count  <= out_count;
        frame_done_q.dma_error    <= out_dma_error;
        frame_done_q.dump_written <= out_dump_written;
        frame_done_q.dump_format  <= out_dump_format;
        frame_done_q.dump_cut     <= out_dump_cut;
        frame_done_q.dump_length  <= out_dump_length;
      end
    end
  end

  assign frame_done_o = frame_done_q;

  // ASSERTIONS
  `LRP_ASSERT(OnePushPerCycle, !(push_record && push_trailer), clk_i, rst_ni)
  `LRP_ASSERT(StreamStable, m_axis_tvalid_o && !m_axis_tready_i |=> m_axis_tvalid_o && $stable
                            (m_axis_tdata_o) && $stable(m_axis_tlast_o), clk_i, rst_ni)
  `LRP_ASSERT(PointStable, point_valid_i && !point_ready_o |=> point_valid_i && $stable(point_i),
              clk_i, rst_ni)
  `LRP_ASSERT(KnownKind, point_valid_i |-> point_i.kind != 2'd3, clk_i, rst_ni)
  `LRP_ASSERT(CountInRange, point_count_q <= PointCountWidth'(NumChannels * NumEchoes), clk_i,
              rst_ni)

  // Trailers of both buffers can leave in consecutive cycles, so frame done is checked per
  // buffer: once for each trailer, and never again for a buffer before its next trailer.
`ifndef SYNTHESIS
  logic [NumBuffers-1:0] trailer_queued_q;  // trailer queued, its frame done not yet raised

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trailer_queued_q <= '0;
    end else begin
      for (int b = 0; b < NumBuffers; b++) begin
        if (push_trailer && trailer_buffer_q == buffer_t'(b)) begin
          trailer_queued_q[b] <= 1'b1;
        end else if (frame_done_q.valid && frame_done_q.buffer == buffer_t'(b)) begin
          trailer_queued_q[b] <= 1'b0;
        end
      end
    end
  end

  `LRP_ASSERT(OneTrailerPerBuffer, push_trailer |-> !trailer_queued_q[trailer_buffer_q], clk_i,
              rst_ni)
  `LRP_ASSERT(FrameDoneAfterTrailer, frame_done_o.valid |-> trailer_queued_q[frame_done_o.buffer],
              clk_i, rst_ni)
`endif

endmodule
