// Count conservation harness for the histogram update path at two banks and eight bins.
module lrp_hist_formal
  import lrp_pkg::*;
#(
    parameter int unsigned ChannelCount = 2,
    parameter int unsigned BinCount = 8,
    parameter int unsigned BankCount = 2,
    parameter int unsigned QueueDepth = 2,
    parameter int unsigned CountBits = 4
) (
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input hist_update_t [            NumLanes-1:0] updates_i,
    input buffer_t                                 watch_buffer_i,
    input logic         [$clog2(ChannelCount)-1:0] watch_channel_i,
    input logic         [    $clog2(BinCount)-1:0] watch_bin_i,
    input hist_update_t [                     1:0] other_i
);
  `include "lrp_assert.svh"

  localparam int unsigned ChannelBits = $clog2(ChannelCount);
  localparam int unsigned BinBits = $clog2(BinCount);
  localparam int unsigned BankBits = $clog2(BankCount);
  localparam int unsigned AddrBits = ChannelBits + BinBits - BankBits;
  localparam int unsigned Depth = 1 << AddrBits;
  localparam int unsigned LaneIncrementBits = $clog2(NumLanes + 1);
  localparam int unsigned IncrementBits = $clog2(2 * NumLanes + 1);
  localparam int unsigned PushCountBits = $clog2(NumLanes + 1);
  localparam int unsigned TotalBits = 8;  // holds every event of one word within the proof depth
  localparam int unsigned SettleCycles = 4;

  // UPDATE PATH
  logic [NumLanes-1:0] lane_valid;
  buffer_t [NumLanes-1:0] lane_buffer;
  logic [NumLanes-1:0][BankBits-1:0] lane_bank;
  logic [NumLanes-1:0][AddrBits-1:0] lane_addr;
  logic [NumLanes-1:0][LaneIncrementBits-1:0] lane_increment;

  lrp_hist_combine #(
      .ChannelCount(ChannelCount),
      .BinCount    (BinCount),
      .BankCount   (BankCount)
  ) u_combine (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .updates_i  (updates_i),
      .accepting_i({NumBuffers{1'b1}}),
      .valid_o    (lane_valid),
      .buffer_o   (lane_buffer),
      .bank_o     (lane_bank),
      .addr_o     (lane_addr),
      .increment_o(lane_increment)
  );

  logic [BankCount-1:0] head_valid;
  buffer_t [BankCount-1:0] head_buffer;
  logic [BankCount-1:0][AddrBits-1:0] head_addr;
  logic [BankCount-1:0][LaneIncrementBits-1:0] head_increment;
  logic [BankCount-1:0][NumBuffers-1:0][PushCountBits-1:0] push_count;
  logic [NumBuffers-1:0][2:0] dropped;

  lrp_hist_xbar #(
      .BankCount (BankCount),
      .AddrBits  (AddrBits),
      .QueueDepth(QueueDepth)
  ) u_xbar (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .lane_valid_i    (lane_valid),
      .lane_buffer_i   (lane_buffer),
      .lane_bank_i     (lane_bank),
      .lane_addr_i     (lane_addr),
      .lane_increment_i(lane_increment),
      .head_valid_o    (head_valid),
      .head_buffer_o   (head_buffer),
      .head_addr_o     (head_addr),
      .head_increment_o(head_increment),
      .head_ready_i    ({BankCount{1'b1}}),
      .push_count_o    (push_count),
      .dropped_o       (dropped)
  );

  // BANKS AND RAM MODEL
  // The RAM model keeps the wrapper's contract (registered read, old word on a collision) and
  // starts from zero, as the init sweep leaves it.
  logic [NumBuffers-1:0][BankCount-1:0][Depth-1:0][CountBits-1:0] memory_q;
  logic [BankCount-1:0][NumBuffers-1:0][CountBits-1:0] read_data_q;
  logic [BankCount-1:0][NumBuffers-1:0] bank_idle;
  logic [BankCount-1:0] bank_saturated;
  logic [BankCount-1:0][IncrementBits-1:0] bank_lost;
  logic [BankCount-1:0] read_valid;
  buffer_t [BankCount-1:0] read_buffer;
  logic [BankCount-1:0][AddrBits-1:0] read_addr;
  logic [BankCount-1:0] write_valid;
  buffer_t [BankCount-1:0] write_buffer;
  logic [BankCount-1:0][AddrBits-1:0] write_addr;
  logic [BankCount-1:0][CountBits-1:0] write_data;

  for (genvar bank = 0; bank < BankCount; bank++) begin : gen_bank
    buffer_t saturated_buffer;
    logic [ChannelBits-1:0] saturated_channel;

    lrp_hist_bank #(
        .AddrBits   (AddrBits),
        .ChannelBits(ChannelBits),
        .CountBits  (CountBits),
        .QueueDepth (QueueDepth)
    ) u_bank (
        .clk_i              (clk_i),
        .rst_ni             (rst_ni),
        .head_valid_i       (head_valid[bank]),
        .head_buffer_i      (head_buffer[bank]),
        .head_addr_i        (head_addr[bank]),
        .head_increment_i   (head_increment[bank]),
        .push_count_i       (push_count[bank]),
        .idle_o             (bank_idle[bank]),
        .read_valid_o       (read_valid[bank]),
        .read_buffer_o      (read_buffer[bank]),
        .read_addr_o        (read_addr[bank]),
        .read_data_i        (read_data_q[bank]),
        .write_valid_o      (write_valid[bank]),
        .write_buffer_o     (write_buffer[bank]),
        .write_addr_o       (write_addr[bank]),
        .write_data_o       (write_data[bank]),
        .saturated_o        (bank_saturated[bank]),
        .saturated_buffer_o (saturated_buffer),
        .saturated_channel_o(saturated_channel),
        .saturated_lost_o   (bank_lost[bank])
    );

  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      memory_q <= '0;
      read_data_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < BankCount; bank++) begin
        if (write_valid[bank]) begin
          memory_q[write_buffer[bank]][bank][write_addr[bank]] <= write_data[bank];
        end
        if (read_valid[bank]) begin
          read_data_q[bank][read_buffer[bank]] <=
              memory_q[read_buffer[bank]][bank][read_addr[bank]];
        end
      end
    end
  end

  // WATCHED WORD
  // The proof follows one word, chosen freely by the solver and held for the whole trace, so it
  // covers every word. Summed over the words, the per-word balance is the balance of the totals.
  logic watch_held;
  logic [TotalBits-1:0] accepted_q;
  logic [TotalBits-1:0] lost_q;
  logic [TotalBits-1:0] dropped_q;
  logic [TotalBits-1:0] accepted_now;
  logic [TotalBits-1:0] dropped_now;
  logic [TotalBits-1:0] lost_now;
  logic [TotalBits-1:0] pending;
  logic [TotalBits-1:0] word;
  logic [BankBits-1:0] watch_bank;
  logic [AddrBits-1:0] watch_addr;
  logic [BankCount-1:0] write_match;
  logic [BankCount-1:0] write_match_q;
  logic [SettleCycles-1:0] recent_input_q;
  logic input_now;

  // Bank and address of the watched word, from the hash rule for two banks.
  assign watch_bank = watch_bin_i[0] ^ watch_channel_i[0];
  assign watch_addr = {watch_channel_i, watch_bin_i[BinBits-1:BankBits]};
  assign word = TotalBits'(memory_q[watch_buffer_i][watch_bank][watch_addr]);

  function automatic logic is_watched(buffer_t buffer, logic [BankBits-1:0] bank,
                                      logic [AddrBits-1:0] addr);
    return buffer == watch_buffer_i && bank == watch_bank && addr == watch_addr;
  endfunction

  always_comb begin
    accepted_now = '0;
    input_now = 1'b0;
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      input_now = input_now | updates_i[lane].valid;
      if (updates_i[lane].valid && updates_i[lane].buffer == watch_buffer_i
          && updates_i[lane].channel[ChannelBits-1:0] == watch_channel_i
          && updates_i[lane].bin[BinBits-1:0] == watch_bin_i) begin
        accepted_now = accepted_now + TotalBits'(1);
      end
    end

    pending = '0;
    dropped_now = '0;
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      if (lane_valid[lane] && is_watched(lane_buffer[lane], lane_bank[lane], lane_addr[lane])) begin
        pending = pending + TotalBits'(lane_increment[lane]);
        if (!u_xbar.lane_accepted[lane]) begin
          dropped_now = dropped_now + TotalBits'(lane_increment[lane]);
        end
      end
    end

    lost_now = '0;
    for (int unsigned bank = 0; bank < BankCount; bank++) begin
      write_match[bank] = write_valid[bank] &&
          is_watched(write_buffer[bank], BankBits'(bank), write_addr[bank]);
      if (bank_saturated[bank] && write_match_q[bank]) begin
        lost_now = lost_now + TotalBits'(bank_lost[bank]);
        pending  = pending + TotalBits'(bank_lost[bank]);
      end
    end
  end

  // EVENTS IN FLIGHT
  // Every event of the word that is not yet in the word, the loss or the drops sits in exactly
  // one place: a combined lane, a queue entry, a bank stage, the write stage (its sum above the
  // word it replaces) or a saturation report.
  logic [BankCount-1:0][TotalBits-1:0] bank_pending;

  for (genvar bank = 0; bank < BankCount; bank++) begin : gen_pending
    localparam int unsigned QueuePointerBits = $clog2(QueueDepth);
    localparam int unsigned EntryBits = $bits(buffer_t) + AddrBits + LaneIncrementBits;
    logic [QueueDepth-1:0][EntryBits-1:0] entries;
    assign entries = u_xbar.gen_queue[bank].u_queue.entries_q;

    always_comb begin
      bank_pending[bank] = '0;
      for (int unsigned slot = 0; slot < QueueDepth; slot++) begin
        if (QueuePointerBits'(QueuePointerBits'(slot)
            - u_xbar.gen_queue[bank].u_queue.read_pointer_q)
            < u_xbar.gen_queue[bank].u_queue.count_q
            && is_watched(
                buffer_t'(entries[slot][EntryBits-1]),
                BankBits'(bank),
                entries[slot][LaneIncrementBits+:AddrBits]
            )) begin
          bank_pending[bank] = bank_pending[bank]
              + TotalBits'(entries[slot][LaneIncrementBits-1:0]);
        end
      end
      if (gen_bank[bank].u_bank.pick_valid_q && is_watched(
              gen_bank[bank].u_bank.pick_q.buffer,
              BankBits'(bank),
              gen_bank[bank].u_bank.pick_q.addr
          )) begin
        bank_pending[bank] = bank_pending[bank]
            + TotalBits'(gen_bank[bank].u_bank.pick_q.increment);
      end
      if (gen_bank[bank].u_bank.issue_valid_q && is_watched(
              gen_bank[bank].u_bank.issue_q.buffer,
              BankBits'(bank),
              gen_bank[bank].u_bank.issue_q.addr
          )) begin
        bank_pending[bank] = bank_pending[bank]
            + TotalBits'(gen_bank[bank].u_bank.issue_q.increment);
      end
      if (gen_bank[bank].u_bank.read_valid_q && is_watched(
              gen_bank[bank].u_bank.read_q.buffer,
              BankBits'(bank),
              gen_bank[bank].u_bank.read_q.addr
          )) begin
        bank_pending[bank] = bank_pending[bank]
            + TotalBits'(gen_bank[bank].u_bank.read_q.increment);
      end
      if (write_match[bank]) begin
        bank_pending[bank] = bank_pending[bank] + TotalBits'(gen_bank[bank].u_bank.write_q.total)
            - word;
      end
    end
  end

  logic [TotalBits-1:0] in_flight;
  always_comb begin
    in_flight = pending;
    for (int unsigned bank = 0; bank < BankCount; bank++) begin
      in_flight = in_flight + bank_pending[bank];
    end
  end

  // DROP REPORT
  // Every lane the crossbar refuses is reported, with its increment, on the next cycle.
  logic [NumBuffers-1:0][2:0] refused_d;
  logic [NumBuffers-1:0][2:0] refused_q;
  always_comb begin
    for (int unsigned buffer = 0; buffer < NumBuffers; buffer++) begin
      refused_d[buffer] = '0;
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        if (lane_valid[lane] && !u_xbar.lane_accepted[lane] && lane_buffer[lane] == buffer) begin
          refused_d[buffer] = refused_d[buffer] + 3'(lane_increment[lane]);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q <= '0;
      lost_q <= '0;
      dropped_q <= '0;
      recent_input_q <= '0;
      write_match_q <= '0;
      refused_q <= '0;
    end else begin
      accepted_q <= accepted_q + accepted_now;
      lost_q <= lost_q + lost_now;
      dropped_q <= dropped_q + dropped_now;
      recent_input_q <= {recent_input_q[SettleCycles-2:0], input_now};
      write_match_q <= write_match;
      refused_q <= refused_d;
    end
  end

  // CONSERVATION
  // Once no input has arrived for a few cycles and every bank reports both buffers idle, every
  // accepted event of the word is in the word, in its saturation loss or in its drops.
  logic quiet;
  logic conserved;
  logic balanced;
  always_comb begin
    quiet = (recent_input_q == '0) && !input_now;
    for (int unsigned bank = 0; bank < BankCount; bank++) begin
      quiet = quiet && (bank_idle[bank] == {NumBuffers{1'b1}});
    end
    conserved = accepted_q == word + lost_q + dropped_q;
    balanced  = accepted_q == word + lost_q + dropped_q + in_flight;
  end

`ifdef FORMAL
  logic started_q = 1'b0;
  buffer_t watch_buffer_q;
  logic [ChannelBits-1:0] watch_channel_q;
  logic [BinBits-1:0] watch_bin_q;
  hist_update_t [1:0] other_q;
  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    watch_buffer_q <= watch_buffer_i;
    watch_channel_q <= watch_channel_i;
    watch_bin_q <= watch_bin_i;
    other_q <= other_i;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
      assume (watch_buffer_i == watch_buffer_q && watch_channel_i == watch_channel_q
              && watch_bin_i == watch_bin_q);
