"""Q-channel deny and accept conditions, and way-group power-down and power-up by register."""

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from hnf_accept import (clock_enables, lines_in_group, model_power_up_group, ram_states,
                        set_off_req, slc_set_lines, wait_group_state, waygroup_status)
from hnf_common import ST_UC, expect, finish, read, read_rows, start
from hnf_flits import P

ON = P["PWR_ON"]
RETAIN = P["PWR_RETAIN"]
OFF = P["PWR_OFF"]


class LateCredits:
    """Stands in for a link's random source so that every credit it returns is held for a set time."""

    def __init__(self, hold):
        self.hold = hold

    def random(self):
        return 0.0

    def randint(self, low, high):
        return self.hold


async def stop_answer(env):
    answer = await env.qch.request_stop()
    if answer == "deny":
        expect(int(env.dut.qacceptn_o.value) == 1, "qdeny_o and a low qacceptn_o together")
    return answer


async def accepted_then_resumed(env, what):
    answer = await stop_answer(env)
    expect(answer == "accept", f"{what}: an idle node answered {answer}")
    await env.wait_cycles(2)
    await ReadOnly()
    states = ram_states(env.dut)
    expect(all(state in (RETAIN, OFF) for state in states), f"{what}: RAM states while stopped {states}")
    enables = clock_enables(env.dut)
    expect(all(enable == 0 for enable in enables), f"{what}: unit clock enables while stopped {enables}")
    expect(int(env.dut.qactive_o.value) == 0, f"{what}: qactive_o high on a stopped, idle node")
    await RisingEdge(env.clock)
    await env.qch.exit()


@cocotb.test()
async def qchannel_accept_when_idle(dut):
    env = await start(dut)
    await env.drain()
    await accepted_then_resumed(env, "after reset")
    for index in range(8):
        await read(env, index, "ReadShared", (0x31_0000 + index) << 6)
    await env.drain()
    await accepted_then_resumed(env, "after reads")
    txn = await read(env, 9, "ReadShared", 0x31_0100 << 6)
    expect(txn.data_origin is not None, "no read served after the node ran again")
    await finish(env)


@cocotb.test()
async def qchannel_deny_while_tracker_busy(dut):
    env = await start(dut)
    for node in env.memory:
        node.latency = (400, 400)
    txn = env.requesters[3].read("ReadShared", 0x32_0000 << 6)
    while not any(node.reads for node in env.memory):
        await env.wait_cycles(1)
        expect(env.cycle < 20_000, "the read never reached memory")
    answer = await stop_answer(env)
    expect(answer == "deny", f"a node with a tracker waiting for memory answered {answer}")
    await env.qch.exit()
    await env.wait_done([txn], limit=2_000)
    await env.drain()
    await accepted_then_resumed(env, "after the read")
    await finish(env)


@cocotb.test()
async def qchannel_deny_while_credit_owed(dut):
    """A memory node holds back the credit of a finished read; the node must deny until it returns."""
    env = await start(dut)
    hold = 600
    link = env.mem_req
    link.withhold = 1.0
    link.rng = LateCredits(hold)
    txn = await read(env, 4, "ReadShared", 0x33_0000 << 6)
    sent = txn.sent_cycle
    while any(agent.outstanding for agent in env.requesters.values()) or env.timers and \
            min(cycle for cycle, _, _ in env.timers) < sent + hold - 200:
        await env.wait_cycles(1)
    await env.wait_cycles(64)
    expect(env.cycle < sent + hold - 50, "the test took too long to ask while the credits are held")
    owed = link.depth * link.pools - sum(link.outstanding)
    expect(owed > 0, "the testbench holds no memory request credit")
    answer = await stop_answer(env)
    expect(answer == "deny", f"a node owed {owed} memory request credits answered {answer}")
    await env.qch.exit()
    link.withhold = 0.0
    while env.cycle < sent + hold + 4:
        await env.wait_cycles(1)
    await env.drain()
    expect(sum(link.outstanding) == link.depth * link.pools, "memory request credits not all back with the node")
    await accepted_then_resumed(env, "after the credits came back")
    await finish(env)


