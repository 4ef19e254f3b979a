"""An atomic waiting for its pair of line buffers while younger reads replay on its line and
younger write-backs hold the buffers that free."""

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from hnf_atomics import operand_enables
from hnf_common import ST_UC, expect, finish, start
from hnf_flits import PKG

REPLAYS = PKG.enums["shn_replay_e"]
RPL_NONE = REPLAYS["RPL_NONE"]
RPL_VICTIM_BUSY = REPLAYS["RPL_VICTIM_BUSY"]
REPLAY_NAMES = {value: name for name, value in REPLAYS.items()}

N_LB = 32
SF_WAYS = 16
SF_SET = 0x3B
HELD_NODE = 6
IO = 32
N_IO = 4
FILLERS = N_LB // 2
READS = 3
WRITE_BACKS = N_LB - 1
READ_REPLAYS = 8
SETTLE = 300
LIMIT = 20_000


class PassProbe:
    """Tracker allocations and pass results from the pass monitor, per request."""

    def __init__(self, env):
        self.env = env
        monitor = env.dut.u_pass_monitor
        self.alloc_valid = monitor.alloc_valid_o
        self.alloc_trk = monitor.alloc_trk_o
        self.alloc_src = monitor.alloc_src_o
        self.alloc_txn = monitor.alloc_txn_id_o
        self.res_ok = monitor.res_ok_i
        self.res_trk = monitor.res_trk_i
        self.res_replay = monitor.res_replay_i
        self.live = {}
        self.by_request = {}
        self.running = True
        cocotb.start_soon(self._run())

    async def _run(self):
        while self.running:
            await ReadOnly()
            self._sample()
            await RisingEdge(self.env.clock)

    def _sample(self):
        cycle = self.env.cycle
        if int(self.res_ok.value):
            record = self.live.get(int(self.res_trk.value))
            if record is not None:
                replay = int(self.res_replay.value)
                if replay == RPL_NONE:
                    record["passes"].append(cycle)
                else:
                    record["replays"][replay] = record["replays"].get(replay, 0) + 1
        if int(self.alloc_valid.value):
            trk = int(self.alloc_trk.value)
            record = {"trk": trk, "alloc": cycle, "passes": [], "replays": {}}
            self.live[trk] = record
            self.by_request[(int(self.alloc_src.value), int(self.alloc_txn.value))] = record

    def of(self, txn):
        key = (txn.agent.nid, txn.txn_id)
        expect(key in self.by_request, f"{txn} has no tracker allocation in the pass monitor")
        return self.by_request[key]


def new_lines(env, count, nodes, taken_sets, tag_base):
    """Lines of the given memory nodes, each in an SF set of its own that no other group uses."""
    geo = env.model.geo
    found = []
    for sf_set in range(geo.sf_sets):
        if sf_set in taken_sets:
            continue
        tag = tag_base
        while env.config.mem_node(geo.sf_line(sf_set, tag) << 6) not in nodes:
            tag += 1
        found.append(geo.sf_line(sf_set, tag) << 6)
        taken_sets.add(sf_set)
        if len(found) == count:
            return found
    raise AssertionError(f"only {len(found)} free SF sets for lines of memory nodes {nodes}")


async def wait_for(env, condition, limit, text):
    begin = env.cycle
    while not condition():
        expect(env.cycle - begin < limit, f"{text} not seen within {limit} cycles; "
               f"{env.outstanding_summary()}")
        await RisingEdge(env.clock)


def replays_text(record):
    return ", ".join(f"{REPLAY_NAMES[reason]} {count}" for reason, count in sorted(record["replays"].items())) \
        or "none"


