// Testbench of the range unit against vectors from the Python model.
module tb_lrp_range;
  import lrp_pkg::*;
  import tb_lrp_pkg::*;

  localparam int unsigned MaxFrames = 64;
  localparam int unsigned ChannelPeriod = NumBins / BinsPerGroup;  // cycles per channel

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.5 clk = ~clk;

  // DUT
  snapshot_t [NumBuffers-1:0] snapshots;
  frame_shots_t [NumBuffers-1:0] frame_shots;

  tb_lrp_stream_if #(
      .T(echo_item_t)
  ) in_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  tb_lrp_stream_if #(
      .T(point_item_t)
  ) out_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  hold_monitor #(point_item_t) out_hold;

  lrp_range u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .snapshots_i  (snapshots),
      .frame_shots_i(frame_shots),
      .in_valid_i   (in_if.valid),
      .in_ready_o   (in_if.ready),
      .in_i         (in_if.data),
      .out_valid_o  (out_if.valid),
      .out_ready_i  (out_if.ready),
      .out_o        (out_if.data)
  );

  // VECTORS
  string directory;
  int num_configs, num_items, num_expected;
  int config_buffer[MaxFrames], config_centre[MaxFrames], config_bin_shift[MaxFrames];
  int config_zoom_shift[MaxFrames], config_interp[MaxFrames], config_spatial[MaxFrames];
  logic [TickWidth-1:0] config_start[MaxFrames][NumChannels][NumWindows];
  logic [OffsetWidth-1:0] config_offset[MaxFrames][NumChannels];
  shot_count_t config_counts[MaxFrames][NumShifts];
  shift_t config_shift[MaxFrames][NumChannels];
  int item_frame[], item_kind[], item_buffer[], item_channel[], item_echo[], item_bin[];
  int item_count[];
  filtered_t item_hood[][5];
  filtered_t item_background[];
  logic [SqrtWidth-1:0] item_sigma[];
  bit item_windowed[], item_saturated[], item_pileup[], item_ue[];
  int exp_kind[], exp_buffer[], exp_channel[], exp_echo[], exp_count[];
  logic [31:0] exp_distance[], exp_position[], exp_intensity[], exp_raw_intensity[];
  logic [31:0] exp_confidence[];
  bit exp_windowed[], exp_window[], exp_saturated[], exp_pileup[], exp_ue[];

  task automatic read_vectors();
    int fd, n, frame, channel;
    fd = open_vector(directory, "counts.txt", "tb_lrp_range");
    n  = $fscanf(fd, "%d %d %d", num_configs, num_items, num_expected);
    $fclose(fd);
    if (n != 3 || num_configs > MaxFrames) $fatal(1, "bad counts.txt");

    fd = open_vector(directory, "config.txt", "tb_lrp_range");
    for (int i = 0; i < num_configs; i++) begin
      n = $fscanf(
          fd,
          "%d %d %d %d %d %d %d",
          frame,
          config_buffer[i],
          config_centre[i],
          config_bin_shift[i],
          config_zoom_shift[i],
          config_interp[i],
          config_spatial[i]
      );
      if (n != 7 || frame != i) $fatal(1, "bad config.txt line %0d", i);
      for (int s = 0; s < NumShifts; s++) begin
        if ($fscanf(fd, "%d", config_counts[i][s]) != 1) $fatal(1, "bad config.txt line %0d", i);
      end
    end
    $fclose(fd);

    fd = open_vector(directory, "channels.txt", "tb_lrp_range");
    for (int i = 0; i < num_configs * NumChannels; i++) begin
      logic [TickWidth-1:0] start0, start1;
      logic [OffsetWidth-1:0] offset;
      int shift;
      n = $fscanf(fd, "%d %h %h %h %h %d", frame, channel, start0, start1, offset, shift);
      if (n != 6) $fatal(1, "bad channels.txt line %0d", i);
      config_shift[frame][channel] = shift_t'(shift);
      config_start[frame][channel][0] = start0;
      config_start[frame][channel][1] = start1;
      config_offset[frame][channel] = offset;
    end
    $fclose(fd);

    item_frame = new[num_items];
    item_kind = new[num_items];
    item_buffer = new[num_items];
    item_channel = new[num_items];
    item_echo = new[num_items];
    item_bin = new[num_items];
    item_count = new[num_items];
    item_hood = new[num_items];
    item_background = new[num_items];
    item_sigma = new[num_items];
    item_windowed = new[num_items];
    item_saturated = new[num_items];
    item_pileup = new[num_items];
    item_ue = new[num_items];
    fd = open_vector(directory, "items.txt", "tb_lrp_range");
    for (int i = 0; i < num_items; i++) begin
      n = $fscanf(
          fd,
          "%d %d %d %h %d %h %h %h %h %h %h %h %h %d %d %d %d %d",
          item_frame[i],
          item_kind[i],
          item_buffer[i],
          item_channel[i],
          item_echo[i],
          item_bin[i],
          item_hood[i][0],
          item_hood[i][1],
          item_hood[i][2],
          item_hood[i][3],
          item_hood[i][4],
          item_background[i],
          item_sigma[i],
          item_windowed[i],
          item_saturated[i],
          item_pileup[i],
          item_count[i],
          item_ue[i]
      );
      if (n != 18) $fatal(1, "bad items.txt line %0d", i);
    end
    $fclose(fd);

    exp_kind = new[num_expected];
    exp_buffer = new[num_expected];
    exp_channel = new[num_expected];
    exp_echo = new[num_expected];
    exp_count = new[num_expected];
    exp_distance = new[num_expected];
    exp_position = new[num_expected];
    exp_intensity = new[num_expected];
    exp_raw_intensity = new[num_expected];
    exp_confidence = new[num_expected];
    exp_windowed = new[num_expected];
    exp_window = new[num_expected];
    exp_saturated = new[num_expected];
    exp_pileup = new[num_expected];
    exp_ue = new[num_expected];
    fd = open_vector(directory, "expected.txt", "tb_lrp_range");
    for (int i = 0; i < num_expected; i++) begin
      n = $fscanf(
          fd,
          "%d %d %h %d %h %h %h %h %h %d %d %d %d %d %d",
          exp_kind[i],
          exp_buffer[i],
          exp_channel[i],
          exp_echo[i],
          exp_distance[i],
          exp_position[i],
          exp_intensity[i],
          exp_raw_intensity[i],
          exp_confidence[i],
          exp_windowed[i],
          exp_window[i],
          exp_saturated[i],
          exp_pileup[i],
          exp_count[i],
          exp_ue[i]
      );
      if (n != 15) $fatal(1, "bad expected.txt line %0d", i);
    end
    $fclose(fd);
  endtask

  // KNOBS
  int valid_pct = 80;
  int ready_pct = 70;
  int reset_cycle = -1;
  int max_cycles = 2_000_000;
  bit rate_check = 1'b0;

  // STATE
  int cycle = 0;
  int item_index = 0;
  int expected_index = 0;
  int frame_ends = 0;
  int configured_frame = -1;
  bit resetting = 1'b0;
  int first_in_cycle = -1;
  int last_out_cycle = 0;
  int channel_ends = 0;

  function automatic void fail(string message);
    report_error($sformatf("item %0d: %s", expected_index, message));
  endfunction

  task automatic check_item(point_item_t item);
    int i;
    i = expected_index;
    if (i >= num_expected) begin
      fail("unexpected item");
      return;
    end
    if (int'(item.kind) != exp_kind[i] || int'(item.buffer) != exp_buffer[i]) begin
      fail($sformatf(
           "kind %0d buffer %0d, expected %0d %0d",
           item.kind,
           item.buffer,
           exp_kind[i],
           exp_buffer[i]
           ));
    end else if (exp_kind[i] != int'(ItemFrameEnd)) begin
      if (int'(item.channel) != exp_channel[i] || int'(item.echo_count) != exp_count[i]
          || item.windowed != exp_windowed[i] || item.saturated != exp_saturated[i]
          || item.pileup_clamped != exp_pileup[i] || item.ue != exp_ue[i]) begin
        fail($sformatf(
             "channel %0d count %0d flags %b%b%b%b, expected %0d %0d %b%b%b%b",
             item.channel,
             item.echo_count,
             item.windowed,
             item.saturated,
             item.pileup_clamped,
             item.ue,
             exp_channel[i],
             exp_count[i],
             exp_windowed[i],
             exp_saturated[i],
             exp_pileup[i],
             exp_ue[i]
             ));
      end
      if (exp_kind[i] == int'(ItemEcho)) begin
        if (int'(item.echo) != exp_echo[i] || item.window != exp_window[i]) begin
          fail($sformatf(
               "echo %0d window %0d, expected %0d %0d",
               item.echo,
               item.window,
               exp_echo[i],
               exp_window[i]
               ));
        end
        if (32'(item.distance) != exp_distance[i]) begin
          fail($sformatf("distance %h, expected %h", item.distance, exp_distance[i]));
        end
        if (32'(item.position) != exp_position[i]) begin
          fail($sformatf("position %h, expected %h", item.position, exp_position[i]));
        end
        if (32'(item.intensity) != exp_intensity[i]) begin
          fail($sformatf("intensity %h, expected %h", item.intensity, exp_intensity[i]));
        end
        if (32'(item.raw_intensity) != exp_raw_intensity[i]) begin
          fail($sformatf("raw intensity %h, expected %h", item.raw_intensity, exp_raw_intensity[i]
               ));
        end
        if (32'(item.confidence) != exp_confidence[i]) begin
          fail($sformatf("confidence %h, expected %h", item.confidence, exp_confidence[i]));
        end
      end
    end
    if (exp_kind[i] != int'(ItemEcho) && (item.intensity != '0 || item.raw_intensity != '0)) begin
      fail($sformatf(
           "end item with intensity %h and raw intensity %h", item.intensity, item.raw_intensity));
    end
    checks++;
    expected_index++;
    if (item.kind == ItemFrameEnd) begin
      frame_ends++;
    end
    if (item.kind == ItemChannelEnd) begin
      channel_ends++;
    end
  endtask

  function automatic snapshot_t make_snapshot(int frame);
    snapshot_t s;
    s                    = '0;
    s.valid              = 1'b1;
    s.profile.bin_shift  = BinShiftWidth'(config_bin_shift[frame]);
    s.profile.zoom_shift = ZoomShiftWidth'(config_zoom_shift[frame]);
    s.profile.interp     = interp_e'(config_interp[frame]);
    s.profile.spatial    = config_spatial[frame][0];
    s.kernel_meta.centre = TapIndexWidth'(config_centre[frame]);
    s.kernel_meta.length = 5'd16;
    for (int c = 0; c < NumChannels; c++) begin
      s.offsets[c] = config_offset[frame][c];
      s.shifts[c]  = config_shift[frame][c];
      for (int w = 0; w < NumWindows; w++) begin
        s.windows[c][w].valid = 1'b1;
        s.windows[c][w].start = config_start[frame][c][w];
      end
    end
    return s;
  endfunction

  // DRIVER AND MONITOR
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n || resetting) begin
      in_if.valid      <= 1'b0;
      out_if.ready     <= 1'b0;
      item_index       <= 0;
      expected_index   <= 0;
      frame_ends       <= 0;
      channel_ends     <= 0;
      configured_frame <= -1;
    end else begin
      if (!in_if.valid || in_if.ready) begin
        int next;
        next = item_index + ((in_if.valid && in_if.ready) ? 1 : 0);
        in_if.valid <= 1'b0;
        in_if.data  <= 'x;
        if (next < num_items && percent_chance(
                valid_pct
            ) && frame_ends >= item_frame[next] - 1) begin
          if (configured_frame != item_frame[next]) begin
            snapshots[item_buffer[next]] <= make_snapshot(item_frame[next]);
            for (int s = 0; s < NumShifts; s++) begin
              frame_shots[item_buffer[next]].fired[s] <= config_counts[item_frame[next]][s];
            end
            configured_frame <= item_frame[next];
          end
          if (first_in_cycle < 0) begin
            first_in_cycle <= cycle;
          end
          in_if.valid        <= 1'b1;
          in_if.data.kind    <= item_e'(item_kind[next]);
          in_if.data.buffer  <= buffer_t'(item_buffer[next]);
          in_if.data.channel <= channel_t'(item_channel[next]);
          in_if.data.echo    <= echo_t'(item_echo[next]);
          in_if.data.bin     <= bin_t'(item_bin[next]);
          for (int k = 0; k < 5; k++) begin
            in_if.data.neighbourhood[k] <= item_hood[next][k];
          end
          in_if.data.background     <= item_background[next];
          in_if.data.sigma          <= item_sigma[next];
          in_if.data.windowed       <= item_windowed[next];
          in_if.data.saturated      <= item_saturated[next];
          in_if.data.pileup_clamped <= item_pileup[next];
          in_if.data.ue             <= item_ue[next];
          in_if.data.echo_count     <= 3'(item_count[next]);
        end
        item_index <= next;
      end

      if (out_if.valid && out_if.ready) begin
        check_item(out_if.data);
        last_out_cycle <= cycle;
      end
      out_if.ready <= percent_chance(ready_pct);
    end
  end

  initial begin
    start_checks("tb_lrp_range");
    if (!$value$plusargs("vectors=%s", directory)) $fatal(1, "+vectors=DIR is required");
    void'($value$plusargs("valid_pct=%d", valid_pct));
    void'($value$plusargs("ready_pct=%d", ready_pct));
    void'($value$plusargs("reset_cycle=%d", reset_cycle));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    rate_check = $test$plusargs("rate_check");
    out_hold   = new(out_if, "point item");
    fork
      out_hold.run();
    join_none
    read_vectors();
    snapshots    = '0;
    frame_shots  = '0;
    in_if.valid  = 1'b0;
    out_if.ready = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // Reset in traffic: the stimulus restarts and must match the vectors from the start.
    if (reset_cycle > 0) begin
      repeat (reset_cycle) @(posedge clk);
      if (expected_index == 0) $fatal(1, "reset_cycle %0d comes before any item", reset_cycle);
      $display("reset after %0d items", expected_index);
      #0.7 rst_n = 1'b0;
      resetting = 1'b1;
      repeat (3) @(posedge clk);
      if (out_if.valid || in_if.ready) begin
        report_error("ports not idle during reset");
      end
      rst_n <= 1'b1;
      @(posedge clk);
      resetting = 1'b0;
    end
  end

  // END OF TEST
  always @(posedge clk) begin
    if (rst_n && !resetting && expected_index == num_expected && num_expected > 0) begin
      repeat (100) @(posedge clk);
      if (out_if.valid) begin
        report_error("item after the last expected one");
      end
      if (rate_check) begin
        // Every channel of the vectors must fit in one readout period of a channel.
        int span;
        span = last_out_cycle - first_in_cycle;
        $display("range: %0d channels in %0d cycles, %0d cycles per channel", channel_ends, span,
                 span / channel_ends);
        check(span <= int'(ChannelPeriod) * channel_ends, $sformatf(
              "throughput below one channel per %0d cycles", ChannelPeriod));
      end
      finish_checks(num_expected);
    end
    if (cycle > max_cycles) begin
      $display("FAIL tb_lrp_range watchdog after %0d cycles at item %0d of %0d", cycle,
               expected_index, num_expected);
      $fatal(1, "watchdog");
    end
  end

endmodule
