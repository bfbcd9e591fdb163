module tb_lrp_clock_reset
  import tb_lrp_top_pkg::*;
(
    output logic   clk_o,
    output logic   rst_no,
    output longint cycle_o,          // cycle sampled at the next rising edge
    output logic   armed_o,          // the first reset has started
    output logic   active_o,         // internal reset of the design released
    output logic   quiet_o,          // internal reset surely active in this cycle
    output int     epoch_o,          // resets requested by the script
    input  logic   reset_request_i,
    input  int     reset_cycles_i
);
  localparam int PowerOnCycles = 8;
  localparam int RandomStartCycles = 3;
  // Delays in the unit the simulator is given (1 ns, so 3.0 ns per cycle); with a coarser
  // default they round to whole units and the cycle stays two equal halves.
  localparam realtime HalfPeriod = 1.5;
  localparam realtime ResetSkew = 0.7;  // rst_ni moves well away from both clock edges

  logic   [1:0] sync_q;
  logic         active_prev_q;
  longint       max_cycles;
  longint       low_cycle;
  int           log_fd;

  // CLOCK AND CYCLE COUNT
  initial begin
    clk_o = 1'b0;
    forever #HalfPeriod clk_o = ~clk_o;
  end

  initial cycle_o = 0;
  always @(posedge clk_o) cycle_o <= cycle_o + 1;

  // INTERNAL RESET MODEL
  // Two synchronizer stages, so the first cycle after release is cycle_high + 2.
  always @(posedge clk_o or negedge rst_no) begin
    if (!rst_no) sync_q <= 2'b00;
    else sync_q <= {sync_q[0], 1'b1};
  end

  initial active_prev_q = 1'b0;
  always @(posedge clk_o) active_prev_q <= active_o;

  assign active_o = sync_q[1];
  assign quiet_o  = armed_o && !active_o && !active_prev_q;

  // RESET SEQUENCE
  task automatic pulse_reset(int cycles);
    @(posedge clk_o);
    #ResetSkew;
    rst_no    = 1'b0;
    armed_o   = 1'b1;
    low_cycle = cycle_o;
    repeat (cycles) @(posedge clk_o);
    #ResetSkew;
    rst_no = 1'b1;
    $fdisplay(log_fd, "%0d %0d", low_cycle, cycle_o);
  endtask

  initial begin
    sync_q  = 2'b00;
    epoch_o = 0;
    log_fd  = open_log("resets.txt");
    if (plusarg_int("x_init", 0) != 0) begin
      rst_no  = 1'b1;
      armed_o = 1'b0;
      repeat (RandomStartCycles - 1) @(posedge clk_o);
      pulse_reset(PowerOnCycles);
    end else begin
      rst_no    = 1'b0;
      armed_o   = 1'b1;
      low_cycle = 0;
      repeat (PowerOnCycles) @(posedge clk_o);
      #ResetSkew;
      rst_no = 1'b1;
      $fdisplay(log_fd, "%0d %0d", low_cycle, cycle_o);
    end

    forever begin
      @(posedge reset_request_i);
      epoch_o = epoch_o + 1;
      pulse_reset(reset_cycles_i);
    end
  end

  // WATCHDOG
  initial begin
    max_cycles = longint'(plusarg_int("max_cycles", 4_000_000));
    forever begin
      @(posedge clk_o);
      if (cycle_o >= max_cycles) begin
        score::fail($sformatf("watchdog expired after %0d cycles", max_cycles));
        $fatal(1, "watchdog");
      end
    end
  end

  final $fclose(log_fd);

endmodule
