// Bank queue that takes several pushes and gives one entry per cycle.
module lrp_hist_queue #(
    parameter int unsigned Depth = 16,
    parameter int unsigned NumPush = 4,
    parameter int unsigned Width = 16,
    localparam int unsigned PointerBits = $clog2(Depth),
    localparam int unsigned CountBits = $clog2(Depth + 1),
    localparam int unsigned PushCountBits = $clog2(NumPush + 1)
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic [NumPush-1:0]            push_valid_i,
    input  logic [NumPush-1:0][Width-1:0] push_data_i,
    output logic [NumPush-1:0]            push_accept_o,
    output logic                          out_valid_o,
    output logic [  Width-1:0]            out_data_o,
    input  logic                          out_ready_i
);
  `include "lrp_assert.svh"

  logic [Depth-1:0][Width-1:0] entries_q;
  logic [PointerBits-1:0] write_pointer_q;
  logic [PointerBits-1:0] read_pointer_q;
  logic [CountBits-1:0] count_q;

  logic pop;
  logic [CountBits-1:0] free;
  logic [NumPush-1:0][PointerBits-1:0] slot;
  logic [NumPush-1:0] accept;
  logic [PushCountBits-1:0] push_count;

  assign pop  = out_valid_o && out_ready_i;

  // FREE SLOTS
  // The slot being popped counts as free, because a flop read and written in one cycle returns
  // the old entry.
  assign free = CountBits'(Depth) - count_q + CountBits'(pop);

  // PUSH SLOTS
  always_comb begin
    push_count = '0;
    for (int unsigned lane = 0; lane < NumPush; lane++) begin
      accept[lane] = push_valid_i[lane] && (CountBits'(push_count) < free);
      slot[lane]   = write_pointer_q + PointerBits'(push_count);
      push_count   = push_count + PushCountBits'(accept[lane]);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < NumPush; lane++) begin
      if (accept[lane]) begin
        entries_q[slot[lane]] <= push_data_i[lane];
      end
    end
  end

  // POINTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      count_q         <= '0;
    end else begin
      write_pointer_q <= write_pointer_q + PointerBits'(push_count);
      read_pointer_q  <= read_pointer_q + PointerBits'(pop);
      count_q         <= count_q + CountBits'(push_count) - CountBits'(pop);
    end
  end

  assign push_accept_o = accept;
  assign out_valid_o   = count_q != '0;
  assign out_data_o    = entries_q[read_pointer_q];

  // ASSERTIONS
  `LRP_ASSERT(CountWithinDepth, count_q <= CountBits'(Depth), clk_i, rst_ni)
  `LRP_ASSERT(NoPushPastFree, CountBits'(push_count) <= free, clk_i, rst_ni)
  `LRP_ASSERT(
      RefuseOnlyWhenFull,
      (push_valid_i & ~accept) != '0 |-> count_q + CountBits'(push_count) - CountBits'(pop) == CountBits'(Depth),
      clk_i, rst_ni)
  `LRP_ASSERT(AcceptedPushesArePrefix, (accept & ~push_valid_i) == '0, clk_i, rst_ni)
  `LRP_ASSERT(PointersTrackCount,
              PointerBits'(write_pointer_q - read_pointer_q) == PointerBits'(count_q), clk_i,
              rst_ni)

  `LRP_ASSERT_INIT(DepthIsPowerOfTwo, (1 << PointerBits) == Depth)

endmodule
