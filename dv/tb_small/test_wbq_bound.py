"""Back-invalidations waiting for the write-back queue while memory holds write credit back."""

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from hnf_common import ST_UC, expect, finish, start
from hnf_flits import P

# Spec bound on a back-invalidation's wait for the kept entry, in cycles in which the queue has a
# free entry: 64 turns of at most 80 such cycles each
TURN_CYCLES = 80
WAIT_BOUND = 64 * TURN_CYCLES

HELD_NODE = 5
READ_NODES = (0, 1, 2, 3)
N_WBQ = 16
SETUP_CREDITS = 8
VICTIM_SETS = (0x11, 0x2A, 0x47, 0x6C)
LATE_SET = 0x55
READS_PER_SET = 3
QUIET = 300
SINGLE_CREDITS = 4
# Row 42 saw reads of other nodes held off for 5,000 cycles by spinning back-invalidations
SIDE_SETS = (0x30, 0x61)
SIDE_READS = 8
SIDE_LIMIT = 2_000


def lines_on_nodes(env, sf_set, nodes, count, tag_base):
    geo = env.model.geo
    found = []
    tag = tag_base
    while len(found) < count:
        line = geo.sf_line(sf_set, tag)
        if env.config.mem_node(line << 6) in nodes:
            found.append(line << 6)
        tag += 1
    return found


class QueueProbe:
    """Samples the write-back queue's allocations and fullness every cycle."""

    def __init__(self, env):
        self.env = env
        pipe = env.dut.u_dut.u_pipe
        self.alloc_valid = pipe.wbq_alloc_valid_o
        self.alloc = pipe.wbq_alloc_o
        self.full = pipe.wbq_full_i
        self.nearly_full = pipe.wbq_nearly_full_i
        self.line_shift = P["LB_W"] + P["PART_W"]
        self.allocs = []
        self.free_cycles = 0
        self.running = True
        cocotb.start_soon(self._run())

    async def _run(self):
        while self.running:
            await ReadOnly()
            if int(self.alloc_valid.value):
                self.allocs.append((self.env.cycle, int(self.alloc.value) >> self.line_shift,
                                    self.free_cycles))
            if not int(self.full.value):
                self.free_cycles += 1
            await RisingEdge(self.env.clock)

    def used(self):
        return int(self.nearly_full.value), int(self.full.value)


async def own_dirty(env, addresses):
    """Each line read as its only holder by one cluster, then written there (UD)."""
    txns = [env.requesters[index % 30].read("ReadShared", addr) for index, addr in enumerate(addresses)]
    await env.wait_done(txns, limit=20_000)
    for index, addr in enumerate(addresses):
        agent = env.requesters[index % 30]
        expect(agent.state(addr >> 6) == ST_UC, f"cluster {index % 30} holds {addr:#x} in state "
               f"{agent.state(addr >> 6)}, not UC, so the setup is wrong")
        agent.store(addr >> 6, env.rng.getrandbits(512))


async def wait_until(env, condition, limit, text):
    start_cycle = env.cycle
    while not condition():
        expect(env.cycle - start_cycle < limit, f"{text} not seen within {limit} cycles; "
               f"{env.outstanding_summary()}")
        await RisingEdge(env.clock)


def back_inv_lines(env, dirty):
    """Lines of the back-invalidations so far whose holder has dirty data for memory."""
    return {line for line, items in env.scoreboard.back_invs.items() if items and line in dirty}


async def fill_queue(env, probe, held_lines):
    """Writes to the held node: the node's own credits carry the first ones to memory, and the
    rest stay in the queue, which other passes fill up to the kept entry."""
    env.mem_req.held.add(HELD_NODE)
    writers = [32 + index % 4 for index in range(len(held_lines))]
    writes = [env.requesters[nid].request("WriteNoSnpFull", addr, data=env.rng.getrandbits(512))
              for nid, addr in zip(writers, held_lines)]
    await wait_until(env, lambda: env.memory[HELD_NODE].write_count >= SETUP_CREDITS
                     and len(probe.allocs) >= len(held_lines), 5_000, "the writes in the queue")
    await env.wait_cycles(50)
    expect(probe.used() == (1, 0), f"the queue is not at one free entry: (nearly full, full) = "
           f"{probe.used()}")
    return writes


async def back_invalidations_start(env, new_lines, dirty, first_nid, least):
    """Reads of new lines in full SF sets of dirty lines, each giving a back-invalidation whose data
    must go to memory. Waits until no new one has started for QUIET cycles."""
    reads = [env.requesters[first_nid + index % 8].read("ReadShared", addr)
             for index, addr in enumerate(new_lines)]
    count = len(back_inv_lines(env, dirty))
    quiet = 0
    while quiet < QUIET:
        await RisingEdge(env.clock)
        now = len(back_inv_lines(env, dirty))
        quiet = 0 if now != count else quiet + 1
        count = now
    expect(count >= least, f"only {count} back-invalidations of dirty lines started, not {least}; "
           f"{env.outstanding_summary()}")
    return reads


