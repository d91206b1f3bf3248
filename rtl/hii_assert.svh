// Assertion macros shared by every Hiiumaa-DSP module.

`ifndef HII_ASSERT_SVH
`define HII_ASSERT_SVH

`ifndef SYNTHESIS

// Concurrent property on a clock, off while reset is asserted. The
// disable iff term reads the asynchronous reset as logic, which Verilator
// reports as SYNCASYNCNET, so that warning is waived inside the macro only.
`define HII_ASSERT(name, prop, clk, rst_n) \
  /* verilator lint_off SYNCASYNCNET */ \
  name : assert property (@(posedge (clk)) disable iff (!(rst_n)) (prop)) \
    else $error("%m: assertion %s failed", `"name`"); \
  /* verilator lint_on SYNCASYNCNET */

// No x or z on a signal out of reset
`define HII_ASSERT_KNOWN(name, sig, clk, rst_n) \
  `HII_ASSERT(name, !$isunknown(sig), clk, rst_n)

// Constraint on the environment, checked in simulation and assumed in proofs
`define HII_ASSUME(name, prop, clk, rst_n) \
  /* verilator lint_off SYNCASYNCNET */ \
  name : assume property (@(posedge (clk)) disable iff (!(rst_n)) (prop)) \
    else $error("%m: assumption %s failed", `"name`"); \
  /* verilator lint_on SYNCASYNCNET */

`define HII_COVER(name, prop, clk, rst_n) \
  /* verilator lint_off SYNCASYNCNET */ \
  name : cover property (@(posedge (clk)) disable iff (!(rst_n)) (prop)); \
  /* verilator lint_on SYNCASYNCNET */

// Check on parameters at time zero
`define HII_ASSERT_INIT(name, prop) \
  initial begin : name \
    assert (prop) \
    else $fatal(1, "%m: assertion %s failed", `"name`"); \
  end

// Immediate check on combinational logic
`define HII_ASSERT_COMB(name, prop) \
  always_comb begin : name \
    assert (prop) \
    else $error("%m: assertion %s failed", `"name`"); \
  end

`else

`define HII_ASSERT(name, prop, clk, rst_n)
`define HII_ASSERT_KNOWN(name, sig, clk, rst_n)
`define HII_ASSUME(name, prop, clk, rst_n)
`define HII_COVER(name, prop, clk, rst_n)
`define HII_ASSERT_INIT(name, prop)
`define HII_ASSERT_COMB(name, prop)

`endif

`endif
