`ifndef ATD_ASSERT_SVH
`define ATD_ASSERT_SVH

// concurrent checks, disabled in reset and for synthesis
// a randomly initialised clock can show an edge at time zero, before reset is driven,
// so checks start after it
`ifndef SYNTHESIS
`define ATD_ASSERT(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n) || $time == 0) (prop)) \
    else $error("assertion %m failed");
`define ATD_ASSUME(name, prop, clk, rst_n) \
  name: assume property (@(posedge clk) disable iff (!(rst_n) || $time == 0) (prop)) \
    else $error("assumption %m failed");
`define ATD_COVER(name, prop, clk, rst_n) \
  name: cover property (@(posedge clk) disable iff (!(rst_n) || $time == 0) (prop));
`define ATD_ASSERT_KNOWN(name, sig, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n) || $time == 0) (!$isunknown(sig))) \
    else $error("assertion %m failed");
`else
`define ATD_ASSERT(name, prop, clk, rst_n)
`define ATD_ASSUME(name, prop, clk, rst_n)
`define ATD_COVER(name, prop, clk, rst_n)
`define ATD_ASSERT_KNOWN(name, sig, clk, rst_n)
`endif

`endif
