// Readout engine that reads and clears a buffer group by group and forks the beats.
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
    localparam int unsigned AddrBits = ChannelBits + BinBits - BankBits
) (
    input logic clk_i,
    input logic rst_ni,

    // CONTROL
    input  logic    start_i,
    input  buffer_t start_buffer_i,
    output logic    active_o,

    // RAM PORTS OF THE BUFFER BEING READ
    output buffer_t                                                 buffer_o,
    output logic    [ BankCount-1:0]                                bank_enable_o,
    output logic    [  AddrBits-1:0]                                addr_o,
    input  logic    [NumBuffers-1:0][BankCount-1:0][CountWidth-1:0] read_data_i,

    // SATURATION FLAGS
    input logic [NumBuffers-1:0][ChannelCount-1:0] saturated_i,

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
  // A read is issued only while the skid buffer can take its beat, counting reads still in
  // the RAM. Each read writes zero to the same words in the same cycle and still returns the
  // old words.
  logic active_q;
  buffer_t buffer_q;
  logic [PositionBits-1:0] position_q;
  logic [SkidCountBits-1:0] reserved_q;

  logic issue;
  logic pop;
  logic [ChannelBits-1:0] issue_channel;
  logic [GroupBits-1:0] issue_group;
  logic [BinsPerGroup-1:0][BankBits-1:0] issue_bank;
  logic issue_last;

  assign {issue_channel, issue_group} = position_q;
  assign issue = active_q && (reserved_q < SkidCountBits'(SkidDepth));
  assign issue_last = position_q == {PositionBits{1'b1}};

  always_comb begin
    bank_enable_o = '0;
    for (int unsigned lane = 0; lane < BinsPerGroup; lane++) begin
      issue_bank[lane] = bank_hash(issue_channel, {issue_group, LaneSelectBits'(lane)});
      bank_enable_o[issue_bank[lane]] = issue;
    end
  end

  assign buffer_o = buffer_q;
  assign addr_o   = {issue_channel, issue_group[GroupBits-1-:(BinBits-BankBits)]};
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
  buffer_t fetch_buffer_q;
  logic [ChannelBits-1:0] fetch_channel_q;
  logic [GroupBits-1:0] fetch_group_q;
  logic [BinsPerGroup-1:0][BankBits-1:0] fetch_bank_q;
  logic fetch_saturated_q;
  logic fetch_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_valid_q <= 1'b0;
    end else begin
      fetch_valid_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    fetch_buffer_q    <= buffer_q;
    fetch_channel_q   <= issue_channel;
    fetch_group_q     <= issue_group;
    fetch_bank_q      <= issue_bank;
    fetch_saturated_q <= saturated_i[buffer_q][issue_channel];
    fetch_last_q      <= issue_last;
  end

  readout_beat_t fetch_beat;
  always_comb begin
    fetch_beat = '0;
    fetch_beat.buffer = fetch_buffer_q;
    fetch_beat.channel = channel_t'(fetch_channel_q);
    fetch_beat.group = group_t'(fetch_group_q);
    for (int unsigned lane = 0; lane < BinsPerGroup; lane++) begin
      fetch_beat.counts[lane] = read_data_i[fetch_buffer_q][fetch_bank_q[lane]];
    end
    fetch_beat.saturated = fetch_saturated_q;
    fetch_beat.last_in_channel = fetch_group_q == {GroupBits{1'b1}};
    fetch_beat.last_in_frame = fetch_last_q;
  end

  // SKID BUFFER
  readout_beat_t [SkidDepth-1:0] skid_q;
  logic [SkidPointerBits-1:0] skid_write_q;
  logic [SkidPointerBits-1:0] skid_read_q;
  logic [SkidCountBits-1:0] skid_count_q;
  logic skid_valid;

  assign skid_valid = skid_count_q != '0;

  always_ff @(posedge clk_i) begin
    if (fetch_valid_q) begin
      skid_q[skid_write_q] <= fetch_beat;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_write_q <= '0;
      skid_read_q  <= '0;
      skid_count_q <= '0;
    end else begin
      skid_write_q <= skid_write_q + SkidPointerBits'(fetch_valid_q);
      skid_read_q  <= skid_read_q + SkidPointerBits'(pop);
      skid_count_q <= skid_count_q + SkidCountBits'(fetch_valid_q) - SkidCountBits'(pop);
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
              fetch_valid_q |-> skid_count_q < SkidCountBits'(SkidDepth) || pop, clk_i, rst_ni)
  `LRP_ASSERT(ReservedCoversSkid, skid_count_q <= reserved_q, clk_i, rst_ni)
  `LRP_ASSERT(ReservedWithinDepth, reserved_q <= SkidCountBits'(SkidDepth), clk_i, rst_ni)
  `LRP_ASSERT(TakenOnlyWithBeat, readout_taken_q || dump_taken_q |-> skid_valid, clk_i, rst_ni)
  `LRP_ASSERT(NotBothTaken, !(readout_taken_q && dump_taken_q), clk_i, rst_ni)
  `LRP_ASSERT(ReadoutValidHolds, readout_valid_o && !readout_ready_i |=> readout_valid_o && $stable
                                 (readout_o), clk_i, rst_ni)
  `LRP_ASSERT(DumpValidHolds, dump_valid_o && !dump_ready_i |=> dump_valid_o && $stable(readout_o),
              clk_i, rst_ni)
  `LRP_ASSERT(BeatHoldsUntilBothTook, skid_valid && !pop |=> skid_valid && $stable(readout_o),
              clk_i, rst_ni)
  `LRP_ASSERT(GroupBanksDistinct, issue |-> $countones(bank_enable_o) == BinsPerGroup, clk_i,
              rst_ni)
  `LRP_ASSERT_KNOWN(ReadoutValidKnown, {readout_valid_o, dump_valid_o}, clk_i, rst_ni)

  `LRP_ASSERT_INIT(GroupSpansBanks, BankBits >= LaneSelectBits)
  `LRP_ASSERT_INIT(SkidDepthIsPowerOfTwo, (1 << SkidPointerBits) == SkidDepth)

endmodule
