"""Ways that passes lock, each met by a victim choice in the same set while the lock is held."""

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from hnf_atomics import operand_enables
from hnf_common import ST_SC, ST_UC, expect, finish, own_line, put_in_slc, read_rows, set_way_mask, start, step
from hnf_flits import PKG
from hnf_scoreboard import LOCK_LAG

RPL_NONE = PKG.enums["shn_replay_e"]["RPL_NONE"]

# SLC ways: the holder's line sits in LOCKED_WAY, and OTHER_WAY is the next candidate
LOCKED_WAY = 4
OTHER_WAY = 9
# Partitions: PLACE puts a setup line into one way, BOTH lets the victim choose between the two
# ways, and LOCKED_ONLY can take the locked way alone
PLACE = 1
BOTH = 2
LOCKED_ONLY = 3
IO = 32
HOLD_LIMIT = 400
WAIT_LIMIT = 3_000


class PassLog:
    """Every pass result (replays included) and every retirement, by tracker."""

    def __init__(self, env):
        self.env = env
        monitor = env.dut.u_pass_monitor
        self.res_ok = monitor.res_ok_i
        self.res_trk = monitor.res_trk_i
        self.res_replay = monitor.res_replay_i
        self.retire = monitor.retire_o
        self.results = []
        self.retires = []
        self.running = True
        cocotb.start_soon(self._run())

    async def _run(self):
        while self.running:
            await ReadOnly()
            if int(self.res_ok.value):
                self.results.append((self.env.cycle, int(self.res_trk.value), int(self.res_replay.value)))
            retired = int(self.retire.value)
            trk = 0
            while retired:
                if retired & 1:
                    self.retires.append((self.env.cycle, trk))
                retired >>= 1
                trk += 1
            await RisingEdge(self.env.clock)

    def taken(self, trk, since):
        """Cycle of the tracker's first result without a replay at or after since, or None."""
        for cycle, other, replay in self.results:
            if other == trk and cycle >= since and replay == RPL_NONE:
                return cycle
        return None

    def replays(self, trk, since, until=None):
        return [cycle for cycle, other, replay in self.results
                if other == trk and replay != RPL_NONE and cycle >= since and (until is None or cycle <= until)]

    def retired(self, trk, since):
        return next((cycle for cycle, other in self.retires if other == trk and cycle >= since), None)

    def last_pass(self, trk, since, until):
        """Cycle of the tracker's last result without a replay in [since, until], its completing pass."""
        taken = [cycle for cycle, other, replay in self.results
                 if other == trk and since <= cycle <= until and replay == RPL_NONE]
        return taken[-1] if taken else None


async def wait_until(env, condition, limit, text):
    begin = env.cycle
    while not condition():
        expect(env.cycle - begin < limit, f"{text} not seen within {limit} cycles; {env.outstanding_summary()}")
        await RisingEdge(env.clock)


def tracker_of(txn):
    return getattr(txn, "tracker", None)


def slc_lines(env, slc_set, count, tag_base, avoid_sf=()):
    """Lines of one SLC set whose SF sets differ from each other and from avoid_sf."""
    geo = env.model.geo
    found = []
    used = set(avoid_sf)
    tag = tag_base
    while len(found) < count:
        line = geo.slc_line(slc_set, tag)
        if geo.sf_set(line) not in used:
            used.add(geo.sf_set(line))
            found.append(line << 6)
        tag += 1
    return found


def ram_way(env, addr):
    """Way of the SLC set whose RAM row holds the line, or None."""
    geo = env.model.geo
    line = addr >> 6
    slc_set = geo.slc_set(line)
    row = read_rows(env, "slc", [slc_set])[slc_set]
    expect(row is not None, f"SLC set {slc_set:#x} reads unknown from the tag RAM")
    ways = [way for way, entry in enumerate(row) if entry[0] and entry[2] == geo.slc_tag(line)]
    return ways[0] if ways else None


def ram_sf_way(env, addr):
    geo = env.model.geo
    line = addr >> 6
    sf_set = geo.sf_set(line)
    row = read_rows(env, "sf", [sf_set])[sf_set]
    expect(row is not None, f"SF set {sf_set:#x} reads unknown from the SF RAM")
    ways = [way for way, entry in enumerate(row) if entry[0] and entry[1] == geo.sf_tag(line)]
    return ways[0] if ways else None


