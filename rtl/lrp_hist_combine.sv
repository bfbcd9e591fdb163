// Lane combiner that merges same-cycle updates to one buffer, channel and bin.
module lrp_hist_combine
  import lrp_pkg::*;
#(
    parameter int unsigned ChannelCount = lrp_pkg::NumChannels,
    parameter int unsigned BinCount = lrp_pkg::NumBins,
    parameter int unsigned BankCount = lrp_pkg::NumBanks,
    localparam int unsigned ChannelBits = $clog2(ChannelCount),
    localparam int unsigned BinBits = $clog2(BinCount),
    localparam int unsigned BankBits = $clog2(BankCount),
    localparam int unsigned AddrBits = ChannelBits + BinBits - BankBits,
    localparam int unsigned LaneIncrementBits = $clog2(NumLanes + 1)
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  hist_update_t [  NumLanes-1:0]                        updates_i,
    input  logic         [NumBuffers-1:0]                        accepting_i,
    output logic         [  NumLanes-1:0]                        valid_o,
    output buffer_t      [  NumLanes-1:0]                        buffer_o,
    output logic         [  NumLanes-1:0][         BankBits-1:0] bank_o,
    output logic         [  NumLanes-1:0][         AddrBits-1:0] addr_o,
    output logic         [  NumLanes-1:0][LaneIncrementBits-1:0] increment_o
);
  `include "lrp_assert.svh"

  localparam int unsigned GroupBits = $clog2(BinsPerGroup);
  localparam int unsigned BankRotate = (BankBits > GroupBits) ? GroupBits : 0;

  // BANK HASH
  // The bins of an aligned group land in distinct banks at one address, so the readout reads a
  // group in one cycle.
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

  // LANE KEYS
  logic [NumLanes-1:0] lane_valid;
  buffer_t [NumLanes-1:0] lane_buffer;
  logic [NumLanes-1:0][ChannelBits-1:0] lane_channel;
  logic [NumLanes-1:0][BinBits-1:0] lane_bin;

  always_comb begin
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      lane_buffer[lane]  = updates_i[lane].buffer;
      lane_channel[lane] = updates_i[lane].channel[ChannelBits-1:0];
      lane_bin[lane]     = updates_i[lane].bin[BinBits-1:0];
      lane_valid[lane]   = updates_i[lane].valid && accepting_i[updates_i[lane].buffer];
    end
  end

  // MERGE
  // The first lane of a key carries the whole increment and later lanes of that key fall away.
  logic [NumLanes-1:0][NumLanes-1:0] same_key;
  logic [NumLanes-1:0] lane_first;
  logic [NumLanes-1:0][LaneIncrementBits-1:0] lane_increment;

  always_comb begin
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      for (int unsigned other = 0; other < NumLanes; other++) begin
        same_key[lane][other] = lane_valid[other]
            && (lane_buffer[other] == lane_buffer[lane])
            && (lane_channel[other] == lane_channel[lane])
            && (lane_bin[other] == lane_bin[lane]);
      end
    end
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      lane_first[lane] = lane_valid[lane];
      lane_increment[lane] = '0;
      for (int unsigned other = 0; other < NumLanes; other++) begin
        if (other < lane && same_key[lane][other]) begin
          lane_first[lane] = 1'b0;
        end
        if (other >= lane && same_key[lane][other]) begin
          lane_increment[lane] = lane_increment[lane] + LaneIncrementBits'(1);
        end
      end
    end
  end

  // OUTPUT REGISTER
  logic [NumLanes-1:0] valid_q;
  buffer_t [NumLanes-1:0] buffer_q;
  logic [NumLanes-1:0][BankBits-1:0] bank_q;
  logic [NumLanes-1:0][AddrBits-1:0] addr_q;
  logic [NumLanes-1:0][LaneIncrementBits-1:0] increment_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= lane_first;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      buffer_q[lane]    <= lane_buffer[lane];
      bank_q[lane]      <= bank_hash(lane_channel[lane], lane_bin[lane]);
      addr_q[lane]      <= {lane_channel[lane], lane_bin[lane][BinBits-1:BankBits]};
      increment_q[lane] <= lane_increment[lane];
    end
  end

  assign valid_o     = valid_q;
  assign buffer_o    = buffer_q;
  assign bank_o      = bank_q;
  assign addr_o      = addr_q;
  assign increment_o = increment_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [NumLanes-1:0] lane_refused;
  always_comb begin
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      lane_refused[lane] = updates_i[lane].valid && !accepting_i[updates_i[lane].buffer];
    end
  end

  `LRP_ASSERT(UpdateOnlyToAccumulatingBuffer, lane_refused == '0, clk_i, rst_ni)
`endif

  for (genvar lane = 0; lane < NumLanes; lane++) begin : gen_lane_checks
    `LRP_ASSERT(IncrementInRange,
                valid_q[lane] |-> (increment_q[lane] != '0)
                && (increment_q[lane] <= LaneIncrementBits'(NumLanes)),
                clk_i, rst_ni)
    if (BankCount == lrp_pkg::NumBanks && BinCount == lrp_pkg::NumBins
        && ChannelCount == lrp_pkg::NumChannels) begin : gen_hash_check
      `LRP_ASSERT(HashMatchesPackage,
                  lane_valid[lane] |-> (bank_hash(
                      lane_channel[lane], lane_bin[lane]
                  ) == bank_of(
                      updates_i[lane].channel, updates_i[lane].bin
                  )) && ({lane_channel[lane], lane_bin[lane][BinBits-1:BankBits]} == addr_of(
                      updates_i[lane].channel, updates_i[lane].bin
                  )),
                  clk_i, rst_ni)
    end
  end

  `LRP_ASSERT_INIT(BinsCoverBanks, BinBits > BankBits)
  `LRP_ASSERT_INIT(ChannelsFitPorts, ChannelBits <= ChannelWidth && BinBits <= BinWidth)

endmodule
