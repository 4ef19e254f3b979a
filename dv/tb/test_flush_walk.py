"""Fills and hits that meet the flush walk of a way group in the sets it flushes."""

import cocotb

from hnf_accept import ram_states, set_off_req, slc_set_lines, wait_group_state
from hnf_common import ST_I, ST_UC, expect, finish, read, read_rows, start
from hnf_flits import P
from hnf_power import group_ways

GROUP = 1
SETS = [0x0E5, 0x1F1, 0x2A9, 0x3C6, 0x55D, 0x73A]
PLACED = 12
IO_REQUESTERS = range(32, 36)


async def place_set(env, slc_set, dirty):
    """Fill ways 0 to PLACED-1 of an empty set in order by copy-backs, dirty where dirty[way] is set."""
    lines = slc_set_lines(env, slc_set, PLACED)
    for way, addr in enumerate(lines):
        agent = env.requesters[(slc_set + way) % 32]
        await read(env, agent.nid, "ReadShared", addr)
        expect(agent.state(addr >> 6) == ST_UC, f"{addr:#x} not granted UC")
        if dirty[way]:
            agent.store(addr >> 6, env.rng.getrandbits(512))
        txn = agent.request("WriteBackFull" if dirty[way] else "WriteEvictFull", addr)
        await env.wait_done([txn], limit=3_000)
    await env.drain()
    return lines


def free_cluster(env, line, busy_lines):
    """A cluster that does not hold the line, has no request open for it and has room for one more."""
    rng = env.rng
    for _ in range(8):
        agent = env.requesters[rng.randrange(32)]
        if agent.state(line) == ST_I and len(agent.outstanding) < 3 and line not in busy_lines.get(agent.nid, ()):
            return agent
    return None


