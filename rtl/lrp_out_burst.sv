// Burst former of one DMA stream.
module lrp_out_burst
  import lrp_pkg::*;
#(
    parameter  int unsigned BeatDepth  = 32,
    parameter  int unsigned QueueDepth = 8,
    parameter  int unsigned MaxBurst   = AxiMaxBurst,
    parameter  int unsigned DataWidth  = AxiDataWidth,
    localparam int unsigned StrbWidth  = DataWidth / 8,
    localparam int unsigned LineWidth  = AxiAddrWidth - 4,
    localparam int unsigned LenWidth   = (MaxBurst > 1) ? $clog2(MaxBurst) : 1,
    localparam int unsigned PtrWidth   = $clog2(BeatDepth) + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // BEATS
    input  logic                    in_valid_i,
    output logic                    in_ready_o,
    input  logic    [LineWidth-1:0] in_line_i,
    input  logic    [DataWidth-1:0] in_data_i,
    input  logic    [StrbWidth-1:0] in_strb_i,
    input  buffer_t                 in_buffer_i,
    input  logic                    in_pass_end_i,

    // PASS STATE
    input  logic    [NumBuffers-1:0] abort_i,
    output logic                     closed_o,
    output buffer_t                  closed_buffer_o,
    output logic    [NumBuffers-1:0] pass_done_o,

    // BURST QUEUE
    output logic                    burst_valid_o,
    output logic    [LineWidth-1:0] burst_line_o,
    output logic    [ LenWidth-1:0] burst_len_o,
    output buffer_t                 burst_buffer_o,
    input  logic                    burst_pop_i,

    // BEAT BUFFER READ
    input  logic                 read_i,
    input  logic                 skip_i,
    input  logic [   LenWidth:0] skip_count_i,
    output logic [DataWidth-1:0] read_data_o,
    output logic [StrbWidth-1:0] read_strb_o
);
  `include "lrp_assert.svh"

  localparam int unsigned AddrWidth = $clog2(BeatDepth);
  localparam int unsigned EntryWidth = LineWidth + LenWidth + $bits(buffer_t);
  localparam int unsigned PageLines = 256;  // 4 KB of 16-byte lines

  // OPEN BURST
  logic open_q;
  logic [LineWidth-1:0] open_line_q;
  logic [LineWidth-1:0] open_next_q;
  logic [LenWidth-1:0] open_len_q;
  buffer_t open_buffer_q;
  logic open_end_q;
  logic [NumBuffers-1:0] final_pending_q;

  // BEAT BUFFER POINTERS
  logic [PtrWidth-1:0] write_ptr_q;
  logic [PtrWidth-1:0] read_ptr_q;
  logic [PtrWidth-1:0] used;
  logic space;

  logic queue_full;
  logic queue_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(QueueDepth+1)-1:0] queue_count;  // full and empty suffice here
  /* verilator lint_on UNUSEDSIGNAL */
  logic in_fire;
  logic write;
  logic fits;
  logic close_now;
  logic [LineWidth-1:0] line_after;

  assign used = write_ptr_q - read_ptr_q;
  assign space = (used < PtrWidth'(BeatDepth));

  // A beat of an aborted pass is taken at once and dropped, so discarding never waits.
  assign in_ready_o = abort_i[in_buffer_i] || (space && !queue_full);
  assign in_fire = in_valid_i && in_ready_o;
  assign write = in_fire && !abort_i[in_buffer_i];

  assign fits = open_q && !open_end_q && !abort_i[open_buffer_q] &&
      (in_line_i == open_next_q) && (in_buffer_i == open_buffer_q);
  assign close_now = open_q && !queue_full &&
      (open_end_q || abort_i[open_buffer_q] || (write && !fits));
  assign line_after = fits ? open_next_q + 1'b1 : in_line_i + 1'b1;

  // FORMING
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q        <= 1'b0;
      open_line_q   <= '0;
      open_next_q   <= '0;
      open_len_q    <= '0;
      open_buffer_q <= '0;
      open_end_q    <= 1'b0;
    end else if (write) begin
      open_q      <= 1'b1;
      open_next_q <= line_after;
      if (fits) begin
        open_len_q <= open_len_q + 1'b1;
        open_end_q <= (32'(open_len_q) + 2 == MaxBurst) || (line_after[$clog2(
            PageLines
        )-1:0] == '0) || in_pass_end_i;
      end else begin
        open_line_q <= in_line_i;
        open_len_q <= '0;
        open_buffer_q <= in_buffer_i;
        open_end_q <= (MaxBurst == 1) || (line_after[$clog2(PageLines)-1:0] == '0) || in_pass_end_i;
      end
    end else if (close_now) begin
      open_q <= 1'b0;
    end
  end

  // PASS END
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      final_pending_q <= '0;
    end else begin
      for (int b = 0; b < NumBuffers; b++) begin
        if (in_fire && in_pass_end_i && in_buffer_i == buffer_t'(b)) begin
          final_pending_q[b] <= 1'b1;
        end else if (pass_done_o[b]) begin
          final_pending_q[b] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NumBuffers; b++) begin
      pass_done_o[b] = final_pending_q[b] && !(open_q && open_buffer_q == buffer_t'(b));
    end
  end

  assign closed_o = close_now;
  assign closed_buffer_o = open_buffer_q;

  // BURST QUEUE
  logic [EntryWidth-1:0] queue_head;

  lrp_out_fifo #(
      .Width(EntryWidth),
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .push_i (close_now),
      .data_i ({open_line_q, open_len_q, open_buffer_q}),
      .pop_i  (burst_pop_i),
      .data_o (queue_head),
      .empty_o(queue_empty),
      .full_o (queue_full),
      .count_o(queue_count)
  );

  assign burst_valid_o = !queue_empty;
  assign {burst_line_o, burst_len_o, burst_buffer_o} = queue_head;

  // BEAT BUFFER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
    end else begin
      if (write) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (read_i) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end else if (skip_i) begin
        read_ptr_q <= read_ptr_q + PtrWidth'(skip_count_i);
      end
    end
  end

  lrp_ram_1r1w #(
      .Depth(BeatDepth),
      .Width(DataWidth + StrbWidth)
  ) u_beats (
      .clk_i         (clk_i),
      .read_enable_i (read_i),
      .read_addr_i   (read_ptr_q[AddrWidth-1:0]),
      .read_data_o   ({read_data_o, read_strb_o}),
      .write_enable_i(write),
      .write_addr_i  (write_ptr_q[AddrWidth-1:0]),
      .write_data_i  ({in_data_i, in_strb_i})
  );

  // ASSERTIONS
  `LRP_ASSERT(ReadOnlyBuffered, read_i |-> used != '0, clk_i, rst_ni)
  `LRP_ASSERT(SkipOnlyBuffered, skip_i |-> PtrWidth'(skip_count_i) <= used, clk_i, rst_ni)
  `LRP_ASSERT(ReadOrSkip, !(read_i && skip_i), clk_i, rst_ni)
  `LRP_ASSERT(UsedInRange, used <= PtrWidth'(BeatDepth), clk_i, rst_ni)
  `LRP_ASSERT(PopOnlyValid, burst_pop_i |-> burst_valid_o, clk_i, rst_ni)
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LineWidth-1:0] open_last_line;  // only its page bits are compared
  /* verilator lint_on UNUSEDSIGNAL */
  assign open_last_line = open_next_q - 1'b1;

  `LRP_ASSERT(BurstInPage, open_q |-> open_line_q[LineWidth-1:8] == open_last_line[LineWidth-1:8],
              clk_i, rst_ni)
  `LRP_ASSERT_INIT(DepthHoldsTwoBursts, BeatDepth >= 2 * MaxBurst)

endmodule
