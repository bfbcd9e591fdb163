module tb_lrp_out_compress_formal #(
    parameter int unsigned BeatWidth = 16
);
  timeunit 1ns; timeprecision 1ps;

  import lrp_pkg::*;

  localparam int unsigned CountWidth = 4;
  localparam int unsigned GroupBins = 4;
  localparam int unsigned WordBins = 2;
  localparam int unsigned Channels = 2;
  localparam int unsigned GroupsPerChannel = 2;
  localparam int unsigned WordsPerFrame = Channels * GroupsPerChannel * GroupBins / WordBins;
  localparam int unsigned WordBits = $clog2(WordsPerFrame + 1);
  localparam int unsigned Cycles = 300_000;
  localparam int unsigned ResetEvery = 20_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.5 clk = ~clk;

  logic offer;
  count_t [BinsPerGroup-1:0] counts;
  logic saturated;
  buffer_t buffer;
  dump_format_e format;
  packed_frame_info_t info;
  logic [WordBits-1:0] watch_word;
  logic out_ready;

  lrp_out_compress_formal #(
      .CountWidth      (CountWidth),
      .GroupBins       (GroupBins),
      .WordBins        (WordBins),
      .Channels        (Channels),
      .GroupsPerChannel(GroupsPerChannel),
      .BeatWidth       (BeatWidth)
  ) u_harness (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .offer_i     (offer),
      .counts_i    (counts),
      .saturated_i (saturated),
      .buffer_i    (buffer),
      .format_i    (format),
      .info_i      (info),
      .watch_word_i(watch_word),
      .out_ready_i (out_ready)
  );

  int unsigned seed;
  int unsigned cycle = 0;
  int unsigned ready_pct = 100;
  int unsigned raw_frames = 0;
  int unsigned packed_frames = 0;
  int unsigned drained_frames = 0;
  int unsigned watched_words = 0;
  int unsigned widths_seen[CountWidth+1];

  // STIMULUS
  // Each word draws a width for its counts, so every group width comes up, and now and then a
  // word of full 16-bit counts, which only a raw frame keeps.
  always @(negedge clk) begin
    if (rst_n) begin
      int unsigned width;
      offer = $urandom_range(99) < 85;
      width = $urandom_range(CountWidth);
      for (int k = 0; k < BinsPerGroup; k++) begin
        counts[k] = $urandom_range(9) == 0 ? count_t'($urandom) :
            count_t'($urandom & ((1 << width) - 1));
      end
      saturated = 1'($urandom);
      buffer = buffer_t'($urandom);
      format = $urandom_range(1) ? DumpPacked : DumpRaw;
      for (int unsigned b = 0; b < $bits(info); b += 32) begin
        info[b+:32] = $urandom;
      end
      out_ready = $urandom_range(99) < ready_pct;
    end
  end

  // TALLIES
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && u_harness.last_fire) begin
      if (u_harness.frame_format == DumpRaw) raw_frames++;
      if (u_harness.frame_format == DumpPacked && u_harness.drained_q) drained_frames++;
    end
    if (rst_n && u_harness.trailer_here) packed_frames++;
    if (rst_n && u_harness.group_here) widths_seen[u_harness.width]++;
    if (rst_n && u_harness.out_fire && u_harness.frame_format == DumpRaw &&
        u_harness.out_word == watch_word) begin
      watched_words++;
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    offer = 1'b0;
    counts = '0;
    saturated = 1'b0;
    buffer = '0;
    format = DumpRaw;
    info = '0;
    watch_word = '0;
    out_ready = 1'b0;
    for (int unsigned run = 0; run < Cycles / ResetEvery; run++) begin
      // The watched word changes only under reset, and the ready rate by run
      rst_n = 1'b0;
      watch_word = WordBits'($urandom_range(WordsPerFrame - 1));
      case (run % 3)
        0: ready_pct = 100;
        1: ready_pct = 70;
        default: ready_pct = 25;
      endcase
      repeat (2) @(negedge clk);
      rst_n = 1'b1;
      repeat (ResetEvery) @(negedge clk);
    end
    $display("raw frames %0d, packed frames %0d, drained packed frames %0d, watched words %0d",
             raw_frames, packed_frames, drained_frames, watched_words);
    for (int w = 0; w <= CountWidth; w++) begin
      if (widths_seen[w] == 0) begin
        $display("FAIL tb_lrp_out_compress_formal no group of width %0d", w);
        $fatal(1, "coverage of the harness");
      end
    end
    if (raw_frames < 100 || packed_frames < 100 || drained_frames < 10 || watched_words < 100) begin
      $display("FAIL tb_lrp_out_compress_formal too few cases");
      $fatal(1, "coverage of the harness");
    end
    $display("PASS tb_lrp_out_compress_formal %0d cycles, beats of %0d bits", cycle, BeatWidth);
    $finish;
  end

endmodule
