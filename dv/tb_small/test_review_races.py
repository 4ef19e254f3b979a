"""Design review rows 35, 36 and 39 reached at the top level."""

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from hnf_accept import model_power_up_group, set_off_req, wait_group_state
from hnf_common import ST_UC, expect, finish, own_line, set_way_mask, start, step
from hnf_flits import P, PKG
from hnf_power import group_ways

RPL = PKG.enums["shn_replay_e"]
LOCK_LATENCY = 3_000
SLOW_NODES = (0, 1, 2, 3)
FAST_NODES = (4, 7)
FLUSH_GROUP = 1
READ_TO_PASS = 5


def lines_on_nodes(env, sf_set, nodes, count, tag_base, exclude=()):
    geo = env.model.geo
    found = []
    tag = tag_base
    while len(found) < count:
        line = geo.sf_line(sf_set, tag)
        if env.config.mem_node(line << 6) in nodes and line not in exclude:
            found.append(line << 6)
        tag += 1
    return found


class PipeProbe:
    """Pass results, write-back queue allocations and the queue's fill, every cycle."""

    def __init__(self, env):
        self.env = env
        pipe = env.dut.u_dut.u_pipe
        monitor = env.dut.u_pass_monitor
        self.res_ok = monitor.res_ok_i
        self.res_trk = monitor.res_trk_i
        self.res_replay = monitor.res_replay_i
        self.alloc_valid = pipe.wbq_alloc_valid_o
        self.alloc = pipe.wbq_alloc_o
        self.full = pipe.wbq_full_i
        self.nearly_full = pipe.wbq_nearly_full_i
        self.flush_ready = pipe.flush_ready_o
        self.flush_set = pipe.flush_set_i
        self.pass_ready = pipe.pass_ready_o
        self.line_hit = env.dut.u_dut.u_ingress.bi_line_hit
        self.search_valid = env.dut.u_dut.u_ingress.vcam_valid_i
        self.bi_port = env.dut.u_dut.u_ingress.bi_valid_q
        self.search_pass = pipe.vcam_pass_o
        self.line_shift = P["LB_W"] + P["PART_W"]
        self.results = []
        self.allocs = []
        self.clashes = []
        self.flushes = []
        self.passes = []
        self.running = True
        cocotb.start_soon(self._run())

    async def _run(self):
        while self.running:
            await ReadOnly()
            fill = (int(self.nearly_full.value), int(self.full.value))
            if int(self.res_ok.value):
                self.results.append((self.env.cycle, int(self.res_trk.value), int(self.res_replay.value),
                                     fill))
            if int(self.alloc_valid.value):
                self.allocs.append((self.env.cycle, int(self.alloc.value) >> self.line_shift, fill))
            if int(self.flush_ready.value):
                self.flushes.append((self.env.cycle, int(self.flush_set.value)))
            if int(self.pass_ready.value):
                self.passes.append(self.env.cycle)
            if int(self.bi_port.value) and int(self.line_hit.value) & int(self.search_valid.value):
                self.clashes.append((self.env.cycle, "evicting pass" if int(self.search_pass.value)
                                     else "flush pass"))
            await RisingEdge(self.env.clock)

    def allocs_of(self, line):
        return [entry for entry in self.allocs if entry[1] == line]


async def wait_until(env, condition, limit, text):
    start_cycle = env.cycle
    while not condition():
        expect(env.cycle - start_cycle < limit, f"{text} not seen within {limit} cycles; "
               f"{env.outstanding_summary()}")
        await RisingEdge(env.clock)


def back_inv_trk(env, line):
    items = env.scoreboard.back_invs.get(line, [])
    return items[-1].trk if items else None


async def hold_credit(env, node, count=8):
    """Keep the node's request credits back, and spend the ones it holds on writes of other lines."""
    env.mem_req.held.add(node)
    lines = lines_on_nodes(env, 0x7E, [node], count, 0x6000)
    before = env.memory[node].write_count
    writes = [env.requesters[32 + index % 4].request("WriteNoSnpFull", addr, data=env.rng.getrandbits(512))
              for index, addr in enumerate(lines)]
    await env.wait_done(writes, limit=3_000)
    await wait_until(env, lambda: env.memory[node].write_count >= before + count, 2_000,
                     f"{count} writes at memory node {node}")


