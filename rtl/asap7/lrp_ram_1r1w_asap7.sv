// One-read one-write RAM mapped onto ASAP7 128x64 register-file macros.
module lrp_ram_1r1w_asap7 #(
    parameter int unsigned Depth = 4096,
    parameter int unsigned Width = 16,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk_i,
    input  logic                 read_enable_i,
    input  logic [AddrWidth-1:0] read_addr_i,
    output logic [    Width-1:0] read_data_o,
    input  logic                 write_enable_i,
    input  logic [AddrWidth-1:0] write_addr_i,
    input  logic [    Width-1:0] write_data_i
);
  `include "lrp_assert.svh"

  localparam int unsigned MacroRows = 128;
  localparam int unsigned MacroBits = 64;
  localparam int unsigned MacroRowWidth = $clog2(MacroRows);
  localparam int unsigned SmallBits = 4096;

  if (Depth * Width <= SmallBits) begin : g_flops
    // Small arrays stay in flops; the flow refuses only larger ones outside macros.
    logic [Width-1:0] memory_q[Depth];
    logic [Width-1:0] read_data_q;

    always_ff @(posedge clk_i) begin
      if (write_enable_i) begin
        memory_q[write_addr_i] <= write_data_i;
      end
      if (read_enable_i) begin
        read_data_q <= memory_q[read_addr_i];
      end
    end

    assign read_data_o = read_data_q;

  end else if (Width <= MacroBits) begin : g_packed
    // Several narrow words share one macro row; the write mask picks the lane.
    localparam int unsigned Lanes = MacroBits / Width;
    localparam int unsigned LaneWidth = (Lanes > 1) ? $clog2(Lanes) : 1;
    localparam int unsigned Rows = (Depth + Lanes - 1) / Lanes;
    localparam int unsigned NumMacros = (Rows + MacroRows - 1) / MacroRows;
    localparam int unsigned MacroSelWidth = (NumMacros > 1) ? $clog2(NumMacros) : 1;
    localparam int unsigned LaneBits = (Lanes > 1) ? $clog2(Lanes) : 0;

    logic [LaneWidth-1:0] write_lane;
    logic [LaneWidth-1:0] read_lane;
    logic [LaneWidth-1:0] read_lane_q;
    logic [MacroSelWidth-1:0] write_macro;
    logic [MacroSelWidth-1:0] read_macro;
    logic [MacroSelWidth-1:0] read_macro_q;
    logic [MacroRowWidth-1:0] write_row;
    logic [MacroRowWidth-1:0] read_row;
    logic [MacroBits-1:0] write_word;
    logic [MacroBits-1:0] write_mask;
    logic [NumMacros-1:0][MacroBits-1:0] macro_data;

    if (Lanes > 1) begin : g_lanes
      assign write_lane = write_addr_i[LaneBits-1:0];
      assign read_lane  = read_addr_i[LaneBits-1:0];
    end else begin : g_one_lane
      assign write_lane = '0;
      assign read_lane  = '0;
    end

    assign write_row = MacroRowWidth'(write_addr_i >> LaneBits);
    assign read_row  = MacroRowWidth'(read_addr_i >> LaneBits);

    if (NumMacros > 1) begin : g_select
      assign write_macro = MacroSelWidth'(write_addr_i >> (LaneBits + MacroRowWidth));
      assign read_macro  = MacroSelWidth'(read_addr_i >> (LaneBits + MacroRowWidth));
    end else begin : g_single
      assign write_macro = '0;
      assign read_macro  = '0;
    end

    assign write_word = {Lanes{write_data_i}};
    assign write_mask = MacroBits'({Width{1'b1}}) << (write_lane * Width);

    always_ff @(posedge clk_i) begin
      if (read_enable_i) begin
        read_lane_q  <= read_lane;
        read_macro_q <= read_macro;
      end
    end

    for (genvar m = 0; m < NumMacros; m++) begin : g_macro
      fakeregfile_128x64 u_macro (
          .rclk     (clk_i),
          .ren_in   (read_enable_i && (read_macro == MacroSelWidth'(m))),
          .raddr_in (read_row),
          .rdata_out(macro_data[m]),
          .wclk     (clk_i),
          .wen_in   (write_enable_i && (write_macro == MacroSelWidth'(m))),
          .waddr_in (write_row),
          .wdata_in (write_word),
          .wmask_in (write_mask)
      );
    end

    assign read_data_o = Width'(macro_data[read_macro_q] >> (read_lane_q * Width));

  end else begin : g_wide
    // Wide words span several macros side by side.
    localparam int unsigned Columns = (Width + MacroBits - 1) / MacroBits;
    localparam int unsigned NumMacros = (Depth + MacroRows - 1) / MacroRows;
    localparam int unsigned MacroSelWidth = (NumMacros > 1) ? $clog2(NumMacros) : 1;

    logic [MacroSelWidth-1:0] read_macro;
    logic [MacroSelWidth-1:0] write_macro;
    logic [MacroSelWidth-1:0] read_macro_q;
    logic [Columns*MacroBits-1:0] write_word;
    logic [NumMacros-1:0][Columns*MacroBits-1:0] macro_data;

    if (NumMacros > 1) begin : g_select
      assign read_macro  = MacroSelWidth'(read_addr_i >> MacroRowWidth);
      assign write_macro = MacroSelWidth'(write_addr_i >> MacroRowWidth);
    end else begin : g_single
      assign read_macro  = '0;
      assign write_macro = '0;
    end

    assign write_word = (Columns * MacroBits)'(write_data_i);

    always_ff @(posedge clk_i) begin
      if (read_enable_i) begin
        read_macro_q <= read_macro;
      end
    end

    for (genvar m = 0; m < NumMacros; m++) begin : g_row
      for (genvar c = 0; c < Columns; c++) begin : g_column
        fakeregfile_128x64 u_macro (
            .rclk     (clk_i),
            .ren_in   (read_enable_i && (read_macro == MacroSelWidth'(m))),
            .raddr_in (MacroRowWidth'(read_addr_i)),
            .rdata_out(macro_data[m][c*MacroBits+:MacroBits]),
            .wclk     (clk_i),
            .wen_in   (write_enable_i && (write_macro == MacroSelWidth'(m))),
            .waddr_in (MacroRowWidth'(write_addr_i)),
            .wdata_in (write_word[c*MacroBits+:MacroBits]),
            .wmask_in ({MacroBits{1'b1}})
        );
      end
    end

    // Constant-index select, because a macro count that is not a power of two leaves select
    // values past the last macro.
    logic [Width-1:0] read_word;

    always_comb begin
      read_word = '0;
      for (int m = 0; m < NumMacros; m++) begin
        if (read_macro_q == MacroSelWidth'(m)) begin
          read_word = Width'(macro_data[m]);
        end
      end
    end

    assign read_data_o = read_word;
  end

  `LRP_ASSERT_INIT(LanesDivideMacro, (Width > MacroBits) || (MacroBits % Width == 0))

endmodule
