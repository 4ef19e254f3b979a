"""Directed corner cases: races on one line, an atomic on an owned line, power-down under a fill,
starvation under retry, full write-back queue with every line buffer held, and a completing pass
that waits while its tracker's victim goes to the write-back queue."""

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from hnf_accept import set_off_req, slc_set_lines, wait_group_state
from hnf_atomics import atomic_line, operand_enables
from hnf_links import generate_block
from hnf_common import (ST_I, ST_UC, ST_UD, arrays_status, expect, fill_slc_set, finish, own_line, read,
                        read_rows, sf_set_lines, start, step)


@cocotb.test()
async def back_invalidation_races_same_cluster(dut):
    """The only holder of a full SF set sends CleanUnique or Evict for the predicted victim line while
    another cluster's miss in the set back-invalidates a line of that holder."""
    env = await start(dut)
    owner = env.requesters[7]
    rounds = [(offset, opcode) for offset in (-2, 0, 1, 3, 6) for opcode in ("CleanUnique", "Evict")]
    for round_index, (offset, opcode) in enumerate(rounds):
        sf_set = 0x300 + 17 * round_index
        lines = sf_set_lines(env, sf_set, 17, tag_base=0x2000 + 0x40 * round_index)
        for addr in lines[:16]:
            await read(env, owner.nid, "ReadClean", addr)
        env.scoreboard.apply_pending()
        sf = env.model.sf
        victim = sf.line_of(sf_set, sf.choose_victim(sf_set)) << 6
        expect(victim in lines[:16], f"predicted victim {victim:#x} is not one of the owner's lines")
        before = env.model.events["SF_BACK_INV"]
        txns = []
        for cycle in range(-3, 8):
            if cycle == 0:
                txns.append(env.requesters[20].read("ReadShared", lines[16]))
            if cycle == offset:
                txns.append(owner.request(opcode, victim))
            await env.wait_cycles(1)
        await env.wait_done(txns, limit=10_000)
        env.log.info(f"{opcode} {offset} cycles after the miss: "
                     f"{env.model.events['SF_BACK_INV'] - before} back-invalidations")
        expect(owner.state(victim >> 6) == ST_I or opcode == "CleanUnique",
               f"owner still holds {victim:#x} after Evict")
    expect(env.model.events["SF_BACK_INV"] >= 6, f"only {env.model.events['SF_BACK_INV']} back-invalidations in "
           f"{len(rounds)} rounds, so the race was hardly exercised")
    await finish(env)


@cocotb.test()
async def dirty_write_back_crossing_snoop(dut):
    """A cluster writes back its dirty line while another cluster's read snoops it, in both orders."""
    env = await start(dut)
    index = 0
    for opcode in ("ReadUnique", "ReadShared", "ReadClean"):
        for offset in range(-3, 4):
            addr = (0x5C_0000 + index) << 6
            index += 1
            owner = env.requesters[1 + index % 8]
            reader = env.requesters[16 + index % 8]
            await read(env, owner.nid, "ReadShared", addr)
            expect(owner.state(addr >> 6) == ST_UC, f"owner of {addr:#x} not UC")
            data = env.rng.getrandbits(512)
            owner.store(addr >> 6, data)
            txns = []
            for cycle in range(-3, 4):
                if cycle == 0:
                    txns.append(reader.read(opcode, addr))
                if cycle == offset:
                    txns.append(owner.request("WriteBackFull", addr))
                await env.wait_cycles(1)
            await env.wait_done(txns, limit=5_000)
            got = txns[0] if txns[0].opcode == opcode else txns[1]
            expect(got.data == data, f"{opcode} with the write-back {offset} cycles after it read "
                   f"{got.data:#x}, the owner had written {data:#x}")
    await finish(env)


