// The macro build runs under its own top name, so that each top has one file list.
`ifdef LRP_ASAP7_MACROS
`define TB_LRP_HIST_RAM tb_lrp_hist_ram_asap7
`else
`define TB_LRP_HIST_RAM tb_lrp_hist_ram
`endif

module `TB_LRP_HIST_RAM;
  timeunit 1ns; timeprecision 1ps;

  import lrp_pkg::*;
  import tb_lrp_pkg::*;

  localparam int unsigned SizeCount = 3;
  localparam int unsigned SizeRows[SizeCount] = '{1024, 256, 128};
  localparam int unsigned MacroRows = 128;
  localparam int unsigned Cycles = 40_000;
  localparam int unsigned WatchdogCycles = 200_000;

  // CLOCK AND WATCHDOG
  logic clk = 1'b0;
  always #1.5 clk = ~clk;

  longint unsigned cycle = 0;
  always @(posedge clk) begin
    cycle++;
    check_cycle = cycle;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "FAIL watchdog at cycle %0d", cycle);
    end
  end

  int unsigned seed;
  logic [SizeCount-1:0] size_done = '0;
  logic mapping_request = 1'b0;

  // ONE RAM PER SIZE
  // Every size gets its own stream of reads, writes and backdoor calls, checked against a
  // reference array. Reads favour a few rows so that reads meet writes of the same row.
  for (genvar size = 0; size < SizeCount; size++) begin : gen_size
    localparam int unsigned Rows = SizeRows[size];
    localparam int unsigned RowBits = $clog2(Rows);

    logic read_enable;
    logic [RowBits-1:0] read_row;
    ecc_word_t read_data;
    logic write_enable;
    logic [RowBits-1:0] write_row;
    ecc_word_t write_data;

    lrp_hist_ram #(
        .Rows(Rows)
    ) u_ram (
        .clk_i         (clk),
        .read_enable_i (read_enable),
        .read_row_i    (read_row),
        .read_data_o   (read_data),
        .write_enable_i(write_enable),
        .write_row_i   (write_row),
        .write_data_i  (write_data)
    );

    ecc_word_t reference[Rows];

    function automatic ecc_word_t random_word(xorshift source);
      return {source.word(), source.word(), source.word()};
    endfunction

    function automatic logic [RowBits-1:0] random_row(xorshift source, logic [RowBits-1:0] hot);
      return source.chance(30) ? hot : RowBits'(source.word());
    endfunction

    initial begin : stimulus
      xorshift source;
      logic [RowBits-1:0] hot;
      logic expect_read;
      logic expect_override;
      logic [RowBits-1:0] override_row;
      ecc_word_t expected;
      ecc_word_t word;
      ecc_word_t override_word;
      int unsigned bit_index;

      wait (seed != 0);
      source       = new(longint'(seed) * 64'd7919 + longint'(size) + 1);
      read_enable  = 1'b0;
      write_enable = 1'b0;
      read_row     = '0;
      write_row    = '0;
      write_data   = '0;

      // FILL
      for (int unsigned row = 0; row < Rows; row++) begin
        @(negedge clk);
        write_enable = 1'b1;
        write_row = RowBits'(row);
        write_data = random_word(source);
        reference[row] = write_data;
      end
      @(negedge clk);
      write_enable = 1'b0;

      // RANDOM ACCESSES
      hot = RowBits'(source.word());
      expect_read = 1'b0;
      expect_override = 1'b0;
      for (int unsigned step = 0; step < Cycles; step++) begin
        @(negedge clk);
        if (expect_read) begin
          check(
              read_data === expected, $sformatf(
              "rows %0d: read of row %0d gave %h, expected %h", Rows, read_row, read_data, expected
              ));
        end
        if (source.chance(1)) begin
          hot = RowBits'(source.word());
        end

`ifndef LRP_ASAP7_MACROS
        // BACKDOOR
        // The calls come at the falling edge, between the reads and writes of the rising edges.
        if (source.chance(10)) begin
          word = random_word(source);
          unique case (source.word() % 4)
            0: begin
              check(u_ram.backdoor_peek(hot) === reference[hot], $sformatf(
                    "rows %0d: peek of row %0d gave %h, expected %h",
                    Rows,
                    hot,
                    u_ram.backdoor_peek(
                        hot
                    ),
                    reference[hot]
                    ));
            end
            1: begin
              u_ram.backdoor_poke(hot, word);
              reference[hot] = word;
            end
            2: begin
              bit_index = source.below(EccWordWidth);
              u_ram.backdoor_flip(hot, bit_index);
              reference[hot][bit_index] = !reference[hot][bit_index];
              check(u_ram.backdoor_peek(hot) === reference[hot], $sformatf(
                    "rows %0d: flip of bit %0d of row %0d not stored", Rows, bit_index, hot));
            end
            default: begin
              if (!expect_override) begin
                u_ram.backdoor_read_override(hot, word);
                override_word = word;
                override_row = hot;
                expect_override = 1'b1;
              end
            end
          endcase
        end
`endif

        read_enable = source.chance(70);
        read_row = random_row(source, hot);
        write_enable = source.chance(50);
        write_row = source.chance(50) ? read_row : random_row(source, hot);
        write_data = random_word(source);

        // A read returns the word before this edge's write, or once an armed override.
        expect_read = read_enable;
        if (read_enable) begin
          if (expect_override && read_row == override_row) begin
            expected = override_word;
            expect_override = 1'b0;
          end else begin
            expected = reference[read_row];
          end
        end
        if (write_enable) begin
          reference[write_row] = write_data;
        end
      end
      @(negedge clk);
      if (expect_read) begin
        check(read_data === expected, $sformatf(
              "rows %0d: last read gave %h, expected %h", Rows, read_data, expected));
      end
      read_enable = 1'b0;
      write_enable = 1'b0;
      size_done[size] = 1'b1;
    end

    // MAPPING
    // Every row must sit in data RAM row / 128 at row mod 128, with its check byte in that
    // byte of the check RAM's row.
    if (size == 0) begin : gen_mapping
      localparam int unsigned DataRams = Rows / MacroRows;
      for (genvar ram = 0; ram < DataRams; ram++) begin : gen_ram
        always @(posedge mapping_request) begin
          logic [ EccDataWidth-1:0] data_row;
          logic [EccCheckWidth-1:0] check_byte;
          for (int unsigned row = 0; row < MacroRows; row++) begin
`ifdef LRP_ASAP7_MACROS
            data_row = u_ram.gen_data[ram].u_data.u_macro.g_packed.g_macro[0].u_macro.memory_q[row];
            check_byte = u_ram.u_check.u_macro.g_macros.g_macro[0].u_macro.memory_q[row][
                ram*EccCheckWidth+:EccCheckWidth];
`else
            data_row   = u_ram.data_q[ram][row];
            check_byte = u_ram.check_q[row][ram*EccCheckWidth+:EccCheckWidth];
`endif
            check({check_byte, data_row} === reference[ram*MacroRows+row], $sformatf(
                  "data RAM %0d row %0d holds %h, expected %h",
                  ram,
                  row,
                  {
                    check_byte, data_row
                  },
                  reference[ram*MacroRows+row]
                  ));
          end
        end
      end
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    start_checks("tb_lrp_hist_ram", 10);
    report_cycle = 1'b1;
    wait (&size_done);
    @(negedge clk);
    mapping_request = 1'b1;
    @(negedge clk);
    finish_checks(3 * Cycles / 2);
  end

endmodule
