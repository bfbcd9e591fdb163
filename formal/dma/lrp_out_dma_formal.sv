// Beat conservation harness for the DMA burst formers and AXI issue at four-beat bursts.
module lrp_out_dma_formal
  import lrp_pkg::*;
#(
    parameter int unsigned MaxBurst = 4,
    parameter int unsigned BeatDepth = 8,
    parameter int unsigned QueueDepth = 2,
    parameter int unsigned MaxOutstanding = 2,
    parameter int unsigned DataWidth = 16
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic    [1:0]                   in_valid_i,
    input logic    [1:0][AxiAddrWidth-5:0] in_line_i,
    input buffer_t [1:0]                   in_buffer_i,
    input logic    [1:0]                   in_pass_end_i,
    input logic                            awready_i,
    input logic                            wready_i,
    input logic                            bvalid_i
);
  `include "lrp_assert.svh"

  localparam int unsigned NumStreams = 2;
  localparam int unsigned LineWidth = AxiAddrWidth - 4;
  localparam int unsigned LenWidth = $clog2(MaxBurst);
  localparam int unsigned SeqBits = 7;  // holds every beat of the proof depth
  localparam int unsigned TallyBits = 6;
  localparam int unsigned LengthSlots = 4;
  localparam int unsigned StrbWidth = DataWidth / 8;
  localparam int unsigned DataDepth = 4;  // write data queue of lrp_out_axi
  localparam int unsigned MaxInFlight = BeatDepth + DataDepth + 1;

  // BURST FORMERS
  logic [NumStreams-1:0] in_ready;
  logic [NumStreams-1:0][DataWidth-1:0] in_data;
  logic [NumStreams-1:0] burst_valid;
  logic [NumStreams-1:0][LineWidth-1:0] burst_line;
  logic [NumStreams-1:0][LenWidth-1:0] burst_len;
  buffer_t [NumStreams-1:0] burst_buffer;
  logic [NumStreams-1:0] burst_pop;
  logic [NumStreams-1:0] read;
  logic [NumStreams-1:0] skip;
  logic [NumStreams-1:0][LenWidth:0] skip_count;
  logic [NumStreams-1:0][DataWidth-1:0] read_data;
  logic [NumStreams-1:0][StrbWidth-1:0] read_strb;
  logic [NumStreams-1:0][NumBuffers-1:0] abort;
  logic [NumStreams-1:0][NumBuffers-1:0] responded;
  logic [NumStreams-1:0][NumBuffers-1:0] discarded;
  logic [NumBuffers-1:0] error_seen;
  dma_error_t dma_error;
  logic [NumStreams-1:0] closed;
  buffer_t [NumStreams-1:0] closed_buffer;
  logic [NumStreams-1:0][NumBuffers-1:0] pass_done;
  logic [NumStreams-1:0][SeqBits-1:0] written_q;
  logic [NumStreams-1:0][SeqBits-1:0] sent_q;

  // AXI
  logic awvalid;
  logic [AxiAddrWidth-1:0] awaddr;
  logic [AxiLenWidth-1:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic wvalid;
  logic [DataWidth-1:0] wdata;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [StrbWidth-1:0] wstrb;  // every strobe is set here
  /* verilator lint_on UNUSEDSIGNAL */
  logic wlast;
  logic bvalid;
  logic bready;

  // Each beat carries its stream and its sequence number, so order, loss and duplication show
  // on the write data channel.
  for (genvar s = 0; s < NumStreams; s++) begin : gen_stream
    assign in_data[s] = DataWidth'({1'(s), written_q[s]});

    lrp_out_burst #(
        .BeatDepth (BeatDepth),
        .QueueDepth(QueueDepth),
        .MaxBurst  (MaxBurst),
        .DataWidth (DataWidth)
    ) u_burst (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .in_valid_i     (in_valid_i[s]),
        .in_ready_o     (in_ready[s]),
        .in_line_i      (in_line_i[s]),
        .in_data_i      (in_data[s]),
        .in_strb_i      ('1),
        .in_buffer_i    (in_buffer_i[s]),
        .in_pass_end_i  (in_pass_end_i[s]),
        .abort_i        (abort[s]),
        .closed_o       (closed[s]),
        .closed_buffer_o(closed_buffer[s]),
        .pass_done_o    (pass_done[s]),
        .burst_valid_o  (burst_valid[s]),
        .burst_line_o   (burst_line[s]),
        .burst_len_o    (burst_len[s]),
        .burst_buffer_o (burst_buffer[s]),
        .burst_pop_i    (burst_pop[s]),
        .read_i         (read[s]),
        .skip_i         (skip[s]),
        .skip_count_i   (skip_count[s]),
        .read_data_o    (read_data[s]),
        .read_strb_o    (read_strb[s])
    );
  end

  lrp_out_axi #(
      .MaxOutstanding(MaxOutstanding),
      .MaxBurst      (MaxBurst),
      .DataWidth     (DataWidth)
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
      .clear_i        ('0),
      .abort_o        (abort),
      .responded_o    (responded),
      .discarded_o    (discarded),
      .error_seen_o   (error_seen),
      .dma_error_o    (dma_error),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(awready_i),
      .m_axi_awaddr_o (awaddr),
      .m_axi_awlen_o  (awlen),
      .m_axi_awsize_o (awsize),
      .m_axi_awburst_o(awburst),
      .m_axi_wvalid_o (wvalid),
      .m_axi_wready_i (wready_i),
      .m_axi_wdata_o  (wdata),
      .m_axi_wstrb_o  (wstrb),
      .m_axi_wlast_o  (wlast),
      .m_axi_bvalid_i (bvalid),
      .m_axi_bready_o (bready),
      .m_axi_bresp_i  (2'b00)
  );

  // WRITE MEMORY
  // A response is offered only for a burst whose address and last beat have both arrived, which
  // is when its two lengths are paired below.
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic [TallyBits-1:0] aw_count_q;  // saturating, for the cover points
  logic [TallyBits-1:0] unanswered_q;

  assign aw_fire = awvalid && awready_i;
  assign w_fire  = wvalid && wready_i;
  assign bvalid  = bvalid_i && (unanswered_q != '0);
  assign b_fire  = bvalid && bready;

  // BURST LENGTHS
  logic [LengthSlots-1:0][LenWidth:0] aw_lengths_q;
  logic [LengthSlots-1:0][LenWidth:0] w_lengths_q;
  logic [$clog2(LengthSlots+1)-1:0] aw_level_q;
  logic [$clog2(LengthSlots+1)-1:0] w_level_q;
  logic [LenWidth:0] w_beats_q;
  logic lengths_pair;
  logic lengths_match;
  logic data_in_order;
  logic [NumStreams-1:0] write;
  logic w_stream;

  assign lengths_pair = (aw_level_q != '0) && (w_level_q != '0);
  assign lengths_match = aw_lengths_q[0] == w_lengths_q[0];
  assign w_stream = wdata[SeqBits];
  assign data_in_order = wdata[SeqBits-1:0] == sent_q[w_stream];

  always_comb begin
    for (int s = 0; s < NumStreams; s++) begin
      write[s] = in_valid_i[s] && in_ready[s] && !abort[s][in_buffer_i[s]];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q    <= '0;
      sent_q       <= '0;
      aw_count_q   <= '0;
      unanswered_q <= '0;
      aw_lengths_q <= '0;
      w_lengths_q  <= '0;
      aw_level_q   <= '0;
      w_level_q    <= '0;
      w_beats_q    <= '0;
    end else begin
      logic [LengthSlots-1:0][LenWidth:0] aw_next;
      logic [LengthSlots-1:0][LenWidth:0] w_next;
      logic [$clog2(LengthSlots+1)-1:0] aw_level;
      logic [$clog2(LengthSlots+1)-1:0] w_level;
      for (int s = 0; s < NumStreams; s++) begin
        if (write[s]) begin
          written_q[s] <= written_q[s] + 1'b1;
        end
      end
      if (w_fire) begin
        sent_q[w_stream] <= sent_q[w_stream] + 1'b1;
        w_beats_q <= wlast ? '0 : w_beats_q + 1'b1;
      end
      if (aw_fire && aw_count_q != '1) begin
        aw_count_q <= aw_count_q + 1'b1;
      end
      unanswered_q <= unanswered_q + TallyBits'(lengths_pair) - TallyBits'(b_fire);

      aw_next  = aw_lengths_q;
      w_next   = w_lengths_q;
      aw_level = aw_level_q;
      w_level  = w_level_q;
      if (lengths_pair) begin
        for (int i = 0; i < LengthSlots - 1; i++) begin
          aw_next[i] = aw_next[i+1];
          w_next[i]  = w_next[i+1];
        end
        aw_level = aw_level - 1'b1;
        w_level  = w_level - 1'b1;
      end
      if (aw_fire && aw_level < LengthSlots) begin
        aw_next[aw_level] = (LenWidth + 1)'(awlen) + 1'b1;
        aw_level = aw_level + 1'b1;
      end
      if (w_fire && wlast && w_level < LengthSlots) begin
        w_next[w_level] = w_beats_q + 1'b1;
        w_level = w_level + 1'b1;
      end
      aw_lengths_q <= aw_next;
      w_lengths_q  <= w_next;
      aw_level_q   <= aw_level;
      w_level_q    <= w_level;
    end
  end

  // INPUT PROTOCOL
  logic [1:0] held_q;
  logic [1:0][LineWidth-1:0] held_line_q;
  buffer_t [1:0] held_buffer_q;
  logic [1:0] held_pass_end_q;
  logic [1:0] input_holds;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= in_valid_i & ~in_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    held_line_q     <= in_line_i;
    held_buffer_q   <= in_buffer_i;
    held_pass_end_q <= in_pass_end_i;
  end

  always_comb begin
    for (int s = 0; s < NumStreams; s++) begin
      input_holds[s] = !held_q[s] || (in_valid_i[s] && in_line_i[s] == held_line_q[s] &&
                                       in_buffer_i[s] == held_buffer_q[s] &&
                                       in_pass_end_i[s] == held_pass_end_q[s]);
    end
  end

  // Lines stay within eight lines either side of a 4 KB boundary, which keeps the state space
  // small and still lets bursts run into the boundary.
  logic [1:0] lines_near_page;
  always_comb begin
    for (int s = 0; s < NumStreams; s++) begin
      lines_near_page[s] = (in_line_i[s] >= LineWidth'(248)) && (in_line_i[s] < LineWidth'(264));
    end
  end

  // PROPERTIES
  logic burst_in_page;
  logic burst_short;
  logic slots_fit;
  logic [NumStreams-1:0][SeqBits-1:0] in_flight;
  logic none_invented;

  assign burst_in_page = (32'(awaddr[11:4]) + 32'(awlen)) < 256;
  assign burst_short = 32'(awlen) < MaxBurst;
  assign slots_fit = (aw_level_q < LengthSlots) && (w_level_q < LengthSlots);

  // Sequence numbers wrap in long simulations, so the check is on the difference
  always_comb begin
    none_invented = 1'b1;
    for (int s = 0; s < NumStreams; s++) begin
      in_flight[s]  = written_q[s] - sent_q[s];
      none_invented = none_invented && (32'(in_flight[s]) <= MaxInFlight);
    end
  end

`ifdef FORMAL
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
    if (started_q) begin
      assume (input_holds == 2'b11);
      assume (lines_near_page == 2'b11);
    end
    if (started_q && rst_ni) begin
      if (w_fire) begin
        assert (data_in_order);
      end
      if (lengths_pair) begin
        assert (lengths_match);
      end
      if (awvalid) begin
        assert (burst_in_page);
        assert (burst_short);
      end
      assert (slots_fit);
      assert (none_invented);
    end
  end

  // Reachability of the cases the proof is about.
  always_comb begin
    if (started_q && rst_ni) begin
      cover (w_fire && wlast && w_beats_q == LenWidth'(MaxBurst - 1));
      cover (sent_q[0] >= SeqBits'(3) && sent_q[1] >= SeqBits'(2));
      cover (aw_count_q == TallyBits'(3));
    end
  end
`endif

  `LRP_ASSUME(InputHolds, input_holds == 2'b11, clk_i, rst_ni)
  `LRP_ASSERT(BeatsInOrder, w_fire |-> data_in_order, clk_i, rst_ni)
  `LRP_ASSERT(BurstLengthMatches, lengths_pair |-> lengths_match, clk_i, rst_ni)
  `LRP_ASSERT(BurstInPage, awvalid |-> burst_in_page, clk_i, rst_ni)
  `LRP_ASSERT(BurstShort, awvalid |-> burst_short, clk_i, rst_ni)
  `LRP_ASSERT(LengthSlotsFit, slots_fit, clk_i, rst_ni)
  `LRP_ASSERT(NoBeatInvented, none_invented, clk_i, rst_ni)

endmodule
