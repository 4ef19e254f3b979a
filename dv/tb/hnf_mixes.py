"""Mixes of I/O reads and writes beside cluster requests, for the throughput runs of both builds."""

import collections

from hnf_agents import Requester
from hnf_common import expect, start
from hnf_flits import ST_SC, ST_UC, ST_UD
from test_acceptance import RATE_TARGET, MixSource, open_on_line
from test_throughput import rate

REQUESTS = 20_000
OUTSTANDING = 60
LATENCY = (4, 8)
IO_REQUESTERS = range(32, 64)
CLUSTER_OPS = ("ReadClean", "CleanUnique", "Evict", "WriteBackFull")

# Shares in percent: ReadOnce hits, WriteUniqueFull or WriteUniquePtl hits, cluster requests on
# warm lines, and misses (ReadOnce by direct transfer and WriteUniqueFull to memory)
MIX_A = {"ReadOnce hit": 42, "WriteUnique hit": 30, "cluster": 8, "miss": 20}
MIX_B = {"ReadOnce hit": 48, "WriteUnique hit": 15, "cluster": 17, "miss": 20}


class GeneralMix(MixSource):
    """I/O reads and writes on warm lines and on new ones, beside cluster requests on warm lines.

    I/O hits and cluster reads go to warm lines that no cluster holds or asks for, because a
    CleanUnique takes its line out of the SLC until the WriteBackFull that follows brings it back.
    Evict is sent for SC lines only, so that no line leaves the SLC for good."""

    def __init__(self, env, mix, hot):
        super().__init__(env, mix, hot)
        self.clusters = [env.requesters[nid] for nid in range(32)]
        self.io = [env.requesters[nid] for nid in IO_REQUESTERS]
        self.counts = collections.Counter()
        self.reads = {"ReadOnce hit": [], "miss": []}

    def claimed(self):
        lines = set()
        for agent in self.clusters:
            lines.update(agent.lines)
            lines.update(txn.line for txn in agent.outstanding.values())
        return lines

    def free_warm_line(self, agent):
        claimed = self.claimed()
        for _ in range(8):
            addr = self.rng.choice(self.hot)
            if addr >> 6 not in claimed and not open_on_line(agent, addr >> 6):
                return addr
        return None

    def issue(self):
        rng = self.rng
        kind = rng.choices(self.names, self.weights)[0]
        txn = self._issue_kind(kind)
        if txn is not None:
            self.counts[(kind, txn.opcode)] += 1
            if txn.opcode == "ReadOnce":
                self.reads[kind].append(txn)
        return txn

    def read_latencies(self):
        parts = []
        for kind, txns in self.reads.items():
            waits = [txn.first_beat_cycle - txn.sent_cycle for txn in txns if txn.first_beat_cycle is not None]
            parts.append(f"{kind} {sum(waits) / max(1, len(waits)):.1f} cycles over {len(waits)}")
        return "ReadOnce from acceptance to the first data beat, on average: " + ", ".join(parts)

    def _issue_kind(self, kind):
        rng = self.rng
        if kind == "cluster":
            return self._cluster_request(rng.choice(self.clusters))
        io = rng.choice(self.io)
        if kind == "miss":
            if rng.random() < 0.5:
                return io.read("ReadOnce", self.cold_line())
            return io.request("WriteUniqueFull", self.cold_line(), data=rng.getrandbits(512))
        addr = self.free_warm_line(io)
        if addr is None:
            return None
        if kind == "ReadOnce hit":
            return io.read("ReadOnce", addr)
        if rng.random() < 0.5:
            return io.request("WriteUniqueFull", addr, data=rng.getrandbits(512))
        return io.request("WriteUniquePtl", addr, data=rng.getrandbits(512), be=rng.getrandbits(64) | 1)

    def _cluster_request(self, agent):
        rng = self.rng
        name = rng.choice(CLUSTER_OPS)
        if name == "CleanUnique":
            addr = self.held(agent, (ST_SC,))
            if addr is not None:
                return agent.request(name, addr)
        elif name == "Evict":
            addr = self.held(agent, (ST_SC,))
            if addr is not None:
                return agent.request(name, addr)
        elif name == "WriteBackFull":
            addr = self.held(agent, (ST_UC, ST_UD))
            if addr is not None:
                agent.store(addr >> 6, rng.getrandbits(512))
                return agent.request(name, addr)
        # A cluster with no line to upgrade, evict or write back reads a warm line instead
        if name != "ReadClean":
            self.fallbacks += 1
        addr = self.free_warm_line(agent)
        return None if addr is None else agent.read("ReadClean", addr)

    def described(self):
        total = sum(self.counts.values())
        parts = ", ".join(f"{kind} {opcode} {100 * count / total:.1f}%"
                          for (kind, opcode), count in sorted(self.counts.items()))
        return (f"{total} requests: {parts} ({self.fallbacks} cluster requests turned into ReadClean for want "
                f"of a held line)")