@cocotb.test()
async def qchannel_deny_while_write_back_queued(dut):
    """A copy-back into a full SLC set evicts a dirty victim, whose queue entry lives until memory's Comp."""
    env = await start(dut)
    lines = await place_lines(env, 0x1A5, 16, dirty=True)
    for node in env.memory:
        node.write_latency = 800
    addr = slc_set_lines(env, 0x1A5, 1, tag_base=0x4100)[0]
    await read(env, 5, "ReadShared", addr)
    env.requesters[5].store(addr >> 6, env.rng.getrandbits(512))
    writes = env.scoreboard.memory_writes_seen
    txn = env.requesters[5].request("WriteBackFull", addr)
    await env.wait_done([txn], limit=3_000)
    while env.scoreboard.memory_writes_seen == writes:
        await env.wait_cycles(1)
        expect(env.cycle < 50_000, f"no victim of the 16 lines {lines[0]:#x}... was written back")
    await env.wait_cycles(64)
    expect(env.timers, "memory already answered Comp, so the queue entry is gone before the check")
    answer = await stop_answer(env)
    expect(answer == "deny", f"a node with a write-back queue entry waiting for Comp answered {answer}")
    await env.qch.exit()
    await env.drain()
    await accepted_then_resumed(env, "after memory answered")
    await finish(env)


@cocotb.test()
async def qactive_follows_flit_pending(dut):
    env = await start(dut)
    await env.drain()
    answer = await stop_answer(env)
    expect(answer == "accept", f"an idle node answered {answer}")
    pwr = dut.u_dut.u_pwr

    def every(signal):
        return int(signal.value) == (1 << len(signal.value)) - 1

    def kept():
        """A flit in a receive buffer or a busy tracker, the terms qactive_o takes a cycle late."""
        return int(pwr.init_done_i.value) == 1 and not (every(pwr.rx_empty_i) and every(pwr.trk_free_i))

    for link in env.inbound:
        pending = getattr(dut, f"{link.name}_flitpend_i")
        link.hold = True
        history = []
        for edge in range(6):
            await RisingEdge(dut.clk_i)
            if edge == 2:
                link.hold = False
            await ReadOnly()
            history.append((int(pending.value), kept(), int(dut.qactive_o.value)))
        # After each edge qactive_o is this cycle's flit-pending or the buffer and tracker terms of
        # the cycle before
        expect(any(pend for pend, _, _ in history), f"{link.name} flit-pending not raised: {history}")
        for (_, was_kept, _), (pend, _, active) in zip(history, history[1:]):
            expect(active == int(pend or was_kept),
                   f"qactive_o {active} with {link.name}_flitpend_i {pend} and buffer or tracker terms {was_kept} "
                   f"in the cycle before: {history}")
        expect(history[-1] == (0, False, 0), f"qactive_o or {link.name}_flitpend_i still high: {history}")
        await RisingEdge(dut.clk_i)
    await RisingEdge(dut.clk_i)
    await env.qch.exit()
    await read(env, 1, "ReadShared", 0x35_0000 << 6)
    await finish(env)


# Way groups
async def place_lines(env, slc_set, count, dirty, first_cluster=0):
    """Fill ways 0 to count-1 of an empty SLC set, in order, by copy-backs from clusters."""
    lines = slc_set_lines(env, slc_set, count)
    for index, addr in enumerate(lines):
        agent = env.requesters[(first_cluster + index) % 32]
        await read(env, agent.nid, "ReadShared", addr)
        expect(agent.state(addr >> 6) == ST_UC, f"{addr:#x} not granted UC")
        if dirty:
            agent.store(addr >> 6, env.rng.getrandbits(512))
        txn = agent.request("WriteBackFull" if dirty else "WriteEvictFull", addr)
        await env.wait_done([txn], limit=3_000)
    await env.drain()
    return lines


async def power_down(env, group, mask=None):
    await set_off_req(env, (1 << group) if mask is None else mask)


def expect_group_invalid_in_rams(env, group, sets):
    rows = read_rows(env, "slc", sets)
    for set_index, row in rows.items():
        expect(row is not None, f"SLC set {set_index:#x} unreadable")
        valid = [way for way in range(4 * group, 4 * group + 4) if row[way][0]]
        expect(not valid, f"SLC set {set_index:#x}: ways {valid} of OFF group {group} still valid")


