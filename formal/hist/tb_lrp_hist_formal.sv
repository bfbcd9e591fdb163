module tb_lrp_hist_formal;
  timeunit 1ns; timeprecision 1ps;

  import lrp_pkg::*;

  localparam int unsigned Frames = 48;
  localparam int unsigned FramesPerWord = 6;
  localparam int unsigned SaturatingCycles = 17_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.5 clk = ~clk;

  logic boundary;
  buffer_t boundary_buffer;
  hist_update_t [NumLanes-1:0] updates;
  logic close_valid;
  frame_close_t close;
  frame_done_t frame_done;
  logic readout_ready;
  logic dump_ready;
  buffer_t watch_buffer;
  logic watch_channel;
  logic [2:0] watch_bin;

  lrp_hist_formal u_harness (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .boundary_i       (boundary),
      .boundary_buffer_i(boundary_buffer),
      .updates_i        (updates),
      .close_valid_i    (close_valid),
      .close_i          (close),
      .frame_done_i     (frame_done),
      .readout_ready_i  (readout_ready),
      .dump_ready_i     (dump_ready),
      .watch_buffer_i   (watch_buffer),
      .watch_channel_i  (watch_channel),
      .watch_bin_i      (watch_bin)
  );

  int unsigned seed;
  int unsigned checks = 0;
  int unsigned checks_with_loss = 0;
  int unsigned checks_with_drops = 0;
  int unsigned frames_done = 0;

  // CONSUMERS AND FRAME DONE
  // Both consumers stall at random. A frame is done a few cycles after its last beat left.
  always @(negedge clk) begin
    readout_ready = $urandom_range(99) < 70;
    dump_ready = $urandom_range(99) < 60;
    frame_done = '0;
    if (rst_n) begin
      for (int buffer = 0; buffer < NumBuffers; buffer++) begin
        if (u_harness.read_done_q[buffer] && u_harness.state[buffer] == BufferProcessing
            && $urandom_range(
                99
            ) < 20 && !frame_done.valid) begin
          frame_done.valid  = 1'b1;
          frame_done.buffer = buffer_t'(buffer);
          frames_done++;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && u_harness.beat_done && u_harness.beat_watched) begin
      checks++;
      if (u_harness.lost_q != '0) checks_with_loss++;
      if (u_harness.dropped_q != '0) checks_with_drops++;
    end
  end

  // UPDATES
  // Random bins, a saturating run on the watched word, or four addresses of the watched word's
  // bank in every cycle, which overflows the two-entry queues.
  task automatic drive_frame(buffer_t buffer, int unsigned kind, int unsigned cycles);
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      for (int lane = 0; lane < NumLanes; lane++) begin
        updates[lane] = '0;
        updates[lane].buffer = buffer;
        unique case (kind)
          0: begin
            updates[lane].valid = $urandom_range(99) < 70;
            updates[lane].channel = channel_t'($urandom_range(1));
            updates[lane].bin = bin_t'($urandom_range(7));
          end
          1: begin
            updates[lane].valid = 1'b1;
            updates[lane].channel = channel_t'(watch_channel);
            updates[lane].bin = bin_t'(watch_bin);
          end
          default: begin
            updates[lane].valid = 1'b1;
            updates[lane].channel = channel_t'(lane % 2);
            updates[lane].bin = bin_t'({1'(lane / 2), watch_bin[1], watch_bin[0] ^ 1'(lane % 2)});
          end
        endcase
      end
    end
    @(negedge clk);
    updates = '0;
    close_valid = 1'b1;
    close.buffer = buffer;
    close.shots = '0;
    @(negedge clk);
    close_valid = 1'b0;
  endtask

  initial begin
    buffer_t next;
    int unsigned kind;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    boundary = 1'b0;
    boundary_buffer = '0;
    updates = '0;
    close_valid = 1'b0;
    close = '0;
    watch_buffer = '0;
    watch_channel = 1'b0;
    watch_bin = '0;
    next = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned frame = 0; frame < Frames; frame++) begin
      // The watched word changes only in reset, because its tallies start from zero.
      if (frame % FramesPerWord == 0 && frame != 0) begin
        wait (u_harness.state[0] == BufferFree && u_harness.state[1] == BufferFree);
        @(negedge clk);
        rst_n = 1'b0;
        watch_buffer = buffer_t'($urandom_range(1));
        watch_channel = 1'($urandom_range(1));
        watch_bin = 3'($urandom_range(7));
        next = '0;
        repeat (2) @(negedge clk);
        rst_n = 1'b1;
      end
      while (u_harness.state[next] != BufferFree) @(negedge clk);
      boundary = 1'b1;
      boundary_buffer = next;
      @(negedge clk);
      boundary = 1'b0;
      kind = $urandom_range(9);
      if (frame % FramesPerWord inside {2, 3} && next == watch_buffer) begin
        drive_frame(next, 1, SaturatingCycles);
      end else if (kind < 3) begin
        drive_frame(next, 2, 40 + $urandom_range(40));
      end else begin
        drive_frame(next, 0, 20 + $urandom_range(200));
      end
      next = ~next;
    end
    wait (u_harness.state[0] == BufferFree && u_harness.state[1] == BufferFree);
    $display("checks %0d, with saturation loss %0d, with drops %0d, frames done %0d", checks,
             checks_with_loss, checks_with_drops, frames_done);
    if (checks < Frames / 4 || checks_with_loss == 0 || checks_with_drops == 0) begin
      $display("FAIL tb_lrp_hist_formal too few cases");
      $fatal(1, "coverage of the harness");
    end
    $display("PASS tb_lrp_hist_formal %0d checks", checks);
    $finish;
  end

endmodule
