"""Deciding passes that replay on the line of an older tracker while line buffers run short."""

from cocotb.triggers import RisingEdge

from hnf_agents import Requester
from hnf_atomics import operand_enables
from hnf_common import ST_I, ST_UC, expect, finish, put_in_slc, start, step
from hnf_model import BackInvalidation

STEP_LIMIT = 2_000
DONE_LIMIT = 20_000
SETTLE = 200


async def wait_until(env, condition, limit, text):
    begin = env.cycle
    while not condition():
        expect(env.cycle - begin < limit, f"{text} not seen within {limit} cycles; {env.outstanding_summary()}")
        await RisingEdge(env.clock)


async def bring_up(dut):
    """DMT and DCT on, memory answering in 4 to 30 cycles, and I/O requesters 32 to 49."""
    env = await start(dut, dmt=True, dct=True)
    for nid in range(32, 50):
        if nid not in env.requesters:
            env.requesters[nid] = Requester(env, nid, cache=False)
    for agent in env.requesters.values():
        agent.snoop_delay = (0, 0)
    for memory in env.memory:
        memory.latency = (4, 30)
    return env


class Lines:
    """Line addresses picked so that no two share an SF set unless asked to."""

    def __init__(self, env):
        self.geo = env.model.geo
        self.sf_used = set()
        self.tag = 0x1400

    def take(self, line):
        self.sf_used.add(self.geo.sf_set(line))
        return line << 6

    def next_tag(self):
        self.tag += 1
        expect(self.tag < 0x1400 + 0x10000, "setup: no more lines fit the sets asked for")
        return self.tag - 1

    def in_slc_set(self, slc_set, count, distinct=True):
        found = []
        while len(found) < count:
            line = self.geo.slc_line(slc_set, self.next_tag())
            if self.geo.sf_set(line) not in self.sf_used:
                found.append(self.take(line) if distinct else line << 6)
        return found

    def in_sf_set(self, sf_set, count, avoid_slc):
        found = []
        while len(found) < count:
            line = self.geo.sf_line(sf_set, self.next_tag())
            if self.geo.slc_set(line) not in avoid_slc:
                found.append(line << 6)
        self.sf_used.add(sf_set)
        return found

    def elsewhere(self, avoid_slc, count):
        """Lines of distinct SLC sets outside avoid_slc, and outside the SF sets taken so far. They
        may share SF sets with each other, because lines of one SLC set reach only some SF sets."""
        found = []
        slc_set = 0
        while len(found) < count:
            slc_set = (slc_set + 7) % self.geo.slc_sets
            if slc_set in avoid_slc:
                continue
            avoid_slc = set(avoid_slc) | {slc_set}
            found.extend(self.in_slc_set(slc_set, 1, distinct=False))
        return found


async def own_dirty(env, cluster, addr):
    """The cluster reads the line alone (ReadUnique, UC) and stores to it (UD)."""
    agent = env.requesters[cluster]
    await step(env, cluster, "ReadUnique", addr)
    expect(agent.state(addr >> 6) == ST_UC, f"setup: cluster {cluster} holds {addr:#x} in state "
           f"{agent.state(addr >> 6)}, not UC")
    agent.store(addr >> 6, env.rng.getrandbits(512))


async def young_except(env, lines, old):
    """A ReadOnce hit on every line but old leaves old the only line of the set at RRIP 2."""
    for addr in lines:
        if addr != old:
            await step(env, 32, "ReadOnce", addr)
    slc_set, _ = env.model.slc.lookup(old >> 6)
    row = env.model.slc.row(slc_set)
    values = {env.model.slc.line_of(slc_set, way) << 6: entry.rrip for way, entry in enumerate(row)}
    expect(all(entry.valid for entry in row), f"setup: SLC set {slc_set:#x} is not full: {row}")
    expect(values.get(old) == 2 and all(value == 0 for addr, value in values.items() if addr != old),
           f"setup: SLC set {slc_set:#x} should hold {old:#x} alone at RRIP 2: {row}")


def hold_memory(env, hold=True):
    for memory in env.memory:
        memory.hold = hold


def held_reads(env):
    return sum(memory.held_reads() for memory in env.memory)


def release_memory(env, lines=None):
    if lines is None:
        hold_memory(env, False)
    for memory in env.memory:
        memory.release(lines)


def atomic_store(env, requester, addr):
    be = operand_enables("AtomicStore", 3, addr)
    return env.requesters[requester].request("AtomicStore", addr, data=env.rng.getrandbits(512), be=be, size=3,
                                             atomic_op=1)