async def place(env, addr, way, dirty, keeper):
    """Leave the line in one way of its SLC set, with no cluster holding it."""
    await set_way_mask(env, PLACE, 1 << way)
    await put_in_slc(env, addr, dirty, keeper=keeper, part_id=PLACE)
    expect(env.model.slc.lookup(addr >> 6)[1] == way, f"setup: {addr:#x} did not land in way {way}")


async def make_young(env, addr):
    """A ReadOnce served from the SLC sets the line's RRIP value to 0, so the locked way, at 0 or
    more, is the rule's victim over OTHER_WAY whenever it is a candidate."""
    await step(env, IO, "ReadOnce", addr)
    slc_set, way = env.model.slc.lookup(addr >> 6)
    expect(env.model.slc.row(slc_set)[way].rrip == 0, f"setup: {addr:#x} is not at RRIP 0")


async def slc_set_up(env, slc_set, tag_base=0x300, avoid_sf=()):
    """The usual SLC scene: OTHER_WAY holds a young clean line, the partitions' masks are set, and two
    clusters own the lines of the two copy-backs that will choose victims. Returns those lines."""
    other, first, second = slc_lines(env, slc_set, 3, tag_base, avoid_sf)
    await place(env, other, OTHER_WAY, dirty=False, keeper=28)
    await make_young(env, other)
    await set_way_mask(env, BOTH, 1 << LOCKED_WAY | 1 << OTHER_WAY)
    await set_way_mask(env, LOCKED_ONLY, 1 << LOCKED_WAY)
    await own_line(env, 26, first)
    await own_line(env, 27, second)
    return other, first, second


def unlocked_choice(env, addr):
    """The way the replacement rule would give a copy-back of addr in partition BOTH if no tracker
    locked a way, without ageing the model's row."""
    model = env.model
    slc_set = model.geo.slc_set(addr >> 6)
    row = model.slc.row(slc_set)
    candidates = model.slc.candidates(slc_set, model.cfg.way_masks[BOTH], 0, model.cfg.group_on)
    invalid = [way for way in candidates if not row[way].valid]
    if invalid:
        return invalid[0]
    oldest = max(row[way].rrip for way in candidates)
    return next(way for way in candidates if row[way].rrip == oldest)


def copy_back(env, cluster, addr, part_id):
    return env.requesters[cluster].request("WriteBackFull", addr, part_id=part_id)


async def victim_while_held(env, log, addr, cluster, holder):
    """The copy-back of addr must be decided in its first pass, with the locked way skipped."""
    expect(unlocked_choice(env, addr) == LOCKED_WAY, f"setup: without locks the victim would not be way "
           f"{LOCKED_WAY}, so the test could not tell a missing lock")
    txn = copy_back(env, cluster, addr, BOTH)
    since = env.cycle
    await wait_until(env, lambda: tracker_of(txn) is not None, HOLD_LIMIT, f"a tracker for {txn}")
    trk = tracker_of(txn)
    await wait_until(env, lambda: log.taken(trk, since) is not None or len(log.replays(trk, since)) > 8,
                     HOLD_LIMIT, f"the deciding pass of {txn}")
    replays = log.replays(trk, since)
    expect(not replays, f"{txn} replayed {len(replays)} times while {holder} held way {LOCKED_WAY}, but a "
           f"locked way is no candidate, so way {OTHER_WAY} must be taken at once")
    await env.wait_done([txn], limit=WAIT_LIMIT)
    check_way(env, txn, OTHER_WAY, f"while {holder} held way {LOCKED_WAY}")
    return txn


def check_way(env, txn, way, when):
    plan = env.scoreboard.plans[txn]
    expect(plan.fill is not None and plan.fill[2] == way, f"the model placed {txn} as {plan.fill} {when}, "
           f"expected way {way}, so the setup is wrong")
    got = ram_way(env, txn.addr)
    expect(got == way, f"{txn} is in way {got} of the tag RAM {when}, expected way {way}")