@cocotb.test()
async def compare_and_swap_on_owned_line(dut):
    """A 16-byte compare-and-swap from an I/O requester on a line a cluster holds dirty, once matching
    and once not, and then one from a cluster on a line another cluster owns."""
    env = await start(dut)
    addr = 0x5D_0000 << 6
    line = addr >> 6
    owner = env.requesters[3]
    io = env.requesters[34]
    await read(env, owner.nid, "ReadShared", addr)
    dirty = int.from_bytes(bytes((7 * byte + 1) & 0xFF for byte in range(64)), "little")
    owner.store(line, dirty)
    offset = 0x30
    be = operand_enables("AtomicCompare", 5, addr | offset)
    compare_mask = ((1 << 128) - 1) << (8 * offset)
    swap = int.from_bytes(bytes(0xA0 + byte for byte in range(16)), "little") << (8 * 0x20)

    # Compare equal: bytes 0x30..0x3F match the owner's data, bytes 0x20..0x2F are swapped in
    txn = io.request("AtomicCompare", addr | offset, data=(dirty & compare_mask) | swap, be=be, size=5)
    await env.wait_done([txn], limit=5_000)
    expect(txn.data == dirty, f"CAS returned {txn.data:#x}, the owner's dirty line is {dirty:#x}")
    expect(owner.state(line) == ST_I, f"the owner keeps the line in state {owner.state(line)} after SnpUnique")
    swapped = atomic_line("AtomicCompare", 0, 5, addr | offset, dirty, (dirty & compare_mask) | swap)
    expect(swapped != dirty, "the compare should have matched")

    # Compare unequal: the line stays as it is
    txn = io.request("AtomicCompare", addr | offset, data=compare_mask | swap, be=be, size=5)
    await env.wait_done([txn], limit=5_000)
    expect(txn.data == swapped, f"second CAS returned {txn.data:#x}, expected {swapped:#x}")

    # A cluster's CAS on a line that another cluster holds dirty
    await read(env, 5, "ReadUnique", addr)
    env.requesters[5].store(line, dirty ^ swapped)
    txn = env.requesters[6].request("AtomicCompare", addr | 0x10, data=((dirty ^ swapped) & (((1 << 128) - 1) << 128)),
                                    be=operand_enables("AtomicCompare", 5, addr | 0x10), size=5)
    await env.wait_done([txn], limit=5_000)
    expect(txn.data == dirty ^ swapped, "the cluster's CAS did not see the owner's data")
    after = await read(env, 35, "ReadOnce", addr)
    expect(after.data == txn.plan.new_line, f"line after the CAS {after.data:#x}, expected {txn.plan.new_line:#x}")
    await finish(env)


@cocotb.test()
async def way_group_power_down_during_miss_fill(dut):
    """Instruction fills to empty sets wait on memory when group 0 starts going down; they must land
    outside group 0."""
    env = await start(dut, instr_alloc=True)
    for node in env.memory:
        node.latency = (300, 300)
    sets = [0x91, 0x222, 0x5F3, 0x6AA]
    fills = []
    for index, slc_set in enumerate(sets):
        addr = slc_set_lines(env, slc_set, 1, tag_base=0x7100 + index)[0]
        fills.append(env.requesters[index].read("ReadShared", addr, instr=1))
    while sum(node.reads for node in env.memory) < len(fills):
        await env.wait_cycles(1)
        expect(env.cycle < 50_000, "the fills never reached memory")
    await set_off_req(env, 1)
    await env.wait_done(fills, limit=5_000)
    await wait_group_state(env, 0, off=1, limit=50_000)
    for set_index, row in read_rows(env, "slc", sets).items():
        ways = [way for way in range(16) if row[way][0]]
        expect(ways and min(ways) >= 4, f"SLC set {set_index:#x}: fill in ways {ways}, group 0 was going down")
    for node in env.memory:
        node.latency = (20, 20)
    for index, txn in enumerate(fills):
        again = await read(env, 10 + index, "ReadShared", txn.addr)
        expect(again.data_origin == "node", f"filled line {txn.addr:#x} not served by the SLC")
    await finish(env)