def live(env, txn):
    trk = getattr(txn, "tracker", None)
    return trk is not None and env.scoreboard.live.get(trk) is txn


async def all_complete(env, sent, limit=DONE_LIMIT):
    """Every request completes within limit cycles, else the ones left are named by what they lack."""
    begin = env.cycle
    while not all(txn.done.is_set() for txn in sent):
        if env.cycle - begin > limit:
            open_txns = [txn for txn in sent if not txn.done.is_set()]
            lacking = [f"{txn} {'without' if txn.dbid is None else 'after'} "
                       f"{'CompDBIDResp' if txn.opcode.startswith('WriteBack') else 'DBIDResp'}"
                       for txn in open_txns[:6]]
            back_invs = [f"{owner.line << 6:#x}" for owner in env.scoreboard.live.values()
                         if isinstance(owner, BackInvalidation)]
            if back_invs:
                lacking.append(f"back-invalidations of {', '.join(back_invs)} still live")
            raise AssertionError(f"{len(open_txns)} of {len(sent)} requests not complete {limit} cycles after "
                                 f"memory answered everything: " + "; ".join(lacking))
        await RisingEdge(env.clock)
    env.log.info(f"{len(sent)} requests complete {env.cycle - begin} cycles after the release")


async def behind_atomic(env, lines, target, avoid_slc, late_requests):
    """Sixteen atomics hold all 32 line buffers while memory holds their old lines, a WriteUniqueFull
    and then an AtomicStore to target wait for buffers, and late_requests() sends requests whose
    deciding pass finds target as its victim. Every request must complete once memory answers."""
    read_line, write_line, *atomic_lines = lines.elsewhere(avoid_slc, 18)

    # Memory holds, and a DMT read keeps one tracker
    hold_memory(env)
    reader = env.requesters[31].read("ReadShared", read_line)
    await wait_until(env, lambda: held_reads(env) == 1, STEP_LIMIT, f"memory holding the read of {reader}")

    # Sixteen atomics take every buffer
    atomics = [atomic_store(env, 32 + index, addr) for index, addr in enumerate(atomic_lines)]
    await wait_until(env, lambda: all(txn.dbid is not None for txn in atomics) and held_reads(env) == 17,
                     STEP_LIMIT, "DBIDResp and the old-line read of sixteen AtomicStores")
    await env.wait_cycles(SETTLE)

    writer = env.requesters[48].request("WriteUniqueFull", write_line, data=env.rng.getrandbits(512))
    await env.wait_cycles(SETTLE)
    expect(writer.dbid is None, f"setup: {writer} got DBIDResp while the atomics held every line buffer")

    # The read completes and frees its tracker
    release_memory(env, {read_line >> 6})
    await wait_until(env, lambda: reader.done.is_set() and not live(env, reader), STEP_LIMIT,
                     f"completion and retirement of {reader}")

    atomic = atomic_store(env, 49, target)
    await env.wait_cycles(SETTLE)
    expect(atomic.dbid is None, f"setup: {atomic} got DBIDResp while the atomics held every line buffer")

    late = late_requests()
    await env.wait_cycles(SETTLE)
    release_memory(env)
    await all_complete(env, atomics + [reader, writer, atomic] + late)
    await finish(env)


async def copy_backs_behind_atomic(dut, count=31):
    """Write-backs of lines of a full SLC set whose victim is X, the line of the waiting atomic."""
    env = await bring_up(dut)
    geo = env.model.geo
    lines = Lines(env)
    full_set = 0x11 % geo.slc_sets
    slc_lines = lines.in_slc_set(full_set, 16)
    target = slc_lines[5]
    for index, addr in enumerate(slc_lines):
        await put_in_slc(env, addr, dirty=True, keeper=index % 31)
    await young_except(env, slc_lines, target)
    written = lines.in_slc_set(full_set, count)
    for cluster, addr in enumerate(written):
        await own_dirty(env, cluster % 31, addr)

    await behind_atomic(env, lines, target, {full_set}, lambda: [
        env.requesters[cluster % 31].request("WriteBackFull", addr) for cluster, addr in enumerate(written)])


