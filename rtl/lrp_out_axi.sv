// AXI4 write master shared by the two DMA streams.
module lrp_out_axi
  import lrp_pkg::*;
#(
    parameter int unsigned MaxOutstanding = AxiMaxOutstanding,
    parameter int unsigned MaxBurst = AxiMaxBurst,
    parameter int unsigned DataWidth = AxiDataWidth,
    localparam int unsigned StrbWidth = DataWidth / 8,
    localparam int unsigned NumStreams = 2,
    localparam int unsigned LineWidth = AxiAddrWidth - 4,
    localparam int unsigned LenWidth = (MaxBurst > 1) ? $clog2(MaxBurst) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // BURST QUEUES
    input  logic    [NumStreams-1:0]                burst_valid_i,
    input  logic    [NumStreams-1:0][LineWidth-1:0] burst_line_i,
    input  logic    [NumStreams-1:0][ LenWidth-1:0] burst_len_i,
    input  buffer_t [NumStreams-1:0]                burst_buffer_i,
    output logic    [NumStreams-1:0]                burst_pop_o,

    // BEAT BUFFERS
    output logic [NumStreams-1:0]                read_o,
    output logic [NumStreams-1:0]                skip_o,
    output logic [NumStreams-1:0][   LenWidth:0] skip_count_o,
    input  logic [NumStreams-1:0][DataWidth-1:0] read_data_i,
    input  logic [NumStreams-1:0][StrbWidth-1:0] read_strb_i,

    // PASS STATE
    input  logic       [NumBuffers-1:0]                 clear_i,
    output logic       [NumStreams-1:0][NumBuffers-1:0] abort_o,
    output logic       [NumStreams-1:0][NumBuffers-1:0] responded_o,
    output logic       [NumStreams-1:0][NumBuffers-1:0] discarded_o,
    output logic       [NumBuffers-1:0]                 error_seen_o,
    output dma_error_t                                  dma_error_o,

    // AXI4 WRITE MASTER
    output logic                    m_axi_awvalid_o,
    input  logic                    m_axi_awready_i,
    output logic [AxiAddrWidth-1:0] m_axi_awaddr_o,
    output logic [ AxiLenWidth-1:0] m_axi_awlen_o,
    output logic [             2:0] m_axi_awsize_o,
    output logic [             1:0] m_axi_awburst_o,
    output logic                    m_axi_wvalid_o,
    input  logic                    m_axi_wready_i,
    output logic [   DataWidth-1:0] m_axi_wdata_o,
    output logic [   StrbWidth-1:0] m_axi_wstrb_o,
    output logic                    m_axi_wlast_o,
    input  logic                    m_axi_bvalid_i,
    output logic                    m_axi_bready_o,
    input  logic [             1:0] m_axi_bresp_i
);
  `include "lrp_assert.svh"

  localparam int unsigned JobDepth = MaxOutstanding + 2;
  localparam int unsigned JobWidth = 1 + LenWidth + 1;
  localparam int unsigned TrackWidth = 1 + $bits(buffer_t) + LineWidth;
  localparam int unsigned DataDepth = 4;
  localparam int unsigned BeatWidth = DataWidth + StrbWidth + 1;
  localparam logic [2:0] SizeSixteenBytes = 3'd4;
  localparam logic [1:0] BurstIncr = 2'd1;

  // ADDRESS CHANNEL
  logic awvalid_q;
  logic [AxiAddrWidth-1:0] awaddr_q;
  logic [AxiLenWidth-1:0] awlen_q;
  logic aw_take;
  logic skid_valid_q;
  logic [LineWidth-1:0] skid_line_q;
  logic [LenWidth-1:0] skid_len_q;
  logic rr_q;
  logic [NumStreams-1:0] wants_discard;
  logic [NumStreams-1:0] wants_issue;
  logic [NumStreams-1:0] can_act;
  logic chosen;
  logic act;
  logic act_issue;

  // DATA CHANNEL
  logic job_full;
  logic job_empty;
  logic [JobWidth-1:0] job_head;
  logic job_stream;
  logic [LenWidth-1:0] job_len;
  logic job_discard;
  logic job_pop;
  logic [LenWidth-1:0] beat_index_q;
  logic read_valid_q;
  logic read_stream_q;
  logic read_last_q;
  logic [$clog2(DataDepth+1)-1:0] data_count;
  logic data_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  logic data_full;  // read credits keep the queue from filling
  logic [$clog2(JobDepth+1)-1:0] job_count;  // full and empty suffice here
  logic [$clog2(MaxOutstanding+1)-1:0] track_count;  // full and empty suffice here
  /* verilator lint_on UNUSEDSIGNAL */
  logic data_credit;
  logic [BeatWidth-1:0] data_head;
  logic read_now;

  // RESPONSE CHANNEL
  logic track_full;
  logic track_empty;
  logic [TrackWidth-1:0] track_head;
  logic track_stream;
  buffer_t track_buffer;
  logic [LineWidth-1:0] track_line;
  logic bready_q;
  logic b_fire;
  logic b_error;
  logic [NumStreams-1:0][NumBuffers-1:0] abort_q;
  logic [NumBuffers-1:0] error_seen_q;
  dma_error_t dma_error_q;

  // ARBITRATION
  // A burst of an aborted pass is never issued. It is retired through the data queue instead,
  // so its beats leave the beat buffer in stream order behind the bursts already issued.
  // Issue waits on the skid register and not on m_axi_awready_i, because the ready arrives late
  // in the cycle. A burst issued while the address waits goes to the skid register, which keeps
  // one address per cycle.
  always_comb begin
    for (int s = 0; s < NumStreams; s++) begin
      wants_discard[s] = burst_valid_i[s] && abort_q[s][burst_buffer_i[s]];
      wants_issue[s] = burst_valid_i[s] && !abort_q[s][burst_buffer_i[s]];
      can_act[s] = !job_full &&
          (wants_discard[s] || (wants_issue[s] && !skid_valid_q && !track_full));
    end
    chosen = can_act[rr_q] ? rr_q : !rr_q;
    act = can_act[chosen];
    act_issue = act && wants_issue[chosen];
    for (int s = 0; s < NumStreams; s++) begin
      burst_pop_o[s] = act && (chosen == 1'(s));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_q <= 1'b0;
    end else if (act) begin
      rr_q <= !chosen;
    end
  end

  // ADDRESS AND SKID REGISTERS
  assign aw_take = !awvalid_q || m_axi_awready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awvalid_q    <= 1'b0;
      awaddr_q     <= '0;
      awlen_q      <= '0;
      skid_valid_q <= 1'b0;
      skid_line_q  <= '0;
      skid_len_q   <= '0;
    end else begin
      if (aw_take) begin
        awvalid_q <= skid_valid_q || act_issue;
        if (skid_valid_q) begin
          awaddr_q <= {skid_line_q, 4'h0};
          awlen_q  <= AxiLenWidth'(skid_len_q);
        end else if (act_issue) begin
          awaddr_q <= {burst_line_i[chosen], 4'h0};
          awlen_q  <= AxiLenWidth'(burst_len_i[chosen]);
        end
      end
      skid_valid_q <= !aw_take && (skid_valid_q || act_issue);
      if (act_issue) begin
        skid_line_q <= burst_line_i[chosen];
        skid_len_q  <= burst_len_i[chosen];
      end
    end
  end

  assign m_axi_awvalid_o = awvalid_q;
  assign m_axi_awaddr_o  = awaddr_q;
  assign m_axi_awlen_o   = awlen_q;
  assign m_axi_awsize_o  = SizeSixteenBytes;
  assign m_axi_awburst_o = BurstIncr;

  // DATA JOBS
  lrp_out_fifo #(
      .Width(JobWidth),
      .Depth(JobDepth)
  ) u_jobs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .push_i (act),
      .data_i ({chosen, burst_len_i[chosen], !act_issue}),
      .pop_i  (job_pop),
      .data_o (job_head),
      .empty_o(job_empty),
      .full_o (job_full),
      .count_o(job_count)
  );

  assign {job_stream, job_len, job_discard} = job_head;
  assign data_credit = (32'(data_count) + 32'(read_valid_q)) < DataDepth;
  assign read_now = !job_empty && !job_discard && data_credit;
  assign job_pop = !job_empty && (job_discard || (read_now && beat_index_q == job_len));

  always_comb begin
    for (int s = 0; s < NumStreams; s++) begin
      read_o[s] = read_now && (job_stream == 1'(s));
      skip_o[s] = !job_empty && job_discard && (job_stream == 1'(s));
      skip_count_o[s] = (LenWidth + 1)'(job_len) + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_index_q  <= '0;
      read_valid_q  <= 1'b0;
      read_stream_q <= 1'b0;
      read_last_q   <= 1'b0;
    end else begin
      read_valid_q <= read_now;
      if (read_now) begin
        read_stream_q <= job_stream;
        read_last_q   <= (beat_index_q == job_len);
        beat_index_q  <= (beat_index_q == job_len) ? '0 : beat_index_q + 1'b1;
      end
    end
  end

  lrp_out_fifo #(
      .Width(BeatWidth),
      .Depth(DataDepth)
  ) u_data (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .push_i (read_valid_q),
      .data_i ({read_data_i[read_stream_q], read_strb_i[read_stream_q], read_last_q}),
      .pop_i  (m_axi_wvalid_o && m_axi_wready_i),
      .data_o (data_head),
      .empty_o(data_empty),
      .full_o (data_full),
      .count_o(data_count)
  );

  assign m_axi_wvalid_o = !data_empty;
  // Idle write data reads zero, so the unreset FIFO storage never reaches the pins
  assign {m_axi_wdata_o, m_axi_wstrb_o, m_axi_wlast_o} = data_empty ? '0 : data_head;

  // RESPONSES
  lrp_out_fifo #(
      .Width(TrackWidth),
      .Depth(MaxOutstanding)
  ) u_track (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .push_i (act_issue),
      .data_i ({chosen, burst_buffer_i[chosen], burst_line_i[chosen]}),
      .pop_i  (b_fire),
      .data_o (track_head),
      .empty_o(track_empty),
      .full_o (track_full),
      .count_o(track_count)
  );

  assign {track_stream, track_buffer, track_line} = track_head;
  assign b_fire = m_axi_bvalid_i && bready_q;
  assign b_error = b_fire && m_axi_bresp_i[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bready_q     <= 1'b0;
      abort_q      <= '0;
      error_seen_q <= '0;
      dma_error_q  <= '0;
    end else begin
      bready_q <= 1'b1;
      for (int s = 0; s < NumStreams; s++) begin
        for (int b = 0; b < NumBuffers; b++) begin
          if (b_error && track_stream == 1'(s) && track_buffer == buffer_t'(b)) begin
            abort_q[s][b] <= 1'b1;
          end else if (clear_i[b]) begin
            abort_q[s][b] <= 1'b0;
          end
        end
      end
      for (int b = 0; b < NumBuffers; b++) begin
        if (b_error && track_buffer == buffer_t'(b)) begin
          error_seen_q[b] <= 1'b1;
        end else if (clear_i[b]) begin
          error_seen_q[b] <= 1'b0;
        end
      end
      dma_error_q.valid <= b_error;
      if (b_error) begin
        dma_error_q.stream <= dma_stream_e'(track_stream);
        dma_error_q.resp   <= m_axi_bresp_i;
        dma_error_q.addr   <= {track_line, 4'h0};
      end
    end
  end

  always_comb begin
    responded_o = '0;
    discarded_o = '0;
    for (int s = 0; s < NumStreams; s++) begin
      if (b_fire && track_stream == 1'(s)) begin
        responded_o[s][track_buffer] = 1'b1;
      end
      if (act && !act_issue && chosen == 1'(s)) begin
        discarded_o[s][burst_buffer_i[s]] = 1'b1;
      end
    end
  end

  assign m_axi_bready_o = bready_q;
  assign abort_o = abort_q;
  assign error_seen_o = error_seen_q;
  assign dma_error_o = dma_error_q;

  // ASSERTIONS
  `LRP_ASSERT(AwStable, m_axi_awvalid_o && !m_axi_awready_i |=> m_axi_awvalid_o && $stable
                        (m_axi_awaddr_o) && $stable(m_axi_awlen_o), clk_i, rst_ni)
  `LRP_ASSERT(WStable, m_axi_wvalid_o && !m_axi_wready_i |=> m_axi_wvalid_o && $stable
                       (m_axi_wdata_o) && $stable(m_axi_wlast_o), clk_i, rst_ni)
  `LRP_ASSERT(ResponseExpected, m_axi_bvalid_i && bready_q |-> !track_empty, clk_i, rst_ni)
  `LRP_ASSERT(SkidBehindAddress, skid_valid_q |-> awvalid_q, clk_i, rst_ni)
  `LRP_ASSERT(NoIssueIntoFullSkid, act_issue |-> !skid_valid_q, clk_i, rst_ni)
  `LRP_ASSERT(AwNoPageCross,
              m_axi_awvalid_o |-> (32'(m_axi_awaddr_o[11:4]) + 32'(m_axi_awlen_o)) < 256, clk_i,
              rst_ni)
  `LRP_ASSERT(AwLenInRange, m_axi_awvalid_o |-> 32'(m_axi_awlen_o) < MaxBurst, clk_i, rst_ni)
  `LRP_ASSERT(DataNoOverflow, read_valid_q |-> 32'(data_count) < DataDepth, clk_i, rst_ni)

endmodule