@cocotb.test()
async def back_invalidations_wait_for_write_credit(dut):
    """Memory node 5 keeps its request credits while 23 writes to it arrive, so 15 stay in the
    write-back queue. Twelve reads then evict dirty lines from four full SF sets, and the dirty
    data of every back-invalidation is bound for node 5. The first takes the kept entry and the
    others wait, and at least six must wait at once. Eight reads of other memory nodes must then
    finish beside them within 2,000 cycles. Credit then comes back one write at a time, and each
    freed entry must go to a waiting back-invalidation within a turn, with turns by tracker
    number. Then it comes back for good
    while two more back-invalidations arrive. Every wait after that is measured in cycles in
    which the queue had a free entry, against the bound, and the scoreboard checks every response
    and memory's final data."""
    env = await start(dut, dmt=True, dct=True)
    probe = QueueProbe(env)

    # Dirty holders of every way of four SF sets, all written back to the held node
    dirty = set()
    for sf_set in VICTIM_SETS + (LATE_SET,):
        victims = lines_on_nodes(env, sf_set, [HELD_NODE], 16, 0x2000)
        await own_dirty(env, victims)
        dirty |= {addr >> 6 for addr in victims}
    await env.drain()

    # Fill the queue up to its kept entry
    fill_lines = lines_on_nodes(env, 0x7F, [HELD_NODE], SETUP_CREDITS + N_WBQ - 1, 0x6000)
    writes = await fill_queue(env, probe, fill_lines)
    env.log.info(f"cycle {env.cycle}: write-back queue at one free entry")

    # Back-invalidations of dirty lines arrive
    new_lines = []
    for sf_set in VICTIM_SETS:
        new_lines += lines_on_nodes(env, sf_set, READ_NODES, READS_PER_SET, 0x4000)
    reads = await back_invalidations_start(env, new_lines, dirty, 0, 6)
    bi_lines = back_inv_lines(env, dirty)
    queued = [line for _, line, _ in probe.allocs if line in bi_lines]
    expect(len(queued) == 1 and probe.used() == (1, 1),
           f"expected one back-invalidation in the kept entry and a full queue, saw {len(queued)} "
           f"and (nearly full, full) = {probe.used()}")
    waiting = bi_lines - set(queued)
    served = set(queued)
    env.log.info(f"cycle {env.cycle}: {len(waiting)} back-invalidations wait for an entry")
    expect(len(waiting) >= 6, f"only {len(waiting)} back-invalidations wait for an entry, not six")

    # Reads of other memory nodes beside the waiting back-invalidations must not starve
    side_lines = []
    for sf_set in SIDE_SETS:
        side_lines += lines_on_nodes(env, sf_set, READ_NODES, SIDE_READS // len(SIDE_SETS), 0x5000)
    side_start = env.cycle
    side_reads = [env.requesters[8 + index].read("ReadShared", addr)
                  for index, addr in enumerate(side_lines)]
    await env.wait_done(side_reads, limit=SIDE_LIMIT)
    expect(probe.used() == (1, 1) and not (back_inv_lines(env, dirty) & set(
           line for _, line, _ in probe.allocs)) - served,
           "the queue drained while the side reads ran, so they did not meet waiting back-invalidations")
    env.log.info(f"{len(side_reads)} reads of other memory nodes done in {env.cycle - side_start} "
                 f"cycles beside {len(waiting)} waiting back-invalidations (limit {SIDE_LIMIT})")

    # One write's credit at a time: each freed entry is the kept one, so only a waiting
    # back-invalidation may take it, within one turn, and turns go round by tracker number
    order = []
    for step in range(SINGLE_CREDITS):
        count = len(probe.allocs)
        free_before = probe.free_cycles
        env.mem_req.held.discard(HELD_NODE)
        await RisingEdge(env.clock)
        env.mem_req.held.add(HELD_NODE)
        await wait_until(env, lambda: len(probe.allocs) > count, 2_000,
                         f"an allocation after single credit {step}")
        cycle, line, free_at = probe.allocs[count]
        expect(line in back_inv_lines(env, dirty) - served, f"credit {step}: line {line:#x} took "
               f"the freed entry, not a waiting back-invalidation")
        expect(free_at - free_before <= TURN_CYCLES,
               f"credit {step}: the back-invalidation of {line:#x} took the entry after "
               f"{free_at - free_before} cycles with a free entry, over one turn ({TURN_CYCLES})")
        env.log.info(f"single credit {step}: back-invalidation of {line:#x} queued at cycle {cycle}, "
                     f"{free_at - free_before} cycles after an entry was free")
        waiting.discard(line)
        served.add(line)
        order.append(env.scoreboard.back_invs[line][0].trk)
    wraps = sum(1 for before, after in zip(order, order[1:]) if after <= before)
    expect(wraps <= 1, f"single credits went to trackers {order}, not round by tracker number")

    # Credit comes back for good, and younger back-invalidations join while the older ones wait
    release = env.cycle
    free_at_release = probe.free_cycles
    env.mem_req.held.discard(HELD_NODE)
    late = lines_on_nodes(env, LATE_SET, READ_NODES, 2, 0x4000)
    reads += [env.requesters[20 + index].read("ReadShared", addr) for index, addr in enumerate(late)]
    await env.wait_done(writes + reads, limit=20_000)
    await env.drain()
    probe.running = False

    queued = {}
    for cycle, line, free_at in probe.allocs:
        queued.setdefault(line, (cycle, free_at))
    later = back_inv_lines(env, dirty) - served
    missing = sorted(hex(line) for line in later if line not in queued)
    expect(not missing, f"back-invalidations of {missing} never took a write-back queue entry")
    waits = [(line, queued[line][0] - release, queued[line][1] - free_at_release) for line in later]
    env.log.info(f"{len(waits)} back-invalidations queued after credit came back: longest "
                 f"{max(item[1] for item in waits)} cycles, longest in cycles with a free entry "
                 f"{max(item[2] for item in waits)} (bound {WAIT_BOUND})")
    for line, cycles, free in waits:
        expect(free <= WAIT_BOUND, f"the back-invalidation of {line:#x} waited {free} cycles with a "
               f"free entry after credit came back, over the bound of {WAIT_BOUND}")
    await finish(env)
