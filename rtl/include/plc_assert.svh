// Assertion macros

`ifndef PLC_ASSERT_SVH
`define PLC_ASSERT_SVH

// Every module clocks its checks on clk_i and disables them during reset.
`ifdef SYNTHESIS
`define PLC_ASSERT(name, prop)
`define PLC_ASSERT_KNOWN(name, sig)
`define PLC_ASSUME(name, prop)
`define PLC_COVER(name, prop)
`else
`define PLC_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("assertion %s failed in %m", `"name`");
`define PLC_ASSERT_KNOWN(name, sig) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(sig)) \
    else $error("assertion %s failed in %m", `"name`");
`define PLC_ASSUME(name, prop) \
  name : assume property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`define PLC_COVER(name, prop) \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`endif

`endif