async def lock_other_ways(env, others):
    """Each other line of the SF set shared, then read again by a second cluster from a slow memory
    node, so that its SF way stays locked and the set's one free victim is the line under test."""
    for index, addr in enumerate(others):
        await step(env, index, "ReadClean", addr)
    for number in SLOW_NODES:
        env.memory[number].latency = (LOCK_LATENCY, LOCK_LATENCY)
    before = sum(node.reads for node in env.memory)
    locks = [env.requesters[16 + index].read("ReadShared", addr) for index, addr in enumerate(others)]
    await wait_until(env, lambda: sum(node.reads for node in env.memory) >= before + len(locks), 2_000,
                     "the locking reads at memory")
    return locks


async def dirty_beside_slc_copy(env, owner, addr):
    """The owner's line is dirty in the SLC after WriteCleanFull and dirty again in the owner."""
    await own_line(env, owner, addr, dirty=True)
    await step(env, owner, "WriteCleanFull", addr)
    agent = env.requesters[owner]
    expect(agent.state(addr >> 6) == ST_UC, f"cluster {owner} lost {addr:#x} at WriteCleanFull")
    slc_set, way = env.model.slc.lookup(addr >> 6)
    expect(way is not None and env.model.slc.row(slc_set)[way].dirty,
           f"the model does not hold {addr:#x} dirty in the SLC")
    data = env.rng.getrandbits(512)
    agent.store(addr >> 6, data)
    return slc_set, way, data


@cocotb.test()
async def back_invalidation_waits_for_queued_victim_of_its_line(dut):
    """Review row 36. Line L is dirty in the SLC beside a dirty owner. Memory node 6, which holds
    L, keeps its credits, and a copy-back confined to L's way evicts L from the SLC, so the old SLC
    data waits in the write-back queue. A read of a new line then takes L's SF entry, whose other
    ways are locked, and the back-invalidation brings the owner's newer data. Its completing pass
    must replay while the queue holds L, and memory must end with the owner's data."""
    env = await start(dut, dmt=True, dct=True)
    probe = PipeProbe(env)
    held_node = 6
    sf_set = 0x33
    line_addr = lines_on_nodes(env, sf_set, [held_node], 1, 0x2000)[0]
    line = line_addr >> 6
    others = lines_on_nodes(env, sf_set, SLOW_NODES, 15, 0x2000)
    newcomer = lines_on_nodes(env, sf_set, FAST_NODES, 1, 0x3000)[0]

    owner = 9
    slc_set, way, data = await dirty_beside_slc_copy(env, owner, line_addr)

    # L leaves the SLC while its node keeps its credits
    await hold_credit(env, held_node)
    evictor = next(env.model.geo.slc_line(slc_set, tag) << 6 for tag in range(0x700, 0x800)
                   if env.config.mem_node(env.model.geo.slc_line(slc_set, tag) << 6) in FAST_NODES
                   and env.model.geo.sf_set(env.model.geo.slc_line(slc_set, tag)) != sf_set)
    await set_way_mask(env, 1, 1 << way)
    await own_line(env, 20, evictor, dirty=False)
    await step(env, 20, "WriteEvictFull", evictor, part_id=1)
    expect(len(probe.allocs_of(line)) == 1, f"L's eviction queued {len(probe.allocs_of(line))} writes")
    expect(env.model.slc.lookup(line)[1] is None, "the model still holds L in the SLC")

    # L's SF entry goes to a back-invalidation of the owner's dirty data
    locks = await lock_other_ways(env, others)
    reader = env.requesters[30].read("ReadShared", newcomer)
    await wait_until(env, lambda: back_inv_trk(env, line) is not None, 2_000, "a back-invalidation of L")
    trk = back_inv_trk(env, line)
    await wait_until(env, lambda: any(r[1] == trk and r[2] == RPL["RPL_WBQ_HIT"] for r in probe.results),
                     2_000, "the back-invalidation's replay on L's queue entry")
    await env.wait_cycles(200)
    replays = sum(1 for r in probe.results if r[1] == trk and r[2] == RPL["RPL_WBQ_HIT"])
    expect(len(probe.allocs_of(line)) == 1, "the back-invalidation queued L beside the victim's write")
    env.log.info(f"row 36 reached: back-invalidation tracker {trk} replayed {replays} times on the "
                 f"queue's entry of L while memory held credit back")

    # The victim's write retires first, then the owner's data follows
    env.mem_req.held.discard(held_node)
    await env.wait_done([reader] + locks, limit=LOCK_LATENCY + 4_000)
    await env.drain()
    allocs = probe.allocs_of(line)
    expect(len(allocs) == 2, f"L took {len(allocs)} queue entries, expected the victim's and the "
           f"back-invalidation's")
    expect(env.store.read(line)[0] == data, "memory does not hold the owner's data of L")
    probe.running = False
    await finish(env)


