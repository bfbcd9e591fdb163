// Small flop queue with a registered occupancy count.
module lrp_out_fifo #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4,
    localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  flush_i,
    input  logic                  push_i,
    input  logic [     Width-1:0] data_i,
    input  logic                  pop_i,
    output logic [     Width-1:0] data_o,
    output logic                  empty_o,
    output logic                  full_o,
    output logic [CountWidth-1:0] count_o
);
  `include "lrp_assert.svh"

  localparam logic [PtrWidth-1:0] LastPtr = PtrWidth'(Depth - 1);

  logic [Width-1:0] storage_q[Depth];
  logic [PtrWidth-1:0] read_ptr_q;
  logic [PtrWidth-1:0] write_ptr_q;
  logic [CountWidth-1:0] count_q;

  // STORAGE
  // Entries are picked by constant indices, so a pointer value past the last entry reads zero in
  // simulation and in the netlist alike.
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Depth; i++) begin
      if (push_i && write_ptr_q == PtrWidth'(i)) begin
        storage_q[i] <= data_i;
      end
    end
  end

  always_comb begin
    data_o = '0;
    for (int i = 0; i < Depth; i++) begin
      if (read_ptr_q == PtrWidth'(i)) begin
        data_o = storage_q[i];
      end
    end
  end

  // POINTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      count_q     <= '0;
    end else if (flush_i) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      count_q     <= '0;
    end else begin
      if (push_i) begin
        write_ptr_q <= (write_ptr_q == LastPtr) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop_i) begin
        read_ptr_q <= (read_ptr_q == LastPtr) ? '0 : read_ptr_q + 1'b1;
      end
      count_q <= count_q + CountWidth'(push_i) - CountWidth'(pop_i);
    end
  end

  assign empty_o = (count_q == '0);
  assign full_o  = (count_q == CountWidth'(Depth));
  assign count_o = count_q;

  // ASSERTIONS
  `LRP_ASSERT(NoPushWhenFull, push_i && !flush_i |-> !full_o, clk_i, rst_ni)
  `LRP_ASSERT(NoPopWhenEmpty, pop_i && !flush_i |-> !empty_o, clk_i, rst_ni)
  `LRP_ASSERT(CountInRange, count_q <= CountWidth'(Depth), clk_i, rst_ni)

endmodule
