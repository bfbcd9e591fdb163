// Packer of histogram dump frames into raw elements or packed beats.
module lrp_out_compress
  import lrp_pkg::*;
// The sizes reuse package names on purpose, so that the reduced proof sizes read as the product's.
/* verilator lint_off VARHIDDEN */
#(
    parameter int unsigned CountWidth = 16,
    parameter int unsigned GroupBins = 16,
    parameter int unsigned WordBins = 4,
    parameter int unsigned Channels = 64,
    parameter int unsigned GroupsPerChannel = 64,
    parameter int unsigned BeatWidth = 128
)
/* verilator lint_on VARHIDDEN */
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               in_valid_i,
    output logic               in_ready_o,
    input  readout_beat_t      in_i,
    input  logic               in_first_i,
    input  dump_format_e       format_i,
    input  packed_frame_info_t info_i,
    output logic               idle_o,
    output logic               out_valid_o,
    input  logic               out_ready_i,
    output dump_element_t      out_o
);
  `include "lrp_assert.svh"

  // Tokens a word is cut into, so that a token with the width field stays below a beat. Each
  // token can then complete one beat at most. The product sizes keep whole words.
  function automatic int unsigned split_of(int unsigned width_bits, int unsigned word_bins,
                                           int unsigned count_width, int unsigned beat_width);
    int unsigned split = 1;
    while (split < word_bins && width_bits + (word_bins / split) * count_width >= beat_width) begin
      split = split * 2;
    end
    return split;
  endfunction

  localparam int unsigned WordsPerGroup = GroupBins / WordBins;
  localparam int unsigned WidthBits = $clog2(CountWidth + 1);
  localparam int unsigned WordWidth = WordBins * CountWidth;
  localparam int unsigned Split = split_of(WidthBits, WordBins, CountWidth, BeatWidth);
  localparam int unsigned TokenBins = WordBins / Split;
  localparam int unsigned TokenWidth = TokenBins * CountWidth;
  localparam int unsigned GroupTokens = WordsPerGroup * Split;
  localparam int unsigned ChunkWidth = WidthBits + TokenWidth;  // width field and one token
  localparam int unsigned WindowWidth = BeatWidth + ChunkWidth - 1;
  localparam int unsigned Levels = $clog2(TokenBins);
  localparam int unsigned OffsetBits = $clog2(BeatWidth);
  localparam int unsigned FineBits = (OffsetBits + 1) / 2;
  localparam int unsigned LengthBits = $clog2(ChunkWidth + 1);
  localparam int unsigned SumBits = OffsetBits + 1;
  localparam int unsigned IndexBits = (WordsPerGroup > 1) ? $clog2(WordsPerGroup) : 1;
  localparam int unsigned LeftBits = $clog2(GroupTokens + 1);
  localparam int unsigned WaitBits = (Split > 1) ? $clog2(Split) : 1;
  localparam int unsigned SlotCount = (WordsPerGroup > 1) ? WordsPerGroup - 1 : 1;
  localparam int unsigned HeaderBits = PackedHeaderBeats * PackedBeatWidth;
  localparam int unsigned HeaderLeftBits = $clog2(PackedHeaderBeats + 1);
  localparam int unsigned TrailerLengthLsb = (BeatWidth >= 64) ? 48 : 0;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueCountBits = $clog2(QueueDepth + 1);
  localparam int unsigned ElementWidth = $bits(dump_element_t);
  localparam int unsigned RawWidth = BinsPerGroup * $bits(count_t);

  localparam logic [IndexBits-1:0] LastIndex = IndexBits'(WordsPerGroup - 1);
  localparam logic [LeftBits-1:0] GroupTokensLeft = LeftBits'(GroupTokens);
  localparam logic [DumpLengthWidth-1:0] FrameBeatsBase = DumpLengthWidth'(PackedHeaderBeats + 1);

  typedef logic [CountWidth-1:0] narrow_count_t;
  typedef logic [WidthBits-1:0] width_t;

  // Bit length of a group's OR, the width of its counts
  function automatic width_t bit_length(narrow_count_t value);
    width_t length = '0;
    for (int i = 0; i < CountWidth; i++) begin
      if (value[i]) length = width_t'(i + 1);
    end
    return length;
  endfunction

  logic advance;  // the whole pipeline moves; low only while the beat queue is full
  logic stall_q;
  logic accept;

  logic push;
  dump_element_t push_element;
  dump_element_t queue_head;
  logic pop;
  logic queue_empty;
  logic queue_full;
  logic [QueueCountBits-1:0] queue_count;
  logic [QueueCountBits:0] queue_next;

  logic [WaitBits-1:0] wait_q;  // cycles before the next word, while a split word's tokens go

  assign advance = !stall_q;
  assign in_ready_o = !stall_q && (wait_q == '0);
  assign accept = in_valid_i && in_ready_o;

  // FRAME STATE
  dump_format_e format_q;
  buffer_t frame_buffer_q;
  packed_frame_info_t info_q;
  logic [IndexBits-1:0] next_index_q;
  logic [IndexBits-1:0] in_index;

  assign in_index = in_first_i ? '0 : next_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      format_q       <= DumpRaw;
      frame_buffer_q <= '0;
      info_q         <= '0;
      next_index_q   <= '0;
    end else if (accept) begin
      if (in_first_i) begin
        format_q       <= format_i;
        frame_buffer_q <= in_i.buffer;
        info_q         <= info_i;
      end
      next_index_q <= (in_index == LastIndex) ? '0 : in_index + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (accept) begin
      wait_q <= WaitBits'(Split - 1);
    end else if (advance && wait_q != '0) begin
      wait_q <= wait_q - 1'b1;
    end
  end

  // INPUT REGISTER
  logic in_valid_q;
  logic [RawWidth-1:0] in_counts_q;
  buffer_t in_buffer_q;
  logic [IndexBits-1:0] in_index_q;
  logic in_channel_end_q;
  logic in_frame_end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q       <= 1'b0;
      in_counts_q      <= '0;
      in_buffer_q      <= '0;
      in_index_q       <= '0;
      in_channel_end_q <= 1'b0;
      in_frame_end_q   <= 1'b0;
    end else if (advance) begin
      in_valid_q <= accept;
      if (accept) begin
        in_counts_q      <= in_i.counts;
        in_buffer_q      <= in_i.buffer;
        in_index_q       <= in_index;
        in_channel_end_q <= in_i.last_in_channel;
        in_frame_end_q   <= in_i.last_in_frame;
      end
    end
  end

  // GROUP COLLECTION
  logic packed_valid;
  logic [WordWidth-1:0] in_word;
  narrow_count_t in_word_or;
  logic group_end;

  logic [SlotCount-1:0][WordWidth-1:0] slot_q;
  narrow_count_t slot_or_q;
  logic [WordsPerGroup-1:0][WordWidth-1:0] hold_words_q;
  narrow_count_t hold_or_q;
  logic [LeftBits-1:0] hold_left_q;
  logic hold_channel_end_q;
  logic hold_frame_end_q;

  assign packed_valid = in_valid_q && (format_q == DumpPacked);
  assign group_end = (in_index_q == LastIndex);

  always_comb begin
    in_word_or = '0;
    for (int i = 0; i < WordBins; i++) begin
      in_word[i*CountWidth+:CountWidth] = in_counts_q[i*$bits(count_t)+:CountWidth];
      in_word_or |= in_counts_q[i*$bits(count_t)+:CountWidth];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q             <= '0;
      slot_or_q          <= '0;
      hold_words_q       <= '0;
      hold_or_q          <= '0;
      hold_left_q        <= '0;
      hold_channel_end_q <= 1'b0;
      hold_frame_end_q   <= 1'b0;
    end else if (advance) begin
      if (hold_left_q != '0) begin
        hold_words_q <= hold_words_q >> TokenWidth;
        hold_left_q  <= hold_left_q - 1'b1;
      end
      if (packed_valid && !group_end) begin
        for (int i = 0; i < int'(WordsPerGroup) - 1; i++) begin
          if (in_index_q == IndexBits'(i)) slot_q[i] <= in_word;
        end
        slot_or_q <= slot_or_q | in_word_or;
      end
      if (packed_valid && group_end) begin
        for (int i = 0; i < int'(WordsPerGroup) - 1; i++) begin
          hold_words_q[i] <= slot_q[i];
        end
        hold_or_q                     <= slot_or_q | in_word_or;
        hold_left_q                   <= GroupTokensLeft;
        hold_channel_end_q            <= in_channel_end_q;
        hold_frame_end_q              <= in_frame_end_q;
        slot_or_q                     <= '0;
        hold_words_q[WordsPerGroup-1] <= in_word;
      end
    end
  end

  // WORD TOKENS AND COMPACTION
  // Level 0 is the token as it leaves the hold register with its group's width. Level l + 1
  // joins pairs of level-l parts, each holding 2^l counts at the width, so the last level holds
  // the token's counts back to back from bit 0. Bits above the width are zero in every count,
  // which lets each join be an OR.
  logic [Levels:0] level_valid_q;
  logic [Levels:0][TokenWidth-1:0] level_data_q;
  width_t [Levels:0] level_width_q;
  logic [Levels:0] level_first_q;  // first token of its group, carries the width field
  logic [Levels:0] level_channel_end_q;
  logic [Levels:0] level_frame_end_q;
  logic [Levels:0][LengthBits-1:0] level_length_q;  // from level 1 on

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_valid_q[0]       <= 1'b0;
      level_data_q[0]        <= '0;
      level_width_q[0]       <= '0;
      level_first_q[0]       <= 1'b0;
      level_channel_end_q[0] <= 1'b0;
      level_frame_end_q[0]   <= 1'b0;
      level_length_q[0]      <= '0;
    end else if (advance) begin
      level_valid_q[0]       <= (hold_left_q != '0);
      level_data_q[0]        <= hold_words_q[0][TokenWidth-1:0];
      level_width_q[0]       <= bit_length(hold_or_q);
      level_first_q[0]       <= (hold_left_q == GroupTokensLeft);
      level_channel_end_q[0] <= (hold_left_q == LeftBits'(1)) && hold_channel_end_q;
      level_frame_end_q[0]   <= (hold_left_q == LeftBits'(1)) && hold_frame_end_q;
      level_length_q[0]      <= '0;
    end
  end

  for (genvar l = 0; l < Levels; l++) begin : g_level
    localparam int unsigned PartWidth = CountWidth << l;
    localparam int unsigned Parts = TokenBins >> (l + 1);
    localparam int unsigned AmountBits = WidthBits + l;

    logic [TokenWidth-1:0] joined;
    logic [LengthBits-1:0] length;

    always_comb begin
      for (int i = 0; i < Parts; i++) begin
        joined[2*i*PartWidth+:2*PartWidth] =
            (2 * PartWidth)'(level_data_q[l][2*i*PartWidth+:PartWidth]) |
            ((2 * PartWidth)'(level_data_q[l][(2*i+1)*PartWidth+:PartWidth])
             << (AmountBits'(level_width_q[l]) << l));
      end
    end

    // Chunk length, first at level 1 so that the bit length and the add sit in separate stages
    if (l == 0) begin : g_length
      assign length = (LengthBits'(level_width_q[0]) << Levels) +
          (level_first_q[0] ? LengthBits'(WidthBits) : '0);
    end else begin : g_carry
      assign length = level_length_q[l];
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        level_valid_q[l+1]       <= 1'b0;
        level_data_q[l+1]        <= '0;
        level_width_q[l+1]       <= '0;
        level_first_q[l+1]       <= 1'b0;
        level_channel_end_q[l+1] <= 1'b0;
        level_frame_end_q[l+1]   <= 1'b0;
        level_length_q[l+1]      <= '0;
      end else if (advance) begin
        level_valid_q[l+1]       <= level_valid_q[l];
        level_data_q[l+1]        <= joined;
        level_width_q[l+1]       <= level_width_q[l];
        level_first_q[l+1]       <= level_first_q[l];
        level_channel_end_q[l+1] <= level_channel_end_q[l];
        level_frame_end_q[l+1]   <= level_frame_end_q[l];
        level_length_q[l+1]      <= length;
      end
    end
  end

  // OFFSETS
  logic [OffsetBits-1:0] offset_q;
  logic [SumBits-1:0] offset_sum;
  logic [ChunkWidth-1:0] chunk;

  logic place_valid_q;
  logic [ChunkWidth-1:0] place_chunk_q;
  logic [OffsetBits-1:0] place_offset_q;
  logic place_complete_q;  // the chunk fills the open beat
  logic place_flush_q;  // a partial beat is left at the channel end
  logic place_frame_end_q;

  assign offset_sum = SumBits'(offset_q) + SumBits'(level_length_q[Levels]);
  assign chunk = level_first_q[Levels] ?
      {level_data_q[Levels], level_width_q[Levels]} : ChunkWidth'(level_data_q[Levels]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offset_q          <= '0;
      place_valid_q     <= 1'b0;
      place_chunk_q     <= '0;
      place_offset_q    <= '0;
      place_complete_q  <= 1'b0;
      place_flush_q     <= 1'b0;
      place_frame_end_q <= 1'b0;
    end else if (advance) begin
      place_valid_q     <= level_valid_q[Levels];
      place_chunk_q     <= chunk;
      place_offset_q    <= offset_q;
      place_complete_q  <= offset_sum[OffsetBits];
      place_flush_q     <= level_channel_end_q[Levels] && (offset_sum[OffsetBits-1:0] != '0);
      place_frame_end_q <= level_frame_end_q[Levels];
      if (level_valid_q[Levels]) begin
        offset_q <= level_channel_end_q[Levels] ? '0 : offset_sum[OffsetBits-1:0];
      end
    end
  end

  // PLACEMENT
  // The shift to the offset is split over two stages for timing, upper offset bits first.
  logic shift_valid_q;
  logic [WindowWidth-1:0] shift_window_q;
  logic [FineBits-1:0] shift_fine_q;
  logic shift_complete_q;
  logic shift_flush_q;
  logic shift_frame_end_q;

  logic [WindowWidth-1:0] coarse_window;

  logic merge_valid_q;
  logic [WindowWidth-1:0] merge_window_q;
  logic merge_complete_q;
  logic merge_flush_q;
  logic merge_frame_end_q;

  assign coarse_window = WindowWidth'(place_chunk_q) <<
      {place_offset_q[OffsetBits-1:FineBits], FineBits'(0)};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_valid_q     <= 1'b0;
      shift_window_q    <= '0;
      shift_fine_q      <= '0;
      shift_complete_q  <= 1'b0;
      shift_flush_q     <= 1'b0;
      shift_frame_end_q <= 1'b0;
      merge_valid_q     <= 1'b0;
      merge_window_q    <= '0;
      merge_complete_q  <= 1'b0;
      merge_flush_q     <= 1'b0;
      merge_frame_end_q <= 1'b0;
    end else if (advance) begin
      shift_valid_q     <= place_valid_q;
      shift_window_q    <= coarse_window;
      shift_fine_q      <= place_offset_q[FineBits-1:0];
      shift_complete_q  <= place_complete_q;
      shift_flush_q     <= place_flush_q;
      shift_frame_end_q <= place_frame_end_q;
      merge_valid_q     <= shift_valid_q;
      merge_window_q    <= shift_window_q << shift_fine_q;
      merge_complete_q  <= shift_complete_q;
      merge_flush_q     <= shift_flush_q;
      merge_frame_end_q <= shift_frame_end_q;
    end
  end

  // MERGE
  // A full beat leaves in the cycle of the chunk that completes it. The padded rest of a channel
  // leaves one cycle later, where the next channel's first chunk lands in an empty beat and can't
  // complete one. The trailer follows the frame's last beat.
  logic [BeatWidth-1:0] open_beat_q;
  logic flush_pending_q;
  logic trailer_pending_q;
  logic [DumpLengthWidth-1:0] frame_beats_q;
  logic [BeatWidth-1:0] open_base;
  logic [BeatWidth-1:0] merge_low;
  logic [BeatWidth-1:0] merge_high;
  logic beat_push;
  logic flush_push;
  logic trailer_push;

  assign open_base = flush_pending_q ? '0 : open_beat_q;
  assign merge_low = merge_window_q[BeatWidth-1:0];
  assign merge_high = BeatWidth'(merge_window_q[WindowWidth-1:BeatWidth]);
  assign beat_push = merge_valid_q && merge_complete_q;
  assign flush_push = flush_pending_q;
  assign trailer_push = trailer_pending_q && !flush_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_beat_q       <= '0;
      flush_pending_q   <= 1'b0;
      trailer_pending_q <= 1'b0;
    end else if (advance) begin
      if (merge_valid_q) begin
        open_beat_q <= merge_complete_q ? merge_high : (open_base | merge_low);
      end else begin
        open_beat_q <= open_base;
      end
      flush_pending_q <= merge_valid_q && merge_flush_q;
      if (merge_valid_q && merge_frame_end_q) begin
        trailer_pending_q <= 1'b1;
      end else if (trailer_push) begin
        trailer_pending_q <= 1'b0;
      end
    end
  end

  // HEADER AND LENGTH
  // The header beats leave in the four cycles after the first word, long before the first
  // chunk reaches the merge stage.
  logic [HeaderLeftBits-1:0] header_left_q;
  logic header_push;
  packed_header_t header;
  logic [HeaderBits-1:0] header_bits;
  logic [PackedBeatWidth-1:0] header_beat;
  logic [PackedBeatWidth-1:0] trailer_beat;
  packed_trailer_t trailer;

  assign header_push = (header_left_q != '0);

  // Reserved header bits are cleared here, so the format holds whatever the parent sends
  always_comb begin
    header = info_q.header;
    header.reserved_top = '0;
    header.reserved_mode = '0;
    header.reserved_shift = 1'b0;
    header.reserved_flags = 1'b0;
    header_bits = '0;
    header_bits[PackedBeatWidth-1:0] = header;
    header_bits[2*PackedBeatWidth-1:PackedBeatWidth] = info_q.fired;
    for (int c = 0; c < NumChannels; c++) begin
      header_bits[2*PackedBeatWidth+4*c+:4] = 4'(info_q.shifts[c]);
    end
    header_beat = '0;
    for (int b = 0; b < PackedHeaderBeats; b++) begin
      if (header_left_q == HeaderLeftBits'(PackedHeaderBeats - b)) begin
        header_beat = PackedBeatWidth'(header_bits[b*PackedBeatWidth+:BeatWidth]);
      end
    end
  end

  always_comb begin
    trailer              = '0;
    trailer.version      = info_q.header.version;
    trailer.cfg_id       = info_q.header.cfg_id;
    trailer.frame_number = info_q.header.frame_number;
    trailer.length       = frame_beats_q;
    if (BeatWidth >= 64) begin
      trailer_beat = PackedBeatWidth'(trailer);
    end else begin
      trailer_beat = PackedBeatWidth'(frame_beats_q);
    end
    trailer_beat = trailer_beat & PackedBeatWidth'({BeatWidth{1'b1}});
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      header_left_q <= '0;
      frame_beats_q <= '0;
    end else if (advance) begin
      if (accept && in_first_i && format_i == DumpPacked) begin
        header_left_q <= HeaderLeftBits'(PackedHeaderBeats);
        frame_beats_q <= FrameBeatsBase;
      end else begin
        if (header_push) header_left_q <= header_left_q - 1'b1;
        if (beat_push || flush_push) frame_beats_q <= frame_beats_q + 1'b1;
      end
    end
  end

  // BEAT QUEUE
  logic raw_push;

  assign raw_push = in_valid_q && (format_q == DumpRaw);
  assign push = advance && (raw_push || header_push || beat_push || flush_push || trailer_push);

  always_comb begin
    push_element        = '0;
    push_element.buffer = frame_buffer_q;
    push_element.wide   = 1'b1;
    if (raw_push) begin
      push_element.buffer = in_buffer_q;
      push_element.wide   = 1'b0;
      push_element.data   = PackedBeatWidth'(in_counts_q);
      push_element.last   = in_frame_end_q;
    end else if (header_push) begin
      push_element.data = header_beat;
    end else if (beat_push) begin
      push_element.data = PackedBeatWidth'(open_base | merge_low);
    end else if (flush_push) begin
      push_element.data = PackedBeatWidth'(open_beat_q);
    end else begin
      push_element.data = trailer_beat;
      push_element.last = 1'b1;
    end
  end

  lrp_out_fifo #(
      .Width(ElementWidth),
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .push_i (push),
      .data_i (push_element),
      .pop_i  (pop),
      .data_o (queue_head),
      .empty_o(queue_empty),
      .full_o (queue_full),
      .count_o(queue_count)
  );

  // An empty queue shows zeros, because its entries are not reset
  assign out_o = queue_empty ? '0 : queue_head;
  assign out_valid_o = !queue_empty;
  assign pop = out_valid_o && out_ready_i;
  assign queue_next = (QueueCountBits + 1)'(queue_count) + (QueueCountBits + 1)'(push) -
      (QueueCountBits + 1)'(pop);

  // The pipeline stops while the queue is full, so a stopped cycle pushes nothing and a moving
  // cycle pushes into a free entry.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q <= 1'b0;
    end else begin
      stall_q <= (queue_next == (QueueCountBits + 1)'(QueueDepth));
    end
  end

  // IDLE
  assign idle_o = !in_valid_q && (next_index_q == '0) && (hold_left_q == '0) &&
      (level_valid_q == '0) && !place_valid_q && !shift_valid_q && !merge_valid_q &&
      (header_left_q == '0) && !flush_pending_q && !trailer_pending_q && queue_empty;

  // ASSERTIONS
  `LRP_ASSERT_INIT(WholeGroups, GroupBins % WordBins == 0 && WordsPerGroup >= 1)
  `LRP_ASSERT_INIT(PairedCounts, TokenBins >= 2 && (1 << Levels) == TokenBins)
  `LRP_ASSERT_INIT(ChunkInBeat, ChunkWidth < BeatWidth && (1 << OffsetBits) == BeatWidth)
  `LRP_ASSERT_INIT(BeatFits, BeatWidth <= PackedBeatWidth && WordWidth <= RawWidth)
  `LRP_ASSERT_INIT(CountFits, CountWidth <= $bits(count_t) && Channels <= NumChannels)

