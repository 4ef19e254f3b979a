"""Way-group power-down beyond a single group at rest."""

import cocotb

from hnf_accept import (lines_in_group, ram_states, reset_node, set_off_req, slc_set_lines, wait_group_state,
                        waygroup_status)
from hnf_common import ST_UC, ST_UD, expect, finish, read, read_rows, start
from hnf_flits import P
from hnf_power import power_up_group
from test_power import LateCredits, expect_group_invalid_in_rams, place_lines, power_down

ON = P["PWR_ON"]
OFF = P["PWR_OFF"]


async def wait_groups_off(env, groups, limit=100_000, poll=8):
    """Poll until every listed group is OFF and not BUSY; returns the cycle each was first seen OFF."""
    start = env.cycle
    seen = {}
    while len(seen) < len(groups):
        off, busy = await waygroup_status(env)
        for group in groups:
            if group not in seen and (off >> group) & 1 and not (busy >> group) & 1:
                seen[group] = env.cycle
        expect(env.cycle - start < limit, f"groups {sorted(set(groups) - set(seen))} not OFF after {limit} cycles "
               f"(OFF {off:#x}, BUSY {busy:#x})")
        await env.wait_cycles(poll)
    return seen


def dirty_count(lines):
    return sum(1 for _, dirty in lines if dirty)


async def refill_and_check_group(env, group, slc_set, tag_base, first_nid=0):
    """Fill one set until every way is valid; the group's ways must take fills again."""
    lines = slc_set_lines(env, slc_set, 16, tag_base=tag_base)
    for index, addr in enumerate(lines):
        agent = env.requesters[(first_nid + index) % 32]
        await read(env, agent.nid, "ReadShared", addr)
        await env.wait_done([agent.request("WriteEvictFull", addr)], limit=3_000)
    await env.drain()
    env.scoreboard.apply_pending()
    row = read_rows(env, "slc", [slc_set])[slc_set]
    valid = [way for way in range(4 * group, 4 * group + 4) if row[way][0]]
    expect(len(valid) == 4, f"group {group} took fills in ways {valid} of set {slc_set:#x} after power-up")


@cocotb.test()
async def several_groups_down_at_once(dut):
    """OFF_REQ for groups 1 and 2 together: the lower one is flushed first, both go OFF, group 0 keeps its lines."""
    env = await start(dut)
    sets = [0x0A1, 0x3C2, 0x611]
    kept = []
    for slc_set in sets:
        lines = await place_lines(env, slc_set, 12, dirty=True)
        kept += lines[:4]
    env.scoreboard.apply_pending()
    dirty = dirty_count(lines_in_group(env, 1)) + dirty_count(lines_in_group(env, 2))
    expect(dirty == 24, f"groups 1 and 2 hold {dirty} dirty lines, not 24")
    writes_before = env.scoreboard.memory_writes_seen
    await set_off_req(env, 0b0110)
    seen = await wait_groups_off(env, [1, 2])
    env.log.info(f"groups OFF at cycles {seen} after OFF_REQ for both")
    expect(seen[1] <= seen[2], f"group 2 OFF at {seen[2]}, before group 1 at {seen[1]}")
    states = ram_states(dut)
    expect(states[1] == OFF and states[2] == OFF and states[0] == ON and states[3] == ON,
           f"sram_pwr_o data groups {states[:4]} with groups 1 and 2 OFF")
    expect(env.scoreboard.memory_writes_seen - writes_before == 24,
           f"{env.scoreboard.memory_writes_seen - writes_before} write-backs for 24 dirty lines")
    for group in (1, 2):
        expect_group_invalid_in_rams(env, group, sets)
    for index, addr in enumerate(kept):
        txn = await read(env, 20 + index % 8, "ReadShared", addr)
        expect(txn.data_origin == "node", f"line {addr:#x} of group 0 not kept in the SLC ({txn.data_origin})")

    await set_off_req(env, 0)
    for group in (1, 2):
        await wait_group_state(env, group, off=0, limit=50_000)
    power_up_group(env.model, 1)
    power_up_group(env.model, 2)
    expect(all(state == ON for state in ram_states(dut)[:4]), f"data groups {ram_states(dut)[:4]} after power-up")
    await refill_and_check_group(env, 2, 0x222, 0x6200)
    await finish(env)


