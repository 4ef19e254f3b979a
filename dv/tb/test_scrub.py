"""Patrol scrubbing on an idle node."""

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from hnf_accept import clock_enables, ram_states, slc_set_lines
from hnf_common import expect, finish, flip_data_bits, read, start
from hnf_flits import P
from hnf_model import ERR_OK, ERRK_ECC_CE, ERRK_ECC_UE
from hnf_power import scrub_step

RETAIN = P["PWR_RETAIN"]
ENABLE_LOW_TARGET = 32

# The testbench's bound on one scrub step of an idle node. The next step starts SCRUB_INTERVAL
# cycles after a step ends, and the busy stretch around a step may be this much longer than the 32
# idle cycles the enables are allowed after it.
STEP_BOUND = 32


async def dirty_line(env, slc_set, tag, nid):
    """A dirty SLC line in a chosen set, held by no cluster; returns (address, way, data)."""
    addr = slc_set_lines(env, slc_set, 1, tag_base=tag)[0]
    agent = env.requesters[nid]
    await read(env, nid, "ReadShared", addr)
    data = env.rng.getrandbits(512)
    agent.store(addr >> 6, data)
    await env.wait_done([agent.request("WriteBackFull", addr)], limit=3_000)
    await env.drain()
    env.scoreboard.apply_pending()
    found_set, way = env.model.slc.lookup(addr >> 6)
    expect(found_set == slc_set and way is not None, f"{addr:#x} not placed in SLC set {slc_set:#x} by the model")
    return addr, way, data


async def set_scrub(env, interval, enable):
    regs = env.regs
    await env.apb.write(regs.SHN_SCRUB_INTERVAL, interval)
    ctrl = await env.apb.read(regs.SHN_CTRL)
    ctrl = (ctrl | regs.SHN_CTRL_SCRUB_EN) if enable else (ctrl & ~regs.SHN_CTRL_SCRUB_EN)
    await env.apb.write(regs.SHN_CTRL, ctrl)


async def error_count(env, kind):
    return await env.apb.read(env.regs.SHN_ERR_COUNT(kind)) & env.regs.SHN_ERR_COUNT_MASK


async def wait_count(env, kind, count, limit, poll=8):
    """Cycles until ERR_COUNT of the kind reaches count, polled every few cycles."""
    start = env.cycle
    while await error_count(env, kind) < count:
        expect(env.cycle - start <= limit, f"error kind {kind}: count below {count} after {limit} cycles")
        await env.wait_cycles(poll)
    return env.cycle


async def clear_record(env, kind):
    regs = env.regs
    await env.apb.write(regs.SHN_ERR_STATUS(kind), regs.SHN_ERR_STATUS_VALID | regs.SHN_ERR_STATUS_OVERFLOW)
    await env.apb.write(regs.SHN_ERR_COUNT(kind), 0)
    await env.apb.write(regs.SHN_IRQ_STATUS, 1 << kind)
    env.model.records.pop(kind, None)
    env.model.irq_status &= ~(1 << kind)


async def check_record(env, kind):
    regs = env.regs
    want = env.model.records.get(kind)
    expect(want is not None, f"the model made no record of kind {kind}")
    status = await env.apb.read(regs.SHN_ERR_STATUS(kind))
    count = await error_count(env, kind)
    low = await env.apb.read(regs.SHN_ERR_ADDR_LO(kind))
    high = await env.apb.read(regs.SHN_ERR_ADDR_HI(kind))
    address = high << 32 | low
    expect(status & regs.SHN_ERR_STATUS_VALID, f"record {kind} not valid")
    expect(bool(status & regs.SHN_ERR_STATUS_OVERFLOW) == bool(want["overflow"]),
           f"record {kind} overflow {status:#x}, model {want['overflow']}")
    expect(count == want["count"], f"record {kind} count {count}, model {want['count']}")
    expect(address == want["addr"], f"record {kind} address {address:#x}, model {want['addr']:#x}")


def walk_bound(env, interval):
    """Cycles within which every set has had its step."""
    return env.model.geo.slc_sets * (max(interval, 1) + STEP_BOUND) + 256