class Scene:
    """X in a full SF set as the NRU victim, the reads' new lines of that set, and lines of other
    sets that clusters hold UD for the write-backs."""

    def __init__(self, env):
        self.env = env
        self.other_nodes = [node for node in range(len(env.memory)) if node != HELD_NODE]
        self.used_sets = {SF_SET}
        self.probe = PassProbe(env)

    async def build(self):
        env = self.env
        geo = env.model.geo

        # Fill the SF set one line at a time, so that the first line (X) ends as the NRU victim
        set_lines = []
        tag = 0x100
        while len(set_lines) < SF_WAYS + READS:
            line = geo.sf_line(SF_SET, tag)
            tag += 1
            if env.config.mem_node(line << 6) in self.other_nodes:
                set_lines.append(line << 6)
        holders, self.read_lines = set_lines[:SF_WAYS], set_lines[SF_WAYS:]
        for index, addr in enumerate(holders):
            txn = env.requesters[index].read("ReadShared", addr)
            await env.wait_done([txn], limit=2_000)
            expect(env.requesters[index].state(addr >> 6) == ST_UC,
                   f"cluster {index} does not hold {addr:#x} UC after the setup")
        await env.drain()
        self.x_addr = holders[0]
        row = env.model.sf.row(SF_SET)
        _, x_way = env.model.sf.lookup(self.x_addr >> 6)
        clear = [way for way, entry in enumerate(row) if entry.valid and not entry.nru]
        expect(all(entry.valid for entry in row) and clear and clear[0] == x_way,
               f"SF set {SF_SET:#x} is not full with X ({self.x_addr:#x}, way {x_way}) as the lowest way "
               f"with a clear NRU bit: {row}")

        # Lines of other SF sets that clusters hold UD, for the write-backs
        self.write_lines = new_lines(env, WRITE_BACKS, self.other_nodes, self.used_sets, 0x200)
        self.keepers = [env.requesters[16 + index % 14] for index in range(WRITE_BACKS)]
        owned = [keeper.read("ReadShared", addr) for keeper, addr in zip(self.keepers, self.write_lines)]
        await env.wait_done(owned, limit=10_000)
        for keeper, addr in zip(self.keepers, self.write_lines):
            expect(keeper.state(addr >> 6) == ST_UC, f"cluster {keeper.nid} does not hold {addr:#x} UC")
            keeper.store(addr >> 6, env.rng.getrandbits(512))
        await env.drain()

    def atomic(self, requester, addr):
        env = self.env
        return env.requesters[requester].request("AtomicStore", addr, data=env.rng.getrandbits(512),
                                                 be=operand_enables("AtomicStore", 3, addr), size=3,
                                                 atomic_op=1)

    async def allocated(self, txns, limit=500):
        probe = self.probe
        await wait_for(self.env, lambda: all((txn.agent.nid, txn.txn_id) in probe.by_request for txn in txns),
                       limit, "the trackers' allocation")

    async def replaying_reads(self):
        """Reads for new lines of the set, each replaying on X."""
        probe = self.probe
        reads = [self.env.requesters[29 - index].read("ReadShared", addr)
                 for index, addr in enumerate(self.read_lines)]
        await self.allocated(reads)
        await wait_for(self.env, lambda: all(probe.of(txn)["replays"].get(RPL_VICTIM_BUSY, 0) >= READ_REPLAYS
                                             for txn in reads),
                       2_000, f"{READ_REPLAYS} victim replays of each read")
        return reads

    async def write_backs(self):
        writes = []
        for keeper, addr in zip(self.keepers, self.write_lines):
            writes.append(keeper.request("WriteBackFull", addr))
            await RisingEdge(self.env.clock)
        await self.allocated(writes)
        return writes

    def report(self, atomic, reads, writes, fillers=()):
        probe = self.probe
        record = probe.of(atomic)
        first = record["passes"][0] if record["passes"] else None
        before = sum(1 for txn in writes if probe.of(txn)["passes"]
                     and (first is None or probe.of(txn)["passes"][0] < first))
        self.env.log.info(f"atomic on X (tracker {record['trk']}): "
                          f"{'deciding pass at cycle ' + str(first) if first else 'no deciding pass'}, "
                          f"after {before} of {len(writes)} write-backs had theirs; replays "
                          f"{replays_text(record)}")
        for index, txn in enumerate(reads):
            self.env.log.info(f"read {index} ({txn.opcode} {txn.addr:#x}, tracker {probe.of(txn)['trk']}): "
                              f"replays {replays_text(probe.of(txn))}")
        self.env.log.info(f"trackers: fillers {[probe.of(txn)['trk'] for txn in fillers]}, write-backs "
                          f"{[probe.of(txn)['trk'] for txn in writes]}")


