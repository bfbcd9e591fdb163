// Testbench of lrp_mf against the vectors of model.py.
module tb_lrp_mf;
  import lrp_pkg::*;
  import tb_lrp_pkg::*;

  localparam int unsigned WatchdogCycles = 2_000_000;
  localparam int unsigned ResetBeats = 500;
  localparam int unsigned GroupsPerChannel = NumBins / BinsPerGroup;
  localparam int unsigned MaxInfoDelay = 60;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.5 clk = ~clk;

  // DUT
  snapshot_t [NumBuffers-1:0] snapshots;

  tb_lrp_stream_if #(
      .T(value_beat_t)
  ) in_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  tb_lrp_stream_if #(
      .T(channel_info_t)
  ) in_info_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  tb_lrp_stream_if #(
      .T(filtered_beat_t)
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

  lrp_mf u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .snapshots_i (snapshots),
      .in_valid_i  (in_if.valid),
      .in_ready_o  (in_if.ready),
      .in_i        (in_if.data),
      .info_valid_i(in_info_if.valid),
      .info_ready_o(in_info_if.ready),
      .info_i      (in_info_if.data),
      .out_valid_o (out_if.valid),
      .out_ready_i (out_if.ready),
      .out_o       (out_if.data),
      .info_valid_o(info_if.valid),
      .info_ready_i(info_if.ready),
      .info_o      (info_if.data)
  );

  // STIMULUS AND CHECKS
  xorshift source;
  stall_profile profile;
  stream_driver #(value_beat_t) driver;
  stream_driver #(channel_info_t) info_driver;
  expect_queue #(filtered_beat_t) expected = new("filtered beat");
  expect_queue #(channel_info_t) infos = new("channel info");
  channel_info_t info_stimulus[$];
  filtered_beat_t channel_ends[$];
  hold_monitor #(filtered_beat_t) out_hold;
  hold_monitor #(channel_info_t) info_hold;

  // VECTORS
  typedef struct {
    int unsigned buffer;
    int unsigned length;
    int unsigned centre;
    int unsigned channels;
    int          taps[MaxTaps];
  } frame_t;

  frame_t      frames       [$];
  value_beat_t beats        [$];
  int unsigned frame_first  [$];
  int unsigned info_last    [$];
  int unsigned ue_pct;
  int unsigned ue_infos = 0;
  string       vector_dir;

  task automatic read_vectors();
    int handle;
    int count;
    int fields;
    handle = open_vector(vector_dir, "config.txt", "tb_lrp_mf");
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

    read_value_beats(vector_dir, "values.txt", "tb_lrp_mf", beats);
    read_filtered_beats(vector_dir, "filtered.txt", "tb_lrp_mf", expected.items);
    read_channel_infos(vector_dir, "infos.txt", "tb_lrp_mf", info_stimulus);
    read_channel_infos(vector_dir, "infos_expected.txt", "tb_lrp_mf", infos.items);
    read_variances("variances.txt", info_stimulus);
    read_variances("variances_expected.txt", infos.items);

    // UE flags: the filter carries the info whole, so a flag drawn for an input info is expected
    // on the same output info
    if ($value$plusargs("ue_pct=%d", ue_pct)) begin
      xorshift ue_source = new(64'h5DEE_CE66_D1CE_4E5B);
      foreach (info_stimulus[i]) begin
        if (ue_source.chance(ue_pct)) begin
          info_stimulus[i].ue = 1'b1;
          infos.items[i].ue   = 1'b1;
          ue_infos++;
        end
      end
      if (ue_infos == 0) $fatal(1, "FAIL tb_lrp_mf no UE flag drawn");
      $display("tb_lrp_mf: %0d of %0d infos flagged by a UE", ue_infos, info_stimulus.size());
    end

    count = 0;
    for (int f = 0; f < frames.size(); f++) begin
      frame_first.push_back(count);
      count += frames[f].channels * GroupsPerChannel;
      info_last.push_back((f == 0 ? 0 : info_last[f-1]) + frames[f].channels);
    end
    if (count != beats.size() || count != expected.items.size()
        || info_last[$] != infos.items.size() || info_stimulus.size() != infos.items.size()) begin
      $fatal(1, "FAIL tb_lrp_mf vector counts disagree");
    end
  endtask

  // Variance levels of the infos, one a line in info order
  task automatic read_variances(string name, ref channel_info_t items[$]);
    int     handle;
    longint level;
    handle = open_vector(vector_dir, name, "tb_lrp_mf");
    foreach (items[i]) begin
      if ($fscanf(handle, "%d", level) != 1) $fatal(1, "FAIL tb_lrp_mf %s line %0d", name, i);
      items[i].ambient_var = ambient_t'(level);
    end
    $fclose(handle);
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
  int unsigned lasts_seen = 0;

  always @(posedge clk) begin
    if (rst_n && checking) begin
      if (out_if.valid && out_if.ready) begin
        expected.check_next(out_if.data);
        if (out_if.data.last_in_channel) begin
          lasts_seen++;
          channel_ends.push_back(out_if.data);
        end
      end
      if (info_if.valid && info_if.ready) begin
        infos.check_next(info_if.data);
        check(lasts_seen > infos.seen - 1, $sformatf(
              "channel info %0d before the channel's last filtered beat", infos.seen - 1));
        if (channel_ends.size() > 0) begin
          filtered_beat_t last_beat;
          last_beat = channel_ends.pop_front();
          check(
              info_if.data.buffer == last_beat.buffer && info_if.data.channel == last_beat.channel
                && info_if.data.windowed == last_beat.windowed
                && info_if.data.last_in_frame == last_beat.last_in_frame,
              $sformatf(
              "channel info %0d names buffer %0d channel %0d, its filtered channel is buffer %0d channel %0d",
              infos.seen - 1,
              info_if.data.buffer,
              info_if.data.channel,
              last_beat.buffer,
              last_beat.channel
              ));
        end
      end
    end
  end

  // BACKPRESSURE
  always @(posedge clk) begin
    profile.step();
    out_if.ready  <= profile.ready(0);
    info_if.ready <= profile.ready(1);
  end

  // DRIVERS
  // The info of a channel follows the channel's last value beat after a random delay, as the
  // pile-up stage sends it.
  int unsigned lasts_sent = 0;

  task automatic drive_beat(value_beat_t beat);
    driver.drive(beat);
    if (beat.last_in_channel) begin
      lasts_sent++;
    end
  endtask

  task automatic drive_infos(int unsigned count);
    for (int unsigned n = 0; n < count; n++) begin
      while (lasts_sent <= n) @(negedge clk);
      repeat (source.word() % MaxInfoDelay) @(negedge clk);
      info_driver.drive(info_stimulus[n], 1'b1);
    end
  endtask

  task automatic run_frames();
    for (int f = 0; f < frames.size(); f++) begin
      if (f >= 2) begin
        while (infos.seen < info_last[f-2]) @(posedge clk);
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
    start_checks("tb_lrp_mf");
    if (!$value$plusargs("vectors=%s", vector_dir)) begin
      $fatal(1, "FAIL tb_lrp_mf needs +vectors=DIR");
    end
    if (!$value$plusargs("bp_seed=%d", seed)) begin
      seed = 1;
    end
    source = new(longint'(seed) * 64'h9E37_79B9_7F4A_7C15 + 1);
    profile = new(source);
    driver = new(in_if, profile);
    info_driver = new(in_info_if);
    out_hold = new(out_if, "filtered beat");
    info_hold = new(info_if, "channel info");
    read_vectors();
    snapshots = '0;
    driver.idle();
    info_driver.idle();
    fork
      out_hold.run();
      info_hold.run();
    join_none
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
      check(!out_if.valid && !info_if.valid, "outputs valid during reset");
    end
    rst_n = 1'b1;
    repeat (40) begin
      @(negedge clk);
      check(!out_if.valid && !info_if.valid && in_if.ready && in_info_if.ready,
            "stale output or stall after reset");
    end
    lasts_sent = 0;

    checking   = 1'b1;
    fork
      run_frames();
      drive_infos(infos.items.size());
    join
    while (!expected.done() || !infos.done()) @(posedge clk);
    repeat (200) @(posedge clk);
    check(!out_if.valid && !info_if.valid, "output after the last expected item");
    finish_checks();
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("FAIL tb_lrp_mf watchdog after %0d cycles, %0d of %0d beats, %0d of %0d infos",
             WatchdogCycles, expected.seen, expected.items.size(), infos.seen, infos.items.size());
    $fatal(1, "FAIL tb_lrp_mf watchdog");
  end

endmodule
