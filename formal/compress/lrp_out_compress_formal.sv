// Frames through a small lrp_out_compress, decoded and checked against the words that went in.
module lrp_out_compress_formal
  import lrp_pkg::*;
#(
    parameter int unsigned CountWidth = 4,
    parameter int unsigned GroupBins = 4,
    parameter int unsigned WordBins = 2,
    parameter int unsigned Channels = 2,
    parameter int unsigned GroupsPerChannel = 2,
    parameter int unsigned BeatWidth = 16,
    parameter int unsigned IdleDelay = 2,  // cycles from a frame's last element to idle_o
    localparam int unsigned WordsPerFrame = Channels * GroupsPerChannel * GroupBins / WordBins,
    localparam int unsigned WordBits = $clog2(WordsPerFrame + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // READOUT SIDE
    input logic                                offer_i,      // raise the input valid
    input count_t             [BinsPerGroup-1:0] counts_i,     // lanes past WordBins are junk
    input logic                                saturated_i,
    input buffer_t                             buffer_i,     // buffer of a new frame
    input dump_format_e                        format_i,     // format of a new frame
    input packed_frame_info_t                  info_i,
    input logic               [WordBits-1:0]  watch_word_i,  // raw word checked, held

    // ADDRESS GENERATOR SIDE
    input logic out_ready_i
);
  `include "lrp_assert.svh"

  localparam int unsigned WidthBits = $clog2(CountWidth + 1);
  localparam int unsigned WordsPerGroup = GroupBins / WordBins;
  localparam int unsigned WordsPerChannel = GroupsPerChannel * WordsPerGroup;
  localparam int unsigned GroupBitsMax = WidthBits + GroupBins * CountWidth;
  localparam int unsigned BlockBeatsMax =
      (GroupsPerChannel * GroupBitsMax + BeatWidth - 1) / BeatWidth;
  localparam int unsigned HeaderBeats = PackedHeaderBeats;
  localparam int unsigned MaxBeats = HeaderBeats + Channels * BlockBeatsMax + 1;
  localparam int unsigned StreamBits = MaxBeats * BeatWidth;
  localparam int unsigned IndexCount = (MaxBeats > WordsPerFrame) ? MaxBeats : WordsPerFrame;
  localparam int unsigned BeatBits = $clog2(IndexCount + 1);  // element index of either format
  localparam int unsigned PositionBits = $clog2(StreamBits + 1) + 1;
  localparam int unsigned BeatShift = $clog2(BeatWidth);
  localparam int unsigned ProgressCycles = WordsPerFrame + MaxBeats + 8;
  localparam int unsigned ProgressBits = $clog2(ProgressCycles + 1);

  typedef logic [StreamBits-1:0] stream_t;
  typedef logic [PositionBits-1:0] position_t;
  typedef logic [WordsPerFrame-1:0][WordBins-1:0][CountWidth-1:0] frame_counts_t;

  // UNIT
  logic in_valid;
  logic in_ready;
  readout_beat_t in_word;
  logic in_first;
  dump_format_e in_format;
  logic idle;
  logic out_valid;
  dump_element_t out_element;
  logic decoding;  // the decoder is still walking the last packed frame

  lrp_out_compress #(
      .CountWidth      (CountWidth),
      .GroupBins       (GroupBins),
      .WordBins        (WordBins),
      .Channels        (Channels),
      .GroupsPerChannel(GroupsPerChannel),
      .BeatWidth       (BeatWidth)
  ) u_compress (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_i       (in_word),
      .in_first_i (in_first),
      .format_i   (in_format),
      .info_i     (info_i),
      .idle_o     (idle),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_o      (out_element)
  );

  // READOUT WORDS
  // Words come in readout order. A raised valid holds its word, and a first word is raised
  // only while the unit is idle. The format of a frame is held with its first word, so that
  // the counts of a packed frame can be kept to CountWidth bits.
  logic [WordBits-1:0] next_word_q;
  logic held_q;
  readout_beat_t held_word_q;
  dump_format_e held_format_q;
  dump_format_e entering_format_q;  // format of the frame whose words go in
  buffer_t entering_buffer_q;
  readout_beat_t fresh_word;
  logic fresh_packed;
  logic in_fire;
  logic first_fire;

  assign in_first = next_word_q == '0;
  assign fresh_packed = in_first ? format_i == DumpPacked : entering_format_q == DumpPacked;

  always_comb begin
    fresh_word = '0;
    fresh_word.buffer = in_first ? buffer_i : entering_buffer_q;
    fresh_word.channel = channel_t'(next_word_q / WordBits'(WordsPerChannel));
    fresh_word.group = group_t'(next_word_q % WordBits'(WordsPerChannel));
    fresh_word.saturated = saturated_i;
    fresh_word.last_in_channel =
        next_word_q % WordBits'(WordsPerChannel) == WordBits'(WordsPerChannel - 1);
    fresh_word.last_in_frame = next_word_q == WordBits'(WordsPerFrame - 1);
    for (int k = 0; k < BinsPerGroup; k++) begin
      fresh_word.counts[k] = (fresh_packed && k < WordBins) ?
          count_t'(counts_i[k][CountWidth-1:0]) : counts_i[k];
    end
  end

  assign in_valid = held_q || offer_i && (!in_first || idle && !decoding);
  assign in_word = held_q ? held_word_q : fresh_word;
  assign in_format = (held_q && in_first) ? held_format_q : format_i;
  assign in_fire = in_valid && in_ready;
  assign first_fire = in_fire && in_first;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_word_q       <= '0;
      held_q            <= 1'b0;
      held_word_q       <= '0;
      held_format_q     <= DumpRaw;
      entering_format_q <= DumpRaw;
      entering_buffer_q <= '0;
    end else begin
      if (in_valid && !in_ready && !held_q) begin
        held_q        <= 1'b1;
        held_word_q   <= fresh_word;
        held_format_q <= format_i;
      end
      if (in_fire) begin
        held_q      <= 1'b0;
        next_word_q <= in_word.last_in_frame ? '0 : next_word_q + 1'b1;
      end
      if (first_fire) begin
        entering_format_q <= in_format;
        entering_buffer_q <= in_word.buffer;
      end
    end
  end

  // FRAME RECORD
  // At most one frame is inside the unit, because a first word waits for idle_o. The record
  // holds what went in and what came out of that frame. An element in the cycle of a first
  // word belongs to the frame still open, or else to the new one, and the views below merge
  // this cycle's word and element into the record of the element's frame.
  logic open_q;
  dump_format_e format_q;
  buffer_t buffer_q;
  packed_frame_info_t info_q;
  logic [WordBits-1:0] words_in_q;
  frame_counts_t counts_q;
  logic [BeatBits-1:0] out_index_q;
  stream_t stream_q;

  logic out_fire;
  logic last_fire;
  logic starting;  // a first word goes in while no frame is open
  logic open;
  dump_format_e frame_format;
  buffer_t frame_buffer;
  packed_frame_info_t frame_info;
  logic [WordBits-1:0] words_in;
  logic [BeatBits-1:0] out_index;
  stream_t stream;

  assign out_fire = out_valid && out_ready_i;
  assign last_fire = out_fire && out_element.last;
  assign starting = first_fire && !open_q;
  assign open = open_q || first_fire;
  assign frame_format = starting ? in_format : format_q;
  assign frame_buffer = starting ? in_word.buffer : buffer_q;
  assign frame_info = starting ? info_i : info_q;
  assign out_index = starting ? '0 : out_index_q;

  always_comb begin
    words_in = starting ? '0 : words_in_q;
    if (in_fire && !(first_fire && open_q) && words_in < WordBits'(WordsPerFrame)) begin
      words_in = words_in + 1'b1;
    end
    stream = starting ? '0 : stream_q;
    if (out_fire && out_index < BeatBits'(MaxBeats)) begin
      stream[out_index*BeatWidth+:BeatWidth] = out_element.data[BeatWidth-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q      <= 1'b0;
      format_q    <= DumpRaw;
      buffer_q    <= '0;
      info_q      <= '0;
      words_in_q  <= '0;
      counts_q    <= '0;
      out_index_q <= '0;
      stream_q    <= '0;
    end else if (first_fire && open_q) begin
      // the open frame ends in this cycle and the next one starts
      open_q      <= 1'b1;
      format_q    <= in_format;
      buffer_q    <= in_word.buffer;
      info_q      <= info_i;
      words_in_q  <= WordBits'(1);
      counts_q    <= '0;
      for (int k = 0; k < WordBins; k++) begin
        counts_q[0][k] <= in_word.counts[k][CountWidth-1:0];
      end
      out_index_q <= '0;
      stream_q    <= '0;
    end else begin
      format_q    <= frame_format;
      buffer_q    <= frame_buffer;
      info_q      <= frame_info;
      words_in_q  <= words_in;
      if (in_fire && words_in != (starting ? '0 : words_in_q)) begin
        for (int k = 0; k < WordBins; k++) begin
          counts_q[words_in-1'b1][k] <= in_word.counts[k][CountWidth-1:0];
        end
      end
      stream_q    <= stream;
      out_index_q <= out_fire ? out_index + 1'b1 : out_index;
      open_q      <= open && !last_fire;
    end
  end

  // RAW FRAMES
  // Element i is word i, unchanged, and only the frame's last word ends the frame. The word
  // at watch_word_i, which the solver chooses, is kept and compared.
  logic watched_q;
  logic [$bits(count_t) * BinsPerGroup-1:0] watched_word_q;
  logic raw_element_ok;
  logic [WordBits-1:0] out_word;
  logic watch_now;

  assign out_word = WordBits'(out_index);
  assign watch_now = in_fire && !(first_fire && open_q) &&
      (starting ? '0 : words_in_q) == watch_word_i;

  always_comb begin
    raw_element_ok = !out_element.wide && out_element.buffer == frame_buffer &&
        out_index < BeatBits'(WordsPerFrame) && out_word < words_in &&
        out_element.last == (out_index == BeatBits'(WordsPerFrame - 1));
    if (out_word == watch_word_i) begin
      raw_element_ok &= watch_now ? out_element.data[63:0] == in_word.counts :
          watched_q && out_element.data[63:0] == watched_word_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watched_q      <= 1'b0;
      watched_word_q <= '0;
    end else if (watch_now || first_fire) begin
      watched_q      <= watch_now || watch_word_i == '0;
      watched_word_q <= in_word.counts;
    end
  end

  // PACKED FRAMES
  // Header beats and the trailer are those of the product, cut to the beat width. Below 64
  // bits the trailer carries only its length, in bits 15:0.
  logic [HeaderBeats-1:0][PackedBeatWidth-1:0] header;

  always_comb begin
    header = '0;
    header[0][7:0] = frame_info.header.version;
    header[0][15:8] = frame_info.header.cfg_id;
    header[0][47:16] = frame_info.header.frame_number;
    header[0][48] = frame_info.header.profile_b;
    header[0][49] = frame_info.header.binning;
    header[0][51:50] = frame_info.header.adapt;
    header[0][52] = frame_info.header.spatial;
    header[0][53] = frame_info.header.pileup;
    header[0][54] = frame_info.header.fine_pileup;
    header[0][58:56] = frame_info.header.bin_shift;
    header[0][61:60] = frame_info.header.zoom_shift;
    header[0][79:64] = frame_info.header.channel_count;
    header[0][95:80] = frame_info.header.bin_count;
    header[0][111:96] = frame_info.header.shots;
    for (int s = 0; s < NumShifts; s++) begin
      header[1][16*s+:16] = frame_info.fired[s];
    end
    for (int c = 0; c < NumChannels; c++) begin
      header[2+c/32][4*(c%32)+:4] = {1'b0, frame_info.shifts[c]};
    end
  end

  logic packed_element_ok;

  assign packed_element_ok = out_element.wide && out_element.buffer == frame_buffer &&
      out_index < BeatBits'(MaxBeats) &&
      (out_index >= BeatBits'(HeaderBeats) ||
       out_element.data[BeatWidth-1:0] == header[out_index][BeatWidth-1:0]) &&
      (!out_element.last || words_in == WordBits'(WordsPerFrame));

  // DECODER
  // The decoder walks the received beats as firmware does, one group per cycle, behind the
  // unit. Every group is checked against the words that went in, every padding bit is zero,
  // the blocks end before the beat that carried last, and that beat is the trailer.
  localparam int unsigned Groups = Channels * GroupsPerChannel;
  localparam int unsigned GroupIndexBits = $clog2(Groups + 1);
  localparam int unsigned WindowBits = WidthBits + GroupBins * ((1 << WidthBits) - 1) + BeatWidth;

  typedef logic [WindowBits-1:0] window_t;

  function automatic logic [WidthBits:0] bit_length(count_t value);
    bit_length = '0;
    for (int b = 0; b < CountWidth; b++) begin
      if (value[b]) bit_length = (WidthBits + 1)'(b + 1);
    end
  endfunction

  position_t position_q;
  logic [GroupIndexBits-1:0] group_q;
  logic decoded_q;  // the trailer was checked
  logic last_seen_q;
  logic [BeatBits-1:0] last_index_q;

  position_t received;
  window_t window;
  logic [WidthBits-1:0] width;
  position_t group_bits;
  logic group_here;
  logic group_ok;
  logic block_end;
  position_t group_end;
  position_t padded;
  logic padding_ok;
  logic blocks_done;
  logic [BeatBits-1:0] trailer_index;
  logic trailer_here;
  logic [PackedBeatWidth-1:0] trailer;
  logic trailer_ok;
  logic walk_ok;
  assign decoding = format_q == DumpPacked && !decoded_q && (open_q || last_seen_q);
  assign received = position_t'(out_index_q) << BeatShift;
  assign window = window_t'(stream_q >> position_q);
  assign width = window[WidthBits-1:0];
  assign blocks_done = group_q == GroupIndexBits'(Groups);
  assign group_bits = position_t'(WidthBits) + position_t'(GroupBins) * position_t'(width);
  assign group_here = decoding && !blocks_done &&
      position_q + position_t'(WidthBits) <= received && position_q + group_bits <= received;
  assign block_end = group_q % GroupIndexBits'(GroupsPerChannel) ==
      GroupIndexBits'(GroupsPerChannel - 1);
  assign group_end = position_q + group_bits;
  assign padded = block_end ?
      ((group_end + position_t'(BeatWidth - 1)) >> BeatShift) << BeatShift : group_end;

  always_comb begin
    count_t group_or;
    count_t value;
    int unsigned word;

    group_or = '0;
    group_ok = 1'b1;
    for (int b = 0; b < GroupBins; b++) begin
      word = int'(group_q) * WordsPerGroup + b / WordBins;
      group_or |= count_t'(counts_q[word][b%WordBins]);
    end
    group_ok = (WidthBits + 1)'(width) == bit_length(group_or) &&
        words_in_q >= WordBits'((int'(group_q) + 1) * WordsPerGroup);
    for (int b = 0; b < GroupBins; b++) begin
      word = int'(group_q) * WordsPerGroup + b / WordBins;
      value = count_t'((window >> (WidthBits + b * int'(width))) &
                       ((window_t'(1) << width) - 1'b1));
      group_ok &= value == count_t'(counts_q[word][b%WordBins]);
    end
    padding_ok = ((window >> group_bits) & ((window_t'(1) << (padded - group_end)) - 1'b1)) == '0;
  end

  assign trailer_index = BeatBits'(position_q >> BeatShift);
  assign trailer_here = decoding && blocks_done && out_index_q > trailer_index;

  always_comb begin
    trailer = '0;
    if (BeatWidth >= 64) begin
      trailer[7:0]   = info_q.header.version;
      trailer[15:8]  = info_q.header.cfg_id;
      trailer[47:16] = info_q.header.frame_number;
      trailer[63:48] = 16'(trailer_index + 1'b1);
    end else begin
      trailer[15:0] = 16'(trailer_index + 1'b1);
    end
    trailer_ok = last_seen_q && last_index_q == trailer_index &&
        stream_q[int'(trailer_index)*BeatWidth+:BeatWidth] == trailer[BeatWidth-1:0];
  end

  // Blocks may not reach into the beat that carried last, and once the walk knows the trailer,
  // only that beat may carry it.
  assign walk_ok = !decoding ||
      (blocks_done ? !last_seen_q || last_index_q == trailer_index :
       !last_seen_q || position_q + (position_q + position_t'(WidthBits) <= received ?
                                     group_bits : position_t'(WidthBits)) <=
                       position_t'(last_index_q) << BeatShift) &&
      (!group_here || group_ok && (!block_end || padding_ok)) &&
      (!trailer_here || trailer_ok);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      position_q   <= position_t'(HeaderBeats * BeatWidth);
      group_q      <= '0;
      decoded_q    <= 1'b0;
      last_seen_q  <= 1'b0;
      last_index_q <= '0;
    end else if (first_fire) begin
      position_q   <= position_t'(HeaderBeats * BeatWidth);
      group_q      <= '0;
      decoded_q    <= 1'b0;
      last_seen_q  <= 1'b0;
      last_index_q <= '0;
    end else begin
      if (group_here) begin
        position_q <= padded;
        group_q    <= group_q + 1'b1;
      end
      if (trailer_here) begin
        decoded_q <= 1'b1;
      end
      if (last_fire && !last_seen_q) begin
        last_seen_q  <= 1'b1;
        last_index_q <= out_index;
      end
    end
  end

  // PROGRESS
  // While the address generator takes every element and the readout offers every word, a frame
  // ends within ProgressCycles, and the unit is idle IdleDelay cycles after its last element.
  // A packed frame whose elements were all taken at once never holds a readout word back.
  logic [ProgressBits-1:0] waiting_q;
  logic [1:0] closed_q;
  logic pushing;
  logic drained_q;  // out_ready_i high in every cycle since the frame's first word
  logic stall_ok;

  assign stall_ok = !(open_q && drained_q && out_ready_i && frame_format == DumpPacked &&
                      in_valid && !in_first && !in_ready);

  assign pushing = out_ready_i && (in_valid || next_word_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
      closed_q  <= '0;
      drained_q <= 1'b0;
    end else begin
      drained_q <= first_fire ? out_ready_i : drained_q && out_ready_i;
      if (!open || last_fire || !pushing) begin
        waiting_q <= '0;
      end else if (waiting_q != ProgressBits'(ProgressCycles)) begin
        waiting_q <= waiting_q + 1'b1;
      end
      if (open_q) begin
        closed_q <= '0;
      end else if (closed_q != 2'd3) begin
        closed_q <= closed_q + 1'b1;
      end
    end
  end

  // PROPERTIES
  logic element_ok;
  logic idle_ok;
  logic progress_ok;

  assign element_ok = !out_fire || open && (frame_format == DumpRaw ? raw_element_ok :
      packed_element_ok);
  assign idle_ok = !idle || !in_first || !open_q || last_fire;
  assign progress_ok = waiting_q != ProgressBits'(ProgressCycles) &&
      (open_q || closed_q < 2'(IdleDelay) || idle);

  `LRP_ASSUME(WatchHeld, $stable(watch_word_i), clk_i, rst_ni)
  `LRP_ASSERT(ElementOk, element_ok, clk_i, rst_ni)
  `LRP_ASSERT(IdleOk, idle_ok, clk_i, rst_ni)
  `LRP_ASSERT(ProgressOk, progress_ok, clk_i, rst_ni)
  `LRP_ASSERT(StallOk, stall_ok, clk_i, rst_ni)
  `LRP_ASSERT(WalkOk, walk_ok, clk_i, rst_ni)

`ifdef FORMAL
  logic started_formal_q = 1'b0;
  logic [WordBits-1:0] watch_word_q;

  always_ff @(posedge clk_i) begin
    started_formal_q <= 1'b1;
    watch_word_q     <= watch_word_i;
  end

  always_comb begin
    if (!started_formal_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
      assume (watch_word_i == watch_word_q);
    end
    if (started_formal_q && rst_ni) begin
`ifndef FORMAL_NO_ELEMENTS
      assert (element_ok);
      assert (idle_ok);
      assert (progress_ok);
      assert (stall_ok);
`endif
`ifndef FORMAL_NO_WALK
      assert (walk_ok);
`endif
      cover (trailer_here && trailer_index > BeatBits'(HeaderBeats + Channels));
      cover (last_fire && frame_format == DumpRaw && watched_q);
    end
  end
`endif

endmodule
