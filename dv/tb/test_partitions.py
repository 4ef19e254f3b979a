"""Partitions at the top level: way masks and capacity limits in one SLC set, and the bandwidth limit."""

import cocotb

from hnf_common import expect, finish, own_line, set_capacity, set_way_mask, start, step
from hnf_model import Region

# partition: (way mask, capacity limit)
PARTITIONS = {1: (0x00FF, 32768), 2: (0xFF00, 32768), 3: (0xFFFF, 4)}


async def occupancy(env, part_id):
    await env.apb.write(env.regs.SHN_PART_SEL, part_id)
    return await env.apb.read(env.regs.SHN_PART_OCCUPANCY)


@cocotb.test()
async def way_masks_and_capacity_in_one_set(dut):
    """Three partitions fill one SLC set by copy-backs: two with disjoint way masks, and one with every
    way but a capacity of 4 lines, which then only replaces its own lines."""
    env = await start(dut)
    for part_id, (mask, limit) in PARTITIONS.items():
        await set_way_mask(env, part_id, mask)
        await set_capacity(env, part_id, limit)
    geo = env.model.geo
    slc_set = 0x2B7
    order = [1, 2, 3, 3, 1, 3, 2, 3, 3, 1, 2, 3] * 4
    for index, part_id in enumerate(order):
        addr = geo.slc_line(slc_set, 0x800 + index) << 6
        cluster = index % 30
        dirty = index % 3 == 0
        await own_line(env, cluster, addr, dirty=dirty)
        txn = await step(env, cluster, "WriteBackFull" if dirty else "WriteEvictFull", addr, part_id=part_id)
        kind, _, way, _ = txn.plan.fill
        mask = PARTITIONS[part_id][0]
        expect(way is None or (mask >> way) & 1, f"the model put partition {part_id}'s line in way {way}")
    row = env.model.slc.row(slc_set)
    for part_id in PARTITIONS:
        held = sum(1 for entry in row if entry.valid and entry.part_id == part_id)
        got = await occupancy(env, part_id)
        want = env.model.occupancy[part_id]
        expect(got == want, f"partition {part_id}: PART_OCCUPANCY {got}, the model counts {want}")
        expect(held == want, f"partition {part_id}: {held} lines in the set, occupancy {want}")
    expect(env.model.occupancy[3] <= 4, f"partition 3 holds {env.model.occupancy[3]} lines over its limit of 4")
    await finish(env)


@cocotb.test()
async def bandwidth_limit_yields_to_others(dut):
    """Partition 6 may send 4 memory requests a window and partition 7 has no limit. Both send 24 reads
    that miss at once: past its 4th request in the window, partition 6 goes only when partition 7 has
    none waiting."""
    # Every line maps to memory node 0, whose credits come back late, so that requests queue at the
    # arbiter and the two partitions compete there
    env = await start(dut, regions=[Region(0, (1 << 48) - 0x1000)])
    env.mem_req.withhold = 1.0
    window = 8192
    limit = 4
    await env.apb.write(env.regs.SHN_BW_WINDOW, window)
    await env.apb.write(env.regs.SHN_PART_SEL, 6)
    await env.apb.write(env.regs.SHN_PART_BW_LIMIT, limit)
    for node in env.memory:
        node.latency = (40, 40)
    sent = []
    record = env.scoreboard.memory_request

    def memory_request(node, flit, cycle):
        sent.append((cycle, flit["part_id"]))
        record(node, flit, cycle)

    env.scoreboard.memory_request = memory_request
    reads = []
    for index in range(24):
        for part_id, base in ((6, 0x31_0000), (7, 0x32_0000)):
            agent = env.requesters[(index + 16 * (part_id - 6)) % 32]
            reads.append(agent.read("ReadShared", (base + index) << 6, part_id=part_id))
    start_cycle = env.cycle
    await env.wait_done(reads, limit=20_000)
    expect(env.cycle - start_cycle < window, "the reads took longer than one bandwidth window")
    limited = [position for position, (_, part_id) in enumerate(sent) if part_id == 6]
    others = [position for position, (_, part_id) in enumerate(sent) if part_id == 7]
    expect(len(limited) == 24 and len(others) == 24, f"memory reads by partition: {len(limited)}, {len(others)}")
    overtaken = [position for position in limited[limit:] if position < others[-1]]
    env.log.info(f"memory request order by partition: {''.join(str(p - 5) for _, p in sent)}")
    # Reads of partition 7 still in the node's request buffer when partition 6 goes are not yet at the
    # arbiter, so a few may follow; more than four would mean the limit was not applied
    expect(len(overtaken) <= 4, f"{len(overtaken)} requests of partition 6 past its limit went ahead of "
           f"partition 7's last one")
    await finish(env)