@cocotb.test()
async def atomic_waits_for_pair_beside_replaying_reads(dut):
    """An AtomicStore to line X, which a cluster holds in a full SF set, waits for its pair while
    sixteen older AtomicStores hold every line buffer on memory reads that memory holds back.
    Three younger ReadShared requests for new lines of X's SF set choose X's entry as their victim
    and replay on the atomic's line, and 31 younger WriteBackFull requests of other sets wait for
    buffers. Memory then answers while the reads replay. Every request must complete and the
    scoreboard must pass."""
    env = await start(dut, dmt=True, dct=True)
    scene = Scene(env)
    await scene.build()
    probe = scene.probe

    # Sixteen atomics that miss take every buffer as pairs, and memory holds their reads
    held = env.memory[HELD_NODE]
    held.hold = True
    fillers = []
    for index, addr in enumerate(new_lines(env, FILLERS, [HELD_NODE], scene.used_sets, 0x300)):
        fillers.append(scene.atomic(IO + index % N_IO, addr))
        await RisingEdge(env.clock)
    await wait_for(env, lambda: held.held_reads() == FILLERS, 5_000, "the fillers' memory reads")

    # The atomic on X waits for its pair, the reads replay on X and the write-backs wait for buffers
    atomic = scene.atomic(IO, scene.x_addr)
    await scene.allocated([atomic])
    await env.wait_cycles(50)
    expect(not probe.of(atomic)["passes"], "the atomic on X had its deciding pass while every buffer was held")
    reads = await scene.replaying_reads()
    writes = await scene.write_backs()
    await env.wait_cycles(SETTLE)
    expect(not any(probe.of(txn)["passes"] for txn in writes),
           "a write-back had its deciding pass while every buffer was held")

    # Memory answers, and the buffers free while the reads replay
    held.hold = False
    held.release()
    try:
        await env.wait_done(fillers + [atomic] + reads + writes, limit=LIMIT)
    finally:
        scene.report(atomic, reads, writes, fillers)
    probe.running = False
    await finish(env)


@cocotb.test()
async def atomic_pair_behind_write_backs_and_replaying_reads(dut):
    """A ReadNoSnp of X keeps its CompAck back, so the AtomicStore to X that follows waits behind
    it without asking for buffers. Three younger ReadShared requests for new lines of X's full SF
    set choose X's entry as their victim and replay on X, and then 31 WriteBackFull requests of
    other sets each take a line buffer and ask for their deciding pass. The ReadNoSnp then
    completes, so the atomic asks for its pair while one buffer is free and the write-backs hold
    the rest. The write-backs must be issued among the replaying reads for the atomic to get its
    pair, and every request must complete and the scoreboard must pass."""
    env = await start(dut, dmt=True, dct=True)
    scene = Scene(env)
    await scene.build()
    probe = scene.probe

    # The ReadNoSnp holds X without a lock on its SF way
    reader = env.requesters[IO + 1]
    reader.hold_acks = True
    head = reader.read("ReadNoSnp", scene.x_addr)
    await wait_for(env, lambda: getattr(head, "data_done", False), 2_000,
                   "the ReadNoSnp's data")
    atomic = scene.atomic(IO, scene.x_addr)
    await scene.allocated([atomic])
    reads = await scene.replaying_reads()
    writes = await scene.write_backs()
    await env.wait_cycles(4)
    expect(not probe.of(atomic)["passes"], "the atomic on X had its deciding pass behind the ReadNoSnp")
    decided = sum(1 for txn in writes if probe.of(txn)["passes"])
    env.log.info(f"cycle {env.cycle}: {decided} of {len(writes)} write-backs had their deciding pass "
                 f"when the ReadNoSnp completes")

    reader.hold_acks = False
    reader.release_acks()
    try:
        await env.wait_done([head, atomic] + reads + writes, limit=LIMIT)
    finally:
        scene.report(atomic, reads, writes)
    probe.running = False
    await finish(env)
