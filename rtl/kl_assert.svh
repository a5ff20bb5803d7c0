// Konya-LBIST assertion macros

`ifndef KL_ASSERT_SVH
`define KL_ASSERT_SVH

// Leave concurrent assertions out of synthesis and out of readers that
// cannot parse them; KL_NO_ASSERT turns them off on purpose.
`ifdef SYNTHESIS
`define KL_ASSERT_OFF
`endif
`ifdef YOSYS
`define KL_ASSERT_OFF
`endif
`ifdef KL_NO_ASSERT
`define KL_ASSERT_OFF
`endif

`ifdef KL_ASSERT_OFF
`define KL_ASSERT(name, prop, clk, rst_n)
`define KL_COVER(name, prop, clk, rst_n)
`else
`define KL_ASSERT(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("assertion %m failed");
`define KL_COVER(name, prop, clk, rst_n) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));
`endif

`endif
