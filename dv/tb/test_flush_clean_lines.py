"""Clean lines of a closing way group: a power-down withdrawn in mid-walk, and a partition at its
capacity limit while the walk drops its lines."""

import collections

import cocotb

from hnf_accept import ram_states, set_off_req, slc_set_lines, wait_group_state
from hnf_common import ST_I, ST_UC, expect, finish, read_rows, set_capacity, start
from hnf_flits import P
from hnf_power import group_ways, power_up_group

GROUP = 0
IO_REQUESTERS = range(32, 36)


async def place_group_lines(env, slc_set, dirty_flags, tag_base, part_id=0):
    """Fill ways 0 to 3 of an empty set in order by copy-backs. Returns the lines placed."""
    lines = slc_set_lines(env, slc_set, len(dirty_flags), tag_base=tag_base)
    for way, (addr, dirty) in enumerate(zip(lines, dirty_flags)):
        agent = env.requesters[(slc_set + way) % 32]
        txn = agent.read("ReadShared", addr)
        await env.wait_done([txn], limit=3_000)
        expect(agent.state(addr >> 6) == ST_UC, f"{addr:#x} not granted UC")
        if dirty:
            agent.store(addr >> 6, env.rng.getrandbits(512))
        txn = agent.request("WriteBackFull" if dirty else "WriteEvictFull", addr, part_id=part_id)
        await env.wait_done([txn], limit=3_000)
        slc_set_now, placed_way = env.model.slc.lookup(addr >> 6)
        expect(placed_way == way, f"{addr:#x} placed in way {placed_way} of set {slc_set_now:#x}, not way {way}")
    await env.drain()
    return [addr >> 6 for addr in lines]


def free_agent(env, line, busy):
    """A cluster that does not hold the line and has room for a request, or an I/O requester."""
    rng = env.rng
    if rng.random() < 0.3:
        agent = env.requesters[rng.choice(IO_REQUESTERS)]
    else:
        agent = env.requesters[rng.randrange(32)]
        if agent.state(line) != ST_I:
            return None
    if len(agent.outstanding) >= 3 or (agent.nid, line) in busy:
        return None
    return agent


class FlushLog:
    """Ways that the flush passes dropped or handed on, with their cycles."""

    def __init__(self, env):
        self.env = env
        self.dropped = {}
        self.handed = {}
        env.flush_pass_listeners.append(self._take)

    def _take(self, flush):
        if flush.clean_way is not None:
            self.dropped[flush.slc_set, flush.clean_way] = self.env.cycle
        if flush.dirty_way is not None:
            self.handed[flush.slc_set, flush.dirty_way] = self.env.cycle

    def sets_reached(self):
        return {slc_set for slc_set, _ in list(self.dropped) + list(self.handed)}


class ReadTraffic:
    """Reads of the given lines from clusters and I/O requesters, a few cycles apart."""

    def __init__(self, env, lines, gap=(2, 10)):
        self.env = env
        self.lines = lines
        self.gap = gap
        self.stop = False
        self.busy = set()
        self.pending = []
        self.origins = collections.Counter()
        self.runner = cocotb.start_soon(self._run())

    def _retire(self):
        for entry in [entry for entry in self.pending if entry[2].done.is_set()]:
            self.pending.remove(entry)
            agent, line, txn = entry
            self.busy.discard((agent.nid, line))
            origin = txn.data_origin
            self.origins["hit" if origin == "node" else "miss" if origin.startswith("memory") else "forwarded"] += 1

    async def _run(self):
        rng = self.env.rng
        while not self.stop:
            self._retire()
            line = rng.choice(self.lines)
            agent = free_agent(self.env, line, self.busy)
            if agent is not None:
                opcode = "ReadOnce" if not agent.cache else rng.choice(("ReadShared", "ReadClean"))
                self.busy.add((agent.nid, line))
                self.pending.append((agent, line, agent.read(opcode, line << 6)))
            await self.env.wait_cycles(rng.randrange(*self.gap))

    async def finish(self):
        self.stop = True
        await self.runner
        await self.env.wait_done([txn for _, _, txn in self.pending], limit=10_000)
        self._retire()


