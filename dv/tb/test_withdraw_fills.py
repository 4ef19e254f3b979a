"""Fills of a way group's sets in the cycles around the start and the withdrawal of its power-down."""

import cocotb
from cocotb.triggers import RisingEdge

from hnf_accept import set_off_req, slc_set_lines, wait_group_state
from hnf_common import ST_UC, arrays_status, expect, finish, start
from hnf_flits import P
from hnf_links import value_of
from hnf_power import group_ways, way_group

GROUP = 3
TARGETS = [0x010 + 0x0C * index for index in range(8)]
OTHER_WAYS = group_ways(GROUP)[0]
ROUNDS = 4
# The walk passes every target set well before this many cycles after OFF_REQ is set
WALK_LEAD = 400
# Cycles from the start of a WAYGRP_CTRL write to each copy-back, over four rounds. Instruction reads
# go out earlier, because their fills wait for memory data.
OFFSETS = range(-16, 16)
READ_OFFSETS = range(-64, -32)
MONITOR_OPEN_LAG = 2


async def place_lines(env, slc_set, tag_base):
    """Fill ways 0 to 11 of an empty set in order, every third line dirty."""
    for way, addr in enumerate(slc_set_lines(env, slc_set, OTHER_WAYS, tag_base=tag_base)):
        agent = env.requesters[(slc_set + way) % 32]
        txn = agent.read("ReadShared", addr)
        await env.wait_done([txn], limit=3_000)
        expect(agent.state(addr >> 6) == ST_UC, f"{addr:#x} not granted UC")
        dirty = way % 3 == 0
        if dirty:
            agent.store(addr >> 6, env.rng.getrandbits(512))
        txn = agent.request("WriteBackFull" if dirty else "WriteEvictFull", addr)
        await env.wait_done([txn], limit=3_000)
        expect(txn.plan.fill[:3] == ("fill", slc_set, way), f"{addr:#x} placed as {txn.plan.fill}, not in way "
               f"{way} of set {slc_set:#x}")


async def take_lines(env, lines, first_agent):
    """Each line is read as the only holder by its own cluster. Returns the copy-backs to send."""
    reads = []
    for index, addr in enumerate(lines):
        agent = env.requesters[(first_agent + index) % 32]
        reads.append((agent, addr, agent.read("ReadShared", addr)))
    await env.wait_done([txn for _, _, txn in reads], limit=5_000)
    copy_backs = []
    for index, (agent, addr, _) in enumerate(reads):
        expect(agent.state(addr >> 6) == ST_UC, f"{addr:#x} not granted UC to cluster {agent.nid}")
        dirty = index % 2 == 0
        if dirty:
            agent.store(addr >> 6, env.rng.getrandbits(512))
        copy_backs.append((agent, "WriteBackFull" if dirty else "WriteEvictFull", addr))
    await env.drain()
    return copy_backs


def instruction_reads(env, lines, first_agent):
    return [(env.requesters[(first_agent + index) % 32], "instr", addr) for index, addr in enumerate(lines)]


class Timeline:
    """The cycle in which each fill chose its way, and the cycles in which the group closed and opened."""

    def __init__(self, env):
        self.env = env
        self.chosen = {}
        self.closed = []
        self.opened = []
        scoreboard = env.scoreboard
        decide = scoreboard._decide_now
        complete = scoreboard._complete_now
        events = scoreboard.group_events

        def decided(txn):
            self.chosen.setdefault(txn, env.cycle)
            decide(txn)

        def completed(plan):
            if plan.txn.instr:
                self.chosen[plan.txn] = env.cycle
            complete(plan)

        def grouped(close, close_due, opened, open_due):
            events(close, close_due, opened, open_due)
            if close >> GROUP & 1:
                self.closed.append(env.cycle)
            if opened >> GROUP & 1:
                self.opened.append(env.cycle)

        scoreboard._decide_now = decided
        scoreboard._complete_now = completed
        scoreboard.group_events = grouped


async def write_around_fills(env, mask, fills, offsets, lead):
    """Write mask to OFF_REQ lead cycles from now, and send each fill at its offset from the start of
    that write. Returns the cycle of the start and the transactions."""
    start_cycle = env.cycle + lead
    schedule = sorted(zip((start_cycle + offset for offset in offsets), range(len(fills))))
    sent = []

    async def sender():
        for when, index in schedule:
            while env.cycle < when:
                await RisingEdge(env.clock)
            agent, opcode, addr = fills[index]
            if opcode == "instr":
                sent.append(agent.read("ReadShared", addr, instr=1))
            elif opcode.startswith("Read"):
                sent.append(agent.read(opcode, addr))
            else:
                sent.append(agent.request(opcode, addr))

    task = cocotb.start_soon(sender())
    while env.cycle < start_cycle:
        await RisingEdge(env.clock)
    await set_off_req(env, mask)
    await task
    return start_cycle, sent


