// Unit testbench of the dump packer against a bit-string reference of the packed format.
module tb_lrp_out_compress #(
    parameter bit Small = 1'b0,  // the reduced sizes of the proof
    parameter int unsigned SmallWordBins = 4
);
  import lrp_pkg::*;
  import tb_lrp_pkg::*;

  localparam int unsigned DutCountWidth = Small ? 4 : 16;
  localparam int unsigned DutGroupBins = Small ? 4 : 16;
  localparam int unsigned DutWordBins = Small ? SmallWordBins : 4;
  localparam int unsigned DutChannels = Small ? 2 : 64;
  localparam int unsigned DutGroups = Small ? 2 : 64;
  localparam int unsigned DutBeatWidth = Small ? 16 : 128;
  localparam int unsigned WidthField = $clog2(DutCountWidth + 1);
  localparam int unsigned ChannelBins = DutGroups * DutGroupBins;
  localparam int unsigned FrameBins = DutChannels * ChannelBins;
  localparam int unsigned ChannelWords = ChannelBins / DutWordBins;
  localparam int unsigned FrameWords = DutChannels * ChannelWords;
  localparam int unsigned CountMask = (1 << DutCountWidth) - 1;
  localparam int unsigned WatchdogCycles = 4_000_000;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.5 clk = ~clk;

  // DUT
  logic in_valid = 1'b0;
  logic in_ready;
  readout_beat_t in_word = '0;
  logic in_first = 1'b0;
  dump_format_e format = DumpRaw;
  packed_frame_info_t info = '0;
  logic idle;
  logic out_valid;
  logic out_ready = 1'b1;
  dump_element_t out;

  lrp_out_compress #(
      .CountWidth      (DutCountWidth),
      .GroupBins       (DutGroupBins),
      .WordBins        (DutWordBins),
      .Channels        (DutChannels),
      .GroupsPerChannel(DutGroups),
      .BeatWidth       (DutBeatWidth)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_i       (in_word),
      .in_first_i (in_first),
      .format_i   (format),
      .info_i     (info),
      .idle_o     (idle),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_o      (out)
  );

  // KNOBS
  string test_name = "random";
  int unsigned seed = 1;
  int unsigned ready_pct = 100;
  int unsigned gap_pct = 0;
  int unsigned hold_low_cycles = 0;  // out_ready held low after each frame's last word

  // EXPECTED ELEMENTS
  typedef struct {
    bit                         wide;
    logic [PackedBeatWidth-1:0] data;
    bit                         last;
    buffer_t                    buffer;
  } element_t;

  element_t expected[$];
  int unsigned counts[FrameBins];  // the frame's bins, channel by channel
  int unsigned junk = 0;  // lanes past the packed word
  bit stream[$];
  bit between = 1'b1;  // no frame is being driven
  bit packed_frame = 1'b0;  // the frame being driven is packed
  longint unsigned cycle = 0;
  longint unsigned stall_cycles = 0;  // in_valid high and in_ready low in packed frames
  longint unsigned elements_seen = 0;
  int unsigned last_length = 0;  // length field of the last trailer out
  int unsigned widths_seen[DutCountWidth+1];

  // REFERENCE
  // The packed stream is written bit by bit from the format: every field least significant
  // bit first, a group as its width and its counts, a channel padded to a beat.
  function automatic void put(logic [PackedBeatWidth-1:0] value, int unsigned bits);
    for (int unsigned i = 0; i < bits; i++) stream.push_back(value[i]);
  endfunction

  function automatic void pad();
    while (stream.size() % DutBeatWidth != 0) stream.push_back(1'b0);
  endfunction

  function automatic int unsigned bit_length(int unsigned value);
    int unsigned length = 0;
    while (value != 0) begin
      length++;
      value >>= 1;
    end
    return length;
  endfunction

  function automatic void expect_beat(logic [PackedBeatWidth-1:0] data, bit last, buffer_t buffer);
    element_t element;
    element.wide   = 1'b1;
    element.data   = data & ((PackedBeatWidth'(1) << DutBeatWidth) - 1);
    element.last   = last;
    element.buffer = buffer;
    expected.push_back(element);
  endfunction

  function automatic void expect_packed(buffer_t buffer, packed_frame_info_t frame);
    logic [3:0][PackedBeatWidth-1:0] header;
    logic [PackedBeatWidth-1:0] beat;
    logic [PackedBeatWidth-1:0] trailer;
    int unsigned data_beats;
    int unsigned length;

    header = '0;
    header[0][7:0]   = frame.header.version;
    header[0][15:8]  = frame.header.cfg_id;
    header[0][47:16] = frame.header.frame_number;
    header[0][48]    = frame.header.profile_b;
    header[0][49]    = frame.header.binning;
    header[0][51:50] = frame.header.adapt;
    header[0][52]    = frame.header.spatial;
    header[0][53]    = frame.header.pileup;
    header[0][54]    = frame.header.fine_pileup;
    header[0][58:56] = frame.header.bin_shift;
    header[0][61:60] = frame.header.zoom_shift;
    header[0][79:64] = frame.header.channel_count;
    header[0][95:80] = frame.header.bin_count;
    header[0][111:96] = frame.header.shots;
    for (int s = 0; s < NumShifts; s++) header[1][16*s+:16] = frame.fired[s];
    for (int c = 0; c < NumChannels; c++) header[2+c/32][4*(c%32)+:4] = {1'b0, frame.shifts[c]};
    for (int b = 0; b < 4; b++) expect_beat(header[b], 1'b0, buffer);

    // One loop over all groups, because Verilator unrolls nested loops of constant bounds and
    // took over ten minutes to compile 65,536 copies of the body
    stream.delete();
    for (int n = 0; n < DutChannels * DutGroups; n++) begin
      int unsigned group_or = 0;
      int unsigned width;
      for (int i = 0; i < DutGroupBins; i++) group_or |= counts[n*DutGroupBins+i];
      width = bit_length(group_or);
      widths_seen[width]++;
      put(PackedBeatWidth'(width), WidthField);
      for (int i = 0; i < DutGroupBins; i++) begin
        put(PackedBeatWidth'(counts[n*DutGroupBins+i]), width);
      end
      if (n % DutGroups == DutGroups - 1) pad();
    end
    data_beats = stream.size() / DutBeatWidth;
    for (int b = 0; b < data_beats; b++) begin
      beat = '0;
      for (int i = 0; i < DutBeatWidth; i++) beat[i] = stream[b*DutBeatWidth+i];
      expect_beat(beat, 1'b0, buffer);
    end

    length  = 4 + data_beats + 1;
    trailer = '0;
    if (Small) begin
      trailer[15:0] = 16'(length);
    end else begin
      trailer[7:0]   = frame.header.version;
      trailer[15:8]  = frame.header.cfg_id;
      trailer[47:16] = frame.header.frame_number;
      trailer[63:48] = 16'(length);
    end
    expect_beat(trailer, 1'b1, buffer);
  endfunction

  function automatic readout_beat_t word_of(int unsigned index, buffer_t buffer);
    readout_beat_t word = '0;
    int unsigned   channel = index / ChannelWords;
    for (int i = 0; i < BinsPerGroup; i++) begin
      // Lanes past the packed word carry junk, which a raw frame passes and a packed one drops
      word.counts[i] = (i < DutWordBins) ? count_t'(counts[index*DutWordBins+i]) :
          count_t'(junk ^ (index * 977 + i * 31));
    end
    word.buffer          = buffer;
    word.channel         = channel_t'(channel);
    word.group           = group_t'(index % ChannelWords);
    word.saturated       = 1'b0;
    word.last_in_channel = (index % ChannelWords) == ChannelWords - 1;
    word.last_in_frame   = index == FrameWords - 1;
    return word;
  endfunction

  function automatic void expect_raw(buffer_t buffer);
    element_t element;
    for (int unsigned w = 0; w < FrameWords; w++) begin
      readout_beat_t word = word_of(w, buffer);
      element.wide   = 1'b0;
      element.data   = PackedBeatWidth'(word.counts);
      element.last   = word.last_in_frame;
      element.buffer = buffer;
      expected.push_back(element);
    end
  endfunction

  // FRAME CONTENTS
  typedef enum {
    FillZero,
    FillSaturated,
    FillWidths,
    FillRandom
  } fill_e;

  function automatic int unsigned count_below(int unsigned width);
    int unsigned value;
    if (width == 0) return 0;
    value = $urandom & ((1 << width) - 1);
    return value;
  endfunction

  function automatic void fill(fill_e kind);
    for (int g = 0; g < FrameBins / DutGroupBins; g++) begin
      int unsigned width;
      unique case (kind)
        FillZero: width = 0;
        FillSaturated: width = DutCountWidth;
        FillWidths: width = g % (DutCountWidth + 1);
        default: width = percent_chance(50) ? $urandom_range(4) : $urandom_range(DutCountWidth);
      endcase
      for (int i = 0; i < DutGroupBins; i++) begin
        int unsigned value = count_below(width);
        if (kind == FillSaturated || (kind == FillRandom && percent_chance(3))) value = CountMask;
        counts[g*DutGroupBins+i] = value;
      end
      // One count of the group reaches the chosen width
      if (width != 0 && kind != FillSaturated) begin
        int unsigned pick = $urandom_range(DutGroupBins - 1);
        counts[g*DutGroupBins+pick] |= 1 << (width - 1);
      end
    end
  endfunction

  function automatic packed_frame_info_t random_info();
    packed_frame_info_t frame;
    logic [$bits(packed_frame_info_t)-1:0] bits;
    for (int i = 0; i < $bits(bits); i += 32) bits[i+:32] = $urandom;
    frame = bits;
    return frame;
  endfunction

  // DRIVER
  // Words change at falling edges. A frame's first word waits for idle, as the parent does.

  function automatic int unsigned gap_length();
    int unsigned length = 0;
    while (percent_chance(gap_pct)) length++;
    return length;
  endfunction

  task automatic drive_frame(dump_format_e kind, int unsigned stop_after = FrameWords);
    buffer_t buffer = buffer_t'($urandom);
    packed_frame_info_t frame = random_info();

    while (!idle) @(negedge clk);
    between = 1'b0;
    packed_frame = (kind == DumpPacked);
    junk = $urandom;
    // A frame cut by reset comes out as a prefix of the whole frame's elements
    if (kind == DumpPacked) expect_packed(buffer, frame);
    else expect_raw(buffer);

    for (int unsigned w = 0; w < FrameWords && w < stop_after; w++) begin
      repeat (gap_length()) begin
        in_valid = 1'b0;
        in_word  = readout_beat_t'($urandom);
        in_first = 1'b0;
        @(negedge clk);
      end
      in_valid = 1'b1;
      in_word  = word_of(w, buffer);
      in_first = (w == 0);
      format   = (w == 0) ? kind : dump_format_e'($urandom_range(1));
      info     = (w == 0) ? frame : random_info();
      do @(posedge clk); while (!in_ready);
      @(negedge clk);
    end
    in_valid = 1'b0;
    in_first = 1'b0;
    packed_frame = 1'b0;
    between = (stop_after >= FrameWords);
  endtask

  task automatic reset_now();
    @(negedge clk);
    rst_n = 1'b0;
    in_valid = 1'b0;
    expected.delete();
    repeat (3) @(negedge clk);
    rst_n   = 1'b1;
    between = 1'b1;
    check(idle && !out_valid && in_ready, "after reset: idle, empty and ready");
  endtask

  // READY
  int unsigned hold_low = 0;

  always @(negedge clk) begin
    if (hold_low != 0) begin
      out_ready <= 1'b0;
      hold_low  <= hold_low - 1;
    end else begin
      out_ready <= percent_chance(ready_pct);
    end
  end

  // MONITOR
  always @(posedge clk) begin
    cycle <= cycle + 1;
    check_cycle <= cycle + 1;
    if (rst_n) begin
      if (between) begin
        check(idle == (expected.size() == 0), $sformatf(
              "idle_o %0b with %0d elements still expected", idle, expected.size()));
      end
      if (in_valid && !in_ready && packed_frame) stall_cycles++;
      if (out_valid) begin
        check(!$isunknown(out), "output element known");
      end
      if (out_valid && out_ready) begin
        elements_seen++;
        if (expected.size() == 0) begin
          check(1'b0, $sformatf("unexpected element %h", out));
        end else begin
          element_t want;
          string got;
          string wanted;
          want = expected.pop_front();
          got = $sformatf("wide %0b last %0b buffer %0d data %h", out.wide, out.last, out.buffer,
                          out.data);
          wanted = $sformatf("wide %0b last %0b buffer %0d data %h", want.wide, want.last,
                             want.buffer, want.data);
          check(got == wanted, $sformatf(
                "element %0d: got %s, expected %s", elements_seen, got, wanted));
          if (out.wide && out.last) begin
            last_length = Small ? int'(out.data[15:0]) : int'(out.data[63:48]);
          end
        end
      end
    end
  end

  // WATCHDOG
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("FAIL tb_lrp_out_compress %s: watchdog after %0d cycles", test_name, WatchdogCycles);
    $fatal(1, "watchdog expired");
  end

  // TESTS
  task automatic finish_frames();
    while (!idle || expected.size() != 0) @(negedge clk);
  endtask

  // Holds out_ready_i low after a frame's last word, while idle_o must stay low
  task automatic hold_ready();
    if (hold_low_cycles != 0) begin
      @(negedge clk);
      hold_low = hold_low_cycles;
      repeat (hold_low_cycles / 2) begin
        @(posedge clk);
        check(!idle || expected.size() == 0, "idle_o high while out_ready_i held low");
      end
    end
  endtask

  // TEST PLANS
  // Each test is a list of frames, run by one loop, so that the frame tasks have one caller.
  typedef struct {
    dump_format_e kind;
    fill_e        contents;
    int unsigned  ready;
    int unsigned  gap;
    int unsigned  hold;
    int unsigned  cut;       // words driven before a reset, 0 for the whole frame
  } step_t;

  step_t plan[$];

  function automatic void add(dump_format_e kind, fill_e contents, int unsigned ready = 100,
                              int unsigned gap = 0, int unsigned hold = 0, int unsigned cut = 0);
    plan.push_back('{kind, contents, ready, gap, hold, cut});
  endfunction

  function automatic void make_plan();
    unique case (test_name)
      "raw": repeat (3) add(DumpRaw, FillRandom, 70, 10);
      "zeros": add(DumpPacked, FillZero);
      "worst": add(DumpPacked, FillSaturated);
      "widths": add(DumpPacked, FillWidths);
      "rate": begin
        repeat (2) add(DumpPacked, FillRandom);
        add(DumpPacked, FillSaturated);
        add(DumpRaw, FillRandom);
        add(DumpPacked, FillWidths);
      end
      "backpressure": begin
        add(DumpPacked, FillRandom, 30);
        add(DumpPacked, FillSaturated, 80);
        add(DumpPacked, FillWidths, 50, 20);
      end
      "idle": begin
        add(DumpPacked, FillZero, 90, 0, 200);
        add(DumpRaw, FillRandom, 90, 0, 200);
        add(DumpPacked, FillRandom, 90, 0, 200);
        add(DumpPacked, FillWidths, 90, 0, 200);
      end
      "reset": begin
        for (int i = 0; i < (Small ? 300 : 6); i++) begin
          int unsigned cut = $urandom_range(FrameWords - 1, 1);
          add(dump_format_e'(i % 2 == 0), FillRandom, 60, 10, 0, cut);
          add(dump_format_e'(i % 3 == 0), FillRandom, 60, 10);
        end
      end
      "random": begin
        for (int i = 0; i < (Small ? 3000 : 5); i++) begin
          int unsigned ready = percent_chance(30) ? 100 : $urandom_range(100, 5);
          int unsigned gap = percent_chance(50) ? 0 : $urandom_range(40);
          int unsigned hold = percent_chance(10) ? $urandom_range(50, 2) : 0;
          add(dump_format_e'($urandom_range(1)), fill_e'($urandom_range(3)), ready, gap, hold);
          if (Small && percent_chance(5)) begin
            int unsigned cut = $urandom_range(FrameWords - 1, 1);
            add(dump_format_e'($urandom_range(1)), FillRandom, 50, 10, 0, cut);
          end
        end
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase
  endfunction

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    process::self().srandom(seed);
    start_checks($sformatf("tb_lrp_out_compress %s", test_name), 20);
    report_cycle = 1'b1;
    make_plan();

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    foreach (plan[i]) begin
      ready_pct = plan[i].ready;
      gap_pct = plan[i].gap;
      hold_low_cycles = plan[i].hold;
      fill(plan[i].contents);
      if (plan[i].cut != 0) begin
        drive_frame(plan[i].kind, plan[i].cut);
        repeat ($urandom_range(20)) @(negedge clk);
        reset_now();
      end else begin
        drive_frame(plan[i].kind);
        hold_ready();
      end
    end
    finish_frames();

    // Results of the whole test
    if (test_name == "zeros" && !Small) begin
      check(last_length == PackedMinBeats, $sformatf("zero frame of %0d beats", last_length));
    end
    if (test_name == "worst" && !Small) begin
      check(last_length == PackedMaxBeats, $sformatf("worst frame of %0d beats", last_length));
    end
    if (test_name == "widths") begin
      for (int w = 0; w <= DutCountWidth; w++) begin
        check(widths_seen[w] != 0, $sformatf("no group of width %0d", w));
      end
    end
    $display("tb_lrp_out_compress: %0d readout stall cycles in packed frames", stall_cycles);
    if (test_name inside {"zeros", "worst", "widths", "rate"}) begin
      check(stall_cycles == 0, "readout stall cycles with out_ready_i high");
    end

    repeat (5) @(negedge clk);
    check(expected.size() == 0, $sformatf("%0d elements never came out", expected.size()));
    $display("tb_lrp_out_compress %s: %0d elements in %0d cycles", test_name, elements_seen, cycle);
    finish_checks(100);
  end

endmodule
