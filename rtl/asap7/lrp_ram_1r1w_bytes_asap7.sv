// Byte-masked one-read one-write RAM mapped onto ASAP7 128x64 register-file macros.
module lrp_ram_1r1w_bytes_asap7 #(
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

  localparam int unsigned MacroRows = 128;
  localparam int unsigned MacroBits = 64;
  localparam int unsigned MacroRowWidth = $clog2(MacroRows);
  localparam int unsigned SmallBits = 4096;

  logic [Width-1:0] bit_mask;

  always_comb begin
    for (int unsigned byte_index = 0; byte_index < Bytes; byte_index++) begin
      bit_mask[byte_index*8+:8] = {8{write_mask_i[byte_index]}};
    end
  end

  if (Depth * Width <= SmallBits) begin : g_flops
    // Small arrays stay in flops, as in the plain wrapper.
    logic [Width-1:0] memory_q[Depth];
    logic [Width-1:0] read_data_q;

    always_ff @(posedge clk_i) begin
      if (write_enable_i) begin
        memory_q[write_addr_i] <= (memory_q[write_addr_i] & ~bit_mask) | (write_data_i & bit_mask);
      end
      if (read_enable_i) begin
        read_data_q <= memory_q[read_addr_i];
      end
    end

    assign read_data_o = read_data_q;

  end else begin : g_macros
    // Rows stack over macros, and the byte mask becomes the macro's bit mask.
    localparam int unsigned NumMacros = (Depth + MacroRows - 1) / MacroRows;
    localparam int unsigned MacroSelWidth = (NumMacros > 1) ? $clog2(NumMacros) : 1;

    logic [MacroSelWidth-1:0] read_macro;
    logic [MacroSelWidth-1:0] write_macro;
    logic [MacroSelWidth-1:0] read_macro_q;
    logic [NumMacros-1:0][MacroBits-1:0] macro_data;

    if (NumMacros > 1) begin : g_select
      assign read_macro  = MacroSelWidth'(read_addr_i >> MacroRowWidth);
      assign write_macro = MacroSelWidth'(write_addr_i >> MacroRowWidth);
    end else begin : g_single
      assign read_macro  = '0;
      assign write_macro = '0;
    end

    always_ff @(posedge clk_i) begin
      if (read_enable_i) begin
        read_macro_q <= read_macro;
      end
    end

    for (genvar m = 0; m < NumMacros; m++) begin : g_macro
      fakeregfile_128x64 u_macro (
          .rclk     (clk_i),
          .ren_in   (read_enable_i && (read_macro == MacroSelWidth'(m))),
          .raddr_in (MacroRowWidth'(read_addr_i)),
          .rdata_out(macro_data[m]),
          .wclk     (clk_i),
          .wen_in   (write_enable_i && (write_macro == MacroSelWidth'(m))),
          .waddr_in (MacroRowWidth'(write_addr_i)),
          .wdata_in (MacroBits'(write_data_i)),
          .wmask_in (MacroBits'(bit_mask))
      );
    end

    assign read_data_o = Width'(macro_data[read_macro_q]);
  end

  `LRP_ASSERT_INIT(WordFitsMacro, Width <= MacroBits)
  `LRP_ASSERT_INIT(WholeBytes, Bytes * 8 == Width && Bytes > 0)

endmodule