async def victim_after(env, log, addr, cluster, trk, since, holder):
    """Once the holder has retired and its locks are gone, the locked way is taken."""
    await wait_until(env, lambda: log.retired(trk, since) is not None, WAIT_LIMIT, f"retirement of {holder}")
    await env.wait_cycles(LOCK_LAG + 1)
    txn = copy_back(env, cluster, addr, LOCKED_ONLY)
    await env.wait_done([txn], limit=WAIT_LIMIT)
    check_way(env, txn, LOCKED_WAY, f"after {holder} retired")
    return txn


async def victim_in_window(env, log, addr, cluster, holder, trk, since, release):
    """The holder locks the way only from its completing pass, which comes soon before it retires. The
    copy-back replays on the holder's line until then, and its first pass after the completing pass
    must skip the way."""
    expect(unlocked_choice(env, addr) == LOCKED_WAY, f"setup: without locks the victim would not be way "
           f"{LOCKED_WAY}, so the test could not tell a missing lock")
    txn = copy_back(env, cluster, addr, BOTH)
    await wait_until(env, lambda: tracker_of(txn) is not None, HOLD_LIMIT, f"a tracker for {txn}")
    victim_trk = tracker_of(txn)
    await wait_until(env, lambda: len(log.replays(victim_trk, since)) >= 4, HOLD_LIMIT,
                     f"replays of {txn} on the line of {holder}")
    expect(log.taken(victim_trk, since) is None, f"{txn} was decided while {holder} held its line undecided")
    release()
    await wait_until(env, lambda: log.taken(victim_trk, since) is not None, WAIT_LIMIT, f"the deciding pass of {txn}")
    await wait_until(env, lambda: log.retired(trk, since) is not None, WAIT_LIMIT, f"retirement of {holder}")
    decided = log.taken(victim_trk, since)
    retired = log.retired(trk, since)
    completed = log.last_pass(trk, since, retired)
    env.log.info(f"{holder}: completing pass at {completed}, retired at {retired}; {txn} decided at {decided}")
    expect(completed is not None and completed < decided <= retired + LOCK_LAG,
           f"{txn} was decided at cycle {decided}, outside the lock of {holder} (completing pass at {completed}, "
           f"retired at {retired}), so the way was not left locked for it")
    await env.wait_done([txn], limit=WAIT_LIMIT)
    check_way(env, txn, OTHER_WAY, f"while {holder} held way {LOCKED_WAY} from its completing pass")
    return txn


@cocotb.test()
async def write_back_ptl_merge_locks_way(dut):
    """WriteBackPtl, deciding and completing (design review row 58). L is dirty in LOCKED_WAY beside its owner's newer UD
    copy, and the owner's WriteBackPtl hits it with its data held. The deciding pass locks the way, so
    a copy-back that would take it must take OTHER_WAY at once. Once the merge is in and the
    WriteBackPtl has retired, the way is free again."""
    env = await start(dut, dmt=True, dct=True)
    log = PassLog(env)
    slc_set = 0x0D
    line_addr = slc_lines(env, slc_set, 1, 0x200)[0]
    owner = 8
    await set_way_mask(env, PLACE, 1 << LOCKED_WAY)
    await own_line(env, owner, line_addr)
    await step(env, owner, "WriteCleanFull", line_addr, part_id=PLACE)
    expect(env.model.slc.lookup(line_addr >> 6)[1] == LOCKED_WAY, "setup: L is not in the locked way")
    agent = env.requesters[owner]
    expect(agent.store(line_addr >> 6, env.rng.getrandbits(512)), "setup: the owner lost L")
    _, first, second = await slc_set_up(env, slc_set, avoid_sf=[env.model.geo.sf_set(line_addr >> 6)])

    agent.hold_data = True
    since = env.cycle
    holder = agent.request("WriteBackPtl", line_addr, be=0x0000_FFFF_0000_FF00)
    await wait_until(env, lambda: holder in env.scoreboard.plans and agent.held_data, HOLD_LIMIT,
                     f"CompDBIDResp of {holder}")
    trk = tracker_of(holder)
    # The tracker's earlier request may retire after since, so its own retirement is looked for
    # only from its CompDBIDResp on
    held_from = env.cycle

    await victim_while_held(env, log, first, 26, holder)
    expect(log.retired(trk, held_from) is None, f"{holder} retired with its data held")
    agent.hold_data = False
    agent.release_data()
    await env.wait_done([holder], limit=WAIT_LIMIT)
    expect(env.scoreboard.plans[holder].copy_back_result == "merged", f"setup: {holder} did not merge into L")
    await victim_after(env, log, second, 27, trk, held_from, holder)
    log.running = False
    await finish(env)


