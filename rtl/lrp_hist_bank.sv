// Read-modify-write pipeline of one bank with in-flight combining and saturation.
module lrp_hist_bank
  import lrp_pkg::*;
#(
    parameter int unsigned AddrBits = BankAddrWidth,
    parameter int unsigned ChannelBits = ChannelWidth,
    parameter int unsigned CountBits = CountWidth,
    parameter int unsigned QueueDepth = 16,
    localparam int unsigned LaneIncrementBits = $clog2(NumLanes + 1),
    localparam int unsigned IncrementBits = $clog2(2 * NumLanes + 1),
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
    output logic                                    read_valid_o,
    output buffer_t                                 read_buffer_o,
    output logic    [  AddrBits-1:0]                read_addr_o,
    input  logic    [NumBuffers-1:0][CountBits-1:0] read_data_i,
    output logic                                    write_valid_o,
    output buffer_t                                 write_buffer_o,
    output logic    [  AddrBits-1:0]                write_addr_o,
    output logic    [ CountBits-1:0]                write_data_o,

    // SATURATION
    output logic                        saturated_o,
    output buffer_t                     saturated_buffer_o,
    output logic    [  ChannelBits-1:0] saturated_channel_o,
    output logic    [IncrementBits-1:0] saturated_lost_o
);
  `include "lrp_assert.svh"

  localparam int unsigned SumBits = CountBits + 1;
  localparam int unsigned PipelineEntries = 4;
  localparam int unsigned InFlightBits = $clog2(QueueDepth + PipelineEntries + 1);

  typedef struct packed {
    buffer_t                  buffer;
    logic [AddrBits-1:0]      addr;
    logic [IncrementBits-1:0] increment;
    logic                     forward;    // base comes from the write of the previous cycle
  } stage_t;

  typedef struct packed {
    buffer_t             buffer;
    logic [AddrBits-1:0] addr;
    logic [SumBits-1:0]  total;
  } write_stage_t;

  // STAGES
  // pick (P) takes the queue head, issue (I) reads the RAM, read (R) adds the increment to the
  // returned word, write (W) saturates and writes.
  logic pick_valid_q;
  logic issue_valid_q;
  logic read_valid_q;
  logic write_valid_q;
  stage_t pick_q;
  stage_t issue_q;
  stage_t read_q;
  write_stage_t write_q;
  logic [CountBits-1:0] written_q;

  logic issue_valid_d;
  stage_t pick_d;
  stage_t issue_d;
  stage_t read_d;
  write_stage_t write_d;

  logic pick_merges;
  logic pick_forwards;
  logic [CountBits-1:0] read_base;

  // HAZARDS
  // An entry that meets its address one stage ahead merges into it. One that meets it two
  // stages ahead takes the written word as its base, because its own read sees the old word.
  assign pick_merges = pick_valid_q && issue_valid_q && (pick_q.buffer == issue_q.buffer)
      && (pick_q.addr == issue_q.addr);
  assign pick_forwards = pick_valid_q && read_valid_q && (pick_q.buffer == read_q.buffer)
      && (pick_q.addr == read_q.addr);

  always_comb begin
    pick_d.buffer    = head_buffer_i;
    pick_d.addr      = head_addr_i;
    pick_d.increment = IncrementBits'(head_increment_i);
    pick_d.forward   = 1'b0;

    issue_valid_d    = pick_valid_q && !pick_merges;
    issue_d          = pick_q;
    issue_d.forward  = pick_forwards;

    read_d           = issue_q;
    if (pick_merges) begin
      read_d.increment = issue_q.increment + pick_q.increment;
    end

    read_base      = read_q.forward ? written_q : read_data_i[read_q.buffer];
    write_d.buffer = read_q.buffer;
    write_d.addr   = read_q.addr;
    write_d.total  = SumBits'(read_base) + SumBits'(read_q.increment);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q  <= 1'b0;
      issue_valid_q <= 1'b0;
      read_valid_q  <= 1'b0;
      write_valid_q <= 1'b0;
    end else begin
      pick_valid_q  <= head_valid_i;
      issue_valid_q <= issue_valid_d;
      read_valid_q  <= issue_valid_q;
      write_valid_q <= read_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    pick_q    <= pick_d;
    issue_q   <= issue_d;
    read_q    <= read_d;
    write_q   <= write_d;
    written_q <= write_data_o;
  end

  // RAM PORTS
  logic write_saturates;
  assign write_saturates = write_q.total[CountBits];

  assign read_valid_o   = issue_valid_q;
  assign read_buffer_o  = issue_q.buffer;
  assign read_addr_o    = issue_q.addr;
  assign write_valid_o  = write_valid_q;
  assign write_buffer_o = write_q.buffer;
  assign write_addr_o   = write_q.addr;
  assign write_data_o   = write_saturates ? {CountBits{1'b1}} : write_q.total[CountBits-1:0];

  // SATURATION
  // The loss is sum minus the maximum count, which is the low part plus one once the sum has
  // carried out.
  logic saturated_q;
  buffer_t saturated_buffer_q;
  logic [ChannelBits-1:0] saturated_channel_q;
  logic [IncrementBits-1:0] saturated_lost_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      saturated_q <= 1'b0;
    end else begin
      saturated_q <= write_valid_q && write_saturates;
    end
  end

  always_ff @(posedge clk_i) begin
    saturated_buffer_q  <= write_q.buffer;
    saturated_channel_q <= write_q.addr[AddrBits-1-:ChannelBits];
    saturated_lost_q    <= IncrementBits'(write_q.total[CountBits-1:0]) + IncrementBits'(1);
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
  `LRP_ASSERT(
      IssueAndReadNeverAlias,
      issue_valid_q && read_valid_q |-> (issue_q.buffer != read_q.buffer) || (issue_q.addr != read_q.addr),
      clk_i, rst_ni)
  `LRP_ASSERT(IncrementNonZero, read_valid_q |-> read_q.increment != '0, clk_i, rst_ni)
  `LRP_ASSERT(IncrementBounded, read_valid_q |-> read_q.increment <= IncrementBits'(2 * NumLanes),
              clk_i, rst_ni)
  `LRP_ASSERT(
      SumNeverWraps,
      write_valid_q |-> write_q.total <= SumBits'({CountBits{1'b1}}) + SumBits'(2 * NumLanes),
      clk_i, rst_ni)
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
                && !(read_valid_q && read_q.buffer == buffer)
                && !(write_valid_q && write_q.buffer == buffer),
                clk_i, rst_ni)
  end

  `LRP_ASSERT_INIT(CountHoldsMergedIncrement, CountBits >= IncrementBits)

endmodule
