"""Fills and hits that meet the flush walk of a way group in the sets it flushes."""

import collections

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


async def walk_under_traffic(dut, clean_ways):
    """Place lines in the sets, with the group's ways clean_ways[index] of set index clean and its other
    ways dirty, then power the group down while reads of the group's lines and of the other groups'
    lines, copy-backs and instruction fills arrive in those sets. Returns the environment, the
    group's lines ({line: dirty}) and the counts of what the traffic saw."""
    env = await start(dut, instr_alloc=True, watchdog=150_000)
    rng = env.rng

    # Lines placed
    targets = []
    group_lines = {}
    for index, slc_set in enumerate(SETS):
        dirty = [rng.random() < 0.5 for _ in range(PLACED)]
        for way in group_ways(GROUP):
            dirty[way] = way % 4 not in clean_ways[index]
        lines = await place_set(env, slc_set, dirty)
        for way, addr in enumerate(lines):
            if way // 4 != GROUP:
                targets.append(addr >> 6)
            else:
                group_lines[addr >> 6] = dirty[way]
    writes_before = env.scoreboard.memory_writes_seen
    flushes_before = env.scoreboard.flushes
    drops_before = env.scoreboard.clean_drops

    state = {"stop": False, "serial": 0}
    outcomes = collections.Counter()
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
            if line in group_lines:
                origin = txn.data_origin
                result = "hit" if origin == "node" else "miss" if origin.startswith("memory") else "forwarded"
                outcomes["dirty" if group_lines[line] else "clean", result] += 1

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
                # The group's own lines, which hit until their flush pass and miss after it
                line = rng.choice(list(group_lines))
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
    outcomes["flushes"] = env.scoreboard.flushes - flushes_before
    outcomes["drops"] = env.scoreboard.clean_drops - drops_before
    env.log.info(f"group {GROUP} OFF {env.cycle - requested} cycles after OFF_REQ: reads of its lines "
                 f"{dict((key, value) for key, value in outcomes.items() if isinstance(key, tuple))}, "
                 f"{outcomes['fills']} copy-backs and {outcomes['reads']} instruction reads in its sets, "
                 f"{outcomes['flushes']} flush trackers, {outcomes['drops']} clean lines dropped, "
                 f"{env.scoreboard.memory_writes_seen - writes_before} memory writes")

    # Nothing but the walk takes a line out of a closing group, and reads keep their lines
    dirty_count = sum(group_lines.values())
    expect(ram_states(dut)[GROUP] == P["PWR_OFF"], f"sram_pwr_o group {GROUP} is {ram_states(dut)[GROUP]}")
    expect(outcomes["flushes"] == dirty_count,
           f"{outcomes['flushes']} flush trackers for {dirty_count} dirty lines")
    expect(outcomes["drops"] == len(group_lines) - dirty_count,
           f"{outcomes['drops']} flush passes dropped a clean line, {len(group_lines) - dirty_count} were placed")
    expect(outcomes["dirty", "hit"] and outcomes["dirty", "miss"],
           f"reads of the group's dirty lines all {'hit' if outcomes['dirty', 'hit'] else 'missed'}, so no read "
           f"met the walk in the middle of a set ({outcomes})")
    expect(outcomes["fills"] >= 10, f"only {outcomes['fills']} copy-backs landed in the flushed sets")
    for slc_set, row in read_rows(env, "slc", SETS).items():
        valid = [way for way in group_ways(GROUP) if row[way][0]]
        expect(not valid, f"SLC set {slc_set:#x}: ways {valid} of OFF group {GROUP} still valid")
    return env, group_lines, outcomes


@cocotb.test()
async def flush_walk_meets_fills_and_hits(dut):
    """Group 1 goes down while reads hit the six flushed sets, in every group and on the group's own
    lines, and copy-backs and instruction fills allocate there. Each set holds four dirty lines in the
    group, or three dirty and one clean. The model follows each flush pass and each flush tracker at
    its pass, so every hit or miss, victim, fill way, SF entry and memory write is checked exactly."""
    env, _, _ = await walk_under_traffic(dut, [(), (3,)] * 3)
    await finish(env)


@cocotb.test()
async def flush_walk_drops_clean_lines_under_reads(dut):
    """As above with two clean and two dirty lines of group 1 in every set, in six different places.
    Reads of the clean lines hit until the flush pass that drops them and miss after it, while fills
    land in the other groups of the same sets."""
    env, _, outcomes = await walk_under_traffic(dut, [(0, 2), (1, 2), (0, 1), (2, 3), (0, 3), (1, 3)])
    expect(outcomes["clean", "hit"] and outcomes["clean", "miss"],
           f"reads of the group's clean lines all {'hit' if outcomes['clean', 'hit'] else 'missed'}, so no read "
           f"met a flush pass that drops a clean line ({outcomes})")
    await finish(env)