@cocotb.test()
async def scrub_finds_errors_within_one_walk(dut):
    env = await start(dut)
    interval = 8
    first_set, second_set = 0x100, 0x500
    addr_ce, way_ce, data_ce = await dirty_line(env, first_set, 0x2100, 1)
    addr_ue, way_ue, _ = await dirty_line(env, second_set, 0x2200, 2)

    # Single-bit error in beat 0 word 2, double-bit error in beat 1 word 1
    flip_data_bits(env, first_set, way_ce, 0, 2, 1)
    flip_data_bits(env, second_set, way_ue, 1, 1, 2)
    bound = walk_bound(env, interval)
    enabled_at = env.cycle
    await set_scrub(env, interval, True)
    found = {}
    while len(found) < 2:
        for kind in (ERRK_ECC_CE, ERRK_ECC_UE):
            if kind not in found and await error_count(env, kind):
                found[kind] = env.cycle
        expect(env.cycle - enabled_at <= bound, f"errors found {bound} cycles after SCRUB_EN: {found}")
    found_ce, found_ue = found[ERRK_ECC_CE], found[ERRK_ECC_UE]

    # The walk goes through the sets in order, a step every SCRUB_INTERVAL cycles plus the step
    steps = second_set - first_set
    period = (found_ue - found_ce) / steps
    env.log.info(f"scrub found the CE {found_ce - enabled_at} and the UE {found_ue - enabled_at} cycles "
                 f"after SCRUB_EN; {period:.2f} cycles a step at SCRUB_INTERVAL {interval}")
    expect(interval < period <= interval + STEP_BOUND, f"{found_ue - found_ce} cycles for the {steps} steps "
           f"from set {first_set:#x} to set {second_set:#x}, {period:.2f} a step at SCRUB_INTERVAL {interval}")

    scrub_step(env.model, first_set)
    scrub_step(env.model, second_set)
    await check_record(env, ERRK_ECC_CE)
    await check_record(env, ERRK_ECC_UE)
    await ReadOnly()
    expect(int(dut.irq_err_o.value) == 1, "no error interrupt after an uncorrected error")
    await RisingEdge(dut.clk_i)

    # A second walk finds nothing more, because the first one rewrote both words
    await env.wait_cycles(int(env.model.geo.slc_sets * period) + 256)
    await check_record(env, ERRK_ECC_CE)
    await check_record(env, ERRK_ECC_UE)
    await set_scrub(env, interval, False)

    txn = await read(env, 5, "ReadShared", addr_ce)
    expect(txn.data == data_ce and all(beat["poison"] == 0 for beat in txn.beats.values()),
           "a line the scrubber corrected is read with an error")
    txn = await read(env, 6, "ReadShared", addr_ue)
    expect(txn.beats[1]["poison"] == 0b0010 and txn.beats[1]["resp_err"] == ERR_OK,
           f"a word the scrubber poisoned reads poison {txn.beats[1]['poison']:#x} "
           f"resp_err {txn.beats[1]['resp_err']}, expected poison 0x2 with OK")
    await check_record(env, ERRK_ECC_CE)
    await finish(env)


async def busy_stretches(env, cycles):
    """Lengths of the stretches in which any unit clock enable is high, over a number of cycles."""
    stretches = []
    length = 0
    for _ in range(cycles):
        await ReadOnly()
        enables = clock_enables(env.dut)
        expect(None not in enables, f"unknown clock enable: {enables}")
        if any(enables):
            length += 1
        elif length:
            stretches.append(length)
            length = 0
        await RisingEdge(env.clock)
    if length:
        stretches.append(length)
    return stretches


@cocotb.test()
async def scrub_lets_clock_enables_drop(dut):
    env = await start(dut)
    await dirty_line(env, 0x40, 0x2300, 3)
    interval = 256
    await set_scrub(env, interval, True)
    await env.wait_cycles(64)
    steps = 12
    stretches = await busy_stretches(env, steps * interval)
    env.log.info(f"busy stretches with scrub steps every {interval} cycles: {stretches}")
    expect(len(stretches) >= steps - 1, f"{len(stretches)} busy stretches in {steps} scrub intervals: the "
           f"enables do not drop between steps")
    expect(max(stretches) <= ENABLE_LOW_TARGET + STEP_BOUND,
           f"enables high for {max(stretches)} cycles around a scrub step, target {ENABLE_LOW_TARGET} idle cycles")
    await set_scrub(env, interval, False)
    await finish(env)


async def stop_node(env, tries=8):
    """Ask for quiescence until the node accepts; a deny is allowed only while a step is in flight."""
    for attempt in range(tries):
        answer = await env.qch.request_stop()
        if answer == "accept":
            return attempt
        await env.qch.exit()
        await env.wait_cycles(env.rng.randrange(5, 40))
    raise AssertionError(f"an idle, scrubbing node denied {tries} quiescence requests in a row")


@cocotb.test()
async def scrub_waits_while_stopped(dut):
    env = await start(dut)
    interval = 4
    addr, way, data = await dirty_line(env, 0x321, 0x2400, 4)
    slc_set = env.model.geo.slc_set(addr >> 6)
    bound = walk_bound(env, interval)
    await set_scrub(env, interval, True)
    await env.wait_cycles(200)
    denies = await stop_node(env)
    env.log.info(f"stopped after {denies} denies")

    # An error injected while stopped stays unfound: nothing moves in a stopped node
    flip_data_bits(env, slc_set, way, 1, 3, 1)
    for cycle in range(bound):
        await ReadOnly()
        enables = clock_enables(dut)
        expect(all(enable == 0 for enable in enables), f"cycle {cycle} of the stop: unit clock enables {enables}")
        expect(int(dut.qacceptn_o.value) == 0, "qacceptn_o rose while qreqn_i was low")
        if cycle == 0:
            states = ram_states(dut)
            expect(all(state == RETAIN for state in states), f"RAM states while stopped {states}")
        await RisingEdge(env.clock)
    count = await error_count(env, ERRK_ECC_CE)
    expect(count == 0, f"{count} corrected errors reported by a stopped node")
    await ReadOnly()
    expect(int(dut.qacceptn_o.value) == 0 and int(dut.qactive_o.value) == 0,
           "an APB access woke the stopped node")
    await RisingEdge(env.clock)

    await env.qch.exit()
    running = env.cycle
    found = await wait_count(env, ERRK_ECC_CE, 1, bound)
    env.log.info(f"error found {found - running} cycles after the node ran again")
    scrub_step(env.model, slc_set)
    await check_record(env, ERRK_ECC_CE)
    await set_scrub(env, interval, False)
    txn = await read(env, 7, "ReadShared", addr)
    expect(txn.data == data, "the corrected line reads wrong")
    await finish(env)