@cocotb.test()
async def down_up_down_in_quick_succession(dut):
    """OFF_REQ withdrawn a few cycles after it was set and set again, then set again during the power-up."""
    env = await start(dut)
    sets = [0x0B0, 0x2B0, 0x4B0, 0x6B0]
    for slc_set in sets:
        await place_lines(env, slc_set, 8, dirty=True)
    env.scoreboard.apply_pending()
    dirty = dirty_count(lines_in_group(env, 1))
    writes_before = env.scoreboard.memory_writes_seen

    # Set, withdraw, set: every dirty line is written back exactly once
    await set_off_req(env, 0b0010)
    await env.wait_cycles(3)
    await set_off_req(env, 0)
    await env.wait_cycles(env.rng.randrange(1, 6))
    await set_off_req(env, 0b0010)
    cycles = await wait_group_state(env, 1, off=1, limit=100_000)
    env.log.info(f"group 1 OFF {cycles} cycles after the second OFF_REQ")
    expect(env.scoreboard.memory_writes_seen - writes_before == dirty,
           f"{env.scoreboard.memory_writes_seen - writes_before} write-backs for {dirty} dirty lines")
    expect_group_invalid_in_rams(env, 1, sets)

    # Up, and down again while the power-up runs: OFF only after PWR_UP_DELAY
    cleared = env.cycle
    await set_off_req(env, 0)
    await env.wait_cycles(4)
    await set_off_req(env, 0b0010)
    off, busy = await waygroup_status(env)
    expect((busy >> 1) & 1, f"no BUSY[1] during the power-up (OFF {off:#x}, BUSY {busy:#x})")
    await wait_group_state(env, 1, off=1, limit=100_000)
    expect(env.cycle - cleared >= 0x40, f"group 1 OFF again {env.cycle - cleared} cycles after OFF_REQ was "
           f"cleared, within PWR_UP_DELAY (64)")
    expect(ram_states(dut)[1] == OFF, f"sram_pwr_o group 1 is {ram_states(dut)[1]} with OFF[1] set again")

    # Up for good
    await set_off_req(env, 0)
    cycles = await wait_group_state(env, 1, off=0, limit=50_000)
    power_up_group(env.model, 1)
    expect(cycles >= 0x40 - 8, f"group 1 opened after {cycles} cycles, before PWR_UP_DELAY (64)")
    await refill_and_check_group(env, 1, sets[0], 0x6300)
    await finish(env)