@cocotb.test()
async def back_invalidation_dirty_write_locks_way(dut):
    """Back-invalidation, completing (design review rows 57 to 62). L is dirty in LOCKED_WAY after WriteCleanFull
    and dirty again in its owner, and a read of a new line takes L's SF entry. The owner's answer is
    held, so a copy-back that would take the way replays on L. Once the answer's data is written into
    the way, the copy-back must take OTHER_WAY until the back-invalidation retires."""
    env = await start(dut, dmt=True, dct=True)
    log = PassLog(env)
    geo = env.model.geo
    slc_set = 0x15
    line_addr = slc_lines(env, slc_set, 1, 0x200)[0]
    sf_set = geo.sf_set(line_addr >> 6)
    owner = 8
    await set_way_mask(env, PLACE, 1 << LOCKED_WAY)
    await own_line(env, owner, line_addr)
    await step(env, owner, "WriteCleanFull", line_addr, part_id=PLACE)
    expect(env.model.slc.lookup(line_addr >> 6)[1] == LOCKED_WAY, "setup: L is not in the locked way")
    agent = env.requesters[owner]
    expect(agent.store(line_addr >> 6, env.rng.getrandbits(512)), "setup: the owner lost L")
    _, first, second = await slc_set_up(env, slc_set, avoid_sf=[sf_set])

    # The SF set fills behind L, which keeps the one clear NRU bit
    fillers = [geo.sf_line(sf_set, tag) << 6 for tag in range(0x900, 0x9FF)
               if geo.slc_set(geo.sf_line(sf_set, tag)) != slc_set][:16]
    for index, addr in enumerate(fillers[:15]):
        await step(env, 10 + index, "ReadClean", addr)
    expect(env.model.sf.choose_victim(sf_set) == env.model.sf.lookup(line_addr >> 6)[1],
           "setup: L's entry is not the SF victim")

    agent.hold_snoops = True
    since = env.cycle
    reader = env.requesters[30].read("ReadShared", fillers[15])
    await wait_until(env, lambda: agent.held_snoops, HOLD_LIMIT, "the back-invalidation's snoop of L")
    back_inv = env.scoreboard.back_invs[line_addr >> 6][-1]
    await wait_until(env, lambda: getattr(back_inv, "tracker", None) is not None, HOLD_LIMIT,
                     "the back-invalidation's tracker")

    def release():
        agent.hold_snoops = False
        agent.release_snoops()

    holder = f"the back-invalidation of {line_addr:#x} (tracker {back_inv.tracker})"
    await victim_in_window(env, log, first, 26, holder, back_inv.tracker, since, release)
    await victim_after(env, log, second, 27, back_inv.tracker, since, holder)
    await env.wait_done([reader], limit=WAIT_LIMIT)
    log.running = False
    await finish(env)


async def sf_scene(env, sf_set, owner):
    """A full SF set: A (held UD by owner) in way 0, B in way 1, and lines in ways 2 to 15 each read
    again by a second cluster whose CompAck is held, so that those ways stay locked. The NRU bits end
    set in ways 0 and 1 only."""
    geo = env.model.geo
    lines = [geo.sf_line(sf_set, 0x400 + index) << 6 for index in range(18)]
    a, b, others, first, second = lines[0], lines[1], lines[2:16], lines[16], lines[17]
    toucher = 31
    await own_line(env, owner, a)
    await step(env, 2, "ReadClean", b)
    for index, addr in enumerate(others):
        await step(env, 3 + index, "ReadClean", addr)
    holds = []
    for index, addr in enumerate(others):
        agent = env.requesters[16 + index]
        agent.hold_acks = True
        txn = agent.read("ReadShared", addr)
        await wait_until(env, lambda: txn.held_ack is not None, WAIT_LIMIT, f"CompData of {txn}")
        holds.append(agent)
    for addr in (a, b, a):
        txn = env.requesters[toucher].request("Evict", addr)
        await env.wait_done([txn], limit=WAIT_LIMIT)
    row = env.model.sf.row(sf_set)
    nru = [entry.nru for entry in row]
    expect(nru == [1, 1] + [0] * 14 and all(entry.valid for entry in row),
           f"setup: SF set {sf_set:#x} NRU bits are {nru}")
    held = (1 << 16) - 4
    expect(env.model.sf.choose_victim(sf_set, held) == 0 and env.model.sf.choose_victim(sf_set, held | 1) == 1,
           "setup: the SF victim does not turn on the lock of way 0")
    return a, b, first, second, holds