async def full_sf_set(env, lines, holder, first, then=None):
    """The SF set of first filled, with first's entry in way 0 the only one whose NRU bit is clear,
    so that it is the set's victim. then() runs before the set fills. Returns first's SF set."""
    geo = env.model.geo
    sf_set = geo.sf_set(first >> 6)
    await step(env, holder, "ReadShared", first)
    expect(env.requesters[holder].state(first >> 6) == ST_UC, f"setup: cluster {holder} did not get {first:#x} UC")
    if then is not None:
        await then()
    fillers = lines.in_sf_set(sf_set, 15, {geo.slc_set(first >> 6)})
    for index, addr in enumerate(fillers):
        await step(env, index, "ReadShared", addr)
    row = env.model.sf.row(sf_set)
    expect(all(entry.valid for entry in row) and row[0].tag == geo.sf_tag(first >> 6)
           and [entry.nru for entry in row] == [0] + [1] * 15,
           f"setup: SF set {sf_set:#x} should be full with {first:#x} in way 0, its NRU bit alone clear: {row}")
    return sf_set


async def stashes_behind_atomic(dut, count=31):
    """Partial stashing writes of new lines of a full SF set whose victim is the entry of X, the line
    of the waiting atomic."""
    env = await bring_up(dut)
    geo = env.model.geo
    lines = Lines(env)
    target = lines.in_slc_set(0x15 % geo.slc_sets, 1)[0]
    sf_set = await full_sf_set(env, lines, 30, target)
    stash_lines = lines.in_sf_set(sf_set, count, {geo.slc_set(target >> 6)})

    def stashes():
        return [env.requesters[32 + index % 18].request(
            "WriteUniquePtlStash", addr, data=env.rng.getrandbits(512), be=0xFF << (8 * (index % 8)),
            stash_nid=index % 30) for index, addr in enumerate(stash_lines)]

    await behind_atomic(env, lines, target, {geo.slc_set(target >> 6)}, stashes)


def back_invalidation_of(env, line):
    return next((owner for owner in env.scoreboard.live.values()
                 if isinstance(owner, BackInvalidation) and owner.line == line), None)


async def copy_backs_behind_back_invalidation(dut, count=40):
    """A back-invalidation of X, whose SLC copy sits alone at RRIP 2 beside a dirty holder, is made
    while sixteen atomics hold every line buffer and memory holds its answers, and write-backs whose
    SLC victim is X then ask for buffers. The back-invalidation needs one buffer for its snoop data.
    There are more write-backs than buffers, so that every buffer can go to one of them before the
    back-invalidation's turn comes. Every request must complete once memory answers."""
    env = await bring_up(dut)
    geo = env.model.geo
    lines = Lines(env)
    full_set = 0x13 % geo.slc_sets
    holder = 31

    # X first in its SF set, so that its entry is the set's victim, and in the SLC beside its holder
    target = lines.in_slc_set(full_set, 1)[0]

    async def clean_copy():
        await step(env, holder, "WriteCleanFull", target)
        env.requesters[holder].store(target >> 6, env.rng.getrandbits(512))

    sf_set = await full_sf_set(env, lines, holder, target, clean_copy)
    newcomer_line = lines.in_sf_set(sf_set, 1, {full_set})[0]

    others = lines.in_slc_set(full_set, 15)
    for index, addr in enumerate(others):
        await put_in_slc(env, addr, dirty=True, keeper=index % 31)
    await young_except(env, others + [target], target)

    written = lines.in_slc_set(full_set, count)
    for cluster, addr in enumerate(written):
        await own_dirty(env, cluster % 32, addr)
    atomic_lines = lines.elsewhere({full_set, geo.slc_set(newcomer_line >> 6)}, 16)

    # Sixteen atomics take every buffer while memory holds
    hold_memory(env)
    atomics = [atomic_store(env, 32 + index, addr) for index, addr in enumerate(atomic_lines)]
    await wait_until(env, lambda: all(txn.dbid is not None for txn in atomics) and held_reads(env) == 16,
                     STEP_LIMIT, "DBIDResp and the old-line read of sixteen AtomicStores")
    await env.wait_cycles(SETTLE)

    # A new SF entry evicts X's
    newcomer = env.requesters[20].read("ReadShared", newcomer_line)
    await wait_until(env, lambda: back_invalidation_of(env, target >> 6) is not None, STEP_LIMIT,
                     f"the back-invalidation of {target:#x}")

    copy_backs = [env.requesters[cluster % 32].request("WriteBackFull", addr) for cluster, addr in enumerate(written)]
    await env.wait_cycles(SETTLE)
    release_memory(env)
    await all_complete(env, atomics + [newcomer] + copy_backs)
    expect(env.requesters[holder].state(target >> 6) == ST_I, f"cluster {holder} still holds {target:#x} after "
           f"its back-invalidation")
    await finish(env)
