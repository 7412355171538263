`ifndef RKB_ASSERT_SVH
`define RKB_ASSERT_SVH

// concurrent checks are left out of synthesis and formal builds, which read
// the same properties in their own form
`ifndef SYNTHESIS
`ifndef FORMAL

`define RKB_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("assertion %s failed", `"name`");

`define RKB_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assume property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("assumption %s failed", `"name`");

`define RKB_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`define RKB_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  `RKB_ASSERT(name, !$isunknown(sig), clk, rst_n)

`define RKB_ASSERT_INIT(name, cond) \
  initial begin : name \
    if (!(cond)) $fatal(1, "parameter check %s failed", `"name`"); \
  end

`endif
`endif

`ifndef RKB_ASSERT
`define RKB_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define RKB_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni)
`define RKB_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define RKB_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define RKB_ASSERT_INIT(name, cond)
`endif

`endif
