// Testbench of lrp_mf against the vectors of model.py.
module tb_lrp_mf;
  import lrp_pkg::*;

  localparam int unsigned WatchdogCycles = 2_000_000;
  localparam int unsigned ResetBeats = 500;
  localparam int unsigned GroupsPerChannel = NumBins / BinsPerGroup;
  localparam int unsigned MaxInfoDelay = 60;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.5 clk = ~clk;

  // DUT
  snapshot_t      [NumBuffers-1:0] snapshots;
  logic                            in_valid;
  logic                            in_ready;
  value_beat_t                     in_beat;
  logic                            in_info_valid;
  logic                            in_info_ready;
  channel_info_t                   in_info;
  logic                            out_valid;
  logic                            out_ready;
  filtered_beat_t                  out_beat;
  logic                            info_valid;
  logic                            info_ready;
  channel_info_t                   info;

  lrp_mf u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .snapshots_i (snapshots),
      .in_valid_i  (in_valid),
      .in_ready_o  (in_ready),
      .in_i        (in_beat),
      .info_valid_i(in_info_valid),
      .info_ready_o(in_info_ready),
      .info_i      (in_info),
      .out_valid_o (out_valid),
      .out_ready_i (out_ready),
      .out_o       (out_beat),
      .info_valid_o(info_valid),
      .info_ready_i(info_ready),
      .info_o      (info)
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
    int unsigned length;
    int unsigned centre;
    int unsigned channels;
    int          taps[MaxTaps];
  } frame_t;

  frame_t         frames     [$];
  value_beat_t    beats      [$];
  filtered_beat_t expected   [$];
  channel_info_t  infos      [$];
  int unsigned    frame_first[$];
  int unsigned    info_last  [$];
  string          vector_dir;

  function automatic int open_vector(string name);
    int handle;
    handle = $fopen({vector_dir, "/", name}, "r");
    if (handle == 0) begin
      $fatal(1, "FAIL tb_lrp_mf cannot open %s/%s", vector_dir, name);
    end
    return handle;
  endfunction

  task automatic read_beats(string name, bit filtered);
    int handle;
    int fields;
    longint v[10];
    handle = open_vector(name);
    while (!$feof(
        handle
    )) begin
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
        if (filtered) begin
          filtered_beat_t beat;
          beat = '0;
          beat.buffer = buffer_t'(v[0]);
          beat.channel = channel_t'(v[1]);
          beat.group = group_t'(v[2]);
          for (int lane = 0; lane < BinsPerGroup; lane++) begin
            beat.values[lane] = filtered_t'(v[3+lane]);
          end
          beat.windowed = v[7][0];
          beat.last_in_channel = v[8][0];
          beat.last_in_frame = v[9][0];
          expected.push_back(beat);
        end else begin
          value_beat_t beat;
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
          beats.push_back(beat);
        end
      end else if (fields > 0) begin
        $fatal(1, "FAIL tb_lrp_mf %s malformed", name);
      end
    end
    $fclose(handle);
  endtask

  task automatic read_vectors();
    int handle;
    int count;
    int fields;
    longint v[7];
    handle = open_vector("config.txt");
    fields = $fscanf(handle, "%d", count);
    for (int f = 0; f < count; f++) begin
      frame_t frame;
      fields =
          $fscanf(handle, "%d %d %d %d", frame.buffer, frame.length, frame.centre, frame.channels);
      if (fields != 4) $fatal(1, "FAIL tb_lrp_mf config.txt frame %0d", f);
      for (int tap = 0; tap < MaxTaps; tap++) begin
        fields = $fscanf(handle, "%d", frame.taps[tap]);
        if (fields != 1) $fatal(1, "FAIL tb_lrp_mf config.txt taps of frame %0d", f);
      end
      frames.push_back(frame);
    end
    $fclose(handle);

    read_beats("values.txt", 1'b0);
    read_beats("filtered.txt", 1'b1);

    handle = open_vector("infos.txt");
    while (!$feof(
        handle
    )) begin
      channel_info_t item;
      fields = $fscanf(handle, "%d %d %d %d %d %d %d", v[0], v[1], v[2], v[3], v[4], v[5], v[6]);
      if (fields == 7) begin
        item = '0;
        item.buffer = buffer_t'(v[0]);
        item.channel = channel_t'(v[1]);
        item.ambient = ambient_t'(v[2]);
        item.windowed = v[3][0];
        item.saturated = v[4][0];
        item.pileup_clamped = v[5][0];
        item.last_in_frame = v[6][0];
        infos.push_back(item);
      end else if (fields > 0) begin
        $fatal(1, "FAIL tb_lrp_mf infos.txt malformed");
      end
    end
    $fclose(handle);

    count = 0;
    for (int f = 0; f < frames.size(); f++) begin
      frame_first.push_back(count);
      count += frames[f].channels * GroupsPerChannel;
      info_last.push_back((f == 0 ? 0 : info_last[f-1]) + frames[f].channels);
    end
    if (count != beats.size() || count != expected.size() || info_last[$] != infos.size()) begin
      $fatal(1, "FAIL tb_lrp_mf vector counts disagree");
    end
  endtask

  task automatic configure(frame_t frame);
    snapshot_t snapshot;
    snapshot = '0;
    snapshot.valid = 1'b1;
    snapshot.kernel_meta.length = 5'(frame.length);
    snapshot.kernel_meta.centre = TapIndexWidth'(frame.centre);
    for (int tap = 0; tap < MaxTaps; tap++) begin
      snapshot.kernel_taps[tap] = tap_t'(frame.taps[tap]);
    end
    snapshots[frame.buffer] = snapshot;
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
  filtered_beat_t out_held_q;
  channel_info_t info_held_q;

  always @(posedge clk) begin
    if (rst_n) begin
      if (out_stalled_q) begin
        checks++;
        if (!out_valid || out_beat !== out_held_q) begin
          errors++;
          $error("filtered beat dropped or changed while stalled");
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
        if (values_seen >= expected.size()) begin
          errors++;
          $error("unexpected filtered beat %p", out_beat);
        end else if (out_beat !== expected[values_seen]) begin
          errors++;
          $error("filtered beat %0d: got %p, expected %p", values_seen, out_beat,
                 expected[values_seen]);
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
          $error("channel info %0d before the channel's last filtered beat", infos_seen);
        end
        infos_seen++;
      end
    end else begin
      out_stalled_q  <= 1'b0;
      info_stalled_q <= 1'b0;
    end
  end

  // BACKPRESSURE
  int unsigned out_percent = 100;
  int unsigned info_percent = 100;
  int unsigned gap_percent = 0;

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
    out_ready  <= chance(out_percent);
    info_ready <= chance(info_percent);
  end

  // DRIVERS
  // Inputs change at falling edges. The info of a channel follows the channel's last value beat
  // after a random delay, as the pile-up stage sends it.
  logic in_taken_q = 1'b0;
  logic info_taken_q = 1'b0;
  int unsigned lasts_sent = 0;
  int unsigned infos_sent = 0;
  int unsigned info_base = 0;

  always @(posedge clk) begin
    in_taken_q   <= in_valid && in_ready;
    info_taken_q <= in_info_valid && in_info_ready;
  end

  task automatic drive_beat(value_beat_t beat);
    while (chance(
        gap_percent
    )) begin
      in_valid = 1'b0;
      in_beat  = value_beat_t'({$bits(value_beat_t) {1'bx}});
      @(negedge clk);
    end
    in_valid = 1'b1;
    in_beat  = beat;
    @(negedge clk);
    while (!in_taken_q) @(negedge clk);
    in_valid = 1'b0;
    if (beat.last_in_channel) begin
      lasts_sent++;
    end
  endtask

  task automatic drive_infos(int unsigned count);
    for (int unsigned n = 0; n < count; n++) begin
      while (lasts_sent <= n) @(negedge clk);
      repeat (next_random() % MaxInfoDelay) @(negedge clk);
      in_info_valid = 1'b1;
      in_info = infos[info_base+n];
      @(negedge clk);
      while (!info_taken_q) @(negedge clk);
      in_info_valid = 1'b0;
      in_info = channel_info_t'({$bits(channel_info_t) {1'bx}});
    end
  endtask

  task automatic run_frames();
    for (int f = 0; f < frames.size(); f++) begin
      if (f >= 2) begin
        while (infos_seen < info_last[f-2]) @(posedge clk);
      end
      configure(frames[f]);
      @(negedge clk);
      for (int b = 0; b < frames[f].channels * GroupsPerChannel; b++) begin
        drive_beat(beats[frame_first[f]+b]);
      end
    end
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("vectors=%s", vector_dir)) begin
      $fatal(1, "FAIL tb_lrp_mf needs +vectors=DIR");
    end
    if (!$value$plusargs("bp_seed=%d", seed)) begin
      seed = 1;
    end
    random_state = longint'(seed) * 64'h9E37_79B9_7F4A_7C15 + 1;
    read_vectors();
    snapshots     = '0;
    in_valid      = 1'b0;
    in_beat       = '0;
    in_info_valid = 1'b0;
    in_info       = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Reset in the middle of traffic
    configure(frames[0]);
    @(negedge clk);
    fork
      begin
        for (int b = 0; b < ResetBeats; b++) begin
          drive_beat(beats[b]);
        end
      end
      drive_infos(ResetBeats / GroupsPerChannel);
    join
    #0.7 rst_n = 1'b0;
    repeat (3) begin
      @(negedge clk);
      checks++;
      if (out_valid || info_valid) begin
        errors++;
        $error("outputs valid during reset");
      end
    end
    rst_n = 1'b1;
    repeat (40) begin
      @(negedge clk);
      checks++;
      if (out_valid || info_valid || !in_ready || !in_info_ready) begin
        errors++;
        $error("stale output or stall after reset");
      end
    end
    lasts_sent = 0;

    checking   = 1'b1;
    fork
      run_frames();
      drive_infos(infos.size());
    join
    while (values_seen < expected.size() || infos_seen < infos.size()) @(posedge clk);
    repeat (200) @(posedge clk);
    checks++;
    if (out_valid || info_valid) begin
      errors++;
      $error("output after the last expected item");
    end
    if (errors != 0) begin
      $display("FAIL tb_lrp_mf %0d errors in %0d checks", errors, checks);
      $fatal(1, "FAIL tb_lrp_mf");
    end
    $display("PASS tb_lrp_mf %0d checks", checks);
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("FAIL tb_lrp_mf watchdog after %0d cycles, %0d of %0d beats, %0d of %0d infos",
             WatchdogCycles, values_seen, expected.size(), infos_seen, infos.size());
    $fatal(1, "FAIL tb_lrp_mf watchdog");
  end

endmodule
