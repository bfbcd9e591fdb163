// Burst and beat harness for the two DMA burst formers and the AXI master, with error responses.
module lrp_out_dma_formal
  import lrp_pkg::*;
#(
    parameter int unsigned MaxBurst = 4,
    parameter int unsigned BeatDepth = 8,
    parameter int unsigned QueueDepth = 2,
    parameter int unsigned MaxOutstanding = 2,
    parameter int unsigned DataWidth = 16
) (
    input logic                                       clk_i,
    input logic                                       rst_ni,
    input logic    [           1:0]                   in_valid_i,
    input logic    [           1:0][AxiAddrWidth-5:0] in_line_i,
    input buffer_t [           1:0]                   in_buffer_i,
    input logic    [           1:0]                   in_pass_end_i,
    input logic    [NumBuffers-1:0]                   clear_i,
    input logic                                       awready_i,
    input logic                                       wready_i,
    input logic                                       bvalid_i,
    input logic    [           1:0]                   bresp_i
);
  `include "lrp_assert.svh"

  localparam int unsigned NumStreams = 2;
  localparam int unsigned LineWidth = AxiAddrWidth - 4;
  localparam int unsigned LenWidth = $clog2(MaxBurst);
  localparam int unsigned SeqBits = 7;
  localparam int unsigned SeqWindow = 64;  // beats between two W beats of a stream, at most
  localparam int unsigned TallyBits = 6;
  localparam int unsigned LengthSlots = MaxOutstanding + 2;
  localparam int unsigned LevelBits = $clog2(LengthSlots + 1);
  localparam int unsigned StrbWidth = DataWidth / 8;
  localparam int unsigned TrackDepth = MaxOutstanding + 2;
  localparam int unsigned TrackBits = $clog2(TrackDepth + 1);
  localparam int unsigned BurstCountBits = 5;
  localparam int unsigned BeatCountBits = 12;  // beats of a pass, compared as a difference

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
  logic [NumStreams-1:0] closed;
  buffer_t [NumStreams-1:0] closed_buffer;
  logic [NumStreams-1:0][NumBuffers-1:0] pass_done;
  logic [NumStreams-1:0][SeqBits-1:0] written_q;

  // AXI
  logic awvalid;
  logic [AxiAddrWidth-1:0] awaddr;
  logic [AxiLenWidth-1:0] awlen;
  logic wvalid;
  logic [DataWidth-1:0] wdata;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [StrbWidth-1:0] wstrb;  // every strobe is set here
  logic [2:0] awsize;  // fixed by the unit
  logic [1:0] awburst;  // fixed by the unit
  logic [NumBuffers-1:0] error_seen;  // the register unit's copy of the error state
  dma_error_t dma_error;  // the register unit's copy of the error state
  /* verilator lint_on UNUSEDSIGNAL */
  logic wlast;
  logic bvalid;
  logic bready;

  // Each beat carries its stream, its buffer and its sequence number, so order, loss and
  // duplication show on the write data channel.
  for (genvar s = 0; s < NumStreams; s++) begin : gen_stream
    assign in_data[s] = DataWidth'({1'(s), in_buffer_i[s], written_q[s]});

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
      .clear_i        (clear_i),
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
      .m_axi_bresp_i  (bresp_i)
  );

  // HANDSHAKES
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic b_error;
  logic [NumStreams-1:0] in_fire;
  logic [NumStreams-1:0] write;
  logic [NumStreams-1:0] issue;
  logic w_stream;
  buffer_t w_buffer;
  logic [SeqBits-1:0] w_seq;

  assign aw_fire = awvalid && awready_i;
  assign w_fire = wvalid && wready_i;
  assign b_fire = bvalid && bready;
  assign b_error = b_fire && bresp_i[1];
  assign {w_stream, w_buffer, w_seq} = wdata[SeqBits+1:0];

  always_comb begin
    for (int s = 0; s < NumStreams; s++) begin
      in_fire[s] = in_valid_i[s] && in_ready[s];
      write[s]   = in_fire[s] && !abort[s][in_buffer_i[s]];
      issue[s]   = burst_pop[s] && !abort[s][burst_buffer[s]];
    end
  end

  // SLAVE
  // A response is offered only for a burst whose address and last beat have both arrived, which
  // is when its two lengths are paired below. Responses come back in address order.
  logic [TallyBits-1:0] unanswered_q;
  logic [LengthSlots-1:0][LenWidth:0] aw_lengths_q;
  logic [LengthSlots-1:0][LenWidth:0] w_lengths_q;
  logic [LevelBits-1:0] aw_level_q;
  logic [LevelBits-1:0] w_level_q;
  logic [LenWidth:0] w_beats_q;
  logic lengths_pair;
  logic lengths_match;

  assign bvalid = bvalid_i && (unanswered_q != '0);
  assign lengths_pair = (aw_level_q != '0) && (w_level_q != '0);
  assign lengths_match = aw_lengths_q[0] == w_lengths_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unanswered_q <= '0;
      aw_lengths_q <= '0;
      w_lengths_q  <= '0;
      aw_level_q   <= '0;
      w_level_q    <= '0;
      w_beats_q    <= '0;
    end else begin
      logic [LengthSlots-1:0][LenWidth:0] aw_next;
      logic [LengthSlots-1:0][LenWidth:0] w_next;
      logic [LevelBits-1:0] aw_level;
      logic [LevelBits-1:0] w_level;
      if (w_fire) begin
        w_beats_q <= wlast ? '0 : w_beats_q + 1'b1;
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

  // ISSUED BURSTS
  // Stream and buffer of every issued burst in issue order, which is address and response order.
  logic [TrackDepth-1:0][1:0] track_q;
  logic [TrackBits-1:0] track_count_q;
  logic [TallyBits-1:0] outstanding_q;
  logic track_stream;
  buffer_t track_buffer;

  assign {track_stream, track_buffer} = track_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_q       <= '0;
      track_count_q <= '0;
      outstanding_q <= '0;
    end else begin
      logic [TrackDepth-1:0][1:0] track_next;
      logic [TrackBits-1:0] track_count;
      track_next  = track_q;
      track_count = track_count_q;
      if (b_fire && track_count != '0) begin
        for (int i = 0; i < TrackDepth - 1; i++) begin
          track_next[i] = track_next[i+1];
        end
        track_count = track_count - 1'b1;
      end
      for (int s = 0; s < NumStreams; s++) begin
        if (issue[s] && track_count < TrackDepth) begin
          track_next[track_count] = {1'(s), burst_buffer[s]};
          track_count = track_count + 1'b1;
        end
      end
      track_q <= track_next;
      track_count_q <= track_count;
      outstanding_q <= outstanding_q + TallyBits'(aw_fire) - TallyBits'(b_fire);
    end
  end

  // DISCARDS
  // Each stream's beat buffer holds the beats written and not yet read or skipped, and a skip
  // covers exactly the beats of the burst that was discarded.
  localparam int unsigned DiscardDepth = MaxOutstanding + 2;
  localparam int unsigned DiscardCountBits = $clog2(DiscardDepth + 1);

  logic [NumStreams-1:0][BeatCountBits-1:0] buffered_q;
  logic [NumStreams-1:0][DiscardDepth-1:0][LenWidth:0] discard_q;
  logic [NumStreams-1:0][DiscardCountBits-1:0] discard_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffered_q      <= '0;
      discard_q       <= '0;
      discard_count_q <= '0;
    end else begin
      for (int s = 0; s < NumStreams; s++) begin
        logic [DiscardDepth-1:0][LenWidth:0] discard_next;
        logic [DiscardCountBits-1:0] discard_count;
        discard_next  = discard_q[s];
        discard_count = discard_count_q[s];
        buffered_q[s] <= buffered_q[s] + BeatCountBits'(write[s]) - BeatCountBits'(read[s])
            - (skip[s] ? BeatCountBits'(skip_count[s]) : '0);
        if (skip[s] && discard_count != '0) begin
          for (int i = 0; i < DiscardDepth - 1; i++) begin
            discard_next[i] = discard_next[i+1];
          end
          discard_count = discard_count - 1'b1;
        end
        if (burst_pop[s] && !issue[s] && discard_count < DiscardDepth) begin
          discard_next[discard_count] = (LenWidth + 1)'(burst_len[s]) + 1'b1;
          discard_count = discard_count + 1'b1;
        end
        discard_q[s] <= discard_next;
        discard_count_q[s] <= discard_count;
      end
    end
  end

  // PASSES
  // A pass of a stream on a buffer runs from the buffer's clear to its pass end. The buffer is
  // cleared once each stream's pass on it has ended and every burst of it is answered or
  // discarded, as the frame accounting of lrp_out_dma requires.
  logic [NumStreams-1:0][NumBuffers-1:0] started_q;
  logic [NumStreams-1:0][NumBuffers-1:0] ended_q;
  logic [NumStreams-1:0][NumBuffers-1:0] done_q;
  logic [NumStreams-1:0][NumBuffers-1:0][BurstCountBits-1:0] bursts_q;
  logic [NumStreams-1:0][NumBuffers-1:0] error_q;
  logic [NumStreams-1:0][NumBuffers-1:0] had_error_q;  // for the cover points
  logic [NumStreams-1:0][NumBuffers-1:0][BeatCountBits-1:0] beats_in_q;
  logic [NumStreams-1:0][NumBuffers-1:0][BeatCountBits-1:0] beats_out_q;
  logic [NumStreams-1:0] w_seen_q;
  logic [NumStreams-1:0][SeqBits-1:0] w_last_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q    <= '0;
      started_q    <= '0;
      ended_q      <= '0;
      done_q       <= '0;
      bursts_q     <= '0;
      error_q      <= '0;
      had_error_q  <= '0;
      beats_in_q   <= '0;
      beats_out_q  <= '0;
      w_seen_q     <= '0;
      w_last_seq_q <= '0;
    end else begin
      for (int s = 0; s < NumStreams; s++) begin
        if (write[s]) begin
          written_q[s] <= written_q[s] + 1'b1;
        end
        if (w_fire && w_stream == 1'(s)) begin
          w_seen_q[s] <= 1'b1;
          w_last_seq_q[s] <= w_seq;
        end
        for (int b = 0; b < NumBuffers; b++) begin
          if (clear_i[b]) begin
            started_q[s][b]   <= 1'b0;
            ended_q[s][b]     <= 1'b0;
            done_q[s][b]      <= 1'b0;
            error_q[s][b]     <= 1'b0;
            beats_in_q[s][b]  <= '0;
            beats_out_q[s][b] <= '0;
          end else begin
            if (in_fire[s] && in_buffer_i[s] == buffer_t'(b)) begin
              started_q[s][b]  <= 1'b1;
              ended_q[s][b]    <= ended_q[s][b] || in_pass_end_i[s];
              beats_in_q[s][b] <= beats_in_q[s][b] + 1'b1;
            end
            if (pass_done[s][b]) begin
              done_q[s][b] <= 1'b1;
            end
            if (b_error && track_stream == 1'(s) && track_buffer == buffer_t'(b)) begin
              error_q[s][b] <= 1'b1;
              had_error_q[s][b] <= 1'b1;
            end
            if (w_fire && w_stream == 1'(s) && w_buffer == buffer_t'(b)) begin
              beats_out_q[s][b] <= beats_out_q[s][b] + 1'b1;
            end
          end
          bursts_q[s][b] <= bursts_q[s][b]
              + BurstCountBits'(closed[s] && closed_buffer[s] == buffer_t'(b))
              - BurstCountBits'(responded[s][b]) - BurstCountBits'(discarded[s][b]);
        end
      end
    end
  end

  // INPUT PROTOCOL
  logic [1:0] held_q;
  logic [1:0][LineWidth-1:0] held_line_q;
  buffer_t [1:0] held_buffer_q;
  logic [1:0] held_pass_end_q;
  logic [1:0] input_holds;
  logic [1:0] input_in_pass;
  logic [NumBuffers-1:0] clear_ready;
  logic [NumBuffers-1:0] clear_legal;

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
      input_in_pass[s] = !in_valid_i[s] || (!ended_q[s][in_buffer_i[s]]
                                            && !clear_i[in_buffer_i[s]]);
    end
    for (int b = 0; b < NumBuffers; b++) begin
      clear_ready[b] = 1'b1;
      for (int s = 0; s < NumStreams; s++) begin
        clear_ready[b] = clear_ready[b] && (!started_q[s][b]
                                            || (done_q[s][b] && bursts_q[s][b] == '0));
      end
      clear_legal[b] = !clear_i[b] || clear_ready[b];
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
  logic within_outstanding;
  logic w_in_order;
  logic w_was_written;
  logic [NumStreams-1:0] issue_before_error;
  logic [NumStreams-1:0] drop_after_error;
  logic [NumStreams-1:0] buffer_in_range;
  logic [NumStreams-1:0] skip_matches;
  logic [NumStreams-1:0] discard_after_error;
  logic [NumStreams-1:0][NumBuffers-1:0] none_invented;
  logic [NumStreams-1:0][NumBuffers-1:0] pass_whole;

  assign burst_in_page = (32'(awaddr[11:4]) + 32'(awlen)) < 256;
  assign burst_short = 32'(awlen) < MaxBurst;
  assign slots_fit = (aw_level_q < LengthSlots) && (w_level_q < LengthSlots)
      && (track_count_q < TrackDepth);
  assign within_outstanding = 32'(outstanding_q) <= MaxOutstanding;

  // Sequence numbers wrap in long simulations, so order is checked on differences.
  assign w_in_order = !w_seen_q[w_stream]
      || (SeqBits'(w_seq - w_last_seq_q[w_stream]) != '0
          && 32'(SeqBits'(w_seq - w_last_seq_q[w_stream])) < SeqWindow);
  assign w_was_written = SeqBits'(written_q[w_stream] - w_seq) != '0
      && 32'(SeqBits'(written_q[w_stream] - w_seq)) <= SeqWindow;

  always_comb begin
    for (int s = 0; s < NumStreams; s++) begin
      issue_before_error[s] = !issue[s] || !error_q[s][burst_buffer[s]];
      drop_after_error[s] = !(in_fire[s] && !write[s]) || error_q[s][in_buffer_i[s]];
      buffer_in_range[s] = 32'(buffered_q[s]) <= BeatDepth && 32'(discard_count_q[s]) < DiscardDepth;
      skip_matches[s] = !skip[s] || (discard_count_q[s] != '0 && skip_count[s] == discard_q[s][0]);
      discard_after_error[s] = !(burst_pop[s] && !issue[s]) || error_q[s][burst_buffer[s]];
      for (int b = 0; b < NumBuffers; b++) begin
        none_invented[s][b] = BeatCountBits'(beats_in_q[s][b] - beats_out_q[s][b])
            < BeatCountBits'(1 << (BeatCountBits - 1));
        pass_whole[s][b] = !clear_i[b] || error_q[s][b] || beats_out_q[s][b] == beats_in_q[s][b];
      end
    end
  end

`ifdef FORMAL
  logic started_formal_q = 1'b0;
  always_ff @(posedge clk_i) begin
    started_formal_q <= 1'b1;
  end

  always_comb begin
    if (!started_formal_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
      assume (input_holds == '1);
      assume (input_in_pass == '1);
      assume (lines_near_page == '1);
      assume (clear_legal == '1);
    end
    if (started_formal_q && rst_ni) begin
      if (w_fire) begin
        assert (w_in_order);
        assert (w_was_written);
      end
      if (lengths_pair) begin
        assert (lengths_match);
      end
      if (awvalid) begin
        assert (burst_in_page);
        assert (burst_short);
      end
      assert (slots_fit);
      assert (within_outstanding);
      assert (issue_before_error == '1);
      assert (drop_after_error == '1);
      assert (buffer_in_range == '1);
      assert (skip_matches == '1);
      assert (discard_after_error == '1);
      assert (none_invented == '1);
      assert (pass_whole == '1);
    end
  end

  // Reachability of the cases the proof is about.
  always_comb begin
    if (started_formal_q && rst_ni) begin
      cover (w_fire && wlast && w_beats_q == LenWidth'(MaxBurst - 1));
      cover (b_error && unanswered_q >= TallyBits'(2));
      cover (clear_i[0] && error_q[0][0] && beats_in_q[0][0] > beats_out_q[0][0]);
      cover (write[0] && had_error_q[0][in_buffer_i[0]] && !error_q[0][in_buffer_i[0]]);
      cover (outstanding_q == TallyBits'(MaxOutstanding));
      cover (awvalid && !awready_i && issue != '0);
    end
  end
`endif

  `LRP_ASSUME(InputHolds, input_holds == '1, clk_i, rst_ni)
  `LRP_ASSUME(InputInPass, input_in_pass == '1, clk_i, rst_ni)
  `LRP_ASSUME(ClearLegal, clear_legal == '1, clk_i, rst_ni)
  `LRP_ASSERT(BeatsInOrder, w_fire |-> w_in_order, clk_i, rst_ni)
  `LRP_ASSERT(BeatWasWritten, w_fire |-> w_was_written, clk_i, rst_ni)
  `LRP_ASSERT(BurstLengthMatches, lengths_pair |-> lengths_match, clk_i, rst_ni)
  `LRP_ASSERT(BurstInPage, awvalid |-> burst_in_page, clk_i, rst_ni)
  `LRP_ASSERT(BurstShort, awvalid |-> burst_short, clk_i, rst_ni)
  `LRP_ASSERT(SlotsFit, slots_fit, clk_i, rst_ni)
  `LRP_ASSERT(WithinOutstanding, within_outstanding, clk_i, rst_ni)
  `LRP_ASSERT(NoIssueAfterError, issue_before_error == '1, clk_i, rst_ni)
  `LRP_ASSERT(DropOnlyAfterError, drop_after_error == '1, clk_i, rst_ni)
  `LRP_ASSERT(BufferInRange, buffer_in_range == '1, clk_i, rst_ni)
  `LRP_ASSERT(SkipMatchesDiscard, skip_matches == '1, clk_i, rst_ni)
  `LRP_ASSERT(DiscardOnlyAfterError, discard_after_error == '1, clk_i, rst_ni)
  `LRP_ASSERT(NoBeatInvented, none_invented == '1, clk_i, rst_ni)
  `LRP_ASSERT(PassWhole, pass_whole == '1, clk_i, rst_ni)

endmodule
