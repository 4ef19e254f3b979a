"""Stashing writes from I/O requesters to a named cluster."""

import cocotb

from hnf_accept import slc_set_lines
from hnf_common import ST_I, ST_SC, ST_UD, expect, finish, start

IO = 32
STASHES = ("WriteUniqueFullStash", "WriteUniquePtlStash")


async def get(env, requester, opcode, addr, **fields):
    """One read, waited for; the arrays are compared once, at the end of the test."""
    txn = env.requesters[requester].read(opcode, addr, **fields)
    await env.wait_done([txn], limit=5_000)
    return txn


def line_addr(index):
    return (0x74_0000 + index * 0x145) << 6


def partial_enables(env):
    be = 0
    while not be:
        be = env.rng.getrandbits(64) & env.rng.getrandbits(64)
    return be


async def stash(env, opcode, addr, target, requester=IO, data=None, be=None):
    if data is None:
        data = env.rng.getrandbits(512)
    if be is None:
        be = (1 << 64) - 1 if opcode == "WriteUniqueFullStash" else partial_enables(env)
    txn = env.requesters[requester].request(opcode, addr, data=data, be=be, stash_nid=target)
    await env.wait_done([txn], limit=5_000)
    await env.drain()
    return txn


def offered(txn):
    plan = txn.plan
    expect(plan is not None and getattr(plan, "stash_answered", False), f"{txn}: no SnpStash was answered")
    return plan.stash_accepted


async def holders(env, addr, how, index):
    """Put the line in the state named by how before the stash."""
    if how == "memory":
        return
    agent = env.requesters[index % 6]
    await get(env, agent.nid, "ReadShared", addr)
    if how in ("dirty", "slc"):
        agent.store(addr >> 6, env.rng.getrandbits(512))
    if how == "slc":
        await env.wait_done([agent.request("WriteBackFull", addr)], limit=3_000)
    if how == "shared":
        await get(env, env.requesters[6 + index % 6].nid, "ReadShared", addr)


@cocotb.test()
async def accepted(dut):
    """The target takes the line as UD; the SLC keeps no copy."""
    env = await start(dut)
    index = 0
    for opcode in STASHES:
        for how in ("memory", "slc", "dirty", "shared", "target"):
            addr = line_addr(index)
            target = env.requesters[20 + index % 8]
            if how == "target":
                await get(env, target.nid, "ReadShared", addr)
                target.drop_clean(addr >> 6)
            else:
                await holders(env, addr, how, index)
            txn = await stash(env, opcode, addr, target.nid)
            expect(offered(txn), f"{opcode} on a {how} line was declined by an idle target")
            expect(target.state(addr >> 6) == ST_UD, f"target holds {target.state(addr >> 6)}, expected UD")
            expect(target.lines[addr >> 6][1] == txn.plan.stash_line, "target data differs from the model's line")
            index += 1
    await finish(env)


@cocotb.test()
async def declined(dut):
    """A declining target leaves the new line dirty in the SLC, and nothing is lost."""
    env = await start(dut)
    index = 0
    for opcode in STASHES:
        for how in ("memory", "slc", "dirty", "shared"):
            addr = line_addr(100 + index)
            target = env.requesters[20 + index % 8]
            target.stash_accept = 0.0
            await holders(env, addr, how, index)
            txn = await stash(env, opcode, addr, target.nid)
            expect(not offered(txn), "the stash was accepted")
            expect(target.state(addr >> 6) == ST_I, "a declining target holds the line")
            again = await get(env, 30, "ReadShared", addr)
            expect(again.data_origin == "node" and again.data == txn.plan.stash_line,
                   "the declined line is not served from the SLC")
            target.stash_accept = 1.0
            index += 1
    await finish(env)