@cocotb.test()
async def way_group_down_and_up(dut):
    env = await start(dut)
    sets = [0x15, 0x2A3]
    lines = []
    for slc_set in sets:
        lines += await place_lines(env, slc_set, 8, dirty=True)
    env.scoreboard.apply_pending()
    held = {group: lines_in_group(env, group) for group in range(4)}
    expect(len([line for line, dirty in held[1] if dirty]) == 8, f"group 1 does not hold 8 dirty lines: {held}")
    writes_before = env.scoreboard.memory_writes_seen
    await power_down(env, 1)
    off, busy = await waygroup_status(env)
    expect((busy >> 1) & 1 or (off >> 1) & 1, f"BUSY[1] not raised by OFF_REQ[1] (OFF {off:#x}, BUSY {busy:#x})")
    cycles = await wait_group_state(env, 1, off=1, limit=50_000)
    env.log.info(f"group 1 OFF {cycles} cycles after OFF_REQ")
    expect(ram_states(dut)[1] == OFF, f"sram_pwr_o group 1 is {ram_states(dut)[1]} with OFF[1] set")
    expect(env.scoreboard.memory_writes_seen - writes_before == 8,
           f"{env.scoreboard.memory_writes_seen - writes_before} write-backs for 8 dirty lines in group 1")
    expect_group_invalid_in_rams(env, 1, sets)
    expect(not env.scoreboard.write_log, f"flush writes the node never made: {env.scoreboard.write_log[:4]}")

    # Reads of the flushed lines come from memory; new copy-backs avoid group 1
    for index, addr in enumerate(lines[4:8]):
        txn = await read(env, 20 + index, "ReadShared", addr)
        expect(txn.data_origin.startswith("memory"), f"flushed line {addr:#x} served by {txn.data_origin}")
    more = slc_set_lines(env, sets[0], 12, tag_base=0x5000)
    for index, addr in enumerate(more):
        agent = env.requesters[index]
        await read(env, index, "ReadShared", addr)
        agent.store(addr >> 6, env.rng.getrandbits(512))
        await env.wait_done([agent.request("WriteBackFull", addr)], limit=3_000)
    await env.drain()
    expect_group_invalid_in_rams(env, 1, sets)

    # Power-up: ON at once, open after PWR_UP_DELAY with every way invalid
    await set_off_req(env, 0)
    await env.wait_cycles(2)
    expect(ram_states(dut)[1] == ON, f"sram_pwr_o group 1 is {ram_states(dut)[1]} after OFF_REQ cleared")
    cycles = await wait_group_state(env, 1, off=0, limit=50_000)
    model_power_up_group(env, 1)
    env.log.info(f"group 1 open {cycles} cycles after OFF_REQ cleared")
    expect(cycles >= 0x40 - 8, f"group 1 opened after {cycles} cycles, before PWR_UP_DELAY (64)")
    extra = slc_set_lines(env, sets[1], 4, tag_base=0x6000)
    for index, addr in enumerate(extra):
        agent = env.requesters[index]
        await read(env, index, "ReadShared", addr)
        await env.wait_done([agent.request("WriteEvictFull", addr)], limit=3_000)
    await finish(env)


@cocotb.test()
async def power_down_during_miss_fill(dut):
    """Instruction fills from slow memory are in flight while group 0, full of dirty lines, goes down."""
    env = await start(dut, instr_alloc=True)
    sets = [0x33, 0x1C4, 0x700]
    for slc_set in sets:
        await place_lines(env, slc_set, 4, dirty=True)
    for node in env.memory:
        node.latency = (300, 300)
    fills = []
    for index, slc_set in enumerate(sets):
        addr = slc_set_lines(env, slc_set, 1, tag_base=0x7000 + index)[0]
        fills.append(env.requesters[10 + index].read("ReadShared", addr, instr=1))
    while sum(node.reads for node in env.memory) < len(fills):
        await env.wait_cycles(1)
        expect(env.cycle < 50_000, "the fills never reached memory")
    writes_before = env.scoreboard.memory_writes_seen
    await power_down(env, 0)
    await env.wait_done(fills, limit=5_000)
    cycles = await wait_group_state(env, 0, off=1, limit=50_000)
    env.log.info(f"group 0 OFF {cycles} cycles after OFF_REQ, with fills in flight")
    expect(ram_states(dut)[0] == OFF, f"sram_pwr_o group 0 is {ram_states(dut)[0]} with OFF[0] set")
    expect(env.scoreboard.memory_writes_seen - writes_before == 12,
           f"{env.scoreboard.memory_writes_seen - writes_before} write-backs for 12 dirty lines in group 0")
    expect_group_invalid_in_rams(env, 0, sets)
    for node in env.memory:
        node.latency = (20, 20)
    for index, txn in enumerate(fills):
        again = await read(env, 20 + index, "ReadShared", txn.addr)
        expect(again.data_origin == "node", f"filled line {txn.addr:#x} not kept in the SLC ({again.data_origin})")
    await finish(env)


