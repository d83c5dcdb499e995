`ifndef ATD_ASSERT_SVH
`define ATD_ASSERT_SVH

// concurrent checks, disabled in reset and for synthesis
`ifndef SYNTHESIS
`define ATD_ASSERT(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("assertion %m failed");
`define ATD_ASSUME(name, prop, clk, rst_n) \
  name: assume property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("assumption %m failed");
`define ATD_COVER(name, prop, clk, rst_n) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));
`define ATD_ASSERT_KNOWN(name, sig, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (!$isunknown(sig))) \
    else $error("assertion %m failed");
`else
`define ATD_ASSERT(name, prop, clk, rst_n)
`define ATD_ASSUME(name, prop, clk, rst_n)
`define ATD_COVER(name, prop, clk, rst_n)
`define ATD_ASSERT_KNOWN(name, sig, clk, rst_n)
`endif

`endif
