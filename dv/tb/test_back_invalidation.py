"""Snoop-filter set full: back-invalidation, the set-lock livelock case and back-invalidation priority."""

import cocotb

from hnf_common import ST_I, expect, finish, read, sf_set_lines, start

SF_SET = 0x5A5


@cocotb.test()
async def full_set_back_invalidates_nru_victim(dut):
    env = await start(dut, dmt=True, dct=True)
    regs = env.regs
    await env.apb.write(regs.SHN_EVT_SEL(0), regs.SHN_EVT_SF_BACK_INV)
    lines = sf_set_lines(env, SF_SET, 18)
    for index, addr in enumerate(lines[:16]):
        await read(env, index, "ReadShared", addr)
    # The oldest holder writes its copy, so the back-invalidation returns dirty data to memory
    env.requesters[0].store(lines[0] >> 6, 0xD1E7 << 64)
    before = env.model.events["SF_BACK_INV"]
    await read(env, 20, "ReadShared", lines[16])
    expect(env.model.events["SF_BACK_INV"] == before + 1, "one back-invalidation")
    expect(env.requesters[0].state(lines[0] >> 6) == ST_I, "the victim's holder lost the line")
    await read(env, 21, "ReadClean", lines[0])
    expect(env.store.read(lines[0] >> 6)[0] == 0xD1E7 << 64, "dirty victim data reached memory")
    await finish(env)
    count = await env.apb.read(regs.SHN_EVT_CNT(0))
    expect(count == env.model.events["SF_BACK_INV"], f"back-invalidation counter {count}, model "
           f"{env.model.events['SF_BACK_INV']}")


@cocotb.test()
async def two_misses_in_one_full_set(dut):
    """Two head trackers missing in one full SF set must both finish (no livelock on the set locks)."""
    env = await start(dut, dmt=True, dct=True)
    lines = sf_set_lines(env, SF_SET, 24)
    for index, addr in enumerate(lines[:16]):
        await read(env, index % 8, "ReadClean", addr)
    for rounds in range(3):
        first = env.requesters[10 + rounds].read("ReadShared", lines[16 + 2 * rounds])
        second = env.requesters[20 + rounds].read("ReadShared", lines[17 + 2 * rounds])
        await env.wait_done([first, second], limit=5_000)
    expect(env.model.events["SF_BACK_INV"] == 6, f"{env.model.events['SF_BACK_INV']} back-invalidations")
    await finish(env)


@cocotb.test()
async def back_invalidation_uses_a_reserved_tracker(dut):
    """With every general tracker busy, a back-invalidation still starts and no read takes a reserved one."""
    env = await start(dut, dmt=True, dct=True)
    lines = sf_set_lines(env, SF_SET, 17)
    for index, addr in enumerate(lines[:16]):
        await read(env, index, "ReadClean", addr)
    for node in env.memory:
        node.latency = (3000, 3000)
    reads = [env.requesters[index % 30].read("ReadClean", (0x40_0000 + index * 0x1000) << 6)
             for index in range(59)]
    while sum(node.reads for node in env.memory) < 59:
        await env.wait_cycles(1)
    start_cycle = env.cycle
    last = env.requesters[31].read("ReadShared", lines[16])
    while env.model.events["SF_BACK_INV"] == 0 or not any(
            b.snooped for items in env.scoreboard.back_invs.values() for b in items):
        await env.wait_cycles(1)
        expect(env.cycle - start_cycle < 200, "the back-invalidation did not start within 200 cycles")
    back_inv = [b for items in env.scoreboard.back_invs.values() for b in items][0]
    expect(back_inv.trk is not None and back_inv.trk >= 60,
           f"back-invalidation took tracker {back_inv.trk} while every general one was busy")
    retried = [env.requesters[32 + index].read("ReadClean", (0x80_0000 + index) << 6, qos=index)
               for index in range(4)]
    await env.wait_done(reads + [last] + retried, limit=20_000)
    expect(env.scoreboard.retries >= 4, f"{env.scoreboard.retries} retries with every tracker busy")
    await finish(env)


PROGRESS_BOUND = 2_000
LOCK_LATENCY = 6_000
STREAM_PERIOD = 4


def lines_on_nodes(env, sf_set, nodes, count, tag_base):
    geo = env.model.geo
    found = []
    tag = tag_base
    while len(found) < count:
        line = geo.sf_line(sf_set, tag)
        if env.config.mem_node(line << 6) in nodes:
            found.append(line << 6)
        tag += 1
    return found


