"""Back-invalidations waiting for the kept write-back queue entry beside older replaying copy-backs."""

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from hnf_common import expect, finish, start
from hnf_flits import PKG
from test_wbq_bound import (HELD_NODE, N_WBQ, QUIET, READ_NODES, SETUP_CREDITS, TURN_CYCLES, WAIT_BOUND,
                            QueueProbe, back_inv_lines, fill_queue, lines_on_nodes, own_dirty, wait_until)

REPLAYS = PKG.enums["shn_replay_e"]
RPL_NONE = REPLAYS["RPL_NONE"]
QUEUE_REPLAYS = (REPLAYS["RPL_WBQ_FULL"], REPLAYS["RPL_WBQ_HIT"])
TRK_BACK_INV = PKG.enums["shn_trk_kind_e"]["TRK_BACK_INV"]

# SF sets of the back-invalidations' dirty holders, and SLC sets full of dirty victims for the copy-backs
VICTIM_SETS = (0x11, 0x2A, 0x47, 0x6C)
READS_PER_SET = 3
COPY_BACK_SETS = (0x1C, 0x3A)
COPY_BACKS_PER_SET = 12
# Only two copy-backs go ahead of the reads. With three replaying on the kept entry, no younger
# tracker was given a pass in 2,000 cycles, so no read could make a back-invalidation.
OLDER_COPY_BACKS = 2
FILL_TAG = 0x7000
COPY_BACK_TAG = 0x3000

# The scenario counts as reached with this many queue replays of other trackers while at least
# LEAST_WAITING back-invalidations waited, and with at least one from a tracker older than the
# turn's holder in a cycle of the turn with a free entry
LEAST_REPLAYS = 100
LEAST_OLDER_REPLAYS = 1
LEAST_WAITING = 6
SINGLE_CREDITS = 8
CREDIT_GAP = 50
RELEASE_LIMIT = 20_000


class WaitProbe:
    """Follows the waiting back-invalidations, the turns and every replay, cycle by cycle.

    We read the inputs of the testbench's kept-entry check and of the pass monitor, and count turns
    and waits as the check does, in cycles in which the queue is not full."""

    def __init__(self, env):
        self.env = env
        check = env.dut.u_wbq_check
        monitor = env.dut.u_pass_monitor
        self.bi_wait = check.bi_wait_i
        self.turn_valid = check.turn_valid_i
        self.turn = check.turn_i
        self.full = check.wbq_full_i
        self.res_ok = monitor.res_ok_i
        self.res_trk = monitor.res_trk_i
        self.res_replay = monitor.res_replay_i
        self.alloc_valid = monitor.alloc_valid_o
        self.alloc_trk = monitor.alloc_trk_o
        self.alloc_kind = monitor.alloc_kind_o
        self.age = {}
        self.kind = {}
        self.allocations = 0
        self.released = False
        self.full_cycles = 0
        self.full_at = set()
        self.waiting_most = 0
        self.waits = {}
        self.finished_waits = []
        self.turn_holder = None
        self.turn_free = 0
        self.turn_older_replays = 0
        self.turn_released = False
        self.turns = []
        self.replays = []
        self.any_replays = {}
        self.running = True
        cocotb.start_soon(self._run())

    async def _run(self):
        while self.running:
            await ReadOnly()
            self._sample()
            await RisingEdge(self.env.clock)

    def _sample(self):
        cycle = self.env.cycle
        bi_wait = int(self.bi_wait.value)
        full = int(self.full.value)
        waiting = bin(bi_wait).count("1")
        self.full_cycles += full
        if full:
            self.full_at.add(cycle)
        self.waiting_most = max(self.waiting_most, waiting)

        # Tracker ages
        if int(self.alloc_valid.value):
            trk = int(self.alloc_trk.value)
            self.age[trk] = self.allocations
            self.kind[trk] = int(self.alloc_kind.value)
            self.allocations += 1

        # Replays of other kinds
        holder = self.turn_holder
        if int(self.res_ok.value):
            trk = int(self.res_trk.value)
            replay = int(self.res_replay.value)
            if replay != RPL_NONE:
                self.any_replays[replay] = self.any_replays.get(replay, 0) + 1
            if replay in QUEUE_REPLAYS and self.kind.get(trk) != TRK_BACK_INV:
                older = holder is not None and self.age.get(trk, -1) < self.age.get(holder, -1)
                self.replays.append((cycle, trk, replay, waiting, older, self.released))
                if older and self.released and not full:
                    self.turn_older_replays += 1

        # Waits, counted in cycles with a free entry
        for trk in range(64):
            if bi_wait >> trk & 1:
                wait = self.waits.setdefault(trk, {"start": cycle, "free": 0})
                wait["free"] += 0 if full else 1
            elif trk in self.waits:
                wait = self.waits.pop(trk)
                self.finished_waits.append((trk, wait["start"], cycle, wait["free"], self.released))

        # Turns, as the check counts them: a turn ends when its holder no longer waits
        turn_valid = int(self.turn_valid.value)
        turn = int(self.turn.value)
        live = turn_valid and bi_wait >> turn & 1
        if holder is not None and (not live or turn != holder):
            self.turns.append((holder, self.turn_free, self.turn_older_replays, self.turn_released))
            self.turn_holder = None
        if live and self.turn_holder is None:
            self.turn_holder = turn
            self.turn_free = 0
            self.turn_older_replays = 0
            self.turn_released = self.released
        if self.turn_holder is not None and not full:
            self.turn_free += 1


