module tb_lrp_hist_formal;
  timeunit 1ns; timeprecision 1ps;

  import lrp_pkg::*;

  localparam int unsigned Cycles = 200_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.5 clk = ~clk;

  hist_update_t [NumLanes-1:0] updates;
  buffer_t watch_buffer;
  logic watch_channel;
  logic [2:0] watch_bin;

  lrp_hist_formal u_harness (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .updates_i      (updates),
      .watch_buffer_i (watch_buffer),
      .watch_channel_i(watch_channel),
      .watch_bin_i    (watch_bin),
      .other_i        ('0)
  );

  longint unsigned rng_state = 64'h2545_F491_4F6C_DD1D;

  function automatic int unsigned random_word();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state[47:16];
  endfunction

  // Bursts fill the small queues and saturate the 4-bit counts, and quiet gaps let the
  // conservation assertion fire.
  int unsigned quiet_cycles;
  int unsigned quiet_checks;
  int unsigned errors = 0;
  int unsigned lost_seen = 0;
  int unsigned dropped_seen = 0;
  int unsigned seed;

  initial begin
    if ($value$plusargs("seed=%d", seed)) begin
      rng_state = rng_state ^ (longint'(seed) << 17) ^ longint'(seed);
    end
    updates = '0;
    watch_buffer = '0;
    watch_channel = 1'b0;
    watch_bin = '0;
    quiet_checks = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      if (quiet_cycles != 0) begin
        quiet_cycles--;
        updates <= '0;
      end else begin
        if (random_word() % 16 == 0) begin
          quiet_cycles = 12 + random_word() % 8;
        end
        for (int lane = 0; lane < NumLanes; lane++) begin
          updates[lane] <= '{
              valid: random_word() % 4 != 0,
              buffer: buffer_t'(random_word()),
              cfg_id: '0,
              channel: channel_t'(random_word() % 2),
              bin: bin_t'(random_word() % 8)
          };
        end
      end
      @(posedge clk);
      if (u_harness.quiet) begin
        quiet_checks++;
        if (!u_harness.conserved) begin
          errors++;
        end
        if (u_harness.lost_q != '0) begin
          lost_seen++;
        end
        if (u_harness.dropped_q != '0) begin
          dropped_seen++;
        end
      end
      // The watched word changes only under reset, because the harness counts it from zero.
      if (cycle % 5000 == 4999) begin
        rst_n <= 1'b0;
        watch_buffer <= buffer_t'(random_word());
        watch_channel <= 1'(random_word());
        watch_bin <= 3'(random_word());
        @(posedge clk);
        rst_n <= 1'b1;
      end
    end
    $display("quiet checks %0d, with saturation loss %0d, with drops %0d", quiet_checks, lost_seen,
             dropped_seen);
    if (quiet_checks == 0 || lost_seen == 0 || dropped_seen == 0 || errors != 0) begin
      $display("FAIL tb_lrp_hist_formal %0d of %0d quiet checks failed", errors, quiet_checks);
      $fatal(1, "conservation");
    end
    $display("PASS tb_lrp_hist_formal %0d checks", quiet_checks);
    $finish;
  end

endmodule