@cocotb.test()
async def declined_with_buffers_and_queue_full(dut):
    """Declines while reads hold every line buffer and slow memory keeps the write-back queue full,
    into an SLC set full of dirty lines, so each kept line evicts a dirty victim."""
    env = await start(dut, watchdog=400_000)
    slc_set = 0x2D4
    for index, addr in enumerate(slc_set_lines(env, slc_set, 16, tag_base=0x500)):
        agent = env.requesters[index]
        await get(env, agent.nid, "ReadShared", addr)
        agent.store(addr >> 6, env.rng.getrandbits(512))
        await env.wait_done([agent.request("WriteBackFull", addr)], limit=3_000)
    await env.drain()

    copy_back_lines = slc_set_lines(env, slc_set, 16, tag_base=0x600)
    read_lines = slc_set_lines(env, slc_set, 32, tag_base=0x700)
    stash_lines = slc_set_lines(env, slc_set, 8, tag_base=0x800)
    for index, addr in enumerate(copy_back_lines):
        agent = env.requesters[index]
        await get(env, agent.nid, "ReadShared", addr)
        agent.store(addr >> 6, env.rng.getrandbits(512))
    for index, addr in enumerate(read_lines):
        agent = env.requesters[index]
        await get(env, agent.nid, "ReadShared", addr)
        agent.store(addr >> 6, env.rng.getrandbits(512))
    await env.drain()

    for node in env.memory:
        node.write_latency = 400
    for agent in env.requesters.values():
        agent.stash_accept = 0.0
    burst = [env.requesters[index].request("WriteBackFull", addr) for index, addr in enumerate(copy_back_lines)]
    burst += [env.requesters[(index + 16) % 32].read("ReadShared", addr) for index, addr in enumerate(read_lines)]
    for index, addr in enumerate(stash_lines):
        opcode = STASHES[index % 2]
        be = (1 << 64) - 1 if index % 2 == 0 else partial_enables(env)
        burst.append(env.requesters[IO + index % 4].request(opcode, addr, data=env.rng.getrandbits(512), be=be,
                                                             stash_nid=index))
    await env.wait_done(burst, limit=40_000)
    for txn in burst[-len(stash_lines):]:
        expect(not offered(txn), f"{txn} was accepted by a declining target")
    for node in env.memory:
        node.write_latency = None
    for index, addr in enumerate(stash_lines):
        await get(env, 31, "ReadClean", addr)
    await finish(env, limit=80_000)


@cocotb.test()
async def racing_target_request(dut):
    """The target sends its own request for the line around the stash: it declines while that request
    is outstanding, and the two are served in their order at the node."""
    env = await start(dut)
    index = 0
    outcomes = set()
    for opcode in STASHES:
        for own in ("ReadShared", "ReadUnique", "CleanUnique", "Evict"):
            for offset in range(-3, 4):
                addr = line_addr(200 + index)
                index += 1
                target = env.requesters[24 + index % 6]
                if own in ("CleanUnique", "Evict"):
                    await get(env, target.nid, "ReadClean", addr)
                    await get(env, 1, "ReadClean", addr)
                started = []
                for cycle in range(-4, 5):
                    if cycle == 0:
                        be = (1 << 64) - 1 if opcode == "WriteUniqueFullStash" else partial_enables(env)
                        started.append(env.requesters[IO + 1].request(opcode, addr, data=env.rng.getrandbits(512),
                                                                      be=be, stash_nid=target.nid))
                    if cycle == offset:
                        if own.startswith("Read"):
                            started.append(target.read(own, addr))
                        elif target.state(addr >> 6) == ST_SC:
                            started.append(target.request(own, addr))
                    await env.wait_cycles(1)
                await env.wait_done(started, limit=10_000)
                stash_txn = started[0] if started[0].opcode in STASHES else started[1]
                outcomes.add(offered(stash_txn))
                await env.drain()
    expect(outcomes == {True, False}, f"the races gave only {outcomes} as stash answers")
    await finish(env)


@cocotb.test()
async def plain_write_unique_without_valid_target(dut):
    """A stash_nid of 32 or more makes a plain WriteUnique."""
    env = await start(dut)
    for index, opcode in enumerate(STASHES):
        addr = line_addr(300 + index)
        await holders(env, addr, "shared", index)
        txn = await stash(env, opcode, addr, 40 + index)
        expect(txn.plan.stash_target is None, "the model offered a stash to a node that is no cluster")
        expect(all(env.requesters[nid].state(addr >> 6) == ST_I for nid in range(32)),
               "a cluster still holds the line after the write")
    await finish(env)