@cocotb.test()
async def low_qos_not_starved_under_retry(dut):
    """Every general tracker busy, a stream of QoS 15 requests retried, and QoS 0 and 1 waiters:
    each low waiter is granted within STARVE_THRESH plus one tracker turnover."""
    env = await start(dut)
    threshold = 0x80
    latency = 150
    await env.apb.write(env.regs.SHN_STARVE_THRESH, threshold)
    env.scoreboard.starve_thresh = threshold
    for node in env.memory:
        node.latency = (latency, latency)
    high = []
    serial = 0
    for index in range(60):
        high.append(env.requesters[index % 24].read("ReadClean", (0x61_0000 + serial) << 6, qos=15))
        serial += 1
    await env.wait_cycles(20)
    low = [env.requesters[28 + index].read("ReadClean", (0x62_0000 + index) << 6, qos=index % 2)
           for index in range(4)]
    stop = env.cycle + 6 * threshold + 4 * latency
    while env.cycle < stop:
        for agent in (env.requesters[index] for index in range(24)):
            if len(agent.outstanding) < 3:
                high.append(agent.read("ReadClean", (0x61_0000 + serial) << 6, qos=15))
                serial += 1
        await env.wait_cycles(4)
        if all(txn.done.is_set() for txn in low):
            break
    await env.wait_done(low + high, limit=40_000)
    for txn in low:
        expect(txn.retries >= 1, f"{txn} was never retried, so it never waited")
        waited = txn.sent_cycle - txn.first_sent_cycle
        env.log.info(f"{txn} qos {txn.qos}: granted and resent {waited} cycles after its first send")
        expect(waited <= threshold + latency + 100, f"{txn} waited {waited} cycles, threshold {threshold}")
    expect(sum(txn.retries for txn in high) >= 20, "the high-QoS stream was hardly retried")
    await finish(env, limit=60_000)


@cocotb.test()
async def write_back_queue_and_line_buffers_full(dut):
    """16 copy-backs evicting dirty victims while 32 reads of lines dirty in clusters hold every line
    buffer, all into one SLC set full of dirty lines, with slow memory writes: nothing may deadlock."""
    env = await start(dut, watchdog=400_000)
    slc_set = 0x3C1
    for index, addr in enumerate(slc_set_lines(env, slc_set, 16, tag_base=0x100)):
        agent = env.requesters[index]
        await read(env, agent.nid, "ReadShared", addr)
        agent.store(addr >> 6, env.rng.getrandbits(512))
        await env.wait_done([agent.request("WriteBackFull", addr)], limit=3_000)
    await env.drain()

    copy_back_lines = slc_set_lines(env, slc_set, 16, tag_base=0x200)
    read_lines = slc_set_lines(env, slc_set, 32, tag_base=0x300)
    holders = [(env.requesters[index], addr) for index, addr in enumerate(copy_back_lines)]
    holders += [(env.requesters[index], addr) for index, addr in enumerate(read_lines)]
    reads = [agent.read("ReadShared", addr) for agent, addr in holders]
    await env.wait_done(reads, limit=20_000)
    for agent, addr in holders:
        expect(agent.store(addr >> 6, env.rng.getrandbits(512)), f"{agent.nid} cannot write {addr:#x}")
    await env.drain()

    for node in env.memory:
        node.write_latency = 400
    burst = [env.requesters[index].request("WriteBackFull", addr) for index, addr in enumerate(copy_back_lines)]
    burst += [env.requesters[(index + 16) % 32].read("ReadShared", addr) for index, addr in enumerate(read_lines)]
    await env.wait_done(burst, limit=30_000)
    env.log.info(f"48 requests done by cycle {env.cycle}; {env.scoreboard.memory_writes_seen} memory writes")
    await finish(env, limit=60_000)


