// Testbench of lrp_log2 over every input from 1 to 65,535 against model.py.
module tb_lrp_log2;
  import lrp_pkg::*;

  localparam int unsigned WatchdogCycles = 200_000;
  localparam int unsigned Latency = 3;
  localparam int unsigned NumInputs = CountMax;

  logic clk = 1'b0;

  always #1.5 clk = ~clk;

  // DUT
  logic                  enable;
  logic [CountWidth-1:0] value;
  logic [  LogWidth-1:0] log_value;

  lrp_log2 u_dut (
      .clk_i   (clk),
      .enable_i(enable),
      .value_i (value),
      .log_o   (log_value)
  );

  // VECTORS
  logic [LogWidth-1:0] expected[NumInputs+1];
  string vector_dir;

  task automatic read_vectors();
    int handle;
    int fields;
    int unsigned x;
    int unsigned log_read;
    int unsigned count;
    handle = $fopen({vector_dir, "/log2.txt"}, "r");
    if (handle == 0) begin
      $fatal(1, "FAIL tb_lrp_log2 cannot open %s/log2.txt", vector_dir);
    end
    count = 0;
    while (!$feof(
        handle
    )) begin
      fields = $fscanf(handle, "%d %d", x, log_read);
      if (fields == 2 && x >= 1 && x <= NumInputs) begin
        expected[x] = LogWidth'(log_read);
        count++;
      end else if (fields > 0) begin
        $fatal(1, "FAIL tb_lrp_log2 log2.txt line %0d", count + 1);
      end
    end
    $fclose(handle);
    if (count != NumInputs) begin
      $fatal(1, "FAIL tb_lrp_log2 log2.txt has %0d of %0d inputs", count, NumInputs);
    end
  endtask

  // REFERENCE PIPELINE
  // The expected value and input of each stage advance only on enable, like the DUT.
  logic [LogWidth-1:0] expected_q[Latency];
  int unsigned input_q[Latency];
  logic [Latency-1:0] valid_q = '0;

  always @(posedge clk) begin
    if (enable) begin
      expected_q[0] <= expected[value];
      input_q[0]    <= value;
      valid_q[0]    <= 1'b1;
      for (int stage = 1; stage < Latency; stage++) begin
        expected_q[stage] <= expected_q[stage-1];
        input_q[stage]    <= input_q[stage-1];
        valid_q[stage]    <= valid_q[stage-1];
      end
    end
  end

  // DRIVER AND CHECKER
  // Inputs change at falling edges. The enable drops at random, so held stages are checked too.
  longint unsigned random_state = 64'h9E37_79B9_7F4A_7C15;

  function automatic int unsigned next_random();
    random_state = random_state ^ (random_state << 13);
    random_state = random_state ^ (random_state >> 7);
    random_state = random_state ^ (random_state << 17);
    return int'(random_state[40:9]);
  endfunction

  initial begin
    int unsigned next_input;
    int unsigned last_checked;
    int checks;
    int errors;
    if (!$value$plusargs("vectors=%s", vector_dir)) begin
      $fatal(1, "FAIL tb_lrp_log2 needs +vectors=DIR");
    end
    read_vectors();
    enable       = 1'b0;
    value        = '0;
    next_input   = 1;
    last_checked = 0;
    checks       = 0;
    errors       = 0;
    while (last_checked < NumInputs) begin
      @(negedge clk);
      if (valid_q[Latency-1]) begin
        checks++;
        if (log_value !== expected_q[Latency-1]) begin
          errors++;
          $error("L(%0d): got %0d, expected %0d", input_q[Latency-1], log_value,
                 expected_q[Latency-1]);
        end
        if (input_q[Latency-1] != last_checked && input_q[Latency-1] != last_checked + 1) begin
          errors++;
          $error("inputs %0d to %0d were never checked", last_checked + 1, input_q[Latency-1] - 1);
        end
        last_checked = input_q[Latency-1];
      end
      // Past the last input the pipeline is flushed with the last input again.
      enable = next_input > NumInputs || next_random() % 8 != 0;
      if (enable && next_input <= NumInputs) begin
        value = CountWidth'(next_input);
        next_input++;
      end
    end
    if (errors != 0 || checks < NumInputs) begin
      $display("FAIL tb_lrp_log2 %0d errors in %0d checks", errors, checks);
      $fatal(1, "FAIL tb_lrp_log2");
    end
    $display("PASS tb_lrp_log2 %0d checks", checks);
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "FAIL tb_lrp_log2 watchdog after %0d cycles", WatchdogCycles);
  end

endmodule
