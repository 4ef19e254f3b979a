// Assertion macros
`ifndef SHN_ASSERT_SVH
`define SHN_ASSERT_SVH

// Synthesis and the proofs (which carry their own immediate assertions) build none of these
`ifdef SYNTHESIS
`define SHN_NO_SVA
`endif

`ifndef SHN_NO_SVA
`define SHN_ASSERT(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("assertion %s failed", `"name`");

`define SHN_ASSERT_NEVER(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) !(prop)) \
    else $error("assertion %s failed", `"name`");

`define SHN_ASSERT_KNOWN(name, sig, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
    else $error("assertion %s failed", `"name`");

`define SHN_ASSERT_INIT(name, prop) \
  initial begin : name \
    assert (prop) else $error("assertion %s failed", `"name`"); \
  end

// A valid held without ready keeps its payload stable
`define SHN_ASSERT_HANDSHAKE(name, valid, ready, payload, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) \
    (valid) && !(ready) |=> (valid) && $stable(payload)) \
    else $error("assertion %s failed", `"name`");

`define SHN_COVER(name, prop, clk, rst_n) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));
`else
`define SHN_ASSERT(name, prop, clk, rst_n)
`define SHN_ASSERT_NEVER(name, prop, clk, rst_n)
`define SHN_ASSERT_KNOWN(name, sig, clk, rst_n)
`define SHN_ASSERT_INIT(name, prop)
`define SHN_ASSERT_HANDSHAKE(name, valid, ready, payload, clk, rst_n)
`define SHN_COVER(name, prop, clk, rst_n)
`endif

`endif
