// Testbench of lrp_log2 over the inputs of model.py, in the order of its file.
module tb_lrp_log2;
  import lrp_pkg::*;
  import tb_lrp_pkg::*;

  localparam int unsigned WatchdogCycles = 600_000;
  localparam int unsigned Latency = 3;
  localparam int unsigned MinInputs = CountMax;

  logic clk = 1'b0;

  always #1.5 clk = ~clk;

  // DUT
  logic                     enable;
  logic [LogInputWidth-1:0] value;
  logic [     LogWidth-1:0] log_value;

  lrp_log2 u_dut (
      .clk_i   (clk),
      .enable_i(enable),
      .value_i (value),
      .log_o   (log_value)
  );

  // VECTORS
  logic [LogInputWidth-1:0] inputs[$];
  logic [LogWidth-1:0] expected[$];
  string vector_dir;

  task automatic read_vectors();
    int handle;
    int fields;
    longint unsigned x;
    longint unsigned log_read;
    handle = open_vector(vector_dir, "log2.txt", "tb_lrp_log2");
    while (!$feof(
        handle
    )) begin
      fields = $fscanf(handle, "%d %d", x, log_read);
      if (fields == 2 && x >= 1 && x < (64'd1 << LogInputWidth) && log_read < (64'd1 << LogWidth))
      begin
        inputs.push_back(LogInputWidth'(x));
        expected.push_back(LogWidth'(log_read));
      end else if (fields > 0) begin
        $fatal(1, "FAIL tb_lrp_log2 log2.txt line %0d", inputs.size() + 1);
      end
    end
    $fclose(handle);
    if (inputs.size() < MinInputs) begin
      $fatal(1, "FAIL tb_lrp_log2 log2.txt has %0d inputs, fewer than %0d", inputs.size(),
             MinInputs);
    end
  endtask

  // REFERENCE PIPELINE
  // The expected value and line of each stage advance only on enable, like the DUT.
  int unsigned line;  // index of the driven input
  logic [LogWidth-1:0] expected_q[Latency];
  int unsigned line_q[Latency];
  logic [Latency-1:0] valid_q = '0;

  always @(posedge clk) begin
    if (enable) begin
      expected_q[0] <= expected[line];
      line_q[0]     <= line;
      valid_q[0]    <= 1'b1;
      for (int stage = 1; stage < Latency; stage++) begin
        expected_q[stage] <= expected_q[stage-1];
        line_q[stage]     <= line_q[stage-1];
        valid_q[stage]    <= valid_q[stage-1];
      end
    end
  end

  // DRIVER AND CHECKER
  // Inputs change at falling edges. The enable drops at random, so held stages are checked too.
  xorshift source = new(64'h9E37_79B9_7F4A_7C15);

  initial begin
    int unsigned num_inputs;
    int unsigned next_line;
    int unsigned checked;
    start_checks("tb_lrp_log2");
    if (!$value$plusargs("vectors=%s", vector_dir)) begin
      $fatal(1, "FAIL tb_lrp_log2 needs +vectors=DIR");
    end
    read_vectors();
    num_inputs = inputs.size();
    enable     = 1'b0;
    value      = '0;
    line       = 0;
    next_line  = 0;
    checked    = 0;
    while (checked < num_inputs) begin
      @(negedge clk);
      if (valid_q[Latency-1]) begin
        check(log_value === expected_q[Latency-1], $sformatf(
              "L(%0d): got %0d, expected %0d",
              inputs[line_q[Latency-1]],
              log_value,
              expected_q[Latency-1]
              ));
        if (line_q[Latency-1] != checked && line_q[Latency-1] + 1 != checked) begin
          report_error($sformatf(
                       "lines %0d to %0d were never checked", checked + 1, line_q[Latency-1]));
        end
        checked = line_q[Latency-1] + 1;
      end
      // Past the last input the pipeline is flushed with the last input again.
      enable = next_line >= num_inputs || source.word() % 8 != 0;
      if (enable && next_line < num_inputs) begin
        value = inputs[next_line];
        line  = next_line;
        next_line++;
      end
    end
    finish_checks(num_inputs);
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "FAIL tb_lrp_log2 watchdog after %0d cycles", WatchdogCycles);
  end

endmodule
