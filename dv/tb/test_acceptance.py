"""Acceptance figures of the requirements: streaming hit bandwidth, clock enables and random throughput."""

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from hnf_accept import FlitLog, RequestLog, UNIT_NAMES, clock_enables, made_by
from hnf_common import ST_I, ST_SC, ST_UC, ST_UD, expect, finish, start

DAT_OUT_BUSY_TARGET = 0.85
ENABLE_LOW_TARGET = 32
RATE_TARGET = 0.9
HIT_TARGET = 0.8

# The throughput mix of the plan's budgets, in percent
BUDGET_MIX = {"ReadShared": 30, "ReadUnique": 10, "ReadClean": 5, "ReadOnce": 5, "WriteBackFull": 15,
              "WriteEvictFull": 10, "Evict": 5, "CleanUnique": 5, "MakeUnique": 5, "WriteUniqueFull": 5,
              "WriteUniquePtl": 5}
READ_MIX = {"ReadShared": 30, "ReadUnique": 10, "ReadClean": 5, "ReadOnce": 5}
READS = ("ReadShared", "ReadUnique", "ReadClean", "ReadOnce")
IO_REQUESTERS = range(32, 36)


async def fill_slc(env, lines, batch=32):
    """Put every line in the SLC, clean and held by no cluster: a read from memory, then WriteEvictFull."""
    for first in range(0, len(lines), batch):
        group = lines[first:first + batch]
        reads = [env.requesters[index].read("ReadShared", addr) for index, addr in enumerate(group)]
        await env.wait_done(reads, limit=20_000)
        evicts = []
        for index, addr in enumerate(group):
            agent = env.requesters[index]
            state = agent.state(addr >> 6)
            expect(state == ST_UC, f"first reader of {addr:#x} holds state {state}, not UC")
            evicts.append(agent.request("WriteEvictFull", addr))
        await env.wait_done(evicts, limit=20_000)
    await env.drain()


def spread_lines(env, count, salt):
    rng = env.rng
    lines = set()
    while len(lines) < count:
        lines.add((rng.getrandbits(36) | salt << 36) << 6)
    return sorted(lines)


def open_on_line(agent, line):
    return any(txn.line == line for txn in agent.outstanding.values())


@cocotb.test()
async def streaming_hit_reads(dut):
    env = await start(dut, watchdog=400_000)
    lines = spread_lines(env, 512, 1)
    await fill_slc(env, lines)

    log = FlitLog(env.dat_out)
    hits_before = env.model.events["SLC_READ_HIT"]
    reads = []
    issued = 0
    total = 4000
    cap = 48
    cluster = 0
    line_index = 0
    last_issue = None
    while issued < total:
        outstanding = sum(len(agent.outstanding) for agent in env.requesters.values())
        while outstanding < cap and issued < total and len(env.req_link.queue) < 4:
            agent = env.requesters[cluster]
            addr = lines[line_index]
            cluster = (cluster + 1) % 32
            line_index = (line_index + 1) % len(lines)
            if open_on_line(agent, addr >> 6):
                continue
            agent.drop_clean(addr >> 6)
            reads.append(agent.read("ReadShared", addr))
            issued += 1
            outstanding += 1
            last_issue = env.cycle
        await RisingEdge(dut.clk_i)
    await env.wait_done(reads, limit=40_000)

    served = [txn for txn in reads if txn.data_origin == "node"]
    expect(len(served) == len(reads), f"{len(reads) - len(served)} of {len(reads)} streaming reads were not "
           f"served from the SLC")
    first = min(txn.first_beat_cycle for txn in reads)
    beats, busy = log.busy_fraction(first, last_issue)
    env.log.info(f"streaming hit reads: DAT-out busy {busy:.3f} of cycles ({beats} beats in "
                 f"{last_issue - first + 1} cycles, {len(reads)} reads from 32 clusters on {len(lines)} lines, "
                 f"{env.model.events['SLC_READ_HIT'] - hits_before} SLC read hits), target "
                 f"{DAT_OUT_BUSY_TARGET}; {made_by('test_acceptance.py::streaming_hit_reads')}")
    expect(busy >= DAT_OUT_BUSY_TARGET, f"DAT-out busy {busy:.3f} of cycles, target {DAT_OUT_BUSY_TARGET}")
    await finish(env)


def resolved(signal):
    value = signal.value
    expect(value.is_resolvable, f"{signal._name} is unknown while idle is measured")
    return int(value)


def node_idle(dut):
    """The specification's idle condition, read where the power controller gathers it: no busy
    tracker, no flit pending or buffered inbound, every outbound credit home and no flit held, an
    empty write-back queue, and no initialization, scrub step, flush walk or group transition."""
    pwr = dut.u_dut.u_pwr

    def every(signal):
        return resolved(signal) == (1 << len(signal.value)) - 1

    return (every(pwr.trk_free_i) and every(pwr.rx_empty_i) and resolved(dut.u_dut.rx_pending) == 0
            and every(pwr.tx_idle_i) and resolved(pwr.wbq_empty_i) == 1 and resolved(pwr.init_done_i) == 1
            and resolved(pwr.scrub_active_i) == 0 and resolved(pwr.flush_active_o) == 0
            and resolved(pwr.status_o) == 0)