@cocotb.test()
async def back_invalidation_takes_kept_entry_beside_waiting_writes(dut):
    """Review row 39. Memory node 5 keeps its credits while writes to it fill the write-back queue
    to one free entry. A read then evicts a dirty line from a full SF set, and two more writes to
    node 5 arrive beside it. The writes' passes must replay on the kept entry, and the
    back-invalidation's completing pass must take it."""
    env = await start(dut, dmt=True, dct=True)
    probe = PipeProbe(env)
    held_node = 5
    sf_set = 0x4B

    # Every way of the SF set held dirty
    victims = lines_on_nodes(env, sf_set, [held_node], 16, 0x2000)
    owners = [index % 30 for index in range(16)]
    txns = [env.requesters[nid].read("ReadShared", addr) for nid, addr in zip(owners, victims)]
    await env.wait_done(txns, limit=5_000)
    for nid, addr in zip(owners, victims):
        expect(env.requesters[nid].store(addr >> 6, env.rng.getrandbits(512)),
               f"cluster {nid} was not granted {addr:#x} unique")
    await env.drain()

    # Writes to node 5: its own credits carry eight to memory, and fifteen stay queued
    env.mem_req.held.add(held_node)
    fill = lines_on_nodes(env, 0x7F, [held_node], 8 + 15 + 2, 0x6000)
    writes = [env.requesters[32 + index % 4].request("WriteNoSnpFull", addr, data=env.rng.getrandbits(512))
              for index, addr in enumerate(fill[:23])]
    await wait_until(env, lambda: sum(node.write_count for node in env.memory) >= 8
                     and probe.allocs and len(probe.allocs) >= 23, 3_000, "fifteen queued writes")
    await env.wait_cycles(50)
    expect((int(probe.nearly_full.value), int(probe.full.value)) == (1, 0),
           "the queue is not at one free entry")

    # A back-invalidation and two more writes meet at the kept entry
    dirty = {addr >> 6 for addr in victims}
    newcomer = lines_on_nodes(env, sf_set, FAST_NODES, 1, 0x4000)[0]
    reader = env.requesters[30].read("ReadShared", newcomer)
    writes += [env.requesters[34 + index].request("WriteNoSnpFull", addr, data=env.rng.getrandbits(512))
               for index, addr in enumerate(fill[23:])]
    await wait_until(env, lambda: any(line in dirty and fill_state == (1, 0)
                                      for _, line, fill_state in probe.allocs), 3_000,
                     "a back-invalidation taking the last free entry")
    cycle, line, _ = next(entry for entry in probe.allocs if entry[1] in dirty)
    trk = back_inv_trk(env, line)
    kept = [r for r in probe.results if r[2] == RPL["RPL_WBQ_FULL"] and r[3] == (1, 0) and r[1] != trk]
    expect(kept, "no other pass replayed on the kept entry, so the case was not reached")
    env.log.info(f"row 39 reached: back-invalidation tracker {trk} took the last free entry at cycle "
                 f"{cycle}, and other passes replayed {len(kept)} times on it")

    env.mem_req.held.discard(held_node)
    await env.wait_done(writes + [reader], limit=10_000)
    probe.running = False
    await finish(env)


async def dirty_in_group(env, sf_set, tag_base):
    """Sixteen lines of one SF set, each held UC by a cluster beside a dirty SLC copy (WriteCleanFull)
    in a way of the flushed group."""
    geo = env.model.geo
    lines = [geo.sf_line(sf_set, tag_base + index) << 6 for index in range(16)]
    # The first line read ends in SF way 0, the model's victim, and its SLC set is the first one
    # the walk finds dirty
    lines.sort(key=lambda addr: geo.slc_set(addr >> 6))
    owners = [index + 8 for index in range(16)]
    mask = sum(1 << way for way in group_ways(FLUSH_GROUP))
    await set_way_mask(env, 0, mask)
    txns = [env.requesters[nid].read("ReadShared", addr) for nid, addr in zip(owners, lines)]
    await env.wait_done(txns, limit=5_000)
    for nid, addr in zip(owners, lines):
        expect(env.requesters[nid].store(addr >> 6, env.rng.getrandbits(512)),
               f"cluster {nid} was not granted {addr:#x} unique")
    txns = [env.requesters[nid].request("WriteCleanFull", addr) for nid, addr in zip(owners, lines)]
    await env.wait_done(txns, limit=5_000)
    await env.drain()
    await set_way_mask(env, 0, (1 << 16) - 1)
    for addr in lines:
        slc_set, way = env.model.slc.lookup(addr >> 6)
        expect(way is not None and way in group_ways(FLUSH_GROUP) and env.model.slc.row(slc_set)[way].dirty,
               f"the model does not hold {addr:#x} dirty in group {FLUSH_GROUP}")
    return lines


