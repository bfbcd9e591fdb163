// Eye-safety limiter over a sliding window of recent fire times.
module lrp_safety
  import lrp_pkg::*;
#(
    parameter int unsigned WindowCycles = SafetyWindowCycles,
    parameter int unsigned RingDepth = SafetyRingDepth,
    parameter int unsigned TimeBits = TimeWidth,
    parameter int unsigned CapBits = SafetyCapWidth
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic [CapBits-1:0] cap_i,
    input  logic               fire_i,
    output logic               permit_o,
    output logic               permit_next_o  // permit_o of the next cycle
);
  `include "lrp_assert.svh"

  localparam int unsigned PointerWidth = $clog2(RingDepth);
  localparam int unsigned RecentWidth = $clog2(RingDepth + 1);
  localparam int unsigned SinceWidth = $clog2(WindowCycles + 1);

  typedef logic [TimeBits-1:0] time_t;
  typedef logic [PointerWidth-1:0] pointer_t;
  typedef logic [RecentWidth-1:0] count_t;
  typedef logic [SinceWidth-1:0] since_t;

  localparam time_t WindowLast = time_t'(WindowCycles - 1);
  localparam count_t RingFull = count_t'(RingDepth);
  localparam since_t SinceMax = since_t'(WindowCycles);

  // TIME BASE
  time_t    time_q;  // cycles since the reset release
  time_t    limit_q;  // time_q - (WindowCycles - 1), the latest fire time that is out of the window
  logic     released_q;
  logic     released_next;

  // RING STATE
  count_t   cap_q;
  count_t   cap_clamped;
  pointer_t write_pointer_q;
  pointer_t write_pointer_next;
  count_t   recent_q;  // fires since the last quiet window, saturating at the ring depth
  count_t   recent_base;
  count_t   recent_next;
  since_t   since_q;  // cycles since the last fire, saturating at the window
  pointer_t read_pointer;
  time_t    read_time;

  // PERMIT STAGE
  logic     bypass_q;
  time_t    bypass_time_q;
  logic     below_cap_q;
  logic     cap_zero_q;
  time_t    entry_time;
  time_t    entry_age;
  logic     entry_old;
  logic     permit_d;
  logic     permit_q;

  // TIME BASE
  assign released_next = released_q || (time_q == WindowLast);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_q     <= '0;
      limit_q    <= '0 - WindowLast;
      released_q <= 1'b0;
    end else begin
      time_q     <= time_q + 1'b1;
      limit_q    <= limit_q + 1'b1;
      released_q <= released_next;
    end
  end

  // RING UPDATE
  // A cap above the ring depth cannot be checked, so it is treated as the depth.
  assign cap_clamped = (cap_i > CapBits'(RingDepth)) ? RingFull : count_t'(cap_i);

  // Fires before a quiet window of WindowCycles are all out of any later window. Dropping them
  // from the recent count keeps every ring entry that is compared younger than
  // (RingDepth + 1) * WindowCycles, so the wrapping time stamps compare correctly.
  assign recent_base = (since_q == SinceMax) ? '0 : recent_q;
  assign recent_next = !fire_i ? recent_base : (recent_base == RingFull) ? RingFull :
      recent_base + 1'b1;
  assign write_pointer_next = write_pointer_q + pointer_t'(fire_i);
  assign read_pointer = write_pointer_next - pointer_t'(cap_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_q           <= '0;
      write_pointer_q <= '0;
      recent_q        <= '0;
      since_q         <= SinceMax;
    end else begin
      cap_q           <= cap_clamped;
      write_pointer_q <= write_pointer_next;
      recent_q        <= recent_next;
      if (fire_i) begin
        since_q <= since_t'(1);
      end else if (since_q != SinceMax) begin
        since_q <= since_q + 1'b1;
      end
    end
  end

  lrp_ram_1r1w #(
      .Depth(RingDepth),
      .Width(TimeBits)
  ) u_ring (
      .clk_i         (clk_i),
      .read_enable_i (1'b1),
      .read_addr_i   (read_pointer),
      .read_data_o   (read_time),
      .write_enable_i(fire_i),
      .write_addr_i  (write_pointer_q),
      .write_data_i  (time_q)
  );

  // PERMIT STAGE
  // The RAM returns the old word when the fire being written is the one to compare (cap of 1),
  // so that time stamp is forwarded.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bypass_q      <= 1'b0;
      bypass_time_q <= '0;
      below_cap_q   <= 1'b0;
      cap_zero_q    <= 1'b1;
      permit_q      <= 1'b0;
    end else begin
      bypass_q      <= fire_i && (cap_q == count_t'(1));
      bypass_time_q <= time_q;
      below_cap_q   <= recent_next < cap_q;
      cap_zero_q    <= cap_q == '0;
      permit_q      <= permit_d;
    end
  end

  // The permit registered here is for the next cycle. A fire in this cycle is not yet in the
  // ring view, so the next cycle is refused. Slots are at least two cycles apart.
  assign entry_time = bypass_q ? bypass_time_q : read_time;
  assign entry_age = limit_q - entry_time;
  assign entry_old = !entry_age[TimeBits-1];
  assign permit_d = released_next && !cap_zero_q && (below_cap_q || entry_old) && !fire_i;
  assign permit_o = permit_q;
  assign permit_next_o = permit_d;

  // ASSERTIONS
  `LRP_ASSERT_INIT(RingIsPowerOfTwo, (1 << PointerWidth) == RingDepth)
  `LRP_ASSERT_INIT(TimeCoversRing, (RingDepth + 2) * WindowCycles < (1 << (TimeBits - 1)))
  `LRP_ASSERT_INIT(WindowLongEnough, WindowCycles >= 4)
  `LRP_ASSERT(FireOnlyWhenPermitted, fire_i |-> permit_q, clk_i, rst_ni)
  `LRP_ASSERT(NoFireBeforeRelease, fire_i |-> released_q, clk_i, rst_ni)
  `LRP_ASSERT(RecentWithinRing, recent_q <= RingFull, clk_i, rst_ni)
  `LRP_ASSERT(CapWithinRing, cap_q <= RingFull, clk_i, rst_ni)
  `LRP_ASSERT(NoBackToBackFire, fire_i |=> !fire_i, clk_i, rst_ni)
  `LRP_ASSERT(PermitAnnounced, permit_o == $past(permit_next_o), clk_i, rst_ni)
  `LRP_ASSERT_KNOWN(PermitKnown, permit_o, clk_i, rst_ni)

endmodule
