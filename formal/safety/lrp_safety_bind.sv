// Window check bound into every limiter instance of a simulation.
bind lrp_safety lrp_safety_check #(
    .WindowCycles(WindowCycles),
    .RingDepth   (RingDepth),
    .CapBits     (CapBits)
) u_window_check (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .cap_i (cap_i),
    .fire_i(fire_i)
);