@cocotb.test()
async def power_down_withdrawn_with_clean_lines(dut):
    """Group 0 holds mostly clean lines in sixteen sets spread over the walk. OFF_REQ is withdrawn when
    the walk has reached about half of them, while reads of those lines arrive. The lines the walk
    dropped or wrote back must miss, the others must still hit, and copy-backs to the same sets must
    take the ways the walk emptied. The group then goes down for good and powers up again."""
    env = await start(dut, watchdog=200_000)
    sets = [0x40 + 0x80 * index for index in range(16)]
    placed = {}
    dirty_lines = set()
    for index, slc_set in enumerate(sets):
        flags = [index % 3 == 0 and way == index % 4 for way in range(4)]
        lines = await place_group_lines(env, slc_set, flags, tag_base=0x4400)
        placed[slc_set] = lines
        dirty_lines.update(line for line, dirty in zip(lines, flags) if dirty)
    all_lines = [line for lines in placed.values() for line in lines]
    log = FlushLog(env)

    # Reads run across the power-down and its withdrawal
    traffic = ReadTraffic(env, all_lines)
    await env.wait_cycles(100)
    await set_off_req(env, 1 << GROUP)
    requested = env.cycle
    while len(log.sets_reached() & set(sets)) < len(sets) // 2:
        await env.wait_cycles(1)
        expect(env.cycle - requested < 40_000, f"the walk reached only {sorted(log.sets_reached())} in "
               f"{env.cycle - requested} cycles")
    await set_off_req(env, 0)
    withdrawn = env.cycle
    cycles = await wait_group_state(env, GROUP, off=0, limit=5_000, poll=4)
    expect(ram_states(dut)[GROUP] == P["PWR_ON"], f"sram_pwr_o group {GROUP} is {ram_states(dut)[GROUP]} after "
           f"the power-down was withdrawn")
    await env.wait_cycles(400)
    await traffic.finish()
    await env.drain()
    env.log.info(f"OFF_REQ withdrawn {withdrawn - requested} cycles after it was set, group open after {cycles} "
                 f"more: {len(log.dropped)} clean lines dropped and {len(log.handed)} dirty lines handed on in "
                 f"sets {sorted(hex(s) for s in log.sets_reached())}, reads {dict(traffic.origins)}")

    # What the walk took out is gone from the SLC, and the rest is still there
    removed = {placed[slc_set][way] for slc_set, way in list(log.dropped) + list(log.handed)}
    kept = [line for line in all_lines if line not in removed]
    expect(removed and kept, f"the withdrawal left {len(kept)} of {len(all_lines)} lines, so it did not meet the "
           f"walk in mid-way")
    expect(traffic.origins["hit"] and traffic.origins["miss"], f"reads during the walk {dict(traffic.origins)}")
    # ReadNoSnp snoops no cluster, so it is served by the SLC exactly when the line is there
    for index, line in enumerate(all_lines):
        agent = env.requesters[IO_REQUESTERS[index % len(IO_REQUESTERS)]]
        txn = agent.read("ReadNoSnp", line << 6)
        await env.wait_done([txn], limit=3_000)
        if line in removed:
            expect(txn.data_origin != "node", f"line {line:#x}, which the walk took out, was served by the SLC")
        else:
            expect(txn.data_origin == "node", f"line {line:#x}, which the walk left, was served by "
                   f"{txn.data_origin}")

    # The group takes fills again, first in the ways the walk emptied
    for index, slc_set in enumerate(sets):
        emptied = sorted(way for (s, way) in list(log.dropped) + list(log.handed) if s == slc_set)
        addr = slc_set_lines(env, slc_set, 1, tag_base=0x4500)[0]
        agent = env.requesters[index % 32]
        txn = agent.read("ReadShared", addr)
        await env.wait_done([txn], limit=3_000)
        dirty = index % 2 == 0
        if dirty:
            agent.store(addr >> 6, env.rng.getrandbits(512))
        copy_back = agent.request("WriteBackFull" if dirty else "WriteEvictFull", addr)
        await env.wait_done([copy_back], limit=3_000)
        way = copy_back.plan.fill[2]
        expect(way == (emptied[0] if emptied else 4), f"copy-back to set {slc_set:#x} took way {way}, the walk "
               f"emptied ways {emptied}")
    await env.drain()

    # Down for good, then up again
    await set_off_req(env, 1 << GROUP)
    await wait_group_state(env, GROUP, off=1, limit=50_000)
    expect(ram_states(dut)[GROUP] == P["PWR_OFF"], f"sram_pwr_o group {GROUP} is {ram_states(dut)[GROUP]}")
    for slc_set, row in read_rows(env, "slc", sets).items():
        valid = [way for way in group_ways(GROUP) if row[way][0]]
        expect(not valid, f"SLC set {slc_set:#x}: ways {valid} of OFF group {GROUP} still valid")
    await set_off_req(env, 0)
    await wait_group_state(env, GROUP, off=0, limit=50_000)
    power_up_group(env.model, GROUP)
    for index, addr in enumerate(slc_set_lines(env, sets[3], 2, tag_base=0x4600)):
        agent = env.requesters[20 + index]
        await env.wait_done([agent.read("ReadShared", addr)], limit=3_000)
        copy_back = agent.request("WriteEvictFull", addr)
        await env.wait_done([copy_back], limit=3_000)
        expect(copy_back.plan.fill[2] == index, f"copy-back after the power-up took way {copy_back.plan.fill[2]}, "
               f"not way {index}")
    await finish(env)


