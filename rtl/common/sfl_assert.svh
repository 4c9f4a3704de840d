// Assertion macros
`ifndef SFL_ASSERT_SVH
`define SFL_ASSERT_SVH

// Parameter checks run at elaboration, so lint, simulation and synthesis all see them
`define SFL_ASSERT_INIT(name, cond) \
  if (!(cond)) begin : name \
    $error("parameter check failed: %s", `"cond`"); \
  end

`ifndef SYNTHESIS

`define SFL_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("assertion %m failed");

`define SFL_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assume property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("assumption %m failed");

`define SFL_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`define SFL_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
    else $error("assertion %m failed: unknown value");

`define SFL_ASSERT_ONEHOT0(name, sig, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) $onehot0(sig)) \
    else $error("assertion %m failed: more than one bit set");

`else

`define SFL_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define SFL_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni)
`define SFL_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define SFL_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define SFL_ASSERT_ONEHOT0(name, sig, clk = clk_i, rst_n = rst_ni)

`endif

`endif
