"""ReadOnce, ReadNoSnp and ReadUnique, and reads from I/O requesters."""

import cocotb

from hnf_atomics import watch_monitors
from hnf_common import ST_I, ST_SC, ST_UC, ST_UD, expect, finish, read, start
from hnf_flits import resp_state
from hnf_model import ERR_EXOK

LINE = 0x0000_0777_1000


@cocotb.test()
async def io_read_shared_is_served_as_read_once(dut):
    env = await start(dut, dmt=True, dct=True)
    txn = await read(env, 33, "ReadShared", LINE, excl=1)
    expect(txn.resp == 0 and all(b["resp_err"] == 0 for b in txn.beats.values()),
           "an I/O ReadShared gets state I and ignores excl")
    expect(env.model.sf.entry(LINE >> 6) is None, "I/O requesters never set presence bits")
    await finish(env)


@cocotb.test()
async def read_once_snoops_a_unique_owner(dut):
    env = await start(dut, dmt=True, dct=True)
    await read(env, 1, "ReadShared", LINE)
    env.requesters[1].store(LINE >> 6, 0x1234 << 64)
    txn = await read(env, 34, "ReadOnce", LINE)
    expect(txn.data == 0x1234 << 64 and txn.data_origin == "node", "ReadOnce takes the owner's data")
    expect(env.requesters[1].state(LINE >> 6) == ST_UD, "SnpOnce leaves the owner's state")
    txn = await read(env, 35, "ReadNoSnp", LINE)
    expect(txn.data_origin.startswith("memory"), "ReadNoSnp does not snoop")
    await finish(env)


@cocotb.test()
async def read_unique_from_sharers_and_owner(dut):
    env = await start(dut, dmt=True, dct=True)
    for cluster in (2, 3, 4):
        await read(env, cluster, "ReadClean", LINE)
    txn = await read(env, 5, "ReadUnique", LINE)
    expect(env.requesters[5].state(LINE >> 6) == ST_UC, "UC after invalidating the sharers")
    expect(all(env.requesters[c].state(LINE >> 6) == ST_I for c in (2, 3, 4)), "sharers invalidated")
    env.requesters[5].store(LINE >> 6, 0xBEEF)
    txn = await read(env, 6, "ReadUnique", LINE)
    expect(txn.data_origin == "cluster 5" and env.requesters[6].state(LINE >> 6) == ST_UD,
           "a dirty owner forwards UD")
    await finish(env)


async def io_reads_of_owner(env, dirty):
    """Cluster 5 takes each line by ReadUnique (and writes it if dirty), then I/O requester 34 reads
    it with a coherent read, which is served as ReadOnce: state I, the owner keeps its line."""
    owner = env.requesters[5]
    for index, opcode in enumerate(("ReadUnique", "ReadShared", "ReadClean")):
        addr = LINE + (index + 1) * 0x40_0000
        await read(env, 5, "ReadUnique", addr)
        held = ST_UC
        if dirty:
            owner.store(addr >> 6, 0x5EED_0000 + index)
            held = ST_UD
        expect(owner.state(addr >> 6) == held, f"setup: cluster 5 does not hold {addr:#x}")
        txn = await read(env, 34, opcode, addr)
        expect(txn.data_origin == "node", f"I/O {opcode}: data from {txn.data_origin}, not the node")
        state, _ = resp_state(txn.resp)
        expect(state == ST_I, f"I/O {opcode} of a line held {held}: CompData state {state}, not I")
        expect(owner.state(addr >> 6) == held, f"I/O {opcode}: SnpOnce changed the owner's state")
        if dirty:
            expect(txn.data == 0x5EED_0000 + index, f"I/O {opcode}: not the owner's dirty data")
    await finish(env)


@cocotb.test()
async def io_read_unique_of_clean_owner(dut):
    env = await start(dut, dmt=True, dct=True)
    await io_reads_of_owner(env, dirty=False)


@cocotb.test()
async def io_read_unique_of_dirty_owner(dut):
    env = await start(dut, dmt=True, dct=True)
    await io_reads_of_owner(env, dirty=True)


@cocotb.test()
async def io_read_unique_keeps_monitors(dut):
    env = await start(dut)
    watch_monitors(env.model)
    await read(env, 6, "ReadClean", LINE, excl=1)
    await read(env, 7, "ReadClean", LINE)
    await read(env, 34, "ReadUnique", LINE)
    txn = env.requesters[6].request("CleanUnique", LINE, excl=1)
    await env.wait_done([txn], limit=5_000)
    state, _ = resp_state(txn.comp["resp"])
    expect((state, txn.comp["resp_err"]) == (ST_UC, ERR_EXOK),
           "an I/O ReadUnique is served as ReadOnce and must leave cluster 6's monitor")
    await finish(env)
