// Assertion macros

`ifndef AU_ASSERT_SVH
`define AU_ASSERT_SVH

`ifndef SYNTHESIS

// Clocked checks on clk_i and rst_ni
`define AU_ASSERT(name, prop) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

`define AU_ASSERT_CLK(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

`define AU_ASSUME(name, prop) \
  name: assume property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: assumption %s failed", `"name`");

`define AU_COVER(name, prop) \
  name: cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));

// Common property shapes
`define AU_ASSERT_KNOWN(name, sig) \
  `AU_ASSERT(name, !$isunknown(sig))

`define AU_ASSERT_STABLE_VALID(name, valid, ready, payload) \
  `AU_ASSERT(name, ((valid) && !(ready)) |=> ((valid) && $stable(payload)))

`define AU_ASSERT_ONEHOT0(name, sig) \
  `AU_ASSERT(name, $onehot0(sig))

// Elaboration-time parameter check
`define AU_ASSERT_INIT(name, expr) \
  initial begin : name \
    assert (expr) \
    else $fatal(1, "%m: parameter check %s failed", `"name`"); \
  end

// Combinational check for modules without a clock. It is deferred to the end
// of the time step so that glitches while the inputs settle do not fire it.
`define AU_ASSERT_COMB(name, expr) \
  always_comb begin : name \
    assert final (expr) \
    else $error("%m: assertion %s failed", `"name`"); \
  end

`else

`define AU_ASSERT(name, prop)
`define AU_ASSERT_CLK(name, prop, clk, rst_n)
`define AU_ASSUME(name, prop)
`define AU_COVER(name, prop)
`define AU_ASSERT_KNOWN(name, sig)
`define AU_ASSERT_STABLE_VALID(name, valid, ready, payload)
`define AU_ASSERT_ONEHOT0(name, sig)
`define AU_ASSERT_INIT(name, expr)
`define AU_ASSERT_COMB(name, expr)

`endif

`endif