`ifdef WORD_SET
      assume (other_i == other_q);
`endif
    end
`ifdef WORD_SET
    // Every lane carries the watched word or one of two other words held for the whole trace.
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      if (updates_i[lane].valid) begin
        assume ((updates_i[lane].buffer == watch_buffer_i
                 && updates_i[lane].channel[ChannelBits-1:0] == watch_channel_i
                 && updates_i[lane].bin[BinBits-1:0] == watch_bin_i)
                || (updates_i[lane].buffer == other_i[0].buffer
                    && updates_i[lane].channel[ChannelBits-1:0]
                       == other_i[0].channel[ChannelBits-1:0]
                    && updates_i[lane].bin[BinBits-1:0] == other_i[0].bin[BinBits-1:0])
                || (updates_i[lane].buffer == other_i[1].buffer
                    && updates_i[lane].channel[ChannelBits-1:0]
                       == other_i[1].channel[ChannelBits-1:0]
                    && updates_i[lane].bin[BinBits-1:0] == other_i[1].bin[BinBits-1:0]));
      end
    end
`endif
    if (started_q && rst_ni) begin
`ifndef HEADLINE_ONLY
      assert (balanced);
`endif
      assert (dropped == refused_q);
    end
    if (started_q && rst_ni && quiet) begin
      assert (conserved);
    end
  end

