`ifndef NHN_ASSERT_SVH
`define NHN_ASSERT_SVH

// Concurrent checks are compiled for simulation and left out of synthesis and of the
// Yosys elaboration check, which reads only the synthesizable subset.
`ifndef SYNTHESIS

`define NHN_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: %s", `"name`");

`define NHN_ASSERT_NEVER(name, cond, clk = clk_i, rst_n = rst_ni) \
  `NHN_ASSERT(name, !(cond), clk, rst_n)

`define NHN_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  `NHN_ASSERT(name, !$isunknown(sig), clk, rst_n)

`define NHN_ASSERT_ONEHOT0(name, sig, clk = clk_i, rst_n = rst_ni) \
  `NHN_ASSERT(name, $onehot0(sig), clk, rst_n)

`define NHN_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`else

`define NHN_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define NHN_ASSERT_NEVER(name, cond, clk = clk_i, rst_n = rst_ni)
`define NHN_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define NHN_ASSERT_ONEHOT0(name, sig, clk = clk_i, rst_n = rst_ni)
`define NHN_COVER(name, prop, clk = clk_i, rst_n = rst_ni)

`endif

// Invariants are also read by the proofs. Yosys defines SYNTHESIS, so under FORMAL they are
// written as plain clocked assertions, the only form it takes.
`ifdef FORMAL
`define NHN_INVARIANTS
`elsif SYNTHESIS
`else
`define NHN_INVARIANTS
`endif

`ifdef FORMAL

`define NHN_INVARIANT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop));

`else

`define NHN_INVARIANT(name, prop, clk = clk_i, rst_n = rst_ni) \
  `NHN_ASSERT(name, prop, clk, rst_n)

`endif

// Elaboration-time parameter checks hold in every tool.
`define NHN_STATIC_ASSERT(name, cond, msg) \
  if (!(cond)) begin : name \
    $error(msg); \
  end

`endif