async def enables_after(env, name, traffic, seen_high, limit=200):
    """Run traffic, then count the cycles from the node becoming idle to every enable low. The time
    from the last flit into the node to idle is logged too; it has no target."""
    await traffic()
    idle_since = None
    while True:
        await ReadOnly()
        traffic_done = not (env.timers or any(not link.idle() for link in env.inbound)
                            or any(agent.outstanding for agent in env.requesters.values())
                            or any(n.writes for n in env.memory))
        if not node_idle(env.dut):
            idle_since = None
        elif idle_since is None:
            idle_since = env.cycle
        enables = clock_enables(env.dut)
        if traffic_done and idle_since is not None and all(enable == 0 for enable in enables):
            break
        for unit, enable in enumerate(enables):
            if enable:
                seen_high.add(unit)
        expect(idle_since is None or env.cycle - idle_since <= limit,
               f"{name}: enables still high {limit} cycles after the node became idle: "
               f"{dict(zip(UNIT_NAMES, enables))}")
        expect(env.cycle < env.watchdog - 100, f"{name}: traffic never stopped")
        await RisingEdge(env.clock)
    last_in = max(link.last_sent for link in env.inbound if link.last_sent is not None)
    low = env.cycle - idle_since
    env.log.info(f"{name}: the node is idle {idle_since - last_in} cycles after the last flit into it, and "
                 f"every unit clock enable is low {low} cycles after idle (target {ENABLE_LOW_TARGET}); "
                 f"{made_by('test_acceptance.py::clock_enables_low_when_idle')}")
    # Leave the read-only phase before the next traffic drives the links
    await RisingEdge(env.clock)
    return low


def track_last_sent(env):
    for link in env.inbound:
        link.last_sent = None
        drive = link.drive

        def tracked(cycle, link=link, drive=drive):
            before = link.sent
            drive(cycle)
            if link.sent != before:
                link.last_sent = cycle + 1

        link.drive = tracked


@cocotb.test()
async def clock_enables_low_when_idle(dut):
    env = await start(dut)
    track_last_sent(env)
    seen_high = set()
    rng = env.rng
    results = {}

    async def reads():
        for index in range(64):
            env.requesters[index % 32].read("ReadShared", (0x7_0000 + index) << 6)
            await env.wait_cycles(rng.randrange(3))

    async def copy_backs():
        for index in range(32):
            agent = env.requesters[index]
            line = 0x7_0000 + index
            if agent.store(line, rng.getrandbits(512)):
                agent.request("WriteBackFull", line << 6)
        await env.wait_cycles(1)

    async def hits():
        for index in range(32):
            agent = env.requesters[(index + 7) % 32]
            agent.drop_clean(0x7_0000 + index)
            agent.read("ReadClean", (0x7_0000 + index) << 6)

    async def writes():
        for index in range(16):
            env.requesters[32 + index % 4].request("WriteUniquePtl", (0x7_0000 + index) << 6,
                                                   data=rng.getrandbits(512), be=0xFFFF_0000_FFFF_0000)

    for name, traffic in (("reads from memory", reads), ("dirty copy-backs", copy_backs), ("SLC hits", hits),
                          ("partial I/O writes", writes)):
        results[name] = await enables_after(env, name, traffic, seen_high)

    # The limit holds for any hold time, so the writes run again with the longest
    regs = env.regs
    ctrl = await env.apb.read(regs.SHN_CTRL)
    ctrl = (ctrl & ~regs.SHN_CTRL_CG_HOLD_MASK) | (15 << regs.SHN_CTRL_CG_HOLD_SHIFT)
    await env.apb.write(regs.SHN_CTRL, ctrl)
    name = "partial I/O writes with CG_HOLD 15"
    results[name] = await enables_after(env, name, writes, seen_high)
    expect({2, 0, 4, 6}.issubset(seen_high), f"units {sorted(seen_high)} seen enabled during traffic; the "
           f"ingress, pipeline, data and memory enables never rose, so the measurement is not valid")
    worst = max(results.values())
    env.log.info(f"clock enables: worst {worst} cycles over {results}, target {ENABLE_LOW_TARGET}; "
                 f"{made_by('test_acceptance.py::clock_enables_low_when_idle')}")
    expect(worst <= ENABLE_LOW_TARGET, f"clock enables low only {worst} cycles after the node became idle, "
           f"target {ENABLE_LOW_TARGET}")
    await finish(env)


