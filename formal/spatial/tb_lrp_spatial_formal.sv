module tb_lrp_spatial_formal;
  timeunit 1ns; timeprecision 1ps;

  import lrp_pkg::*;

  localparam int unsigned Channels = 16;
  localparam int unsigned Groups = 4;
  localparam int unsigned ColsLimit = 4;
  localparam int unsigned ChannelBits = $clog2(Channels);
  localparam int unsigned GroupBits = $clog2(Groups);
  localparam int unsigned SettingsWidth = 3 * SpatialWeightWidth + GateFactorWidth;
  localparam int unsigned Frames = 2000;
  localparam int unsigned WatchdogCycles = 20_000;  // cycles without a beat or info leaving

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.5 clk = ~clk;

  logic in_valid;
  value_t [BinsPerGroup-1:0] in_values;
  logic in_windowed;
  buffer_t start_buffer;
  logic info_valid;
  ambient_t info_ambient;
  logic [2:0] info_flags;
  logic out_ready;
  logic info_ready;
  logic [NumBuffers-1:0] spatial;
  cols_e [NumBuffers-1:0] cols;
  logic [NumBuffers-1:0] zoom;
  logic [NumBuffers-1:0][Channels-1:0] mask;
  logic [NumBuffers-1:0][Channels-1:0] windowed;
  logic [NumBuffers-1:0][SettingsWidth-1:0] settings;
  logic [ChannelBits-1:0] watch_channel;
  logic [GroupBits-1:0] watch_group;

  lrp_spatial_formal #(
      .Channels (Channels),
      .Groups   (Groups),
      .ColsLimit(ColsLimit)
  ) u_harness (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .in_valid_i     (in_valid),
      .in_values_i    (in_values),
      .in_windowed_i  (in_windowed),
      .start_buffer_i (start_buffer),
      .info_valid_i   (info_valid),
      .info_ambient_i (info_ambient),
      .info_flags_i   (info_flags),
      .out_ready_i    (out_ready),
      .info_ready_i   (info_ready),
      .spatial_i      (spatial),
      .cols_i         (cols),
      .zoom_i         (zoom),
      .mask_i         (mask),
      .windowed_i     (windowed),
      .settings_i     (settings),
      .watch_channel_i(watch_channel),
      .watch_group_i  (watch_group)
  );

  int unsigned seed;
  int unsigned in_rate = 80;
  int unsigned out_rate = 80;
  int unsigned info_rate = 80;
  int unsigned frames_out = 0;
  int unsigned ring_frames = 0;
  int unsigned pass_frames = 0;
  int unsigned issues = 0;
  int unsigned word_checks = 0;
  int unsigned idle_cycles = 0;
  int unsigned cols_seen[4] = '{0, 0, 0, 0};

  // SETTINGS
  // A buffer takes new settings once its frame has left, as at a boundary.
  task automatic draw_settings(int buffer);
    int unsigned kind;
    kind = $urandom_range(9);
    spatial[buffer] = kind < 7;
    case ($urandom_range(2))
      0: cols[buffer] = Cols1;
      1: cols[buffer] = Cols2;
      default: cols[buffer] = Cols4;
    endcase
    zoom[buffer] = $urandom_range(3) == 0;
    for (int channel = 0; channel < Channels; channel++) begin
      mask[buffer][channel] = $urandom_range(9) != 0;
      windowed[buffer][channel] = $urandom_range(3) == 0;
    end
    settings[buffer] = SettingsWidth'({$urandom, $urandom});
  endtask

  logic [NumBuffers-1:0] busy_before;

  always @(negedge clk) begin
    if (rst_n) begin
      for (int buffer = 0; buffer < NumBuffers; buffer++) begin
        if (busy_before[buffer] && !u_harness.buffer_busy[buffer] &&
            !(in_valid && !u_harness.in_open_q && start_buffer == buffer_t'(buffer))) begin
          draw_settings(buffer);
        end
      end
      busy_before = u_harness.buffer_busy;
    end
  end

  // STREAMS
  // Beats and infos stay up until taken. Rates change every few hundred cycles, down to long
  // stalls on either side.
  always @(negedge clk) begin
    if (!rst_n) begin
      in_valid = 1'b0;
      info_valid = 1'b0;
    end else begin
      if ($urandom_range(299) == 0) begin
        in_rate = $urandom_range(1) ? 95 : $urandom_range(5, 100);
        out_rate = $urandom_range(1) ? 95 : $urandom_range(5, 100);
        info_rate = $urandom_range(1) ? 95 : $urandom_range(5, 100);
      end
      out_ready = $urandom_range(99) < out_rate;
      info_ready = $urandom_range(99) < info_rate;

      if (!u_harness.in_wait_q) begin
        in_valid = 1'b0;
        if ($urandom_range(99) < in_rate) begin
          if (u_harness.in_open_q) begin
            in_valid = 1'b1;
          end else begin
            start_buffer = buffer_t'($urandom_range(NumBuffers - 1));
            in_valid = !u_harness.buffer_busy[start_buffer];
          end
          for (int lane = 0; lane < BinsPerGroup; lane++) begin
            in_values[lane] = value_t'($urandom);
          end
          in_windowed = 1'($urandom);
        end
      end

      if (!u_harness.info_wait_q) begin
        info_valid = u_harness.info_due && $urandom_range(99) < info_rate;
        info_ambient = ambient_t'({$urandom, $urandom});
        info_flags = 3'($urandom);
      end
    end
  end

  // TALLIES AND WATCHDOG
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_harness.out_fire || u_harness.info_out_fire) begin
        idle_cycles = 0;
      end else if (u_harness.beats_in_unit_q != '0 || u_harness.buffer_busy != '0) begin
        idle_cycles++;
      end
      if (u_harness.out_fire && u_harness.out_beat.last_in_frame) begin
        frames_out++;
      end
      if (u_harness.in_start) begin
        if (spatial[start_buffer]) begin
          ring_frames++;
          cols_seen[cols[start_buffer]]++;
        end else begin
          pass_frames++;
        end
      end
      if (u_harness.issue) begin
        issues++;
      end
      if (u_harness.advance) begin
        word_checks += $countones(u_harness.watch_2_q);
      end
      if (idle_cycles > WatchdogCycles) begin
        $display("FAIL tb_lrp_spatial_formal watchdog, nothing left the unit for %0d cycles",
                 idle_cycles);
        $fatal(1, "watchdog");
      end
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    in_valid = 1'b0;
    in_values = '0;
    in_windowed = 1'b0;
    start_buffer = '0;
    info_valid = 1'b0;
    info_ambient = '0;
    info_flags = '0;
    out_ready = 1'b0;
    info_ready = 1'b0;
    busy_before = '0;
    for (int buffer = 0; buffer < NumBuffers; buffer++) begin
      draw_settings(buffer);
    end
    watch_channel = ChannelBits'($urandom);
    watch_group = GroupBits'($urandom);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    wait (frames_out >= Frames);
    wait (u_harness.buffer_busy == '0);
    repeat (20) @(negedge clk);
    $display("frames %0d, spatial %0d with 1, 2 and 4 columns %0d %0d %0d, pass %0d", frames_out,
             ring_frames, cols_seen[Cols1], cols_seen[Cols2], cols_seen[Cols4], pass_frames);
    $display("issues %0d, word checks %0d", issues, word_checks);
    if (cols_seen[Cols1] == 0 || cols_seen[Cols2] == 0 || cols_seen[Cols4] == 0 ||
        pass_frames == 0 || word_checks == 0) begin
      $display("FAIL tb_lrp_spatial_formal too few cases");
      $fatal(1, "coverage of the harness");
    end
    $display("PASS tb_lrp_spatial_formal %0d frames", frames_out);
    $finish;
  end

endmodule