@cocotb.test()
async def flush_and_back_invalidation_meet_on_one_line(dut):
    """Review row 35. Every line of an SF set is held by a cluster and dirty in the SLC in group 1.
    The group is powered down, and a read that takes the model's SF victim V is timed so that its
    pass reaches the pipeline in the cycle the flush walk reaches V's SLC set, or one or two
    cycles either side. With the read's pass in that cycle, the flush pass that hands V to a
    flush tracker follows it by one cycle, and one cycle later the order is the mirror. Ingress
    must refuse the second tracker of V, and the back-invalidation, the flush and the read must all
    end as the model says."""
    env = await start(dut, dmt=True, dct=True)
    probe = PipeProbe(env)
    pipe = env.dut.u_dut.u_pipe
    geo = env.model.geo
    attempts = []
    for attempt, offset in enumerate((0, 1, -1, 2, -2)):
        sf_set = 0x21 + 2 * attempt
        tag_base = next(base for base in range(0x2000 + 0x100 * attempt, 0x8000, 0x10)
                        if min(geo.slc_set(geo.sf_line(sf_set, base + index)) for index in range(16)) >= 8)
        lines = await dirty_in_group(env, sf_set, tag_base)
        victim_way = env.model.sf.choose_victim(sf_set)
        victim = env.model.sf.line_of(sf_set, victim_way)
        victim_set = env.model.slc.lookup(victim)[0]
        newcomer = next(geo.sf_line(sf_set, tag) << 6 for tag in range(0x9000, 0x9100)
                        if abs(geo.slc_set(geo.sf_line(sf_set, tag)) - victim_set) > 4
                        and env.config.mem_node(geo.sf_line(sf_set, tag) << 6) in FAST_NODES)

        # The walk starts at set 0 and takes one set a cycle until it first hands a dirty line
        first_dirty = min(env.model.slc.lookup(addr >> 6)[0] for addr in lines)
        expect(victim_set == first_dirty, f"V's set {victim_set} is not the first dirty set "
               f"{first_dirty}, so the walk's timing there is not known")
        clashes = len(probe.clashes)
        await set_off_req(env, 1 << FLUSH_GROUP)
        while not (int(pipe.flush_ready_o.value) and int(pipe.flush_set_i.value) == 0):
            await RisingEdge(env.clock)
        walk_start = env.cycle
        await env.wait_cycles(walk_start + victim_set + offset - READ_TO_PASS - env.cycle)
        launch = env.cycle
        reader = env.requesters[30].read("ReadShared", newcomer)
        await wait_group_state(env, FLUSH_GROUP, 1)
        flush_cycles = [c for c, fs in probe.flushes if fs == victim_set and c > launch][:1]
        pass_cycles = [c for c in probe.passes if launch <= c < launch + 12][:1]
        await env.wait_done([reader], limit=5_000)
        await env.drain()
        attempts.append((offset, len(probe.clashes) - clashes))
        env.log.info(f"offset {offset:+d}: V {victim:#x} in SLC set {victim_set}, the read's pass "
                     f"taken at {pass_cycles} and the flush pass of V's set at {flush_cycles}, second "
                     f"trackers of a line refused {probe.clashes[clashes:]}")
        await set_off_req(env, 0)
        await env.wait_cycles(2)
        await wait_group_state(env, FLUSH_GROUP, 0, limit=50_000)
        model_power_up_group(env, FLUSH_GROUP)
    kinds = {kind for _, kind in probe.clashes}
    expect(kinds == {"flush pass", "evicting pass"}, f"the sweep refused a second tracker only for "
           f"{sorted(kinds)}, so it did not reach both orders: {attempts}")
    env.log.info(f"row 35 reached in both orders: refusals over offsets {attempts}")
    probe.running = False
    await finish(env)
