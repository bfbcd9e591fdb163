module tb_lrp_hist;
  timeunit 1ns; timeprecision 1ps;

  import lrp_pkg::*;
  import tb_lrp_pkg::*;

  localparam int unsigned Rows = BankRows;
  // Cycles from a row read on a RAM port to its count on ecc_events_o, for an update and for
  // the readout
  localparam int unsigned UpdateReportLatency = 3;
  localparam int unsigned ReadoutReportLatency = 4;
  localparam int unsigned WatchdogCycles = 4_000_000;
  localparam int unsigned TargetEvents = 100_000;
  localparam int unsigned MaxReports = 10;

  typedef enum int unsigned {
    TrafficUniform,
    TrafficOneBin,
    TrafficRun,
    TrafficHazard,
    TrafficSameBank,
    TrafficWall,
    TrafficSaturate,
    TrafficOverflow,
    TrafficSparse,
    TrafficFourLanes,
    TrafficHotGaps
  } traffic_e;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.5 clk = ~clk;

  // DUT
  logic                                            boundary;
  buffer_t                                         boundary_buffer;
  hist_update_t  [  NumLanes-1:0]                  updates;
  logic                                            close_valid;
  frame_close_t                                    close;
  frame_done_t                                     frame_done;
  buffer_state_e [NumBuffers-1:0]                  buffer_state;
  logic                                            init_done;
  frame_shots_t  [NumBuffers-1:0]                  frame_shots;
  hist_counts_t  [NumBuffers-1:0]                  counts;
  readout_beat_t                                   readout;
  ecc_events_t                                     ecc_events;
  ecc_capture_t                                    ecc_capture;
  logic          [NumBuffers-1:0][NumChannels-1:0] ecc_ue_flags;
  ecc_inject_t                                     ecc_inject;
  logic                                            ecc_inject_fired;

  tb_lrp_stream_if #(
      .T(readout_beat_t)
  ) readout_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  tb_lrp_stream_if #(
      .T(readout_beat_t)
  ) dump_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign readout_if.data = readout;
  assign dump_if.data    = readout;

  lrp_hist u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .boundary_i        (boundary),
      .boundary_buffer_i (boundary_buffer),
      .updates_i         (updates),
      .close_valid_i     (close_valid),
      .close_i           (close),
      .frame_done_i      (frame_done),
      .buffer_state_o    (buffer_state),
      .init_done_o       (init_done),
      .frame_shots_o     (frame_shots),
      .counts_o          (counts),
      .readout_valid_o   (readout_if.valid),
      .readout_ready_i   (readout_if.ready),
      .dump_valid_o      (dump_if.valid),
      .dump_ready_i      (dump_if.ready),
      .readout_o         (readout),
      .ecc_events_o      (ecc_events),
      .ecc_capture_o     (ecc_capture),
      .ecc_ue_flags_o    (ecc_ue_flags),
      .ecc_inject_i      (ecc_inject),
      .ecc_inject_fired_o(ecc_inject_fired)
  );

  // RANDOM SOURCE
  // Local xorshift generators give the same stimulus in every simulator for one seed. The
  // consumers draw from their own stream, so the order in which processes wake up does not
  // matter.
  xorshift stimulus = new(64'h9E37_79B9_7F4A_7C15, 16);
  xorshift consumer = new(64'hD1B5_4A32_D192_ED03, 16);

  // SCOREBOARD STATE
  hold_monitor #(readout_beat_t) readout_hold;
  hold_monitor #(readout_beat_t) dump_hold;

  // REFERENCE HISTOGRAM
  int unsigned model_bins[NumBuffers][NumChannels][NumBins];
  bit model_saturated[NumBuffers][NumChannels];
  longint unsigned model_lost[NumBuffers];
  longint signed planted_delta[NumBuffers];  // data change of UE flips used as read
  longint unsigned accepted[NumBuffers];
  longint unsigned dropped_total[NumBuffers];
  longint unsigned lost_total[NumBuffers];
  bit expect_exact[NumBuffers];  // no drop expected, so every bin must match the model
  frame_shots_t expected_shots[NumBuffers];

  function automatic void model_clear(buffer_t buffer);
    for (int channel = 0; channel < NumChannels; channel++) begin
      model_saturated[buffer][channel] = 1'b0;
      for (int bin = 0; bin < NumBins; bin++) begin
        model_bins[buffer][channel][bin] = 0;
      end
    end
    model_lost[buffer] = 0;
    accepted[buffer] = 0;
    planted_delta[buffer] = 0;
  endfunction

  function automatic void model_event(buffer_t buffer, channel_t channel, bin_t bin);
    accepted[buffer]++;
    if (model_bins[buffer][channel][bin] < CountMax) begin
      model_bins[buffer][channel][bin]++;
    end else begin
      model_lost[buffer]++;
      model_saturated[buffer][channel] = 1'b1;
    end
  endfunction

  function automatic int unsigned bin_of_lane(bank_t bank, int unsigned row, int unsigned lane);
    channel_t channel;
    channel = channel_t'(row >> 4);
    return {4'(row), 2'(lane), bank[1:0] ^ channel[3:2], bank[3:2] ^ channel[1:0]};
  endfunction

  // A UE's data is used as read, so the model takes the flipped counts of the row
  function automatic void model_adjust(buffer_t buffer, bank_t bank, int unsigned row,
                                       ecc_word_t old_word, ecc_word_t new_word);
    for (int lane = 0; lane < RowLanes; lane++) begin
      longint signed delta;
      int unsigned   bin;
      bin = bin_of_lane(bank, row, lane);
      delta = longint'(new_word[lane*CountWidth+:CountWidth])
          - longint'(old_word[lane*CountWidth+:CountWidth]);
      model_bins[buffer][row>>4][bin] = int'(longint'(model_bins[buffer][row>>4][bin]) + delta);
      planted_delta[buffer] += delta;
    end
  endfunction

  // SHADOW SUM OF THE BANK RAMS
  // The sum of the stored data of every row of a buffer is tracked through the RAM write ports
  // and the planted flips, so the count conservation can be asserted at the moment a buffer
  // enters PROCESSING.
  longint signed shadow_sum[NumBuffers];
  longint signed shadow_delta[NumBuffers][NumBanks];
  xorshift filler = new(64'h2545_F491_4F6C_DD1D, 16);

  function automatic longint signed lane_sum(ecc_word_t word);
    longint signed total;
    total = 0;
    for (int lane = 0; lane < RowLanes; lane++) begin
      total += longint'(word[lane*CountWidth+:CountWidth]);
    end
    return total;
  endfunction

  function automatic ecc_word_t zero_word(buffer_t buffer, int unsigned row);
    return {ecc_check('0, ecc_addr_of(buffer, hist_row_t'(row))), ecc_data_t'(0)};
  endfunction

  // CODE SCOREBOARD
  // Every stored flip is followed from the RAM ports. Its first later access decides it: a used
  // read counts it as a CE or a UE in the frame of the row's buffer, a write first overwrites
  // it. An update read is unused when the row is written in the read's own cycle or the next,
  // because the update then rebuilds the row from the forwarded word. Only the RAM ports and
  // the buffer states are watched for this, never the bank pipelines.
  typedef enum int unsigned {
    FlipStored,
    FlipReadByUpdate
  } flip_state_e;

  typedef struct {
    buffer_t       buffer;
    bank_t         bank;
    int unsigned   row;
    ecc_word_t     mask;
    flip_state_e   state;
    bit            injected;
    longint signed data_delta;      // stored data sum minus the data without the flips
    bit            faulted;         // the next read returns another row's word
    ecc_check_t    fault_syndrome;
  } flip_t;

  typedef struct {
    bit          valid;
    buffer_t     buffer;
    bank_t       bank;
    int unsigned row;
    ecc_word_t   mask;
  } landing_t;

  flip_t flips[int unsigned];
  int unsigned expected_ce[longint unsigned][NumBuffers];
  int unsigned expected_ue[longint unsigned][NumBuffers];
  ecc_capture_t expected_capture[longint unsigned];
  bit expected_flags[NumBuffers][NumChannels];
  bit expected_flag_sets[logic [79:0]];  // report cycle, buffer and channel of each UE
  landing_t inject_landing;
  longint unsigned sb_cycle = 0;

  int unsigned ce_seen[NumBuffers];
  int unsigned ue_seen[NumBuffers];
  int unsigned flips_overwritten;
  int unsigned flips_counted;
  int unsigned injections_fired;
  int unsigned injections_refused;
  int unsigned shared_ue_cycles;  // report cycles with more than one UE
  bit update_read_last[NumBuffers][NumBanks];
  int unsigned update_row_last[NumBuffers][NumBanks];
  bit boundary_clear_pending[NumBuffers];

  function automatic int unsigned flip_key(buffer_t buffer, bank_t bank, int unsigned row);
    return (int'(buffer) * NumBanks + int'(bank)) * Rows + row;
  endfunction

  function automatic ecc_check_t syndrome_of_mask(ecc_word_t mask);
    ecc_check_t syndrome;
    syndrome = '0;
    for (int index = 0; index < EccDataWidth; index++) begin
      if (mask[index]) syndrome ^= EccDataColumns[index];
    end
    for (int index = 0; index < EccCheckWidth; index++) begin
      if (mask[EccDataWidth+index]) syndrome ^= ecc_check_t'(1 << index);
    end
    return syndrome;
  endfunction

  function automatic ecc_check_t syndrome_of_word(ecc_word_t word, buffer_t buffer,
                                                  int unsigned row);
    return word[EccWordWidth-1:EccDataWidth] ^
        ecc_check(word[EccDataWidth-1:0], ecc_addr_of(buffer, hist_row_t'(row)));
  endfunction

  function automatic bit row_has_flip(buffer_t buffer, bank_t bank, int unsigned row);
    return flips.exists(flip_key(buffer, bank, row));
  endfunction

  function automatic void flip_stored(buffer_t buffer, bank_t bank, int unsigned row,
                                      ecc_word_t mask, bit injected, longint signed data_delta);
    int unsigned key;
    key = flip_key(buffer, bank, row);
    if (flips.exists(key)) begin
      flips[key].mask ^= mask;
      flips[key].state = FlipStored;
      flips[key].injected |= injected;
      flips[key].data_delta += data_delta;
    end else begin
      flips[key] = '{
          buffer: buffer,
          bank: bank,
          row: row,
          mask: mask,
          state: FlipStored,
          injected: injected,
          data_delta: data_delta,
          faulted: 1'b0,
          fault_syndrome: '0
      };
    end
  endfunction

  // A read override planted while the row is quiet, as an address fault
  function automatic void fault_stored(buffer_t buffer, bank_t bank, int unsigned row,
                                       ecc_check_t syndrome, longint signed data_delta);
    flips[flip_key(
        buffer, bank, row
    )] =
    '{
        buffer: buffer,
        bank: bank,
        row: row,
        mask: '0,
        state: FlipStored,
        injected: 1'b0,
        data_delta: data_delta,
        faulted: 1'b1,
        fault_syndrome: syndrome
    };
  endfunction

  function automatic void expect_read(flip_t flip, longint unsigned report_cycle);
    int unsigned  ones;
    ecc_capture_t capture;
    ones = flip.faulted ? 2 : $countones(flip.mask);
    flips_counted++;
    if (!expected_ce.exists(report_cycle)) begin
      for (int buffer = 0; buffer < NumBuffers; buffer++) begin
        expected_ce[report_cycle][buffer] = 0;
        expected_ue[report_cycle][buffer] = 0;
      end
    end
    if (ones == 1) begin
      expected_ce[report_cycle][flip.buffer]++;
    end else if (ones == 2) begin
      expected_ue[report_cycle][flip.buffer]++;
      if (expected_ue[report_cycle][0] + expected_ue[report_cycle][1] == 2) begin
        shared_ue_cycles++;
      end
      expected_flag_sets[{report_cycle, 8'(flip.buffer), 8'(flip.row>>4)}] = 1'b1;
      capture = '{
          valid: 1'b1,
          buffer: flip.buffer,
          bank: flip.bank,
          row: hist_row_t'(flip.row),
          syndrome: flip.faulted ? flip.fault_syndrome : syndrome_of_mask(flip.mask)
      };
      if (!expected_capture.exists(
              report_cycle
          ) || {capture.bank, capture.buffer} <
              {expected_capture[report_cycle].bank, expected_capture[report_cycle].buffer}) begin
        expected_capture[report_cycle] = capture;
      end
    end else begin
      check(ones == 0, $sformatf("%0d flips in one row, which the test never plants", ones));
    end
  endfunction

  function automatic void flip_overwritten(flip_t flip);
    flips_overwritten++;
    check(!flip.faulted, "address fault overwritten before its read");
    check(!flip.injected, $sformatf(
          "injected flip in bank %0d buffer %0d row %0d overwritten before any read",
          flip.bank,
          flip.buffer,
          flip.row
          ));
  endfunction

  // One cycle of RAM port activity against the stored flips
  function automatic void follow_flips(longint unsigned now);
    int unsigned keys[$];
    foreach (flips[key]) keys.push_back(key);
    foreach (keys[index]) begin
      flip_t flip;
      bit reads;
      bit writes;
      bit readout;
      flip = flips[keys[index]];
      reads = u_dut.ram_read_enable[flip.buffer][flip.bank]
          && u_dut.ram_read_row[flip.buffer][flip.bank] == RowWidth'(flip.row);
      writes = u_dut.ram_write_enable[flip.buffer][flip.bank]
          && u_dut.ram_write_row[flip.buffer][flip.bank] == RowWidth'(flip.row);
      readout = buffer_state[flip.buffer] == BufferProcessing;
      if (flip.state == FlipReadByUpdate) begin
        if (writes) begin
          flip_overwritten(flip);
        end else begin
          expect_read(flip, now - 1 + UpdateReportLatency);
        end
        flips.delete(keys[index]);
      end else if (reads && readout) begin
        expect_read(flip, now + ReadoutReportLatency);
        flips.delete(keys[index]);
      end else if (reads && !writes) begin
        flips[keys[index]].state = FlipReadByUpdate;
      end else if (writes) begin
        flip_overwritten(flip);
        flips.delete(keys[index]);
      end
    end
  endfunction

  // INJECTION REFERENCE
  // A matching write may take the flip unless it belongs to the init sweep, or an update read
  // of its row is in this cycle or the previous one, which means a younger update is
  // rebuilding that row.
  function automatic void check_injection(longint unsigned now);
    int eligible;
    int unsigned row;
    eligible = -1;
    if (ecc_inject.armed && init_done) begin
      for (int buffer = NumBuffers - 1; buffer >= 0; buffer--) begin
        bit writes;
        bit younger;
        row = u_dut.ram_write_row[buffer][ecc_inject.bank];
        writes = u_dut.ram_write_enable[buffer][ecc_inject.bank]
            && (ecc_inject.any_row || ecc_inject.row == hist_row_t'(row));
        younger = buffer_state[buffer] != BufferProcessing
            && ((u_dut.ram_read_enable[buffer][ecc_inject.bank]
            && u_dut.ram_read_row[buffer][ecc_inject.bank] == RowWidth'(row))
            || (update_read_last[buffer][ecc_inject.bank]
            && update_row_last[buffer][ecc_inject.bank] == row));
        if (writes && !younger) begin
          eligible = buffer;
        end
        if (writes && younger) begin
          injections_refused++;
        end
      end
    end
    check(ecc_inject_fired == (eligible >= 0), $sformatf(
          "injection fired %0d, expected %0d", ecc_inject_fired, eligible >= 0));
    if (ecc_inject_fired && eligible >= 0) begin
      injections_fired++;
      if (ecc_inject_mask(ecc_inject) != '0) begin
        inject_landing = '{
            valid: 1'b1,
            buffer: buffer_t'(eligible),
            bank: ecc_inject.bank,
            row: u_dut.ram_write_row[eligible][ecc_inject.bank],
            mask: ecc_inject_mask(ecc_inject)
        };
        inject_adjust(inject_landing, u_dut.ram_write_data[eligible][ecc_inject.bank]);
      end
    end
    for (int buffer = 0; buffer < NumBuffers; buffer++) begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        update_read_last[buffer][bank] = buffer_state[buffer] != BufferProcessing
            && u_dut.ram_read_enable[buffer][bank];
        update_row_last[buffer][bank] = u_dut.ram_read_row[buffer][bank];
      end
    end
  endfunction

  // FLIP REQUESTS
  // A test posts a flip after a rising edge, and the process of that RAM stores it at the
  // following falling edge through the RAM's backdoor, so a read in the same cycle sees it.
  typedef struct {
    bit          valid;
    int unsigned row;
    ecc_word_t   mask;
    bit          adjust;      // a UE planted while the row is quiet, so the model takes its data
    bit          fault;       // read the word of source_row in place of the row, once
    int unsigned source_row;
  } flip_request_t;

  flip_request_t flip_request[NumBuffers][NumBanks];
  bit init_check_request[NumBuffers][NumBanks];

  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_shadow_bank
    for (genvar buffer = 0; buffer < NumBuffers; buffer++) begin : gen_shadow_buffer
      initial begin : random_fill
        longint signed total;
        ecc_word_t word;
        total = 0;
        for (int row = 0; row < Rows; row++) begin
          word = ecc_word_t'({filler.word(), filler.word(), filler.word()});
          u_dut.gen_bank[bank].gen_ram[buffer].u_ram.backdoor_poke(row, word);
          total += lane_sum(word);
        end
        shadow_delta[buffer][bank] = total;
        flip_request[buffer][bank].valid = 1'b0;
        init_check_request[buffer][bank] = 1'b0;
      end

      always @(posedge clk) begin
        if (u_dut.ram_write_enable[buffer][bank]) begin
          shadow_delta[buffer][bank] <= shadow_delta[buffer][bank] + lane_sum(
              u_dut.ram_write_data[buffer][bank]
          ) - lane_sum(
              u_dut.gen_bank[bank].gen_ram[buffer].u_ram.backdoor_peek(
                  u_dut.ram_write_row[buffer][bank])
          );
        end
      end

      always @(negedge clk) begin
        ecc_word_t word;
        if (flip_request[buffer][bank].valid && flip_request[buffer][bank].fault) begin
          ecc_word_t source;
          word = u_dut.gen_bank[bank].gen_ram[buffer].u_ram.backdoor_peek(
              flip_request[buffer][bank].row);
          source = u_dut.gen_bank[bank].gen_ram[buffer].u_ram.backdoor_peek(
              flip_request[buffer][bank].source_row);
          u_dut.gen_bank[bank].gen_ram[buffer].u_ram.backdoor_read_override(
              flip_request[buffer][bank].row, source);
          model_adjust(buffer_t'(buffer), bank_t'(bank), flip_request[buffer][bank].row, word,
                       source);
          fault_stored(buffer_t'(buffer), bank_t'(bank), flip_request[buffer][bank].row,
                       syndrome_of_word(source, buffer_t'(buffer), flip_request[buffer][bank].row),
                       lane_sum(word) - lane_sum(source));
          flip_request[buffer][bank].valid = 1'b0;
        end
        if (flip_request[buffer][bank].valid) begin
          word = u_dut.gen_bank[bank].gen_ram[buffer].u_ram.backdoor_peek(
              flip_request[buffer][bank].row);
          for (int index = 0; index < EccWordWidth; index++) begin
            if (flip_request[buffer][bank].mask[index]) begin
              u_dut.gen_bank[bank].gen_ram[buffer].u_ram.backdoor_flip(
                  flip_request[buffer][bank].row, index);
            end
          end
          shadow_delta[buffer][bank] += lane_sum(
              word ^ flip_request[buffer][bank].mask
          ) - lane_sum(
              word
          );
          if (flip_request[buffer][bank].adjust) begin
            model_adjust(buffer_t'(buffer), bank_t'(bank), flip_request[buffer][bank].row, word,
                         word ^ flip_request[buffer][bank].mask);
          end
          flip_stored(buffer_t'(buffer), bank_t'(bank), flip_request[buffer][bank].row,
                      flip_request[buffer][bank].mask, 1'b0, lane_sum(
                      word ^ flip_request[buffer][bank].mask) - lane_sum(word));
          flip_request[buffer][bank].valid = 1'b0;
        end
        if (init_check_request[buffer][bank]) begin
          for (int row = 0; row < Rows; row++) begin
            check(u_dut.gen_bank[bank].gen_ram[buffer].u_ram.backdoor_peek(row) == zero_word(
                  buffer_t'(buffer), row), $sformatf(
                  "bank %0d buffer %0d row %0d not the zero code word after the init sweep",
                  bank,
                  buffer,
                  row
                  ));
          end
          init_check_request[buffer][bank] = 1'b0;
        end
        if (inject_landing.valid && inject_landing.buffer == buffer_t'(buffer)
            && inject_landing.bank == bank_t'(bank)) begin
          // The landed word must differ from a clean code word by the injected mask
          word = u_dut.gen_bank[bank].gen_ram[buffer].u_ram.backdoor_peek(inject_landing.row);
          check(syndrome_of_word(word, buffer_t'(buffer), inject_landing.row) == syndrome_of_mask(
                inject_landing.mask), $sformatf(
                "injected word of bank %0d buffer %0d row %0d has the wrong syndrome",
                bank,
                buffer,
                inject_landing.row
                ));
          flip_stored(buffer_t'(buffer), bank_t'(bank), inject_landing.row, inject_landing.mask,
                      1'b1, lane_sum(word) - lane_sum(word ^ inject_landing.mask));
          inject_landing.valid = 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int buffer = 0; buffer < NumBuffers; buffer++) begin
      shadow_sum[buffer] = 0;
      for (int bank = 0; bank < NumBanks; bank++) begin
        shadow_sum[buffer] += shadow_delta[buffer][bank];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      flips.delete();
      expected_ce.delete();
      expected_ue.delete();
      expected_capture.delete();
      inject_landing.valid = 1'b0;
      for (int buffer = 0; buffer < NumBuffers; buffer++) begin
        boundary_clear_pending[buffer] = 1'b0;
        for (int channel = 0; channel < NumChannels; channel++) begin
          expected_flags[buffer][channel] = 1'b0;
        end
        for (int bank = 0; bank < NumBanks; bank++) begin
          update_read_last[buffer][bank] = 1'b0;
        end
      end
    end else begin
      // Reports of this cycle
      for (int buffer = 0; buffer < NumBuffers; buffer++) begin
        int unsigned ce;
        int unsigned ue;
        bit ok;
        if (boundary_clear_pending[buffer]) begin
          for (int channel = 0; channel < NumChannels; channel++) begin
            expected_flags[buffer][channel] = 1'b0;
          end
          boundary_clear_pending[buffer] = 1'b0;
        end
        ce = expected_ce.exists(sb_cycle) ? expected_ce[sb_cycle][buffer] : 0;
        ue = expected_ue.exists(sb_cycle) ? expected_ue[sb_cycle][buffer] : 0;
        ok = ecc_events.ce[buffer] == EccStepWidth'(ce) && ecc_events.ue[buffer] == EccStepWidth'(ue);
        check(ok, ok ? "" : $sformatf(
              "cycle %0d buffer %0d: %0d CE and %0d UE reported, %0d and %0d expected",
              sb_cycle,
              buffer,
              ecc_events.ce[buffer],
              ecc_events.ue[buffer],
              ce,
              ue
              ));
        ce_seen[buffer] += ecc_events.ce[buffer];
        ue_seen[buffer] += ecc_events.ue[buffer];
        if (ue != 0) begin
          for (int channel = 0; channel < NumChannels; channel++) begin
            if (expected_flag_sets.exists({sb_cycle, 8'(buffer), 8'(channel)})) begin
              expected_flags[buffer][channel] = 1'b1;
              expected_flag_sets.delete({sb_cycle, 8'(buffer), 8'(channel)});
            end
          end
        end
      end
      if (expected_capture.exists(sb_cycle)) begin
        check(
            ecc_capture == expected_capture[sb_cycle], $sformatf(
            "cycle %0d: capture %p, expected %p", sb_cycle, ecc_capture, expected_capture[sb_cycle]
            ));
        expected_capture.delete(sb_cycle);
      end else if (ecc_capture.valid) begin
        check(1'b0, $sformatf("cycle %0d: capture without a UE", sb_cycle));
      end
      expected_ce.delete(sb_cycle);
      expected_ue.delete(sb_cycle);
      for (int buffer = 0; buffer < NumBuffers; buffer++) begin
        bit ok;
        ok = 1'b1;
        for (int channel = 0; channel < NumChannels; channel++) begin
          ok &= ecc_ue_flags[buffer][channel] == expected_flags[buffer][channel];
        end
        check(ok, ok ? "" : $sformatf(
              "cycle %0d: UE flags of buffer %0d are %h", sb_cycle, buffer, ecc_ue_flags[buffer]));
        if (boundary && boundary_buffer == buffer_t'(buffer)) begin
          boundary_clear_pending[buffer] = 1'b1;
        end
      end

      check_conservation();
      follow_flips(sb_cycle);
      check_injection(sb_cycle);
      if (ecc_inject_fired) begin
        ecc_inject.armed <= 1'b0;
      end
    end
    sb_cycle++;
  end

  // COUNT ACCUMULATION
  always @(posedge clk) begin
    if (rst_n) begin
      for (int buffer = 0; buffer < NumBuffers; buffer++) begin
        if (boundary && boundary_buffer == buffer_t'(buffer)) begin
          dropped_total[buffer] <= longint'(counts[buffer].dropped);
          lost_total[buffer] <= longint'(counts[buffer].saturation_lost);
        end else begin
          dropped_total[buffer] <= dropped_total[buffer] + longint'(counts[buffer].dropped);
          lost_total[buffer] <= lost_total[buffer] + longint'(counts[buffer].saturation_lost);
        end
      end
    end
  end

  // STATE MONITOR
  buffer_state_e [NumBuffers-1:0] state_previous;
  logic boundary_previous;
  buffer_t boundary_buffer_previous;
  frame_done_t frame_done_previous;
  logic init_done_previous;
  int unsigned init_cycles;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_cycles <= 0;
    end else begin
      if (!init_done) begin
        init_cycles <= init_cycles + 1;
        for (int buffer = 0; buffer < NumBuffers; buffer++) begin
          check(buffer_state[buffer] != BufferFree, "buffer FREE before the init sweep ended");
        end
      end else if (init_cycles != 0) begin
        check(init_cycles == Rows, $sformatf("init sweep took %0d cycles", init_cycles));
        init_cycles <= 0;
        for (int buffer = 0; buffer < NumBuffers; buffer++) begin
          for (int bank = 0; bank < NumBanks; bank++) begin
            init_check_request[buffer][bank] = 1'b1;
          end
        end
      end
      for (int buffer = 0; buffer < NumBuffers; buffer++) begin
        if (init_done_previous && state_previous[buffer] != buffer_state[buffer]) begin
          unique case (buffer_state[buffer])
            BufferAccumulating: begin
              check(
                  state_previous[buffer] == BufferFree && boundary_previous
                    && boundary_buffer_previous == buffer_t'(buffer),
                  "ACCUMULATING without a boundary");
            end
            BufferDraining: begin
              check(state_previous[buffer] == BufferAccumulating, "DRAINING out of order");
              check(frame_shots[buffer] == expected_shots[buffer], "frame shot counts");
            end
            BufferProcessing: begin
              check(state_previous[buffer] == BufferDraining, "PROCESSING out of order");
              check(frame_shots[buffer] == expected_shots[buffer], "frame shot counts held");
            end
            BufferFree: begin
              check(
                  state_previous[buffer] == BufferProcessing && frame_done_previous.valid
                    && frame_done_previous.buffer == buffer_t'(buffer),
                  "FREE without a frame done");
            end
            default: check(1'b0, "unknown buffer state");
          endcase
        end
        if (frame_done_previous.valid && frame_done_previous.buffer == buffer_t'(buffer)) begin
          check(buffer_state[buffer] == BufferFree, "frame done did not free its buffer");
        end
        if (init_done && buffer_state[buffer] == BufferProcessing) begin
          check(frame_shots[buffer] == expected_shots[buffer],
                "frame shot counts while processing");
        end
      end
    end
    state_previous <= buffer_state;
    boundary_previous <= boundary;
    boundary_buffer_previous <= boundary_buffer;
    frame_done_previous <= frame_done;
    init_done_previous <= init_done && rst_n;
  end

  // CONSERVATION
  // Flips that no read has corrected yet are taken out of the stored sum, and the data of UEs
  // used as read is in the model.
  function automatic longint signed unread_flip_delta(buffer_t buffer);
    longint signed total;
    total = 0;
    foreach (flips[key]) begin
      if (flips[key].buffer == buffer && ($countones(
              flips[key].mask
          ) == 1 || flips[key].faulted)) begin
        total += flips[key].data_delta;
      end
    end
    return total;
  endfunction

  // Called by the scoreboard before it follows the flips of this cycle, because the readout
  // may already read the buffer in the cycle in which it shows PROCESSING.
  function automatic void check_conservation();
    for (int buffer = 0; buffer < NumBuffers; buffer++) begin
      longint signed stored;
      longint signed expected;
      if (buffer_state[buffer] == BufferProcessing && state_previous[buffer] == BufferDraining
          && init_done_previous) begin
        stored = shadow_sum[buffer] - unread_flip_delta(buffer_t'(buffer));
        expected = longint'(accepted[buffer]) + planted_delta[buffer]
            - longint'(lost_total[buffer]) - longint'(dropped_total[buffer]);
        check(stored == expected, $sformatf(
              "buffer %0d: stored counts %0d, expected %0d from the events, drops, losses and UE data",
              buffer,
              stored,
              expected
              ));
      end
    end
  endfunction

  // INJECTED UE DATA
  // A double injection into the data of an update's row is used as read at the row's next
  // read. The tests arm one only while no readout runs, so the row belongs to this frame.
  function automatic void inject_adjust(landing_t landing, ecc_word_t written);
    if ($countones(landing.mask) == 2 && landing.mask[EccDataWidth-1:0] != '0) begin
      check(buffer_state[landing.buffer] != BufferProcessing,
            "double data injection landed on a readout clear");
      model_adjust(landing.buffer, landing.bank, landing.row, written ^ landing.mask, written);
    end
  endfunction

  // READOUT CONSUMERS
  // Both sides stall at random, with long stalls now and then, and each side must see every
  // beat of a frame exactly once and in order.
  int unsigned ready_percent = 70;
  int unsigned stall_permille = 1;
  int unsigned stall_left[2];
  int unsigned beat_index[2];
  buffer_t readout_buffer_expected;
  longint unsigned readout_sum;
  int unsigned frame_done_wait;
  bit frame_done_pending;
  buffer_t frame_done_buffer;
  int unsigned frames_started;
  int unsigned frames_completed;

  function automatic void check_beat(int side, readout_beat_t beat);
    channel_t channel;
    group_t   group;
    buffer_t  buffer;
    channel = channel_t'(beat_index[side] >> GroupWidth);
    group   = group_t'(beat_index[side]);
    buffer  = readout_buffer_expected;
    check(beat.buffer == buffer, "beat buffer");
    check(beat.channel == channel && beat.group == group, $sformatf(
          "beat order: got %0d/%0d expected %0d/%0d", beat.channel, beat.group, channel, group));
    check(beat.last_in_channel == (group == group_t'('1)), "last in channel flag");
    check(beat.last_in_frame == (beat_index[side] == NumChannels * NumBins / BinsPerGroup - 1),
          "last in frame flag");
    check(beat.saturated == model_saturated[buffer][channel], $sformatf(
          "saturated flag of channel %0d", channel));
    for (int lane = 0; lane < BinsPerGroup; lane++) begin
      if (side == 0) begin
        readout_sum += longint'(beat.counts[lane]);
      end
      if (expect_exact[buffer]) begin
        check(beat.counts[lane] == count_t'(model_bins[buffer][channel][group*BinsPerGroup+lane]),
              $sformatf(
              "side %0d channel %0d bin %0d: got %0d expected %0d",
              side,
              channel,
              group * BinsPerGroup + lane,
              beat.counts[lane],
              model_bins[buffer][channel][group*BinsPerGroup+lane]
              ));
      end else begin
        check(beat.counts[lane] <= count_t'(model_bins[buffer][channel][group*BinsPerGroup+lane]),
              "bin above the model with drops");
      end
    end
    beat_index[side]++;
  endfunction

  function automatic void finish_frame();
    buffer_t buffer;
    buffer = readout_buffer_expected;
    check(
        longint'(readout_sum + lost_total[buffer] + dropped_total[buffer])
          == longint'(accepted[buffer]) + planted_delta[buffer],
        $sformatf(
        "buffer %0d: bins %0d + lost %0d + dropped %0d != accepted %0d and UE data",
        buffer,
        readout_sum,
        lost_total[buffer],
        dropped_total[buffer],
        accepted[buffer]
        ));
    if (expect_exact[buffer]) begin
      check(dropped_total[buffer] == 0, $sformatf("dropped %0d updates", dropped_total[buffer]));
      check(lost_total[buffer] == model_lost[buffer], $sformatf(
            "saturation lost %0d expected %0d", lost_total[buffer], model_lost[buffer]));
    end
    $display("frame on buffer %0d: accepted %0d, bins %0d, lost %0d, dropped %0d", buffer,
             accepted[buffer], readout_sum, lost_total[buffer], dropped_total[buffer]);
    frame_done_pending = 1'b1;
    frame_done_buffer = buffer;
    frame_done_wait = consumer.below(40);
    readout_sum = 0;
    beat_index[0] = 0;
    beat_index[1] = 0;
    readout_buffer_expected = readout_buffer_expected + buffer_t'(1);
  endfunction

  function automatic logic next_ready(int side);
    if (stall_left[side] != 0) begin
      stall_left[side]--;
      return 1'b0;
    end
    if (consumer.below(1000) < stall_permille) begin
      stall_left[side] = consumer.below(400);
    end
    return consumer.below(100) < ready_percent;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      readout_if.ready <= 1'b0;
      dump_if.ready <= 1'b0;
      frame_done <= '0;
      beat_index[0] = 0;
      beat_index[1] = 0;
      readout_sum = 0;
      readout_buffer_expected = '0;
      frame_done_pending = 1'b0;
    end else begin
      if (readout_if.valid && readout_if.ready) begin
        check_beat(0, readout);
      end
      if (dump_if.valid && dump_if.ready) begin
        check_beat(1, readout);
      end
      if (beat_index[0] == NumChannels * NumBins / BinsPerGroup
          && beat_index[1] == NumChannels * NumBins / BinsPerGroup) begin
        finish_frame();
      end

      frame_done <= '0;
      if (frame_done_pending) begin
        if (frame_done_wait == 0) begin
          frame_done <= '{
              valid: 1'b1,
              buffer: frame_done_buffer,
              point_count: '0,
              dma_error: 1'b0,
              dump_written: 1'b0,
              dump_format: DumpRaw,
              dump_cut: 1'b0,
              dump_length: '0
          };
          frame_done_pending = 1'b0;
          frames_completed++;
          model_clear(frame_done_buffer);
        end else begin
          frame_done_wait--;
        end
      end
      readout_if.ready <= next_ready(0);
      dump_if.ready <= next_ready(1);
    end
  end

  // WATCHDOG
  longint unsigned cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(WatchdogCycles)) begin
      $display("FAIL tb_lrp_hist watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  // STIMULUS
  buffer_t next_buffer;
  channel_t run_channel;
  bin_t run_bin;
  int unsigned burst_phase = 0;
  channel_t wall_order[NumChannels];
  int unsigned wall_position;
  channel_t hazard_channel[4];
  bin_t hazard_bin[4];
  int unsigned gap_left = 0;

  task automatic reset_dut(int unsigned cycles);
    rst_n <= 1'b0;
    ecc_inject.armed <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    for (int buffer = 0; buffer < NumBuffers; buffer++) begin
      model_clear(buffer_t'(buffer));
      expect_exact[buffer] = 1'b1;
    end
    next_buffer = '0;
    frames_started = 0;
    frames_completed = 0;
  endtask

  task automatic idle_inputs();
    boundary <= 1'b0;
    close_valid <= 1'b0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      updates[lane] <= '0;
    end
  endtask

  function automatic void shuffle_wall();
    for (int channel = 0; channel < NumChannels; channel++) begin
      wall_order[channel] = channel_t'(channel);
    end
    for (int channel = NumChannels - 1; channel > 0; channel--) begin
      int unsigned other;
      channel_t swap;
      other = stimulus.below(channel + 1);
      swap = wall_order[channel];
      wall_order[channel] = wall_order[other];
      wall_order[other] = swap;
    end
  endfunction

  // One cycle of lanes for a traffic kind.
  function automatic void make_lanes(traffic_e traffic, output logic [NumLanes-1:0] valid,
                                     output channel_t channel[NumLanes],
                                     output bin_t bin[NumLanes]);
    bit burst;
    int unsigned pick;
    // Bursts come every eighth cycle, so a bank gets four new addresses at most twice in 16
    // cycles and its queue never fills.
    burst_phase = burst_phase + 1;
    burst = burst_phase % 8 == 0;
    pick = stimulus.below(4);
    if (traffic == TrafficHotGaps) begin
      if (gap_left != 0) begin
        gap_left--;
      end else if (stimulus.below(100) < 6) begin
        gap_left = 1 + stimulus.below(4);
      end
    end
    for (int lane = 0; lane < NumLanes; lane++) begin
      valid[lane] = 1'b1;
      channel[lane] = channel_t'(stimulus.word());
      bin[lane] = bin_t'(stimulus.word());
      unique case (traffic)
        TrafficUniform: begin
        end
        TrafficOneBin: begin
          channel[lane] = run_channel;
          bin[lane] = run_bin;
        end
        TrafficRun: begin
          // One update a cycle on one bin, so only in-flight combining can keep up.
          valid[lane] = lane == 0;
          channel[lane] = run_channel;
          bin[lane] = run_bin;
        end
        TrafficHazard: begin
          // Up to one address a cycle out of four that share a bank, in random runs, which
          // exercises merging and forwarding. Further lanes repeat lane 0 and combine with it.
          valid[lane] = (lane == 0) ? stimulus.below(100) < 90 : stimulus.below(100) < 30;
          channel[lane] = hazard_channel[pick];
          bin[lane] = hazard_bin[pick];
        end
        TrafficSameBank: begin
          // Four bins of one channel that share a bank, in one cycle out of eight.
          valid[lane] = burst;
          channel[lane] = run_channel;
          bin[lane] = bin_t'({6'(lane * 16 + stimulus.below(16)), run_bin[3:0]});
        end
        TrafficWall: begin
          channel[lane] = wall_order[wall_position];
          bin[lane] = run_bin;
          wall_position++;
          if (wall_position == NumChannels) begin
            wall_position = 0;
            shuffle_wall();
          end
        end
        TrafficSaturate: begin
          // Two bins of one bank pass the maximum count with merged increments of 1 to 8.
          valid[lane] = stimulus.below(100) < 80;
          channel[lane] = hazard_channel[0];
          bin[lane] = hazard_bin[pick&1];
        end
        TrafficOverflow: begin
          // Every lane hits one bank at a new address, four times the bank's service rate.
          channel[lane] = run_channel;
          bin[lane] = bin_t'({6'(lane * 16 + stimulus.below(16)), run_bin[3:0]});
        end
        TrafficSparse: begin
          valid[lane] = stimulus.below(100) < 10;
        end
        TrafficFourLanes: begin
          // Every event of a cycle on one bin, which steps over the four lanes of one row
          channel[lane] = run_channel;
          bin[lane] = bin_t'({run_bin[9:6], 2'(burst_phase), run_bin[3:0]});
        end
        TrafficHotGaps: begin
          // One bin at four events a cycle with short pauses, in which an armed injection on
          // the row can fire
          valid[lane] = gap_left == 0;
          channel[lane] = run_channel;
          bin[lane] = run_bin;
        end
        default: begin
        end
      endcase
    end
  endfunction

  task automatic start_frame(output buffer_t buffer, input bit exact);
    buffer = next_buffer;
    next_buffer = next_buffer + buffer_t'(1);
    @(posedge clk);
    while (!(init_done && buffer_state[buffer] == BufferFree)) begin
      @(posedge clk);
    end
    boundary <= 1'b1;
    boundary_buffer <= buffer;
    expect_exact[buffer] = exact;
    frames_started++;
    @(posedge clk);
    boundary <= 1'b0;
  endtask

  task automatic send_traffic(buffer_t buffer, traffic_e traffic, int unsigned cycles,
                              bit stop = 1'b1);
    logic [NumLanes-1:0] valid;
    channel_t channel[NumLanes];
    bin_t bin[NumLanes];
    for (int unsigned cycle_index = 0; cycle_index < cycles; cycle_index++) begin
      make_lanes(traffic, valid, channel, bin);
      for (int lane = 0; lane < NumLanes; lane++) begin
        updates[lane] <= '{
            valid: valid[lane],
            buffer: buffer,
            cfg_id: cfg_id_t'(buffer + 1),
            channel: channel[lane],
            bin: bin[lane]
        };
        if (valid[lane]) begin
          model_event(buffer, channel[lane], bin[lane]);
        end
      end
      @(posedge clk);
    end
    if (stop) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        updates[lane] <= '0;
      end
    end
  endtask

  // Eight different counts and complete bits from one stimulus word, so the stimulus that
  // follows is the same as with a single count
  function automatic frame_shots_t shots_of(int unsigned word);
    frame_shots_t shots;
    for (int s = 0; s < NumShifts; s++) begin
      shots.fired[s] = shot_count_t'((word * (2 * s + 1) + s * 32'h9E37_79B9) >> (s * 2));
    end
    shots.complete = word[31:24] ^ word[7:0];
    return shots;
  endfunction

  task automatic end_frame(buffer_t buffer);
    frame_shots_t shots;
    shots = shots_of(stimulus.word());
    expected_shots[buffer] = shots;
    close_valid <= 1'b1;
    close <= '{buffer: buffer, shots: shots};
    @(posedge clk);
    close_valid <= 1'b0;
  endtask

  task automatic run_frame(traffic_e traffic, int unsigned cycles, bit exact);
    buffer_t buffer;
    start_frame(buffer, exact);
    send_traffic(buffer, traffic, cycles);
    end_frame(buffer);
  endtask

  task automatic wait_all_done();
    while (frames_completed != frames_started) begin
      @(posedge clk);
    end
  endtask

  task automatic measure(string name, traffic_e traffic, int unsigned cycles);
    buffer_t buffer;
    longint unsigned events;
    start_frame(buffer, 1'b1);
    send_traffic(buffer, traffic, cycles);
    events = accepted[buffer];
    end_frame(buffer);
    repeat (20) @(posedge clk);
    $display("TARGET %s: %0d events at four per cycle, %0d dropped", name, events,
             dropped_total[buffer]);
    check(events >= longint'(TargetEvents), $sformatf("%s sent only %0d events", name, events));
    check(dropped_total[buffer] == 0, $sformatf("%s dropped %0d events", name, dropped_total[buffer]
          ));
  endtask

  function automatic void pick_hazard_set();
    run_channel = channel_t'(stimulus.word());
    run_bin = bin_t'(stimulus.word());
    // Same bank for every pair: keep bin[3:0] ^ channel[3:0] fixed.
    for (int index = 0; index < 4; index++) begin
      hazard_channel[index] = channel_t'({2'(stimulus.word()), run_channel[3:0]});
      hazard_bin[index] = bin_t'({6'(stimulus.word()), run_bin[3:0]});
    end
  endfunction

  // SUB-TESTS
  task automatic test_random();
    measure("uniform random bins", TrafficUniform, TargetEvents / NumLanes);
  endtask

  task automatic test_one_bin();
    pick_hazard_set();
    measure("every event on one bin", TrafficOneBin, TargetEvents / NumLanes);
  endtask

  task automatic test_wall();
    pick_hazard_set();
    shuffle_wall();
    wall_position = 0;
    measure("all channels on one bin", TrafficWall, TargetEvents / NumLanes);
  endtask

  task automatic test_run();
    pick_hazard_set();
    run_frame(TrafficRun, 5000, 1'b1);
    pick_hazard_set();
    run_frame(TrafficHazard, 20000, 1'b1);
  endtask

  task automatic test_same_bank();
    pick_hazard_set();
    run_frame(TrafficSameBank, 4000, 1'b1);
  endtask

  task automatic test_saturation();
    buffer_t buffer;
    pick_hazard_set();
    start_frame(buffer, 1'b1);
    send_traffic(buffer, TrafficSaturate, 50000);
    send_traffic(buffer, TrafficUniform, 2000);
    end_frame(buffer);
  endtask

  task automatic test_overflow();
    pick_hazard_set();
    run_frame(TrafficOverflow, 400, 1'b0);
  endtask

  task automatic test_backpressure();
    ready_percent  = 30;
    stall_permille = 5;
    run_frame(TrafficUniform, 3000, 1'b1);
    run_frame(TrafficSparse, 3000, 1'b1);
    wait_all_done();
    ready_percent  = 70;
    stall_permille = 1;
  endtask

  task automatic test_overlap();
    // Frames back to back, so each close and drain overlaps the next buffer's accumulation.
    for (int frame = 0; frame < 4; frame++) begin
      run_frame(TrafficUniform, 500 + stimulus.below(3000), 1'b1);
    end
  endtask

  task automatic test_edges();
    buffer_t buffer;
    // A frame with no update at all still closes, drains and reads out.
    run_frame(TrafficUniform, 0, 1'b1);
    // Updates only in the cycle before the close, onto an empty pipeline and an idle readout.
    for (int frame = 0; frame < 4; frame++) begin
      wait_all_done();
      start_frame(buffer, 1'b1);
      repeat (30) @(posedge clk);
      pick_hazard_set();
      send_traffic(buffer, (frame % 2 == 0) ? TrafficOverflow : TrafficOneBin, 1);
      end_frame(buffer);
    end
  endtask

  task automatic test_reset();
    buffer_t buffer;
    start_frame(buffer, 1'b1);
    send_traffic(buffer, TrafficUniform, 3000, 1'b0);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    idle_inputs();
    reset_dut(2);
    // Armed while the init sweep runs, so it must wait for the first update of its bank
    arm_injection(bank_t'(stimulus.below(NumBanks)), 0, 1'b1, 1'b0, stimulus.below(EccWordWidth),
                  0);
    run_frame(TrafficUniform, 2000, 1'b1);
    wait_injection(5000, "armed during the init sweep");
  endtask

  // FLIP PLANTER
  // While enabled, single flips are planted at random times, half of them into the hot row of
  // the accumulating buffer, where most land between an update's read and its write.
  int unsigned flip_permille = 0;
  buffer_t hot_buffer;
  xorshift planter = new(64'h6A09_E667_F3BC_C908, 16);  // own stream, see RANDOM SOURCE

  function automatic bank_t hot_bank();
    return bank_of(run_channel, run_bin);
  endfunction

  function automatic int unsigned hot_row();
    return addr_of(run_channel, run_bin) >> RowLaneWidth;
  endfunction

  function automatic bit post_flip(buffer_t buffer, bank_t bank, int unsigned row, ecc_word_t mask,
                                   bit adjust);
    if (flip_request[buffer][bank].valid || row_has_flip(buffer, bank, row)) begin
      return 1'b0;
    end
    flip_request[buffer][bank] = '{
        valid: 1'b1,
        row: row,
        mask: mask,
        adjust: adjust,
        fault: 1'b0,
        source_row: 0
    };
    return 1'b1;
  endfunction

  function automatic bit post_fault(buffer_t buffer, bank_t bank, int unsigned row,
                                    int unsigned source_row);
    if (flip_request[buffer][bank].valid || row_has_flip(
            buffer, bank, row
        ) || row_has_flip(
            buffer, bank, source_row
        )) begin
      return 1'b0;
    end
    flip_request[buffer][bank] = '{
        valid: 1'b1,
        row: row,
        mask: '0,
        adjust: 1'b1,
        fault: 1'b1,
        source_row: source_row
    };
    return 1'b1;
  endfunction

  function automatic ecc_word_t one_bit(int unsigned index);
    ecc_word_t mask;
    mask = '0;
    mask[index] = 1'b1;
    return mask;
  endfunction

  always @(posedge clk) begin
    if (rst_n && init_done && flip_permille != 0 && planter.below(1000) < flip_permille) begin
      if (planter.below(2) == 0) begin
        void'(post_flip(hot_buffer, hot_bank(), hot_row(), one_bit(planter.below(EccWordWidth)),
                        1'b0));
      end else begin
        void'(post_flip(
            buffer_t'(planter.below(
                NumBuffers
            )),
            bank_t'(planter.below(
                NumBanks
            )),
            planter.below(
                Rows
            ),
            one_bit(
                planter.below(EccWordWidth)
            ),
            1'b0
        ));
      end
    end
  end

  // INJECTION DRIVER
  // The testbench stands in for the register file: it arms the fields, and the scoreboard
  // clears ARMED in the cycle after the fire.
  task automatic arm_injection(bank_t bank, int unsigned row, bit any_row, bit double_bit,
                               int unsigned bit_a, int unsigned bit_b);
    ecc_inject <= '{
        armed: 1'b1,
        double_bit: double_bit,
        bit_a: EccBitWidth'(bit_a),
        bit_b: EccBitWidth'(bit_b),
        bank: bank,
        row: hist_row_t'(row),
        any_row: any_row
    };
    @(posedge clk);
  endtask

  task automatic wait_injection(int unsigned limit, string what);
    int unsigned waited;
    waited = 0;
    while (ecc_inject.armed && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(!ecc_inject.armed, $sformatf("%s: injection still armed after %0d cycles", what, limit));
  endtask

  // Injection bits of a double that the model can follow: check bits, or low count bits, so a
  // count used as read cannot pass the maximum in these frames
  function automatic int unsigned model_safe_bit();
    if (stimulus.below(2) == 0) begin
      return EccDataWidth + stimulus.below(EccCheckWidth);
    end
    return stimulus.below(RowLanes) * CountWidth + stimulus.below(12);
  endfunction

  // ECC SUB-TESTS
  task automatic test_four_lanes();
    pick_hazard_set();
    measure("one bin a cycle over the four lanes of a row", TrafficFourLanes,
            TargetEvents / NumLanes);
  endtask

  // Both hot patterns again with planted flips, and with an injection armed on the hot row,
  // which must wait for the row's last update of the frame, then uniform bins with flips.
  task automatic test_hot_flips();
    int unsigned counted;
    int unsigned overwritten;
    counted = flips_counted;
    overwritten = flips_overwritten;
    for (int pass = 0; pass < 2; pass++) begin
      wait_all_done();
      pick_hazard_set();
      hot_buffer = next_buffer;
      arm_injection(hot_bank(), hot_row(), 1'b0, 1'b0, stimulus.below(EccWordWidth), 0);
      flip_permille = 50;
      measure(
          pass == 0 ? "one bin with flips and an injection"
              : "four lanes with flips and an injection",
          pass == 0 ? TrafficOneBin : TrafficFourLanes, TargetEvents / NumLanes);
      flip_permille = 0;
      wait_injection(2000, "hot row");
    end
    wait_all_done();
    flip_permille = 50;
    measure("uniform random bins with flips", TrafficUniform, TargetEvents / NumLanes);
    flip_permille = 0;
    wait_all_done();
    $display("hot rows: %0d flips counted, %0d overwritten in flight", flips_counted - counted,
             flips_overwritten - overwritten);
    check(flips_counted > counted, "no planted flip on the hot rows was read");
    check(flips_overwritten > overwritten, "no planted flip landed on an update in flight");
  endtask

  task automatic test_flips();
    // Random flips into both buffers at random times under random traffic, with overlapping
    // frames, so flips meet updates, the readout and FREE buffers.
    flip_permille = 20;
    for (int frame = 0; frame < 6; frame++) begin
      pick_hazard_set();
      hot_buffer = next_buffer;
      run_frame(
          (frame % 3 == 0) ? TrafficHazard : (frame % 3 == 1) ? TrafficUniform : TrafficFourLanes,
          2000 + stimulus.below(3000), 1'b1);
    end
    wait_all_done();
    flip_permille = 0;
  endtask

  task automatic test_double();
    // Double flips and address faults planted while the buffer is quiet, so the model can take
    // the counts as read. The hot row is met by an update first, the other rows by updates or
    // the readout.
    buffer_t buffer;
    int unsigned planted;
    int unsigned ue_before;
    int unsigned shared_before;
    wait_all_done();
    shared_before = shared_ue_cycles;
    pick_hazard_set();
    ue_before = ue_seen[0] + ue_seen[1];
    start_frame(buffer, 1'b1);
    send_traffic(buffer, TrafficUniform, 1500);
    repeat (40) @(posedge clk);
    check(post_flip(buffer, hot_bank(), hot_row(), one_bit(3) | one_bit(EccDataWidth + 5), 1'b1),
          "hot row busy in a quiet buffer");
    repeat (2) @(posedge clk);
    send_traffic(buffer, TrafficOneBin, 20);
    repeat (40) @(posedge clk);
    planted = 1;

    while (planted < 22) begin
      bank_t bank;
      int unsigned row;
      int unsigned bit_a;
      int unsigned bit_b;
      bank  = bank_t'(stimulus.below(NumBanks));
      row   = stimulus.below(Rows);
      bit_a = stimulus.below(EccWordWidth);
      bit_b = stimulus.below(EccWordWidth);
      if (bit_a != bit_b && post_flip(
              buffer, bank, row, one_bit(bit_a) | one_bit(bit_b), 1'b1
          )) begin
        planted++;
      end
      @(posedge clk);
    end
    repeat (2) @(posedge clk);
    send_traffic(buffer, TrafficUniform, 1500);
    repeat (40) @(posedge clk);
    // Two UEs in one readout cycle: one row in two banks that the readout reads together,
    // planted after the last update
    begin
      int unsigned row;
      bank_t low_bank;
      row = stimulus.below(Rows);
      low_bank = bank_t'({2'd1, 2'(stimulus.below(4))});
      if (post_flip(buffer, low_bank + bank_t'(4), row, one_bit(7) | one_bit(40), 1'b1)) begin
        planted++;
      end
      if (post_flip(buffer, low_bank, row, one_bit(EccDataWidth) | one_bit(20), 1'b1)) begin
        planted++;
      end
      @(posedge clk);
    end

    // Address faults: a read returns the word of a row one or two row bits away
    for (int fault = 0; fault < 4; fault++) begin
      int unsigned row;
      int unsigned source_row;
      int unsigned first_bit;
      int unsigned second_bit;
      row = stimulus.below(Rows);
      first_bit = stimulus.below(RowWidth);
      second_bit = (first_bit + 1 + stimulus.below(RowWidth - 1)) % RowWidth;
      source_row = row ^ (1 << first_bit);
      if (fault % 2 == 1) begin
        source_row = source_row ^ (1 << second_bit);
      end
      if (source_row != row && post_fault(
              buffer, bank_t'(stimulus.below(NumBanks)), row, source_row
          )) begin
        planted++;
      end
      @(posedge clk);
    end
    end_frame(buffer);
    wait_all_done();
    check(ue_seen[0] + ue_seen[1] - ue_before == planted, $sformatf(
          "%0d UEs for %0d planted double flips", ue_seen[0] + ue_seen[1] - ue_before, planted));
    check(shared_ue_cycles > shared_before, "no cycle with two UEs for the capture to choose from");
  endtask

  task automatic test_inject();
    // Injections on the hot row between bursts, single and double and for any row, then one on
    // a readout clear, which the next frame's first access of the row counts.
    buffer_t buffer;
    int unsigned fired;
    wait_all_done();
    pick_hazard_set();
    fired = injections_fired;
    hot_buffer = next_buffer;
    start_frame(buffer, 1'b1);
    fork
      send_traffic(buffer, TrafficHotGaps, 10000);
      begin
        for (int shot = 0; shot < 24; shot++) begin
          bit double_bit;
          int unsigned bit_a;
          int unsigned bit_b;
          repeat (20 + stimulus.below(300)) @(posedge clk);
          double_bit = shot % 3 == 1;
          bit_a = double_bit ? model_safe_bit() : stimulus.below(EccWordWidth + 8);
          bit_b = model_safe_bit();
          arm_injection(hot_bank(), hot_row(), shot % 4 == 3, double_bit, bit_a, bit_b);
          wait_injection(2000, "hot row between bursts");
        end
      end
    join
    end_frame(buffer);
    check(injections_fired - fired >= 24, "fewer fires than injections");
    repeat (300) @(posedge clk);
    arm_injection(bank_t'(stimulus.below(NumBanks)), 0, 1'b1, 1'b0, stimulus.below(EccWordWidth),
                  0);
    wait_injection(20000, "readout clear");
    wait_all_done();
    run_frame(TrafficUniform, 3000, 1'b1);
    wait_all_done();
  endtask

  // MAIN
  string test_name;
  int unsigned seed;

  initial begin
    start_checks("tb_lrp_hist", MaxReports);
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "all";
    end
    if ($value$plusargs("seed=%d", seed)) begin
      stimulus.state ^= (longint'(seed) << 20) ^ longint'(seed);
      consumer.state ^= (longint'(seed) << 24) ^ (longint'(seed) << 3);
      void'(stimulus.word());
      void'(consumer.word());
      planter.state ^= (longint'(seed) << 28) ^ (longint'(seed) << 5);
      void'(planter.word());
    end
    readout_hold = new(readout_if, "readout beat");
    dump_hold = new(dump_if, "dump beat");
    fork
      readout_hold.run();
      dump_hold.run();
    join_none
    idle_inputs();
    frame_done_buffer = '0;
    boundary_buffer = '0;
    close = '0;
    ecc_inject = '0;
    for (int buffer = 0; buffer < NumBuffers; buffer++) begin
      ce_seen[buffer] = 0;
      ue_seen[buffer] = 0;
      expected_shots[buffer] = '0;
      dropped_total[buffer] = 0;
      lost_total[buffer] = 0;
    end
    reset_dut(4);

    if (test_name == "all" || test_name == "random") test_random();
    if (test_name == "all" || test_name == "one_bin") test_one_bin();
    if (test_name == "all" || test_name == "wall") test_wall();
    if (test_name == "all" || test_name == "run") test_run();
    if (test_name == "all" || test_name == "same_bank") test_same_bank();
    if (test_name == "all" || test_name == "saturation") test_saturation();
    if (test_name == "all" || test_name == "overlap") test_overlap();
    if (test_name == "all" || test_name == "backpressure") test_backpressure();
    if (test_name == "all" || test_name == "edges") test_edges();
    if (test_name == "all" || test_name == "overflow") test_overflow();
    if (test_name == "all" || test_name == "ecc" || test_name == "four_lanes") test_four_lanes();
    if (test_name == "all" || test_name == "ecc" || test_name == "hot_flips") test_hot_flips();
    if (test_name == "all" || test_name == "ecc" || test_name == "flips") test_flips();
    if (test_name == "all" || test_name == "ecc" || test_name == "double") test_double();
    if (test_name == "all" || test_name == "ecc" || test_name == "inject") test_inject();
    wait_all_done();
    if (test_name == "all" || test_name == "reset") test_reset();
    wait_all_done();
    repeat (10) @(posedge clk);

    check(frames_completed > 0, "no frame completed");
    $display(
        "code: CE %0d and %0d, UE %0d and %0d, flips %0d read and %0d overwritten, %0d injections fired, %0d refusals",
        ce_seen[0], ce_seen[1], ue_seen[0], ue_seen[1], flips_counted, flips_overwritten,
        injections_fired, injections_refused);
    finish_checks();
  end

endmodule
