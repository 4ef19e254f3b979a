"""Cases that the reduced-size mix ran into, replayed alone."""

import cocotb

from hnf_atomics import operand_enables
from hnf_common import expect, finish, put_in_slc, start, step
from hnf_model import ERR_NDERR, ERR_OK, ERRK_UNMAPPED
from test_random_mix import REGIONS, UNMAPPED_BASE, error_counts

IO = 32


async def dirty_unmapped_victim(env, slc_set):
    """Fill the set with dirty lines, way 0 taking a line of an unmapped address."""
    geo = env.model.geo
    unmapped_tag = (UNMAPPED_BASE >> 6) >> geo.slc_set_w
    hole = geo.slc_line(slc_set, unmapped_tag + 5) << 6
    expect(hole >= UNMAPPED_BASE, f"{hole:#x} is not an unmapped address")
    await put_in_slc(env, hole, dirty=True, keeper=30)
    for index in range(1, 16):
        await put_in_slc(env, geo.slc_line(slc_set, 0x5A00 + index) << 6, dirty=True, keeper=16 + index % 14)
    env.scoreboard.apply_pending()
    expect(env.model.slc.lookup(hole >> 6) == (slc_set, 0), "the unmapped line is not in way 0 of the model")
    return hole


async def check_victim_dropped(env, hole, addr):
    await env.drain()
    expect(env.model.slc.lookup(hole >> 6)[1] is None, f"the fill of {addr:#x} did not evict the unmapped line {hole:#x}")
    await finish(env)
    counts = await error_counts(env)
    unmapped_model = env.model.records.get(ERRK_UNMAPPED, {}).get("count", 0)
    expect(unmapped_model > 0, "the model made no unmapped-address record for the victim")
    expect(counts[ERRK_UNMAPPED] == unmapped_model, f"ERR_COUNT of unmapped addresses is {counts[ERRK_UNMAPPED]}, "
           f"the model reported {unmapped_model}")


def beat_errors(txn):
    return [flit["resp_err"] for _, flit in sorted(txn.beats.items())]


async def atomic_evicting(dut, opcode, size, slc_set, tag):
    env = await start(dut, regions=REGIONS)
    hole = await dirty_unmapped_victim(env, slc_set)

    # The atomic misses, reads its old line from memory and evicts way 0 at its completing pass
    addr = env.model.geo.slc_line(slc_set, tag) << 6
    enables = operand_enables(opcode, size, addr)
    data = env.rng.getrandbits(512)
    txn = env.requesters[IO].request(opcode, addr, data=data, be=enables, size=size, atomic_op=0)
    await env.wait_done([txn], limit=5_000)
    if opcode == "AtomicStore":
        expect(txn.comp is not None and txn.comp["resp_err"] == ERR_OK,
               f"AtomicStore of mapped {addr:#x} got Comp {txn.comp} after evicting the dirty unmapped line {hole:#x}")
    else:
        expect(beat_errors(txn) == [ERR_OK, ERR_OK], f"{opcode} of mapped {addr:#x} got resp_err {beat_errors(txn)} "
               f"after evicting the dirty unmapped line {hole:#x}")
    await check_victim_dropped(env, hole, addr)


@cocotb.test()
async def atomic_evicts_dirty_unmapped_line(dut):
    """An atomic that misses fills its new line into a full SLC set whose victim is a dirty line of an
    unmapped address. The victim's write-back is dropped with a record, and the atomic itself, whose
    memory read was mapped, still gets the old line with resp_err OK."""
    await atomic_evicting(dut, "AtomicLoad", 3, 0x21, 0x6B00)


@cocotb.test()
async def atomic_compare_evicts_dirty_unmapped_line(dut):
    """As above for a 16-byte compare-and-swap."""
    await atomic_evicting(dut, "AtomicCompare", 5, 0x22, 0x6B01)


@cocotb.test()
async def atomic_store_evicts_dirty_unmapped_line(dut):
    """As above for AtomicStore, whose Comp must carry OK."""
    await atomic_evicting(dut, "AtomicStore", 2, 0x23, 0x6B02)