@cocotb.test()
async def flush_walk_meets_fills_and_hits(dut):
    """Group 1 goes down while reads hit the six flushed sets, in every group and on the group's own dirty
    lines, and copy-backs and instruction fills allocate there. The model follows each flush tracker at
    its pass, so every hit or miss, victim, fill way, SF entry and memory write is checked exactly.
    The group's clean lines are left alone, since no monitored pass drops them."""
    env = await start(dut, instr_alloc=True, watchdog=150_000)
    rng = env.rng

    # Sets with four dirty lines in group 1, or three dirty and one clean
    targets = []
    group_dirty = []
    for index, slc_set in enumerate(SETS):
        dirty = [rng.random() < 0.5 for _ in range(PLACED)]
        for way in group_ways(GROUP):
            dirty[way] = not (index % 2 and way == 4 * GROUP + 3)
        lines = await place_set(env, slc_set, dirty)
        for way, addr in enumerate(lines):
            if way // 4 != GROUP:
                targets.append(addr >> 6)
            elif dirty[way]:
                group_dirty.append(addr >> 6)
    expect(len(group_dirty) == 21, f"{len(group_dirty)} dirty lines placed in group {GROUP}, not 21")
    writes_before = env.scoreboard.memory_writes_seen
    flushes_before = env.scoreboard.flushes

    state = {"stop": False, "serial": 0}
    outcomes = {"group_hit": 0, "group_miss": 0, "fills": 0, "reads": 0}
    busy_lines = {}
    pending = []
    background = []

    def track(agent, line, txn):
        busy_lines.setdefault(agent.nid, set()).add(line)
        pending.append((agent, line, txn))

    def retire_done():
        for entry in [entry for entry in pending if entry[2].done.is_set()]:
            agent, line, txn = entry
            pending.remove(entry)
            busy_lines[agent.nid].discard(line)
            if line in group_dirty:
                outcomes["group_hit" if txn.data_origin == "node" else "group_miss"] += 1

    async def copy_back(agent, addr, dirty):
        txn = agent.read("ReadShared", addr)
        await env.wait_done([txn], limit=10_000)
        if agent.state(addr >> 6) != ST_UC:
            return
        if dirty:
            agent.store(addr >> 6, rng.getrandbits(512))
        await env.wait_done([agent.request("WriteBackFull" if dirty else "WriteEvictFull", addr)], limit=10_000)
        outcomes["fills"] += 1

    async def traffic():
        while not state["stop"]:
            retire_done()
            choice = rng.random()
            slc_set = rng.choice(SETS)
            if choice < 0.35:
                # A hit, or a miss where the line has left, on the group's own dirty lines
                line = rng.choice(group_dirty)
                agent = free_cluster(env, line, busy_lines)
                if agent is not None:
                    track(agent, line, agent.read(rng.choice(("ReadShared", "ReadClean")), line << 6))
            elif choice < 0.6:
                # Hits on the groups that stay on
                line = rng.choice(targets)
                if rng.random() < 0.3:
                    agent = env.requesters[rng.choice(IO_REQUESTERS)]
                    if len(agent.outstanding) < 3 and line not in busy_lines.get(agent.nid, ()):
                        track(agent, line, agent.read("ReadOnce", line << 6))
                else:
                    agent = free_cluster(env, line, busy_lines)
                    if agent is not None:
                        track(agent, line, agent.read("ReadShared", line << 6))
            elif choice < 0.85:
                # A new line of the set placed by a copy-back
                state["serial"] += 1
                addr = slc_set_lines(env, slc_set, 1, tag_base=0x8000 + state["serial"])[0]
                agent = free_cluster(env, addr >> 6, busy_lines)
                if agent is not None:
                    background.append(cocotb.start_soon(copy_back(agent, addr, rng.random() < 0.5)))
            else:
                # An instruction fill of a new line, whose way the completing pass chooses
                state["serial"] += 1
                addr = slc_set_lines(env, slc_set, 1, tag_base=0x8000 + state["serial"])[0]
                agent = free_cluster(env, addr >> 6, busy_lines)
                if agent is not None:
                    track(agent, addr >> 6, agent.read("ReadShared", addr, instr=1))
                    outcomes["reads"] += 1
            await env.wait_cycles(rng.randrange(2, 12))

    await set_off_req(env, 1 << GROUP)
    requested = env.cycle
    runner = cocotb.start_soon(traffic())
    while not env.groups_off >> GROUP & 1 and env.cycle - requested < 12_000:
        await env.wait_cycles(16)
    state["stop"] = True
    await runner
    for task in background:
        await task
    await wait_group_state(env, GROUP, off=1, limit=50_000)
    await env.drain()
    retire_done()
    env.log.info(f"group {GROUP} OFF {env.cycle - requested} cycles after OFF_REQ: {outcomes['group_hit']} "
                 f"hits and {outcomes['group_miss']} misses on its dirty lines, {outcomes['fills']} copy-backs and "
                 f"{outcomes['reads']} instruction reads in its sets, {env.scoreboard.flushes - flushes_before} "
                 f"flush trackers, {env.scoreboard.memory_writes_seen - writes_before} memory writes")

    expect(ram_states(dut)[GROUP] == P["PWR_OFF"], f"sram_pwr_o group {GROUP} is {ram_states(dut)[GROUP]}")
    expect(env.scoreboard.flushes - flushes_before == len(group_dirty),
           f"{env.scoreboard.flushes - flushes_before} flush trackers for {len(group_dirty)} dirty lines")
    expect(outcomes["group_hit"] and outcomes["group_miss"],
           f"reads of the group's dirty lines all {'hit' if outcomes['group_hit'] else 'missed'}, so no read met "
           f"the walk in the middle of a set ({outcomes})")
    expect(outcomes["fills"] >= 10, f"only {outcomes['fills']} copy-backs landed in the flushed sets")
    for slc_set, row in read_rows(env, "slc", SETS).items():
        valid = [way for way in group_ways(GROUP) if row[way][0]]
        expect(not valid, f"SLC set {slc_set:#x}: ways {valid} of OFF group {GROUP} still valid")
    await finish(env)
