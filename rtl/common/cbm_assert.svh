`ifndef CBM_ASSERT_SVH
`define CBM_ASSERT_SVH

`ifdef SYNTHESIS
`define CBM_ASSERT(name, prop, clk, rst_n)
`define CBM_ASSERT_NEVER(name, cond, clk, rst_n)
`define CBM_ASSERT_KNOWN(name, sig, clk, rst_n)
`define CBM_COVER(name, prop, clk, rst_n)
`else
`define CBM_ASSERT(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("assertion %s failed", `"name`");
`define CBM_ASSERT_NEVER(name, cond, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) !(cond)) \
    else $error("assertion %s failed", `"name`");
`define CBM_ASSERT_KNOWN(name, sig, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
    else $error("assertion %s failed", `"name`");
`define CBM_COVER(name, prop, clk, rst_n) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));
`endif

`endif
