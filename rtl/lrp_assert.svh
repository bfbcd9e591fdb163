// Assertion macros shared by every module.
`ifndef LRP_ASSERT_SVH
`define LRP_ASSERT_SVH

// Concurrent checks are left out of synthesis and of the formal front end, which takes its own
// immediate forms.
`ifndef SYNTHESIS
`define LRP_ASSERT(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("[%m] assertion %s failed", `"name`");

`define LRP_ASSUME(name, prop, clk, rst_n) \
  name: assume property (@(posedge clk) disable iff (!rst_n) (prop));

`define LRP_COVER(name, prop, clk, rst_n) \
  name: cover property (@(posedge clk) disable iff (!rst_n) (prop));

`define LRP_ASSERT_KNOWN(name, sig, clk, rst_n) \
  `LRP_ASSERT(name, !$isunknown(sig), clk, rst_n)

`define LRP_ASSERT_INIT(name, cond) \
  initial begin : name \
    if (!(cond)) $fatal(1, "[%m] parameter check %s failed", `"name`"); \
  end
`else
`define LRP_ASSERT(name, prop, clk, rst_n)
`define LRP_ASSUME(name, prop, clk, rst_n)
`define LRP_COVER(name, prop, clk, rst_n)
`define LRP_ASSERT_KNOWN(name, sig, clk, rst_n)
`define LRP_ASSERT_INIT(name, cond)
`endif

`endif