`ifndef HEADLINE_ONLY
  // LEMMAS
  // Invariants of the queues and bank stages that make the balance inductive.
  for (genvar bank = 0; bank < BankCount; bank++) begin : gen_lemmas
    localparam int unsigned QueuePointerBits = $clog2(QueueDepth);
    localparam int unsigned EntryBits = $bits(buffer_t) + AddrBits + LaneIncrementBits;
    logic [QueueDepth-1:0][EntryBits-1:0] entries;
    logic [QueueDepth-1:0] slot_valid;
    assign entries = u_xbar.gen_queue[bank].u_queue.entries_q;

    always_comb begin
      for (int unsigned slot = 0; slot < QueueDepth; slot++) begin
        slot_valid[slot] = QueuePointerBits'(QueuePointerBits'(slot)
            - u_xbar.gen_queue[bank].u_queue.read_pointer_q)
            < u_xbar.gen_queue[bank].u_queue.count_q;
      end
    end

    // Entries of each buffer between the push and the write, as the drain count sees them.
    logic [NumBuffers-1:0][7:0] entry_count;
    always_comb begin
      for (int unsigned buffer = 0; buffer < NumBuffers; buffer++) begin
        entry_count[buffer] = '0;
        for (int unsigned slot = 0; slot < QueueDepth; slot++) begin
          if (slot_valid[slot] && entries[slot][EntryBits-1] == buffer) begin
            entry_count[buffer] = entry_count[buffer] + 8'd1;
          end
        end
        if (gen_bank[bank].u_bank.pick_valid_q
            && gen_bank[bank].u_bank.pick_q.buffer == buffer) begin
          entry_count[buffer] = entry_count[buffer] + 8'd1;
        end
        if (gen_bank[bank].u_bank.issue_valid_q
            && gen_bank[bank].u_bank.issue_q.buffer == buffer) begin
          entry_count[buffer] = entry_count[buffer] + 8'd1;
        end
        if (gen_bank[bank].u_bank.read_valid_q
            && gen_bank[bank].u_bank.read_q.buffer == buffer) begin
          entry_count[buffer] = entry_count[buffer] + 8'd1;
        end
        if (write_valid[bank] && write_buffer[bank] == buffer) begin
          entry_count[buffer] = entry_count[buffer] + 8'd1;
        end
      end
    end

    always_comb begin
      if (started_q && rst_ni) begin
        for (int unsigned buffer = 0; buffer < NumBuffers; buffer++) begin
          assert (8'(gen_bank[bank].u_bank.in_flight_q[buffer]) == entry_count[buffer]);
          if (bank_idle[bank][buffer] && !lanes_previous_q) begin
            assert (entry_count[buffer] == '0);
          end
          if (bank_saturated[bank] && gen_bank[bank].u_bank.saturated_buffer_q == buffer) begin
            assert (!bank_idle[bank][buffer]);
          end
        end
        assert (u_xbar.gen_queue[bank].u_queue.count_q <= QueueDepth);
        assert (QueuePointerBits'(u_xbar.gen_queue[bank].u_queue.write_pointer_q
                - u_xbar.gen_queue[bank].u_queue.read_pointer_q)
                == QueuePointerBits'(u_xbar.gen_queue[bank].u_queue.count_q));
        for (int unsigned slot = 0; slot < QueueDepth; slot++) begin
          if (slot_valid[slot]) begin
            assert (entries[slot][LaneIncrementBits-1:0] != '0);
            assert (entries[slot][LaneIncrementBits-1:0] <= NumLanes);
          end
        end
        if (gen_bank[bank].u_bank.pick_valid_q) begin
          assert (gen_bank[bank].u_bank.pick_q.increment != '0);
          assert (gen_bank[bank].u_bank.pick_q.increment <= NumLanes);
        end
        assert (!gen_bank[bank].u_bank.pick_q.forward);
        if (gen_bank[bank].u_bank.issue_valid_q) begin
          assert (gen_bank[bank].u_bank.issue_q.increment != '0);
          assert (gen_bank[bank].u_bank.issue_q.increment <= NumLanes);
          assert (gen_bank[bank].u_bank.issue_q.forward == (write_valid[bank]
                  && write_buffer[bank] == gen_bank[bank].u_bank.issue_q.buffer
                  && write_addr[bank] == gen_bank[bank].u_bank.issue_q.addr));
        end
        if (gen_bank[bank].u_bank.read_valid_q) begin
          assert (gen_bank[bank].u_bank.read_q.increment != '0);
          assert (gen_bank[bank].u_bank.read_q.increment <= 2 * NumLanes);
          if (gen_bank[bank].u_bank.read_q.forward) begin
            assert (gen_bank[bank].u_bank.written_q == memory_q[
                    gen_bank[bank].u_bank.read_q.buffer][bank][
                    gen_bank[bank].u_bank.read_q.addr]);
          end else begin
            assert (read_data_q[bank][gen_bank[bank].u_bank.read_q.buffer] == memory_q[
                    gen_bank[bank].u_bank.read_q.buffer][bank][
                    gen_bank[bank].u_bank.read_q.addr]);
          end
        end
        if (gen_bank[bank].u_bank.issue_valid_q && gen_bank[bank].u_bank.read_valid_q) begin
          assert (gen_bank[bank].u_bank.issue_q.buffer != gen_bank[bank].u_bank.read_q.buffer
                  || gen_bank[bank].u_bank.issue_q.addr != gen_bank[bank].u_bank.read_q.addr);
        end
        if (gen_bank[bank].u_bank.read_valid_q && write_valid[bank]) begin
          assert (gen_bank[bank].u_bank.read_q.buffer != write_buffer[bank]
                  || gen_bank[bank].u_bank.read_q.addr != write_addr[bank]);
        end
        if (write_valid[bank]) begin
          assert (gen_bank[bank].u_bank.write_q.total
                  > (CountBits + 1)'(memory_q[write_buffer[bank]][bank][write_addr[bank]]));
        end
      end
    end
  end

  logic lanes_previous_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lanes_previous_q <= 1'b0;
    end else begin
      lanes_previous_q <= lane_valid != '0;
    end
  end

  always_comb begin
    if (started_q && rst_ni) begin
      if (!recent_input_q[0]) begin
        assert (lane_valid == '0);
      end
      if (!recent_input_q[1]) begin
        assert (!lanes_previous_q);
      end
    end
  end

`endif

  // Reachability of the cases the proof is about.
  always_comb begin
    if (started_q && rst_ni) begin
      cover (quiet && lost_q != '0);
      cover (quiet && dropped_q != '0);
      cover (quiet && accepted_q > TotalBits'(12));
    end
  end
`endif

  `LRP_ASSERT(ConservedWhenQuiet, quiet |-> conserved, clk_i, rst_ni)
  `LRP_ASSERT(BalancedEveryCycle, balanced, clk_i, rst_ni)
  `LRP_ASSERT(DropsReported, dropped == refused_q, clk_i, rst_ni)

endmodule
