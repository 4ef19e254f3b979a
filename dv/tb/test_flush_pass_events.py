"""Flush passes of a way group's power-down as the pass monitor reports them."""

import cocotb

from hnf_accept import ram_states, set_off_req, slc_set_lines, wait_group_state
from hnf_common import ST_UC, expect, finish, read, read_rows, start
from hnf_flits import P, PKG
from hnf_power import group_ways

GROUP = 2
TRK_FLUSH = PKG.enums["shn_trk_kind_e"]["TRK_FLUSH"]

# Dirty flags of the lines placed in ways 8 to 11 of each set, in way order. Ways 0 to 7 take lines
# too, so that the group's lines land in its own ways. A shorter list leaves the rest empty.
PLACEMENT = {
    0x061: [False, True, False, True],
    0x2D4: [False, False, False, False],
    0x4B7: [True, True, False, False],
    0x6EA: [False, True],
}


async def place_set(env, slc_set, group_dirty):
    """Fill the set from way 0 up by copy-backs and return {way: (line, dirty)} of the group's ways."""
    first = group_ways(GROUP)[0]
    dirty_flags = [env.rng.random() < 0.5 for _ in range(first)] + group_dirty
    lines = slc_set_lines(env, slc_set, len(dirty_flags), tag_base=0x6100)
    for way, (addr, dirty) in enumerate(zip(lines, dirty_flags)):
        agent = env.requesters[(slc_set + way) % 32]
        await read(env, agent.nid, "ReadShared", addr)
        expect(agent.state(addr >> 6) == ST_UC, f"{addr:#x} not granted UC")
        if dirty:
            agent.store(addr >> 6, env.rng.getrandbits(512))
        txn = agent.request("WriteBackFull" if dirty else "WriteEvictFull", addr)
        await env.wait_done([txn], limit=3_000)
    await env.drain()
    return {first + index: (lines[first + index] >> 6, dirty) for index, dirty in enumerate(group_dirty)}


@cocotb.test()
async def flush_pass_events_match_placed_lines(dut):
    """Group 2 goes down with clean and dirty lines in four sets and no other traffic. Each clean line
    must come out as exactly one flush pass that drops its way, and each dirty line as exactly one that
    hands its way to a flush tracker, allocated in the same cycle for the same line."""
    env = await start(dut, watchdog=120_000)
    geo = env.model.geo

    # Lines placed, and the tag RAM read back to see that each sits where the test put it
    placed = {}
    for slc_set, group_dirty in PLACEMENT.items():
        placed[slc_set] = await place_set(env, slc_set, group_dirty)
    for slc_set, row in read_rows(env, "slc", sorted(placed)).items():
        expect(row is not None, f"SLC set {slc_set:#x} could not be read from the tag RAM")
        for way in group_ways(GROUP):
            want = placed[slc_set].get(way)
            if want is None:
                expect(not row[way][0], f"SLC set {slc_set:#x} way {way} holds a line the test did not place")
                continue
            line, dirty = want
            expect(row[way][0] and row[way][2] == geo.slc_tag(line) and row[way][1] == int(dirty),
                   f"SLC set {slc_set:#x} way {way} is {row[way]}, not line {line:#x} "
                   f"{'dirty' if dirty else 'clean'}")

    events = []
    flush_allocations = {}
    env.flush_pass_listeners.append(lambda flush: events.append((env.cycle, flush)))
    scoreboard_allocated = env.scoreboard.tracker_allocated

    def allocated(trk, kind, src, txn_id, addr):
        if kind == TRK_FLUSH:
            flush_allocations.setdefault(addr >> 6, []).append(env.cycle)
        scoreboard_allocated(trk, kind, src, txn_id, addr)

    env.scoreboard.tracker_allocated = allocated

    await env.wait_cycles(200)
    expect(not events, f"flush passes reported before any power-down: {events[:4]}")
    await set_off_req(env, 1 << GROUP)
    requested = env.cycle
    await wait_group_state(env, GROUP, off=1, limit=60_000)
    expect(ram_states(dut)[GROUP] == P["PWR_OFF"], f"sram_pwr_o group {GROUP} is {ram_states(dut)[GROUP]}")
    await env.drain()
    env.log.info(f"group {GROUP} OFF {env.cycle - requested} cycles after OFF_REQ, {len(events)} flush passes "
                 f"reported")

    # Every event against the lines placed
    dropped = {}
    handed = {}
    for cycle, flush in events:
        expect(flush.group == GROUP, f"cycle {cycle}: {flush} is not in group {GROUP}")
        expect(flush.clean_way is not None or flush.dirty_way is not None,
               f"cycle {cycle}: {flush} neither drops nor hands a way")
        ways = placed.get(flush.slc_set, {})
        if flush.clean_way is not None:
            want = ways.get(flush.clean_way)
            expect(want is not None and not want[1],
                   f"cycle {cycle}: {flush} drops a way where the test placed {want or 'nothing'}")
            expect((flush.slc_set, flush.clean_way) not in dropped,
                   f"cycle {cycle}: {flush} drops a way already dropped in cycle "
                   f"{dropped.get((flush.slc_set, flush.clean_way))}")
            dropped[flush.slc_set, flush.clean_way] = cycle
        if flush.dirty_way is not None:
            want = ways.get(flush.dirty_way)
            expect(want is not None and want[1],
                   f"cycle {cycle}: {flush} hands a way where the test placed {want or 'nothing'}")
            expect((flush.slc_set, flush.dirty_way) not in handed,
                   f"cycle {cycle}: {flush} hands a way already handed in cycle "
                   f"{handed.get((flush.slc_set, flush.dirty_way))}")
            handed[flush.slc_set, flush.dirty_way] = cycle
            line = want[0]
            expect(flush_allocations.get(line) == [cycle],
                   f"cycle {cycle}: {flush} hands line {line:#x}, whose flush trackers were allocated in "
                   f"cycles {flush_allocations.get(line)}")

    # And every line placed against the events
    for slc_set, ways in placed.items():
        for way, (line, dirty) in ways.items():
            seen = handed if dirty else dropped
            expect((slc_set, way) in seen, f"no flush pass {'hands' if dirty else 'drops'} line {line:#x} in way "
                   f"{way} of set {slc_set:#x}")
    expect(len(flush_allocations) == len(handed),
           f"flush trackers allocated for {len(flush_allocations)} lines, {len(handed)} handed by flush passes")
    for slc_set, row in read_rows(env, "slc", sorted(placed)).items():
        valid = [way for way in group_ways(GROUP) if row[way][0]]
        expect(not valid, f"SLC set {slc_set:#x}: ways {valid} of OFF group {GROUP} still valid")
    await finish(env)


