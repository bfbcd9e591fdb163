// Crossbar from the combined lanes into one queue per bank, with drop counting.
module lrp_hist_xbar
  import lrp_pkg::*;
#(
    parameter int unsigned BankCount = lrp_pkg::NumBanks,
    parameter int unsigned AddrBits = BankAddrWidth,
    parameter int unsigned QueueDepth = 16,
    localparam int unsigned BankBits = $clog2(BankCount),
    localparam int unsigned LaneIncrementBits = $clog2(NumLanes + 1),
    localparam int unsigned PushCountBits = $clog2(NumLanes + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // COMBINED LANES
    input logic    [NumLanes-1:0]                        lane_valid_i,
    input buffer_t [NumLanes-1:0]                        lane_buffer_i,
    input logic    [NumLanes-1:0][         BankBits-1:0] lane_bank_i,
    input logic    [NumLanes-1:0][         AddrBits-1:0] lane_addr_i,
    input logic    [NumLanes-1:0][LaneIncrementBits-1:0] lane_increment_i,

    // QUEUE HEADS
    output logic    [BankCount-1:0]                        head_valid_o,
    output buffer_t [BankCount-1:0]                        head_buffer_o,
    output logic    [BankCount-1:0][         AddrBits-1:0] head_addr_o,
    output logic    [BankCount-1:0][LaneIncrementBits-1:0] head_increment_o,
    input  logic    [BankCount-1:0]                        head_ready_i,

    // ACCOUNTING
    output logic [BankCount-1:0][NumBuffers-1:0][PushCountBits-1:0] push_count_o,
    output logic [NumBuffers-1:0][2:0] dropped_o
);
  `include "lrp_assert.svh"

  localparam int unsigned BufferBits = $bits(buffer_t);
  localparam int unsigned EntryBits = BufferBits + AddrBits + LaneIncrementBits;

  typedef struct packed {
    buffer_t                      buffer;
    logic [AddrBits-1:0]          addr;
    logic [LaneIncrementBits-1:0] increment;
  } entry_t;

  entry_t [NumLanes-1:0] lane_entry;
  logic [BankCount-1:0][NumLanes-1:0] push_valid;
  logic [BankCount-1:0][NumLanes-1:0] push_accept;
  logic [NumLanes-1:0] lane_accepted;

  always_comb begin
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      lane_entry[lane].buffer    = lane_buffer_i[lane];
      lane_entry[lane].addr      = lane_addr_i[lane];
      lane_entry[lane].increment = lane_increment_i[lane];
    end
    for (int unsigned bank = 0; bank < BankCount; bank++) begin
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        push_valid[bank][lane] = lane_valid_i[lane] && (lane_bank_i[lane] == BankBits'(bank));
      end
    end
  end

  // BANK QUEUES
  for (genvar bank = 0; bank < BankCount; bank++) begin : gen_queue
    entry_t head;

    lrp_hist_queue #(
        .Depth  (QueueDepth),
        .NumPush(NumLanes),
        .Width  (EntryBits)
    ) u_queue (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .push_valid_i (push_valid[bank]),
        .push_data_i  (lane_entry),
        .push_accept_o(push_accept[bank]),
        .out_valid_o  (head_valid_o[bank]),
        .out_data_o   (head),
        .out_ready_i  (head_ready_i[bank])
    );

    assign head_buffer_o[bank]    = head.buffer;
    assign head_addr_o[bank]      = head.addr;
    assign head_increment_o[bank] = head.increment;
  end

  // PUSH COUNTS
  always_comb begin
    for (int unsigned bank = 0; bank < BankCount; bank++) begin
      for (int unsigned buffer = 0; buffer < NumBuffers; buffer++) begin
        push_count_o[bank][buffer] = '0;
        for (int unsigned lane = 0; lane < NumLanes; lane++) begin
          if (push_accept[bank][lane] && (lane_buffer_i[lane] == buffer_t'(buffer))) begin
            push_count_o[bank][buffer] = push_count_o[bank][buffer] + PushCountBits'(1);
          end
        end
      end
    end
  end

  // DROPS
  // A dropped lane loses its whole combined increment, so drops count events.
  logic [NumBuffers-1:0][2:0] dropped_d;
  logic [NumBuffers-1:0][2:0] dropped_q;

  always_comb begin
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      lane_accepted[lane] = 1'b0;
      for (int unsigned bank = 0; bank < BankCount; bank++) begin
        lane_accepted[lane] = lane_accepted[lane] | push_accept[bank][lane];
      end
    end
    for (int unsigned buffer = 0; buffer < NumBuffers; buffer++) begin
      dropped_d[buffer] = '0;
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        if (lane_valid_i[lane] && !lane_accepted[lane]
            && (lane_buffer_i[lane] == buffer_t'(buffer))) begin
          dropped_d[buffer] = dropped_d[buffer] + 3'(lane_increment_i[lane]);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dropped_q <= '0;
    end else begin
      dropped_q <= dropped_d;
    end
  end

  assign dropped_o = dropped_q;

  // ASSERTIONS
  for (genvar lane = 0; lane < NumLanes; lane++) begin : gen_lane_checks
    `LRP_ASSERT(LaneLeavesOnce,
                lane_valid_i[lane] |-> $countones(
                    {push_accept[lane_bank_i[lane]][lane], !lane_accepted[lane]}
                ) == 1,
                clk_i, rst_ni)
    `LRP_ASSERT(
        DropIsCounted,
        lane_valid_i[lane] && !lane_accepted[lane] |=> dropped_q[$past(lane_buffer_i[lane])] != '0,
        clk_i, rst_ni)
  end
  `LRP_ASSERT(DropsFitField,
              dropped_d[0] <= 3'(NumLanes) && dropped_d[NumBuffers-1] <= 3'(NumLanes), clk_i,
              rst_ni)

  `LRP_ASSERT_INIT(DropFieldFitsLanes, NumLanes <= 7)

endmodule