@cocotb.test()
async def instruction_read_evicts_dirty_unmapped_line(dut):
    """An allocating instruction read fills a clean line over the dirty unmapped victim and gets its
    memory data with OK."""
    env = await start(dut, regions=REGIONS, instr_alloc=True)
    slc_set = 0x24
    hole = await dirty_unmapped_victim(env, slc_set)
    addr = env.model.geo.slc_line(slc_set, 0x6B03) << 6
    txn = env.requesters[17].read("ReadShared", addr, instr=1)
    await env.wait_done([txn], limit=5_000)
    expect(beat_errors(txn) == [ERR_OK, ERR_OK], f"ReadShared of mapped {addr:#x} got resp_err {beat_errors(txn)} "
           f"after evicting the dirty unmapped line {hole:#x}")
    await check_victim_dropped(env, hole, addr)


@cocotb.test()
async def write_back_evicts_dirty_unmapped_line(dut):
    """A WriteBackFull of a mapped line takes the dirty unmapped victim's way. Its own line must then
    read back from the SLC as written."""
    env = await start(dut, regions=REGIONS)
    slc_set = 0x25
    hole = await dirty_unmapped_victim(env, slc_set)
    addr = env.model.geo.slc_line(slc_set, 0x6B04) << 6
    await put_in_slc(env, addr, dirty=True, keeper=18)
    txn = await step(env, 19, "ReadOnce", addr)
    expect(beat_errors(txn) == [ERR_OK, ERR_OK], f"ReadOnce of {addr:#x} after its write-back got resp_err "
           f"{beat_errors(txn)}")
    await check_victim_dropped(env, hole, addr)


@cocotb.test()
async def declined_stash_evicts_dirty_unmapped_line(dut):
    """A declined WriteUniqueFullStash leaves its line dirty in the SLC over the dirty unmapped victim.
    Its Comp waits for that placement and must carry OK."""
    env = await start(dut, regions=REGIONS)
    slc_set = 0x26
    hole = await dirty_unmapped_victim(env, slc_set)
    addr = env.model.geo.slc_line(slc_set, 0x6B05) << 6
    target = env.requesters[20]
    target.stash_accept = 0.0
    txn = env.requesters[IO].request("WriteUniqueFullStash", addr, data=env.rng.getrandbits(512),
                                     stash_nid=target.nid)
    await env.wait_done([txn], limit=5_000)
    expect(txn.comp is not None and txn.comp["resp_err"] == ERR_OK,
           f"declined stash of mapped {addr:#x} got Comp {txn.comp} after evicting the dirty unmapped line {hole:#x}")
    await check_victim_dropped(env, hole, addr)


@cocotb.test()
async def partial_stash_to_unmapped_line(dut):
    """A WriteUniquePtlStash to an unmapped line that nothing holds must read its old line from memory.
    The line is not offered, the read makes the only record, and R gets Comp with the model's NDERR."""
    env = await start(dut, regions=REGIONS)
    addr = (UNMAPPED_BASE >> 6 | 0x3C5BC) << 6
    target = env.requesters[21]
    enables = 0x00FF_0000_0000_F00F
    txn = env.requesters[IO].request("WriteUniquePtlStash", addr, data=env.rng.getrandbits(512), be=enables,
                                     stash_nid=target.nid)
    await env.wait_done([txn], limit=5_000)
    await env.drain()

    plan = txn.plan
    expect(plan is not None and getattr(plan, "stash_withheld", False), "the model offered the stash")
    expect(plan.resp_err == ERR_NDERR, f"the model gives resp_err {plan.resp_err}, not NDERR")
    expect(txn.comp is not None and txn.comp["resp_err"] == plan.resp_err,
           f"WriteUniquePtlStash of unmapped {addr:#x} got Comp {txn.comp}, the model gives {plan.resp_err}")
    expect(target.state(addr >> 6) == 0, "the target holds the line of a stash that was not offered")

    # A read of the line afterwards still goes to memory and makes a second record
    again = await step(env, 5, "ReadShared", addr)
    expect(beat_errors(again) == [ERR_NDERR, ERR_NDERR], f"ReadShared after the stash got {beat_errors(again)}")
    await finish(env)
    counts = await error_counts(env)
    unmapped_model = env.model.records.get(ERRK_UNMAPPED, {}).get("count", 0)
    expect(unmapped_model == 2, f"the model made {unmapped_model} unmapped-address records, not two")
    expect(counts[ERRK_UNMAPPED] == unmapped_model, f"ERR_COUNT of unmapped addresses is {counts[ERRK_UNMAPPED]}, "
           f"the model reported {unmapped_model}")
