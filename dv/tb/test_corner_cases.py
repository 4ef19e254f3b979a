"""Directed corner cases: races on one line, an atomic on an owned line, power-down under a fill,
starvation under retry, and full write-back queue with every line buffer held."""

import cocotb

from hnf_accept import RawPort, line_from_beats, model_flush_group, set_off_req, slc_set_lines, wait_group_state
from hnf_common import ST_I, ST_UC, ST_UD, arrays_status, expect, finish, read, read_rows, sf_set_lines, start, step
from hnf_flits import SNP_NAME
from hnf_protocol import atomic_result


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


def snoops_left_out(env, line):
    """Keep the snoops of an atomic's line away from the scoreboard, which has no atomics yet."""
    scoreboard = env.scoreboard
    sent, answered = scoreboard.snoop_sent, scoreboard.snoop_answer
    seen = []

    def snoop_sent(flit, cycle):
        if flit["addr"] == line:
            seen.append(flit)
            return
        sent(flit, cycle)

    def snoop_answer(agent, flit, *args):
        if flit["addr"] == line:
            return
        answered(agent, flit, *args)

    scoreboard.snoop_sent = snoop_sent
    scoreboard.snoop_answer = snoop_answer
    return seen


async def atomic_compare(port, addr, txn_id, operand, be):
    port.send_request("AtomicCompare", addr, txn_id, size=5)
    dbid_resp = (await port.wait_for("DBIDResp", txn_id))[0][2]
    expect(dbid_resp["resp"] == 0 and dbid_resp["resp_err"] == 0, f"DBIDResp {dbid_resp}")
    port.send_data(dbid_resp["dbid"], operand, be)
    beats = await port.wait_for("CompData", txn_id, count=2)
    for _, origin, flit in beats:
        expect(origin == "node" and flit["resp"] == 0 and flit["resp_err"] == 0 and flit["be"] == (1 << 32) - 1,
               f"atomic CompData {flit} from {origin}: expected state I, OK, every byte enabled, from the node")
    port.send_ack(beats[0][2]["dbid"])
    port.flits.clear()
    return line_from_beats(beats)


async def read_once(port, addr, txn_id):
    port.send_request("ReadOnce", addr, txn_id, exp_comp_ack=1)
    beats = await port.wait_for("CompData", txn_id, count=2)
    port.send_ack(beats[0][2]["dbid"])
    port.flits.clear()
    return line_from_beats(beats)


@cocotb.test()
async def compare_and_swap_on_owned_line(dut):
    """A 16-byte compare-and-swap from an I/O requester on a line a cluster holds dirty.

    The scoreboard has no atomics, so this test checks the atomic's messages itself against the
    Atomics section, with the result from the model's atomic rule, and ends without the array check."""
    env = await start(dut)
    addr = 0x5D_0000 << 6
    line = addr >> 6
    owner = env.requesters[3]
    await read(env, owner.nid, "ReadShared", addr)
    dirty = int.from_bytes(bytes((7 * byte + 1) & 0xFF for byte in range(64)), "little")
    owner.store(line, dirty)
    seen = snoops_left_out(env, line)
    port = RawPort(env, 34)
    offset = 0x30
    window = ((1 << 256) - 1) << (8 * 0x20)

    # Compare equal: bytes 0x30..0x3F match the owner's data, swap in bytes 0x20..0x2F
    swap = int.from_bytes(bytes(0xA0 + byte for byte in range(16)), "little")
    operand = (dirty & (((1 << 128) - 1) << (8 * offset))) | (swap << (8 * 0x20))
    be = ((1 << 32) - 1) << 0x20
    old = await atomic_compare(port, addr | offset, 1, operand & window, be)
    expect(seen and all(SNP_NAME.get(snoop["opcode"]) == "SnpUnique" and snoop["tgt_id"] == owner.nid
                        for snoop in seen), f"the owner was not sent SnpUnique alone (snoops {seen})")
    expect(owner.state(line) == ST_I, f"the owner keeps the line in state {owner.state(line)} after SnpUnique")
    expect(old == dirty, f"CAS returned {old:#x}, the owner's dirty line is {dirty:#x}")
    new = atomic_result("AtomicCompare", 0, 5, addr | offset, dirty, operand)
    expect(new != dirty, "the compare should have matched")
    after = await read_once(port, addr, 2)
    expect(after == new, f"line after the CAS {after:#x}, expected {new:#x}")

    # Compare unequal: nothing changes
    operand = (((1 << 128) - 1) << (8 * offset)) | (swap << (8 * 0x20))
    old = await atomic_compare(port, addr | offset, 3, operand, be)
    expect(old == new, f"second CAS returned {old:#x}, expected {new:#x}")
    after = await read_once(port, addr, 4)
    expect(after == new, f"a failed compare changed the line to {after:#x}")
    await env.wait_cycles(200)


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
    env.scoreboard.apply_pending()
    model_flush_group(env, 0)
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