async def crossing_round(env, addr, copy_back, crossing, offset, owner, other):
    """The owner sends its copy-back offset cycles after the other requester's request for the line."""
    line = addr >> 6
    owner_agent = env.requesters[owner]
    await step(env, owner, "ReadShared", addr)
    expect(owner_agent.state(line) == ST_UC, f"owner of {addr:#x} not UC")
    if copy_back != "WriteEvictFull":
        owner_agent.store(line, env.rng.getrandbits(512))
    txns = []
    for cycle in range(-3, 4):
        if cycle == 0:
            agent = env.requesters[other]
            if crossing.startswith("Read"):
                txns.append(agent.read(crossing, addr))
            else:
                enables = (1 << 64) - 1 if crossing != "WriteUniquePtl" else 0x0F0F_0F0F_0F0F_0F0F
                txns.append(agent.request(crossing, addr, data=env.rng.getrandbits(512), be=enables))
        if cycle == offset:
            txns.append(owner_agent.request(copy_back, addr))
        await env.wait_cycles(1)
    await env.wait_done(txns, limit=5_000)
    await env.drain()
    arrays_status(env)
    if copy_back == "WriteCleanFull" and owner_agent.state(line) != ST_I:
        await step(env, owner, "Evict", addr)
    for agent in (env.requesters[other],):
        if agent.cache and agent.state(line) != ST_I:
            await step(env, other, "WriteBackFull" if agent.state(line) == ST_UD else "Evict", addr)
    await step(env, 34, "ReadOnce", addr)


@cocotb.test()
async def copy_back_crossing_snoop(dut):
    """WriteBackFull, WriteCleanFull and WriteEvictFull from the owner, sent around a ReadUnique,
    ReadShared, MakeUnique, WriteUniqueFull or WriteUniquePtl of the line from elsewhere."""
    env = await start(dut)
    index = 0
    for copy_back in ("WriteBackFull", "WriteCleanFull", "WriteEvictFull"):
        for crossing, other in (("ReadUnique", 17), ("ReadShared", 18), ("MakeUnique", 19),
                                ("WriteUniqueFull", 33), ("WriteUniquePtl", 34)):
            for offset in (-2, 0, 2):
                addr = (0x5E_0000 + index) << 6
                index += 1
                await crossing_round(env, addr, copy_back, crossing, offset, 1 + index % 8, other)
    await finish(env)


@cocotb.test()
async def copy_back_crossing_clean_unique(dut):
    """Two sharers send CleanUnique around each other; the winner writes and sends WriteBackFull around
    the loser's next request, a ReadUnique."""
    env = await start(dut)
    for index, offset in enumerate((-2, -1, 0, 1, 2)):
        addr = (0x5F_0000 + index) << 6
        line = addr >> 6
        first, second = env.requesters[2], env.requesters[5]
        for agent in (first, second):
            await step(env, agent.nid, "ReadClean", addr)
        txns = []
        for cycle in range(-3, 4):
            if cycle == 0:
                txns.append(first.request("CleanUnique", addr))
            if cycle == offset:
                txns.append(second.request("CleanUnique", addr))
            await env.wait_cycles(1)
        await env.wait_done(txns, limit=5_000)
        await env.drain()
        arrays_status(env)
        granted = [txn for txn in txns if txn.comp["resp"] & 3 == ST_UC]
        expect(len(granted) == 1, f"CleanUnique {offset} cycles apart: {len(granted)} granted UC")
        winner = granted[0].agent
        loser = second if winner is first else first
        winner.store(line, env.rng.getrandbits(512))
        txns = []
        for cycle in range(-3, 4):
            if cycle == 0:
                loser.lines.pop(line, None)
                txns.append(loser.read("ReadUnique", addr))
            if cycle == offset:
                txns.append(winner.request("WriteBackFull", addr))
            await env.wait_cycles(1)
        await env.wait_done(txns, limit=5_000)
        await env.drain()
        arrays_status(env)
    await finish(env)


