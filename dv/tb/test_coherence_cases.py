"""Short request sequences reduced from random runs."""

import cocotb

from hnf_common import ST_I, ST_UC, ST_UD, expect, finish, own_line, put_in_slc, start, step

ADDR = 0x0000_020D_A440
LINE = ADDR >> 6
OWNER = 11
READER = 9


def granted(txn):
    return txn.resp & 3


async def read_unique_of_dirty_owner(env):
    """The reader's ReadUnique snoops a UD owner, which passes its dirty data."""
    txn = await step(env, READER, "ReadUnique", ADDR)
    expect(granted(txn) == ST_UD, f"{txn} granted state {granted(txn)} from a dirty owner's data, expected UD")
    expect(env.requesters[OWNER].state(LINE) == ST_I, "the owner still holds the line")
    return txn


async def later_reader_sees_the_data(env, txn):
    """The reader writes the line back if UD or drops it silently if UC, and another cluster reads it."""
    reader = env.requesters[READER]
    data = reader.lines[LINE][1]
    if granted(txn) == ST_UD:
        await step(env, READER, "WriteBackFull", ADDR)
    else:
        reader.drop_clean(LINE)
    check = await step(env, 20, "ReadShared", ADDR)
    expect(check.data == data, f"{check} read {check.data:#x}, the reader last held {data:#x}")


@cocotb.test()
async def read_unique_of_dirty_owner_no_dct(dut):
    """ReadShared (UC), a store, then ReadUnique from another cluster without direct cache transfer."""
    env = await start(dut, dmt=False, dct=False)
    await own_line(env, OWNER, ADDR, dirty=True)
    txn = await read_unique_of_dirty_owner(env)
    await later_reader_sees_the_data(env, txn)
    await finish(env)


@cocotb.test()
async def read_unique_of_make_unique_owner_no_dct(dut):
    """MakeUnique leaves the owner in UD; then ReadUnique from another cluster without direct cache transfer."""
    env = await start(dut, dmt=False, dct=False)
    made = await step(env, OWNER, "MakeUnique", ADDR, data=env.rng.getrandbits(512))
    expect(env.requesters[OWNER].state(LINE) == ST_UD, f"{made} did not leave the owner in UD")
    txn = await read_unique_of_dirty_owner(env)
    await later_reader_sees_the_data(env, txn)
    await finish(env)


@cocotb.test()
async def read_unique_of_dirty_owner_after_discarded_slc_line(dut):
    """As the random mix had it: a dirty SLC line, a MakeUnique that discards it, then ReadUnique."""
    env = await start(dut, dmt=False, dct=False)
    await put_in_slc(env, ADDR, dirty=True)
    await step(env, OWNER, "MakeUnique", ADDR, data=env.rng.getrandbits(512))
    txn = await read_unique_of_dirty_owner(env)
    await later_reader_sees_the_data(env, txn)
    await finish(env)


@cocotb.test()
async def read_unique_of_dirty_owner_with_dct(dut):
    """The same owner with direct cache transfer, where the owner forwards UD itself."""
    env = await start(dut, dmt=False, dct=True)
    await own_line(env, OWNER, ADDR, dirty=True)
    txn = await read_unique_of_dirty_owner(env)
    await later_reader_sees_the_data(env, txn)
    await finish(env)


@cocotb.test()
async def read_unique_of_clean_owner_no_dct(dut):
    """A UC owner answers with clean data, so the grant is UC."""
    env = await start(dut, dmt=False, dct=False)
    await own_line(env, OWNER, ADDR, dirty=False)
    txn = await step(env, READER, "ReadUnique", ADDR)
    expect(granted(txn) == ST_UC, f"{txn} granted state {granted(txn)} from clean snoop data, expected UC")
    await later_reader_sees_the_data(env, txn)
    await finish(env)


@cocotb.test()
async def read_unique_of_dirty_slc_line(dut):
    """No cluster holds the line and the SLC holds it dirty: UD from the SLC."""
    env = await start(dut, dmt=False, dct=False)
    await put_in_slc(env, ADDR, dirty=True)
    txn = await step(env, READER, "ReadUnique", ADDR)
    expect(granted(txn) == ST_UD, f"{txn} granted state {granted(txn)} from a dirty SLC line, expected UD")
    await later_reader_sees_the_data(env, txn)
    await finish(env)


@cocotb.test()
async def read_unique_of_sharers_and_dirty_slc_line(dut):
    """Sharers without data and a dirty SLC line: UD from the SLC once every sharer has answered."""
    env = await start(dut, dmt=False, dct=False)
    await put_in_slc(env, ADDR, dirty=True)
    for cluster in (4, 5):
        await step(env, cluster, "ReadShared", ADDR)
    txn = await step(env, READER, "ReadUnique", ADDR)
    expect(granted(txn) == ST_UD, f"{txn} granted state {granted(txn)} from a dirty SLC line, expected UD")
    expect(all(env.requesters[c].state(LINE) == ST_I for c in (4, 5)), "a sharer still holds the line")
    await later_reader_sees_the_data(env, txn)
    await finish(env)
