module tb_lrp_hist;
  timeunit 1ns; timeprecision 1ps;

  import lrp_pkg::*;
  import tb_lrp_pkg::*;

  localparam int unsigned Depth = BankDepth;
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
    TrafficSparse
  } traffic_e;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.5 clk = ~clk;

  // DUT
  logic                           boundary;
  buffer_t                        boundary_buffer;
  hist_update_t  [  NumLanes-1:0] updates;
  logic                           close_valid;
  frame_close_t                   close;
  frame_done_t                    frame_done;
  buffer_state_e [NumBuffers-1:0] buffer_state;
  logic                           init_done;
  frame_shots_t  [NumBuffers-1:0] frame_shots;
  hist_counts_t  [NumBuffers-1:0] counts;
  readout_beat_t                  readout;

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
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .boundary_i       (boundary),
      .boundary_buffer_i(boundary_buffer),
      .updates_i        (updates),
      .close_valid_i    (close_valid),
      .close_i          (close),
      .frame_done_i     (frame_done),
      .buffer_state_o   (buffer_state),
      .init_done_o      (init_done),
      .frame_shots_o    (frame_shots),
      .counts_o         (counts),
      .readout_valid_o  (readout_if.valid),
      .readout_ready_i  (readout_if.ready),
      .dump_valid_o     (dump_if.valid),
      .dump_ready_i     (dump_if.ready),
      .readout_o        (readout)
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
    accepted[buffer]   = 0;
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

  // SHADOW SUM OF THE BANK RAMS
  // The sum of every word of a buffer is tracked through the RAM write ports, so the count
  // conservation can be asserted at the moment a buffer enters PROCESSING.
  longint signed shadow_sum  [NumBuffers];
  longint signed shadow_delta[NumBuffers] [NumBanks];

  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_shadow_bank
    for (genvar buffer = 0; buffer < NumBuffers; buffer++) begin : gen_shadow_buffer
      initial begin : random_fill
        longint signed total;
        total = 0;
        for (int addr = 0; addr < Depth; addr++) begin
          u_dut.gen_bank[bank].gen_ram[buffer].u_ram.memory_q[addr] = count_t'(stimulus.word());
          total += longint'(u_dut.gen_bank[bank].gen_ram[buffer].u_ram.memory_q[addr]);
        end
        shadow_delta[buffer][bank] = total;
      end

      always @(posedge clk) begin
        if (u_dut.ram_write_enable[buffer][bank]) begin
          shadow_delta[buffer][bank] <= shadow_delta[buffer][bank]
              + longint'(u_dut.ram_write_data[buffer][bank])
              - longint'(u_dut.gen_bank[bank].gen_ram[buffer].u_ram.memory_q[
                  u_dut.ram_write_addr[buffer][bank]]);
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

  // CONSERVATION
  for (genvar buffer = 0; buffer < NumBuffers; buffer++) begin : gen_conservation
    ConservedAtProcessing :
    assert property (@(posedge clk) disable iff (!rst_n)
        buffer_state[buffer] == BufferProcessing
        && $past(
        buffer_state[buffer]
    ) == BufferDraining |-> longint'(accepted[buffer]) ==
        shadow_sum[buffer] + longint'(lost_total[buffer]) + longint'(dropped_total[buffer]))
    else
      $error("accepted events differ from bins plus saturation plus drops in buffer %0d", buffer);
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
        check(init_cycles == Depth, $sformatf("init sweep took %0d cycles", init_cycles));
        init_cycles <= 0;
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
    check(readout_sum + lost_total[buffer] + dropped_total[buffer] == accepted[buffer], $sformatf(
          "buffer %0d: bins %0d + lost %0d + dropped %0d != accepted %0d",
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

  task automatic reset_dut(int unsigned cycles);
    rst_n <= 1'b0;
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
    run_frame(TrafficUniform, 2000, 1'b1);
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
    for (int buffer = 0; buffer < NumBuffers; buffer++) begin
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
    wait_all_done();
    if (test_name == "all" || test_name == "reset") test_reset();
    wait_all_done();
    repeat (10) @(posedge clk);

    check(frames_completed > 0, "no frame completed");
    finish_checks();
  end

endmodule
