"""Directed cases from the protocol models' counterexamples (dv/tests/cases/murphi_*.yaml)."""

from pathlib import Path

import cocotb

from hnf_common import ST_I, expect, finish, read, sf_set_lines, start
from hnf_flits import ST_UC, resp_state
from hnf_model import ERR_EXOK

CASES = Path(__file__).resolve().parents[1] / "tests" / "cases"
TRANSLATED = {"murphi_pipe_victim_younger_stream", "murphi_pipe_wbq_lost_wakeup",
              "murphi_stash_decline_clean_unique", "murphi_pipe_victim_replay_livelock",
              "murphi_write_clean_back_invalidation", "murphi_write_clean_clean_shared",
              "murphi_unique_grant_monitor", "murphi_pipe_sf_victim_younger_read"}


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


async def write_clean_then_store(env, cluster, addr, first, second):
    """The cluster writes first, cleans it into the SLC with WriteCleanFull, then writes second."""
    agent = env.requesters[cluster]
    await read(env, cluster, "ReadShared", addr)
    expect(agent.store(addr >> 6, first), f"cluster {cluster} did not get {addr:#x} unique")
    await env.wait_done([agent.request("WriteCleanFull", addr)], limit=3_000)
    expect(agent.store(addr >> 6, second), f"cluster {cluster} lost {addr:#x} after WriteCleanFull")


async def read_undrained(env, requester, opcode, addr):
    txn = env.requesters[requester].read(opcode, addr)
    await env.wait_done([txn], limit=5_000)
    return txn


async def make_sf_victim(env, sf_set, lines, fetch=read):
    """Fill the SF set with lines[1:16] from C0 until lines[0] is the predicted victim."""
    addr = lines[0]
    for other in lines[1:16]:
        await fetch(env, 0, "ReadClean", other)
    for _ in range(16):
        env.scoreboard.apply_pending()
        victim = env.model.sf.line_of(sf_set, env.model.sf.choose_victim(sf_set)) << 6
        if victim == addr:
            break
        # A read of the predicted victim marks it recently used
        await fetch(env, 5, "ReadClean", victim)
    expect(victim == addr, f"the SF victim is {victim:#x}, not A = {addr:#x}")


@cocotb.test()
async def murphi_write_clean_back_invalidation(dut):
    case_text("murphi_write_clean_back_invalidation")
    env = await start(dut, dmt=True, dct=True)
    sf_set = 0x1A5
    lines = sf_set_lines(env, sf_set, 17, tag_base=0x5100)
    addr = lines[0]
    first, second = 0xD1 << 64, 0xD2 << 128
    await write_clean_then_store(env, 2, addr, first, second)
    await make_sf_victim(env, sf_set, lines)
    await read(env, 1, "ReadShared", lines[16])
    expect(env.requesters[2].state(addr >> 6) == 0, "C2 kept A after the back-invalidation")
    txn = await read(env, 2, "ReadShared", addr)
    expect(txn.data == second, f"A read back {txn.data:#x}, C2 had written {second:#x}")
    await finish(env)


@cocotb.test()
async def murphi_write_clean_clean_shared(dut):
    case_text("murphi_write_clean_clean_shared")
    env = await start(dut, dmt=True, dct=True)
    addr = 0x0000_0075_A000
    first, second = 0xD1 << 64, 0xD2 << 128
    await write_clean_then_store(env, 2, addr, first, second)
    clean = env.requesters[32].request("CleanShared", addr)
    await env.wait_done([clean], limit=3_000)
    expect(env.requesters[2].drop_clean(addr >> 6), "C2 does not hold A clean after CleanShared")
    txn = await read(env, 3, "ReadShared", addr)
    expect(txn.data == second, f"A read back {txn.data:#x}, C2 had written {second:#x}")
    await finish(env)


@cocotb.test()
async def murphi_unique_grant_monitor(dut):
    case_text("murphi_unique_grant_monitor")
    env = await start(dut, dmt=True, dct=True)
    sf_set = 0x1B3
    lines = sf_set_lines(env, sf_set, 17, tag_base=0x5300)
    addr = lines[0]
    txn = await read(env, 2, "ReadShared", addr, excl=1)
    expect(txn.beats[0]["resp_err"] == ERR_EXOK and env.requesters[2].state(addr >> 6) == ST_UC,
           "C2's exclusive read was not granted UC with EXOK")
    await make_sf_victim(env, sf_set, lines)
    await read(env, 1, "ReadShared", lines[16])
    expect(env.requesters[2].state(addr >> 6) == 0, "C2 kept A after the back-invalidation")
    await read(env, 3, "ReadShared", addr)
    expect(env.requesters[3].store(addr >> 6, 0xD1 << 64), "C3 was not granted A unique")
    await read(env, 2, "ReadShared", addr)
    clean_unique = env.requesters[2].request("CleanUnique", addr, excl=1)
    await env.wait_done([clean_unique], limit=3_000)
    state, _ = resp_state(clean_unique.comp["resp"])
    expect((state, clean_unique.comp["resp_err"]) == (1, 0),
           f"C2's exclusive CleanUnique got state {state} resp_err {clean_unique.comp['resp_err']} after C3 wrote A")
    await finish(env)


