// Assertion macros shared by every module.
`ifndef NPA_ASSERT_SVH
`define NPA_ASSERT_SVH

`ifndef SYNTHESIS
`define NPA_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

`define NPA_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
    else $error("%m: %s is unknown", `"sig`");

`define NPA_ASSERT_INIT(name, cond) \
  initial begin : name \
    if (!(cond)) $fatal(1, "%m: parameter check %s failed", `"name`"); \
  end

`define NPA_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));
`else
`define NPA_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define NPA_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define NPA_ASSERT_INIT(name, cond)
`define NPA_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`endif

`endif
