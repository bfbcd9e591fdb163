// Testbench of lrp_spatial against the vectors of model.py.
module tb_lrp_spatial;
  import lrp_pkg::*;
  import tb_lrp_pkg::*;

  localparam int unsigned WatchdogCycles = 4_000_000;
  localparam int unsigned DefaultResetBeats = 700;
  localparam int unsigned BeatsPerFrame = NumChannels * GroupsPerChannel;
  localparam int unsigned MaxInfoDelay = 60;
  localparam int unsigned LongInfoDelay = 700;
  localparam int unsigned FullRateInfoDelay = 20;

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

  lrp_spatial u_dut (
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
  stream_driver #(value_beat_t) direct_driver;
  stream_driver #(channel_info_t) info_driver;
  expect_queue #(value_beat_t) expected = new("value beat");
  expect_queue #(channel_info_t) infos = new("channel info");
  channel_info_t info_stimulus[$];
  hold_monitor #(value_beat_t) out_hold;
  hold_monitor #(channel_info_t) info_hold;

  // VECTORS
  typedef struct {
    int unsigned buffer;
    bit          spatial;
    cols_e       cols;
    bit          zoom;
    logic [63:0] mask;
    logic [63:0] window_valid[NumWindows];
    int unsigned weight_centre;
    int unsigned weight_edge;
    int unsigned weight_corner;
    int unsigned gate;
  } frame_t;

  frame_t      frames     [$];
  value_beat_t beats      [$];
  string       vector_dir;

  // Lines of buffer, channel, ambient, variance level and five flags
  task automatic read_infos(string name, ref channel_info_t items[$]);
    int handle;
    int fields;
    longint field[9];
    handle = open_vector(vector_dir, name, "tb_lrp_spatial");
    while (!$feof(
        handle
    )) begin
      fields = $fscanf(
          handle,
          "%d %d %d %d %d %d %d %d %d",
          field[0],
          field[1],
          field[2],
          field[3],
          field[4],
          field[5],
          field[6],
          field[7],
          field[8]
      );
      if (fields == 9) begin
        channel_info_t info;
        info                = '0;
        info.buffer         = buffer_t'(field[0]);
        info.channel        = channel_t'(field[1]);
        info.ambient        = ambient_t'(field[2]);
        info.ambient_var    = ambient_t'(field[3]);
        info.windowed       = field[4][0];
        info.saturated      = field[5][0];
        info.pileup_clamped = field[6][0];
        info.last_in_frame  = field[7][0];
        info.ue             = field[8][0];
        items.push_back(info);
      end else if (fields > 0) begin
        $fatal(1, "FAIL tb_lrp_spatial %s line %0d", name, items.size() + 1);
      end
    end
    $fclose(handle);
  endtask

  task automatic read_vectors();
    int handle;
    int count;
    int fields;
    handle = open_vector(vector_dir, "config.txt", "tb_lrp_spatial");
    fields = $fscanf(handle, "%d", count);
    for (int f = 0; f < count; f++) begin
      frame_t frame;
      int unsigned spatial;
      int unsigned cols;
      int unsigned zoom;
      fields = $fscanf(
          handle,
          "%d %d %d %d %h %h %h %d %d %d %d",
          frame.buffer,
          spatial,
          cols,
          zoom,
          frame.mask,
          frame.window_valid[0],
          frame.window_valid[1],
          frame.weight_centre,
          frame.weight_edge,
          frame.weight_corner,
          frame.gate
      );
      if (fields != 11) $fatal(1, "FAIL tb_lrp_spatial config.txt frame %0d", f);
      frame.spatial = spatial[0];
      frame.cols = cols_e'(cols);
      frame.zoom = zoom[0];
      frames.push_back(frame);
    end
    $fclose(handle);

    read_value_beats(vector_dir, "values.txt", "tb_lrp_spatial", beats);
    read_value_beats(vector_dir, "expected.txt", "tb_lrp_spatial", expected.items);
    read_infos("infos.txt", info_stimulus);
    read_infos("infos_expected.txt", infos.items);

    if (beats.size() != frames.size() * BeatsPerFrame || expected.items.size() != beats.size()
        || info_stimulus.size() != frames.size() * NumChannels
        || infos.items.size() != info_stimulus.size()) begin
      $fatal(1, "FAIL tb_lrp_spatial vector counts disagree");
    end
  endtask

  // Settings the unit must not read are left random, to show that it does not.
  task automatic configure(frame_t frame);
    snapshot_t snapshot;
    logic [$bits(snapshot_t)+31:0] noise;
    for (int word = 0; word < $bits(snapshot_t) / 32 + 1; word++) begin
      noise = {noise[$bits(snapshot_t)-1:0], source.word()};
    end
    snapshot                       = noise[$bits(snapshot_t)-1:0];
    snapshot.valid                 = 1'b1;
    snapshot.cols                  = frame.cols;
    snapshot.binning               = frame.zoom ? BinningZoom : BinningCoarse;
    snapshot.profile.binning       = snapshot.binning;
    snapshot.profile.channel_mask  = frame.mask;
    snapshot.profile.spatial       = frame.spatial;
    snapshot.profile.spatial_gate  = GateFactorWidth'(frame.gate);
    snapshot.profile.weight_centre = SpatialWeightWidth'(frame.weight_centre);
    snapshot.profile.weight_edge   = SpatialWeightWidth'(frame.weight_edge);
    snapshot.profile.weight_corner = SpatialWeightWidth'(frame.weight_corner);
    for (int channel = 0; channel < NumChannels; channel++) begin
      for (int window = 0; window < NumWindows; window++) begin
        snapshot.windows[channel][window].valid = frame.window_valid[window][channel];
      end
    end
    snapshots[frame.buffer] = snapshot;
  endtask

  function automatic int unsigned columns(cols_e cols);
    return int'(cols_of(cols));
  endfunction

  // Longest wait of a frame's first beat at full rate: the previous frame drains, and its last
  // info may come as late as the info delay allows.
  function automatic int unsigned first_beat_wait(int f);
    int unsigned drain;
    if (f == 0) return SpatialStagesMax;
    drain = frames[f-1].spatial ? ring_delay(frames[f-1].cols) : 0;
    return drain + FullRateInfoDelay + 2;
  endfunction

  function automatic int unsigned ring_delay(cols_e cols);
    return (columns(cols) + 1) * GroupsPerChannel + SpatialStagesMax;
  endfunction

  // COVER POINTS
  typedef enum int {
    EventSpatialCols1,
    EventSpatialCols2,
    EventSpatialCols4,
    EventSpatialCols8,
    EventPassCoarse,
    EventPassZoom,
    EventSettingsChange,
    EventOutputStall,
    EventInfoStall,
    EventInputHeld,
    EventResetInFrame,
    EventBeatAfterReset
  } event_e;

  covergroup spatial_cg with function sample (int kind);
    kind_cp: coverpoint kind {
      bins spatial_cols1 = {EventSpatialCols1};
      bins spatial_cols2 = {EventSpatialCols2};
      bins spatial_cols4 = {EventSpatialCols4};
      bins spatial_cols8 = {EventSpatialCols8};
      bins pass_coarse = {EventPassCoarse};
      bins pass_zoom = {EventPassZoom};
      bins settings_change = {EventSettingsChange};
      bins output_stall = {EventOutputStall};
      bins info_stall = {EventInfoStall};
      bins input_held = {EventInputHeld};
      bins reset_in_frame = {EventResetInFrame};
      bins beat_after_reset = {EventBeatAfterReset};
    }
  endgroup

  spatial_cg events = new();

  // A frame counts once its last info has been checked.
  function automatic void cover_frame(int f);
    if (frames[f].spatial) begin
      unique case (frames[f].cols)
        Cols1:   events.sample(EventSpatialCols1);
        Cols2:   events.sample(EventSpatialCols2);
        Cols4:   events.sample(EventSpatialCols4);
        default: events.sample(EventSpatialCols8);
      endcase
    end else begin
      events.sample(frames[f].zoom ? EventPassZoom : EventPassCoarse);
    end
    if (f > 0 && (frames[f].spatial != frames[f-1].spatial || frames[f].cols != frames[f-1].cols)) begin
      events.sample(EventSettingsChange);
    end
  endfunction

  // CHECKERS
  // Output beat n is input beat n, so the cycles at which input beats and infos are taken give
  // each output its delay.
  bit              checking = 1'b0;
  bit              full_rate = 1'b0;
  longint unsigned cycle = 0;
  longint unsigned beat_taken       [$];
  longint unsigned info_taken       [$];
  longint unsigned offered_at = 0;
  int unsigned     lasts_seen = 0;
  int unsigned     beats_in = 0;
  longint          delay_low        [$];
  longint          delay_high       [$];
  int unsigned     wait_high        [$];

  bit              held_q = 1'b0;

  // A ready is judged only under its valid, because an idle input carries an unknown payload.
  function automatic bit handshakes_known();
    return !$isunknown({out_if.valid, info_if.valid}) && !(in_if.valid && $isunknown(in_if.ready))
        && !(in_info_if.valid && $isunknown(in_info_if.ready));
  endfunction

  always @(posedge clk) begin
    cycle  <= cycle + 1;
    held_q <= rst_n && in_if.valid && !in_if.ready;
  end

  always @(posedge clk) begin
    if (rst_n && checking) begin
      check(handshakes_known(), $sformatf(
            "unknown valid or ready after reset: in_ready %b info_ready %b out_valid %b info_valid %b",
            in_if.ready,
            in_info_if.ready,
            out_if.valid,
            info_if.valid
            ));

      // Input side
      if (in_if.valid && !in_if.ready) begin
        events.sample(EventInputHeld);
        if (full_rate && beats_in % BeatsPerFrame != 0) begin
          check(1'b0, $sformatf(
                "input held at full rate inside frame %0d, before beat %0d",
                beats_in / BeatsPerFrame,
                beats_in % BeatsPerFrame
                ));
        end
      end
      if (in_if.valid && !held_q) offered_at = cycle;
      if (in_if.valid && in_if.ready) begin
        if (full_rate && beats_in % BeatsPerFrame == 0) begin
          int f;
          int unsigned limit;
          f = beats_in / BeatsPerFrame;
          limit = first_beat_wait(f);
          wait_high[f] = int'(cycle - offered_at);
          check(wait_high[f] <= limit, $sformatf(
                "frame %0d first beat waited %0d cycles at full rate, limit %0d",
                f,
                wait_high[f],
                limit
                ));
        end
        beat_taken.push_back(cycle);
        beats_in++;
      end
      if (in_info_if.valid && in_info_if.ready) begin
        info_taken.push_back(cycle);
      end

      // Output side
      if (out_if.valid && !out_if.ready) events.sample(EventOutputStall);
      if (info_if.valid && !info_if.ready) events.sample(EventInfoStall);
      if (out_if.valid && out_if.ready) begin
        check_beat_delay(expected.seen);
        expected.check_next(out_if.data);
        if (out_if.data.last_in_channel) begin
          lasts_seen++;
        end
      end
      if (info_if.valid && info_if.ready) begin
        check_info_delay(infos.seen);
        infos.check_next(info_if.data);
        check(lasts_seen > infos.seen - 1, $sformatf(
              "channel info %0d before the channel's last value beat", infos.seen - 1));
        if (infos.seen % NumChannels == 0 && infos.seen <= infos.items.size()) begin
          cover_frame(infos.seen / NumChannels - 1);
        end
      end
    end
  end

  // A frame without SPATIAL passes in the cycle it is taken. A SPATIAL frame at full rate leaves
  // within its ring delay and the unit's own stages.
  function automatic void check_beat_delay(int unsigned index);
    int          f;
    longint      delay;
    int unsigned limit;
    if (index >= beat_taken.size()) begin
      check(1'b0, $sformatf("value beat %0d leaves before it was taken", index));
      return;
    end
    f = index / BeatsPerFrame;
    delay = longint'(cycle) - longint'(beat_taken[index]);
    if (index % BeatsPerFrame == 0 || delay < delay_low[f]) delay_low[f] = delay;
    if (index % BeatsPerFrame == 0 || delay > delay_high[f]) delay_high[f] = delay;
    if (!frames[f].spatial) begin
      check(delay == 0, $sformatf(
            "value beat %0d of frame %0d without SPATIAL delayed by %0d cycles", index, f, delay));
    end else if (full_rate) begin
      limit = ring_delay(frames[f].cols);
      check(delay <= longint'(limit), $sformatf(
            "value beat %0d of frame %0d delayed by %0d cycles at full rate, limit %0d",
            index,
            f,
            delay,
            limit
            ));
    end
  endfunction

  function automatic void check_info_delay(int unsigned index);
    int f;
    if (index >= info_taken.size()) begin
      check(1'b0, $sformatf("channel info %0d leaves before it was taken", index));
      return;
    end
    f = index / NumChannels;
    if (!frames[f].spatial) begin
      check(cycle == info_taken[index], $sformatf(
            "channel info %0d of frame %0d without SPATIAL delayed by %0d cycles",
            index,
            f,
            cycle - info_taken[index]
            ));
    end
  endfunction

  // BACKPRESSURE
  always @(posedge clk) begin
    profile.step();
    out_if.ready  <= profile.ready(0);
    info_if.ready <= profile.ready(1);
  end

  // DRIVERS
  // The info of a channel follows the channel's last value beat after a random delay, and now
  // and then after a long one.
  int unsigned lasts_sent = 0;

  task automatic drive_beat(value_beat_t beat, bit direct = 1'b0);
    if (direct) begin
      direct_driver.drive(beat);
    end else begin
      driver.drive(beat);
    end
    if (beat.last_in_channel) begin
      lasts_sent++;
    end
  endtask

  task automatic drive_infos(int unsigned count);
    for (int unsigned n = 0; n < count; n++) begin
      int unsigned delay;
      while (lasts_sent <= n) @(negedge clk);
      if (full_rate) begin
        delay = source.word() % (FullRateInfoDelay + 1);
      end else begin
        delay = source.chance(3) ? source.word() % LongInfoDelay : source.word() % MaxInfoDelay;
      end
      repeat (delay) @(negedge clk);
      info_driver.drive(info_stimulus[n], 1'b1);
    end
  endtask

  initial begin
    int unsigned seed;
    int unsigned reset_beats;
    string test;
    start_checks("tb_lrp_spatial", 50);
    report_display = 1'b1;
    if (!$value$plusargs("vectors=%s", vector_dir)) begin
      $fatal(1, "FAIL tb_lrp_spatial needs +vectors=DIR");
    end
    if (!$value$plusargs("bp_seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("reset_beats=%d", reset_beats)) begin
      reset_beats = DefaultResetBeats;
    end
    if (!$value$plusargs("test=%s", test)) begin
      test = "all";
    end
    source = new(longint'(seed) * 64'h9E37_79B9_7F4A_7C15 + 1);
    profile = new(source);
    profile.enabled = test != "fullrate";
    full_rate = test == "fullrate";
    driver = new(in_if, profile);
    direct_driver = new(in_if);
    info_driver = new(in_info_if);
    out_hold = new(out_if, "value beat");
    info_hold = new(info_if, "channel info");
    read_vectors();
    for (int f = 0; f < frames.size(); f++) begin
      delay_low.push_back(0);
      delay_high.push_back(0);
      wait_high.push_back(0);
    end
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

    // Reset in the middle of a frame, then the first beat of a fresh frame in the first cycle
    // after the reset
    configure(frames[0]);
    @(negedge clk);
    if (reset_beats > 0) begin
      fork
        begin
          for (int b = 0; b < reset_beats; b++) begin
            drive_beat(beats[b]);
          end
        end
        drive_infos(reset_beats / GroupsPerChannel);
      join
      repeat (source.word() % 8) @(negedge clk);
      #0.7 rst_n = 1'b0;
      events.sample(EventResetInFrame);
      repeat (3) begin
        @(negedge clk);
        check(!out_if.valid && !info_if.valid, "outputs valid during reset");
      end
    end else begin
      rst_n = 1'b0;
      repeat (3) @(negedge clk);
    end
    lasts_sent = 0;
    checking   = 1'b1;
    rst_n      = 1'b1;
    events.sample(EventBeatAfterReset);
    fork
      begin
        drive_beat(beats[0], 1'b1);
        for (int b = 1; b < BeatsPerFrame; b++) begin
          drive_beat(beats[b]);
        end
        run_remaining_frames();
      end
      drive_infos(infos.items.size());
    join
    while (!expected.done() || !infos.done()) @(posedge clk);
    repeat (200) @(posedge clk);
    check(!out_if.valid && !info_if.valid, "output after the last expected item");
    check(beat_taken.size() == beats.size() && info_taken.size() == info_stimulus.size(),
          "inputs taken beyond the vectors");
    for (int f = 0; f < frames.size(); f++) begin
      $display("tb_lrp_spatial: frame %0d SPATIAL %0d COLS %0d, beat delay %0d to %0d cycles%s", f,
               frames[f].spatial, columns(frames[f].cols), delay_low[f], delay_high[f],
               full_rate ? $sformatf(", first beat waited %0d", wait_high[f]) : "");
    end
    finish_checks(beats.size() + info_stimulus.size());
  end

  // The frame two back used the same buffer, so its snapshot must stay until it is done.
  task automatic run_remaining_frames();
    for (int f = 1; f < frames.size(); f++) begin
      if (f >= 2) begin
        while (infos.seen < (f - 1) * NumChannels) @(posedge clk);
        @(negedge clk);
      end
      configure(frames[f]);
      for (int b = 0; b < BeatsPerFrame; b++) begin
        drive_beat(beats[f*BeatsPerFrame+b]);
      end
    end
  endtask

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("FAIL tb_lrp_spatial watchdog after %0d cycles, %0d of %0d beats, %0d of %0d infos",
             WatchdogCycles, expected.seen, expected.items.size(), infos.seen, infos.items.size());
    $fatal(1, "FAIL tb_lrp_spatial watchdog");
  end

endmodule
