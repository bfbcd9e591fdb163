// Row read-modify-write pipeline of one bank with error correction, combining and saturation.
module lrp_hist_bank
  import lrp_pkg::*;
#(
    parameter int unsigned AddrBits = BankAddrWidth,
    parameter int unsigned ChannelBits = ChannelWidth,
    parameter int unsigned CountBits = CountWidth,
    parameter int unsigned QueueDepth = 16,
    parameter bank_t Bank = '0,
    localparam int unsigned RowBits = AddrBits - RowLaneWidth,
    localparam int unsigned LaneIncrementBits = $clog2(NumLanes + 1),
    localparam int unsigned IncrementBits = $clog2(2 * NumLanes + 1),
    localparam int unsigned LostBits = $clog2(RowLanes * 2 * NumLanes + 1),
    localparam int unsigned PushCountBits = $clog2(NumLanes + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // QUEUE HEAD, TAKEN EVERY CYCLE
    input logic                            head_valid_i,
    input buffer_t                         head_buffer_i,
    input logic    [         AddrBits-1:0] head_addr_i,
    input logic    [LaneIncrementBits-1:0] head_increment_i,

    // IN-FLIGHT ACCOUNTING
    input  logic [NumBuffers-1:0][PushCountBits-1:0] push_count_i,
    output logic [NumBuffers-1:0]                    idle_o,

    // RAM PORTS
    output logic                       read_valid_o,
    output buffer_t                    read_buffer_o,
    output logic      [   RowBits-1:0] read_row_o,
    input  ecc_word_t [NumBuffers-1:0] read_data_i,
    output logic                       write_valid_o,
    output buffer_t                    write_buffer_o,
    output logic      [   RowBits-1:0] write_row_o,
    output ecc_word_t                  write_data_o,
    output logic                       write_younger_o, // a younger update of the row is in flight

    // CODE REPORT
    output ecc_read_t ecc_read_o,

    // SATURATION
    output logic                      saturated_o,
    output buffer_t                   saturated_buffer_o,
    output logic    [ChannelBits-1:0] saturated_channel_o,
    output logic    [   LostBits-1:0] saturated_lost_o
);
  `include "lrp_assert.svh"

  localparam int unsigned SumBits = CountBits + 1;
  localparam int unsigned PipelineEntries = 5;
  localparam int unsigned InFlightBits = $clog2(QueueDepth + PipelineEntries + 1);
  localparam int unsigned LaneLostBits = IncrementBits;

  typedef logic [RowLanes-1:0][IncrementBits-1:0] increments_t;
  typedef logic [RowLanes-1:0][CountBits-1:0] row_counts_t;

  typedef struct packed {
    buffer_t            buffer;
    logic [RowBits-1:0] row;
    increments_t        increments;
    logic               forward_write;    // base is the row in the write register
    logic               forward_written;  // base is the row written in the previous cycle
  } stage_t;

  typedef struct packed {
    buffer_t            buffer;
    logic [RowBits-1:0] row;
    increments_t        increments;
    row_counts_t        base;
    logic               report;
    ecc_class_e         ecc_class;
    ecc_check_t         syndrome;
  } add_stage_t;

  typedef struct packed {
    buffer_t             buffer;
    logic [RowBits-1:0]  row;
    ecc_word_t           word;
    logic                saturates;
    logic [LostBits-1:0] lost;
  } write_stage_t;

  function automatic ecc_addr_t code_addr(buffer_t buffer, logic [RowBits-1:0] row);
    return ecc_addr_of(buffer, hist_row_t'(row));
  endfunction

  // STAGES
  // pick (P) takes the queue head, issue (I) reads the RAM, decode (D) corrects the returned row
  // and picks its base, add (A) adds the lane increments and encodes, write (W) writes the row.
  logic pick_valid_q;
  logic issue_valid_q;
  logic decode_valid_q;
  logic add_valid_q;
  logic write_valid_q;
  stage_t pick_q;
  stage_t issue_q;
  stage_t decode_q;
  add_stage_t add_q;
  write_stage_t write_q;
  row_counts_t written_q;

  logic issue_valid_d;
  stage_t pick_d;
  stage_t issue_d;
  stage_t decode_d;
  add_stage_t add_d;
  write_stage_t write_d;

  logic pick_merges;
  logic [RowBits-1:0] head_row;
  logic [RowLaneWidth-1:0] head_lane;

  // HAZARDS
  // An entry that meets its row one stage ahead merges into it, whatever the lanes. One that
  // meets it two or three stages ahead reads the row before that write lands, so it is flagged
  // here and takes its base in D from the write register or from the previous write.
  function automatic logic same_row(buffer_t buffer_a, logic [RowBits-1:0] row_a, buffer_t buffer_b,
                                    logic [RowBits-1:0] row_b);
    return (buffer_a == buffer_b) && (row_a == row_b);
  endfunction

  assign pick_merges = pick_valid_q && issue_valid_q && same_row(
      pick_q.buffer, pick_q.row, issue_q.buffer, issue_q.row
  );
  assign {head_row, head_lane} = head_addr_i;

  always_comb begin
    pick_d = '0;
    pick_d.buffer = head_buffer_i;
    pick_d.row = head_row;
    pick_d.increments[head_lane] = IncrementBits'(head_increment_i);

    issue_valid_d = pick_valid_q && !pick_merges;
    issue_d = pick_q;
    issue_d.forward_write = decode_valid_q &&
        same_row(pick_q.buffer, pick_q.row, decode_q.buffer, decode_q.row);
    issue_d.forward_written = add_valid_q &&
        same_row(pick_q.buffer, pick_q.row, add_q.buffer, add_q.row);

    decode_d = issue_q;
    if (pick_merges) begin
      for (int unsigned lane = 0; lane < RowLanes; lane++) begin
        decode_d.increments[lane] = issue_q.increments[lane] + pick_q.increments[lane];
      end
    end
  end

  // DECODE
  ecc_data_t  decoded_data;
  ecc_check_t decoded_syndrome;
  ecc_class_e decoded_class;

  lrp_ecc_dec u_dec (
      .word_i    (read_data_i[decode_q.buffer]),
      .addr_i    (code_addr(decode_q.buffer, decode_q.row)),
      .data_o    (decoded_data),
      .syndrome_o(decoded_syndrome),
      .class_o   (decoded_class)
  );

  always_comb begin
    add_d.buffer = decode_q.buffer;
    add_d.row = decode_q.row;
    add_d.increments = decode_q.increments;
    add_d.report = !decode_q.forward_write && !decode_q.forward_written;
    add_d.ecc_class = decoded_class;
    add_d.syndrome = decoded_syndrome;
    if (decode_q.forward_write) begin
      add_d.base = row_counts_t'(write_q.word[EccDataWidth-1:0]);
    end else if (decode_q.forward_written) begin
      add_d.base = written_q;
    end else begin
      add_d.base = row_counts_t'(decoded_data);
    end
  end

  // ADD AND ENCODE
  // Each lane saturates on its own. The loss of a lane is the sum minus the maximum count,
  // which is the low part plus one once the sum has carried out.
  row_counts_t added;
  logic [RowLanes-1:0] lane_saturates;
  logic [RowLanes-1:0][LaneLostBits-1:0] lane_lost;
  ecc_check_t added_check;

  always_comb begin
    for (int unsigned lane = 0; lane < RowLanes; lane++) begin
      logic [SumBits-1:0] sum;
      sum = SumBits'(add_q.base[lane]) + SumBits'(add_q.increments[lane]);
      lane_saturates[lane] = sum[CountBits];
      added[lane] = lane_saturates[lane] ? {CountBits{1'b1}} : sum[CountBits-1:0];
      lane_lost[lane] = lane_saturates[lane] ? LaneLostBits'(sum[CountBits-1:0]) + LaneLostBits'(1)
          : '0;
    end
  end

  lrp_ecc_enc u_enc (
      .data_i (ecc_data_t'(added)),
      .addr_i (code_addr(add_q.buffer, add_q.row)),
      .check_o(added_check)
  );

  always_comb begin
    write_d.buffer = add_q.buffer;
    write_d.row = add_q.row;
    write_d.word = {added_check, ecc_data_t'(added)};
    write_d.saturates = |lane_saturates;
    write_d.lost = '0;
    for (int unsigned lane = 0; lane < RowLanes; lane++) begin
      write_d.lost = write_d.lost + LostBits'(lane_lost[lane]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q   <= 1'b0;
      issue_valid_q  <= 1'b0;
      decode_valid_q <= 1'b0;
      add_valid_q    <= 1'b0;
      write_valid_q  <= 1'b0;
    end else begin
      pick_valid_q   <= head_valid_i;
      issue_valid_q  <= issue_valid_d;
      decode_valid_q <= issue_valid_q;
      add_valid_q    <= decode_valid_q;
      write_valid_q  <= add_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    pick_q    <= pick_d;
    issue_q   <= issue_d;
    decode_q  <= decode_d;
    add_q     <= add_d;
    write_q   <= write_d;
    written_q <= row_counts_t'(write_q.word[EccDataWidth-1:0]);
  end

  // RAM PORTS
  // The entries at D and I read this row before the write lands and rebuild it from the
  // forwarded word, so a flip stored by this write would never be read.
  assign read_valid_o = issue_valid_q;
  assign read_buffer_o = issue_q.buffer;
  assign read_row_o = issue_q.row;
  assign write_valid_o = write_valid_q;
  assign write_buffer_o = write_q.buffer;
  assign write_row_o = write_q.row;
  assign write_data_o = write_q.word;
  assign write_younger_o = (decode_valid_q && decode_q.forward_write)
      || (issue_valid_q && issue_q.forward_written);

  // CODE REPORT
  always_comb begin
    ecc_read_o = '0;
    ecc_read_o.valid = add_valid_q && add_q.report;
    ecc_read_o.buffer = add_q.buffer;
    ecc_read_o.bank = Bank;
    ecc_read_o.row = hist_row_t'(add_q.row);
    ecc_read_o.ecc_class = add_q.ecc_class;
    ecc_read_o.syndrome = add_q.syndrome;
  end

  // SATURATION
  logic saturated_q;
  buffer_t saturated_buffer_q;
  logic [ChannelBits-1:0] saturated_channel_q;
  logic [LostBits-1:0] saturated_lost_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      saturated_q <= 1'b0;
    end else begin
      saturated_q <= write_valid_q && write_q.saturates;
    end
  end

  always_ff @(posedge clk_i) begin
    saturated_buffer_q  <= write_q.buffer;
    saturated_channel_q <= write_q.row[RowBits-1-:ChannelBits];
    saturated_lost_q    <= write_q.lost;
  end

  assign saturated_o         = saturated_q;
  assign saturated_buffer_o  = saturated_buffer_q;
  assign saturated_channel_o = saturated_channel_q;
  assign saturated_lost_o    = saturated_lost_q;

  // IN-FLIGHT COUNT
  // Entries are counted from the queue push until their write, or until they merge.
  logic [NumBuffers-1:0][InFlightBits-1:0] in_flight_q;
  logic [NumBuffers-1:0][InFlightBits-1:0] in_flight_d;
  logic [NumBuffers-1:0] idle_q;

  always_comb begin
    for (int unsigned buffer = 0; buffer < NumBuffers; buffer++) begin
      in_flight_d[buffer] = in_flight_q[buffer] + InFlightBits'(push_count_i[buffer])
          - InFlightBits'(pick_merges && (pick_q.buffer == buffer_t'(buffer)))
          - InFlightBits'(write_valid_q && (write_q.buffer == buffer_t'(buffer)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
      idle_q      <= '1;
    end else begin
      in_flight_q <= in_flight_d;
      for (int unsigned buffer = 0; buffer < NumBuffers; buffer++) begin
        idle_q[buffer] <= in_flight_q[buffer] == '0;
      end
    end
  end

  assign idle_o = idle_q;

  // ASSERTIONS
  logic written_valid_q;
  buffer_t written_buffer_q;
  logic [RowBits-1:0] written_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_valid_q <= 1'b0;
    end else begin
      written_valid_q <= write_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    written_buffer_q <= write_q.buffer;
    written_row_q    <= write_q.row;
  end

  `LRP_ASSERT(IssueAndDecodeNeverAlias, issue_valid_q && decode_valid_q |-> !same_row(
                                        issue_q.buffer, issue_q.row, decode_q.buffer, decode_q.row),
              clk_i, rst_ni)
  `LRP_ASSERT(
      DecodeAndAddNeverAlias,
      decode_valid_q && add_valid_q |-> (decode_q.buffer != add_q.buffer) || (decode_q.row != add_q.row),
      clk_i, rst_ni)
  `LRP_ASSERT(
      AddAndWriteNeverAlias,
      add_valid_q && write_valid_q |-> (add_q.buffer != write_q.buffer) || (add_q.row != write_q.row),
      clk_i, rst_ni)
  `LRP_ASSERT(OneForward, decode_valid_q |-> !(decode_q.forward_write && decode_q.forward_written),
              clk_i, rst_ni)
  `LRP_ASSERT(
      ForwardWriteMatches,
      decode_valid_q |-> decode_q.forward_write == (write_valid_q && (write_q.buffer == decode_q.buffer) && (write_q.row == decode_q.row)),
      clk_i, rst_ni)
  `LRP_ASSERT(
      ForwardWrittenMatches,
      decode_valid_q |-> decode_q.forward_written == (written_valid_q && (written_buffer_q == decode_q.buffer) && (written_row_q == decode_q.row)),
      clk_i, rst_ni)
  `LRP_ASSERT(
      YoungerMatchesRows,
      write_valid_q |-> write_younger_o == ((decode_valid_q && (decode_q.buffer == write_q.buffer) && (decode_q.row == write_q.row)) || (issue_valid_q && (issue_q.buffer == write_q.buffer) && (issue_q.row == write_q.row))),
      clk_i, rst_ni)
  `LRP_ASSERT(IncrementNonZero, decode_valid_q |-> decode_q.increments != '0, clk_i, rst_ni)
  for (genvar lane = 0; lane < RowLanes; lane++) begin : gen_lane_checks
    `LRP_ASSERT(IncrementBounded,
                decode_valid_q |-> decode_q.increments[lane] <= IncrementBits'(2 * NumLanes), clk_i,
                rst_ni)
    `LRP_ASSERT(LaneLossBounded,
                add_valid_q |-> lane_lost[lane] <= LaneLostBits'(add_q.increments[lane]), clk_i,
                rst_ni)
  end
  for (genvar buffer = 0; buffer < NumBuffers; buffer++) begin : gen_in_flight_checks
    `LRP_ASSERT(InFlightNoUnderflow,
                {1'b0, in_flight_q[buffer]} + (InFlightBits + 1)'(push_count_i[buffer])
                >= (InFlightBits + 1)'(pick_merges && (pick_q.buffer == buffer))
                + (InFlightBits + 1)'(write_valid_q && (write_q.buffer == buffer)),
                clk_i, rst_ni)
    `LRP_ASSERT(InFlightBounded, in_flight_q[buffer] <= InFlightBits'(QueueDepth + PipelineEntries),
                clk_i, rst_ni)
    `LRP_ASSERT(IdleMeansEmptyPipeline,
                in_flight_q[buffer] == '0 |-> !(pick_valid_q && pick_q.buffer == buffer)
                && !(issue_valid_q && issue_q.buffer == buffer)
                && !(decode_valid_q && decode_q.buffer == buffer)
                && !(add_valid_q && add_q.buffer == buffer)
                && !(write_valid_q && write_q.buffer == buffer),
                clk_i, rst_ni)
  end

  // COVER
  logic [RowLanes-1:0] pick_lanes;
  logic [RowLanes-1:0] issue_lanes;

  always_comb begin
    for (int unsigned lane = 0; lane < RowLanes; lane++) begin
      pick_lanes[lane]  = pick_q.increments[lane] != '0;
      issue_lanes[lane] = issue_q.increments[lane] != '0;
    end
  end

  `LRP_COVER(MergeAcrossLanes, pick_merges && (pick_lanes & issue_lanes) == '0, clk_i, rst_ni)
  `LRP_COVER(ForwardFromWrite, decode_valid_q && decode_q.forward_write, clk_i, rst_ni)
  `LRP_COVER(ForwardFromWritten, decode_valid_q && decode_q.forward_written, clk_i, rst_ni)
  `LRP_COVER(CorrectedRead, ecc_read_o.valid && ecc_read_o.ecc_class == EccCorrected, clk_i, rst_ni)
  `LRP_COVER(UncorrectableRead, ecc_read_o.valid && ecc_read_o.ecc_class == EccUncorrectable,
             clk_i, rst_ni)

  `LRP_ASSERT_INIT(CountHoldsMergedIncrement, CountBits >= IncrementBits)
  `LRP_ASSERT_INIT(RowHoldsLanes, RowLanes * CountBits == EccDataWidth)
  `LRP_ASSERT_INIT(RowFitsCode, RowBits <= RowWidth)

endmodule
