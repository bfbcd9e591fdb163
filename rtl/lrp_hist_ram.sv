// One histogram bank of one buffer: rows of 64 data bits and their check byte.
module lrp_hist_ram
  import lrp_pkg::*;
#(
    parameter int unsigned Rows = BankRows,
    localparam int unsigned RowBits = $clog2(Rows)
) (
    input  logic                    clk_i,
    input  logic                    read_enable_i,
    input  logic      [RowBits-1:0] read_row_i,
    output ecc_word_t               read_data_o,
    input  logic                    write_enable_i,
    input  logic      [RowBits-1:0] write_row_i,
    input  ecc_word_t               write_data_i
);
  `include "lrp_assert.svh"

  localparam int unsigned MacroRows = 128;
  localparam int unsigned RamRows = (Rows > MacroRows) ? MacroRows : Rows;
  localparam int unsigned RamRowBits = $clog2(RamRows);
  localparam int unsigned DataRams = Rows / RamRows;
  localparam int unsigned SelectBits = (DataRams > 1) ? $clog2(DataRams) : 1;
  localparam int unsigned CheckBits = EccCheckWidth * DataRams;

  // ROW SPLIT
  // Row r sits in data RAM r / RamRows at r mod RamRows, and its check byte in byte r / RamRows
  // of the check RAM's row r mod RamRows.
  logic [RamRowBits-1:0] read_ram_row;
  logic [RamRowBits-1:0] write_ram_row;
  logic [SelectBits-1:0] read_select;
  logic [SelectBits-1:0] write_select;
  logic [SelectBits-1:0] read_select_q;
  logic [  DataRams-1:0] write_bytes;

  assign read_ram_row  = RamRowBits'(read_row_i);
  assign write_ram_row = RamRowBits'(write_row_i);

  if (DataRams > 1) begin : gen_select
    assign read_select  = SelectBits'(read_row_i >> RamRowBits);
    assign write_select = SelectBits'(write_row_i >> RamRowBits);
  end else begin : gen_single
    assign read_select  = '0;
    assign write_select = '0;
  end

  assign write_bytes = DataRams'(1) << write_select;

  always_ff @(posedge clk_i) begin
    if (read_enable_i) begin
      read_select_q <= read_select;
    end
  end

`ifdef LRP_ASAP7_MACROS
  // MACROS
  logic [DataRams-1:0][EccDataWidth-1:0] data_words;
  logic [CheckBits-1:0] check_word;

  for (genvar ram = 0; ram < DataRams; ram++) begin : gen_data
    lrp_ram_1r1w #(
        .Depth(RamRows),
        .Width(EccDataWidth)
    ) u_data (
        .clk_i         (clk_i),
        .read_enable_i (read_enable_i && (read_select == SelectBits'(ram))),
        .read_addr_i   (read_ram_row),
        .read_data_o   (data_words[ram]),
        .write_enable_i(write_enable_i && (write_select == SelectBits'(ram))),
        .write_addr_i  (write_ram_row),
        .write_data_i  (write_data_i[EccDataWidth-1:0])
    );
  end

  lrp_ram_1r1w_bytes #(
      .Depth(RamRows),
      .Width(CheckBits)
  ) u_check (
      .clk_i         (clk_i),
      .read_enable_i (read_enable_i),
      .read_addr_i   (read_ram_row),
      .read_data_o   (check_word),
      .write_enable_i(write_enable_i),
      .write_addr_i  (write_ram_row),
      .write_data_i  ({DataRams{write_data_i[EccWordWidth-1:EccDataWidth]}}),
      .write_mask_i  (write_bytes)
  );

  assign read_data_o = {
    check_word[read_select_q*EccCheckWidth+:EccCheckWidth], data_words[read_select_q]
  };

`else
  // BEHAVIOURAL ARRAYS
  // The arrays follow the macro mapping, so a backdoor flip of a check bit lands in the byte
  // that the macros would hold.
  logic [EccDataWidth-1:0] data_q[DataRams][RamRows];
  logic [CheckBits-1:0] check_q[RamRows];
  logic [EccDataWidth-1:0] read_data_q;
  logic [CheckBits-1:0] read_check_q;

  always_ff @(posedge clk_i) begin
    if (write_enable_i) begin
      data_q[write_select][write_ram_row] <= write_data_i[EccDataWidth-1:0];
      for (int unsigned ram = 0; ram < DataRams; ram++) begin
        if (write_bytes[ram]) begin
          check_q[write_ram_row][ram*EccCheckWidth+:EccCheckWidth]
              <= write_data_i[EccWordWidth-1:EccDataWidth];
        end
      end
    end
  end

`ifndef SYNTHESIS
  // TESTBENCH BACKDOOR
  // The tasks change the arrays at once, so a testbench calls them away from the rising edge.
  logic override_armed[Rows];
  ecc_word_t override_word[Rows];

  initial begin
    for (int unsigned row = 0; row < Rows; row++) begin
      override_armed[row] = 1'b0;
    end
  end

  function automatic ecc_word_t backdoor_peek(logic [RowBits-1:0] row);
    logic [SelectBits-1:0] select;
    select = (DataRams > 1) ? SelectBits'(row >> RamRowBits) : '0;
    return {
      check_q[RamRowBits'(row)][select*EccCheckWidth+:EccCheckWidth],
      data_q[select][RamRowBits'(row)]
    };
  endfunction

  task automatic backdoor_poke(logic [RowBits-1:0] row, ecc_word_t word);
    logic [SelectBits-1:0] select;
    select = (DataRams > 1) ? SelectBits'(row >> RamRowBits) : '0;
    data_q[select][RamRowBits'(row)] = word[EccDataWidth-1:0];
    check_q[RamRowBits'(row)][select*EccCheckWidth+:EccCheckWidth] =
        word[EccWordWidth-1:EccDataWidth];
  endtask

  task automatic backdoor_flip(logic [RowBits-1:0] row, int unsigned bit_index);
    ecc_word_t word;
    word = backdoor_peek(row);
    if (bit_index < EccWordWidth) begin
      word[bit_index] = !word[bit_index];
    end
    backdoor_poke(row, word);
  endtask

  task automatic backdoor_read_override(logic [RowBits-1:0] row, ecc_word_t word);
    override_word[row]  = word;
    override_armed[row] = 1'b1;
  endtask

  // A plain always block spends the override, because the task writes the same flags and an
  // always_ff block must be their only writer.
  always @(posedge clk_i) begin
    if (read_enable_i && override_armed[read_row_i]) begin
      override_armed[read_row_i] <= 1'b0;
    end
  end
`endif

  // READ PORT
  always_ff @(posedge clk_i) begin
    if (read_enable_i) begin
      read_data_q  <= data_q[read_select][read_ram_row];
      read_check_q <= check_q[read_ram_row];
    end
  end

  ecc_word_t read_word;
  assign read_word = {read_check_q[read_select_q*EccCheckWidth+:EccCheckWidth], read_data_q};

`ifndef SYNTHESIS
  logic override_used_q;
  ecc_word_t override_data_q;

  always_ff @(posedge clk_i) begin
    if (read_enable_i) begin
      override_used_q <= override_armed[read_row_i];
      override_data_q <= override_word[read_row_i];
    end
  end

  assign read_data_o = override_used_q ? override_data_q : read_word;
`else
  assign read_data_o = read_word;
`endif
`endif

  `LRP_ASSERT_INIT(RowsArePowerOfTwo, (1 << RowBits) == Rows && Rows >= 2)
  `LRP_ASSERT_INIT(CheckFitsMacro, CheckBits <= 64)

endmodule