class PortTimes:
    """Cycles of each back-invalidation's memory write of its line, as mem_req_out shows them."""

    def __init__(self, env, number):
        node = env.memory[number]
        self.writes = {}
        original = node.on_req

        def on_req(flit, cycle):
            if flit.opname().startswith("Write"):
                self.writes.setdefault(flit["addr"] >> 6, []).append(cycle)
            original(flit, cycle)
        node.on_req = on_req


async def fill_slc_set_dirty(env, slc_set, tag_base, avoid_sf_sets):
    """Sixteen dirty lines of the held node in one SLC set, with no cluster holding them."""
    geo = env.model.geo
    lines = []
    tag = tag_base
    while len(lines) < 16:
        line = geo.slc_line(slc_set, tag)
        tag += 1
        if env.config.mem_node(line << 6) == HELD_NODE and geo.sf_set(line) not in avoid_sf_sets:
            lines.append(line << 6)
    await own_dirty(env, lines)
    keepers = [env.requesters[index % 30] for index in range(len(lines))]
    copy_backs = [keeper.request("WriteBackFull", addr) for keeper, addr in zip(keepers, lines)]
    await env.wait_done(copy_backs, limit=10_000)
    await env.drain()
    for addr in lines:
        slc, way = env.model.slc.lookup(addr >> 6)
        expect(way is not None and env.model.slc.row(slc)[way].dirty,
               f"the model does not hold {addr:#x} dirty in SLC set {slc_set:#x} after the setup")
    return lines


async def copy_backs_replaying(env, waits, count, limit=2_000):
    """Wait until count trackers other than back-invalidations have replayed on the full queue."""
    begin = env.cycle
    while len({item[1] for item in waits.replays if item[2] == REPLAYS["RPL_WBQ_FULL"]}) < count:
        expect(env.cycle - begin < limit, f"fewer than {count} copy-backs replayed on the kept entry "
               f"within {limit} cycles; replays seen (tracker, reason): "
               f"{sorted({item[1:3] for item in waits.replays})}, all replays by reason: "
               f"{waits.any_replays}; {env.outstanding_summary()}")
        await RisingEdge(env.clock)


def copy_back_lines(env, slc_set, count, tag_base, avoid_sf_sets):
    geo = env.model.geo
    found = []
    tag = tag_base
    while len(found) < count:
        line = geo.slc_line(slc_set, tag)
        tag += 1
        if env.config.mem_node(line << 6) in READ_NODES and geo.sf_set(line) not in avoid_sf_sets:
            found.append(line << 6)
    return found