@cocotb.test()
async def power_down_under_random_traffic(dut):
    """Reads through the line buffers and copy-backs run while group 3, full of dirty lines, goes down.

    Direct memory transfer is off and memory is slow, so that every line buffer is taken by a read
    when OFF_REQ is set. Copy-backs pause around the register write, because one decided just
    before the group closed may still place its line there."""
    env = await start(dut, dmt=False, watchdog=150_000)
    rng = env.rng
    sets = [0x0C3 + 0x101 * index for index in range(4)]
    for slc_set in sets:
        await place_lines(env, slc_set, 16, dirty=True)
    env.scoreboard.apply_pending()
    dirty = dirty_count(lines_in_group(env, 3))
    expect(dirty == 16, f"group 3 holds {dirty} dirty lines, not 16")
    for node in env.memory:
        node.latency = (150, 300)

    state = {"copy_backs": True, "stop": False, "reads": 0, "copy_backs_sent": 0}
    pending_copy_backs = []

    async def traffic():
        while not state["stop"]:
            agent = env.requesters[rng.randrange(32)]
            if len(agent.outstanding) < 3:
                held = [line for line, (st, _) in agent.lines.items() if st in (ST_UC, ST_UD)
                        and not any(t.line == line for t in agent.outstanding.values())]
                if held and state["copy_backs"] and rng.random() < 0.4:
                    line = rng.choice(held)
                    if rng.random() < 0.5:
                        agent.store(line, rng.getrandbits(512))
                    opcode = "WriteBackFull" if agent.state(line) == ST_UD else "WriteEvictFull"
                    pending_copy_backs.append(agent.request(opcode, line << 6))
                    state["copy_backs_sent"] += 1
                else:
                    opcode = rng.choice(("ReadShared", "ReadUnique", "ReadClean"))
                    agent.read(opcode, (rng.getrandbits(34) | 1 << 40) << 6)
                    state["reads"] += 1
            await env.wait_cycles(rng.randrange(1, 4))

    def open_reads():
        return sum(1 for agent in env.requesters.values() for txn in agent.outstanding.values()
                   if txn.opcode.startswith("Read"))

    runner = cocotb.start_soon(traffic())
    await env.wait_cycles(500)
    state["copy_backs"] = False
    await env.wait_done(pending_copy_backs, limit=20_000)
    while open_reads() < P["N_LB"] + 8:
        await env.wait_cycles(4)
        expect(env.cycle < 60_000, f"the traffic never had {P['N_LB'] + 8} reads open")
    busy_reads = open_reads()
    env.log.info(f"{busy_reads} reads open as OFF_REQ[3] is set")
    expect(busy_reads >= P["N_LB"], f"only {busy_reads} reads open, fewer than the {P['N_LB']} line buffers")
    writes_before = env.scoreboard.memory_writes_seen
    await power_down(env, 3)
    state["copy_backs"] = True

    cycles = await wait_group_state(env, 3, off=1, limit=50_000)
    env.log.info(f"group 3 OFF {cycles} cycles after OFF_REQ under traffic: {state['reads']} reads and "
                 f"{state['copy_backs_sent']} copy-backs so far, "
                 f"{env.scoreboard.memory_writes_seen - writes_before} memory writes since OFF_REQ")
    await env.wait_cycles(1_000)
    state["stop"] = True
    await runner
    for node in env.memory:
        node.latency = (20, 20)
    await env.drain(limit=30_000)
    expect(ram_states(dut)[3] == OFF, f"sram_pwr_o group 3 is {ram_states(dut)[3]} with OFF[3] set")
    expect_group_invalid_in_rams(env, 3, sorted(env.model.slc.sets))
    await finish(env, limit=30_000)


