// Readout engine that reads and clears a buffer row by row and forks the beats in bin order.
module lrp_hist_readout
  import lrp_pkg::*;
#(
    parameter int unsigned ChannelCount = lrp_pkg::NumChannels,
    parameter int unsigned BinCount = lrp_pkg::NumBins,
    parameter int unsigned BankCount = lrp_pkg::NumBanks,
    parameter int unsigned SkidDepth = 4,
    localparam int unsigned ChannelBits = $clog2(ChannelCount),
    localparam int unsigned BinBits = $clog2(BinCount),
    localparam int unsigned BankBits = $clog2(BankCount),
    localparam int unsigned AddrBits = ChannelBits + BinBits - BankBits,
    localparam int unsigned RowBits = AddrBits - RowLaneWidth
) (
    input logic clk_i,
    input logic rst_ni,

    // CONTROL
    input  logic    start_i,
    input  buffer_t start_buffer_i,
    output logic    active_o,

    // RAM PORTS OF THE BUFFER BEING READ
    output buffer_t                                   buffer_o,
    output logic      [ BankCount-1:0]                bank_enable_o,
    output logic      [   RowBits-1:0]                row_o,
    output ecc_word_t                                 clear_word_o,
    input  ecc_word_t [NumBuffers-1:0][BankCount-1:0] read_data_i,

    // CHANNEL FLAGS
    input logic [NumBuffers-1:0][ChannelCount-1:0] saturated_i,
    input logic [NumBuffers-1:0][ChannelCount-1:0] ue_i,

    // ROW DECODES
    output ecc_read_t [BinsPerGroup-1:0] ecc_read_o,

    // FORK
    output logic          readout_valid_o,
    input  logic          readout_ready_i,
    output logic          dump_valid_o,
    input  logic          dump_ready_i,
    output readout_beat_t readout_o
);
  `include "lrp_assert.svh"

  localparam int unsigned GroupBits = BinBits - $clog2(BinsPerGroup);
  localparam int unsigned LaneSelectBits = $clog2(BinsPerGroup);
  localparam int unsigned PositionBits = ChannelBits + GroupBits;
  localparam int unsigned BankRotate = LaneSelectBits;
  localparam int unsigned SkidPointerBits = $clog2(SkidDepth);
  localparam int unsigned SkidCountBits = $clog2(SkidDepth + 1);

  // A block is the 16 groups of one channel that share a row in every bank. Its groups run
  // through the row lanes in turn, and within a lane through the sets of four banks.
  localparam int unsigned SetCount = BankCount / BinsPerGroup;
  localparam int unsigned SetBits = (SetCount > 1) ? $clog2(SetCount) : 1;
  localparam int unsigned HeldLanes = RowLanes - 1;

  // BANK HASH
  function automatic logic [BankBits-1:0] bank_hash(logic [ChannelBits-1:0] channel,
                                                    logic [BinBits-1:0] bin);
    logic [BankBits+ChannelBits-1:0] channel_wide;
    logic [BankBits-1:0] mixed;
    logic [BankBits-1:0] bank;
    int unsigned target;
    channel_wide = {{BankBits{1'b0}}, channel};
    for (int unsigned i = 0; i < BankBits; i++) begin
      mixed[i] = bin[i] ^ channel_wide[i];
    end
    for (int unsigned i = 0; i < BankBits; i++) begin
      target = i + BankRotate;
      if (target >= BankBits) begin
        target = target - BankBits;
      end
      bank[target] = mixed[i];
    end
    return bank;
  endfunction

  // ISSUE
  // A beat is issued only while the skid buffer can take it, counting the beats still in the
  // RAM and decode stages. Only the groups of lane 0 read the RAM. Each read writes the zero
  // code word to the same row in the same cycle and still returns the old word.
  logic active_q;
  buffer_t buffer_q;
  logic [PositionBits-1:0] position_q;
  logic [SkidCountBits-1:0] reserved_q;

  logic issue;
  logic issue_reads;
  logic pop;
  logic [ChannelBits-1:0] issue_channel;
  logic [GroupBits-1:0] issue_group;
  logic [BinsPerGroup-1:0][BankBits-1:0] issue_bank;
  logic [RowBits-1:0] issue_row;
  logic issue_last;

  assign {issue_channel, issue_group} = position_q;
  assign issue = active_q && (reserved_q < SkidCountBits'(SkidDepth));
  assign issue_reads = issue && (issue_group[BankBits-1-:RowLaneWidth] == '0);
  assign issue_row = RowBits'(position_q >> BankBits);
  assign issue_last = position_q == {PositionBits{1'b1}};

  always_comb begin
    bank_enable_o = '0;
    for (int unsigned lane = 0; lane < BinsPerGroup; lane++) begin
      issue_bank[lane] = bank_hash(issue_channel, {issue_group, LaneSelectBits'(lane)});
      bank_enable_o[issue_bank[lane]] = issue_reads;
    end
  end

  assign buffer_o = buffer_q;
  assign row_o = issue_row;
  assign clear_word_o = {
    ecc_check('0, ecc_addr_of(buffer_q, hist_row_t'(issue_row))), ecc_data_t'(0)
  };
  assign active_o = active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q   <= 1'b0;
      buffer_q   <= '0;
      position_q <= '0;
      reserved_q <= '0;
    end else begin
      if (start_i) begin
        active_q   <= 1'b1;
        buffer_q   <= start_buffer_i;
        position_q <= '0;
      end else if (issue) begin
        position_q <= position_q + PositionBits'(1);
        if (issue_last) begin
          active_q <= 1'b0;
        end
      end
      reserved_q <= reserved_q + SkidCountBits'(issue) - SkidCountBits'(pop);
    end
  end

  // RAM LATENCY
  logic fetch_valid_q;
  logic fetch_reads_q;
  buffer_t fetch_buffer_q;
  logic [ChannelBits-1:0] fetch_channel_q;
  logic [GroupBits-1:0] fetch_group_q;
  logic [BinsPerGroup-1:0][BankBits-1:0] fetch_bank_q;
  logic [RowBits-1:0] fetch_row_q;
  logic fetch_saturated_q;
  logic fetch_ue_q;
  logic fetch_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_valid_q <= 1'b0;
      fetch_reads_q <= 1'b0;
    end else begin
      fetch_valid_q <= issue;
      fetch_reads_q <= issue_reads;
    end
  end

  always_ff @(posedge clk_i) begin
    fetch_buffer_q    <= buffer_q;
    fetch_channel_q   <= issue_channel;
    fetch_group_q     <= issue_group;
    fetch_bank_q      <= issue_bank;
    fetch_row_q       <= issue_row;
    fetch_saturated_q <= saturated_i[buffer_q][issue_channel];
    fetch_ue_q        <= ue_i[buffer_q][issue_channel];
    fetch_last_q      <= issue_last;
  end

  // ROW SELECT
  // Each decoder takes the row of its bin's bank. The word is registered here, so that the
  // decoder has a cycle of its own after the RAM and its output multiplexers.
  ecc_word_t [BinsPerGroup-1:0] fetch_word;

  for (genvar lane = 0; lane < BinsPerGroup; lane++) begin : gen_select
    assign fetch_word[lane] = read_data_i[fetch_buffer_q][fetch_bank_q[lane]];
  end

  // DECODE
  // A UE row's data goes on as read, which is what the decoder returns for it.
  logic decode_valid_q;
  logic decode_reads_q;
  buffer_t decode_buffer_q;
  logic [ChannelBits-1:0] decode_channel_q;
  logic [GroupBits-1:0] decode_group_q;
  logic [BinsPerGroup-1:0][BankBits-1:0] decode_bank_q;
  logic [RowBits-1:0] decode_row_q;
  logic decode_saturated_q;
  logic decode_ue_q;
  logic decode_last_q;
  ecc_word_t [BinsPerGroup-1:0] decode_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decode_valid_q <= 1'b0;
      decode_reads_q <= 1'b0;
    end else begin
      decode_valid_q <= fetch_valid_q;
      decode_reads_q <= fetch_reads_q;
    end
  end

  always_ff @(posedge clk_i) begin
    decode_buffer_q    <= fetch_buffer_q;
    decode_channel_q   <= fetch_channel_q;
    decode_group_q     <= fetch_group_q;
    decode_bank_q      <= fetch_bank_q;
    decode_row_q       <= fetch_row_q;
    decode_saturated_q <= fetch_saturated_q;
    decode_ue_q        <= fetch_ue_q;
    decode_last_q      <= fetch_last_q;
    if (fetch_reads_q) begin
      decode_word_q <= fetch_word;
    end
  end

  ecc_addr_t decode_addr;
  ecc_data_t [BinsPerGroup-1:0] decode_data;
  ecc_check_t [BinsPerGroup-1:0] decode_syndrome;
  ecc_class_e [BinsPerGroup-1:0] decode_class;

  assign decode_addr = ecc_addr_of(decode_buffer_q, hist_row_t'(decode_row_q));

  for (genvar lane = 0; lane < BinsPerGroup; lane++) begin : gen_decoder
    lrp_ecc_dec u_decoder (
        .word_i    (decode_word_q[lane]),
        .addr_i    (decode_addr),
        .data_o    (decode_data[lane]),
        .syndrome_o(decode_syndrome[lane]),
        .class_o   (decode_class[lane])
    );
  end

  // ROW REPORTS
  ecc_read_t [BinsPerGroup-1:0] report_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_q <= '0;
    end else begin
      for (int unsigned lane = 0; lane < BinsPerGroup; lane++) begin
        report_q[lane].valid     <= decode_reads_q;
        report_q[lane].buffer    <= decode_buffer_q;
        report_q[lane].bank      <= bank_t'(decode_bank_q[lane]);
        report_q[lane].row       <= hist_row_t'(decode_row_q);
        report_q[lane].ecc_class <= decode_class[lane];
        report_q[lane].syndrome  <= decode_syndrome[lane];
      end
    end
  end

  assign ecc_read_o = report_q;

  // HELD LANES
  // Lanes 1 to 3 of the rows read for a set wait here until the groups of their lane come up,
  // 4, 8 and 12 groups later. The four bins of a group use the same decoders as the group of
  // lane 0 that read their rows, because the bank depends only on the bin's low four bits.
  logic [SetCount-1:0][BinsPerGroup-1:0][HeldLanes-1:0][CountWidth-1:0] held_q;
  logic [RowLaneWidth-1:0] decode_lane;
  logic [SetBits-1:0] decode_set;

  assign decode_lane = decode_group_q[BankBits-1-:RowLaneWidth];

  if (SetCount > 1) begin : gen_sets
    assign decode_set = decode_group_q[SetBits-1:0];
  end else begin : gen_one_set
    assign decode_set = '0;
  end

  always_ff @(posedge clk_i) begin
    if (decode_reads_q) begin
      for (int unsigned lane = 0; lane < BinsPerGroup; lane++) begin
        held_q[decode_set][lane] <= decode_data[lane][EccDataWidth-1:CountWidth];
      end
    end
  end

  // UE FLAG
  // A channel's flag is its accumulation flag, or any UE that its rows gave so far.
  logic decode_found_ue;
  logic channel_ue;
  logic channel_ue_q;

  always_comb begin
    decode_found_ue = 1'b0;
    for (int unsigned lane = 0; lane < BinsPerGroup; lane++) begin
      if (decode_class[lane] == EccUncorrectable) begin
        decode_found_ue = decode_reads_q;
      end
    end
  end

  assign channel_ue = decode_ue_q || decode_found_ue || (channel_ue_q && (decode_group_q != '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      channel_ue_q <= 1'b0;
    end else if (decode_valid_q) begin
      channel_ue_q <= channel_ue;
    end
  end

  // BEAT
  readout_beat_t decode_beat;
  always_comb begin
    decode_beat = '0;
    decode_beat.buffer = decode_buffer_q;
    decode_beat.channel = channel_t'(decode_channel_q);
    decode_beat.group = group_t'(decode_group_q);
    for (int unsigned lane = 0; lane < BinsPerGroup; lane++) begin
      unique case (decode_lane)
        2'd1: decode_beat.counts[lane] = held_q[decode_set][lane][0];
        2'd2: decode_beat.counts[lane] = held_q[decode_set][lane][1];
        2'd3: decode_beat.counts[lane] = held_q[decode_set][lane][2];
        default: decode_beat.counts[lane] = decode_data[lane][CountWidth-1:0];
      endcase
    end
    decode_beat.saturated = decode_saturated_q;
    decode_beat.ue = channel_ue;
    decode_beat.last_in_channel = decode_group_q == {GroupBits{1'b1}};
    decode_beat.last_in_frame = decode_last_q;
  end

  // SKID BUFFER
  readout_beat_t [SkidDepth-1:0] skid_q;
  logic [SkidPointerBits-1:0] skid_write_q;
  logic [SkidPointerBits-1:0] skid_read_q;
  logic [SkidCountBits-1:0] skid_count_q;
  logic skid_valid;

  assign skid_valid = skid_count_q != '0;

  always_ff @(posedge clk_i) begin
    if (decode_valid_q) begin
      skid_q[skid_write_q] <= decode_beat;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_write_q <= '0;
      skid_read_q  <= '0;
      skid_count_q <= '0;
    end else begin
      skid_write_q <= skid_write_q + SkidPointerBits'(decode_valid_q);
      skid_read_q  <= skid_read_q + SkidPointerBits'(pop);
      skid_count_q <= skid_count_q + SkidCountBits'(decode_valid_q) - SkidCountBits'(pop);
    end
  end

  // FORK
  // Each side takes a beat once, and the beat leaves when both sides have taken it.
  logic readout_taken_q;
  logic dump_taken_q;
  logic readout_fire;
  logic dump_fire;

  assign readout_valid_o = skid_valid && !readout_taken_q;
  assign dump_valid_o = skid_valid && !dump_taken_q;
  assign readout_fire = readout_valid_o && readout_ready_i;
  assign dump_fire = dump_valid_o && dump_ready_i;
  assign pop = (readout_taken_q || readout_fire) && (dump_taken_q || dump_fire);
  assign readout_o = skid_q[skid_read_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      readout_taken_q <= 1'b0;
      dump_taken_q    <= 1'b0;
    end else begin
      readout_taken_q <= !pop && (readout_taken_q || readout_fire);
      dump_taken_q    <= !pop && (dump_taken_q || dump_fire);
    end
  end

  // ASSERTIONS
  `LRP_ASSERT(StartOnlyWhenIdle, start_i |-> !active_q, clk_i, rst_ni)
  `LRP_ASSERT(SkidNeverOverflows,
              decode_valid_q |-> skid_count_q < SkidCountBits'(SkidDepth) || pop, clk_i, rst_ni)
  `LRP_ASSERT(
      ReservedCoversSkid,
      SkidCountBits'(fetch_valid_q) + SkidCountBits'(decode_valid_q) + skid_count_q <= reserved_q,
      clk_i, rst_ni)
  `LRP_ASSERT(ReservedWithinDepth, reserved_q <= SkidCountBits'(SkidDepth), clk_i, rst_ni)
  `LRP_ASSERT(TakenOnlyWithBeat, readout_taken_q || dump_taken_q |-> skid_valid, clk_i, rst_ni)
  `LRP_ASSERT(NotBothTaken, !(readout_taken_q && dump_taken_q), clk_i, rst_ni)
  `LRP_ASSERT(ReadoutValidHolds, readout_valid_o && !readout_ready_i |=> readout_valid_o && $stable
                                 (readout_o), clk_i, rst_ni)
  `LRP_ASSERT(DumpValidHolds, dump_valid_o && !dump_ready_i |=> dump_valid_o && $stable(readout_o),
              clk_i, rst_ni)
  `LRP_ASSERT(BeatHoldsUntilBothTook, skid_valid && !pop |=> skid_valid && $stable(readout_o),
              clk_i, rst_ni)
  `LRP_ASSERT(ReadsOnlyAtLaneZero, bank_enable_o != '0 |-> issue_reads, clk_i, rst_ni)
  `LRP_ASSERT(GroupBanksDistinct, issue_reads |-> $countones(bank_enable_o) == BinsPerGroup, clk_i,
              rst_ni)
  `LRP_ASSERT(ReadDataKnown, fetch_reads_q |-> !$isunknown(fetch_word), clk_i, rst_ni)
  `LRP_ASSERT_KNOWN(ReadoutValidKnown, {readout_valid_o, dump_valid_o}, clk_i, rst_ni)
  `LRP_ASSERT_KNOWN(EccReadValidKnown, report_q[0].valid, clk_i, rst_ni)

  `LRP_ASSERT_INIT(GroupSpansBanks, BankBits >= LaneSelectBits)
  `LRP_ASSERT_INIT(RowWithinChannel, BinBits >= BankBits + RowLaneWidth)
  `LRP_ASSERT_INIT(RowFitsCode, RowBits <= RowWidth && RowLanes == BinsPerGroup)
  `LRP_ASSERT_INIT(SkidDepthIsPowerOfTwo, (1 << SkidPointerBits) == SkidDepth)

endmodule
