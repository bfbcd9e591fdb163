module tb_lrp_hist_readout;
  timeunit 1ns; timeprecision 1ps;

  import lrp_pkg::*;
  import tb_lrp_pkg::*;

  localparam int unsigned Rows = BankRows;
  localparam int unsigned Groups = GroupsPerChannel;
  localparam int unsigned Beats = NumChannels * Groups;
  localparam int unsigned Rounds = 3;
  localparam int unsigned WatchdogCycles = 1_000_000;
  localparam int unsigned SingleFlips = 40;
  localparam int unsigned DoubleFlips = 6;
  localparam int unsigned AddressFaults = 6;
  // Issue to skid entry and skid to consumer
  localparam int unsigned Latency = 4;

  // CLOCK, RESET AND WATCHDOG
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.5 clk = ~clk;

  longint unsigned cycle = 0;
  always @(posedge clk) begin
    cycle++;
    check_cycle = cycle;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "FAIL watchdog at cycle %0d", cycle);
    end
  end

  // DUT
  logic                                              start;
  buffer_t                                           start_buffer;
  logic                                              active;
  buffer_t                                           buffer;
  logic          [    NumBanks-1:0]                  bank_enable;
  hist_row_t                                         row;
  ecc_word_t                                         clear_word;
  ecc_word_t     [  NumBuffers-1:0][   NumBanks-1:0] read_data;
  logic          [  NumBuffers-1:0][NumChannels-1:0] saturated;
  logic          [  NumBuffers-1:0][NumChannels-1:0] ue;
  ecc_read_t     [BinsPerGroup-1:0]                  ecc_read;
  logic                                              readout_valid;
  logic                                              readout_ready;
  logic                                              dump_valid;
  logic                                              dump_ready;
  readout_beat_t                                     readout;

  lrp_hist_readout u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .start_i        (start),
      .start_buffer_i (start_buffer),
      .active_o       (active),
      .buffer_o       (buffer),
      .bank_enable_o  (bank_enable),
      .row_o          (row),
      .clear_word_o   (clear_word),
      .read_data_i    (read_data),
      .saturated_i    (saturated),
      .ue_i           (ue),
      .ecc_read_o     (ecc_read),
      .readout_valid_o(readout_valid),
      .readout_ready_i(readout_ready),
      .dump_valid_o   (dump_valid),
      .dump_ready_i   (dump_ready),
      .readout_o      (readout)
  );

  // The RAMs sit at the names that lrp_hist gives them, so the top-level backdoor serves them.
  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_bank
    for (genvar ram_buffer = 0; ram_buffer < NumBuffers; ram_buffer++) begin : gen_ram
      logic enable;
      assign enable = bank_enable[bank] && (buffer == buffer_t'(ram_buffer));

      lrp_hist_ram u_ram (
          .clk_i         (clk),
          .read_enable_i (enable),
          .read_row_i    (row),
          .read_data_o   (read_data[ram_buffer][bank]),
          .write_enable_i(enable),
          .write_row_i   (row),
          .write_data_i  (clear_word)
      );

      // Bulk fills and clear checks go to each RAM directly, because a time step holds a
      // limited number of backdoor handshakes in some simulators.
      always @(fill_count) begin
        if (fill_count != 0) begin
          for (int unsigned row_index = 0; row_index < Rows; row_index++) begin
            u_ram.backdoor_poke(hist_row_t'(row_index), returned[ram_buffer][bank][row_index]);
          end
          filled[bank][ram_buffer] = fill_count;
        end
      end

      always @(clear_count) begin
        ecc_word_t word;
        if (clear_count != 0) begin
          for (int unsigned row_index = 0; row_index < Rows; row_index++) begin
            word = u_ram.backdoor_peek(hist_row_t'(row_index));
            check(reported[ram_buffer][bank][row_index], $sformatf(
                  "row %0d of bank %0d of buffer %0d never reported", row_index, bank, ram_buffer));
            check(word == encode('0, buffer_t'(ram_buffer), hist_row_t'(row_index)), $sformatf(
                  "row %0d of bank %0d of buffer %0d holds %h after the readout",
                  row_index,
                  bank,
                  ram_buffer,
                  word
                  ));
          end
          cleared[bank][ram_buffer] = clear_count;
        end
      end
    end
  end

  tb_lrp_hist_backdoor u_backdoor (.clk_i(clk));

  int unsigned fill_count = 0;
  int unsigned clear_count = 0;
  int unsigned filled[NumBanks][NumBuffers];
  int unsigned cleared[NumBanks][NumBuffers];

  function automatic bit all_served(int unsigned count, bit clears);
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      for (int unsigned which = 0; which < NumBuffers; which++) begin
        if ((clears ? cleared[bank][which] : filled[bank][which]) != count) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // REFERENCE
  // The word each row will return, its decode, and the counts and flags every beat must carry.
  count_t      counts           [NumBuffers][NumChannels]                                 [NumBins];
  ecc_word_t   returned         [NumBuffers][   NumBanks]                                 [   Rows];
  ecc_class_e  expected_class   [NumBuffers][   NumBanks]                                 [   Rows];
  ecc_check_t  expected_syndrome[NumBuffers][   NumBanks]                                 [   Rows];
  bit          reported         [NumBuffers][   NumBanks]                                 [   Rows];
  int unsigned ue_group         [NumBuffers][NumChannels];  // first group that carries ue
  int unsigned planted_ce;
  int unsigned planted_ue;
  int unsigned reads_seen;
  int unsigned ce_seen;
  int unsigned ue_seen;

  function automatic int unsigned nibble_of(channel_t channel, bank_t bank);
    for (int unsigned nibble = 0; nibble < NumBanks; nibble++) begin
      if (bank_of(channel, bin_t'(nibble)) == bank) begin
        return nibble;
      end
    end
    return 0;
  endfunction

  function automatic bin_t bin_of(hist_row_t row_index, bank_t bank, int unsigned lane);
    channel_t channel;
    channel = channel_t'(row_index >> 4);
    return bin_t'({4'(row_index), 2'(lane), 4'(nibble_of(channel, bank))});
  endfunction

  function automatic ecc_data_t row_data(buffer_t which, bank_t bank, hist_row_t row_index);
    ecc_data_t data;
    for (int unsigned lane = 0; lane < RowLanes; lane++) begin
      data[lane*CountWidth+:CountWidth] =
          counts[which][row_index>>4][bin_of(row_index, bank, lane)];
    end
    return data;
  endfunction

  function automatic ecc_word_t encode(ecc_data_t data, buffer_t which, hist_row_t row_index);
    return {ecc_check(data, ecc_addr_of(which, row_index)), data};
  endfunction

  // Written from the code's description, not from the decoder
  function automatic void reference_decode(ecc_word_t word, ecc_addr_t addr, output ecc_data_t data,
                                           output ecc_class_e word_class,
                                           output ecc_check_t syndrome);
    syndrome = word[EccWordWidth-1:EccDataWidth] ^ ecc_check(word[EccDataWidth-1:0], addr);
    data = word[EccDataWidth-1:0];
    word_class = (syndrome == '0) ? EccClean : EccUncorrectable;
    if ($countones(syndrome) == 1) begin
      word_class = EccCorrected;
    end
    for (int unsigned i = 0; i < EccDataWidth; i++) begin
      if (syndrome == EccDataColumns[i]) begin
        data[i] = !data[i];
        word_class = EccCorrected;
      end
    end
  endfunction

  // FILL AND FAULTS
  task automatic fill(xorshift source, buffer_t which);
    int unsigned style;
    style = source.word() % 3;
    for (int unsigned channel = 0; channel < NumChannels; channel++) begin
      for (int unsigned bin = 0; bin < NumBins; bin++) begin
        unique case (style)
          0: counts[which][channel][bin] = count_t'(source.word());
          1: counts[which][channel][bin] = source.chance(80) ? '0 : count_t'(source.below(8));
          default:
          counts[which][channel][bin] = source.chance(5) ? '1 : count_t'(source.below(300));
        endcase
      end
      saturated[which][channel] = source.chance(10);
      ue[which][channel] = source.chance(3);
    end
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      for (int unsigned row_index = 0; row_index < Rows; row_index++) begin
        returned[which][bank][row_index] = encode(
            row_data(which, bank_t'(bank), hist_row_t'(row_index)), which, hist_row_t'(row_index));
        reported[which][bank][row_index] = 1'b0;
      end
    end
  endtask

  // Faults go to distinct rows of fault-free words, and address faults read one of those.
  task automatic plant(xorshift source, buffer_t which);
    bank_t bank;
    hist_row_t row_index;
    buffer_t source_buffer;
    hist_row_t source_row;
    int unsigned bit_a;
    int unsigned bit_b;
    ecc_word_t stored;
    ecc_word_t word;
    int unsigned kinds;
    kinds = SingleFlips + DoubleFlips + AddressFaults;
    for (int unsigned fault = 0; fault < kinds; fault++) begin
      do begin
        bank = bank_t'(source.below(NumBanks));
        row_index = hist_row_t'(source.below(Rows));
      end while (returned[which][bank][row_index] != encode(
          row_data(which, bank, row_index), which, row_index
      ));
      bit_a = source.below(EccWordWidth);
      if (fault < SingleFlips) begin
        u_backdoor.flip(which, bank, row_index, bit_a);
        returned[which][bank][row_index][bit_a] = !returned[which][bank][row_index][bit_a];
        planted_ce++;
      end else if (fault < SingleFlips + DoubleFlips) begin
        do bit_b = source.below(EccWordWidth); while (bit_b == bit_a);
        u_backdoor.flip(which, bank, row_index, bit_a);
        u_backdoor.flip(which, bank, row_index, bit_b);
        returned[which][bank][row_index][bit_a] = !returned[which][bank][row_index][bit_a];
        returned[which][bank][row_index][bit_b] = !returned[which][bank][row_index][bit_b];
        planted_ue++;
      end else begin
        // One or two address bits of A differ, the buffer bit included
        source_buffer = which;
        source_row = row_index;
        if (source.chance(25)) begin
          source_buffer = !which;
        end else begin
          source_row[source.below(RowWidth)] ^= 1'b1;
        end
        if (source.chance(50)) begin
          source_row[source.below(RowWidth)] ^= 1'b1;
        end
        u_backdoor.read_fault(which, bank, row_index, which ^ source_buffer,
                              row_index ^ source_row);
        u_backdoor.peek(source_buffer, bank, source_row, word);
        u_backdoor.peek(which, bank, row_index, stored);
        check(stored == returned[which][bank][row_index], "read fault changed the stored row");
        returned[which][bank][row_index] = word;
        if (source_buffer != which || source_row != row_index) begin
          planted_ue++;
        end
      end
    end
  endtask

  task automatic predict(buffer_t which);
    ecc_data_t data;
    ecc_class_e word_class;
    ecc_check_t syndrome;
    bin_t bin;
    channel_t channel;
    for (int unsigned channel_index = 0; channel_index < NumChannels; channel_index++) begin
      ue_group[which][channel_index] = ue[which][channel_index] ? 0 : Groups;
    end
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      for (int unsigned row_index = 0; row_index < Rows; row_index++) begin
        reference_decode(returned[which][bank][row_index], ecc_addr_of(which, hist_row_t'(row_index)
                         ), data, word_class, syndrome);
        expected_class[which][bank][row_index] = word_class;
        expected_syndrome[which][bank][row_index] = syndrome;
        channel = channel_t'(row_index >> 4);
        for (int unsigned lane = 0; lane < RowLanes; lane++) begin
          bin = bin_of(hist_row_t'(row_index), bank_t'(bank), lane);
          counts[which][channel][bin] = data[lane*CountWidth+:CountWidth];
        end
        bin = bin_of(hist_row_t'(row_index), bank_t'(bank), 0);
        if (word_class == EccUncorrectable && ue_group[which][channel] > int'(bin >> 2)) begin
          ue_group[which][channel] = bin >> 2;
        end
      end
    end
  endtask

  // CONSUMERS
  // Both sides must see the same beats in readout order, each exactly once.
  buffer_t order[$];
  int unsigned taken[2];
  stall_profile profile;
  bit stalls;

  function automatic readout_beat_t expected_beat(int unsigned index);
    readout_beat_t beat;
    int unsigned local_index;
    buffer_t which;
    channel_t channel;
    group_t group;
    which = order[index/Beats];
    local_index = index % Beats;
    channel = channel_t'(local_index / Groups);
    group = group_t'(local_index % Groups);
    beat = '0;
    beat.buffer = which;
    beat.channel = channel;
    beat.group = group;
    for (int unsigned lane = 0; lane < BinsPerGroup; lane++) begin
      beat.counts[lane] = counts[which][channel][{group, 2'(lane)}];
    end
    beat.saturated = saturated[which][channel];
    beat.ue = int'(group) >= ue_group[which][channel];
    beat.last_in_channel = group == group_t'(Groups - 1);
    beat.last_in_frame = local_index == Beats - 1;
    return beat;
  endfunction

  always @(negedge clk) begin
    if (profile != null) begin
      profile.enabled = stalls;
      profile.step();
      readout_ready <= profile.ready(0);
      dump_ready <= profile.ready(1);
    end
  end

  always @(posedge clk) begin
    readout_beat_t expected;
    if (rst_n) begin
      if (readout_valid && readout_ready) begin
        expected = expected_beat(taken[0]);
        check(readout === expected, $sformatf(
              "readout beat %0d is %p, expected %p", taken[0], readout, expected));
        taken[0]++;
      end
      if (dump_valid && dump_ready) begin
        expected = expected_beat(taken[1]);
        check(readout === expected, $sformatf(
              "dump beat %0d is %p, expected %p", taken[1], readout, expected));
        taken[1]++;
      end
    end
  end

  // ROW REPORTS
  always @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned lane = 0; lane < BinsPerGroup; lane++) begin
        if (ecc_read[lane].valid) begin
          reads_seen++;
          check(!reported[ecc_read[lane].buffer][ecc_read[lane].bank][ecc_read[lane].row],
                $sformatf(
                "row %0d of bank %0d reported twice", ecc_read[lane].row, ecc_read[lane].bank));
          reported[ecc_read[lane].buffer][ecc_read[lane].bank][ecc_read[lane].row] = 1'b1;
          check(
              ecc_read[lane].ecc_class == expected_class[ecc_read[lane].buffer][
                ecc_read[lane].bank][ecc_read[lane].row] && ecc_read[lane].syndrome ==
                expected_syndrome[ecc_read[lane].buffer][ecc_read[lane].bank][ecc_read[lane].row],
              $sformatf(
              "decode of buffer %0d bank %0d row %0d is %p",
              ecc_read[lane].buffer,
              ecc_read[lane].bank,
              ecc_read[lane].row,
              ecc_read[lane]
              ));
          ce_seen += ecc_read[lane].ecc_class == EccCorrected;
          ue_seen += ecc_read[lane].ecc_class == EccUncorrectable;
        end
      end
    end
  end

  // RUN
  // The faults go through the top-level backdoor module, so that it runs in both simulators.
  initial begin
    int unsigned seed;
    xorshift source;
    buffer_t first;
    longint unsigned started;
    longint unsigned cycles;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    start_checks("tb_lrp_hist_readout", 10);
    report_cycle = 1'b1;
    source = new(longint'(seed) * 64'd104729 + 64'd3);
    profile = new(source);
    stalls = 1'b0;
    start = 1'b0;
    start_buffer = '0;
    saturated = '0;
    ue = '0;
    readout_ready = 1'b1;
    dump_ready = 1'b1;
    taken = '{0, 0};
    planted_ce = 0;
    planted_ue = 0;
    reads_seen = 0;
    ce_seen = 0;
    ue_seen = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Each round reads both buffers back to back, the first round at full rate.
    for (int unsigned round = 0; round < Rounds; round++) begin
      @(negedge clk);
      stalls = round != 0;
      first  = buffer_t'(source.below(2));
      for (int unsigned which = 0; which < NumBuffers; which++) begin
        fill(source, buffer_t'(which));
      end
      fill_count++;
      @(negedge clk);
      check(all_served(fill_count, 1'b0), "fill not served by every RAM");
      for (int unsigned which = 0; which < NumBuffers; which++) begin
        plant(source, buffer_t'(which));
      end
      for (int unsigned which = 0; which < NumBuffers; which++) begin
        predict(buffer_t'(which));
      end
      order.push_back(first);
      order.push_back(!first);
      started = cycle;
      for (int unsigned index = 0; index < NumBuffers; index++) begin
        @(negedge clk);
        while (active) @(negedge clk);
        start = 1'b1;
        start_buffer = order[order.size()-NumBuffers+index];
        @(negedge clk);
        start = 1'b0;
      end
      while (taken[0] < order.size() * Beats || taken[1] < order.size() * Beats) @(negedge clk);
      cycles = cycle - started;
      if (round == 0) begin
        $display("TARGET readout cycles for two buffers: %0d, bound %0d", cycles,
                 NumBuffers * Beats + 2 * Latency);
        check(cycles <= NumBuffers * Beats + 2 * Latency, $sformatf(
              "two buffers took %0d cycles at full rate", cycles));
      end
      repeat (4) @(negedge clk);
      check(!active && !readout_valid && !dump_valid, "readout still busy after the last beat");
      clear_count++;
      @(negedge clk);
      check(all_served(clear_count, 1'b1), "clear check not served by every RAM");
    end

    check(reads_seen == Rounds * NumBuffers * NumBanks * Rows, $sformatf(
          "%0d row reads reported", reads_seen));
    check(
        ce_seen == planted_ce && ue_seen == planted_ue, $sformatf(
        "CE %0d and UE %0d reported, %0d and %0d planted", ce_seen, ue_seen, planted_ce, planted_ue
        ));
    $display("rows read %0d, CE %0d, UE %0d", reads_seen, ce_seen, ue_seen);
    finish_checks(Rounds * NumBuffers * (2 * Beats + 2 * NumBanks * Rows));
  end

endmodule
