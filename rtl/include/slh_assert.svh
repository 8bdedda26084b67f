// Assertion macros shared by every module
`ifndef SLH_ASSERT_SVH
`define SLH_ASSERT_SVH

// Each module places its own checks with these macros. Synthesis and any build
// that defines SLH_NO_ASSERT see nothing, so the macros can sit beside the logic.
`ifndef SYNTHESIS
`ifndef SLH_NO_ASSERT
`define SLH_ASSERTS_ON
`endif
`endif

`ifdef SLH_ASSERTS_ON

`define SLH_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

`define SLH_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  `SLH_ASSERT(name, !$isunknown(sig), clk, rst_n)

`define SLH_ASSERT_INIT(name, expr) \
  initial begin : name \
    assert (expr) else $fatal(1, "%m: elaboration check %s failed", `"name`"); \
  end

`define SLH_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`else

`define SLH_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define SLH_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define SLH_ASSERT_INIT(name, expr)
`define SLH_COVER(name, prop, clk = clk_i, rst_n = rst_ni)

`endif

`endif
