"""CleanUnique, MakeUnique and Evict at the top level, one test per row of their table."""

import cocotb

from hnf_common import (ST_I, ST_SC, ST_UC, ST_UD, expect, finish, own_line, put_in_slc, select_events, start,
                        step)

ADDR = 0x0000_1357_9BC0
LINE = ADDR >> 6
R = 3
OTHERS = (5, 6)


async def sharers(env, clusters, slc=None):
    """The clusters hold the line in SC; with slc, the SLC holds it clean or dirty as well."""
    if slc is not None:
        await put_in_slc(env, ADDR, dirty=slc == "dirty")
        for cluster in clusters:
            await step(env, cluster, "ReadShared", ADDR)
    else:
        for cluster in clusters:
            await step(env, cluster, "ReadClean", ADDR)
    for cluster in clusters:
        state = env.requesters[cluster].state(LINE)
        expect(state == ST_SC, f"cluster {cluster} holds state {state} after the setup, not SC")


async def dirty_owner_and_slc(env, owner):
    """The SLC holds the line dirty and the owner holds it in UD (after WriteCleanFull and a store)."""
    await own_line(env, owner, ADDR, dirty=True)
    await step(env, owner, "WriteCleanFull", ADDR)
    env.requesters[owner].store(LINE, env.rng.getrandbits(512))


async def check_row(env, txn, grant, resp_err=0):
    expect(txn.comp is not None, f"{txn} got no Comp")
    state = txn.comp["resp"] & 3
    expect(state == grant and txn.comp["resp_err"] == resp_err,
           f"{txn}: Comp {state} resp_err {txn.comp['resp_err']}, the row grants {grant} with {resp_err}")


async def reader_follows(env):
    """Another cluster reads the line; the scoreboard checks that it gets the newest data."""
    await step(env, 20, "ReadShared", ADDR)
    await finish(env)


# CleanUnique
@cocotb.test()
async def clean_unique_not_present(dut):
    env = await start(dut)
    await select_events(env)
    await sharers(env, OTHERS)
    txn = await step(env, R, "CleanUnique", ADDR, events=True)
    await check_row(env, txn, ST_I)
    await reader_follows(env)


@cocotb.test()
async def clean_unique_exclusive_without_monitor(dut):
    env = await start(dut)
    await select_events(env)
    await sharers(env, OTHERS + (R,))
    txn = await step(env, R, "CleanUnique", ADDR, events=True, excl=1)
    await check_row(env, txn, ST_SC)
    expect(env.requesters[R].state(LINE) == ST_SC, "a failed exclusive CleanUnique must leave R in SC")
    await reader_follows(env)


@cocotb.test()
async def clean_unique_exclusive_with_monitor(dut):
    env = await start(dut)
    await select_events(env)
    await sharers(env, OTHERS)
    await step(env, R, "ReadShared", ADDR, excl=1)
    txn = await step(env, R, "CleanUnique", ADDR, events=True, excl=1)
    await check_row(env, txn, ST_UC, resp_err=1)
    env.requesters[R].store(LINE, env.rng.getrandbits(512))
    await reader_follows(env)


async def clean_unique_granted(dut, slc):
    env = await start(dut)
    await select_events(env)
    await sharers(env, OTHERS + (R,), slc)
    txn = await step(env, R, "CleanUnique", ADDR, events=True)
    await check_row(env, txn, ST_UC)
    expect(sorted(txn.plan.snoop_targets) == list(OTHERS), f"the model snooped {txn.plan.snoop_targets}")
    env.requesters[R].store(LINE, env.rng.getrandbits(512))
    await reader_follows(env)


@cocotb.test()
async def clean_unique_shared_slc_miss(dut):
    await clean_unique_granted(dut, None)


@cocotb.test()
async def clean_unique_shared_slc_clean(dut):
    await clean_unique_granted(dut, "clean")


@cocotb.test()
async def clean_unique_shared_slc_dirty(dut):
    await clean_unique_granted(dut, "dirty")


@cocotb.test()
async def clean_unique_alone(dut):
    env = await start(dut)
    await select_events(env)
    await sharers(env, (R,))
    txn = await step(env, R, "CleanUnique", ADDR, events=True)
    await check_row(env, txn, ST_UC)
    expect(not txn.plan.snoop_targets, "no other cluster holds the line, so nothing is snooped")
    env.requesters[R].store(LINE, env.rng.getrandbits(512))
    await reader_follows(env)


# MakeUnique
@cocotb.test()
async def make_unique_no_entry(dut):
    env = await start(dut)
    await select_events(env)
    txn = await step(env, R, "MakeUnique", ADDR, events=True, data=env.rng.getrandbits(512))
    await check_row(env, txn, ST_UC)
    expect(txn.plan.sf_new is not None, "the model allocated no SF entry")
    await reader_follows(env)


@cocotb.test()
async def make_unique_sharers_slc_clean(dut):
    env = await start(dut)
    await select_events(env)
    await sharers(env, OTHERS, "clean")
    txn = await step(env, R, "MakeUnique", ADDR, events=True, data=env.rng.getrandbits(512))
    await check_row(env, txn, ST_UC)
    await reader_follows(env)


@cocotb.test()
async def make_unique_requester_shares_slc_dirty(dut):
    env = await start(dut)
    await select_events(env)
    await sharers(env, OTHERS + (R,), "dirty")
    txn = await step(env, R, "MakeUnique", ADDR, events=True, data=env.rng.getrandbits(512))
    await check_row(env, txn, ST_UC)
    await reader_follows(env)


@cocotb.test()
async def make_unique_dirty_owner_slc_dirty(dut):
    """The owner's dirty data and the dirty SLC line are both thrown away, with no memory write."""
    env = await start(dut)
    await select_events(env)
    await dirty_owner_and_slc(env, OTHERS[0])
    txn = await step(env, R, "MakeUnique", ADDR, events=True, data=env.rng.getrandbits(512))
    await check_row(env, txn, ST_UC)
    expect(not txn.plan.mem_writes, "the model wrote memory for MakeUnique")
    await reader_follows(env)


# Evict
@cocotb.test()
async def evict_present_unique(dut):
    env = await start(dut)
    await select_events(env)
    await own_line(env, R, ADDR, dirty=False)
    await step(env, R, "Evict", ADDR, events=True)
    expect(env.model.sf.entry(LINE) is None, "the model kept an SF entry with no cluster in it")
    await reader_follows(env)


@cocotb.test()
async def evict_present_shared(dut):
    env = await start(dut)
    await select_events(env)
    await sharers(env, OTHERS + (R,))
    await step(env, R, "Evict", ADDR, events=True)
    await reader_follows(env)


@cocotb.test()
async def evict_not_present(dut):
    env = await start(dut)
    await select_events(env)
    await own_line(env, OTHERS[0], ADDR, dirty=True)
    await step(env, R, "Evict", ADDR, events=True)
    expect(env.requesters[OTHERS[0]].state(LINE) == ST_UD, "the owner lost its line to another's Evict")
    await reader_follows(env)
