// Testbench of lrp_log2 over every input from 1 to 65,535 against model.py.
module tb_lrp_log2;
  import lrp_pkg::*;
  import tb_lrp_pkg::*;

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
    handle = open_vector(vector_dir, "log2.txt", "tb_lrp_log2");
    count  = 0;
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
  xorshift source = new(64'h9E37_79B9_7F4A_7C15);

  initial begin
    int unsigned next_input;
    int unsigned last_checked;
    start_checks("tb_lrp_log2");
    if (!$value$plusargs("vectors=%s", vector_dir)) begin
      $fatal(1, "FAIL tb_lrp_log2 needs +vectors=DIR");
    end
    read_vectors();
    enable       = 1'b0;
    value        = '0;
    next_input   = 1;
    last_checked = 0;
    while (last_checked < NumInputs) begin
      @(negedge clk);
      if (valid_q[Latency-1]) begin
        check(log_value === expected_q[Latency-1], $sformatf(
              "L(%0d): got %0d, expected %0d", input_q[Latency-1], log_value, expected_q[Latency-1]
              ));
        if (input_q[Latency-1] != last_checked && input_q[Latency-1] != last_checked + 1) begin
          report_error(
              $sformatf(
              "inputs %0d to %0d were never checked", last_checked + 1, input_q[Latency-1] - 1));
        end
        last_checked = input_q[Latency-1];
      end
      // Past the last input the pipeline is flushed with the last input again.
      enable = next_input > NumInputs || source.word() % 8 != 0;
      if (enable && next_input <= NumInputs) begin
        value = CountWidth'(next_input);
        next_input++;
      end
    end
    finish_checks(NumInputs);
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "FAIL tb_lrp_log2 watchdog after %0d cycles", WatchdogCycles);
  end

endmodule
