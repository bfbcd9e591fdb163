// Random run of the DMA burst harness, so its properties also run as concurrent SVA.
`timescale 1ns / 1ps

module tb_lrp_out_dma_formal;
  import lrp_pkg::*;

  localparam int unsigned RunCycles = 60_000;
  localparam int unsigned ResetCycle = 23_000;
  localparam int unsigned LineWidth = AxiAddrWidth - 4;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic [1:0] in_valid;
  logic [1:0][LineWidth-1:0] in_line;
  buffer_t [1:0] in_buffer;
  logic [1:0] in_pass_end;
  logic [NumBuffers-1:0] clear;
  logic awready;
  logic wready;
  logic bvalid;
  logic [1:0] bresp;
  logic [1:0] taken = '0;
  int unsigned seed;
  int unsigned beats_sent = 0;
  int unsigned bursts = 0;
  int unsigned errors = 0;
  int unsigned clears = 0;
  int unsigned whole_after_error = 0;

  always #1.5 clk = ~clk;

  lrp_out_dma_formal u_harness (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .in_valid_i   (in_valid),
      .in_line_i    (in_line),
      .in_buffer_i  (in_buffer),
      .in_pass_end_i(in_pass_end),
      .clear_i      (clear),
      .awready_i    (awready),
      .wready_i     (wready),
      .bvalid_i     (bvalid),
      .bresp_i      (bresp)
  );

  // Beats run along consecutive lines, with jumps and page ends mixed in. A stream stays on a
  // buffer until its pass ends there, then moves to a buffer whose pass is still open.
  task automatic next_beat(int s);
    buffer_t buffer;
    buffer = in_buffer[s];
    if (u_harness.ended_q[s][buffer] || $urandom_range(99) < 3) begin
      buffer = ~buffer;
    end
    if (u_harness.ended_q[s][buffer] || clear[buffer]) begin
      in_valid[s] = 1'b0;
      return;
    end
    in_valid[s]  = ($urandom_range(99) < 60);
    in_buffer[s] = buffer;
    if ($urandom_range(99) < 75) begin
      in_line[s] = in_line[s] + 1'b1;
    end else begin
      in_line[s] = LineWidth'({$urandom_range(15), 8'hF0}) + LineWidth'($urandom_range(15));
    end
    in_pass_end[s] = ($urandom_range(99) < 4);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    in_valid = '0;
    in_line = '0;
    in_buffer = '0;
    in_pass_end = '0;
    clear = '0;
    awready = 1'b0;
    wready = 1'b0;
    bvalid = 1'b0;
    bresp = 2'b00;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < RunCycles; cycle++) begin
      @(negedge clk);
      if (cycle == ResetCycle) begin
        rst_n = 1'b0;
        in_valid = '0;
        clear = '0;
        taken = '0;
        @(negedge clk);
        rst_n = 1'b1;
      end
      for (int b = 0; b < NumBuffers; b++) begin
        clear[b] = u_harness.clear_ready[b] && ($urandom_range(99) < 20) &&
            (u_harness.started_q[0][b] || u_harness.started_q[1][b]) &&
            !(in_valid[0] && in_buffer[0] == b) && !(in_valid[1] && in_buffer[1] == b);
      end
      for (int s = 0; s < 2; s++) begin
        if (taken[s] || !in_valid[s]) next_beat(s);
      end
      awready = ($urandom_range(99) < 50);
      wready  = ($urandom_range(99) < 70);
      bvalid  = ($urandom_range(99) < 40);
      case ($urandom_range(
          99
      ))
        0: bresp = 2'b10;
        1: bresp = 2'b11;
        default: bresp = 2'b00;
      endcase
      #0.1;
      taken = in_valid & u_harness.in_ready;
    end
    $display("tb_lrp_out_dma_formal: %0d beats in %0d bursts, %0d errors, %0d clears", beats_sent,
             bursts, errors, clears);
    if (beats_sent > 1000 && bursts > 300 && errors > 10 && whole_after_error > 5) begin
      $display("PASS tb_lrp_out_dma_formal %0d checks", beats_sent + bursts + clears);
    end else begin
      $display("FAIL tb_lrp_out_dma_formal: too little traffic");
      $error("too little traffic");
      $fatal(1);
    end
    $finish;
  end

  always @(posedge clk) begin
    if (rst_n && u_harness.wvalid && wready) beats_sent++;
    if (rst_n && u_harness.awvalid && awready) bursts++;
    if (rst_n && u_harness.b_error) errors++;
    for (int b = 0; b < NumBuffers; b++) begin
      if (rst_n && clear[b]) begin
        clears++;
        for (int s = 0; s < 2; s++) begin
          if (u_harness.had_error_q[s][b] && !u_harness.error_q[s][b]
              && u_harness.beats_out_q[s][b] != '0) begin
            whole_after_error++;
          end
        end
      end
    end
  end

endmodule
