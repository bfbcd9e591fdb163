// Count conservation harness around a small lrp_hist, from the update ports to the readout.
module lrp_hist_formal
  import lrp_pkg::*;
#(
    parameter int unsigned ChannelCount = 2,
    parameter int unsigned BinCount = 8,
    parameter int unsigned BankCount = 4,
    parameter int unsigned QueueDepth = 2,
    parameter int unsigned SkidDepth = 2,
    localparam int unsigned ChannelBits = $clog2(ChannelCount),
    localparam int unsigned BinBits = $clog2(BinCount)
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           boundary_i,
    input buffer_t                        boundary_buffer_i,
    input hist_update_t [   NumLanes-1:0] updates_i,
    input logic                           close_valid_i,
    input frame_close_t                   close_i,
    input frame_done_t                    frame_done_i,
    input logic                           readout_ready_i,
    input logic                           dump_ready_i,
    input buffer_t                        watch_buffer_i,
    input logic         [ChannelBits-1:0] watch_channel_i,
    input logic         [    BinBits-1:0] watch_bin_i
);
  `include "lrp_assert.svh"

  localparam int unsigned BankBits = $clog2(BankCount);
  localparam int unsigned AddrBits = ChannelBits + BinBits - BankBits;
  localparam int unsigned Depth = 1 << AddrBits;
  localparam int unsigned LaneBits = $clog2(BinsPerGroup);
  localparam int unsigned GroupBits = BinBits - LaneBits;
  localparam int unsigned BankRotate = (BankBits > LaneBits) ? LaneBits : 0;
  localparam int unsigned LaneIncrementBits = $clog2(NumLanes + 1);
  localparam int unsigned SkidPointerBits = $clog2(SkidDepth);
  localparam int unsigned QueuePointerBits = $clog2(QueueDepth);
  localparam int unsigned EntryBits = $bits(buffer_t) + AddrBits + LaneIncrementBits;
  localparam int unsigned TallyBits = 18;  // above one word and one merged increment
  localparam int unsigned AgeBits = 3;
  localparam int unsigned CloseDelay = 3;  // close pipeline of lrp_hist_ctrl
  localparam int unsigned LostBitsOf = CountWidth + 3;

  // UNIT
  buffer_state_e [NumBuffers-1:0] state;
  logic init_done;
  hist_counts_t [NumBuffers-1:0] counts;
  logic readout_valid;
  logic dump_valid;
  readout_beat_t beat;

  lrp_hist #(
      .ChannelCount(ChannelCount),
      .BinCount    (BinCount),
      .BankCount   (BankCount),
      .QueueDepth  (QueueDepth),
      .SkidDepth   (SkidDepth)
  ) u_hist (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .boundary_i       (boundary_i),
      .boundary_buffer_i(boundary_buffer_i),
      .updates_i        (updates_i),
      .close_valid_i    (close_valid_i),
      .close_i          (close_i),
      .frame_done_i     (frame_done_i),
      .buffer_state_o   (state),
      .init_done_o      (init_done),
      .frame_shots_o    (),
      .counts_o         (counts),
      .readout_valid_o  (readout_valid),
      .readout_ready_i  (readout_ready_i),
      .dump_valid_o     (dump_valid),
      .dump_ready_i     (dump_ready_i),
      .readout_o        (beat)
  );

  // WATCHED WORD
  // The proof follows one word, chosen freely and held for the whole trace, so it covers every
  // word. Its bank follows the hash rule of the package.
  logic [ BankBits-1:0] watch_bank;
  logic [ AddrBits-1:0] watch_addr;
  logic [GroupBits-1:0] watch_group;
  logic [ LaneBits-1:0] watch_lane;

  always_comb begin
    logic [BankBits-1:0] mixed;
    logic [BankBits+ChannelBits-1:0] channel_wide;
    channel_wide = {{BankBits{1'b0}}, watch_channel_i};
    for (int unsigned i = 0; i < BankBits; i++) begin
      mixed[i] = watch_bin_i[i] ^ channel_wide[i];
    end
    for (int unsigned i = 0; i < BankBits; i++) begin
      watch_bank[(i+BankRotate)%BankBits] = mixed[i];
    end
  end

  assign watch_addr = {watch_channel_i, watch_bin_i[BinBits-1:BankBits]};
  assign {watch_group, watch_lane} = watch_bin_i;

  function automatic logic is_watched(buffer_t buffer, logic [BankBits-1:0] bank,
                                      logic [AddrBits-1:0] addr);
    return buffer == watch_buffer_i && bank == watch_bank && addr == watch_addr;
  endfunction

  // PORT EVENTS
  logic [TallyBits-1:0] events_now;
  logic readout_fire;
  logic dump_fire;
  logic beat_done;
  logic beat_watched;
  logic [TallyBits-1:0] beat_count;

  assign readout_fire = readout_valid && readout_ready_i;
  assign dump_fire = dump_valid && dump_ready_i;
  assign beat_watched = beat.buffer == watch_buffer_i
      && beat.channel == channel_t'(watch_channel_i) && beat.group == group_t'(watch_group);
  assign beat_count = TallyBits'(beat.counts[watch_lane]);

  always_comb begin
    events_now = '0;
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      if (updates_i[lane].valid && updates_i[lane].buffer == watch_buffer_i
          && updates_i[lane].channel == channel_t'(watch_channel_i)
          && updates_i[lane].bin == bin_t'(watch_bin_i)) begin
        events_now = events_now + TallyBits'(1);
      end
    end
  end

  // DROPS AND LOSSES
  // Drops and saturation losses are counted per buffer on counts_o. The harness splits them by
  // word from the refused lanes and the bank reports, and checks that the split adds up.
  logic [NumBuffers-1:0][2:0] refused_d;
  logic [NumBuffers-1:0][2:0] refused_q;
  logic [NumBuffers-1:0][LostBitsOf-1:0] reported_d;
  logic [NumBuffers-1:0][LostBitsOf-1:0] reported_q;
  logic [TallyBits-1:0] dropped_now;
  logic [TallyBits-1:0] lost_now;
  logic [BankCount-1:0] write_match;
  logic [BankCount-1:0] write_match_q;
  logic [BankCount-1:0] bank_saturated;
  buffer_t [BankCount-1:0] bank_saturated_buffer;
  logic [BankCount-1:0][$clog2(2*NumLanes+1)-1:0] bank_lost;
  logic [BankCount-1:0] bank_write_valid;
  buffer_t [BankCount-1:0] bank_write_buffer;
  logic [BankCount-1:0][AddrBits-1:0] bank_write_addr;

  for (genvar bank = 0; bank < BankCount; bank++) begin : gen_bank_view
    assign bank_saturated[bank] = u_hist.gen_bank[bank].u_bank.saturated_q;
    assign bank_saturated_buffer[bank] = u_hist.gen_bank[bank].u_bank.saturated_buffer_q;
    assign bank_lost[bank] = u_hist.gen_bank[bank].u_bank.saturated_lost_q;
    assign bank_write_valid[bank] = u_hist.gen_bank[bank].u_bank.write_valid_q;
    assign bank_write_buffer[bank] = u_hist.gen_bank[bank].u_bank.write_q.buffer;
    assign bank_write_addr[bank] = u_hist.gen_bank[bank].u_bank.write_q.addr;
  end

  always_comb begin
    dropped_now = '0;
    for (int unsigned buffer = 0; buffer < NumBuffers; buffer++) begin
      refused_d[buffer]  = '0;
      reported_d[buffer] = '0;
    end
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      if (u_hist.lane_valid[lane] && !u_hist.u_xbar.lane_accepted[lane]) begin
        refused_d[u_hist.lane_buffer[lane]] = refused_d[u_hist.lane_buffer[lane]]
            + 3'(u_hist.lane_increment[lane]);
        if (is_watched(
                u_hist.lane_buffer[lane], u_hist.lane_bank[lane], u_hist.lane_addr[lane]
            )) begin
          dropped_now = dropped_now + TallyBits'(u_hist.lane_increment[lane]);
        end
      end
    end
    lost_now = '0;
    for (int unsigned bank = 0; bank < BankCount; bank++) begin
      write_match[bank] = bank_write_valid[bank] &&
          is_watched(bank_write_buffer[bank], BankBits'(bank), bank_write_addr[bank]);
      if (bank_saturated[bank]) begin
        reported_d[bank_saturated_buffer[bank]] = reported_d[bank_saturated_buffer[bank]]
            + LostBitsOf'(bank_lost[bank]);
        if (write_match_q[bank]) begin
          lost_now = lost_now + TallyBits'(bank_lost[bank]);
        end
      end
    end
  end

  // TALLIES
  // The watched word's tallies restart at its buffer's boundary. A beat counts once both
  // consumers took it.
  logic [TallyBits-1:0] sent_q;
  logic [TallyBits-1:0] dropped_q;
  logic [TallyBits-1:0] lost_q;
  logic [TallyBits-1:0] read_q;
  logic [NumBuffers-1:0] closed_q;
  logic [NumBuffers-1:0][AgeBits-1:0] age_q;
  logic [NumBuffers-1:0] read_done_q;
  logic word_read_q;
  buffer_t next_boundary_q;
  logic readout_took_q;
  logic dump_took_q;
  logic [NumBuffers-1:0] frames_read_q;  // for the cover points
  logic watch_boundary;

  assign beat_done = (readout_took_q || readout_fire) && (dump_took_q || dump_fire);
  assign watch_boundary = boundary_i && boundary_buffer_i == watch_buffer_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q          <= '0;
      dropped_q       <= '0;
      lost_q          <= '0;
      read_q          <= '0;
      word_read_q     <= 1'b0;
      closed_q        <= '0;
      age_q           <= '0;
      read_done_q     <= '0;
      next_boundary_q <= '0;
      readout_took_q  <= 1'b0;
      dump_took_q     <= 1'b0;
      frames_read_q   <= '0;
      refused_q       <= '0;
      reported_q      <= '0;
      write_match_q   <= '0;
    end else begin
      if (watch_boundary) begin
        sent_q      <= '0;
        dropped_q   <= '0;
        lost_q      <= '0;
        read_q      <= '0;
        word_read_q <= 1'b0;
      end else begin
        sent_q    <= sent_q + events_now;
        dropped_q <= dropped_q + dropped_now;
        lost_q    <= lost_q + lost_now;
        if (beat_done && beat_watched) begin
          read_q      <= read_q + beat_count;
          word_read_q <= 1'b1;
        end
      end
      for (int unsigned buffer = 0; buffer < NumBuffers; buffer++) begin
        if (boundary_i && boundary_buffer_i == buffer_t'(buffer)) begin
          closed_q[buffer]    <= 1'b0;
          age_q[buffer]       <= '0;
          read_done_q[buffer] <= 1'b0;
        end else begin
          if (beat_done && beat.buffer == buffer_t'(buffer) && beat.last_in_frame) begin
            read_done_q[buffer]   <= 1'b1;
            frames_read_q[buffer] <= 1'b1;
          end
          if (close_valid_i && close_i.buffer == buffer_t'(buffer)) begin
            closed_q[buffer] <= 1'b1;
            age_q[buffer]    <= AgeBits'(1);
          end else if (closed_q[buffer] && age_q[buffer] != '1) begin
            age_q[buffer] <= age_q[buffer] + AgeBits'(1);
          end
        end
      end
      if (boundary_i) begin
        next_boundary_q <= next_boundary_q + buffer_t'(1);
      end
      readout_took_q <= !beat_done && (readout_took_q || readout_fire);
      dump_took_q    <= !beat_done && (dump_took_q || dump_fire);
      refused_q      <= refused_d;
      reported_q     <= reported_d;
      write_match_q  <= write_match;
    end
  end

  // CONTRACT
  // The sequencer and the ingress keep these rules, and the unit's own assertions check them.
  logic updates_legal;
  logic boundary_legal;
  logic close_legal;
  logic frame_done_legal;

  always_comb begin
    updates_legal = 1'b1;
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      if (updates_i[lane].valid) begin
        updates_legal = updates_legal && state[updates_i[lane].buffer] == BufferAccumulating
            && !closed_q[updates_i[lane].buffer]
            && !(close_valid_i && close_i.buffer == updates_i[lane].buffer)
            && 32'(updates_i[lane].channel) < ChannelCount && 32'(updates_i[lane].bin) < BinCount;
      end
    end
    boundary_legal = !boundary_i || (init_done && state[boundary_buffer_i] == BufferFree
                                     && boundary_buffer_i == next_boundary_q);
    close_legal = !close_valid_i || (state[close_i.buffer] == BufferAccumulating
                                     && !closed_q[close_i.buffer]);
    frame_done_legal = !frame_done_i.valid || (init_done
                                               && state[frame_done_i.buffer] == BufferProcessing
                                               && read_done_q[frame_done_i.buffer]);
  end

  // HEADLINE
  // When both consumers have taken the watched word's beat, every event of the word is in the
  // beat, in its drops or in its saturation loss. The drop and loss counts on counts_o are the
  // sums of their per-word parts.
  logic word_balanced;
  logic drops_reported;
  logic losses_reported;

  assign word_balanced = !(beat_done && beat_watched)
      || sent_q == dropped_q + (lost_q + (beat_count + read_q));

  always_comb begin
    drops_reported  = 1'b1;
    losses_reported = 1'b1;
    for (int unsigned buffer = 0; buffer < NumBuffers; buffer++) begin
      drops_reported  = drops_reported && counts[buffer].dropped == refused_q[buffer];
      losses_reported = losses_reported && counts[buffer].saturation_lost == reported_q[buffer];
    end
  end

  `LRP_ASSUME(UpdatesLegal, updates_legal, clk_i, rst_ni)
  `LRP_ASSUME(BoundaryLegal, boundary_legal, clk_i, rst_ni)
  `LRP_ASSUME(CloseLegal, close_legal, clk_i, rst_ni)
  `LRP_ASSUME(FrameDoneLegal, frame_done_legal, clk_i, rst_ni)
  `LRP_ASSUME(WatchHeld, $stable({watch_buffer_i, watch_channel_i, watch_bin_i}), clk_i, rst_ni)
  `LRP_ASSERT(WordBalanced, word_balanced, clk_i, rst_ni)
  `LRP_ASSERT(DropsReported, drops_reported, clk_i, rst_ni)
  `LRP_ASSERT(LossesReported, losses_reported, clk_i, rst_ni)

  // EVENTS IN FLIGHT
  // Every event of the watched word not yet read out, dropped or lost sits in one place: a
  // combined lane, a queue entry, a bank stage, the write stage (its sum above the word it
  // replaces), a saturation report, the RAM word, the RAM read of the readout or a beat in the
  // skid buffer.
  logic [NumBuffers-1:0][BankCount-1:0][Depth-1:0][CountWidth-1:0] memory;
  logic [NumBuffers-1:0][BankCount-1:0][CountWidth-1:0] ram_read_data;

  for (genvar buffer = 0; buffer < NumBuffers; buffer++) begin : gen_memory_buffer
    for (genvar bank = 0; bank < BankCount; bank++) begin : gen_memory_bank
      for (genvar addr = 0; addr < Depth; addr++) begin : gen_memory_word
        assign memory[buffer][bank][addr] =
            u_hist.gen_bank[bank].gen_ram[buffer].u_ram.memory_q[addr];
      end
      assign ram_read_data[buffer][bank] = u_hist.ram_read_data[buffer][bank];
    end
  end

  logic [CountWidth-1:0] word;
  logic [BankCount-1:0][TallyBits-1:0] queue_pending;
  logic [BankCount-1:0][TallyBits-1:0] stage_pending;
  logic [BankCount-1:0][TallyBits-1:0] write_pending;
  logic [BankCount-1:0][TallyBits-1:0] summed_now;
  logic [BankCount-1:0][TallyBits-1:0] popped_now;
  logic [BankCount-1:0][NumBuffers-1:0][7:0] entry_count;
  logic [BankCount-1:0][QueueDepth-1:0] slot_valid;
  logic [BankCount-1:0][QueueDepth-1:0][EntryBits-1:0] entries;
  logic [BankCount-1:0][CountWidth-1:0] write_word;
  logic [BankCount-1:0][NumBuffers-1:0][7:0] bank_in_flight;
  logic [BankCount-1:0][NumBuffers-1:0] bank_idle;
  logic [BankCount-1:0][7:0] queue_count;
  logic [BankCount-1:0][QueuePointerBits-1:0] queue_write_pointer;
  logic [BankCount-1:0][QueuePointerBits-1:0] queue_read_pointer;

  assign word = memory[watch_buffer_i][watch_bank][watch_addr];

  for (genvar bank = 0; bank < BankCount; bank++) begin : gen_pending
    assign entries[bank] = u_hist.u_xbar.gen_queue[bank].u_queue.entries_q;
    assign bank_idle[bank] = u_hist.gen_bank[bank].u_bank.idle_q;
    assign queue_count[bank] = 8'(u_hist.u_xbar.gen_queue[bank].u_queue.count_q);
    assign queue_write_pointer[bank] = u_hist.u_xbar.gen_queue[bank].u_queue.write_pointer_q;
    assign queue_read_pointer[bank] = u_hist.u_xbar.gen_queue[bank].u_queue.read_pointer_q;
    assign write_word[bank] = memory[bank_write_buffer[bank]][bank][bank_write_addr[bank]];
    for (genvar buffer = 0; buffer < NumBuffers; buffer++) begin : gen_in_flight
      assign bank_in_flight[bank][buffer] = 8'(u_hist.gen_bank[bank].u_bank.in_flight_q[buffer]);
    end

    always_comb begin
      for (int unsigned slot = 0; slot < QueueDepth; slot++) begin
        slot_valid[bank][slot] = 8'(QueuePointerBits'(QueuePointerBits'(slot)
            - queue_read_pointer[bank])) < queue_count[bank];
      end
      queue_pending[bank] = '0;
      stage_pending[bank] = '0;
      popped_now[bank] = '0;
      if (u_hist.head_valid[bank] && is_watched(
              u_hist.head_buffer[bank], BankBits'(bank), u_hist.head_addr[bank]
          )) begin
        popped_now[bank] = TallyBits'(u_hist.head_increment[bank]);
      end
      for (int unsigned slot = 0; slot < QueueDepth; slot++) begin
        if (slot_valid[bank][slot] && is_watched(
                buffer_t'(entries[bank][slot][EntryBits-1]),
                BankBits'(bank),
                entries[bank][slot][LaneIncrementBits+:AddrBits]
            )) begin
          queue_pending[bank] = queue_pending[bank]
              + TallyBits'(entries[bank][slot][LaneIncrementBits-1:0]);
        end
      end
      if (u_hist.gen_bank[bank].u_bank.pick_valid_q && is_watched(
              u_hist.gen_bank[bank].u_bank.pick_q.buffer,
              BankBits'(bank),
              u_hist.gen_bank[bank].u_bank.pick_q.addr
          )) begin
        stage_pending[bank] = stage_pending[bank]
            + TallyBits'(u_hist.gen_bank[bank].u_bank.pick_q.increment);
      end
      if (u_hist.gen_bank[bank].u_bank.issue_valid_q && is_watched(
              u_hist.gen_bank[bank].u_bank.issue_q.buffer,
              BankBits'(bank),
              u_hist.gen_bank[bank].u_bank.issue_q.addr
          )) begin
        stage_pending[bank] = stage_pending[bank]
            + TallyBits'(u_hist.gen_bank[bank].u_bank.issue_q.increment);
      end
      if (u_hist.gen_bank[bank].u_bank.read_valid_q && is_watched(
              u_hist.gen_bank[bank].u_bank.read_q.buffer,
              BankBits'(bank),
              u_hist.gen_bank[bank].u_bank.read_q.addr
          )) begin
        stage_pending[bank] = stage_pending[bank]
            + TallyBits'(u_hist.gen_bank[bank].u_bank.read_q.increment);
      end
      write_pending[bank] = '0;
      summed_now[bank] = '0;
      if (u_hist.gen_bank[bank].u_bank.read_valid_q && is_watched(
              u_hist.gen_bank[bank].u_bank.read_q.buffer,
              BankBits'(bank),
              u_hist.gen_bank[bank].u_bank.read_q.addr
          )) begin
        summed_now[bank] = TallyBits'(u_hist.gen_bank[bank].u_bank.read_q.increment);
      end
      if (write_match[bank]) begin
        write_pending[bank] = TallyBits'(u_hist.gen_bank[bank].u_bank.write_q.total)
            - TallyBits'(word);
      end
      if (bank_saturated[bank] && write_match_q[bank]) begin
        write_pending[bank] = write_pending[bank] + TallyBits'(bank_lost[bank]);
      end

      for (int unsigned buffer = 0; buffer < NumBuffers; buffer++) begin
        entry_count[bank][buffer] = '0;
        for (int unsigned slot = 0; slot < QueueDepth; slot++) begin
          if (slot_valid[bank][slot] && entries[bank][slot][EntryBits-1] == buffer) begin
            entry_count[bank][buffer] = entry_count[bank][buffer] + 8'd1;
          end
        end
        if (u_hist.gen_bank[bank].u_bank.pick_valid_q
            && u_hist.gen_bank[bank].u_bank.pick_q.buffer == buffer) begin
          entry_count[bank][buffer] = entry_count[bank][buffer] + 8'd1;
        end
        if (u_hist.gen_bank[bank].u_bank.issue_valid_q
            && u_hist.gen_bank[bank].u_bank.issue_q.buffer == buffer) begin
          entry_count[bank][buffer] = entry_count[bank][buffer] + 8'd1;
        end
        if (u_hist.gen_bank[bank].u_bank.read_valid_q
            && u_hist.gen_bank[bank].u_bank.read_q.buffer == buffer) begin
          entry_count[bank][buffer] = entry_count[bank][buffer] + 8'd1;
        end
        if (bank_write_valid[bank] && bank_write_buffer[bank] == buffer) begin
          entry_count[bank][buffer] = entry_count[bank][buffer] + 8'd1;
        end
      end
    end
  end

  // Readout side: the RAM read of a fetch and the beats in the skid buffer.
  logic [SkidDepth-1:0] skid_slot_valid;
  logic [TallyBits-1:0] readout_pending;
  logic [NumBuffers-1:0] skid_holds;
  logic [NumBuffers-1:0] skid_holds_last;
  logic [NumBuffers-1:0] fetch_holds;
  logic skid_holds_word;
  logic [1:0] skid_word_count;
  logic fetch_holds_word;

  always_comb begin
    for (int unsigned slot = 0; slot < SkidDepth; slot++) begin
      skid_slot_valid[slot] = 32'(SkidPointerBits'(SkidPointerBits'(slot)
          - u_hist.u_readout.skid_read_q)) < 32'(u_hist.u_readout.skid_count_q);
    end
    readout_pending = '0;
    fetch_holds_word = u_hist.u_readout.fetch_valid_q
        && u_hist.u_readout.fetch_buffer_q == watch_buffer_i
        && u_hist.u_readout.fetch_channel_q == watch_channel_i
        && u_hist.u_readout.fetch_group_q == watch_group;
    if (fetch_holds_word) begin
      readout_pending = TallyBits'(ram_read_data[watch_buffer_i][watch_bank]);
    end
    skid_holds_word = 1'b0;
    skid_word_count = '0;
    for (int unsigned slot = 0; slot < SkidDepth; slot++) begin
      if (skid_slot_valid[slot] && u_hist.u_readout.skid_q[slot].buffer == watch_buffer_i
          && u_hist.u_readout.skid_q[slot].channel == channel_t'(watch_channel_i)
          && u_hist.u_readout.skid_q[slot].group == group_t'(watch_group)) begin
        skid_holds_word = 1'b1;
        skid_word_count = skid_word_count + 2'd1;
        readout_pending = readout_pending
            + TallyBits'(u_hist.u_readout.skid_q[slot].counts[watch_lane]);
      end
    end
    for (int unsigned buffer = 0; buffer < NumBuffers; buffer++) begin
      skid_holds[buffer] = 1'b0;
      skid_holds_last[buffer] = 1'b0;
      fetch_holds[buffer] = u_hist.u_readout.fetch_valid_q
          && u_hist.u_readout.fetch_buffer_q == buffer;
      for (int unsigned slot = 0; slot < SkidDepth; slot++) begin
        if (skid_slot_valid[slot] && u_hist.u_readout.skid_q[slot].buffer == buffer) begin
          skid_holds[buffer] = 1'b1;
          skid_holds_last[buffer] = skid_holds_last[buffer]
              | u_hist.u_readout.skid_q[slot].last_in_frame;
        end
      end
    end
  end

  // Each stretch of the path keeps its own balance between the events that entered it, the
  // events that left it and the events inside it, so every check stays local.
  logic [TallyBits-1:0] lane_pending;
  logic [TallyBits-1:0] queue_total;
  logic [TallyBits-1:0] stage_total;
  logic [TallyBits-1:0] write_total;
  logic [TallyBits-1:0] summed_total;
  logic [TallyBits-1:0] summed_q;
  logic [TallyBits-1:0] popped_total;
  logic [TallyBits-1:0] cleared_now;
  logic [TallyBits-1:0] lanes_out_q;
  logic [TallyBits-1:0] popped_q;
  logic [TallyBits-1:0] cleared_q;
  logic [4:0] balanced;

  always_comb begin
    lane_pending = '0;
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      if (u_hist.lane_valid[lane] && is_watched(
              u_hist.lane_buffer[lane], u_hist.lane_bank[lane], u_hist.lane_addr[lane]
          )) begin
        lane_pending = lane_pending + TallyBits'(u_hist.lane_increment[lane]);
      end
    end
    queue_total  = '0;
    stage_total  = '0;
    write_total  = '0;
    summed_total = '0;
    popped_total = '0;
    for (int unsigned bank = 0; bank < BankCount; bank++) begin
      queue_total  = queue_total + queue_pending[bank];
      stage_total  = stage_total + stage_pending[bank];
      write_total  = write_total + write_pending[bank];
      summed_total = summed_total + summed_now[bank];
      popped_total = popped_total + popped_now[bank];
    end
    cleared_now = '0;
    if (u_hist.u_readout.issue && u_hist.u_readout.buffer_q == watch_buffer_i
        && u_hist.u_readout.position_q == {watch_channel_i, watch_group}) begin
      cleared_now = TallyBits'(word);
    end
    balanced[0] = sent_q == lanes_out_q + lane_pending;
    balanced[1] = lanes_out_q == dropped_q + popped_q + queue_total;
    balanced[2] = popped_q == summed_q + stage_total;
    balanced[3] = summed_q == TallyBits'(word) + write_total + lost_q + cleared_q;
    balanced[4] = cleared_q == readout_pending + read_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lanes_out_q <= '0;
      popped_q    <= '0;
      summed_q    <= '0;
      cleared_q   <= '0;
    end else if (watch_boundary) begin
      lanes_out_q <= '0;
      popped_q    <= '0;
      summed_q    <= '0;
      cleared_q   <= '0;
    end else begin
      lanes_out_q <= lanes_out_q + lane_pending;
      popped_q    <= popped_q + popped_total;
      summed_q    <= summed_q + summed_total;
      cleared_q   <= cleared_q + cleared_now;
    end
  end

`ifdef FORMAL
  logic started_q = 1'b0;
  buffer_t watch_buffer_q;
  logic [ChannelBits-1:0] watch_channel_q;
  logic [BinBits-1:0] watch_bin_q;

  always_ff @(posedge clk_i) begin
    started_q       <= 1'b1;
    watch_buffer_q  <= watch_buffer_i;
    watch_channel_q <= watch_channel_i;
    watch_bin_q     <= watch_bin_i;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
      assume (watch_buffer_i == watch_buffer_q && watch_channel_i == watch_channel_q
              && watch_bin_i == watch_bin_q);
      assume (updates_legal);
      assume (boundary_legal);
      assume (close_legal);
      assume (frame_done_legal);
    end
    if (started_q && rst_ni) begin
      assert (word_balanced);
      assert (drops_reported);
      assert (losses_reported);
    end
  end

  // LEMMAS
  // Invariants of the queues, bank stages, buffer states and readout that make the balance
  // inductive.
  logic [NumBuffers-1:0] has_entries;
  logic [NumBuffers-1:0] has_lanes;
  logic [NumBuffers-1:0] has_reports;
  logic [NumBuffers-1:0] reading;
  logic [NumBuffers-1:0] memory_clear;
  logic [NumBuffers-1:0][Depth-1:0] word_clear;
  logic [Depth-1:0] swept_clear;

  always_comb begin
    swept_clear = '1;
    for (int unsigned buffer = 0; buffer < NumBuffers; buffer++) begin
      has_entries[buffer] = 1'b0;
      has_lanes[buffer] = 1'b0;
      has_reports[buffer] = counts[buffer].dropped != '0 || counts[buffer].saturation_lost != '0;
      reading[buffer] = u_hist.u_readout.active_q && u_hist.u_readout.buffer_q == buffer;
      for (int unsigned bank = 0; bank < BankCount; bank++) begin
        has_entries[buffer] = has_entries[buffer] || entry_count[bank][buffer] != '0;
        has_reports[buffer] = has_reports[buffer]
            || (bank_saturated[bank] && bank_saturated_buffer[bank] == buffer);
      end
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        has_lanes[buffer] = has_lanes[buffer]
            || (u_hist.lane_valid[lane] && u_hist.lane_buffer[lane] == buffer);
      end
      memory_clear[buffer] = 1'b1;
      for (int unsigned addr = 0; addr < Depth; addr++) begin
        word_clear[buffer][addr] = 1'b1;
        for (int unsigned bank = 0; bank < BankCount; bank++) begin
          word_clear[buffer][addr] = word_clear[buffer][addr] && memory[buffer][bank][addr] == '0;
        end
        memory_clear[buffer] = memory_clear[buffer] && word_clear[buffer][addr];
        if (addr < 32'(u_hist.init_addr)) begin
          swept_clear[addr] = swept_clear[addr] && word_clear[buffer][addr];
        end
      end
    end
  end

  always_comb begin
    if (started_q && rst_ni) begin
      if (init_done) begin
        assert (balanced == '1);
      end

      // Init sweep
      if (!init_done) begin
        assert (swept_clear == '1);
        assert (state[0] == BufferProcessing && state[1] == BufferProcessing);
        assert (sent_q == '0 && read_q == '0 && dropped_q == '0 && lost_q == '0);
        assert (lanes_out_q == '0 && popped_q == '0 && summed_q == '0 && cleared_q == '0);
        assert (closed_q == '0 && read_done_q == '0 && next_boundary_q == '0);
        assert (!u_hist.u_readout.active_q && !u_hist.u_readout.fetch_valid_q);
        assert (u_hist.u_readout.skid_count_q == '0 && u_hist.u_readout.reserved_q == '0);
        assert (u_hist.u_ctrl.process_next_q == '0);
        assert (u_hist.u_ctrl.close_valid_q == '0);
        assert (!readout_took_q && !dump_took_q);
      end

      // Watched word
      for (int unsigned bank = 0; bank < BankCount; bank++) begin
        if (bank_saturated[bank] && write_match_q[bank]) begin
          assert (bank_saturated_buffer[bank] == watch_buffer_i);
        end
      end
      if (word_read_q) begin
        assert (!fetch_holds_word && !skid_holds_word && word == '0);
      end
      if (state[watch_buffer_i] == BufferAccumulating
          || state[watch_buffer_i] == BufferDraining) begin
        assert (!word_read_q && read_q == '0);
      end
      if (fetch_holds_word || skid_holds_word) begin
        assert (!word_read_q && word == '0);
      end
      if (fetch_holds_word) begin
        assert (!skid_holds_word);
        assert (u_hist.u_readout.fetch_bank_q[watch_lane] == watch_bank);
      end
      assert (skid_word_count <= 1);
      if (reading[watch_buffer_i]
          && u_hist.u_readout.position_q <= {watch_channel_i, watch_group}) begin
        assert (!word_read_q && !fetch_holds_word && !skid_holds_word);
      end
      if (!word_read_q) begin
        assert (read_q == '0);
      end

      for (int unsigned buffer = 0; buffer < NumBuffers; buffer++) begin
        if (!init_done) begin
          assert (!has_entries[buffer] && !has_lanes[buffer] && !has_reports[buffer]);
        end

        // Frame phases
        if (has_lanes[buffer]) begin
          assert (state[buffer] == BufferAccumulating && !closed_q[buffer]);
        end
        if (has_entries[buffer] || has_reports[buffer]) begin
          assert (state[buffer] == BufferAccumulating || state[buffer] == BufferDraining);
        end
        if (closed_q[buffer]) begin
          assert (age_q[buffer] != '0);
        end
        for (int unsigned stage = 0; stage < CloseDelay; stage++) begin
          assert ((u_hist.u_ctrl.close_valid_q[stage]
                   && u_hist.u_ctrl.close_q[stage].buffer == buffer)
                  == (state[buffer] == BufferAccumulating && closed_q[buffer]
                      && age_q[buffer] == AgeBits'(stage + 1)));
        end
        if (state[buffer] == BufferAccumulating && closed_q[buffer]) begin
          assert (age_q[buffer] <= AgeBits'(CloseDelay));
        end
        if (state[buffer] == BufferDraining) begin
          assert (closed_q[buffer] && age_q[buffer] > AgeBits'(CloseDelay));
        end
        if (state[buffer] == BufferDraining && u_hist.drained_q[buffer]) begin
          assert (!has_entries[buffer] && !has_reports[buffer]);
        end
        if (counts[buffer].saturation_lost != '0) begin
          assert (!u_hist.drained_q[buffer]);
        end
        if (init_done && (state[buffer] == BufferFree || state[buffer] == BufferAccumulating)) begin
          assert (!reading[buffer] && !fetch_holds[buffer] && !skid_holds[buffer]);
        end
        if (state[buffer] == BufferAccumulating || state[buffer] == BufferDraining) begin
          assert (!read_done_q[buffer]);
        end
        if (init_done && state[buffer] == BufferFree) begin
          assert (memory_clear[buffer]);
        end
        if (init_done && state[buffer] == BufferProcessing && !reading[buffer]) begin
          assert (memory_clear[buffer]);
        end
        if (reading[buffer]) begin
          assert (state[buffer] == BufferProcessing && !read_done_q[buffer]);
          for (int unsigned addr = 0; addr < Depth; addr++) begin
            if (addr < 32'(u_hist.u_readout.position_q)) begin
              assert (word_clear[buffer][addr]);
            end
          end
        end
        if (fetch_holds[buffer] || skid_holds[buffer]) begin
          assert (state[buffer] == BufferProcessing && !read_done_q[buffer]);
        end
        if (read_done_q[buffer]) begin
          assert (state[buffer] == BufferProcessing || state[buffer] == BufferFree);
          assert (!reading[buffer] && !fetch_holds[buffer] && !skid_holds[buffer]);
        end
        if (skid_holds_last[buffer] || (fetch_holds[buffer] && u_hist.u_readout.fetch_last_q)) begin
          assert (!reading[buffer]);
        end
        if (skid_holds_last[buffer]) begin
          assert (!fetch_holds[buffer]);
        end
        for (int unsigned older = 0; older < SkidDepth; older++) begin
          for (int unsigned younger = 0; younger < SkidDepth; younger++) begin
            if (skid_slot_valid[older] && skid_slot_valid[younger]
                && SkidPointerBits'(older - u_hist.u_readout.skid_read_q)
                < SkidPointerBits'(younger - u_hist.u_readout.skid_read_q)
                && u_hist.u_readout.skid_q[older].buffer == buffer
                && u_hist.u_readout.skid_q[younger].buffer == buffer) begin
              assert (!u_hist.u_readout.skid_q[older].last_in_frame);
            end
          end
        end
      end

      // Drain flags
      for (int unsigned bank = 0; bank < BankCount; bank++) begin
        for (int unsigned buffer = 0; buffer < NumBuffers; buffer++) begin
          assert (bank_in_flight[bank][buffer] == entry_count[bank][buffer]);
          if (closed_q[buffer] && age_q[buffer] >= AgeBits'(2) && bank_idle[bank][buffer]) begin
            assert (entry_count[bank][buffer] == '0);
          end
          if (closed_q[buffer] && age_q[buffer] >= AgeBits'(3) && u_hist.drained_q[buffer]) begin
            assert (bank_idle[bank][buffer]);
          end
          if (bank_saturated[bank] && bank_saturated_buffer[bank] == buffer) begin
            assert (!bank_idle[bank][buffer]);
          end
        end
      end

      // Readout pipeline
      assert (u_hist.u_readout.skid_count_q <= SkidDepth);
      assert (u_hist.u_readout.reserved_q <= SkidDepth);
      assert (SkidPointerBits'(u_hist.u_readout.skid_write_q - u_hist.u_readout.skid_read_q)
              == SkidPointerBits'(u_hist.u_readout.skid_count_q));
      assert (u_hist.u_readout.reserved_q
              == u_hist.u_readout.skid_count_q + 32'(u_hist.u_readout.fetch_valid_q));
      assert (readout_took_q == u_hist.u_readout.readout_taken_q);
      assert (dump_took_q == u_hist.u_readout.dump_taken_q);
      if (readout_took_q || dump_took_q) begin
        assert (u_hist.u_readout.skid_count_q != '0);
      end
      assert (!(readout_took_q && dump_took_q));
      if (u_hist.u_readout.active_q) begin
        assert (u_hist.u_readout.buffer_q != u_hist.u_ctrl.process_next_q);
      end
      if (u_hist.u_readout.fetch_valid_q) begin
        for (int unsigned lane = 0; lane < BinsPerGroup; lane++) begin
          for (int unsigned other = 0; other < lane; other++) begin
            assert (u_hist.u_readout.fetch_bank_q[lane] != u_hist.u_readout.fetch_bank_q[other]);
          end
        end
      end

      // Lanes and queues
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        if (u_hist.lane_valid[lane]) begin
          assert (u_hist.lane_increment[lane] != '0);
          assert (u_hist.lane_increment[lane] <= NumLanes);
        end
      end
      for (int unsigned bank = 0; bank < BankCount; bank++) begin
        assert (queue_count[bank] <= QueueDepth);
        assert (QueuePointerBits'(queue_write_pointer[bank] - queue_read_pointer[bank])
                == QueuePointerBits'(queue_count[bank]));
        for (int unsigned slot = 0; slot < QueueDepth; slot++) begin
          if (slot_valid[bank][slot]) begin
            assert (entries[bank][slot][LaneIncrementBits-1:0] != '0);
            assert (entries[bank][slot][LaneIncrementBits-1:0] <= NumLanes);
          end
        end
      end
    end
  end

  // Bank stages
  for (genvar bank = 0; bank < BankCount; bank++) begin : gen_lemmas
    always_comb begin
      if (started_q && rst_ni) begin
        if (u_hist.gen_bank[bank].u_bank.pick_valid_q) begin
          assert (u_hist.gen_bank[bank].u_bank.pick_q.increment != '0);
          assert (u_hist.gen_bank[bank].u_bank.pick_q.increment <= NumLanes);
        end
        assert (!u_hist.gen_bank[bank].u_bank.pick_q.forward);
        if (u_hist.gen_bank[bank].u_bank.issue_valid_q) begin
          assert (u_hist.gen_bank[bank].u_bank.issue_q.increment != '0);
          assert (u_hist.gen_bank[bank].u_bank.issue_q.increment <= NumLanes);
          assert (u_hist.gen_bank[bank].u_bank.issue_q.forward
                  == (bank_write_valid[bank]
                      && bank_write_buffer[bank] == u_hist.gen_bank[bank].u_bank.issue_q.buffer
                      && bank_write_addr[bank] == u_hist.gen_bank[bank].u_bank.issue_q.addr));
        end
        if (u_hist.gen_bank[bank].u_bank.read_valid_q) begin
          assert (u_hist.gen_bank[bank].u_bank.read_q.increment != '0);
          assert (u_hist.gen_bank[bank].u_bank.read_q.increment <= 2 * NumLanes);
          if (u_hist.gen_bank[bank].u_bank.read_q.forward) begin
            assert (u_hist.gen_bank[bank].u_bank.written_q
                    == memory[u_hist.gen_bank[bank].u_bank.read_q.buffer][bank][
                    u_hist.gen_bank[bank].u_bank.read_q.addr]);
          end else begin
            assert (ram_read_data[u_hist.gen_bank[bank].u_bank.read_q.buffer][bank]
                    == memory[u_hist.gen_bank[bank].u_bank.read_q.buffer][bank][
                    u_hist.gen_bank[bank].u_bank.read_q.addr]);
          end
        end
        if (u_hist.gen_bank[bank].u_bank.issue_valid_q
            && u_hist.gen_bank[bank].u_bank.read_valid_q) begin
          assert (u_hist.gen_bank[bank].u_bank.issue_q.buffer
                  != u_hist.gen_bank[bank].u_bank.read_q.buffer
                  || u_hist.gen_bank[bank].u_bank.issue_q.addr
                  != u_hist.gen_bank[bank].u_bank.read_q.addr);
        end
        if (u_hist.gen_bank[bank].u_bank.read_valid_q && bank_write_valid[bank]) begin
          assert (u_hist.gen_bank[bank].u_bank.read_q.buffer != bank_write_buffer[bank]
                  || u_hist.gen_bank[bank].u_bank.read_q.addr != bank_write_addr[bank]);
        end
        if (bank_write_valid[bank]) begin
          assert (u_hist.gen_bank[bank].u_bank.write_q.total > (CountWidth + 1)'(write_word[bank]));
          assert (u_hist.gen_bank[bank].u_bank.write_q.total
                  <= (CountWidth + 1)'(write_word[bank]) + (CountWidth + 1)'(2 * NumLanes));
        end
      end
    end
  end

  // Reachability of the cases the proof is about.
  always_comb begin
    if (started_q && rst_ni) begin
      cover (beat_done && beat_watched && watch_buffer_i == 1'b1 && frames_read_q[0]
             && sent_q > TallyBits'(1));
      cover (beat_done && beat_watched && dropped_q != '0 && beat_count != '0);
      cover (beat_done && beat_watched && sent_q > TallyBits'(6));
      cover (watch_boundary && frames_read_q[watch_buffer_i]);
    end
  end
`endif

endmodule