def outcomes(timeline, boundary, sent):
    """(cycles from the boundary to the fill's way choice, way taken) of each fill."""
    found = []
    for txn in sent:
        fill = txn.plan.fill
        expect(fill is not None and fill[0] == "fill", f"{txn} was not placed in the SLC: {fill}")
        found.append((timeline.chosen[txn] - boundary, fill[2]))
    return found


def met(found, since, in_group=None):
    """Whether a fill chose its way that many cycles from the boundary, in the group or not if asked."""
    return any(entry == since and (in_group is None or (way_group(way) == GROUP) == in_group)
               for entry, way in found)


def target_lines(env, tag):
    return [slc_set_lines(env, slc_set, 1, tag_base=tag)[0] for slc_set in TARGETS]


@cocotb.test()
async def fills_around_withdrawal(dut):
    """Ways 0 to 11 of eight sets hold lines, so a fill of one of them takes a free way of group 3 when
    the group is open and evicts a line of ways 0 to 11 when it is closed. In each round group 3
    starts a power-down while copy-backs to the eight sets go out, and once the walk is past them the
    power-down is withdrawn while the walk still has flush passes in flight, as copy-backs or
    allocating instruction reads go out. Over four rounds there is a copy-back in each cycle from 16
    before to 15 after the writes, and over four more an instruction read in each cycle from 64 to 33
    before the withdrawing write. One more round withdraws under a burst of reads, which holds back
    the flush pass on offer, and the last withdraws right after setting OFF_REQ, before the walk
    starts. The scoreboard checks every response, the arrays are compared after each round, and
    memory at the end."""
    env = await start(dut, watchdog=300_000, instr_alloc=True)
    expect(env.monitor is not None, "the way groups' openings come from the pass monitor, which this build lacks")
    timeline = Timeline(env)
    tasks = [cocotb.start_soon(place_lines(env, slc_set, 0x5100)) for slc_set in TARGETS]
    for task in tasks:
        await task
    await env.drain()
    expect(arrays_status(env) == "checked", "SLC and SF contents were not compared")

    async def withdraw(fills, offsets, lead):
        """Withdraw around the fills and return the delay of the opening and where the fills went."""
        start_cycle, sent = await write_around_fills(env, 0, fills, offsets, lead)
        await env.wait_done(sent, limit=10_000)
        expect(timeline.opened and timeline.opened[-1] > start_cycle, f"way group {GROUP} did not open after the "
               f"withdrawal that started in cycle {start_cycle}")
        await env.drain()
        expect(arrays_status(env) == "checked", "SLC and SF contents were not compared")
        placed = [txn for txn in sent if txn.opcode != "ReadOnce"]
        return timeline.opened[-1] - start_cycle, outcomes(timeline, timeline.opened[-1], placed)

    # Copy-backs, then instruction reads, around the withdrawal during the walk
    closing = []
    opening = []
    reads = []
    delays = []
    for number in range(2 * ROUNDS):
        phase = number % ROUNDS
        before = await take_lines(env, target_lines(env, 0x5200 + number), 0)
        if number < ROUNDS:
            fills = await take_lines(env, target_lines(env, 0x5210 + number), 8)
            offsets = list(OFFSETS)[phase::ROUNDS]
        else:
            fills = instruction_reads(env, target_lines(env, 0x5220 + number), 16)
            offsets = list(READ_OFFSETS)[phase::ROUNDS]

        _, sent = await write_around_fills(env, 1 << GROUP, before, list(OFFSETS)[phase::ROUNDS], 20)
        await env.wait_done(sent, limit=10_000)
        closing += outcomes(timeline, timeline.closed[-1], sent)

        delay, found = await withdraw(fills, offsets, WALK_LEAD)
        delays.append(delay)
        (opening if number < ROUNDS else reads).extend(found)

    # Under a burst of reads
    copy_backs = await take_lines(env, target_lines(env, 0x5270), 0)
    burst = [(env.requesters[32 + index % 4], "ReadOnce", 0x7_0000_0000 + 0x1040 * index) for index in range(16)]
    await set_off_req(env, 1 << GROUP)
    busy_delay, busy = await withdraw(copy_backs + burst, list(range(-12, 4, 2)) + list(range(-8, 8)), WALK_LEAD)

    # Before the walk starts, with no flush pass in flight
    copy_backs = await take_lines(env, target_lines(env, 0x5280), 24)
    await set_off_req(env, 1 << GROUP)
    quick_delay, quick = await withdraw(copy_backs, range(0, 16, 2), 0)

    env.log.info(f"group {GROUP} opened {delays} cycles after the withdrawing writes during the walk, {busy_delay} "
                 f"under a burst of reads and {quick_delay} before the walk. Fills as (cycles from the closing or "
                 f"opening to the way choice, way): copy-backs around the closing {sorted(closing)}, around the "
                 f"opening {sorted(opening)}, instruction reads {sorted(reads)}, under the burst {sorted(busy)}, "
                 f"before the walk {sorted(quick)}")

    # No fill lands in the closed group, and each boundary was met in the cycles either side of it. A
    # pass that chose a way of the group just before it closed replays, so no copy-back decides in the
    # cycle of the closing.
    for since, way in opening + reads + busy + quick:
        expect(since >= 0 or way_group(way) != GROUP, f"a fill that chose its way {-since} cycles before the group "
               f"opened took way {way}")
    for since, way in closing:
        expect(since < 0 or way_group(way) != GROUP, f"a fill that chose its way {since} cycles after the group "
               f"closed took way {way}")
    expect(met(closing, -1, True) and met(closing, 1), f"copy-backs around the closing chose their ways "
           f"{sorted(closing)} cycles from it, and none just before it took group {GROUP} or none came just after")
    for name, found in (("copy-backs", opening), ("instruction fills", reads)):
        expect(met(found, -1) and met(found, 0, True), f"{name} around the opening chose their ways {sorted(found)} "
               f"cycles from it, and none came just before it or none in its cycle took group {GROUP}")

    # The three kinds of withdrawal were reached
    expect(all(delay > quick_delay for delay in delays), f"the withdrawals during the walk opened the group "
           f"{delays} cycles after their writes, not later than the one with no flush pass in flight "
           f"({quick_delay}), so no flush pass was in flight")
    expect(busy_delay > max(delays), f"the withdrawal under a burst of reads opened the group {busy_delay} cycles "
           f"after its write, no later than those without ({delays}), so the flush pass on offer did not wait")
    await finish(env)


