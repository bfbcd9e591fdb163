// One-read one-write RAM with a registered read port and a byte write mask.
module lrp_ram_1r1w_bytes #(
    parameter int unsigned Depth = 128,
    parameter int unsigned Width = 64,
    localparam int unsigned AddrWidth = $clog2(Depth),
    localparam int unsigned Bytes = Width / 8
) (
    input  logic                 clk_i,
    input  logic                 read_enable_i,
    input  logic [AddrWidth-1:0] read_addr_i,
    output logic [    Width-1:0] read_data_o,
    input  logic                 write_enable_i,
    input  logic [AddrWidth-1:0] write_addr_i,
    input  logic [    Width-1:0] write_data_i,
    input  logic [    Bytes-1:0] write_mask_i
);
  `include "lrp_assert.svh"

  // A read and a write of one address in one cycle return the old word.
`ifdef LRP_ASAP7_MACROS
  lrp_ram_1r1w_bytes_asap7 #(
      .Depth(Depth),
      .Width(Width)
  ) u_macro (
      .clk_i         (clk_i),
      .read_enable_i (read_enable_i),
      .read_addr_i   (read_addr_i),
      .read_data_o   (read_data_o),
      .write_enable_i(write_enable_i),
      .write_addr_i  (write_addr_i),
      .write_data_i  (write_data_i),
      .write_mask_i  (write_mask_i)
  );
`else
  logic [Width-1:0] memory_q[Depth];
  logic [Width-1:0] read_data_q;

  always_ff @(posedge clk_i) begin
    if (write_enable_i) begin
      for (int unsigned byte_index = 0; byte_index < Bytes; byte_index++) begin
        if (write_mask_i[byte_index]) begin
          memory_q[write_addr_i][byte_index*8+:8] <= write_data_i[byte_index*8+:8];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_enable_i) begin
      read_data_q <= memory_q[read_addr_i];
    end
  end

  assign read_data_o = read_data_q;
`endif

  `LRP_ASSERT_INIT(DepthIsPowerOfTwo, (1 << AddrWidth) == Depth)
  `LRP_ASSERT_INIT(WholeBytes, Bytes * 8 == Width && Bytes > 0)

endmodule
