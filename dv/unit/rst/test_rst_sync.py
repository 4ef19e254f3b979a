"""Reset synchronizer: the edges at which the reset is taken and released (Reset)."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

PERIOD_PS = 2000


async def levels(dut, count):
    """rst_no and run_o after each of the next count rising edges."""
    seen = []
    for _ in range(count):
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        rst, run = int(dut.rst_no.value), int(dut.run_o.value)
        assert rst == run, f"rst_no {rst} and run_o {run} differ"
        seen.append(rst)
    await FallingEdge(dut.clk_i)
    return seen


async def out_of_reset(dut, clock):
    dut.rst_ni.value = 0
    clock.start(start_high=False)
    await Timer(5 * PERIOD_PS, unit="ps")
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    seen = await levels(dut, 4)
    assert seen == [0, 0, 1, 1], f"release: rst_no {seen} after the edges that follow the rise"


@cocotb.test()
async def long_reset_taken_at_second_edge_and_released_at_third(dut):
    clock = Clock(dut.clk_i, PERIOD_PS, unit="ps")
    await out_of_reset(dut, clock)
    await Timer(PERIOD_PS // 4, unit="ps")
    dut.rst_ni.value = 0
    seen = await levels(dut, 4)
    assert seen == [1, 0, 0, 0], f"assertion: rst_no {seen} after the edges that follow the fall"
    dut.rst_ni.value = 1
    seen = await levels(dut, 4)
    assert seen == [0, 0, 1, 1], f"release: rst_no {seen} after the edges that follow the rise"


@cocotb.test()
async def short_pulse_lasts_two_cycles(dut):
    clock = Clock(dut.clk_i, PERIOD_PS, unit="ps")
    await out_of_reset(dut, clock)
    await Timer(PERIOD_PS // 4, unit="ps")
    dut.rst_ni.value = 0
    await Timer(PERIOD_PS // 10, unit="ps")
    dut.rst_ni.value = 1
    seen = await levels(dut, 5)
    assert seen == [1, 0, 0, 1, 1], f"rst_no {seen} after the edges that follow a short pulse"


@cocotb.test()
async def pulse_while_clock_stopped_is_kept(dut):
    clock = Clock(dut.clk_i, PERIOD_PS, unit="ps")
    await out_of_reset(dut, clock)
    clock.stop()
    await Timer(3 * PERIOD_PS, unit="ps")
    assert int(dut.rst_no.value) == 1
    dut.rst_ni.value = 0
    await Timer(PERIOD_PS // 10, unit="ps")
    dut.rst_ni.value = 1
    await Timer(3 * PERIOD_PS, unit="ps")
    assert int(dut.rst_no.value) == 1, "rst_no moved while the clock was stopped"
    clock.start(start_high=False)
    seen = await levels(dut, 5)
    assert seen == [1, 0, 0, 1, 1], f"rst_no {seen} after the edges that follow the restart"