async def data_held(env, agent, limit=2_000):
    for _ in range(limit):
        if agent.held_data:
            return
        await RisingEdge(env.clock)
    raise AssertionError(f"cluster {agent.nid} got no CompDBIDResp within {limit} cycles")


async def victim_under_completing_pass(env, index, queued, opcode, state):
    """One round: `queued` copy-backs of lines in one full dirty SLC set wait with their data, then the
    writer's copy-back of a missing line in the same set allocates a way with a dirty victim. The
    queued copy-backs send data in state I and the writer in `state`, which its opcode does not imply,
    so each takes a completing pass, the queued ones first and one at a time because of the set
    interlock. Meanwhile the writer's victim is read into its buffer for the write-back queue.
    Returns True if the writer's completing pass was held in the issue register once the victim was
    in the buffer and before it left."""
    geo = env.model.geo
    addr = 0x0000_3579_8000 + index * 0x40_0000
    slc_set = geo.slc_set(addr >> 6)
    tag_base = 0x6100 + index * 0x20
    await fill_slc_set(env, addr, dirty=True, tag_base=tag_base)
    writer = env.requesters[14]
    if state != ST_I:
        await own_line(env, writer.nid, addr, dirty=state == ST_UD)

    # Copy-backs that hit, from clusters that do not hold their lines
    queue = []
    for number in range(queued):
        agent = env.requesters[1 + number]
        agent.hold_data = True
        agent.request("WriteBackFull", geo.slc_line(slc_set, tag_base + number) << 6)
        await data_held(env, agent)
        queue.append(agent)

    if state == ST_I:
        writer.lines.pop(addr >> 6, None)
    writer.hold_data = True
    txn = writer.request(opcode, addr)
    await data_held(env, writer)
    fill = txn.plan.fill
    expect(fill is not None and fill[3] is not None, f"the model evicted no victim for {txn}")

    # All data goes at once, the writer's last
    for agent in queue + [writer]:
        agent.hold_data = False
        agent.release_data()

    poc = env.dut.u_dut.u_poc
    slot = generate_block(poc, "g_trk", txn.tracker)
    victim_read = handoff = None
    reached = False
    for _ in range(400):
        await ReadOnly()
        if victim_read is None and int(slot.da_here.value):
            victim_read = env.cycle
        if handoff is None and int(slot.mem_here.value):
            handoff = env.cycle
        held = (int(poc.u_pass_issue.held_q.value) >> txn.tracker) & 1
        if held and victim_read is not None and (handoff is None or env.cycle <= handoff):
            reached = True
        if handoff is not None:
            break
        await RisingEdge(env.clock)
    expect(handoff is not None, f"round {index}: the victim did not leave for the write-back queue")
    await env.drain()
    env.log.info(f"round {index}, {queued} queued, {opcode} in state {state}: victim read {victim_read}, handoff "
                 f"{handoff}, reached {reached}")

    # The scoreboard checks where the line comes from
    await step(env, 33, "ReadOnce", addr)
    return reached


@cocotb.test()
async def completing_pass_waits_over_victim_handoff(dut):
    """A copy-back's completing pass and the write of its dirty victim, which hands the line buffer to
    the write-back queue. The pass must neither be held in the issue register naming the buffer that
    has gone nor decide on the data facts that the handoff clears. The number of queued completing
    passes moves the writer's pass across the handoff."""
    env = await start(dut)
    reached = 0
    rounds = [(queued, "WriteBackFull", state) for state in (ST_I, ST_UC) for queued in (5, 6, 7, 8, 9, 11)]
    rounds += [(queued, "WriteEvictFull", ST_UD) for queued in (7, 9, 11)]
    for index, (queued, opcode, state) in enumerate(rounds):
        reached += await victim_under_completing_pass(env, index, queued, opcode, state)
    expect(reached >= 2, f"only {reached} rounds held the completing pass while the victim was in the buffer")
    await finish(env)
