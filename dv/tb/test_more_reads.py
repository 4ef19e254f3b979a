"""ReadOnce, ReadNoSnp and ReadUnique, and reads from I/O requesters."""

import cocotb

from hnf_common import ST_I, ST_SC, ST_UC, ST_UD, expect, finish, read, start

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