@cocotb.test()
async def back_invalidations_wait_beside_replaying_copy_backs(dut):
    """Row 63 of the design review (rows 42 and 44 are the same effect from other back-invalidations).

    Memory node 5 keeps its write credit back until the write-back queue is full. Two SLC sets are
    full of dirty lines of node 5, so a WriteBackFull copy-back into them needs an entry for its
    dirty victim at its deciding pass and replays on the kept entry. Two copy-backs arrive first.
    Twelve reads then evict dirty holders from four full SF sets, and the back-invalidations,
    younger than those two, wait for the kept entry in turns. Twenty-two more copy-backs follow.
    Credit then comes back one write at a time for eight writes, so that the kept entry is the only
    free one while the copy-backs replay, and then for good.

    A back-invalidation's wait is counted from the credit's return, or from the cycle in which its
    holder answered the snoop with dirty data if that is later, to the cycle in which its line is
    allocated in the queue (the pipeline's allocation output, as test_wbq_bound reads it). Only
    cycles in which the queue has a free entry are counted, as in the specification, and the
    queue's fullness is read at the input of the testbench's kept-entry check. The cycle in which
    the write of the line leaves on mem_req_out is logged beside it. A turn is counted from the
    same check's inputs, from the cycle in which it names a waiting holder to the cycle in which
    that holder no longer waits. Replays are read at the pass monitor's inputs.

    Every wait must be within 5,120 such cycles and every turn after the credit's return within
    80. The scenario counts as reached only if the queue was full, at least six back-invalidations
    waited at once, at least 100 replays for want of an entry by other trackers came while six or
    more waited, and at least one of them came from a tracker older than the turn's holder in a
    cycle of the turn with a free entry. The scoreboard checks every response and memory's final
    data."""
    env = await start(dut, dmt=True, dct=True)
    probe = QueueProbe(env)
    waits = WaitProbe(env)
    ports = PortTimes(env, HELD_NODE)

    # Dirty victims of the copy-backs in two full SLC sets
    for index, slc_set in enumerate(COPY_BACK_SETS):
        await fill_slc_set_dirty(env, slc_set, FILL_TAG + 0x100 * index, VICTIM_SETS)

    # Dirty holders of every way of four SF sets, all written back to the held node
    dirty = set()
    for sf_set in VICTIM_SETS:
        victims = lines_on_nodes(env, sf_set, [HELD_NODE], 16, 0x2000)
        await own_dirty(env, victims)
        dirty |= {addr >> 6 for addr in victims}
    await env.drain()

    # Clusters holding the copy-back lines dirty
    copy_lines = []
    for index, slc_set in enumerate(COPY_BACK_SETS):
        copy_lines += copy_back_lines(env, slc_set, COPY_BACKS_PER_SET, COPY_BACK_TAG + 0x100 * index,
                                      VICTIM_SETS)
    writers = [env.requesters[index % 30] for index in range(len(copy_lines))]
    await own_dirty(env, copy_lines)
    await env.drain()

    # Fill the queue up to its kept entry
    fill_lines = lines_on_nodes(env, 0x7F, [HELD_NODE], SETUP_CREDITS + N_WBQ - 1, 0x6000)
    writes = await fill_queue(env, probe, fill_lines)
    env.log.info(f"cycle {env.cycle}: write-back queue at one free entry")

    # A few copy-backs first, older than every back-invalidation
    copy_backs = [writer.request("WriteBackFull", addr)
                  for writer, addr in zip(writers[:OLDER_COPY_BACKS], copy_lines[:OLDER_COPY_BACKS])]
    await copy_backs_replaying(env, waits, OLDER_COPY_BACKS)

    # Back-invalidations of dirty lines arrive behind them
    new_lines = []
    for sf_set in VICTIM_SETS:
        new_lines += lines_on_nodes(env, sf_set, READ_NODES, READS_PER_SET, 0x4000)
    reads = [env.requesters[24 + index % 6].read("ReadShared", addr) for index, addr in enumerate(new_lines)]
    count = len(back_inv_lines(env, dirty))
    quiet = 0
    while quiet < QUIET:
        await RisingEdge(env.clock)
        now = len(back_inv_lines(env, dirty))
        quiet = 0 if now != count else quiet + 1
        count = now
    bi_lines = back_inv_lines(env, dirty)
    expect(probe.used() == (1, 1), f"the queue is not full before the credit's return: "
           f"(nearly full, full) = {probe.used()}; {len(bi_lines)} back-invalidations of dirty lines; "
           f"{env.outstanding_summary()}")

    # The other copy-backs, younger than the back-invalidations
    copy_backs += [writer.request("WriteBackFull", addr)
                   for writer, addr in zip(writers[OLDER_COPY_BACKS:], copy_lines[OLDER_COPY_BACKS:])]
    await copy_backs_replaying(env, waits, OLDER_COPY_BACKS + 1)
    await env.wait_cycles(QUIET)
    waiting_now = bin(int(waits.bi_wait.value)).count("1")
    env.log.info(f"cycle {env.cycle}: {len(bi_lines)} back-invalidations of dirty lines, {waiting_now} "
                 f"waiting, {len(waits.replays)} queue replays of other trackers so far")
    expect(waiting_now >= LEAST_WAITING, f"only {waiting_now} back-invalidations wait for an entry, "
           f"not {LEAST_WAITING}; {env.outstanding_summary()}")

    # One write's credit at a time, so that the kept entry is the only free one while the older
    # copy-backs replay on it
    release = env.cycle
    waits.released = True
    for step in range(SINGLE_CREDITS):
        count = len(probe.allocs)
        env.mem_req.held.discard(HELD_NODE)
        await RisingEdge(env.clock)
        env.mem_req.held.add(HELD_NODE)
        await wait_until(env, lambda: len(probe.allocs) > count, 2_000, f"an allocation after single credit {step}")
        await env.wait_cycles(CREDIT_GAP)

    # Credit comes back for good
    env.mem_req.held.discard(HELD_NODE)
    await env.wait_done(writes + copy_backs + reads, limit=RELEASE_LIMIT)
    await env.drain()
    waits.running = False
    probe.running = False

    # Waits of each back-invalidation
    answered = {line: env.scoreboard.back_invs[line][0].answered_cycle for line in bi_lines}
    queued_before = {line for cycle, line, _ in probe.allocs if cycle < release and line in bi_lines}
    results = []
    for line in sorted(bi_lines - queued_before):
        begin = max(release, answered[line] or release)
        taken = [cycle for cycle, queued, _ in probe.allocs if queued == line and cycle >= begin]
        sent = [cycle for cycle in ports.writes.get(line, []) if cycle >= begin]
        expect(taken and sent, f"the back-invalidation of {line:#x} never took an entry or never wrote "
               f"its line to memory")
        free = sum(1 for cycle in range(begin, taken[0]) if cycle not in waits.full_at)
        results.append((line, env.scoreboard.back_invs[line][0].trk, taken[0] - begin, free, sent[0] - begin))
    expect(results, "no back-invalidation waited after the credit's return")
    for line, trk, cycles, free, write in results:
        env.log.info(f"back-invalidation of {line:#x} (tracker {trk}): entry after {cycles} cycles, {free} "
                     f"of them with a free entry, memory write after {write} cycles")

    # Turns and replays seen
    released_turns = [turn for turn in waits.turns if turn[3]]
    replays_in_turns = sum(turn[2] for turn in released_turns)
    replays_waiting = sum(1 for item in waits.replays if item[3] >= LEAST_WAITING)
    longest = max(results, key=lambda item: item[3])
    env.log.info(f"{len(results)} back-invalidations waited after the credit's return: longest {longest[3]} "
                 f"cycles with a free entry (bound {WAIT_BOUND}); {len(released_turns)} turns, longest "
                 f"{max((turn[1] for turn in released_turns), default=0)} (bound {TURN_CYCLES}); "
                 f"{replays_in_turns} queue replays of older trackers in those turns' cycles with a free entry, "
                 f"{replays_waiting} queue replays of other trackers while {LEAST_WAITING} or more waited; at most "
                 f"{waits.waiting_most} waited at once, queue full for {waits.full_cycles} cycles")
    for holder, free, older, _ in released_turns:
        env.log.info(f"turn of tracker {holder}: {free} cycles with a free entry, {older} replays "
                     f"of older trackers")

    sleeps = [item for item in waits.finished_waits if item[4]]
    env.log.info(f"{len(sleeps)} waits ended after the credit's return by the waiting bits, longest "
                 f"{max((item[3] for item in sleeps), default=0)} cycles with a free entry")

    # Scenario reached
    expect(waits.full_cycles > 0, "the write-back queue was never full")
    expect(waits.waiting_most >= LEAST_WAITING, f"at most {waits.waiting_most} back-invalidations "
           f"waited at once, not {LEAST_WAITING}")
    expect(replays_waiting >= LEAST_REPLAYS, f"only {replays_waiting} queue replays of other trackers "
           f"came while {LEAST_WAITING} or more back-invalidations waited, not {LEAST_REPLAYS}")
    expect(replays_in_turns >= LEAST_OLDER_REPLAYS, f"only {replays_in_turns} queue replays of trackers "
           f"older than the turn's holder came in turns with a free entry after credit came back, not "
           f"{LEAST_OLDER_REPLAYS}, so the case was not reached")

    # Bounds
    for holder, free, older, _ in released_turns:
        expect(free <= TURN_CYCLES, f"the turn of tracker {holder} lasted {free} cycles with a free "
               f"entry, over {TURN_CYCLES}, with {older} replays of older trackers in it")
    for line, trk, cycles, free, _ in results:
        expect(free <= WAIT_BOUND, f"the back-invalidation of {line:#x} (tracker {trk}) waited {free} "
               f"cycles with a free entry, over the bound of {WAIT_BOUND}")
    for trk, begin, end, free, _ in sleeps:
        expect(free <= WAIT_BOUND, f"tracker {trk} was marked waiting from cycle {begin} to {end}, "
               f"{free} cycles with a free entry, over the bound of {WAIT_BOUND}")
    await finish(env)
