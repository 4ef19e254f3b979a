"""Cases that the reduced-size mix ran into, replayed alone."""

import cocotb

from hnf_atomics import operand_enables
from hnf_common import expect, finish, put_in_slc, start
from hnf_model import ERR_OK, ERRK_UNMAPPED
from test_random_mix import REGIONS, UNMAPPED_BASE, error_counts

IO = 32


@cocotb.test()
async def atomic_evicts_dirty_unmapped_line(dut):
    """An atomic that misses fills its new line into a full SLC set whose victim is a dirty line of an
    unmapped address. The victim's write-back is dropped with a record, and the atomic itself, whose
    memory read was mapped, still gets the old line with resp_err OK."""
    env = await start(dut, regions=REGIONS)
    geo = env.model.geo
    slc_set = 0x21

    # Way 0 takes the unmapped line, ways 1 to 15 mapped ones, all dirty
    unmapped_tag = (UNMAPPED_BASE >> 6) >> geo.slc_set_w
    hole = geo.slc_line(slc_set, unmapped_tag + 5) << 6
    expect(hole >= UNMAPPED_BASE, f"{hole:#x} is not an unmapped address")
    await put_in_slc(env, hole, dirty=True, keeper=30)
    for index in range(1, 16):
        await put_in_slc(env, geo.slc_line(slc_set, 0x5A00 + index) << 6, dirty=True, keeper=16 + index % 14)
    env.scoreboard.apply_pending()
    expect(env.model.slc.lookup(hole >> 6) == (slc_set, 0), "the unmapped line is not in way 0 of the model")

    # The atomic misses, reads its old line from memory and evicts way 0 at its completing pass
    addr = geo.slc_line(slc_set, 0x6B00) << 6
    size = 3
    enables = operand_enables("AtomicLoad", size, addr)
    data = env.rng.getrandbits(64)
    txn = env.requesters[IO].request("AtomicLoad", addr, data=data, be=enables, size=size, atomic_op=0)
    await env.wait_done([txn], limit=5_000)
    errors = [flit["resp_err"] for _, flit in sorted(txn.beats.items())]
    expect(errors == [ERR_OK, ERR_OK], f"AtomicLoad of mapped {addr:#x} got resp_err {errors} after evicting the "
           f"dirty unmapped line {hole:#x}")

    await finish(env)
    counts = await error_counts(env)
    unmapped_model = env.model.records.get(ERRK_UNMAPPED, {}).get("count", 0)
    expect(counts[ERRK_UNMAPPED] == unmapped_model, f"ERR_COUNT of unmapped addresses is {counts[ERRK_UNMAPPED]}, "
           f"the model reported {unmapped_model}")
