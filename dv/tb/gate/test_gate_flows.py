"""A miss by direct memory transfer, a write-back and a read hit on the synthesized netlist."""

import shn_pkg

# The netlist is the reduced build, so the model takes its array sizes. This must happen
# before the testbench modules load the package.
_load = shn_pkg.load
shn_pkg.load = lambda small=True: _load(small)

import cocotb  # noqa: E402

import hnf_common  # noqa: E402
from hnf_common import ST_UC, ST_UD, expect, finish, start, step  # noqa: E402

LINE = 0x0000_1234_5000
DATA = 0x0BAD_CAFE << 200

# The netlist has no RAM instances under the RTL's names, so the scoreboard checks the
# responses and the arrays are not compared
hnf_common.ARRAY_PATHS = None


@cocotb.test()
async def miss_write_back_hit(dut):
    env = await start(dut, dmt=True, dct=True)

    txn = await step(env, 1, "ReadShared", LINE)
    expect(txn.data_origin.startswith("memory"), f"the miss took its data from {txn.data_origin}")
    expect(env.requesters[1].state(LINE >> 6) == ST_UC, "a lone reader gets UC")

    env.requesters[1].store(LINE >> 6, DATA)
    expect(env.requesters[1].state(LINE >> 6) == ST_UD, "the store leaves the line UD")
    await step(env, 1, "WriteBackFull", LINE)
    slc_set, way = env.model.slc.lookup(LINE >> 6)
    expect(way is not None and env.model.slc.row(slc_set)[way].dirty, "the write-back left no dirty line in the SLC")

    txn = await step(env, 2, "ReadShared", LINE)
    expect(txn.data_origin == "node", f"the hit took its data from {txn.data_origin}")
    expect(txn.data == DATA, "the hit returned other data than the write-back")
    await finish(env)
