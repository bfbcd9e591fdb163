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
  localparam int unsigned HalfDepth = RingDepth / 2;
  localparam int unsigned BankPointerWidth = PointerWidth - 1;
  localparam int unsigned RecentWidth = $clog2(RingDepth + 1);
  localparam int unsigned SinceWidth = $clog2(WindowCycles + 1);

  typedef logic [TimeBits-1:0] time_t;
  typedef logic [PointerWidth-1:0] pointer_t;
  typedef logic [BankPointerWidth-1:0] bank_pointer_t;
  typedef logic [RecentWidth-1:0] count_t;
  typedef logic [SinceWidth-1:0] since_t;

  localparam time_t WindowLast = time_t'(WindowCycles - 1);
  localparam count_t RingFull = count_t'(RingDepth);
  localparam since_t SinceMax = since_t'(WindowCycles);

  // TIME BASE
  time_t    time_q;  // cycles since the reset release
  time_t    limit_q;  // time_q + 1 - (WindowCycles - 1), the limit of the next cycle
  logic     released_q;
  logic     released_next;

  // RING STATE
  count_t   cap_q;
  count_t   cap_clamped;
  logic     cap_one;
  pointer_t write_pointer_q;
  pointer_t write_pointer_next;
  count_t   recent_q;  // fires since the last quiet window, saturating at the ring depth
  count_t   recent_base;
  count_t   recent_next;
  since_t   since_q;  // cycles since the last fire, saturating at the window
  logic     fire_q;

  // RING READ
  pointer_t quiet_pointer;  // entry to compare two cycles on if the next cycle does not fire
  pointer_t fire_pointer;  // the same if the next cycle fires
  logic     quiet_odd_q;
  time_t    even_time;
  time_t    odd_time;
  time_t    even_age;
  time_t    odd_age;
  logic     even_old;
  logic     odd_old;

  // PERMIT STAGE
  logic     quiet_old_q;
  logic     fire_old_q;
  logic     below_cap_q;
  logic     cap_zero_q;
  logic     entry_old;
  logic     permit_d;
  logic     permit_q;

  // TIME BASE
  assign released_next = released_q || (time_q == WindowLast);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_q     <= '0;
      limit_q    <= time_t'(1) - WindowLast;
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

  // RING READ
  // The ring is split into even and odd entries, so one read fetches the entry to compare and its
  // successor. The read is issued a cycle before the fire that picks one of them is known, and
  // the age compare of both is registered.
  assign quiet_pointer = write_pointer_next - pointer_t'(cap_clamped);
  assign fire_pointer  = quiet_pointer + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_odd_q <= 1'b0;
      fire_q      <= 1'b0;
    end else begin
      quiet_odd_q <= quiet_pointer[0];
      fire_q      <= fire_i;
    end
  end

  lrp_ram_1r1w #(
      .Depth(HalfDepth),
      .Width(TimeBits)
  ) u_even (
      .clk_i         (clk_i),
      .read_enable_i (1'b1),
      .read_addr_i   (bank_pointer_t'(fire_pointer >> 1)),
      .read_data_o   (even_time),
      .write_enable_i(fire_i && !write_pointer_q[0]),
      .write_addr_i  (bank_pointer_t'(write_pointer_q >> 1)),
      .write_data_i  (time_q)
  );

  lrp_ram_1r1w #(
      .Depth(HalfDepth),
      .Width(TimeBits)
  ) u_odd (
      .clk_i         (clk_i),
      .read_enable_i (1'b1),
      .read_addr_i   (bank_pointer_t'(quiet_pointer >> 1)),
      .read_data_o   (odd_time),
      .write_enable_i(fire_i && write_pointer_q[0]),
      .write_addr_i  (bank_pointer_t'(write_pointer_q >> 1)),
      .write_data_i  (time_q)
  );

  // AGE COMPARE
  // With a cap of 1 the entry can be a fire of the last two cycles, which the read could not see
  // yet. Such an entry is inside the window, so it is taken as young.
  assign cap_one  = cap_q == count_t'(1);
  assign even_age = limit_q - even_time;
  assign odd_age  = limit_q - odd_time;
  assign even_old = !even_age[TimeBits-1];
  assign odd_old  = !odd_age[TimeBits-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_old_q <= 1'b0;
      fire_old_q  <= 1'b0;
    end else begin
      quiet_old_q <= (quiet_odd_q ? odd_old : even_old) && !(fire_q && cap_one);
      fire_old_q  <= (quiet_odd_q ? even_old : odd_old) && !cap_one;
    end
  end

  // PERMIT STAGE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      below_cap_q <= 1'b0;
      cap_zero_q  <= 1'b1;
      permit_q    <= 1'b0;
    end else begin
      below_cap_q <= recent_next < cap_q;
      cap_zero_q  <= cap_q == '0;
      permit_q    <= permit_d;
    end
  end

  // The permit registered here is for the next cycle. A fire in this cycle is not yet in the
  // ring view, so the next cycle is refused. Slots are at least two cycles apart.
  assign entry_old = fire_q ? fire_old_q : quiet_old_q;
  assign permit_d = released_next && !cap_zero_q && (below_cap_q || entry_old) && !fire_i;
  assign permit_o = permit_q;
  assign permit_next_o = permit_d;

  // ASSERTIONS
  `LRP_ASSERT_INIT(RingIsPowerOfTwo, (1 << PointerWidth) == RingDepth)
  `LRP_ASSERT_INIT(TimeCoversRing, (RingDepth + 2) * WindowCycles < (1 << (TimeBits - 1)))
  `LRP_ASSERT_INIT(WindowLongEnough, WindowCycles >= 4)
  `LRP_ASSERT_INIT(RingLargeEnough, RingDepth >= 4)
  `LRP_ASSERT(FireOnlyWhenPermitted, fire_i |-> permit_q, clk_i, rst_ni)
  `LRP_ASSERT(NoFireBeforeRelease, fire_i |-> released_q, clk_i, rst_ni)
  `LRP_ASSERT(RecentWithinRing, recent_q <= RingFull, clk_i, rst_ni)
  `LRP_ASSERT(CapWithinRing, cap_q <= RingFull, clk_i, rst_ni)
  `LRP_ASSERT(NoBackToBackFire, fire_i |=> !fire_i, clk_i, rst_ni)
  `LRP_ASSERT(PermitAnnounced, permit_o == $past(permit_next_o), clk_i, rst_ni)
  `LRP_ASSERT_KNOWN(PermitKnown, permit_o, clk_i, rst_ni)

endmodule
