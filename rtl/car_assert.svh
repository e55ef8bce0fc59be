// Assertion macros shared by every module of the block.
`ifndef CAR_ASSERT_SVH
`define CAR_ASSERT_SVH

// Synthesis and the equivalence flow define SYNTHESIS; assertions then vanish.
`ifndef SYNTHESIS
`define CAR_ASSERT(name, prop) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

`define CAR_ASSERT_KNOWN(name, sig) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(sig)) \
    else $error("%m: %s is unknown", `"name`");

`define CAR_COVER(name, prop) \
  name: cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));

`define CAR_ASSERT_INIT(name, cond) \
  initial begin : name \
    if (!(cond)) $fatal(1, "%m: parameter check %s failed", `"name`"); \
  end
`else
`define CAR_ASSERT(name, prop)
`define CAR_ASSERT_KNOWN(name, sig)
`define CAR_COVER(name, prop)
`define CAR_ASSERT_INIT(name, cond)
`endif

`endif
