// Property check of the proof harnesses in simulation, kept when the RTL's
// own assertions are compiled out
`ifndef FV_ASSERT_SVH
`define FV_ASSERT_SVH

`define FV_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("assertion %s failed", `"name`");

`endif
