// Count conservation harness around a small lrp_hist, with stored bit flips and row lane walks.
module lrp_hist_formal
  import lrp_pkg::*;
#(
    parameter int unsigned ChannelCount = 2,
    parameter int unsigned BinCount = 16,
    parameter int unsigned BankCount = 4,
    parameter int unsigned QueueDepth = 2,
    parameter int unsigned SkidDepth = 2,
    localparam int unsigned ChannelBits = $clog2(ChannelCount),
    localparam int unsigned BinBits = $clog2(BinCount),
    localparam int unsigned BankBits = $clog2(BankCount),
    localparam int unsigned AddrBits = ChannelBits + BinBits - BankBits,
    localparam int unsigned RowBits = AddrBits - RowLaneWidth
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
    input logic         [    BinBits-1:0] watch_bin_i,
    input logic                           flip_valid_i,
    input buffer_t                        flip_buffer_i,
    input logic         [   BankBits-1:0] flip_bank_i,
    input logic         [    RowBits-1:0] flip_row_i,
    input logic         [EccBitWidth-1:0] flip_bit_i,
    input ecc_inject_t                    inject_i
);
  `include "lrp_assert.svh"

  localparam int unsigned Rows = 1 << RowBits;
  localparam int unsigned SlotBits = $clog2(BinsPerGroup);
  localparam int unsigned GroupBits = BinBits - SlotBits;
  localparam int unsigned BankRotate = (BankBits > SlotBits) ? SlotBits : 0;
  localparam int unsigned TallyBits = 18;  // above one word and one merged increment
  localparam int unsigned AgeBits = 3;
  localparam int unsigned LostBitsOf = CountWidth + 3;
  localparam int unsigned RunBits = 3;

  // UNIT
  buffer_state_e [NumBuffers-1:0] state;
  logic init_done;
  hist_counts_t [NumBuffers-1:0] counts;
  logic readout_valid;
  logic dump_valid;
  readout_beat_t beat;
  ecc_events_t ecc_events;

  lrp_hist #(
      .ChannelCount(ChannelCount),
      .BinCount    (BinCount),
      .BankCount   (BankCount),
      .QueueDepth  (QueueDepth),
      .SkidDepth   (SkidDepth)
  ) u_hist (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .boundary_i        (boundary_i),
      .boundary_buffer_i (boundary_buffer_i),
      .updates_i         (updates_i),
      .close_valid_i     (close_valid_i),
      .close_i           (close_i),
      .frame_done_i      (frame_done_i),
      .buffer_state_o    (state),
      .init_done_o       (init_done),
      .frame_shots_o     (),
      .counts_o          (counts),
      .readout_valid_o   (readout_valid),
      .readout_ready_i   (readout_ready_i),
      .dump_valid_o      (dump_valid),
      .dump_ready_i      (dump_ready_i),
      .readout_o         (beat),
      .ecc_events_o      (ecc_events),
      .ecc_capture_o     (),
      .ecc_ue_flags_o    (),
      .ecc_inject_i      (inject_i),
      .ecc_inject_fired_o()
  );

  // WATCHED WORD
  // The proof follows one word, chosen freely and held for the whole trace, so it covers every
  // word. Its bank follows the hash rule of the package, and its row lane is the bank address's
  // two low bits.
  logic [    BankBits-1:0] watch_bank;
  logic [    AddrBits-1:0] watch_addr;
  logic [     RowBits-1:0] watch_row;
  logic [RowLaneWidth-1:0] watch_lane;
  logic [   GroupBits-1:0] watch_group;
  logic [    SlotBits-1:0] watch_slot;

  function automatic logic [BankBits-1:0] bank_hash(logic [ChannelBits-1:0] channel,
                                                    logic [BinBits-1:0] bin);
    logic [BankBits-1:0] mixed;
    logic [BankBits-1:0] bank;
    logic [BankBits+ChannelBits-1:0] channel_wide;
    channel_wide = {{BankBits{1'b0}}, channel};
    for (int unsigned i = 0; i < BankBits; i++) begin
      mixed[i] = bin[i] ^ channel_wide[i];
    end
    for (int unsigned i = 0; i < BankBits; i++) begin
      bank[(i+BankRotate)%BankBits] = mixed[i];
    end
    return bank;
  endfunction

  assign watch_bank = bank_hash(watch_channel_i, watch_bin_i);

  assign watch_addr = {watch_channel_i, watch_bin_i[BinBits-1:BankBits]};
  assign {watch_row, watch_lane} = watch_addr;
  assign {watch_group, watch_slot} = watch_bin_i;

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
  assign beat_count = TallyBits'(beat.counts[watch_slot]);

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
  // word from the refused lanes and from the lane losses of the bank's add stage, and checks
  // that the bank reports add up.
  logic [NumBuffers-1:0][2:0] refused_d;
  logic [NumBuffers-1:0][2:0] refused_q;
  logic [NumBuffers-1:0][LostBitsOf-1:0] reported_d;
  logic [NumBuffers-1:0][LostBitsOf-1:0] reported_q;
  logic [TallyBits-1:0] dropped_now;
  logic [TallyBits-1:0] lost_now;
  logic [BankCount-1:0] bank_saturated;
  buffer_t [BankCount-1:0] bank_saturated_buffer;
  logic [BankCount-1:0][$clog2(RowLanes*2*NumLanes+1)-1:0] bank_lost;
  logic [BankCount-1:0] bank_add_watched;
  logic [BankCount-1:0][TallyBits-1:0] bank_lane_lost;

  for (genvar bank = 0; bank < BankCount; bank++) begin : gen_bank_view
    assign bank_saturated[bank] = u_hist.gen_bank[bank].u_bank.saturated_q;
    assign bank_saturated_buffer[bank] = u_hist.gen_bank[bank].u_bank.saturated_buffer_q;
    assign bank_lost[bank] = u_hist.gen_bank[bank].u_bank.saturated_lost_q;
    assign bank_add_watched[bank] = u_hist.gen_bank[bank].u_bank.add_valid_q
        && u_hist.gen_bank[bank].u_bank.add_q.buffer == watch_buffer_i
        && u_hist.gen_bank[bank].u_bank.add_q.row == watch_row && BankBits'(bank) == watch_bank;
    assign bank_lane_lost[bank] = TallyBits'(u_hist.gen_bank[bank].u_bank.lane_lost[watch_lane]);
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
      if (bank_saturated[bank]) begin
        reported_d[bank_saturated_buffer[bank]] = reported_d[bank_saturated_buffer[bank]]
            + LostBitsOf'(bank_lost[bank]);
      end
      if (bank_add_watched[bank]) begin
        lost_now = lost_now + bank_lane_lost[bank];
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

  // RAM MODEL
  // The proof cuts the RAM wrappers' read data and ties it to this model of their ports, which
  // stores the flips. The testbench runs the wrappers themselves and makes the same flips through
  // their backdoor, so the model is checked against them there.
  ecc_word_t [NumBuffers-1:0][BankCount-1:0][Rows-1:0] stored_q;
  ecc_word_t [NumBuffers-1:0][BankCount-1:0] model_read_q;
  logic [NumBuffers-1:0][BankCount-1:0] model_read_known_q;
  ecc_word_t [NumBuffers-1:0][BankCount-1:0][Rows-1:0] flipped_q;  // stored bits flipped
  ecc_word_t [NumBuffers-1:0][BankCount-1:0] model_read_flipped_q;
  logic [NumBuffers-1:0][BankCount-1:0][RowBits-1:0] model_read_row_q;
  logic [NumBuffers-1:0][BankCount-1:0][Rows-1:0] coded_q;  // last write was a code word
  logic [NumBuffers-1:0][BankCount-1:0] model_read_coded_q;
  logic [NumBuffers-1:0][BankCount-1:0] write_coded;
  ecc_word_t flip_mask;
  logic [NumBuffers-1:0][BankCount-1:0][Rows-1:0] flip_hits;

  always_comb begin
    flip_mask = '0;
    for (int unsigned i = 0; i < EccWordWidth; i++) begin
      flip_mask[i] = flip_bit_i == EccBitWidth'(i);
    end
    for (int unsigned buffer = 0; buffer < NumBuffers; buffer++) begin
      for (int unsigned bank = 0; bank < BankCount; bank++) begin
        for (int unsigned row = 0; row < Rows; row++) begin
          flip_hits[buffer][bank][row] = flip_valid_i && flip_buffer_i == buffer_t'(buffer)
              && flip_bank_i == BankBits'(bank) && flip_row_i == RowBits'(row);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned buffer = 0; buffer < NumBuffers; buffer++) begin
      for (int unsigned bank = 0; bank < BankCount; bank++) begin
        if (u_hist.ram_read_enable[buffer][bank]) begin
          model_read_q[buffer][bank] <= stored_q[buffer][bank][u_hist.ram_read_row[buffer][bank]];
          model_read_flipped_q[buffer][bank] <=
              flipped_q[buffer][bank][u_hist.ram_read_row[buffer][bank]];
          model_read_row_q[buffer][bank] <= u_hist.ram_read_row[buffer][bank];
          model_read_coded_q[buffer][bank] <=
              coded_q[buffer][bank][u_hist.ram_read_row[buffer][bank]];
        end
        for (int unsigned row = 0; row < Rows; row++) begin
          if (u_hist.ram_write_enable[buffer][bank]
              && u_hist.ram_write_row[buffer][bank] == RowBits'(row)) begin
            stored_q[buffer][bank][row] <= u_hist.ram_write_data[buffer][bank];
          end else if (flip_hits[buffer][bank][row]) begin
            stored_q[buffer][bank][row] <= stored_q[buffer][bank][row] ^ flip_mask;
          end
        end
      end
    end
  end

  // Every word that the unit writes, before an injected flip, must be a code word of its own row
  ecc_word_t [NumBuffers-1:0][BankCount-1:0] write_injected;
  ecc_word_t [NumBuffers-1:0][BankCount-1:0] write_unflipped;

  always_comb begin
    for (int unsigned buffer = 0; buffer < NumBuffers; buffer++) begin
      for (int unsigned bank = 0; bank < BankCount; bank++) begin
        write_injected[buffer][bank] = u_hist.inject_fire[buffer][bank] ? u_hist.inject_mask : '0;
        write_unflipped[buffer][bank] = u_hist.ram_write_data[buffer][bank]
            ^ write_injected[buffer][bank];
        write_coded[buffer][bank] = write_unflipped[buffer][bank][
            EccWordWidth-1:EccDataWidth] == ecc_check(
          write_unflipped[buffer][bank][EccDataWidth-1:0],
          ecc_addr_of(
            buffer_t'(buffer), hist_row_t'(u_hist.ram_write_row[buffer][bank]))
        );
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_read_known_q <= '0;
      flipped_q <= '0;
      coded_q <= '0;
    end else begin
      for (int unsigned buffer = 0; buffer < NumBuffers; buffer++) begin
        for (int unsigned bank = 0; bank < BankCount; bank++) begin
          if (u_hist.ram_read_enable[buffer][bank]) begin
            model_read_known_q[buffer][bank] <= 1'b1;
          end
          for (int unsigned row = 0; row < Rows; row++) begin
            if (u_hist.ram_write_enable[buffer][bank]
                && u_hist.ram_write_row[buffer][bank] == RowBits'(row)) begin
              flipped_q[buffer][bank][row] <= write_injected[buffer][bank];
              coded_q[buffer][bank][row]   <= write_coded[buffer][bank];
            end else if (flip_hits[buffer][bank][row]) begin
              flipped_q[buffer][bank][row] <= flip_mask;
            end
          end
        end
      end
    end
  end

  logic read_data_modelled;

  always_comb begin
    read_data_modelled = 1'b1;
    for (int unsigned buffer = 0; buffer < NumBuffers; buffer++) begin
      for (int unsigned bank = 0; bank < BankCount; bank++) begin
        if (model_read_known_q[buffer][bank]
            && u_hist.ram_read_data[buffer][bank] != model_read_q[buffer][bank]) begin
          read_data_modelled = 1'b0;
        end
      end
    end
  end

  // ADVERSARY
  // One stored bit of one row may flip at a clock edge after the init sweep, when the row holds
  // no earlier flip, no write or read of the row happens in that cycle, and no update of the row
  // has read it without writing it back (an entry at issue, decode, add or write). Such a flip
  // is read at the row's next access, corrected and counted. A flip into a row that an update
  // is rewriting is overwritten and lies outside the adversary.
  logic flip_in_flight;
  logic flip_accessed;
  logic flip_legal;
  logic inject_single;

  // ECC_INJECT may flip one bit of a write, as the adversary does between accesses
  assign inject_single = !inject_i.double_bit || inject_i.bit_a == inject_i.bit_b;

  logic [BankCount-1:0] bank_holds_flip_row;

  for (genvar bank = 0; bank < BankCount; bank++) begin : gen_flip_view
    assign bank_holds_flip_row[bank] = (u_hist.gen_bank[bank].u_bank.issue_valid_q
        && u_hist.gen_bank[bank].u_bank.issue_q.buffer == flip_buffer_i
        && u_hist.gen_bank[bank].u_bank.issue_q.row == flip_row_i)
        || (u_hist.gen_bank[bank].u_bank.decode_valid_q
            && u_hist.gen_bank[bank].u_bank.decode_q.buffer == flip_buffer_i
            && u_hist.gen_bank[bank].u_bank.decode_q.row == flip_row_i)
        || (u_hist.gen_bank[bank].u_bank.add_valid_q
            && u_hist.gen_bank[bank].u_bank.add_q.buffer == flip_buffer_i
            && u_hist.gen_bank[bank].u_bank.add_q.row == flip_row_i)
        || (u_hist.gen_bank[bank].u_bank.write_valid_q
            && u_hist.gen_bank[bank].u_bank.write_q.buffer == flip_buffer_i
            && u_hist.gen_bank[bank].u_bank.write_q.row == flip_row_i);
  end

  always_comb begin
    flip_in_flight = bank_holds_flip_row[flip_bank_i];
    flip_accessed = (u_hist.ram_write_enable[flip_buffer_i][flip_bank_i]
                     && u_hist.ram_write_row[flip_buffer_i][flip_bank_i] == flip_row_i)
        || (u_hist.ram_read_enable[flip_buffer_i][flip_bank_i]
            && u_hist.ram_read_row[flip_buffer_i][flip_bank_i] == flip_row_i);
    flip_legal = !flip_valid_i || (init_done && 32'(flip_bit_i) < EccWordWidth
        && flipped_q[flip_buffer_i][flip_bank_i][flip_row_i] == '0 && !flip_in_flight && !flip_accessed);
  end

  // ROW LANE WALK
  // From the watched buffer's boundary, met with empty queues, to its close, every cycle with
  // updates has all four events on one bin of the watched row, on another lane than the cycle
  // before, and no other buffer takes updates. Every such update must land, with no lane
  // refused.
  logic walk_cycle;
  logic walk_idle;
  logic walk_q;
  logic walk_last_valid_q;
  logic [RowLaneWidth-1:0] walk_last_lane_q;
  logic [RunBits-1:0] walk_run_q;
  logic walk_long_q;  // for the cover points
  logic [RowLaneWidth-1:0] update_lane;
  logic walk_refused;

  logic queues_empty;
  logic [BankCount-1:0][7:0] queue_counts;

  for (genvar bank = 0; bank < BankCount; bank++) begin : gen_queue_count
    assign queue_counts[bank] = 8'(u_hist.u_xbar.gen_queue[bank].u_queue.count_q);
  end

  assign update_lane = updates_i[0].bin[BinBits-1-:RowLaneWidth];

  always_comb begin
    queues_empty = 1'b1;
    for (int unsigned bank = 0; bank < BankCount; bank++) begin
      queues_empty = queues_empty && queue_counts[bank] == '0;
    end
  end

  always_comb begin
    walk_idle  = 1'b1;
    walk_cycle = 1'b1;
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      walk_idle = walk_idle && !updates_i[lane].valid;
      walk_cycle = walk_cycle && updates_i[lane].valid && updates_i[lane].buffer == watch_buffer_i
          && updates_i[lane].channel == channel_t'(watch_channel_i)
          && updates_i[lane].bin == updates_i[0].bin
          && updates_i[lane].bin[BankBits-1:0] == watch_bin_i[BankBits-1:0];
    end
    walk_cycle   = walk_cycle && !(walk_last_valid_q && update_lane == walk_last_lane_q);
    walk_refused = refused_d[watch_buffer_i] != '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q            <= 1'b0;
      walk_last_valid_q <= 1'b0;
      walk_last_lane_q  <= '0;
      walk_run_q        <= '0;
      walk_long_q       <= 1'b0;
    end else if (watch_boundary) begin
      walk_q            <= walk_idle && u_hist.lane_valid == '0 && queues_empty;
      walk_last_valid_q <= 1'b0;
      walk_run_q        <= '0;
      walk_long_q       <= 1'b0;
    end else begin
      if (walk_run_q >= RunBits'(3)) begin
        walk_long_q <= 1'b1;
      end
      if (!closed_q[watch_buffer_i] && !walk_idle && !walk_cycle) begin
        walk_q <= 1'b0;
      end
      walk_last_valid_q <= walk_cycle;
      walk_last_lane_q  <= update_lane;
      if (walk_cycle && walk_run_q != '1) begin
        walk_run_q <= walk_run_q + RunBits'(1);
      end else if (!walk_cycle) begin
        walk_run_q <= '0;
      end
    end
  end

  // EVENTS IN FLIGHT
  // Every event of the watched word not yet read out, dropped or lost sits in one place: a
  // combined lane, a queue entry, a bank stage up to add, the write stage (its count above the
  // word it replaces), the stored row, the readout's read, its decode, its held lanes or a beat
  // in the skid buffer. The stored row counts as the data that its flip, if any, hides.
  localparam int unsigned EntryBits = $bits(buffer_t) + AddrBits + $clog2(NumLanes + 1);
  localparam int unsigned LaneIncrementBits = $clog2(NumLanes + 1);
  localparam int unsigned QueuePointerBits = $clog2(QueueDepth);
  localparam int unsigned SkidPointerBits = $clog2(SkidDepth);

  ecc_word_t clean_row;
  logic [TallyBits-1:0] word;
  logic [BankCount-1:0][TallyBits-1:0] queue_pending;
  logic [BankCount-1:0][TallyBits-1:0] stage_pending;
  logic [BankCount-1:0][TallyBits-1:0] write_pending;
  logic [BankCount-1:0][TallyBits-1:0] summed_now;
  logic [BankCount-1:0][TallyBits-1:0] popped_now;
  logic [BankCount-1:0][QueueDepth-1:0] slot_valid;

  assign clean_row = stored_q[watch_buffer_i][watch_bank][watch_row]
      ^ flipped_q[watch_buffer_i][watch_bank][watch_row];
  assign word = TallyBits'(clean_row[watch_lane*CountWidth+:CountWidth]);

  function automatic logic row_watched(buffer_t buffer, logic [BankBits-1:0] bank,
                                       logic [RowBits-1:0] row);
    return buffer == watch_buffer_i && bank == watch_bank && row == watch_row;
  endfunction

  for (genvar bank = 0; bank < BankCount; bank++) begin : gen_pending
    logic [QueueDepth-1:0][EntryBits-1:0] entries;
    logic [7:0] queue_count;
    logic [QueuePointerBits-1:0] queue_read_pointer;

    assign entries = u_hist.u_xbar.gen_queue[bank].u_queue.entries_q;
    assign queue_count = 8'(u_hist.u_xbar.gen_queue[bank].u_queue.count_q);
    assign queue_read_pointer = u_hist.u_xbar.gen_queue[bank].u_queue.read_pointer_q;

    always_comb begin
      for (int unsigned slot = 0; slot < QueueDepth; slot++) begin
        slot_valid[bank][slot] = 8'(QueuePointerBits'(QueuePointerBits'(slot)
            - queue_read_pointer)) < queue_count;
      end
      queue_pending[bank] = '0;
      for (int unsigned slot = 0; slot < QueueDepth; slot++) begin
        if (slot_valid[bank][slot] && is_watched(
                buffer_t'(entries[slot][EntryBits-1]),
                BankBits'(bank),
                entries[slot][LaneIncrementBits+:AddrBits]
            )) begin
          queue_pending[bank] = queue_pending[bank]
              + TallyBits'(entries[slot][LaneIncrementBits-1:0]);
        end
      end
      popped_now[bank] = '0;
      if (u_hist.head_valid[bank] && is_watched(
              u_hist.head_buffer[bank], BankBits'(bank), u_hist.head_addr[bank]
          )) begin
        popped_now[bank] = TallyBits'(u_hist.head_increment[bank]);
      end

      stage_pending[bank] = '0;
      if (u_hist.gen_bank[bank].u_bank.pick_valid_q && row_watched(
              u_hist.gen_bank[bank].u_bank.pick_q.buffer,
              BankBits'(bank),
              u_hist.gen_bank[bank].u_bank.pick_q.row
          )) begin
        stage_pending[bank] = stage_pending[bank]
            + TallyBits'(u_hist.gen_bank[bank].u_bank.pick_q.increments[watch_lane]);
      end
      if (u_hist.gen_bank[bank].u_bank.issue_valid_q && row_watched(
              u_hist.gen_bank[bank].u_bank.issue_q.buffer,
              BankBits'(bank),
              u_hist.gen_bank[bank].u_bank.issue_q.row
          )) begin
        stage_pending[bank] = stage_pending[bank]
            + TallyBits'(u_hist.gen_bank[bank].u_bank.issue_q.increments[watch_lane]);
      end
      if (u_hist.gen_bank[bank].u_bank.decode_valid_q && row_watched(
              u_hist.gen_bank[bank].u_bank.decode_q.buffer,
              BankBits'(bank),
              u_hist.gen_bank[bank].u_bank.decode_q.row
          )) begin
        stage_pending[bank] = stage_pending[bank]
            + TallyBits'(u_hist.gen_bank[bank].u_bank.decode_q.increments[watch_lane]);
      end
      summed_now[bank] = '0;
      if (u_hist.gen_bank[bank].u_bank.add_valid_q && row_watched(
              u_hist.gen_bank[bank].u_bank.add_q.buffer,
              BankBits'(bank),
              u_hist.gen_bank[bank].u_bank.add_q.row
          )) begin
        stage_pending[bank] = stage_pending[bank]
            + TallyBits'(u_hist.gen_bank[bank].u_bank.add_q.increments[watch_lane]);
        summed_now[bank] = TallyBits'(u_hist.gen_bank[bank].u_bank.add_q.increments[watch_lane]);
      end
      write_pending[bank] = '0;
      if (u_hist.gen_bank[bank].u_bank.write_valid_q && row_watched(
              u_hist.gen_bank[bank].u_bank.write_q.buffer,
              BankBits'(bank),
              u_hist.gen_bank[bank].u_bank.write_q.row
          )) begin
        write_pending[bank] = TallyBits'(
            u_hist.gen_bank[bank].u_bank.write_q.word[watch_lane*CountWidth+:CountWidth]) - word;
      end
    end
  end

  // Readout side: the read of the watched row, its decode, the held lanes and the skid buffer.
  // At this size the row is read with group 0 of its channel, and its lane k leaves with group k.
  logic [SkidDepth-1:0] skid_slot_valid;
  logic [TallyBits-1:0] readout_pending;
  logic fetch_holds_row;
  logic decode_holds_row;
  logic decode_holds_beat;
  logic held_row_q;
  logic row_cleared_now;
  ecc_word_t fetch_clean;

  assign fetch_holds_row = u_hist.u_readout.fetch_valid_q && u_hist.u_readout.fetch_reads_q
      && u_hist.u_readout.fetch_buffer_q == watch_buffer_i
      && u_hist.u_readout.fetch_channel_q == watch_channel_i
      && u_hist.u_readout.fetch_group_q == '0;
  assign decode_holds_row = u_hist.u_readout.decode_valid_q && u_hist.u_readout.decode_reads_q
      && u_hist.u_readout.decode_buffer_q == watch_buffer_i
      && u_hist.u_readout.decode_channel_q == watch_channel_i
      && u_hist.u_readout.decode_group_q == '0;
  assign decode_holds_beat = u_hist.u_readout.decode_valid_q
      && u_hist.u_readout.decode_buffer_q == watch_buffer_i
      && u_hist.u_readout.decode_channel_q == watch_channel_i
      && u_hist.u_readout.decode_group_q == watch_group;
  assign row_cleared_now = u_hist.u_readout.issue_reads
      && u_hist.u_readout.buffer_q == watch_buffer_i
      && u_hist.u_readout.issue_channel == watch_channel_i && u_hist.u_readout.issue_group == '0;
  assign fetch_clean = model_read_q[watch_buffer_i][watch_bank]
      ^ model_read_flipped_q[watch_buffer_i][watch_bank];

  // The readout's decode stage holds the words as read, and these follow them with what the
  // harness knows of each: its flipped bits, its row and whether it was written as a code word.
  ecc_word_t [BinsPerGroup-1:0] decode_flipped_q;
  logic [BinsPerGroup-1:0][RowBits-1:0] decode_read_row_q;
  logic [BinsPerGroup-1:0] decode_coded_q;
  ecc_word_t decode_clean;

  always_ff @(posedge clk_i) begin
    if (u_hist.u_readout.fetch_reads_q) begin
      for (int unsigned slot = 0; slot < BinsPerGroup; slot++) begin
        decode_flipped_q[slot] <= model_read_flipped_q[u_hist.u_readout.fetch_buffer_q][
            u_hist.u_readout.fetch_bank_q[slot]];
        decode_read_row_q[slot] <= model_read_row_q[u_hist.u_readout.fetch_buffer_q][
            u_hist.u_readout.fetch_bank_q[slot]];
        decode_coded_q[slot] <= model_read_coded_q[u_hist.u_readout.fetch_buffer_q][
            u_hist.u_readout.fetch_bank_q[slot]];
      end
    end
  end

  assign decode_clean = u_hist.u_readout.decode_word_q[watch_slot] ^ decode_flipped_q[watch_slot];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_row_q <= 1'b0;
    end else if (decode_holds_row && watch_lane != '0) begin
      held_row_q <= 1'b1;
    end else if (decode_holds_beat) begin
      held_row_q <= 1'b0;
    end
  end

  always_comb begin
    for (int unsigned slot = 0; slot < SkidDepth; slot++) begin
      skid_slot_valid[slot] = 32'(SkidPointerBits'(SkidPointerBits'(slot)
          - u_hist.u_readout.skid_read_q)) < 32'(u_hist.u_readout.skid_count_q);
    end
    readout_pending = '0;
    if (fetch_holds_row) begin
      readout_pending = TallyBits'(fetch_clean[watch_lane*CountWidth+:CountWidth]);
    end
    if (decode_holds_row) begin
      readout_pending = readout_pending
          + TallyBits'(decode_clean[watch_lane*CountWidth+:CountWidth]);
    end
    if (held_row_q) begin
      readout_pending = readout_pending
          + TallyBits'(u_hist.u_readout.held_q[0][watch_slot][watch_lane-RowLaneWidth'(1)]);
    end
    for (int unsigned slot = 0; slot < SkidDepth; slot++) begin
      if (skid_slot_valid[slot] && u_hist.u_readout.skid_q[slot].buffer == watch_buffer_i
          && u_hist.u_readout.skid_q[slot].channel == channel_t'(watch_channel_i)
          && u_hist.u_readout.skid_q[slot].group == group_t'(watch_group)) begin
        readout_pending = readout_pending
            + TallyBits'(u_hist.u_readout.skid_q[slot].counts[watch_slot]);
      end
    end
  end

  // Each stretch of the path keeps its own balance between the events that entered it, the
  // events that left it and the events inside it.
  logic [TallyBits-1:0] lane_pending;
  logic [TallyBits-1:0] queue_total;
  logic [TallyBits-1:0] stage_total;
  logic [TallyBits-1:0] write_total;
  logic [TallyBits-1:0] summed_total;
  logic [TallyBits-1:0] popped_total;
  logic [TallyBits-1:0] cleared_now;
  logic [TallyBits-1:0] lanes_out_q;
  logic [TallyBits-1:0] popped_q;
  logic [TallyBits-1:0] summed_q;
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
    cleared_now = row_cleared_now ? word : '0;
    balanced[0] = sent_q == lanes_out_q + lane_pending;
    balanced[1] = lanes_out_q == dropped_q + popped_q + queue_total;
    balanced[2] = popped_q == summed_q + stage_total;
    balanced[3] = summed_q == word + write_total + lost_q + cleared_q;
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

  logic stretches_balanced;

  assign stretches_balanced = !init_done || balanced == '1;

  // HEADLINE
  // When both consumers have taken the watched word's beat, every event of the word is in the
  // beat, in its drops or in its saturation loss. The drop and loss counts on counts_o are the
  // sums of their per-word parts. Single flips never show as uncorrectable.
  logic word_balanced;
  logic drops_reported;
  logic losses_reported;
  logic walk_lands;
  logic flips_corrected;
  logic writes_coded;

  assign word_balanced = !(beat_done && beat_watched)
      || sent_q == dropped_q + (lost_q + (beat_count + read_q));
  assign walk_lands = !walk_q || !walk_refused;
  assign flips_corrected = ecc_events.ue == '0 && !(readout_valid && beat.ue);
  assign writes_coded = (u_hist.ram_write_enable & ~write_coded) == '0;

  always_comb begin
    drops_reported  = 1'b1;
    losses_reported = 1'b1;
    for (int unsigned buffer = 0; buffer < NumBuffers; buffer++) begin
      drops_reported  = drops_reported && counts[buffer].dropped == refused_q[buffer];
      losses_reported = losses_reported && counts[buffer].saturation_lost == reported_q[buffer];
    end
  end

  function automatic logic one_or_none(ecc_word_t mask);
    return (mask & (mask - ecc_word_t'(1))) == '0;
  endfunction

  // DECODER CONTRACT
  // The proof cuts the outputs of the row decoders and takes them from this contract, which the
  // codec proof shows at full size: a code word of the intended row with at most one flipped
  // bit decodes to its data, clean without the flip and corrected with it.
  logic [BankCount-1:0] bank_decode_kept;
  logic [BinsPerGroup-1:0] readout_decode_kept;
  logic [BankCount-1:0] bank_decode_used;

  function automatic logic decode_kept(ecc_word_t word, ecc_word_t flipped, logic coded,
                                       logic same_row, ecc_data_t data, ecc_class_e decoded_class);
    ecc_word_t clean;
    clean = word ^ flipped;
    return !(coded && same_row && one_or_none(
        flipped
    )) || (data == clean[EccDataWidth-1:0] &&
           decoded_class == (flipped == '0 ? EccClean : EccCorrected));
  endfunction

  for (genvar bank = 0; bank < BankCount; bank++) begin : gen_bank_contract
    buffer_t buffer;
    assign buffer = u_hist.gen_bank[bank].u_bank.decode_q.buffer;
    assign bank_decode_used[bank] = u_hist.gen_bank[bank].u_bank.decode_valid_q
        && !u_hist.gen_bank[bank].u_bank.decode_q.forward_write
        && !u_hist.gen_bank[bank].u_bank.decode_q.forward_written;
    assign bank_decode_kept[bank] = decode_kept(
        u_hist.gen_bank[bank].u_bank.u_dec.word_i,
        model_read_flipped_q[buffer][bank],
        model_read_coded_q[buffer][bank],
        u_hist.gen_bank[bank].u_bank.u_dec.addr_i == ecc_addr_of(
            buffer, hist_row_t'(model_read_row_q[buffer][bank])
        ),
        u_hist.gen_bank[bank].u_bank.u_dec.data_o,
        u_hist.gen_bank[bank].u_bank.u_dec.class_o
    );
  end

  for (genvar slot = 0; slot < BinsPerGroup; slot++) begin : gen_readout_contract
    assign readout_decode_kept[slot] = decode_kept(
        u_hist.u_readout.gen_decoder[slot].u_decoder.word_i,
        decode_flipped_q[slot],
        decode_coded_q[slot],
        u_hist.u_readout.gen_decoder[slot].u_decoder.addr_i == ecc_addr_of(
            u_hist.u_readout.decode_buffer_q, hist_row_t'(decode_read_row_q[slot])
        ),
        u_hist.u_readout.gen_decoder[slot].u_decoder.data_o,
        u_hist.u_readout.gen_decoder[slot].u_decoder.class_o
    );
  end

  // The testbench checks the contract on the real decoders wherever their output is used
  logic decoders_kept;

  always_comb begin
    decoders_kept = 1'b1;
    for (int unsigned bank = 0; bank < BankCount; bank++) begin
      if (bank_decode_used[bank] && !bank_decode_kept[bank]) begin
        decoders_kept = 1'b0;
      end
    end
    if (u_hist.u_readout.decode_reads_q && readout_decode_kept != '1) begin
      decoders_kept = 1'b0;
    end
  end

  `LRP_ASSUME(UpdatesLegal, updates_legal, clk_i, rst_ni)
  `LRP_ASSUME(BoundaryLegal, boundary_legal, clk_i, rst_ni)
  `LRP_ASSUME(CloseLegal, close_legal, clk_i, rst_ni)
  `LRP_ASSUME(FrameDoneLegal, frame_done_legal, clk_i, rst_ni)
  `LRP_ASSUME(WatchHeld, $stable({watch_buffer_i, watch_channel_i, watch_bin_i}), clk_i, rst_ni)
  `LRP_ASSUME(FlipLegal, flip_legal, clk_i, rst_ni)
  `LRP_ASSUME(InjectSingle, inject_single, clk_i, rst_ni)
  `LRP_ASSUME(ReadDataModelled, read_data_modelled, clk_i, rst_ni)
  `LRP_ASSUME(DecodersKept, decoders_kept, clk_i, rst_ni)
  `LRP_ASSERT(WordBalanced, word_balanced, clk_i, rst_ni)
  `LRP_ASSERT(DropsReported, drops_reported, clk_i, rst_ni)
  `LRP_ASSERT(LossesReported, losses_reported, clk_i, rst_ni)
  `LRP_ASSERT(WalkLands, walk_lands, clk_i, rst_ni)
  `LRP_ASSERT(FlipsCorrected, flips_corrected, clk_i, rst_ni)
  `LRP_ASSERT(StretchesBalanced, stretches_balanced, clk_i, rst_ni)
  `LRP_ASSERT(WritesCoded, writes_coded, clk_i, rst_ni)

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
      assume (flip_legal);
      assume (inject_single);
    end
    assume (read_data_modelled);
    if (started_q && rst_ni) begin
      assert (word_balanced);
      assert (drops_reported);
      assert (losses_reported);
      assert (walk_lands);
      assert (flips_corrected);
      assert (stretches_balanced);
      assert (writes_coded);
    end
  end

  always_comb begin
    assume (bank_decode_kept == '1);
    assume (readout_decode_kept == '1);
  end

  // LEMMAS
  // Invariants of the RAM rows, the queues, bank stages, buffer states and readout that make the
  // balances inductive.
  function automatic logic code_word(ecc_word_t word, buffer_t buffer, logic [RowBits-1:0] row);
    return word[EccWordWidth-1:EccDataWidth] ==
        ecc_check(word[EccDataWidth-1:0], ecc_addr_of(buffer, hist_row_t'(row)));
  endfunction

  function automatic ecc_word_t zero_word(buffer_t buffer, logic [RowBits-1:0] row);
    return {ecc_check('0, ecc_addr_of(buffer, hist_row_t'(row))), ecc_data_t'(0)};
  endfunction


  function automatic logic [GroupBits+ChannelBits-1:0] position_of(logic [ChannelBits-1:0] channel,
                                                                   logic [GroupBits-1:0] group);
    return {channel, group};
  endfunction

  localparam int unsigned PositionBits = ChannelBits + GroupBits;
  localparam int unsigned CloseDelay = 3;  // close pipeline of lrp_hist_ctrl

  ecc_word_t [NumBuffers-1:0][BankCount-1:0][Rows-1:0] clean_rows;

  assign clean_rows = stored_q ^ flipped_q;
  logic [NumBuffers-1:0][BankCount-1:0][Rows-1:0] row_clear;
  logic [NumBuffers-1:0][Rows-1:0] rows_clear;
  logic [NumBuffers-1:0] memory_clear;
  logic [NumBuffers-1:0] has_entries;
  logic [NumBuffers-1:0] has_lanes;
  logic [NumBuffers-1:0] has_reports;
  logic [NumBuffers-1:0] reading;
  logic [NumBuffers-1:0] fetch_holds;
  logic [NumBuffers-1:0] decode_holds;
  logic [NumBuffers-1:0] skid_holds;
  logic [NumBuffers-1:0] skid_holds_last;
  logic [BankCount-1:0][NumBuffers-1:0][7:0] entry_count;
  logic [BankCount-1:0][NumBuffers-1:0][7:0] bank_in_flight;
  logic [BankCount-1:0][NumBuffers-1:0] bank_idle;
  logic skid_holds_beat;
  logic [1:0] skid_beat_count;
  logic [PositionBits-1:0] fetch_position;
  logic [PositionBits-1:0] decode_position;
  logic [PositionBits-1:0] watch_position;

  assign fetch_position  = {u_hist.u_readout.fetch_channel_q, u_hist.u_readout.fetch_group_q};
  assign decode_position = {u_hist.u_readout.decode_channel_q, u_hist.u_readout.decode_group_q};
  assign watch_position  = {watch_channel_i, watch_group};

  always_comb begin
    for (int unsigned buffer = 0; buffer < NumBuffers; buffer++) begin
      memory_clear[buffer] = 1'b1;
      for (int unsigned row = 0; row < Rows; row++) begin
        rows_clear[buffer][row] = 1'b1;
        for (int unsigned bank = 0; bank < BankCount; bank++) begin
          row_clear[buffer][bank][row] = (stored_q[buffer][bank][row]
              ^ flipped_q[buffer][bank][row]) == zero_word(buffer_t'(buffer), RowBits'(row));
          rows_clear[buffer][row] = rows_clear[buffer][row] && row_clear[buffer][bank][row];
        end
        memory_clear[buffer] = memory_clear[buffer] && rows_clear[buffer][row];
      end
    end
  end

  for (genvar bank = 0; bank < BankCount; bank++) begin : gen_entry_count
    for (genvar buffer = 0; buffer < NumBuffers; buffer++) begin : gen_entry_buffer
      logic [QueueDepth-1:0][EntryBits-1:0] entries;
      assign entries = u_hist.u_xbar.gen_queue[bank].u_queue.entries_q;
      assign bank_in_flight[bank][buffer] = 8'(u_hist.gen_bank[bank].u_bank.in_flight_q[buffer]);
      assign bank_idle[bank][buffer] = u_hist.gen_bank[bank].u_bank.idle_q[buffer];

      always_comb begin
        entry_count[bank][buffer] = '0;
        for (int unsigned slot = 0; slot < QueueDepth; slot++) begin
          if (slot_valid[bank][slot] && entries[slot][EntryBits-1] == buffer) begin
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
        if (u_hist.gen_bank[bank].u_bank.decode_valid_q
            && u_hist.gen_bank[bank].u_bank.decode_q.buffer == buffer) begin
          entry_count[bank][buffer] = entry_count[bank][buffer] + 8'd1;
        end
        if (u_hist.gen_bank[bank].u_bank.add_valid_q
            && u_hist.gen_bank[bank].u_bank.add_q.buffer == buffer) begin
          entry_count[bank][buffer] = entry_count[bank][buffer] + 8'd1;
        end
        if (u_hist.gen_bank[bank].u_bank.write_valid_q
            && u_hist.gen_bank[bank].u_bank.write_q.buffer == buffer) begin
          entry_count[bank][buffer] = entry_count[bank][buffer] + 8'd1;
        end
      end
    end
  end

  always_comb begin
    skid_holds_beat = 1'b0;
    skid_beat_count = '0;
    for (int unsigned slot = 0; slot < SkidDepth; slot++) begin
      if (skid_slot_valid[slot] && u_hist.u_readout.skid_q[slot].buffer == watch_buffer_i
          && u_hist.u_readout.skid_q[slot].channel == channel_t'(watch_channel_i)
          && u_hist.u_readout.skid_q[slot].group == group_t'(watch_group)) begin
        skid_holds_beat = 1'b1;
        skid_beat_count = skid_beat_count + 2'd1;
      end
    end
    for (int unsigned buffer = 0; buffer < NumBuffers; buffer++) begin
      has_entries[buffer] = 1'b0;
      has_lanes[buffer] = 1'b0;
      has_reports[buffer] = counts[buffer].dropped != '0 || counts[buffer].saturation_lost != '0;
      reading[buffer] = u_hist.u_readout.active_q && u_hist.u_readout.buffer_q == buffer;
      fetch_holds[buffer] = u_hist.u_readout.fetch_valid_q
          && u_hist.u_readout.fetch_buffer_q == buffer;
      decode_holds[buffer] = u_hist.u_readout.decode_valid_q
          && u_hist.u_readout.decode_buffer_q == buffer;
      for (int unsigned bank = 0; bank < BankCount; bank++) begin
        has_entries[buffer] = has_entries[buffer] || entry_count[bank][buffer] != '0;
        has_reports[buffer] = has_reports[buffer]
            || (bank_saturated[bank] && bank_saturated_buffer[bank] == buffer);
      end
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        has_lanes[buffer] = has_lanes[buffer]
            || (u_hist.lane_valid[lane] && u_hist.lane_buffer[lane] == buffer);
      end
      skid_holds[buffer] = 1'b0;
      skid_holds_last[buffer] = 1'b0;
      for (int unsigned slot = 0; slot < SkidDepth; slot++) begin
        if (skid_slot_valid[slot] && u_hist.u_readout.skid_q[slot].buffer == buffer) begin
          skid_holds[buffer] = 1'b1;
          skid_holds_last[buffer] = skid_holds_last[buffer]
              | u_hist.u_readout.skid_q[slot].last_in_frame;
        end
      end
    end
  end

  always_comb begin
    if (started_q && rst_ni) begin
      // Rows
      for (int unsigned buffer = 0; buffer < NumBuffers; buffer++) begin
        for (int unsigned bank = 0; bank < BankCount; bank++) begin
          for (int unsigned row = 0; row < Rows; row++) begin
            assert (one_or_none(flipped_q[buffer][bank][row]));
            if (init_done || row < 32'(u_hist.init_row)) begin
              assert (coded_q[buffer][bank][row]);
            end
            if (!init_done) begin
              assert (flipped_q[buffer][bank][row] == '0);
              if (row < 32'(u_hist.init_row)) begin
                assert (row_clear[buffer][bank][row]);
              end
            end
          end
          if (model_read_known_q[buffer][bank]) begin
            assert (model_read_coded_q[buffer][bank]);
            assert (one_or_none(model_read_flipped_q[buffer][bank]));
          end
        end
      end

      // Single flips leave no uncorrectable trace
      assert (u_hist.ue_flags_q == '0);
      assert (!u_hist.u_readout.channel_ue_q);
      assert (!u_hist.u_readout.fetch_valid_q || !u_hist.u_readout.fetch_ue_q);
      assert (!u_hist.u_readout.decode_valid_q || !u_hist.u_readout.decode_ue_q);
      for (int unsigned slot = 0; slot < BinsPerGroup; slot++) begin
        if (u_hist.u_readout.report_q[slot].valid) begin
          assert (u_hist.u_readout.report_q[slot].ecc_class != EccUncorrectable);
        end
        if (u_hist.u_readout.decode_reads_q) begin
          assert (decode_coded_q[slot] && one_or_none(decode_flipped_q[slot]));
          assert (decode_read_row_q[slot] == u_hist.u_readout.decode_row_q);
        end
      end
      for (int unsigned slot = 0; slot < SkidDepth; slot++) begin
        if (skid_slot_valid[slot]) begin
          assert (!u_hist.u_readout.skid_q[slot].ue);
        end
      end

      // Init sweep
      if (!init_done) begin
        assert (state[0] == BufferProcessing && state[1] == BufferProcessing);
        assert (sent_q == '0 && read_q == '0 && dropped_q == '0 && lost_q == '0);
        assert (lanes_out_q == '0 && popped_q == '0 && summed_q == '0 && cleared_q == '0);
        assert (closed_q == '0 && read_done_q == '0 && next_boundary_q == '0);
        assert (!u_hist.u_readout.active_q && !u_hist.u_readout.fetch_valid_q);
        assert (!u_hist.u_readout.decode_valid_q);
        assert (u_hist.u_readout.skid_count_q == '0 && u_hist.u_readout.reserved_q == '0);
        assert (u_hist.u_ctrl.process_next_q == '0);
        assert (u_hist.u_ctrl.close_valid_q == '0);
        assert (!readout_took_q && !dump_took_q && !held_row_q);
      end

      // Watched word
      if (word_read_q) begin
        assert (!fetch_holds_row && !decode_holds_row && !held_row_q && !skid_holds_beat);
        assert (word == '0);
      end
      if (state[watch_buffer_i] == BufferAccumulating
          || state[watch_buffer_i] == BufferDraining) begin
        assert (!word_read_q && read_q == '0);
      end
      if (fetch_holds_row || decode_holds_row || held_row_q || skid_holds_beat) begin
        assert (!word_read_q && word == '0);
      end
      assert (32'(fetch_holds_row) + 32'(decode_holds_row) + 32'(held_row_q)
              + 32'(skid_holds_beat) <= 1);
      assert (skid_beat_count <= 1);
      if (fetch_holds_row) begin
        assert (u_hist.u_readout.fetch_bank_q[watch_slot] == watch_bank);
        assert (model_read_row_q[watch_buffer_i][watch_bank] == watch_row);
      end
      if (decode_holds_row) begin
        assert (u_hist.u_readout.decode_bank_q[watch_slot] == watch_bank);
      end
      if (held_row_q) begin
        assert (watch_lane != '0);
        assert ((u_hist.u_readout.active_q && u_hist.u_readout.buffer_q == watch_buffer_i
                 && u_hist.u_readout.position_q <= watch_position)
                || (u_hist.u_readout.fetch_valid_q
                    && u_hist.u_readout.fetch_buffer_q == watch_buffer_i
                    && fetch_position == watch_position)
                || decode_holds_beat);
        if (u_hist.u_readout.active_q && u_hist.u_readout.buffer_q == watch_buffer_i) begin
          assert (u_hist.u_readout.position_q > position_of(watch_channel_i, '0));
          assert (32'(u_hist.u_readout.position_q) <= 32'(watch_position) + 2);
        end
        if (u_hist.u_readout.fetch_valid_q
            && u_hist.u_readout.fetch_buffer_q == watch_buffer_i) begin
          assert (fetch_position > position_of(watch_channel_i, '0));
          assert (32'(fetch_position) <= 32'(watch_position) + 1);
        end
        if (u_hist.u_readout.decode_valid_q) begin
          assert (u_hist.u_readout.decode_buffer_q == watch_buffer_i);
          assert (decode_position > position_of(watch_channel_i, '0));
          assert (decode_position <= watch_position);
        end
      end
      if (watch_lane != '0 && decode_holds_beat) begin
        assert (held_row_q);
      end
      if (watch_lane != '0 && u_hist.u_readout.fetch_valid_q
          && u_hist.u_readout.fetch_buffer_q == watch_buffer_i
          && fetch_position == watch_position) begin
        assert (held_row_q || decode_holds_row);
      end
      if (reading[watch_buffer_i] && u_hist.u_readout.position_q > position_of(
              watch_channel_i, '0
          ) && u_hist.u_readout.position_q <= watch_position) begin
        assert (fetch_holds_row || decode_holds_row || held_row_q);
      end
      if (reading[watch_buffer_i] && u_hist.u_readout.position_q <= position_of(
              watch_channel_i, '0
          )) begin
        assert (!word_read_q && !fetch_holds_row && !decode_holds_row && !held_row_q);
        assert (!skid_holds_beat);
      end
      if (reading[watch_buffer_i] && u_hist.u_readout.position_q <= watch_position) begin
        assert (!word_read_q && !skid_holds_beat);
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
          assert (!reading[buffer] && !fetch_holds[buffer] && !decode_holds[buffer]);
          assert (!skid_holds[buffer]);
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
          for (int unsigned row = 0; row < Rows; row++) begin
            if (32'(row) << BankBits < 32'(u_hist.u_readout.position_q)) begin
              assert (rows_clear[buffer][row]);
            end
          end
        end
        if (fetch_holds[buffer] || decode_holds[buffer] || skid_holds[buffer]) begin
          assert (state[buffer] == BufferProcessing && !read_done_q[buffer]);
        end
        if (read_done_q[buffer]) begin
          assert (state[buffer] == BufferProcessing || state[buffer] == BufferFree);
          assert (!reading[buffer] && !fetch_holds[buffer] && !decode_holds[buffer]);
          assert (!skid_holds[buffer]);
        end
        if (skid_holds_last[buffer] || (fetch_holds[buffer] && u_hist.u_readout.fetch_last_q)
            || (decode_holds[buffer] && u_hist.u_readout.decode_last_q)) begin
          assert (!reading[buffer]);
        end
        if (skid_holds_last[buffer]) begin
          assert (!fetch_holds[buffer] && !decode_holds[buffer]);
        end
        if (decode_holds[buffer] && u_hist.u_readout.decode_last_q) begin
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
      assert (u_hist.u_readout.reserved_q == u_hist.u_readout.skid_count_q
              + 32'(u_hist.u_readout.fetch_valid_q) + 32'(u_hist.u_readout.decode_valid_q));
      assert (readout_took_q == u_hist.u_readout.readout_taken_q);
      assert (dump_took_q == u_hist.u_readout.dump_taken_q);
      if (readout_took_q || dump_took_q) begin
        assert (u_hist.u_readout.skid_count_q != '0);
      end
      assert (!(readout_took_q && dump_took_q));
      if (u_hist.u_readout.active_q) begin
        assert (u_hist.u_readout.buffer_q != u_hist.u_ctrl.process_next_q);
      end else begin
        assert (u_hist.u_readout.position_q == '0);
      end
      if (u_hist.u_readout.fetch_valid_q) begin
        assert (fetch_position + PositionBits'(1) == u_hist.u_readout.position_q);
        assert (u_hist.u_readout.fetch_reads_q
                == (u_hist.u_readout.fetch_group_q[GroupBits-1-:RowLaneWidth] == '0));
        assert (u_hist.u_readout.fetch_row_q == RowBits'(fetch_position >> BankBits));
        assert (u_hist.u_readout.fetch_last_q == (fetch_position == '1));
        if (!u_hist.u_readout.fetch_last_q) begin
          assert (u_hist.u_readout.active_q
                  && u_hist.u_readout.fetch_buffer_q == u_hist.u_readout.buffer_q);
        end
        for (int unsigned slot = 0; slot < BinsPerGroup; slot++) begin
          assert (u_hist.u_readout.fetch_bank_q[slot] == bank_hash(
              u_hist.u_readout.fetch_channel_q, {u_hist.u_readout.fetch_group_q, SlotBits'(slot)}
          ));
          if (u_hist.u_readout.fetch_reads_q) begin
            assert (model_read_row_q[u_hist.u_readout.fetch_buffer_q][
                    u_hist.u_readout.fetch_bank_q[slot]] == u_hist.u_readout.fetch_row_q);
            assert (model_read_known_q[u_hist.u_readout.fetch_buffer_q][
                    u_hist.u_readout.fetch_bank_q[slot]]);
          end
          for (int unsigned other = 0; other < slot; other++) begin
            assert (u_hist.u_readout.fetch_bank_q[slot] != u_hist.u_readout.fetch_bank_q[other]);
          end
        end
      end else begin
        assert (!u_hist.u_readout.fetch_reads_q);
      end
      if (u_hist.u_readout.decode_valid_q) begin
        assert (decode_position + PositionBits'(1) + PositionBits'(u_hist.u_readout.fetch_valid_q)
                == u_hist.u_readout.position_q);
        assert (u_hist.u_readout.decode_reads_q
                == (u_hist.u_readout.decode_group_q[GroupBits-1-:RowLaneWidth] == '0));
        assert (u_hist.u_readout.decode_last_q == (decode_position == '1));
        assert (u_hist.u_readout.decode_row_q == RowBits'(decode_position >> BankBits));
        for (int unsigned slot = 0; slot < BinsPerGroup; slot++) begin
          assert (u_hist.u_readout.decode_bank_q[slot] ==
                  bank_hash(u_hist.u_readout.decode_channel_q,
                            {u_hist.u_readout.decode_group_q, SlotBits'(slot)}));
        end
        if (!u_hist.u_readout.decode_last_q) begin
          assert (u_hist.u_readout.fetch_valid_q ? u_hist.u_readout.decode_buffer_q
                  == u_hist.u_readout.fetch_buffer_q : u_hist.u_readout.active_q
                  && u_hist.u_readout.decode_buffer_q == u_hist.u_readout.buffer_q);
        end
      end else begin
        assert (!u_hist.u_readout.decode_reads_q);
      end

      // Lanes and queues
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        if (u_hist.lane_valid[lane]) begin
          assert (u_hist.lane_increment[lane] != '0);
          assert (u_hist.lane_increment[lane] <= NumLanes);
        end
      end
    end
  end

  // Bank stages
  for (genvar bank = 0; bank < BankCount; bank++) begin : gen_lemmas
    logic [QueueDepth-1:0][EntryBits-1:0] entries;
    assign entries = u_hist.u_xbar.gen_queue[bank].u_queue.entries_q;

    always_comb begin
      if (started_q && rst_ni) begin
        assert (u_hist.u_xbar.gen_queue[bank].u_queue.count_q <= QueueDepth);
        assert (QueuePointerBits'(u_hist.u_xbar.gen_queue[bank].u_queue.write_pointer_q
                - u_hist.u_xbar.gen_queue[bank].u_queue.read_pointer_q)
                == QueuePointerBits'(u_hist.u_xbar.gen_queue[bank].u_queue.count_q));
        for (int unsigned slot = 0; slot < QueueDepth; slot++) begin
          if (slot_valid[bank][slot]) begin
            assert (entries[slot][LaneIncrementBits-1:0] != '0);
            assert (entries[slot][LaneIncrementBits-1:0] <= NumLanes);
          end
        end
        if (u_hist.gen_bank[bank].u_bank.pick_valid_q) begin
          assert (u_hist.gen_bank[bank].u_bank.pick_q.increments != '0);
          for (int unsigned lane = 0; lane < RowLanes; lane++) begin
            assert (u_hist.gen_bank[bank].u_bank.pick_q.increments[lane] <= NumLanes);
          end
        end
        if (u_hist.gen_bank[bank].u_bank.issue_valid_q) begin
          assert (u_hist.gen_bank[bank].u_bank.issue_q.increments != '0);
          for (int unsigned lane = 0; lane < RowLanes; lane++) begin
            assert (u_hist.gen_bank[bank].u_bank.issue_q.increments[lane] <= NumLanes);
          end
          assert (u_hist.gen_bank[bank].u_bank.issue_q.forward_write
                  == (u_hist.gen_bank[bank].u_bank.add_valid_q
                      && u_hist.gen_bank[bank].u_bank.add_q.buffer
                      == u_hist.gen_bank[bank].u_bank.issue_q.buffer
                      && u_hist.gen_bank[bank].u_bank.add_q.row
                      == u_hist.gen_bank[bank].u_bank.issue_q.row));
          assert (u_hist.gen_bank[bank].u_bank.issue_q.forward_written
                  == (u_hist.gen_bank[bank].u_bank.write_valid_q
                      && u_hist.gen_bank[bank].u_bank.write_q.buffer
                      == u_hist.gen_bank[bank].u_bank.issue_q.buffer
                      && u_hist.gen_bank[bank].u_bank.write_q.row
                      == u_hist.gen_bank[bank].u_bank.issue_q.row));
          assert (!(u_hist.gen_bank[bank].u_bank.decode_valid_q
                    && u_hist.gen_bank[bank].u_bank.decode_q.buffer
                    == u_hist.gen_bank[bank].u_bank.issue_q.buffer
                    && u_hist.gen_bank[bank].u_bank.decode_q.row
                    == u_hist.gen_bank[bank].u_bank.issue_q.row));
        end
        if (u_hist.gen_bank[bank].u_bank.decode_valid_q) begin
          assert (u_hist.gen_bank[bank].u_bank.decode_q.increments != '0);
          for (int unsigned lane = 0; lane < RowLanes; lane++) begin
            assert (u_hist.gen_bank[bank].u_bank.decode_q.increments[lane] <= 2 * NumLanes);
          end
          assert (u_hist.gen_bank[bank].u_bank.decode_q.forward_write
                  == (u_hist.gen_bank[bank].u_bank.write_valid_q
                      && u_hist.gen_bank[bank].u_bank.write_q.buffer
                      == u_hist.gen_bank[bank].u_bank.decode_q.buffer
                      && u_hist.gen_bank[bank].u_bank.write_q.row
                      == u_hist.gen_bank[bank].u_bank.decode_q.row));
          assert (u_hist.gen_bank[bank].u_bank.decode_q.forward_written
                  == (u_hist.gen_bank[bank].u_bank.written_valid_q
                      && u_hist.gen_bank[bank].u_bank.written_buffer_q
                      == u_hist.gen_bank[bank].u_bank.decode_q.buffer
                      && u_hist.gen_bank[bank].u_bank.written_row_q
                      == u_hist.gen_bank[bank].u_bank.decode_q.row));
          assert (!(u_hist.gen_bank[bank].u_bank.add_valid_q
                    && u_hist.gen_bank[bank].u_bank.add_q.buffer
                    == u_hist.gen_bank[bank].u_bank.decode_q.buffer
                    && u_hist.gen_bank[bank].u_bank.add_q.row
                    == u_hist.gen_bank[bank].u_bank.decode_q.row));
          if (u_hist.gen_bank[bank].u_bank.decode_q.forward_written) begin
            assert (ecc_data_t'(u_hist.gen_bank[bank].u_bank.written_q)
                    == clean_rows[u_hist.gen_bank[bank].u_bank.decode_q.buffer][bank][
                    u_hist.gen_bank[bank].u_bank.decode_q.row][EccDataWidth-1:0]);
          end
          if (!u_hist.gen_bank[bank].u_bank.decode_q.forward_write
              && !u_hist.gen_bank[bank].u_bank.decode_q.forward_written) begin
            assert (model_read_known_q[u_hist.gen_bank[bank].u_bank.decode_q.buffer][bank]);
            assert (model_read_row_q[u_hist.gen_bank[bank].u_bank.decode_q.buffer][bank]
                    == u_hist.gen_bank[bank].u_bank.decode_q.row);
            assert (model_read_q[u_hist.gen_bank[bank].u_bank.decode_q.buffer][bank]
                    == stored_q[u_hist.gen_bank[bank].u_bank.decode_q.buffer][bank][
                    u_hist.gen_bank[bank].u_bank.decode_q.row]);
            assert (model_read_flipped_q[u_hist.gen_bank[bank].u_bank.decode_q.buffer][bank]
                    == flipped_q[u_hist.gen_bank[bank].u_bank.decode_q.buffer][bank][
                    u_hist.gen_bank[bank].u_bank.decode_q.row]);
          end
        end
        if (u_hist.gen_bank[bank].u_bank.add_valid_q) begin
          assert (u_hist.gen_bank[bank].u_bank.add_q.increments != '0);
          if (u_hist.gen_bank[bank].u_bank.add_q.report) begin
            assert (u_hist.gen_bank[bank].u_bank.add_q.ecc_class != EccUncorrectable);
          end
          for (int unsigned lane = 0; lane < RowLanes; lane++) begin
            assert (u_hist.gen_bank[bank].u_bank.add_q.increments[lane] <= 2 * NumLanes);
          end
          assert (ecc_data_t'(u_hist.gen_bank[bank].u_bank.add_q.base)
                  == clean_rows[u_hist.gen_bank[bank].u_bank.add_q.buffer][bank][
                    u_hist.gen_bank[bank].u_bank.add_q.row][EccDataWidth-1:0]);
          assert (!(u_hist.gen_bank[bank].u_bank.write_valid_q
                    && u_hist.gen_bank[bank].u_bank.write_q.buffer
                    == u_hist.gen_bank[bank].u_bank.add_q.buffer
                    && u_hist.gen_bank[bank].u_bank.write_q.row
                    == u_hist.gen_bank[bank].u_bank.add_q.row));
        end
        if (u_hist.gen_bank[bank].u_bank.write_valid_q) begin
          assert (code_word(
              u_hist.gen_bank[bank].u_bank.write_q.word,
              u_hist.gen_bank[bank].u_bank.write_q.buffer,
              u_hist.gen_bank[bank].u_bank.write_q.row
          ));
        end
        if (u_hist.gen_bank[bank].u_bank.written_valid_q) begin
          assert (ecc_data_t'(u_hist.gen_bank[bank].u_bank.written_q)
                  == clean_rows[u_hist.gen_bank[bank].u_bank.written_buffer_q][bank][
                    u_hist.gen_bank[bank].u_bank.written_row_q][EccDataWidth-1:0]
                  || (u_hist.gen_bank[bank].u_bank.write_valid_q
                      && u_hist.gen_bank[bank].u_bank.write_q.buffer
                      == u_hist.gen_bank[bank].u_bank.written_buffer_q
                      && u_hist.gen_bank[bank].u_bank.write_q.row
                      == u_hist.gen_bank[bank].u_bank.written_row_q));
        end
      end
    end
  end

  // Reachability of the cases the proof is about
  logic watch_flipped_q = 1'b0;

  always_ff @(posedge clk_i) begin
    if (watch_boundary) begin
      watch_flipped_q <= 1'b0;
    end else if (flip_valid_i && flip_buffer_i == watch_buffer_i && flip_bank_i == watch_bank
                 && flip_row_i == watch_row) begin
      watch_flipped_q <= 1'b1;
    end
  end

  always_comb begin
    if (started_q && rst_ni) begin
      cover (beat_done && beat_watched && beat_count != '0);
      cover (beat_done && beat_watched && watch_flipped_q && beat_count != '0);
      cover (beat_done && beat_watched && walk_q && walk_long_q && sent_q != '0);
      cover (beat_done && beat_watched && dropped_q != '0 && beat_count != '0);
      cover (ecc_events.ce != '0);
      cover (u_hist.ecc_inject_fired_o && inject_i.bit_a < EccBitWidth'(EccWordWidth));
    end
  end
`endif

endmodule