@cocotb.test()
async def capacity_limit_meets_clean_drops(dut):
    """Partition 9 has a capacity limit of 8 lines and holds 8, all in group 0 of two sets, six of them
    clean. While group 0 goes down, partition 9 sends copy-backs to those sets and to two empty ones.
    Until a flush pass takes one of its lines out, the partition is at its limit and a copy-back has no
    candidate (its own lines are all in the closing group), and after it the copy-back takes a free
    way. The model drops each line at its flush pass, and each copy-back's line is read back, so the
    node's choice is checked copy-back by copy-back, and PART_OCCUPANCY at the end."""
    env = await start(dut, watchdog=200_000)
    rng = env.rng
    part_id = 9
    limit = 8
    await set_capacity(env, part_id, limit)
    owned_sets = {0x0A0: [False, False, True, False], 0x5A0: [False, True, False, False]}
    spare_sets = [0x2A0, 0x7A0]
    owned = []
    for slc_set, flags in owned_sets.items():
        owned += await place_group_lines(env, slc_set, flags, tag_base=0x4700, part_id=part_id)
    expect(env.model.occupancy[part_id] == limit, f"partition {part_id} holds {env.model.occupancy[part_id]} "
           f"lines, not {limit}")
    log = FlushLog(env)
    serial = {"next": 0}
    results = []

    async def copy_back(slc_set, dirty):
        serial["next"] += 1
        addr = slc_set_lines(env, slc_set, 1, tag_base=0x4800 + serial["next"])[0]
        agent = env.requesters[serial["next"] % 32]
        txn = agent.read("ReadShared", addr)
        await env.wait_done([txn], limit=10_000)
        expect(agent.state(addr >> 6) == ST_UC, f"{addr:#x} not granted UC")
        if dirty:
            agent.store(addr >> 6, rng.getrandbits(512))
        write = agent.request("WriteBackFull" if dirty else "WriteEvictFull", addr, part_id=part_id)
        await env.wait_done([write], limit=10_000)
        results.append((env.cycle, slc_set, write.plan.fill[0], write.plan.fill[2]))

        # A read back shows at the ports whether the line was allocated
        reader = env.requesters[rng.choice(IO_REQUESTERS)]
        await env.wait_done([reader.read("ReadNoSnp", addr)], limit=10_000)

    # At the limit before the power-down: no way for a new line of the partition
    await copy_back(spare_sets[0], False)
    expect(results[-1][2] != "fill", f"copy-back of partition {part_id} at its limit allocated way "
           f"{results[-1][3]} in a set where it holds no line")

    # Copy-backs and reads while the walk drops the partition's lines
    reads = ReadTraffic(env, owned, gap=(4, 16))
    await set_off_req(env, 1 << GROUP)
    requested = env.cycle
    tasks = []
    while not env.groups_off >> GROUP & 1:
        tasks.append(cocotb.start_soon(copy_back(rng.choice(list(owned_sets) + spare_sets), rng.random() < 0.4)))
        await env.wait_cycles(rng.randrange(10, 30))
        expect(env.cycle - requested < 40_000, f"group {GROUP} not OFF {env.cycle - requested} cycles after OFF_REQ")
    for task in tasks:
        await task
    await reads.finish()
    await env.drain()
    during = [entry for entry in results if entry[0] > requested]
    first_drop = min(log.dropped.values(), default=None)
    refused = sum(1 for entry in during if entry[2] != "fill")
    allocated = sum(1 for entry in during if entry[2] == "fill")
    env.log.info(f"group {GROUP} OFF {env.cycle - requested} cycles after OFF_REQ, first clean line of the "
                 f"partition dropped {None if first_drop is None else first_drop - requested} cycles after it: "
                 f"{len(during)} copy-backs, {allocated} allocated and {refused} not, reads {dict(reads.origins)}")
    expect(len(log.dropped) == 6 and len(log.handed) == 2,
           f"{len(log.dropped)} clean lines dropped and {len(log.handed)} handed on, 6 and 2 placed")
    expect(refused and allocated, f"copy-backs during the walk: {allocated} allocated and {refused} not, so the "
           f"limit and the walk's drops did not both decide")

    # The node's count against the model's
    await env.apb.write(env.regs.SHN_PART_SEL, part_id)
    got = await env.apb.read(env.regs.SHN_PART_OCCUPANCY)
    want = env.model.occupancy[part_id]
    held = sum(1 for row in env.model.slc.sets.values() for entry in row if entry.valid and entry.part_id == part_id)
    expect(got == want == held, f"PART_OCCUPANCY of partition {part_id} is {got}, the model counts {want} and "
           f"holds {held} lines")
    await finish(env)