PASS_EVENTS = ["SLC_HIT", "SLC_MISS", "SLC_READ_HIT", "SLC_READ_MISS"]


@cocotb.test()
async def flush_passes_count_no_hit_or_miss(dut):
    """SLC hit and miss events, and their read variants, count the deciding passes of requests. Ten
    ReadOnce hits and three misses come before a power-down of group 2 whose walk drops clean lines and
    hands dirty ones to flush trackers, and the counters must give the requests' numbers alone."""
    env = await start(dut, watchdog=120_000)
    regs = env.regs
    hit_lines = []
    for slc_set, group_dirty in ((0x061, [True, False, True, True]), (0x4B7, [True, True, False, True])):
        await place_set(env, slc_set, group_dirty)
        hit_lines += slc_set_lines(env, slc_set, 5, tag_base=0x6100)
    miss_lines = slc_set_lines(env, 0x2D4, 3, tag_base=0x7200)

    for counter, name in enumerate(PASS_EVENTS):
        await env.apb.write(regs.SHN_EVT_SEL(counter), regs[f"SHN_EVT_{name}"])
        await env.apb.write(regs.SHN_EVT_CNT(counter), 0)
    env.scoreboard.apply_pending()
    before = {name: env.model.events[name] for name in PASS_EVENTS}
    for index, addr in enumerate(hit_lines + miss_lines):
        await read(env, 32 + index % 4, "ReadOnce", addr)
    await env.drain()

    await set_off_req(env, 1 << GROUP)
    await wait_group_state(env, GROUP, off=1, limit=60_000)
    await env.drain()
    env.scoreboard.apply_pending()

    want = {"SLC_HIT": len(hit_lines), "SLC_MISS": len(miss_lines),
            "SLC_READ_HIT": len(hit_lines), "SLC_READ_MISS": len(miss_lines)}
    for counter, name in enumerate(PASS_EVENTS):
        got = await env.apb.read(regs.SHN_EVT_CNT(counter))
        model = env.model.events[name] - before[name]
        expect(got == want[name], f"EVT_{name} counted {got} over {len(hit_lines)} hits and {len(miss_lines)} misses "
               f"of requests, expected {want[name]}")
        expect(model == want[name], f"the model counted {model} EVT_{name}, expected {want[name]}")
    await finish(env)
