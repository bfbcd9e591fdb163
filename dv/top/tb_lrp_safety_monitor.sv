module tb_lrp_safety_monitor
  import lrp_pkg::*;
  import tb_lrp_top_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input longint                    cycle_i,
    input logic                      active_i,
    input logic                      laser_trig_i,
    input logic                      psel_i,
    input logic                      penable_i,
    input logic                      pwrite_i,
    input logic   [ApbAddrWidth-1:0] paddr_i,
    input logic   [ApbDataWidth-1:0] pwdata_i,
    input logic   [             3:0] pstrb_i,
    input logic                      pready_i,
    input logic                      pslverr_i
);

  localparam logic [ApbAddrWidth-1:0] SafetyCapAddr = 12'h020;
  localparam int unsigned CapReset = SafetyRingDepth;
  // Taken from the specification rather than lrp_pkg, so that a short window in the design fails
  localparam longint Window = 333_500;  // 1 ms at the fastest clock of 333.5 MHz

  longint                      fire_times    [$];
  longint                      release_cycle;
  logic   [SafetyCapWidth-1:0] cap;
  logic                        locked;
  logic                        active_prev;
  bit                          write_ok;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fire_times.delete();
      cap         = SafetyCapWidth'(CapReset);
      locked      = 1'b0;
      active_prev = 1'b0;
    end else begin
      if (active_i && !active_prev) release_cycle = cycle_i;
      active_prev = active_i;

      // TRIGGERS AGAINST THE CAP IN FORCE AT THE START OF THE CYCLE
      if (active_i && laser_trig_i) begin
        score::check(
            cycle_i >= release_cycle + Window, $sformatf(
            "trigger at %0d within one safety window of the release at %0d", cycle_i, release_cycle
            ));
        while (fire_times.size() > 0 && fire_times[0] <= cycle_i - Window) begin
          void'(fire_times.pop_front());
        end
        score::check(fire_times.size() < cap, $sformatf(
                     "trigger at %0d with %0d triggers in the window before it, cap %0d",
                     cycle_i,
                     fire_times.size(),
                     cap
                     ));
        fire_times.push_back(cycle_i);
      end

      // CAP WRITES
      // Only lowering writes with full strobes land, and LOCK freezes the cap until reset.
      if (active_i && psel_i && penable_i && pready_i && pwrite_i &&
          paddr_i[ApbAddrWidth-1:2] == SafetyCapAddr[ApbAddrWidth-1:2]) begin
        write_ok = !locked && pstrb_i == 4'hF && pwdata_i[SafetyCapWidth-1:0] <= cap;
        score::check(pslverr_i == !write_ok, $sformatf(
                     "SAFETY_CAP write %08h at %0d: pslverr %0d, expected %0d",
                     pwdata_i,
                     cycle_i,
                     pslverr_i,
                     !write_ok
                     ));
        if (write_ok) begin
          cap    = pwdata_i[SafetyCapWidth-1:0];
          locked = pwdata_i[31];
        end
      end
    end
  end

  initial begin
    cap           = SafetyCapWidth'(CapReset);
    locked        = 1'b0;
    active_prev   = 1'b0;
    release_cycle = 0;
  end

endmodule
