// Random run of the pass binding harness, so its properties also run as concurrent SVA.
`timescale 1ns / 1ps

module tb_lrp_out_bind_formal;
  import lrp_pkg::*;

  localparam int unsigned RunCycles = 40_000;
  localparam int unsigned ResetCycle = 17_000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic desc_valid;
  dma_desc_t desc;
  logic start;
  logic [AxiAddrWidth-1:0] base;
  logic token_valid;
  logic token_last;
  logic iter_ready;
  int unsigned seed;
  int unsigned iterations = 0;
  int unsigned passes = 0;
  int unsigned packed_passes = 0;
  int unsigned accepted = 0;
  int unsigned start_on_result = 0;
  int unsigned start_before_result = 0;
  int unsigned start_while_busy = 0;

  always #1.5 clk = ~clk;

  lrp_out_bind_formal u_harness (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .desc_valid_i (desc_valid),
      .desc_i       (desc),
      .start_i      (start),
      .base_i       (base),
      .token_valid_i(token_valid),
      .token_last_i (token_last),
      .iter_ready_i (iter_ready)
  );

  // LOADS
  // Most loads are accepted. Offsets and outer strides are multiples of 8 elements, so packed
  // loads pass the alignment check, and a few loads are refused for their inner stride, row
  // length or dimension count.
  dma_dim_t [1:0] load_dims;
  logic [2:0] load_num_dims;
  dump_format_e load_format;
  logic loading = 1'b0;
  logic beat_taken = 1'b0;

  task automatic new_load();
    int unsigned pick;
    pick = $urandom_range(99);
    load_num_dims = (pick < 3) ? 3'd0 : (pick < 6) ? 3'd5 : 3'(1 + $urandom_range(1));
    load_format = dump_format_e'($urandom_range(1));
    load_dims[0].offset = 32'($urandom_range(31) * 8);
    load_dims[0].stride = ($urandom_range(99) < 4) ? 32'sd2 : 32'sd1;
    load_dims[0].size = 16'($urandom_range(1, 5) * 8);
    if ($urandom_range(99) < 10) load_dims[0].size = 16'($urandom_range(4, 40));
    load_dims[1].offset = 32'($urandom_range(63) * 8);
    load_dims[1].stride = 32'($urandom_range(1023) * 8) - 32'd4096;
    load_dims[1].size = 16'($urandom_range(1, 3));
    loading = 1'b1;
  endtask

  task automatic drive_beat();
    logic [1:0] index;
    index = u_harness.beat_index_q;
    desc = '0;
    desc.stream = StreamHist;
    desc.index = index;
    desc.last = (index == 2'd3);
    desc.dim_valid = ({1'b0, index} < load_num_dims);
    if (index < 2) desc.dim = load_dims[index];
    desc.num_dims = load_num_dims;
    desc.format   = load_format;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    desc_valid = 1'b0;
    desc = '0;
    start = 1'b0;
    base = '0;
    token_valid = 1'b0;
    token_last = 1'b0;
    iter_ready = 1'b0;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < RunCycles; cycle++) begin
      @(negedge clk);
      if (cycle == ResetCycle) begin
        rst_n = 1'b0;
        desc_valid = 1'b0;
        start = 1'b0;
        loading = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
      end

      // One load at a time, its beats sent with gaps, each held until taken
      if (!desc_valid || beat_taken) begin
        if (desc_valid && desc.last) loading = 1'b0;
        if (!loading && !u_harness.u_table.checking_q && !u_harness.result_valid) begin
          if ($urandom_range(99) < 6) new_load();
        end
        desc_valid = loading && ($urandom_range(99) < 80);
        if (desc_valid) drive_beat();
      end

      // Starts lean on the cycles around a load result
      start = 1'b0;
      if (!u_harness.u_agu.start_pending_q && u_harness.pass_count_q < 3) begin
        if (u_harness.result_valid || u_harness.u_table.checking_q) begin
          start = ($urandom_range(99) < 50);
        end else begin
          start = ($urandom_range(99) < 4);
        end
      end
      if ($urandom_range(99) < 30) base = 32'hFFFF_F000 + 32'($urandom_range(255) * 16);
      token_valid = ($urandom_range(99) < 70);
      token_last  = ($urandom_range(99) < 12);
      iter_ready  = ($urandom_range(99) < 60);
    end
    $display("tb_lrp_out_bind_formal: %0d iterations in %0d passes (%0d packed), %0d loads",
             iterations, passes, packed_passes, accepted);
    $display("tb_lrp_out_bind_formal: starts %0d on a result, %0d a cycle before, %0d while busy",
             start_on_result, start_before_result, start_while_busy);
    if (iterations > 5000 && packed_passes > 200 && start_on_result > 50
        && start_before_result > 50 && start_while_busy > 200) begin
      $display("PASS tb_lrp_out_bind_formal %0d checks", iterations + passes);
    end else begin
      $display("FAIL tb_lrp_out_bind_formal: too little traffic");
      $error("too little traffic");
      $fatal(1);
    end
    $finish;
  end

  always @(posedge clk) begin
    beat_taken <= u_harness.beat_fire;
    if (rst_n && u_harness.pushed) begin
      iterations++;
      if (u_harness.pushed_pass_end) begin
        passes++;
        if (u_harness.pushed_wide) packed_passes++;
      end
    end
    if (rst_n && u_harness.accepted) accepted++;
    if (rst_n && start) begin
      if (u_harness.accepted) start_on_result++;
      if (u_harness.u_table.checking_q) start_before_result++;
      if (u_harness.pass_count_q != '0) start_while_busy++;
    end
  end

endmodule