async def sf_way_held(env, log, sf_set, owner, make_holder):
    """The victim of a new entry in the full set: way 1 while the holder locks way 0, way 0 after."""
    a, b, first, second, holds = await sf_scene(env, sf_set, owner)
    holder_agent, holder = make_holder(a)
    since = env.cycle
    await wait_until(env, lambda: holder in env.scoreboard.plans and holder_agent.held_data, HOLD_LIMIT,
                     f"CompDBIDResp of {holder}")
    trk = tracker_of(holder)
    # The last Evict of the scene can retire from the same tracker after since
    held_from = env.cycle

    reader = env.requesters[0].read("ReadShared", first)
    await wait_until(env, lambda: tracker_of(reader) is not None, HOLD_LIMIT, f"a tracker for {reader}")
    reader_trk = tracker_of(reader)
    await wait_until(env, lambda: log.taken(reader_trk, since) is not None or len(log.replays(reader_trk, since)) > 8,
                     HOLD_LIMIT, f"the deciding pass of {reader}")
    replays = log.replays(reader_trk, since)
    expect(not replays, f"{reader} replayed {len(replays)} times while {holder} held SF way 0, but every "
           f"unlocked way has its NRU bit set, so way 1 must be taken at once")
    # The scoreboard may take the pass result in a later step of the cycle than the pass log
    await wait_until(env, lambda: reader in env.scoreboard.plans, HOLD_LIMIT, f"the model's pass of {reader}")
    plan = env.scoreboard.plans[reader]
    expect(plan.sf_way == 1 and plan.back_inv is not None and plan.back_inv.line == b >> 6,
           f"the model gave {reader} SF way {plan.sf_way}, so the setup is wrong")
    await env.wait_done([reader], limit=WAIT_LIMIT)
    expect(ram_sf_way(env, first) == 1, f"{reader} is in SF way {ram_sf_way(env, first)}, expected way 1")

    holder_agent.hold_data = False
    holder_agent.release_data()
    await wait_until(env, lambda: log.retired(trk, held_from) is not None, WAIT_LIMIT, f"retirement of {holder}")
    await env.wait_cycles(LOCK_LAG + 1)
    later = env.requesters[1].read("ReadShared", second)
    await env.wait_done([later, holder], limit=WAIT_LIMIT)
    plan = env.scoreboard.plans[later]
    expect(plan.sf_way == 0, f"the model gave {later} SF way {plan.sf_way} after {holder} retired, expected 0")
    expect(ram_sf_way(env, second) == 0, f"{later} is in SF way {ram_sf_way(env, second)}, expected way 0")
    for agent in holds:
        agent.hold_acks = False
        agent.release_acks()


@cocotb.test()
async def write_clean_full_locks_sf_way(dut):
    """WriteBackFull, WriteCleanFull, WriteEvictFull, deciding: SF entry of a WriteCleanFull (design review
    rows 57 to 62). The owner's WriteCleanFull finds its entry with the NRU bit already set and leaves it
    unchanged. With its data held, a read of a new line must take SF way 1 and not way 0."""
    env = await start(dut, dmt=True, dct=True)
    log = PassLog(env)
    owner = env.requesters[1]

    def make_holder(addr):
        owner.hold_data = True
        return owner, owner.request("WriteCleanFull", addr)

    await sf_way_held(env, log, 0x2A, 1, make_holder)
    log.running = False
    await finish(env)


