module tb_lrp_ecc_formal;
  timeunit 1ns; timeprecision 1ps;

  import lrp_pkg::*;

  localparam int unsigned AddrBitWidth = $clog2(EccAddrWidth);
  localparam int unsigned RandomCycles = 20_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.5 clk = ~clk;

  ecc_data_t data;
  ecc_addr_t addr;
  logic [EccBitWidth-1:0] flip_a;
  logic [EccBitWidth-1:0] flip_b;
  logic [AddrBitWidth-1:0] addr_bit_a;
  logic [AddrBitWidth-1:0] addr_bit_b;

  lrp_ecc_formal u_harness (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .data_i      (data),
      .addr_i      (addr),
      .flip_a_i    (flip_a),
      .flip_b_i    (flip_b),
      .addr_bit_a_i(addr_bit_a),
      .addr_bit_b_i(addr_bit_b)
  );

  int unsigned seed;
  int unsigned cycles = 0;
  int unsigned single_seen[EccWordWidth];
  int unsigned pairs_seen = 0;
  int unsigned addr_pairs_seen = 0;

  // STIMULUS
  // Data and address are random or one of a few patterns, because all-ones and alternating
  // rows weigh on every column at once.
  function automatic ecc_data_t pick_data();
    unique case ($urandom_range(
        7
    ))
      0: return '0;
      1: return '1;
      2: return {(EccDataWidth / 2) {2'b01}};
      3: return ecc_data_t'(1) << $urandom_range(EccDataWidth - 1);
      default: return {$urandom(), $urandom()};
    endcase
  endfunction

  task automatic apply(int unsigned a, int unsigned b, int unsigned addr_a, int unsigned addr_b);
    @(negedge clk);
    data = pick_data();
    addr = ecc_addr_t'($urandom());
    flip_a = EccBitWidth'(a);
    flip_b = EccBitWidth'(b);
    addr_bit_a = AddrBitWidth'(addr_a);
    addr_bit_b = AddrBitWidth'(addr_b);
    cycles++;
    single_seen[a]++;
    if (addr_a != addr_b) addr_pairs_seen++;
  endtask

  initial begin
    int unsigned addr_step;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    data = '0;
    addr = '0;
    flip_a = '0;
    flip_b = 7'd1;
    addr_bit_a = '0;
    addr_bit_b = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Every ordered pair of stored bits, with the address bit pairs in turn
    addr_step = 0;
    for (int unsigned a = 0; a < EccWordWidth; a++) begin
      for (int unsigned b = 0; b < EccWordWidth; b++) begin
        if (a != b) begin
          apply(a, b, addr_step % EccAddrWidth, (addr_step / EccAddrWidth) % EccAddrWidth);
          pairs_seen++;
          addr_step++;
        end
      end
    end

    // Random cases
    for (int unsigned cycle = 0; cycle < RandomCycles; cycle++) begin
      int unsigned a;
      int unsigned b;
      a = $urandom_range(EccWordWidth - 1);
      b = (a + 1 + $urandom_range(EccWordWidth - 2)) % EccWordWidth;
      apply(a, b, $urandom_range(EccAddrWidth - 1), $urandom_range(EccAddrWidth - 1));
    end
    @(negedge clk);

    for (int unsigned i = 0; i < EccWordWidth; i++) begin
      if (single_seen[i] == 0) $fatal(1, "FAIL tb_lrp_ecc_formal stored bit %0d never flipped", i);
    end
    if (pairs_seen != EccWordWidth * (EccWordWidth - 1) || addr_pairs_seen == 0) begin
      $fatal(1, "FAIL tb_lrp_ecc_formal too few cases");
    end
    $display("PASS tb_lrp_ecc_formal %0d cycles, %0d ordered flip pairs", cycles, pairs_seen);
    $finish;
  end

endmodule