@cocotb.test()
async def node_reset_during_flush(dut):
    """A node reset while group 1's flush is writing back: memory keeps each line's old or new data,
    every group is on and open after the reset, and a power-down works again."""
    env = await start(dut)
    sets = [0x0D0 + 0x111 * index for index in range(6)]
    for slc_set in sets:
        await place_lines(env, slc_set, 8, dirty=True)
    env.scoreboard.apply_pending()
    group_lines = [line for line, dirty in lines_in_group(env, 1) if dirty]
    old = {line: env.model.mem_read(line) for line in group_lines}
    slc = env.model.slc
    new = {}
    for line in group_lines:
        set_index, way = slc.lookup(line)
        new[line] = (slc.data[(set_index, way)], env.model.slc_poison.get((set_index, way), 0))
    for node in env.memory:
        node.latency = (60, 120)

    writes_before = env.scoreboard.memory_writes_seen
    await power_down(env, 1)
    requested = env.cycle
    while env.scoreboard.memory_writes_seen - writes_before < 4:
        await env.wait_cycles(1)
        expect(env.cycle - requested < 100_000, "the flush wrote nothing back")
    written = env.scoreboard.memory_writes_seen - writes_before
    expect(written < len(group_lines), "the flush ended before the reset could meet it")
    env.log.info(f"reset after {written} of {len(group_lines)} write-backs")
    await reset_node(env)
    await env.wait_link_up()

    # Memory keeps what it had; every line holds its old or its flushed data
    for line in group_lines:
        got = env.store.read(line)
        expect(got in (old[line], new[line]), f"line {line:#x} holds {got[0]:#x} after the reset, neither its "
               f"memory data nor its dirty SLC data")
        env.model.memory[line] = got
    flushed = sum(1 for line in group_lines if env.store.read(line) == new[line])
    requests = env.scoreboard.memory_writes_seen - writes_before
    expect(flushed <= requests, f"{flushed} lines hold flushed data, only {requests} write-backs were requested")

    regs = env.regs
    await env.configure()
    expect(await env.apb.read(regs.SHN_WAYGRP_CTRL) == 0, "WAYGRP_CTRL not 0 after reset")
    off, busy = await waygroup_status(env)
    expect(off == 0 and busy == 0, f"WAYGRP_STATUS OFF {off:#x} BUSY {busy:#x} after reset")
    expect(all(state == ON for state in ram_states(dut)), f"RAM states {ram_states(dut)} after reset")
    power_up_group(env.model, 1)
    for index, line in enumerate(group_lines[:8]):
        txn = await read(env, index, "ReadShared", line << 6)
        expect(txn.data_origin.startswith("memory"), f"{line:#x} served by {txn.data_origin} after reset")
    await place_lines(env, 0x155, 8, dirty=True)
    await power_down(env, 1)
    await wait_group_state(env, 1, off=1, limit=50_000)
    expect_group_invalid_in_rams(env, 1, [0x155])
    await finish(env)


@cocotb.test()
async def flush_meets_dirty_way_locked_by_hit(dut):
    """A hit on a dirty line of group 2 cannot send its data (no DAT-out credit) when OFF_REQ[2] is
    set. The flush must not skip the locked way: the group stays on until the hit is done, and the
    line is then written back."""
    env = await start(dut)
    slc_set = 0x2E7
    lines = await place_lines(env, slc_set, 12, dirty=True)
    target = lines[9]
    env.scoreboard.apply_pending()
    found_set, way = env.model.slc.lookup(target >> 6)
    expect(way is not None and way // 4 == 2, f"{target:#x} sits in way {way}, not in group 2")

    # Spend every DAT-out credit on hits to group 0 and hold the returns
    hold = 3_000
    link = env.dat_out
    link.withhold = 1.0
    link.rng = LateCredits(hold)
    spenders = [env.requesters[16 + index].read("ReadShared", lines[index]) for index in range(4)]
    await env.wait_done(spenders, limit=2_000)
    expect(sum(link.outstanding) == 0, f"the node still holds {sum(link.outstanding)} DAT-out credits")
    hit = env.requesters[24].read("ReadShared", target)
    await env.wait_cycles(40)
    expect(not hit.done.is_set(), "the hit finished without a DAT-out credit")

    # The hit had its deciding pass long ago, so the model takes it before the flush
    env.scoreboard.plan_for(hit)

    writes_before = env.scoreboard.memory_writes_seen
    await power_down(env, 2)
    await env.wait_cycles(600)
    off, busy = await waygroup_status(env)
    expect(not (off >> 2) & 1 and (busy >> 2) & 1, f"group 2 with a locked dirty way: OFF {off:#x} BUSY {busy:#x}")
    expect(ram_states(dut)[2] == ON, f"group 2 powered {ram_states(dut)[2]} while a hit holds its dirty way")
    link.withhold = 0.0
    await env.wait_done([hit], limit=hold + 2_000)
    cycles = await wait_group_state(env, 2, off=1, limit=50_000)
    env.log.info(f"group 2 OFF {cycles} cycles after the hit finished")
    expect(env.scoreboard.memory_writes_seen - writes_before == 4,
           f"{env.scoreboard.memory_writes_seen - writes_before} write-backs for the 4 dirty lines of group 2")
    expect_group_invalid_in_rams(env, 2, [slc_set])
    await finish(env)