@cocotb.test()
async def copy_back_not_in_entry_locks_sf_way(dut):
    """WriteBackFull, WriteCleanFull, WriteEvictFull, deciding: SF entry when R is not present (design
    review rows 57 to 62). A WriteBackFull of A from a cluster that is not in A's entry leaves the entry
    as it was, its NRU bit already set. With its data held, a read of a new line must take SF way 1
    and not way 0."""
    env = await start(dut, dmt=True, dct=True)
    log = PassLog(env)
    stranger = env.requesters[31]

    def make_holder(addr):
        stranger.hold_data = True
        return stranger, stranger.request("WriteBackFull", addr)

    await sf_way_held(env, log, 0x3C, 1, make_holder)
    log.running = False
    await finish(env)


@cocotb.test()
async def read_unique_clean_drop_locks_way(dut):
    """ReadUnique, deciding, when the line is discarded in the pass (design review rows 57 to 62). L is clean in
    LOCKED_WAY and no cluster holds it, so a ReadUnique takes it from the SLC and drops it. While its
    CompAck is held the way is invalid but locked, and a copy-back must take OTHER_WAY."""
    env = await start(dut, dmt=True, dct=True)
    log = PassLog(env)
    slc_set = 0x22
    line_addr = slc_lines(env, slc_set, 1, 0x200)[0]
    await place(env, line_addr, LOCKED_WAY, dirty=False, keeper=8)
    _, first, second = await slc_set_up(env, slc_set, avoid_sf=[env.model.geo.sf_set(line_addr >> 6)])

    agent = env.requesters[9]
    agent.hold_acks = True
    since = env.cycle
    holder = agent.read("ReadUnique", line_addr)
    await wait_until(env, lambda: holder.held_ack is not None, WAIT_LIMIT, f"CompData of {holder}")
    expect(env.model.slc.lookup(line_addr >> 6)[1] is None, "setup: the model did not drop L")
    trk = tracker_of(holder)

    await victim_while_held(env, log, first, 26, holder)
    agent.hold_acks = False
    agent.release_acks()
    await victim_after(env, log, second, 27, trk, since, holder)
    log.running = False
    await finish(env)


@cocotb.test()
async def clean_unique_dirty_hit_locks_way(dut):
    """CleanUnique granted UC, deciding (design review rows 57 to 62). L is dirty in LOCKED_WAY and shared by two
    clusters. One asks CleanUnique, and the other's snoop answer is held. The way is locked from the
    deciding pass, so a copy-back must take OTHER_WAY without a replay."""
    env = await start(dut, dmt=True, dct=True)
    log = PassLog(env)
    slc_set = 0x2E
    line_addr = slc_lines(env, slc_set, 1, 0x200)[0]
    await place(env, line_addr, LOCKED_WAY, dirty=True, keeper=8)
    _, first, second = await slc_set_up(env, slc_set, avoid_sf=[env.model.geo.sf_set(line_addr >> 6)])
    await step(env, 9, "ReadShared", line_addr)
    await step(env, 10, "ReadShared", line_addr)
    expect(env.requesters[9].state(line_addr >> 6) == ST_SC, "setup: cluster 9 does not share L")

    sharer = env.requesters[10]
    sharer.hold_snoops = True
    since = env.cycle
    holder = env.requesters[9].request("CleanUnique", line_addr)
    await wait_until(env, lambda: sharer.held_snoops, HOLD_LIMIT, f"the snoop of {holder}")
    expect(env.scoreboard.plans[holder].grant == ST_UC, "setup: the model does not grant UC")
    trk = tracker_of(holder)

    await victim_while_held(env, log, first, 26, holder)
    sharer.hold_snoops = False
    sharer.release_snoops()
    await victim_after(env, log, second, 27, trk, since, holder)
    log.running = False
    await finish(env)