class WriteWaits:
    """Cycles from the accepted WriteUnique to its DBIDResp, and from its last data beat to Comp."""

    def __init__(self, env):
        self.dbid = []
        self.comp = []
        self.data_sent = {}
        scoreboard = env.scoreboard
        response = scoreboard.response
        write_data_sent = scoreboard.write_data_sent

        def on_response(txn, flit, cycle):
            if txn.opcode.startswith("WriteUnique"):
                name = flit.opname()
                if name == "DBIDResp":
                    self.dbid.append(cycle - txn.sent_cycle)
                elif name == "Comp" and txn in self.data_sent:
                    self.comp.append(cycle - self.data_sent.pop(txn))
            response(txn, flit, cycle)

        def on_data(txn, cycle):
            if txn.opcode.startswith("WriteUnique"):
                self.data_sent[txn] = cycle
            write_data_sent(txn, cycle)

        scoreboard.response = on_response
        scoreboard.write_data_sent = on_data

    def described(self):
        def mean(values):
            return sum(values) / max(1, len(values))

        return (f"WriteUnique waits {mean(self.dbid):.1f} cycles on average (at most {max(self.dbid, default=0)}) "
                f"from acceptance to DBIDResp over {len(self.dbid)} writes, and {mean(self.comp):.1f} (at most "
                f"{max(self.comp, default=0)}) from its last data beat to Comp")


def add_io_requesters(env):
    for nid in IO_REQUESTERS:
        if nid not in env.requesters:
            env.requesters[nid] = Requester(env, nid, cache=False)
    for agent in env.requesters.values():
        agent.snoop_delay = (0, 0)


async def mix_rate(dut, mix, label, module, warm):
    env = await start(dut, watchdog=2_000_000)
    add_io_requesters(env)
    waits = WriteWaits(env)
    figures = {}
    sources = []

    def source(env, mix, hot):
        sources.append(GeneralMix(env, mix, hot))
        return sources[0]

    problems = await rate(env, mix, REQUESTS, label, check_passes=False, module=module, warm=warm,
                          latency=LATENCY, cap=OUTSTANDING, source=source, hits="all", figures=figures)
    env.log.info(f"{label}: {waits.described()}")
    env.log.info(f"{label}: {sources[0].read_latencies()}")
    # DAT-out beats in the window over the requests accepted in it
    beats = figures["dat_out_beats"] / (figures["rate"] * figures["window"])
    env.log.info(f"{label}: {figures['rate']:.3f} requests a cycle at {figures['hit_ratio']:.3f} SLC hits, "
                 f"{figures['retries']} RetryAcks, {beats:.2f} DAT-out beats a request, DAT-out busy "
                 f"{figures['dat_out_busy']:.3f} of cycles, target {RATE_TARGET}")
    expect(not problems, "; ".join(problems))

