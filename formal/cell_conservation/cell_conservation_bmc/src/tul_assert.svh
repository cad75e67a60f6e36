// Assertion macros shared by every unit.
`ifndef TUL_ASSERT_SVH
`define TUL_ASSERT_SVH

// Concurrent assertions run in Verilator and are compiled out for Icarus and synthesis.
`ifdef TUL_SVA
`define TUL_ASSERT(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: %s failed", `"name`");
`define TUL_ASSERT_NEVER(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) !(prop)) \
    else $error("%m: %s failed", `"name`");
`define TUL_COVER(name, prop, clk, rst_n) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));
`else
`define TUL_ASSERT(name, prop, clk, rst_n)
`define TUL_ASSERT_NEVER(name, prop, clk, rst_n)
`define TUL_COVER(name, prop, clk, rst_n)
`endif

// Immediate form for the formal flow, placed inside an always block.
`ifdef FORMAL
`define TUL_PROVE(cond) assert (cond);
`define TUL_ASSUME(cond) assume (cond);
`else
`define TUL_PROVE(cond)
`define TUL_ASSUME(cond)
`endif

`endif
