// Testbench of the peak search against vectors from the Python model.
module tb_lrp_peak;
  import lrp_pkg::*;
  import tb_lrp_pkg::*;

  localparam int unsigned MaxFrames = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic root_rst_n = 1'b0;  // the square-root checks see only the first reset
  always #1.5 clk = ~clk;


  // DUT
  snapshot_t [NumBuffers-1:0] snapshots;

  tb_lrp_stream_if #(
      .T(filtered_beat_t)
  ) in_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  tb_lrp_stream_if #(
      .T(channel_info_t)
  ) info_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  tb_lrp_stream_if #(
      .T(echo_item_t)
  ) out_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  hold_monitor #(echo_item_t) out_hold;

  lrp_peak u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .snapshots_i (snapshots),
      .in_valid_i  (in_if.valid),
      .in_ready_o  (in_if.ready),
      .in_i        (in_if.data),
      .info_valid_i(info_if.valid),
      .info_ready_o(info_if.ready),
      .info_i      (info_if.data),
      .out_valid_o (out_if.valid),
      .out_ready_i (out_if.ready),
      .out_o       (out_if.data)
  );

  // SQUARE ROOT
  // The root is checked by its defining bounds, r * r <= x < (r + 1) * (r + 1), exhaustively at
  // 12 bits and on random and edge radicands at the 68 bits the threshold uses.
  localparam int unsigned SmallWidth = 12;
  localparam int unsigned FullWidth = 68;
  localparam int unsigned CheckWidth = 2 * FullWidth;

  typedef logic [CheckWidth-1:0] wide_t;

  logic                    small_start;
  logic [  SmallWidth-1:0] small_radicand;
  logic                    small_done;
  logic [SmallWidth/2-1:0] small_root;
  logic                    full_start;
  logic [   FullWidth-1:0] full_radicand;
  logic                    full_done;
  logic [ FullWidth/2-1:0] full_root;
  bit                      roots_finished = 1'b0;

  lrp_isqrt #(
      .RadicandWidth(SmallWidth)
  ) u_isqrt_small (
      .clk_i     (clk),
      .rst_ni    (root_rst_n),
      .start_i   (small_start),
      .radicand_i(small_radicand),
      .busy_o    (),
      .done_o    (small_done),
      .root_o    (small_root)
  );

  lrp_isqrt #(
      .RadicandWidth(FullWidth)
  ) u_isqrt_full (
      .clk_i     (clk),
      .rst_ni    (root_rst_n),
      .start_i   (full_start),
      .radicand_i(full_radicand),
      .busy_o    (),
      .done_o    (full_done),
      .root_o    (full_root)
  );

  task automatic check_root(wide_t radicand, wide_t root);
    check(root * root <= radicand && (root + 1) * (root + 1) > radicand, $sformatf(
          "square root of %0d is %0d", radicand, root));
  endtask

  initial begin
    wide_t value;
    small_start = 1'b0;
    full_start  = 1'b0;
    repeat (3) @(negedge clk);
    root_rst_n = 1'b1;
    for (int x = 0; x < (1 << SmallWidth); x++) begin
      @(negedge clk);
      small_start    = 1'b1;
      small_radicand = SmallWidth'(x);
      @(negedge clk);
      small_start = 1'b0;
      while (!small_done) @(negedge clk);
      check_root(wide_t'(x), wide_t'(small_root));
    end
    for (int n = 0; n < 3000; n++) begin
      unique case (n % 4)
        0: value = wide_t'({$urandom, $urandom, $urandom}) >> (n % 37);
        1: value = wide_t'({$urandom_range(0, 3), $urandom}) ** 2;
        2: value = wide_t'({$urandom_range(0, 3), $urandom} + 1) ** 2 - 1;
        default: value = (wide_t'(1) << FullWidth) - wide_t'($urandom_range(1, 4));
      endcase
      value = value & ((wide_t'(1) << FullWidth) - 1);
      @(negedge clk);
      full_start    = 1'b1;
      full_radicand = FullWidth'(value);
      @(negedge clk);
      full_start = 1'b0;
      while (!full_done) @(negedge clk);
      check_root(value, wide_t'(full_root));
    end
    roots_finished = 1'b1;
  end

  // VECTORS
  string directory;
  int num_configs, num_beats, num_infos, num_expected;
  int config_buffer[MaxFrames], config_radius[MaxFrames], config_k[MaxFrames];
  int config_length[MaxFrames];
  logic [7:0] config_taps[MaxFrames][16];
  int beat_frame[], beat_buffer[], beat_channel[], beat_group[];
  bit beat_windowed[], beat_last_channel[], beat_last_frame[];
  filtered_t beat_values[][4];
  int info_frame[], info_buffer[], info_channel[], info_release[];
  ambient_t info_ambient[];
  ambient_t info_ambient_var[];
  bit info_windowed[], info_saturated[], info_pileup[], info_last_frame[], info_ue[];
  int exp_kind[], exp_buffer[], exp_channel[], exp_echo[], exp_bin[], exp_count[];
  filtered_t exp_hood[][5];
  filtered_t exp_background[];
  logic [SqrtWidth-1:0] exp_sigma[];
  bit exp_windowed[], exp_saturated[], exp_pileup[], exp_ue[];

  task automatic read_vectors();
    int fd, n, frame;
    fd = open_vector(directory, "counts.txt", "tb_lrp_peak");
    n  = $fscanf(fd, "%d %d %d %d", num_configs, num_beats, num_infos, num_expected);
    $fclose(fd);
    if (n != 4 || num_configs > MaxFrames) $fatal(1, "bad counts.txt");

    fd = open_vector(directory, "config.txt", "tb_lrp_peak");
    for (int i = 0; i < num_configs; i++) begin
      n = $fscanf(
          fd,
          "%d %d %d %d %d",
          frame,
          config_buffer[i],
          config_radius[i],
          config_k[i],
          config_length[i]
      );
      if (n != 5 || frame != i) $fatal(1, "bad config.txt line %0d", i);
      for (int t = 0; t < 16; t++) begin
        n = $fscanf(fd, "%h", config_taps[i][t]);
        if (n != 1) $fatal(1, "bad tap in config.txt line %0d", i);
      end
    end
    $fclose(fd);

    beat_frame = new[num_beats];
    beat_buffer = new[num_beats];
    beat_channel = new[num_beats];
    beat_group = new[num_beats];
    beat_windowed = new[num_beats];
    beat_last_channel = new[num_beats];
    beat_last_frame = new[num_beats];
    beat_values = new[num_beats];
    fd = open_vector(directory, "beats.txt", "tb_lrp_peak");
    for (int i = 0; i < num_beats; i++) begin
      n = $fscanf(
          fd,
          "%d %d %h %h %d %d %d %h %h %h %h",
          beat_frame[i],
          beat_buffer[i],
          beat_channel[i],
          beat_group[i],
          beat_windowed[i],
          beat_last_channel[i],
          beat_last_frame[i],
          beat_values[i][0],
          beat_values[i][1],
          beat_values[i][2],
          beat_values[i][3]
      );
      if (n != 11) $fatal(1, "bad beats.txt line %0d", i);
    end
    $fclose(fd);

    info_frame = new[num_infos];
    info_buffer = new[num_infos];
    info_channel = new[num_infos];
    info_release = new[num_infos];
    info_ambient = new[num_infos];
    info_ambient_var = new[num_infos];
    info_windowed = new[num_infos];
    info_saturated = new[num_infos];
    info_pileup = new[num_infos];
    info_last_frame = new[num_infos];
    info_ue = new[num_infos];
    fd = open_vector(directory, "infos.txt", "tb_lrp_peak");
    for (int i = 0; i < num_infos; i++) begin
      n = $fscanf(
          fd,
          "%d %d %h %h %h %d %d %d %d %d %d",
          info_frame[i],
          info_buffer[i],
          info_channel[i],
          info_ambient[i],
          info_ambient_var[i],
          info_windowed[i],
          info_saturated[i],
          info_pileup[i],
          info_last_frame[i],
          info_release[i],
          info_ue[i]
      );
      if (n != 11) $fatal(1, "bad infos.txt line %0d", i);
    end
    $fclose(fd);

    exp_kind = new[num_expected];
    exp_buffer = new[num_expected];
    exp_channel = new[num_expected];
    exp_echo = new[num_expected];
    exp_bin = new[num_expected];
    exp_count = new[num_expected];
    exp_hood = new[num_expected];
    exp_background = new[num_expected];
    exp_sigma = new[num_expected];
    exp_windowed = new[num_expected];
    exp_saturated = new[num_expected];
    exp_pileup = new[num_expected];
    exp_ue = new[num_expected];
    fd = open_vector(directory, "expected.txt", "tb_lrp_peak");
    for (int i = 0; i < num_expected; i++) begin
      n = $fscanf(
          fd,
          "%d %d %h %d %d %h %h %h %h %h %h %h %d %d %d %d %d",
          exp_kind[i],
          exp_buffer[i],
          exp_channel[i],
          exp_echo[i],
          exp_bin[i],
          exp_hood[i][0],
          exp_hood[i][1],
          exp_hood[i][2],
          exp_hood[i][3],
          exp_hood[i][4],
          exp_background[i],
          exp_sigma[i],
          exp_windowed[i],
          exp_saturated[i],
          exp_pileup[i],
          exp_count[i],
          exp_ue[i]
      );
      if (n != 17) $fatal(1, "bad expected.txt line %0d", i);
    end
    $fclose(fd);
  endtask

  // KNOBS
  int valid_pct = 80;
  int info_pct = 50;
  int ready_pct = 70;
  int reset_cycle = -1;
  int max_cycles = 3_000_000;
  bit rate_check = 1'b0;
  int stall_cycles = 0;

  // STATE
  int cycle = 0;
  int beat_index = 0;
  int beats_accepted = 0;
  int info_index = 0;
  int expected_index = 0;
  int frame_ends = 0;
  int configured_frame = -1;
  bit resetting = 1'b0;

  function automatic void fail(string message);
    report_error($sformatf("item %0d: %s", expected_index, message));
  endfunction

  task automatic check_item(echo_item_t item);
    int i;
    i = expected_index;
    if (i >= num_expected) begin
      fail("unexpected item");
      return;
    end
    if (int'(item.kind) != exp_kind[i]) begin
      fail($sformatf("kind %0d, expected %0d", item.kind, exp_kind[i]));
    end else if (int'(item.buffer) != exp_buffer[i]) begin
      fail($sformatf("buffer %0d, expected %0d", item.buffer, exp_buffer[i]));
    end else if (exp_kind[i] == int'(ItemFrameEnd)) begin
      if (item.ue !== 1'b0) begin
        fail("frame end carries the UE flag");
      end
    end else begin
      if (int'(item.channel) != exp_channel[i]) begin
        fail($sformatf("channel %0d, expected %0d", item.channel, exp_channel[i]));
      end
      if (int'(item.echo_count) != exp_count[i]) begin
        fail($sformatf("echo count %0d, expected %0d", item.echo_count, exp_count[i]));
      end
      if (item.background != exp_background[i] || item.sigma != exp_sigma[i]) begin
        fail($sformatf(
             "background %h sigma %h, expected %h %h",
             item.background,
             item.sigma,
             exp_background[i],
             exp_sigma[i]
             ));
      end
      if (item.windowed != exp_windowed[i] || item.saturated != exp_saturated[i]
          || item.pileup_clamped != exp_pileup[i] || item.ue != exp_ue[i]) begin
        fail("channel flags differ");
      end
      if (exp_kind[i] == int'(ItemEcho)) begin
        if (int'(item.echo) != exp_echo[i] || int'(item.bin) != exp_bin[i]) begin
          fail($sformatf(
               "echo %0d bin %0d, expected %0d %0d", item.echo, item.bin, exp_echo[i], exp_bin[i]));
        end
        for (int n = 0; n < 5; n++) begin
          if (item.neighbourhood[n] != exp_hood[i][n]) begin
            fail($sformatf("neighbour %0d %h, expected %h", n, item.neighbourhood[n], exp_hood[i][n]
                 ));
          end
        end
      end
    end
    checks++;
    expected_index++;
    if (item.kind == ItemFrameEnd) begin
      frame_ends++;
    end
  endtask

  function automatic snapshot_t make_snapshot(int frame);
    snapshot_t s;
    s                     = '0;
    s.valid               = 1'b1;
    s.profile.nms_radius  = 3'(config_radius[frame]);
    s.profile.threshold_k = 8'(config_k[frame]);
    s.kernel_meta.length  = 5'(config_length[frame]);
    for (int t = 0; t < 16; t++) begin
      s.kernel_taps[t] = config_taps[frame][t];
    end
    return s;
  endfunction

  // DRIVERS AND MONITOR
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n || resetting) begin
      in_if.valid      <= 1'b0;
      info_if.valid    <= 1'b0;
      out_if.ready     <= 1'b0;
      beat_index       <= 0;
      beats_accepted   <= 0;
      info_index       <= 0;
      expected_index   <= 0;
      frame_ends       <= 0;
      configured_frame <= -1;
    end else begin
      // Beats
      if (in_if.valid && in_if.ready) begin
        beats_accepted <= beats_accepted + 1;
      end
      if (!in_if.valid || in_if.ready) begin
        int next;
        next = beat_index + ((in_if.valid && in_if.ready) ? 1 : 0);
        in_if.valid <= 1'b0;
        if (next < num_beats && percent_chance(
                valid_pct
            ) && frame_ends >= beat_frame[next] - 1) begin
          if (configured_frame != beat_frame[next]) begin
            snapshots[beat_buffer[next]] <= make_snapshot(beat_frame[next]);
            configured_frame <= beat_frame[next];
          end
          in_if.valid                <= 1'b1;
          in_if.data.buffer          <= buffer_t'(beat_buffer[next]);
          in_if.data.channel         <= channel_t'(beat_channel[next]);
          in_if.data.group           <= group_t'(beat_group[next]);
          in_if.data.windowed        <= beat_windowed[next];
          in_if.data.last_in_channel <= beat_last_channel[next];
          in_if.data.last_in_frame   <= beat_last_frame[next];
          for (int k = 0; k < 4; k++) begin
            in_if.data.values[k] <= beat_values[next][k];
          end
        end else begin
          in_if.data <= 'x;
        end
        beat_index <= next;
      end

      // Channel infos
      if (!info_if.valid || info_if.ready) begin
        int next;
        next = info_index + ((info_if.valid && info_if.ready) ? 1 : 0);
        info_if.valid <= 1'b0;
        info_if.data  <= 'x;
        // At full rate each info follows its channel's last beat, 256 beats per channel.
        if (next < num_infos
            && beats_accepted > (rate_check ? 256 * (next + 1) - 1 : info_release[next]) && percent_chance(
                info_pct
            )) begin
          info_if.valid               <= 1'b1;
          info_if.data.buffer         <= buffer_t'(info_buffer[next]);
          info_if.data.channel        <= channel_t'(info_channel[next]);
          info_if.data.ambient        <= info_ambient[next];
          info_if.data.ambient_var    <= info_ambient_var[next];
          info_if.data.windowed       <= info_windowed[next];
          info_if.data.saturated      <= info_saturated[next];
          info_if.data.pileup_clamped <= info_pileup[next];
          info_if.data.last_in_frame  <= info_last_frame[next];
          info_if.data.ue             <= info_ue[next];
        end
        info_index <= next;
      end

      if (in_if.valid && !in_if.ready) begin
        stall_cycles <= stall_cycles + 1;
      end

      // Items
      if (out_if.valid && out_if.ready) begin
        check_item(out_if.data);
      end
      out_if.ready <= percent_chance(ready_pct);
    end
  end

  // RESET IN TRAFFIC
  // A reset in the middle of the run restarts the stimulus, and every item after it must match
  // the vectors from the start.
  initial begin
    start_checks("tb_lrp_peak");
    if (!$value$plusargs("vectors=%s", directory)) $fatal(1, "+vectors=DIR is required");
    void'($value$plusargs("valid_pct=%d", valid_pct));
    void'($value$plusargs("info_pct=%d", info_pct));
    void'($value$plusargs("ready_pct=%d", ready_pct));
    void'($value$plusargs("reset_cycle=%d", reset_cycle));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    rate_check = $test$plusargs("rate_check");
    out_hold   = new(out_if, "echo item");
    fork
      out_hold.run();
    join_none
    read_vectors();
    snapshots     = '0;
    in_if.valid   = 1'b0;
    info_if.valid = 1'b0;
    out_if.ready  = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    if (reset_cycle > 0) begin
      repeat (reset_cycle) @(posedge clk);
      if (expected_index == 0) $fatal(1, "reset_cycle %0d comes before any item", reset_cycle);
      $display("reset after %0d items", expected_index);
      #0.7 rst_n = 1'b0;
      resetting = 1'b1;
      repeat (3) @(posedge clk);
      if (out_if.valid || in_if.ready || info_if.ready) begin
        report_error("outputs not idle during reset");
      end
      rst_n <= 1'b1;
      @(posedge clk);
      resetting = 1'b0;
    end
  end

  // END OF TEST
  always @(posedge clk) begin
    if (rst_n && !resetting && expected_index == num_expected && num_expected > 0
        && roots_finished) begin
      repeat (200) @(posedge clk);
      if (out_if.valid) begin
        report_error("item after the last expected one");
      end
      if (rate_check) begin
        // With the infos on time and the output always ready, the input must never stall.
        $display("peak: %0d beats, %0d stalled cycles", num_beats, stall_cycles);
        check(stall_cycles == 0, "input stalled at full rate");
      end
      finish_checks(num_expected);
    end
    if (cycle > max_cycles) begin
      $display("FAIL tb_lrp_peak watchdog after %0d cycles at item %0d of %0d", cycle,
               expected_index, num_expected);
      $fatal(1, "watchdog");
    end
  end

endmodule