@cocotb.test()
async def murphi_pipe_sf_victim_younger_read(dut):
    case_text("murphi_pipe_sf_victim_younger_read")
    env = await start(dut, dmt=True, dct=True)
    sf_set = 0x1A5
    lines = sf_set_lines(env, sf_set, 17, tag_base=0x5500)
    addr, b_addr = lines[0], lines[16]
    owner, reader = env.requesters[2], env.requesters[3]
    behind = 0
    for delay in range(9):
        if delay:
            await env.reset()
            await env.wait_link_up()
        data = (0xD100 + delay) << 64

        # C2 owns A with its CompAck held
        owner.hold_acks = True
        unique = owner.read("ReadUnique", addr)
        while len(unique.beats) < 2:
            await env.wait_cycles(1)
            expect(env.cycle < 200_000, f"delay {delay}: C2's ReadUnique got no data")
        expect(owner.state(addr >> 6) == ST_UC, f"delay {delay}: C2 was not granted A in UC")
        # The array check in read() drains first, which a held CompAck never lets happen
        await make_sf_victim(env, sf_set, lines, fetch=read_undrained)
        expect(owner.store(addr >> 6, data), f"delay {delay}: C2 could not write A")

        # Lock the other 15 ways of the set
        # Without these locks B would take an unlocked way at once, because A's way stays locked
        # for as long as C2's tracker lives; with them A is the only way B can ever take.
        holders = []
        for k in range(1, 16):
            agent = env.requesters[16 + k]
            agent.hold_acks = True
            holders.append(agent.read("ReadShared", lines[k]))
        while not all(len(t.beats) == 2 for t in holders):
            await env.wait_cycles(1)
            expect(env.cycle < 200_000, f"delay {delay}: the locking reads did not all get their data")

        # B first, then C3's read of A behind C2's tracker
        miss = env.requesters[1].read("ReadShared", b_addr)
        while miss.sent_cycle is None:
            await env.wait_cycles(1)
        reader.drop_clean(addr >> 6)
        younger = reader.read("ReadShared", addr)
        while younger.sent_cycle is None:
            await env.wait_cycles(1)
        await env.wait_cycles(delay)
        expect(unique.held_ack is not None, f"delay {delay}: C2's CompAck went out early")
        owner.hold_acks = False
        owner.release_acks()
        await env.wait_done([unique, miss, younger], limit=5_000)
        expect(all(t.held_ack is not None for t in holders), f"delay {delay}: a locking CompAck went out early")
        for k in range(1, 16):
            env.requesters[16 + k].hold_acks = False
            env.requesters[16 + k].release_acks()
        await env.wait_done(holders, limit=5_000)

        back_invs = env.scoreboard.back_invs.get(addr >> 6, [])
        expect(len(back_invs) == 1 and back_invs[0].retired and 2 in back_invs[0].outcomes,
               f"delay {delay}: {len(back_invs)} back-invalidations of A, not one answered by C2")
        answered = back_invs[0].answered_cycle
        expect(owner.state(addr >> 6) == ST_I, f"delay {delay}: C2 kept A after the back-invalidation")
        expect(younger.data == data, f"delay {delay}: C3 read A as {younger.data:#x}, C2 had written {data:#x}")

        # Either C3's deciding pass came first and snooped C2, or B took A and C3 missed the SF
        expect(younger.plan is not None, f"delay {delay}: C3's read of A has no plan")
        if younger.plan.snoop_targets:
            expect(3 in back_invs[0].outcomes and younger.first_beat_cycle < answered,
                   f"delay {delay}: C3 snooped {younger.plan.snoop_targets} for A, yet the back-invalidation "
                   f"did not find it holding A")
        else:
            expect(younger.first_beat_cycle > answered,
                   f"delay {delay}: C3 got A's data at cycle {younger.first_beat_cycle}, "
                   f"before C2 answered the back-invalidation at cycle {answered}")
            behind += 1
        order = "behind the back-invalidation" if not younger.plan.snoop_targets else "before B's pass"
        env.log.info(f"delay {delay}: C3 decided {order} and got A from {younger.data_origin}")
        await env.drain()
        env.scoreboard.final_check()
    expect(behind, "in no run did B take A's SF entry ahead of C3's deciding pass")
    await finish(env)
