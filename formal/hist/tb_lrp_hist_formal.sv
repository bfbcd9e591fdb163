module tb_lrp_hist_formal;
  timeunit 1ns; timeprecision 1ps;

  import lrp_pkg::*;

  localparam int unsigned Frames = 48;
  localparam int unsigned FramesPerWord = 6;
  localparam int unsigned SaturatingCycles = 17_000;
  localparam int unsigned BankCount = 4;
  localparam int unsigned BinBits = 4;
  localparam int unsigned RowBits = 1;
  localparam int unsigned WatchdogCycles = 2_000_000;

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
  logic [BinBits-1:0] watch_bin;
  logic flip_valid;
  buffer_t flip_buffer;
  logic [1:0] flip_bank;
  logic [RowBits-1:0] flip_row;
  logic [EccBitWidth-1:0] flip_bit;
  ecc_inject_t inject = '0;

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
      .watch_bin_i      (watch_bin),
      .flip_valid_i     (flip_valid),
      .flip_buffer_i    (flip_buffer),
      .flip_bank_i      (flip_bank),
      .flip_row_i       (flip_row),
      .flip_bit_i       (flip_bit),
      .inject_i         (inject)
  );

  int unsigned seed;
  int unsigned checks = 0;
  int unsigned checks_with_loss = 0;
  int unsigned checks_with_drops = 0;
  int unsigned checks_after_flip = 0;
  int unsigned checks_after_walk = 0;
  int unsigned frames_done = 0;
  int unsigned flips = 0;
  int unsigned flips_refused = 0;
  int unsigned corrected = 0;
  int unsigned injections = 0;
  int unsigned cycles = 0;
  int unsigned flip_rate = 5;  // percent of cycles that try a flip
  logic watch_flipped = 1'b0;

  // INJECTIONS
  // A single-bit injection is armed now and then on a random row or bank, and stays armed until
  // it fires, as the registers hold it. An index of 72 or more flips nothing.
  logic inject_fired = 1'b0;

  always @(negedge clk) begin
    if (!rst_n || inject_fired) begin
      inject = '0;
    end else if (!inject.armed && $urandom_range(999) < 5) begin
      inject.armed = 1'b1;
      inject.bit_a = EccBitWidth'($urandom_range(79));
      inject.bank = bank_t'($urandom_range(BankCount - 1));
      inject.row = hist_row_t'($urandom_range((1 << RowBits) - 1));
      inject.any_row = 1'($urandom_range(1));
    end
  end

  always @(posedge clk) begin
    inject_fired = rst_n && u_harness.u_hist.ecc_inject_fired_o;
    if (inject_fired) injections++;
  end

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
    cycles++;
    if (cycles > WatchdogCycles) begin
      $display("FAIL tb_lrp_hist_formal watchdog after %0d cycles", cycles);
      $fatal(1, "watchdog");
    end
    if (rst_n) begin
      corrected += u_harness.ecc_events.ce[0] + u_harness.ecc_events.ce[1];
    end
    if (u_harness.watch_boundary) begin
      watch_flipped = 1'b0;
    end else if (flip_valid && flip_buffer == watch_buffer
                 && flip_bank == u_harness.watch_bank && flip_row == u_harness.watch_row) begin
      watch_flipped = 1'b1;
    end
    if (rst_n && u_harness.beat_done && u_harness.beat_watched) begin
      checks++;
      if (u_harness.lost_q != '0) checks_with_loss++;
      if (u_harness.dropped_q != '0) checks_with_drops++;
      if (watch_flipped) checks_after_flip++;
      if (u_harness.walk_q && u_harness.walk_long_q) checks_after_walk++;
    end
  end

  // FLIPS
  // A flip is offered to the harness at a falling edge and stored by its model at the next
  // rising edge. The wrapper's backdoor changes its arrays at once, so the same flip goes to
  // the wrapper at the falling edge after that rising edge. No access falls between the two, so
  // the model and the wrapper read and write the same rows.
  logic pending_valid = 1'b0;
  buffer_t pending_buffer;
  logic [1:0] pending_bank;
  logic [RowBits-1:0] pending_row;
  int unsigned pending_bit;
  event apply_flip;

  for (genvar buffer = 0; buffer < NumBuffers; buffer++) begin : gen_backdoor_buffer
    for (genvar bank = 0; bank < BankCount; bank++) begin : gen_backdoor_bank
      always @(apply_flip) begin
        if (pending_buffer == buffer && pending_bank == bank) begin
          u_harness.u_hist.gen_bank[bank].gen_ram[buffer].u_ram.backdoor_flip(pending_row,
                                                                              pending_bit);
        end
      end
    end
  end

  logic aim_readout;

  initial begin
    flip_valid = 1'b0;
    flip_buffer = '0;
    flip_bank = '0;
    flip_row = '0;
    flip_bit = '0;
    forever begin
      @(negedge clk);
      #0.1;
      if (flip_valid) begin
        pending_buffer = flip_buffer;
        pending_bank = flip_bank;
        pending_row = flip_row;
        pending_bit = flip_bit;
        ->apply_flip;
      end
      #0.1;
      flip_valid = 1'b0;
      // The readout sees a flip of the watched row only between the close and the row's read,
      // so flips come more often there, half of them on the watched word's own bits.
      aim_readout = u_harness.state[watch_buffer] inside {BufferDraining, BufferProcessing}
          && !u_harness.word_read_q;
      if (rst_n && $urandom_range(99) < (aim_readout ? 40 : flip_rate)) begin
        flip_buffer = buffer_t'($urandom_range(1));
        flip_bank = 2'($urandom_range(BankCount - 1));
        flip_row = RowBits'($urandom_range((1 << RowBits) - 1));
        flip_bit = EccBitWidth'($urandom_range(EccWordWidth - 1));
        if ($urandom_range(1)) begin
          // Aim at the watched word's row half of the time
          flip_buffer = watch_buffer;
          flip_bank = u_harness.watch_bank;
          flip_row = u_harness.watch_row;
          if (aim_readout) begin
            flip_bit =
                EccBitWidth'(CountWidth * u_harness.watch_lane + $urandom_range(CountWidth - 1));
          end
        end
        flip_valid = 1'b1;
        #0.1;
        if (!u_harness.flip_legal) begin
          flip_valid = 1'b0;
          flips_refused++;
        end else begin
          flips++;
        end
      end
    end
  end

  // UPDATES
  // Random bins, a saturating run on the watched word, four addresses of the watched word's
  // bank in every cycle, which overflows the two-entry queues, or a walk of all four events over
  // the lanes of the watched word's row.
  task automatic drive_frame(buffer_t buffer, int unsigned kind, int unsigned cycles);
    int unsigned lane_step;
    lane_step = $urandom_range(3);
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      logic [1:0] walk_lane;
      @(negedge clk);
      walk_lane = 2'(lane_step + cycle * (1 + 2 * (cycle % 2)));
      for (int lane = 0; lane < NumLanes; lane++) begin
        updates[lane] = '0;
        updates[lane].buffer = buffer;
        unique case (kind)
          0: begin
            updates[lane].valid = $urandom_range(99) < 70;
            updates[lane].channel = channel_t'($urandom_range(1));
            updates[lane].bin = bin_t'($urandom_range(15));
          end
          1: begin
            updates[lane].valid = 1'b1;
            updates[lane].channel = channel_t'(watch_channel);
            updates[lane].bin = bin_t'(watch_bin);
          end
          2: begin
            updates[lane].valid = 1'b1;
            updates[lane].channel = channel_t'(lane % 2);
            updates[lane].bin = bin_t'({
              1'(lane / 2), 1'b0, watch_bin[1], watch_bin[0] ^ 1'(lane % 2)
            });
          end
          default: begin
            updates[lane].valid = cycle % 7 != 6;
            updates[lane].channel = channel_t'(watch_channel);
            updates[lane].bin = bin_t'({walk_lane, watch_bin[1:0]});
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
        watch_bin = BinBits'($urandom_range(15));
        next = '0;
        repeat (2) @(negedge clk);
        rst_n = 1'b1;
      end
      while (u_harness.state[next] != BufferFree) @(negedge clk);
      kind = $urandom_range(9);
      // A walk starts with empty queues
      if (kind inside {[2 : 4]}) repeat (8) @(negedge clk);
      boundary = 1'b1;
      boundary_buffer = next;
      @(negedge clk);
      boundary = 1'b0;
      if (frame % FramesPerWord == 2 && next == watch_buffer) begin
        drive_frame(next, 1, SaturatingCycles);
      end else if (kind < 2) begin
        drive_frame(next, 2, 40 + $urandom_range(40));
      end else if (kind < 5) begin
        drive_frame(next, 3, 20 + $urandom_range(100));
      end else begin
        drive_frame(next, 0, 20 + $urandom_range(200));
      end
      next = ~next;
    end
    wait (u_harness.state[0] == BufferFree && u_harness.state[1] == BufferFree);
    $display("checks %0d, with saturation loss %0d, with drops %0d, after a flip of the row %0d",
             checks, checks_with_loss, checks_with_drops, checks_after_flip);
    $display("checks after a lane walk %0d, flips %0d (%0d refused), corrected reads %0d",
             checks_after_walk, flips, flips_refused, corrected);
    $display("frames done %0d, injections fired %0d", frames_done, injections);
    if (checks < Frames / 4 || checks_with_loss == 0 || checks_with_drops == 0
        || checks_after_flip == 0 || checks_after_walk == 0 || corrected == 0 || injections == 0) begin
      $display("FAIL tb_lrp_hist_formal too few cases");
      $fatal(1, "coverage of the harness");
    end
    $display("PASS tb_lrp_hist_formal %0d checks", checks);
    $finish;
  end

endmodule