async def victim_kept_busy(dut, copy_backs, stream_period=STREAM_PERIOD):
    """A full SF set whose 15 other ways are locked by slow reads, so that an older ReadShared of a new
    line can only take the entry of line V, while younger ReadOnce requests for V arrive every few cycles
    from other requesters. The older request must complete within PROGRESS_BOUND cycles while the stream
    goes on. With copy_backs, WriteBackFull requests keep a dozen copy-backs in flight, which fills the
    reserved trackers, so the back-invalidation must take a general one."""
    env = await start(dut, dmt=True, dct=True)
    sf_set = 0x3C6
    slow = lines_on_nodes(env, sf_set, range(7), 15, 0x2000)
    victim, new = lines_on_nodes(env, sf_set, [7], 2, 0x2000)

    # Fill the set with shared copies, V last
    for index, addr in enumerate(slow + [victim]):
        await read(env, index, "ReadClean", addr)
    for number in range(7):
        env.memory[number].latency = (LOCK_LATENCY, LOCK_LATENCY)
    env.memory[7].latency = (10, 10)

    # Lock every other way with a read that waits on memory
    before = sum(node.reads for node in env.memory)
    locks = [env.requesters[16 + index].read("ReadShared", addr) for index, addr in enumerate(slow)]
    while sum(node.reads for node in env.memory) < before + len(locks):
        await env.wait_cycles(1)

    stream = []
    pool = list(range(16, 31)) + [32, 33, 34, 35]
    writers = []
    written = 0
    state = {"run": True}

    async def feed():
        nonlocal written
        turn = 0
        while state["run"]:
            busy = {txn.src for txn in stream if not txn.done.is_set()}
            free = [nid for nid in pool if nid not in busy]
            if free and stream_period and env.cycle % stream_period == 0:
                nid = free[turn % len(free)]
                turn += 1
                stream.append(env.requesters[nid].read("ReadOnce", victim))
            if copy_backs:
                while sum(1 for txn in writers if not txn.done.is_set()) < 12:
                    addr = ((0x7_0000 + written * 4) << 6) | 0
                    writers.append(env.requesters[written % 15].request("WriteBackFull", addr))
                    written += 1
            await env.wait_cycles(1)

    feeder = cocotb.start_soon(feed())
    await env.wait_cycles(200)
    older = env.requesters[31].read("ReadShared", new)
    sent = env.cycle
    while not older.done.is_set() and env.cycle - sent <= PROGRESS_BOUND:
        await env.wait_cycles(1)
    waited = env.cycle - sent
    arrivals = [txn.issue_cycle for txn in stream if sent <= txn.issue_cycle <= env.cycle]
    gaps = [b - a for a, b in zip(arrivals, arrivals[1:])]
    env.log.info(f"older ReadShared {'done' if older.done.is_set() else 'still open'} after {waited} cycles; "
                 f"{len(arrivals)} stream requests for V meanwhile (longest gap {max(gaps, default=None)}), "
                 f"{written} copy-backs sent")
    state["run"] = False
    await feeder
    await env.wait_done([older] + locks + stream + writers, limit=LOCK_LATENCY + 10_000)
    env.log.info(f"older ReadShared done {older.done_cycle - sent} cycles after it was sent")
    expect(env.model.events["SF_BACK_INV"] >= 1, "no back-invalidation")
    await finish(env)
    if copy_backs:
        general = sum(1 for txn in writers if txn.dbid is not None and txn.dbid < 60)
        env.log.info(f"{general} of {len(writers)} copy-backs took a general tracker")
        expect(general > 0, "every copy-back found a reserved tracker, so they were never all taken")
    if stream_period:
        expect(len(arrivals) >= 2 and max(gaps) <= 200, "the stream for V did not go on while the older request waited")
    expect(waited <= PROGRESS_BOUND, f"the older ReadShared of {new:#x} did not complete within {PROGRESS_BOUND} "
           f"cycles while requests for its SF victim {victim:#x} kept coming")


@cocotb.test()
async def sf_victim_line_kept_busy_by_younger_requests(dut):
    await victim_kept_busy(dut, copy_backs=False)


@cocotb.test()
async def sf_victim_line_kept_busy_with_reserved_trackers_taken(dut):
    await victim_kept_busy(dut, copy_backs=True)


@cocotb.test()
async def sf_victim_line_idle(dut):
    """The same set and locks with no requests for V: the older request takes V's entry at once."""
    await victim_kept_busy(dut, copy_backs=False, stream_period=0)