`ifndef SYNTHESIS
  localparam int unsigned ChannelWords = GroupsPerChannel * WordsPerGroup;

  int unsigned channel_word_q;
  int unsigned channel_q;
  int unsigned out_beats_q;
  localparam int unsigned MaxBlockBits = GroupsPerChannel * (WidthBits + GroupBins * CountWidth);
  localparam int unsigned MaxFrameBeats =
      PackedHeaderBeats + Channels * ((MaxBlockBits + BeatWidth - 1) / BeatWidth) + 1;

  int unsigned push_sources;
  int unsigned word_in_channel;
  int unsigned channel_index;
  logic packed_inside;
  logic [DumpLengthWidth-1:0] out_length;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      channel_word_q <= 0;
      channel_q      <= 0;
      out_beats_q    <= 0;
    end else begin
      if (accept) begin
        channel_word_q <= (in_i.last_in_channel) ? 0 : (in_first_i ? 1 : channel_word_q + 1);
        channel_q <= in_i.last_in_frame ? 0 :
            (in_first_i ? 0 : channel_q) + (in_i.last_in_channel ? 1 : 0);
      end
      if (pop && out_o.wide) begin
        out_beats_q <= out_o.last ? 0 : out_beats_q + 1;
      end
    end
  end

  assign push_sources = int'(raw_push) + int'(header_push) + int'(beat_push) +
      int'(flush_push) + int'(trailer_push);
  assign word_in_channel = in_first_i ? 0 : channel_word_q;
  assign channel_index = in_first_i ? 0 : channel_q;
  assign packed_inside = (hold_left_q != '0) || (level_valid_q != '0) || merge_valid_q ||
      (header_left_q != '0) || trailer_pending_q;
  assign out_length = out_o.data[TrailerLengthLsb+:DumpLengthWidth];

  // Input rules
  `LRP_ASSERT(InputHeld, in_valid_i && !in_ready_o |=> in_valid_i && $stable({in_i, in_first_i}),
              clk_i, rst_ni)
  `LRP_ASSERT(FirstWhileIdle, in_valid_i && in_first_i |-> idle_o, clk_i, rst_ni)
  `LRP_ASSERT(ChannelEndAtGroupEnd, accept && in_i.last_in_channel |-> in_index == LastIndex,
              clk_i, rst_ni)
  `LRP_ASSERT(ChannelLength, accept && in_i.last_in_channel |-> word_in_channel == ChannelWords - 1,
              clk_i, rst_ni)
  `LRP_ASSERT(
      FrameEndAtLastChannel,
      accept && in_i.last_in_frame |-> in_i.last_in_channel && channel_index == Channels - 1,
      clk_i, rst_ni)

  // Output and queue
  `LRP_ASSERT(OutputHeld, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_o), clk_i,
              rst_ni)
  `LRP_ASSERT(OneSourcePerCycle, advance |-> push_sources <= 1, clk_i, rst_ni)
  `LRP_ASSERT(NoPushWhenFull, push |-> !queue_full, clk_i, rst_ni)
  `LRP_ASSERT(NoPushWhileStopped, !advance |-> !push, clk_i, rst_ni)
  `LRP_ASSERT(FlushNotWithBeat, flush_pending_q && merge_valid_q |-> !merge_complete_q, clk_i,
              rst_ni)
  `LRP_ASSERT(SingleFormatInside, in_valid_q && format_q == DumpRaw |-> !packed_inside, clk_i,
              rst_ni)
  `LRP_ASSERT(IdleMeansEmpty, idle_o |-> !out_valid_o && !push, clk_i, rst_ni)
  `LRP_ASSERT(LastOnlyOnTrailer, push && push_element.wide && push_element.last |-> trailer_push,
              clk_i, rst_ni)
  `LRP_ASSERT(TrailerLength,
              pop && out_o.wide && out_o.last |-> out_length == DumpLengthWidth'(out_beats_q + 1),
              clk_i, rst_ni)
  `LRP_ASSERT(PackedFrameBound, pop && out_o.wide |-> out_beats_q < MaxFrameBeats, clk_i, rst_ni)
  `LRP_ASSERT_KNOWN(OutputKnown, {out_valid_o, in_ready_o, idle_o, out_o}, clk_i, rst_ni)

  `LRP_COVER(StoppedByQueue, stall_q, clk_i, rst_ni)
  `LRP_COVER(TrailerOut, pop && out_o.wide && out_o.last, clk_i, rst_ni)
  `LRP_COVER(RawLastOut, pop && !out_o.wide && out_o.last, clk_i, rst_ni)
  `LRP_COVER(FullWidthGroup, level_valid_q[0] && level_width_q[0] == WidthBits'(CountWidth), clk_i,
             rst_ni)
  `LRP_COVER(EmptyGroup, level_valid_q[0] && level_first_q[0] && level_width_q[0] == '0, clk_i,
             rst_ni)
  `LRP_COVER(BeatThenFlush, merge_valid_q && merge_complete_q && merge_flush_q, clk_i, rst_ni)
  `LRP_COVER(FlushThenTrailer, flush_pending_q && trailer_pending_q, clk_i, rst_ni)
`endif

endmodule