@cocotb.test()
async def power_up_opens_after_delay(dut):
    """Group 3 goes OFF and is powered up with PWR_UP_DELAY 8 and then 0, while copy-backs to the eight
    sets go out around the opening. The group must open PWR_UP_DELAY cycles after sram_pwr_o shows it
    ON. The scoreboard checks the copy-backs, the arrays are compared after each power-up, and memory
    at the end."""
    env = await start(dut, watchdog=300_000)
    expect(env.monitor is not None, "the way groups' openings come from the pass monitor, which this build lacks")
    timeline = Timeline(env)
    tasks = [cocotb.start_soon(place_lines(env, slc_set, 0x5100)) for slc_set in TARGETS]
    for task in tasks:
        await task
    await env.drain()

    # The first cycle in which sram_pwr_o shows the group other than OFF, in the same sampling as the
    # monitor's events
    powered = []
    sample = env._sample_group_power

    def sampled():
        value = value_of(env.dut.sram_pwr_o)
        state = None if value is None else (value >> (2 * GROUP)) & 3
        if state is not None and state != P["PWR_OFF"] and env.groups_off >> GROUP & 1:
            powered.append(env.cycle)
        sample()

    env._sample_group_power = sampled

    seen = []
    for number, delay in enumerate((8, 0)):
        await env.apb.write(env.regs.SHN_PWR_UP_DELAY, delay)
        await set_off_req(env, 1 << GROUP)
        await wait_group_state(env, GROUP, off=1, limit=20_000)
        await env.drain()
        copy_backs = await take_lines(env, target_lines(env, 0x5300 + number), 0)
        _, sent = await write_around_fills(env, 0, copy_backs, [delay - 8 + 2 * index for index in range(8)], 20)
        await env.wait_done(sent, limit=10_000)
        await env.drain()
        expect(arrays_status(env) == "checked", "SLC and SF contents were not compared")
        for since, way in outcomes(timeline, timeline.opened[-1], sent):
            expect(since >= 0 or way_group(way) != GROUP, f"a fill that chose its way {-since} cycles before the "
                   f"group opened took way {way}")
        # The monitor reports an opening two cycles after the cycle in which the group opened
        seen.append((delay, powered[-1], timeline.opened[-1] - MONITOR_OPEN_LAG))
    await finish(env)

    env.log.info("PWR_UP_DELAY, cycle sram_pwr_o showed ON, cycle the group opened: " + ", ".join(map(str, seen)))
    for delay, on_cycle, open_cycle in seen:
        expect(open_cycle - on_cycle == delay, f"with PWR_UP_DELAY {delay} the group opened {open_cycle - on_cycle} "
               f"cycles after sram_pwr_o showed it ON")