class MixSource:
    """Requests of a chosen mix on legal cache states, with reads hitting lines kept in the SLC."""

    def __init__(self, env, mix, hot):
        self.env = env
        self.rng = env.rng
        self.names = list(mix)
        self.weights = [mix[name] for name in self.names]
        self.hot = hot
        self.counts = {name: 0 for name in BUDGET_MIX}
        self.fallbacks = 0

    def cold_line(self):
        return self.rng.getrandbits(36) << 6 | 1 << 44

    def held(self, agent, states):
        lines = [line for line, (state, _) in agent.lines.items()
                 if state in states and not open_on_line(agent, line)]
        return self.rng.choice(lines) << 6 if lines else None

    def issue(self):
        rng = self.rng
        name = rng.choices(self.names, self.weights)[0]
        agent = self.env.requesters[rng.randrange(32)]
        txn = self._issue(name, agent)
        if txn is None:
            self.fallbacks += 1
            name = "ReadShared"
            txn = self._issue(name, agent)
        if txn is not None:
            self.counts[txn.opcode] += 1
        return txn

    def _issue(self, name, agent):
        rng = self.rng
        if name in READS:
            # ReadUnique, a fifth of the reads, goes to new lines and misses, because an SLC hit would
            # take the line out of the SLC. The other reads go to lines kept in the SLC and hit, which
            # gives the 80% hit ratio. A cluster first drops its clean copy, as clusters may.
            if name == "ReadUnique":
                return agent.read(name, self.cold_line())
            if name == "ReadOnce":
                agent = self.env.requesters[rng.choice(IO_REQUESTERS)]
            for _ in range(4):
                addr = rng.choice(self.hot)
                if open_on_line(agent, addr >> 6):
                    continue
                agent.drop_clean(addr >> 6)
                if agent.state(addr >> 6) == ST_I:
                    return agent.read(name, addr)
            return None
        if name == "WriteBackFull":
            addr = self.held(agent, (ST_UC, ST_UD))
            if addr is None:
                return None
            agent.store(addr >> 6, rng.getrandbits(512))
            return agent.request(name, addr)
        if name == "WriteEvictFull":
            addr = self.held(agent, (ST_UC,))
            return None if addr is None else agent.request(name, addr)
        if name == "Evict":
            addr = self.held(agent, (ST_SC, ST_UC))
            return None if addr is None else agent.request(name, addr)
        if name == "CleanUnique":
            addr = self.held(agent, (ST_SC,))
            return None if addr is None else agent.request(name, addr)
        if name == "MakeUnique":
            return agent.request(name, self.cold_line(), data=rng.getrandbits(512))
        io = self.env.requesters[rng.choice(IO_REQUESTERS)]
        addr = rng.choice(self.hot)
        if open_on_line(io, addr >> 6):
            return None
        be = (1 << 64) - 1 if name == "WriteUniqueFull" else rng.getrandbits(64) | 1
        return io.request(name, addr, data=rng.getrandbits(512), be=be)

    def described(self):
        total = sum(self.counts.values())
        parts = ", ".join(f"{name} {100 * count / total:.1f}%" for name, count in self.counts.items() if count)
        return f"{total} requests: {parts} ({self.fallbacks} turned into ReadShared for want of a held line)"


async def random_rate(env, mix, requests, label):
    for node in env.memory:
        node.latency = (100, 100)
    hot = spread_lines(env, 1024, 2)
    await fill_slc(env, hot)
    source = MixSource(env, mix, hot)
    log = RequestLog(env)
    events = dict(env.model.events)
    cap = 56
    issued = 0
    stalled = 0
    while issued < requests:
        outstanding = sum(len(agent.outstanding) for agent in env.requesters.values())
        while outstanding < cap and issued < requests and len(env.req_link.queue) < 6:
            if source.issue() is not None:
                issued += 1
                outstanding += 1
        stalled = stalled + 1 if len(env.req_link.queue) == 0 else stalled
        await RisingEdge(env.clock)
    first, last = log.sent[0], log.sent[-1]
    accepted = len(log.sent) - log.retried
    rate = accepted / (last - first + 1)
    hits = env.model.events["SLC_READ_HIT"] - events.get("SLC_READ_HIT", 0)
    misses = env.model.events["SLC_READ_MISS"] - events.get("SLC_READ_MISS", 0)
    hit_ratio = hits / max(1, hits + misses)
    env.log.info(f"{label}: mix run {source.described()}")
    env.log.info(f"{label}: {accepted} requests accepted in {last - first + 1} cycles = {rate:.3f} a cycle "
                 f"({log.retried} retries, REQ queue empty in {stalled} cycles), SLC read hit ratio "
                 f"{hit_ratio:.3f}, target {RATE_TARGET} a cycle; "
                 f"{made_by('test_throughput.py::' + label)}")
    expect(abs(hit_ratio - HIT_TARGET) <= 0.05, f"the stimulus missed the 80% hit ratio ({hit_ratio:.3f}), so the "
           f"figure is not at the requirement's conditions")
    problems = []
    if rate < RATE_TARGET:
        problems.append(f"{rate:.3f} requests accepted a cycle, target {RATE_TARGET}")
    try:
        await finish(env, limit=200_000)
    except AssertionError as error:
        problems.append(f"end-of-test check: {error}")
    expect(not problems, "; ".join(problems))
