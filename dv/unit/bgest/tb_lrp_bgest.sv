// Testbench of lrp_bgest against the vectors of model.py.
module tb_lrp_bgest;
  import lrp_pkg::*;
  import tb_lrp_pkg::*;

  localparam int unsigned WatchdogCycles = 3_000_000;
  localparam int unsigned DefaultResetBeats = 700;
  localparam int unsigned MaxHoldCycles = 38;  // one rate job, read port taken once

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.5 clk = ~clk;

  // DUT
  snapshot_t [NumBuffers-1:0] snapshots;
  frame_shots_t [NumBuffers-1:0] frame_shots;
  logic [OutOfWindowWidth-1:0] oow_table[NumBuffers][NumChannels];
  buffer_t oow_read_buffer;
  channel_t oow_read_channel;
  logic [OutOfWindowWidth-1:0] oow_read_count;
  logic [PreWindowWidth-1:0] prewin_table[NumBuffers][NumChannels][NumWindows];
  logic [NumWindows-1:0][PreWindowWidth-1:0] prewin_read_counts;

  tb_lrp_stream_if #(
      .T(readout_beat_t)
  ) in_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  tb_lrp_stream_if #(
      .T(value_beat_t)
  ) out_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  tb_lrp_stream_if #(
      .T(channel_info_t)
  ) info_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign oow_read_count = oow_table[oow_read_buffer][oow_read_channel];
  for (genvar w = 0; w < NumWindows; w++) begin : g_prewin
    assign prewin_read_counts[w] = prewin_table[oow_read_buffer][oow_read_channel][w];
  end

  lrp_bgest u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .snapshots_i         (snapshots),
      .frame_shots_i       (frame_shots),
      .oow_read_buffer_o   (oow_read_buffer),
      .oow_read_channel_o  (oow_read_channel),
      .oow_read_count_i    (oow_read_count),
      .prewin_read_counts_i(prewin_read_counts),
      .in_valid_i          (in_if.valid),
      .in_ready_o          (in_if.ready),
      .in_i                (in_if.data),
      .out_valid_o         (out_if.valid),
      .out_ready_i         (out_if.ready),
      .out_o               (out_if.data),
      .info_valid_o        (info_if.valid),
      .info_ready_i        (info_if.ready),
      .info_o              (info_if.data)
  );

  // STIMULUS AND CHECKS
  xorshift source;
  stall_profile profile;
  stream_driver #(readout_beat_t) driver;
  expect_queue #(value_beat_t) values = new("value beat");
  expect_queue #(channel_info_t) infos = new("channel info");
  hold_monitor #(value_beat_t) out_hold;
  hold_monitor #(channel_info_t) info_hold;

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
    int unsigned fine;
    int unsigned fine_dead_time;
    int unsigned counts[NumShifts];
    int unsigned shift[NumChannels];
    int unsigned window_valid[NumChannels][NumWindows];
    int unsigned window_start[NumChannels][NumWindows];
    int unsigned oow[NumChannels];
    int unsigned prewin[NumChannels][NumWindows];
  } frame_t;

  frame_t        frames     [$];
  readout_beat_t beats      [$];
  int unsigned   frame_first[$];  // first beat of each frame
  int unsigned   info_last  [$];  // infos expected once a frame is done

  string         vector_dir;

  // Indices of the beats and infos that carry the UE flag, one a line
  task automatic read_indices(string name, ref int unsigned indices[$]);
    int handle;
    int unsigned index;
    handle = open_vector(vector_dir, name, "tb_lrp_bgest");
    while ($fscanf(
        handle, "%d", index
    ) == 1) begin
      indices.push_back(index);
    end
    $fclose(handle);
  endtask

  task automatic read_vectors();
    int unsigned ue_beats[$];
    int unsigned ue_infos[$];
    int handle;
    int count;
    int fields;
    handle = open_vector(vector_dir, "config.txt", "tb_lrp_bgest");
    fields = $fscanf(handle, "%d", count);
    for (int f = 0; f < count; f++) begin
      frame_t frame;
      fields = $fscanf(
          handle,
          "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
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
          frame.channels,
          frame.fine,
          frame.fine_dead_time,
          frame.counts[0],
          frame.counts[1],
          frame.counts[2],
          frame.counts[3],
          frame.counts[4],
          frame.counts[5],
          frame.counts[6],
          frame.counts[7]
      );
      if (fields != 21) $fatal(1, "FAIL tb_lrp_bgest config.txt frame %0d", f);
      for (int c = 0; c < NumChannels; c++) begin
        fields = $fscanf(
            handle,
            "%d %d %d %d %d %d %d %d",
            frame.window_valid[c][0],
            frame.window_start[c][0],
            frame.window_valid[c][1],
            frame.window_start[c][1],
            frame.oow[c],
            frame.prewin[c][0],
            frame.prewin[c][1],
            frame.shift[c]
        );
        if (fields != 8) $fatal(1, "FAIL tb_lrp_bgest config.txt channel %0d", c);
      end
      frames.push_back(frame);
    end
    $fclose(handle);

    read_readout_beats(vector_dir, "beats.txt", "tb_lrp_bgest", beats);
    read_value_beats(vector_dir, "values.txt", "tb_lrp_bgest", values.items);
    read_channel_infos(vector_dir, "infos.txt", "tb_lrp_bgest", infos.items);

    // UE flags
    read_indices("ue_beats.txt", ue_beats);
    read_indices("ue_infos.txt", ue_infos);
    foreach (ue_beats[i]) begin
      if (ue_beats[i] >= beats.size()) $fatal(1, "FAIL tb_lrp_bgest UE beat %0d", ue_beats[i]);
      beats[ue_beats[i]].ue = 1'b1;
    end
    foreach (ue_infos[i]) begin
      if (ue_infos[i] >= infos.items.size())
        $fatal(1, "FAIL tb_lrp_bgest UE info %0d", ue_infos[i]);
      infos.items[ue_infos[i]].ue = 1'b1;
    end
    if (ue_beats.size() != 0) begin
      $display("tb_lrp_bgest: %0d UE beats, %0d flagged channel infos", ue_beats.size(),
               ue_infos.size());
    end

    count = 0;
    for (int f = 0; f < frames.size(); f++) begin
      frame_first.push_back(count);
      count += frames[f].channels * (NumBins / BinsPerGroup);
      info_last.push_back((f == 0 ? 0 : info_last[f-1]) + frames[f].channels);
    end
    if (count != beats.size() || count != values.items.size()
        || info_last[$] != infos.items.size()) begin
      $fatal(1, "FAIL tb_lrp_bgest vector counts disagree: %0d %0d %0d %0d", count, beats.size(),
             values.items.size(), infos.items.size());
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
    snapshot.profile.fine_pileup    = frame.fine[0];
    snapshot.profile.fine_dead_time = DeadTimeWidth'(frame.fine_dead_time);
    snapshot.profile.ambient_start  = bin_t'(frame.ambient_start);
    snapshot.profile.ambient_length = (BinWidth + 1)'(frame.ambient_length);
    snapshot.profile.gate_start     = tick_t'(frame.gate_start);
    snapshot.profile.gate_end       = range_t'(frame.gate_end);
    snapshot.profile.range_end      = range_t'(frame.gate_end);
    snapshot.profile.zoom_shift     = ZoomShiftWidth'(frame.zoom_shift);
    for (int c = 0; c < NumChannels; c++) begin
      snapshot.shifts[c] = shift_t'(frame.shift[c]);
      for (int w = 0; w < NumWindows; w++) begin
        snapshot.windows[c][w].valid = frame.window_valid[c][w][0];
        snapshot.windows[c][w].start = tick_t'(frame.window_start[c][w]);
      end
      oow_table[frame.buffer][c] = OutOfWindowWidth'(frame.oow[c]);
      for (int w = 0; w < NumWindows; w++) begin
        prewin_table[frame.buffer][c][w] = PreWindowWidth'(frame.prewin[c][w]);
      end
    end
    snapshots[frame.buffer] = snapshot;
    for (int s = 0; s < NumShifts; s++) begin
      frame_shots[frame.buffer].fired[s] = shot_count_t'(frame.counts[s]);
      frame_shots[frame.buffer].complete[s] = frame.counts[s] == (frame.shots + (1 << s) - 1) >> s;
    end
  endtask

  // CHECKERS
  bit checking = 1'b0;
  int unsigned lasts_seen = 0;

  always @(posedge clk) begin
    if (rst_n && checking) begin
      if (out_if.valid && out_if.ready) begin
        values.check_next(out_if.data);
        if (out_if.data.last_in_channel) begin
          lasts_seen++;
        end
      end
      if (info_if.valid && info_if.ready) begin
        infos.check_next(info_if.data);
        check(lasts_seen > infos.seen - 1, $sformatf(
              "channel info %0d before the channel's last value beat", infos.seen - 1));
      end
    end
  end

  // INPUT STALLS AT FULL RATE
  // Only group 0 of a fine channel that does not follow its predecessor in the same frame may
  // hold the input, and only while its window 0 rate is formed.
  bit          full_rate = 1'b0;
  bit          may_hold         [$];  // per beat of the vectors
  int unsigned accepted = 0;
  int unsigned stall_cycles = 0;
  int unsigned stall_run = 0;
  int unsigned holds = 0;
  int unsigned longest_hold = 0;

  always @(posedge clk) begin
    if (rst_n && checking && full_rate) begin
      if (in_if.valid && !in_if.ready) begin
        stall_cycles++;
        stall_run++;
        if (stall_run == 1) begin
          holds++;
          check(accepted > 0 && may_hold[accepted-1], $sformatf(
                "input stalled behind beat %0d, which may not wait", accepted - 1));
        end
        longest_hold = stall_run > longest_hold ? stall_run : longest_hold;
        check(stall_run <= MaxHoldCycles, $sformatf(
              "input stalled too long behind beat %0d", accepted - 1));
      end else if (in_if.ready) begin
        stall_run = 0;
      end
      if (in_if.valid && in_if.ready) begin
        accepted++;
      end
    end
  end

  function automatic void mark_holds();
    for (int f = 0; f < frames.size(); f++) begin
      int previous = -1;
      for (int c = 0; c < frames[f].channels; c++) begin
        int first = frame_first[f] + c * (NumBins / BinsPerGroup);
        int channel = beats[first].channel;
        bit fine = frames[f].fine != 0 && frames[f].zoom != 0 &&
            (frames[f].window_valid[channel][0] != 0 || frames[f].window_valid[channel][1] != 0);
        for (int g = 0; g < NumBins / BinsPerGroup; g++) begin
          may_hold.push_back(g == 0 && fine && (c == 0 || previous != channel - 1));
        end
        previous = channel;
      end
    end
  endfunction

  // BACKPRESSURE
  always @(posedge clk) begin
    profile.step();
    out_if.ready  <= profile.ready(0);
    info_if.ready <= profile.ready(1);
  end

  task automatic run_frames();
    for (int f = 0; f < frames.size(); f++) begin
      // The frame two back used the same buffer, so its snapshot must stay until it is done.
      if (f >= 2) begin
        while (infos.seen < info_last[f-2]) @(posedge clk);
      end
      configure(frames[f]);
      @(negedge clk);
      for (int b = 0; b < frames[f].channels * (NumBins / BinsPerGroup); b++) begin
        driver.drive(beats[frame_first[f]+b]);
      end
    end
  endtask

  initial begin
    int unsigned seed;
    int unsigned reset_beats;
    string test;
    start_checks("tb_lrp_bgest");
    if (!$value$plusargs("vectors=%s", vector_dir)) begin
      $fatal(1, "FAIL tb_lrp_bgest needs +vectors=DIR");
    end
    if (!$value$plusargs("bp_seed=%d", seed)) begin
      seed = 1;
    end
    source = new(longint'(seed) * 64'h9E37_79B9_7F4A_7C15 + 1);
    profile = new(source);
    driver = new(in_if, profile);
    out_hold = new(out_if, "value beat");
    info_hold = new(info_if, "channel info");
    if (!$value$plusargs("reset_beats=%d", reset_beats)) begin
      reset_beats = DefaultResetBeats;
    end
    if (!$value$plusargs("test=%s", test)) begin
      test = "all";
    end
    profile.enabled = test != "fullrate";
    full_rate = test == "fullrate";
    read_vectors();
    mark_holds();
    snapshots   = '0;
    frame_shots = '0;
    driver.idle();
    fork
      out_hold.run();
      info_hold.run();
    join_none
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Reset in the middle of traffic
    if (test != "fullrate") begin
      configure(frames[0]);
      @(negedge clk);
      for (int b = 0; b < reset_beats; b++) begin
        driver.drive(beats[b]);
      end
      #0.7 rst_n = 1'b0;
      repeat (3) begin
        @(negedge clk);
        check(!out_if.valid && !info_if.valid, "outputs valid during reset");
      end
      @(posedge clk);
      rst_n <= 1'b1;
      repeat (40) begin
        @(posedge clk);
        check(!out_if.valid && !info_if.valid && in_if.ready, "stale output or stall after reset");
      end
    end

    checking = 1'b1;
    run_frames();
    while (!values.done() || !infos.done()) @(posedge clk);
    repeat (200) @(posedge clk);
    check(!out_if.valid && !info_if.valid, "output after the last expected item");
    if (full_rate) begin
      $display("tb_lrp_bgest: %0d input stall cycles at full rate in %0d holds, longest %0d",
               stall_cycles, holds, longest_hold);
      check(accepted == beats.size(), "input beats not all taken at full rate");
    end
    finish_checks();
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("FAIL tb_lrp_bgest watchdog after %0d cycles, %0d of %0d values, %0d of %0d infos",
             WatchdogCycles, values.seen, values.items.size(), infos.seen, infos.items.size());
    $fatal(1, "FAIL tb_lrp_bgest watchdog");
  end

endmodule