@cocotb.test()
async def power_down_while_line_buffers_busy(dut):
    """Hits on group 2 hold their trackers (CompAck held) when OFF_REQ[2] is set; OFF waits for them."""
    env = await start(dut)
    sets = [0x40 + 3 * index for index in range(8)]
    group_lines = []
    for slc_set in sets:
        lines = await place_lines(env, slc_set, 12, dirty=True)
        group_lines += lines[8:12]
    holders = []
    for index, addr in enumerate(group_lines):
        agent = env.requesters[index % 32]
        agent.hold_acks = True
        if agent.state(addr >> 6) == 0:
            holders.append(agent.read("ReadShared", addr))
    while not all(len(txn.beats) == 2 for txn in holders):
        await env.wait_cycles(1)
        expect(env.cycle < 100_000, "the held hits did not get their data")
    await power_down(env, 2)
    await env.wait_cycles(400)
    off, busy = await waygroup_status(env)
    expect(not (off >> 2) & 1 and (busy >> 2) & 1, f"group 2 with locked ways: OFF {off:#x} BUSY {busy:#x}")
    expect(ram_states(dut)[2] == ON, f"group 2 powered {ram_states(dut)[2]} while hits hold its ways")
    for agent in env.requesters.values():
        agent.hold_acks = False
        agent.release_acks()
    await env.wait_done(holders, limit=5_000)
    cycles = await wait_group_state(env, 2, off=1, limit=50_000)
    env.log.info(f"group 2 OFF {cycles} cycles after the acknowledgements were released")
    expect_group_invalid_in_rams(env, 2, sets)
    await finish(env)


@cocotb.test()
async def empty_way_group_down_and_up(dut):
    """Group 3 holds no line: it goes OFF after the walk, takes no fill while OFF, and after power-up
    opens with every way invalid and takes fills again."""
    env = await start(dut)
    slc_set = 0x4D2
    await power_down(env, 3)
    cycles = await wait_group_state(env, 3, off=1, limit=50_000)
    env.log.info(f"empty group 3 OFF {cycles} cycles after OFF_REQ")
    expect(ram_states(dut)[3] == OFF, f"sram_pwr_o group 3 is {ram_states(dut)[3]} with OFF[3] set")
    lines = await place_lines(env, slc_set, 14, dirty=False)
    env.scoreboard.apply_pending()
    expect_group_invalid_in_rams(env, 3, [slc_set])

    await set_off_req(env, 0)
    await env.wait_cycles(2)
    expect(ram_states(dut)[3] == ON, f"sram_pwr_o group 3 is {ram_states(dut)[3]} after OFF_REQ cleared")
    cycles = await wait_group_state(env, 3, off=0, limit=50_000)
    model_power_up_group(env, 3)
    env.log.info(f"group 3 open {cycles} cycles after OFF_REQ cleared (PWR_UP_DELAY 64)")
    expect(cycles >= 0x40 - 8, f"group 3 opened after {cycles} cycles, before PWR_UP_DELAY (64)")
    extra = slc_set_lines(env, slc_set, 2, tag_base=0x6100)
    for index, addr in enumerate(extra):
        agent = env.requesters[20 + index]
        await read(env, agent.nid, "ReadShared", addr)
        await env.wait_done([agent.request("WriteEvictFull", addr)], limit=3_000)
    await env.drain()
    env.scoreboard.apply_pending()
    rows = read_rows(env, "slc", [slc_set])
    expect(sum(1 for way in range(12, 16) if rows[slc_set][way][0]) >= 2,
           f"no fill landed in group 3 after power-up: {rows[slc_set]} ({len(lines)} lines placed before)")
    await finish(env)
