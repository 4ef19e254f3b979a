"""Directed cases from the protocol models' counterexamples (dv/tests/cases/murphi_*.yaml)."""

from pathlib import Path

import cocotb

from hnf_common import expect, finish, read, start

CASES = Path(__file__).resolve().parents[1] / "tests" / "cases"
TRANSLATED = {"murphi_pipe_victim_younger_stream", "murphi_pipe_wbq_lost_wakeup",
              "murphi_stash_decline_clean_unique", "murphi_pipe_victim_replay_livelock"}


def case_text(name):
    path = CASES / f"{name}.yaml"
    expect(path.is_file(), f"{path.name} is missing")
    return path.read_text()


def set5_line(env, k):
    """Line k of SLC set 5, as the cases define it, as a byte address."""
    line = (k << 11) | (5 ^ k)
    expect(env.model.geo.slc_set(line) == 5, f"line {line:#x} is not in SLC set 5")
    return line << 6


@cocotb.test()
async def every_case_is_translated(dut):
    names = {path.stem for path in CASES.glob("murphi_*.yaml")}
    expect(names, "no Murphi cases found")
    missing = sorted(names - TRANSLATED)
    expect(not missing, f"Murphi cases without a test: {missing}")


async def fill_set5(env, dirty):
    """Lines k = 0..15 of SLC set 5 placed in ways 0..15 by copy-backs, line 0 the RRIP victim."""
    for k in range(16):
        cluster = env.requesters[k]
        addr = set5_line(env, k)
        await read(env, k, "ReadShared", addr)
        if dirty:
            cluster.store(addr >> 6, (0xD0 + k) << 64)
        txn = cluster.request("WriteBackFull" if dirty else "WriteEvictFull", addr)
        await env.wait_done([txn], limit=2_000)


async def locked_set5(env):
    """Set 5 full of clean lines, H the RRIP victim, ways 1..15 locked by hits with CompAck held."""
    await fill_set5(env, dirty=False)
    h_addr = set5_line(env, 0)
    m_addr = set5_line(env, 16)
    await read(env, 0, "ReadShared", m_addr)
    holders = []
    for k in range(1, 16):
        agent = env.requesters[16 + k]
        agent.hold_acks = True
        holders.append(agent.read("ReadShared", set5_line(env, k)))
    while not all(t.beats and len(t.beats) == 2 for t in holders):
        await env.wait_cycles(1)
        expect(env.cycle < 50_000, "the locking hits did not all get their data")
    return h_addr, m_addr, holders


def release_holders(env):
    for k in range(1, 16):
        env.requesters[16 + k].hold_acks = False
        env.requesters[16 + k].release_acks()


@cocotb.test()
async def murphi_pipe_victim_replay_livelock(dut):
    case_text("murphi_pipe_victim_replay_livelock")
    env = await start(dut, dmt=True, dct=True)
    h_addr, m_addr, holders = await locked_set5(env)
    evict = env.requesters[0].request("WriteEvictFull", m_addr)
    await env.wait_cycles(1)
    env.requesters[1].drop_clean(h_addr >> 6)
    read_h = env.requesters[1].read("ReadShared", h_addr)
    await env.wait_done([evict, read_h], limit=500)
    expect(all(t.held_ack is not None for t in holders), "a held CompAck went out early")
    release_holders(env)
    await env.wait_done(holders, limit=5_000)
    await finish(env)


@cocotb.test()
async def murphi_pipe_victim_younger_stream(dut):
    case_text("murphi_pipe_victim_younger_stream")
    env = await start(dut, dmt=True, dct=True)
    h_addr, m_addr, holders = await locked_set5(env)

    evict = env.requesters[0].request("WriteEvictFull", m_addr)
    stream = []
    for index in range(20):
        agent = env.requesters[1 + index % 3]
        if not any(t.line == h_addr >> 6 for t in agent.outstanding.values()):
            agent.drop_clean(h_addr >> 6)
            stream.append(agent.read("ReadShared", h_addr))
        await env.wait_cycles(1)
    evict_done_early = evict.done.is_set() or not all(t.done.is_set() for t in stream)
    await env.wait_done([evict], limit=3_000)
    expect(evict_done_early, "the WriteEvictFull finished only after the ReadShared stream")
    release_holders(env)
    await env.wait_done(holders + stream, limit=5_000)
    # Whether M found H unlocked (and evicted it) or found every way locked (and was not allocated)
    # depends on timing, and both are allowed; the next read of H shows which happened.
    env.requesters[4].drop_clean(h_addr >> 6)
    txn = await read(env, 4, "ReadShared", h_addr)
    env.log.info(f"M {'evicted H' if txn.data_origin.startswith('memory') else 'was not allocated'}")
    await finish(env)


@cocotb.test()
async def murphi_pipe_wbq_lost_wakeup(dut):
    case_text("murphi_pipe_wbq_lost_wakeup")
    env = await start(dut, dmt=True, dct=True)
    for delay in range(9):
        if delay:
            await env.reset()
            await env.wait_link_up()
        for node in env.memory:
            node.write_latency = delay
        await fill_set5(env, dirty=True)
        v_addr = set5_line(env, 0)
        x_addr = set5_line(env, 16)
        await read(env, 0, "ReadShared", x_addr)
        env.requesters[0].store(x_addr >> 6, 0xABCD << 128)
        queued = env.scoreboard.memory_writes_seen
        writeback = env.requesters[0].request("WriteBackFull", x_addr)
        # The read follows the write-back of V onto the memory port, which comes after its queue entry
        while env.scoreboard.memory_writes_seen == queued:
            await env.wait_cycles(1)
            expect(env.cycle < 200_000, "V was never written back")
        txn = env.requesters[30].read("ReadShared", v_addr)
        await env.wait_done([writeback, txn], limit=200)
        expect(txn.data == (0xD0 << 64), f"delay {delay}: V read back {txn.data:#x}")
        expect(txn.data_origin.startswith("memory"), f"delay {delay}: V came from {txn.data_origin}")
        await env.drain()
        env.scoreboard.final_check()
    await finish(env)


@cocotb.test()
async def murphi_stash_decline_clean_unique(dut):
    case_text("murphi_stash_decline_clean_unique")
    env = await start(dut, dmt=True, dct=True)
    addr = 0x0000_0000_1000
    data = int.from_bytes(bytes(range(0x80, 0xC0)), "little")
    await read(env, 1, "ReadClean", addr)
    write = env.requesters[32].request("WriteUniqueFullStash", addr, data=data, stash_nid=1)
    while write.sent_cycle is None:
        await env.wait_cycles(1)
    clean_unique = env.requesters[1].request("CleanUnique", addr)
    await env.wait_done([write, clean_unique], limit=5_000)
    plan = write.plan
    expect(plan is not None and getattr(plan, "stash_answered", False) and not plan.stash_accepted,
           "the target did not decline the stash")
    state = env.requesters[1].state(addr >> 6)
    expect(state == 0, f"C1 holds the line in state {state} after losing it")
    await finish(env)
