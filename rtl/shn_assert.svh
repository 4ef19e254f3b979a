// Assertion macros
`ifndef SHN_ASSERT_SVH
`define SHN_ASSERT_SVH

// Synthesis and the proofs (which carry their own immediate assertions) build none of these
`ifdef SYNTHESIS
`define SHN_NO_SVA
`endif

`ifndef SHN_NO_SVA
// Each check stays off until its reset has been low at least once. A simulator that starts from
// random values may see the reset high before the testbench drives it, and the state is garbage
// then. The flag is a simulation-only variable, so it may start from its declared value.
`define SHN_ASSERT_ARM(name, clk, rst_n) \
  bit name``_armed = 1'b0; \
  always @(posedge clk or negedge rst_n) begin \
    if (!(rst_n)) begin \
      name``_armed <= 1'b1; \
    end \
  end

`define SHN_ASSERT(name, prop, clk, rst_n) \
  `SHN_ASSERT_ARM(name, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n) || !name``_armed) (prop)) \
    else $error("assertion %s failed", `"name`");

`define SHN_ASSERT_NEVER(name, prop, clk, rst_n) \
  `SHN_ASSERT_ARM(name, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n) || !name``_armed) !(prop)) \
    else $error("assertion %s failed", `"name`");

`define SHN_ASSERT_KNOWN(name, sig, clk, rst_n) \
  `SHN_ASSERT_ARM(name, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n) || !name``_armed) !$isunknown(sig)) \
    else $error("assertion %s failed", `"name`");

`define SHN_ASSERT_INIT(name, prop) \
  initial begin : name \
    assert (prop) else $error("assertion %s failed", `"name`"); \
  end

// A valid held without ready keeps its payload stable
`define SHN_ASSERT_HANDSHAKE(name, valid, ready, payload, clk, rst_n) \
  `SHN_ASSERT_ARM(name, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n) || !name``_armed) \
    (valid) && !(ready) |=> (valid) && $stable(payload)) \
    else $error("assertion %s failed", `"name`");

`define SHN_COVER(name, prop, clk, rst_n) \
  `SHN_ASSERT_ARM(name, clk, rst_n) \
  name: cover property (@(posedge clk) disable iff (!(rst_n) || !name``_armed) (prop));
`else
`define SHN_ASSERT(name, prop, clk, rst_n)
`define SHN_ASSERT_NEVER(name, prop, clk, rst_n)
`define SHN_ASSERT_KNOWN(name, sig, clk, rst_n)
`define SHN_ASSERT_INIT(name, prop)
`define SHN_ASSERT_HANDSHAKE(name, valid, ready, payload, clk, rst_n)
`define SHN_COVER(name, prop, clk, rst_n)
`endif

`endif