@cocotb.test()
async def stash_decline_keeps_locked_way(dut):
    """Stashing write, completing, when a decline keeps a line that missed (design review rows 57 to 62). The
    stash's partition can take LOCKED_WAY alone, and the target declines. The completing pass
    allocates the way, and a copy-back whose deciding pass comes before the stash retires must take
    OTHER_WAY. The completing pass is not held, so the copy-back is sent at a range of delays after
    the decline, one SLC set each, and at least one of them must be decided inside the lock."""
    env = await start(dut, dmt=True, dct=True)
    log = PassLog(env)
    target = env.requesters[12]
    target.stash_accept = 0.0
    inside = []
    for offset in range(0, 24, 2):
        slc_set = 0x30 + offset // 2
        line_addr = slc_lines(env, slc_set, 1, 0x200)[0]
        _, first, second = await slc_set_up(env, slc_set, avoid_sf=[env.model.geo.sf_set(line_addr >> 6)])
        await set_way_mask(env, PLACE, 1 << LOCKED_WAY)
        target.hold_snoops = True
        since = env.cycle
        holder = env.requesters[IO].request("WriteUniqueFullStash", line_addr, data=env.rng.getrandbits(512),
                                            stash_nid=12, part_id=PLACE)
        await wait_until(env, lambda: target.held_snoops, HOLD_LIMIT, f"SnpStash of {holder}")
        trk = tracker_of(holder)
        target.hold_snoops = False
        target.release_snoops()
        await env.wait_cycles(offset)
        expect(unlocked_choice(env, first) == LOCKED_WAY, f"setup: without locks the victim would not be way "
               f"{LOCKED_WAY}, so the test could not tell a missing lock")
        victim = copy_back(env, 26, first, BOTH)
        await env.wait_done([victim, holder], limit=WAIT_LIMIT)
        await wait_until(env, lambda: log.retired(trk, since) is not None, WAIT_LIMIT, f"retirement of {holder}")
        decided = log.taken(tracker_of(victim), since)
        retired = log.retired(trk, since)
        completed = log.last_pass(trk, since, retired)
        env.log.info(f"offset {offset}: {holder} completing pass at {completed}, retired at {retired}; "
                     f"{victim} decided at {decided}")
        if completed is not None and completed < decided <= retired + LOCK_LAG:
            inside.append(offset)
            check_way(env, victim, OTHER_WAY, f"while {holder} held way {LOCKED_WAY} from its completing pass")
            expect(env.model.slc.lookup(line_addr >> 6)[1] == LOCKED_WAY, "the model did not keep the stash line")
            await env.drain()
            await victim_after(env, log, second, 27, trk, since, holder)
        await env.drain()
    expect(inside, "no copy-back was decided between the stash's completing pass and its retirement, so the "
           "lock was never met")
    log.running = False
    await finish(env)


@cocotb.test()
async def atomic_miss_allocation_locks_way(dut):
    """Atomic, completing, when the result misses (design review rows 57 to 62). An AtomicLoad of a line that is
    in neither array allocates LOCKED_WAY for its result, and its CompAck is held. A copy-back must
    take OTHER_WAY without a replay."""
    env = await start(dut, dmt=True, dct=True)
    log = PassLog(env)
    slc_set = 0x1B
    line_addr = slc_lines(env, slc_set, 1, 0x200)[0]
    _, first, second = await slc_set_up(env, slc_set, avoid_sf=[env.model.geo.sf_set(line_addr >> 6)])
    await set_way_mask(env, PLACE, 1 << LOCKED_WAY)

    agent = env.requesters[IO]
    agent.hold_acks = True
    since = env.cycle
    size = 3
    enables = operand_enables("AtomicLoad", size, line_addr)
    operand = sum(0xFF << (8 * byte) for byte in range(64) if enables >> byte & 1) & env.rng.getrandbits(512)
    holder = agent.request("AtomicLoad", line_addr, data=operand, size=size, atomic_op=0, be=enables,
                           part_id=PLACE)
    await wait_until(env, lambda: holder.held_ack is not None, WAIT_LIMIT, f"CompData of {holder}")
    expect(env.model.slc.lookup(line_addr >> 6)[1] == LOCKED_WAY, "setup: the result is not in the locked way")
    trk = tracker_of(holder)

    await victim_while_held(env, log, first, 26, holder)
    agent.hold_acks = False
    agent.release_acks()
    await victim_after(env, log, second, 27, trk, since, holder)
    log.running = False
    await finish(env)
