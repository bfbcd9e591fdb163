// Testbench of lrp_bgest against the vectors of model.py.
module tb_lrp_bgest;
  import lrp_pkg::*;

  localparam int unsigned WatchdogCycles = 3_000_000;
  localparam int unsigned ResetBeats = 700;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.5 clk = ~clk;

  // DUT
  snapshot_t     [      NumBuffers-1:0] snapshots;
  shot_count_t   [      NumBuffers-1:0] shots_fired;
  logic          [OutOfWindowWidth-1:0] oow_table        [NumBuffers][NumChannels];
  buffer_t                              oow_read_buffer;
  channel_t                             oow_read_channel;
  logic          [OutOfWindowWidth-1:0] oow_read_count;
  logic                                 in_valid;
  logic                                 in_ready;
  readout_beat_t                        in_beat;
  logic                                 out_valid;
  logic                                 out_ready;
  value_beat_t                          out_beat;
  logic                                 info_valid;
  logic                                 info_ready;
  channel_info_t                        info;

  assign oow_read_count = oow_table[oow_read_buffer][oow_read_channel];

  lrp_bgest u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .snapshots_i       (snapshots),
      .shots_fired_i     (shots_fired),
      .oow_read_buffer_o (oow_read_buffer),
      .oow_read_channel_o(oow_read_channel),
      .oow_read_count_i  (oow_read_count),
      .in_valid_i        (in_valid),
      .in_ready_o        (in_ready),
      .in_i              (in_beat),
      .out_valid_o       (out_valid),
      .out_ready_i       (out_ready),
      .out_o             (out_beat),
      .info_valid_o      (info_valid),
      .info_ready_i      (info_ready),
      .info_o            (info)
  );

  // STIMULUS GENERATOR
  longint unsigned random_state;

  function automatic int unsigned next_random();
    random_state = random_state ^ (random_state << 13);
    random_state = random_state ^ (random_state >> 7);
    random_state = random_state ^ (random_state << 17);
    return int'(random_state[40:9]);
  endfunction

  function automatic bit chance(int unsigned percent);
    return next_random() % 100 < percent;
  endfunction

  // VECTORS
  typedef struct {
    int unsigned buffer;
    int unsigned shots;
    int unsigned pileup;
    int unsigned dead_time;
    int unsigned ambient_start;
    int unsigned ambient_length;
    int unsigned gate_start;
    int unsigned gate_end;
    int unsigned zoom_shift;
    int unsigned zoom;
    int unsigned channels;
    int unsigned window_valid[NumChannels][NumWindows];
    int unsigned window_start[NumChannels][NumWindows];
    int unsigned oow[NumChannels];
  } frame_t;

  frame_t        frames     [$];
  readout_beat_t beats      [$];
  value_beat_t   values     [$];
  channel_info_t infos      [$];
  int unsigned   frame_first[$];  // first beat of each frame
  int unsigned   info_last  [$];  // infos expected once a frame is done

  string         vector_dir;

  function automatic int open_vector(string name);
    int handle;
    handle = $fopen({vector_dir, "/", name}, "r");
    if (handle == 0) begin
      $fatal(1, "FAIL tb_lrp_bgest cannot open %s/%s", vector_dir, name);
    end
    return handle;
  endfunction

  task automatic read_vectors();
    int handle;
    int count;
    int fields;
    int unsigned v[11];
    handle = open_vector("config.txt");
    fields = $fscanf(handle, "%d", count);
    for (int f = 0; f < count; f++) begin
      frame_t frame;
      fields = $fscanf(
          handle,
          "%d %d %d %d %d %d %d %d %d %d %d",
          frame.buffer,
          frame.shots,
          frame.pileup,
          frame.dead_time,
          frame.ambient_start,
          frame.ambient_length,
          frame.gate_start,
          frame.gate_end,
          frame.zoom_shift,
          frame.zoom,
          frame.channels
      );
      if (fields != 11) $fatal(1, "FAIL tb_lrp_bgest config.txt frame %0d", f);
      for (int c = 0; c < NumChannels; c++) begin
        fields = $fscanf(
            handle,
            "%d %d %d %d %d",
            frame.window_valid[c][0],
            frame.window_start[c][0],
            frame.window_valid[c][1],
            frame.window_start[c][1],
            frame.oow[c]
        );
        if (fields != 5) $fatal(1, "FAIL tb_lrp_bgest config.txt channel %0d", c);
      end
      frames.push_back(frame);
    end
    $fclose(handle);

    handle = open_vector("beats.txt");
    while (!$feof(
        handle
    )) begin
      readout_beat_t beat;
      fields = $fscanf(
          handle,
          "%d %d %d %d %d %d %d %d %d %d",
          v[0],
          v[1],
          v[2],
          v[3],
          v[4],
          v[5],
          v[6],
          v[7],
          v[8],
          v[9]
      );
      if (fields == 10) begin
        beat = '0;
        beat.buffer = buffer_t'(v[0]);
        beat.channel = channel_t'(v[1]);
        beat.group = group_t'(v[2]);
        for (int lane = 0; lane < BinsPerGroup; lane++) begin
          beat.counts[lane] = count_t'(v[3+lane]);
        end
        beat.saturated = v[7][0];
        beat.last_in_channel = v[8][0];
        beat.last_in_frame = v[9][0];
        beats.push_back(beat);
      end else if (fields > 0) begin
        $fatal(1, "FAIL tb_lrp_bgest beats.txt line %0d", beats.size() + 1);
      end
    end
    $fclose(handle);

    handle = open_vector("values.txt");
    while (!$feof(
        handle
    )) begin
      value_beat_t beat;
      fields = $fscanf(
          handle,
          "%d %d %d %d %d %d %d %d %d %d",
          v[0],
          v[1],
          v[2],
          v[3],
          v[4],
          v[5],
          v[6],
          v[7],
          v[8],
          v[9]
      );
      if (fields == 10) begin
        beat = '0;
        beat.buffer = buffer_t'(v[0]);
        beat.channel = channel_t'(v[1]);
        beat.group = group_t'(v[2]);
        for (int lane = 0; lane < BinsPerGroup; lane++) begin
          beat.values[lane] = value_t'(v[3+lane]);
        end
        beat.windowed = v[7][0];
        beat.last_in_channel = v[8][0];
        beat.last_in_frame = v[9][0];
        values.push_back(beat);
      end else if (fields > 0) begin
        $fatal(1, "FAIL tb_lrp_bgest values.txt line %0d", values.size() + 1);
      end
    end
    $fclose(handle);

    handle = open_vector("infos.txt");
    while (!$feof(
        handle
    )) begin
      channel_info_t   item;
      longint unsigned ambient;
      fields = $fscanf(handle, "%d %d %d %d %d %d %d", v[0], v[1], ambient, v[3], v[4], v[5], v[6]);
      if (fields == 7) begin
        item = '0;
        item.buffer = buffer_t'(v[0]);
        item.channel = channel_t'(v[1]);
        item.ambient = ambient_t'(ambient);
        item.windowed = v[3][0];
        item.saturated = v[4][0];
        item.pileup_clamped = v[5][0];
        item.last_in_frame = v[6][0];
        infos.push_back(item);
      end else if (fields > 0) begin
        $fatal(1, "FAIL tb_lrp_bgest infos.txt line %0d", infos.size() + 1);
      end
    end
    $fclose(handle);

    count = 0;
    for (int f = 0; f < frames.size(); f++) begin
      frame_first.push_back(count);
      count += frames[f].channels * (NumBins / BinsPerGroup);
      info_last.push_back((f == 0 ? 0 : info_last[f-1]) + frames[f].channels);
    end
    if (count != beats.size() || count != values.size() || info_last[$] != infos.size()) begin
      $fatal(1, "FAIL tb_lrp_bgest vector counts disagree: %0d %0d %0d %0d", count, beats.size(),
             values.size(), infos.size());
    end
  endtask

  task automatic configure(frame_t frame);
    snapshot_t snapshot;
    snapshot                        = '0;
    snapshot.valid                  = 1'b1;
    snapshot.binning                = binning_e'(frame.zoom[0]);
    snapshot.profile.binning        = binning_e'(frame.zoom[0]);
    snapshot.profile.shots          = shot_count_t'(frame.shots);
    snapshot.profile.pileup_enable  = frame.pileup[0];
    snapshot.profile.dead_time      = DeadTimeWidth'(frame.dead_time);
    snapshot.profile.ambient_start  = bin_t'(frame.ambient_start);
    snapshot.profile.ambient_length = (BinWidth + 1)'(frame.ambient_length);
    snapshot.profile.gate_start     = tick_t'(frame.gate_start);
    snapshot.profile.gate_end       = range_t'(frame.gate_end);
    snapshot.profile.range_end      = range_t'(frame.gate_end);
    snapshot.profile.zoom_shift     = ZoomShiftWidth'(frame.zoom_shift);
    for (int c = 0; c < NumChannels; c++) begin
      for (int w = 0; w < NumWindows; w++) begin
        snapshot.windows[c][w].valid = frame.window_valid[c][w][0];
        snapshot.windows[c][w].start = tick_t'(frame.window_start[c][w]);
      end
      oow_table[frame.buffer][c] = OutOfWindowWidth'(frame.oow[c]);
    end
    snapshots[frame.buffer]   = snapshot;
    shots_fired[frame.buffer] = shot_count_t'(frame.shots);
  endtask

  // CHECKERS
  bit checking = 1'b0;
  int checks = 0;
  int errors = 0;
  int unsigned values_seen = 0;
  int unsigned infos_seen = 0;
  int unsigned lasts_seen = 0;
  logic out_stalled_q = 1'b0;
  logic info_stalled_q = 1'b0;
  value_beat_t out_held_q;
  channel_info_t info_held_q;

  always @(posedge clk) begin
    if (rst_n) begin
      // valid and payload hold until taken
      if (out_stalled_q) begin
        checks++;
        if (!out_valid || out_beat !== out_held_q) begin
          errors++;
          $error("value beat dropped or changed while stalled");
        end
      end
      if (info_stalled_q) begin
        checks++;
        if (!info_valid || info !== info_held_q) begin
          errors++;
          $error("channel info dropped or changed while stalled");
        end
      end
      out_stalled_q  <= out_valid && !out_ready;
      info_stalled_q <= info_valid && !info_ready;
      out_held_q     <= out_beat;
      info_held_q    <= info;

      if (out_valid && out_ready && checking) begin
        checks++;
        if (values_seen >= values.size()) begin
          errors++;
          $error("unexpected value beat %p", out_beat);
        end else if (out_beat !== values[values_seen]) begin
          errors++;
          $error("value beat %0d: got %p, expected %p", values_seen, out_beat, values[values_seen]);
        end
        if (out_beat.last_in_channel) begin
          lasts_seen++;
        end
        values_seen++;
      end
      if (info_valid && info_ready && checking) begin
        checks += 2;
        if (infos_seen >= infos.size()) begin
          errors++;
          $error("unexpected channel info %p", info);
        end else if (info !== infos[infos_seen]) begin
          errors++;
          $error("channel info %0d: got %p, expected %p", infos_seen, info, infos[infos_seen]);
        end
        if (lasts_seen <= infos_seen) begin
          errors++;
          $error("channel info %0d before the channel's last value beat", infos_seen);
        end
        infos_seen++;
      end
    end else begin
      out_stalled_q  <= 1'b0;
      info_stalled_q <= 1'b0;
    end
  end

  // BACKPRESSURE
  // The ready probabilities change every few hundred cycles, so long stalls and full rate both
  // occur.
  int unsigned out_percent = 100;
  int unsigned info_percent = 100;
  int unsigned gap_percent = 0;
  bit backpressure = 1'b1;

  always @(posedge clk) begin
    if (next_random() % 400 == 0) begin
      unique case (next_random() % 5)
        0: begin
          out_percent  = 100;
          info_percent = 100;
        end
        1: begin
          out_percent  = 3;
          info_percent = 100;
        end
        2: begin
          out_percent  = 100;
          info_percent = 5;
        end
        default: begin
          out_percent  = next_random() % 101;
          info_percent = next_random() % 101;
        end
      endcase
      gap_percent = (next_random() % 2 == 0) ? 0 : next_random() % 60;
    end
    out_ready  <= !backpressure || chance(out_percent);
    info_ready <= !backpressure || chance(info_percent);
  end

  // DRIVER
  // The driver changes its inputs at falling edges and learns from in_taken_q whether the rising
  // edge in between took the beat, so it never races the DUT's registers.
  logic in_taken_q = 1'b0;

  always @(posedge clk) begin
    in_taken_q <= in_valid && in_ready;
  end

  task automatic drive_beat(readout_beat_t beat);
    while (backpressure && chance(
        gap_percent
    )) begin
      in_valid = 1'b0;
      in_beat  = readout_beat_t'({$bits(readout_beat_t) {1'bx}});
      @(negedge clk);
    end
    in_valid = 1'b1;
    in_beat  = beat;
    @(negedge clk);
    while (!in_taken_q) @(negedge clk);
    in_valid = 1'b0;
  endtask

  task automatic run_frames();
    for (int f = 0; f < frames.size(); f++) begin
      // The frame two back used the same buffer, so its snapshot must stay until it is done.
      if (f >= 2) begin
        while (infos_seen < info_last[f-2]) @(posedge clk);
      end
      configure(frames[f]);
      @(negedge clk);
      for (int b = 0; b < frames[f].channels * (NumBins / BinsPerGroup); b++) begin
        drive_beat(beats[frame_first[f]+b]);
      end
    end
  endtask

  initial begin
    int unsigned seed;
    string test;
    if (!$value$plusargs("vectors=%s", vector_dir)) begin
      $fatal(1, "FAIL tb_lrp_bgest needs +vectors=DIR");
    end
    if (!$value$plusargs("bp_seed=%d", seed)) begin
      seed = 1;
    end
    random_state = longint'(seed) * 64'h9E37_79B9_7F4A_7C15 + 1;
    if (!$value$plusargs("test=%s", test)) begin
      test = "all";
    end
    backpressure = test != "fullrate";
    read_vectors();
    snapshots   = '0;
    shots_fired = '0;
    in_valid    = 1'b0;
    in_beat     = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Reset in the middle of traffic
    if (test != "fullrate") begin
      configure(frames[0]);
      @(negedge clk);
      for (int b = 0; b < ResetBeats; b++) begin
        drive_beat(beats[b]);
      end
      #0.7 rst_n = 1'b0;
      repeat (3) begin
        @(negedge clk);
        checks++;
        if (out_valid || info_valid) begin
          errors++;
          $error("outputs valid during reset");
        end
      end
      @(posedge clk);
      rst_n <= 1'b1;
      repeat (40) begin
        @(posedge clk);
        checks++;
        if (out_valid || info_valid || !in_ready) begin
          errors++;
          $error("stale output or stall after reset");
        end
      end
    end

    checking = 1'b1;
    run_frames();
    while (values_seen < values.size() || infos_seen < infos.size()) @(posedge clk);
    repeat (200) @(posedge clk);
    checks++;
    if (out_valid || info_valid) begin
      errors++;
      $error("output after the last expected item");
    end
    if (errors != 0) begin
      $display("FAIL tb_lrp_bgest %0d errors in %0d checks", errors, checks);
      $fatal(1, "FAIL tb_lrp_bgest");
    end
    $display("PASS tb_lrp_bgest %0d checks", checks);
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("FAIL tb_lrp_bgest watchdog after %0d cycles, %0d of %0d values, %0d of %0d infos",
             WatchdogCycles, values_seen, values.size(), infos_seen, infos.size());
    $fatal(1, "FAIL tb_lrp_bgest watchdog");
  end

endmodule
