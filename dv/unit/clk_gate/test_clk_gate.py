"""Clock gate wrapper: a register behind the gate sees the values from before the edge."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge


async def start(dut):
    cocotb.start_soon(Clock(dut.clk_i, 2500, unit="ps").start())
    dut.rst_ni.value = 0
    dut.en_d_i.value = 1
    dut.test_en_i.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1


@cocotb.test()
async def gated_register_reads_old_values(dut):
    """Random enables, test enable now and then: the gated register must hold the counter value of
    the cycle before each open edge, exactly as an enabled register on the free-running clock does,
    and the gated clock must rise once for every open cycle."""
    await start(dut)
    rng = random.Random(7)
    steps = {0: 0, 1: 0}
    edges_before = int(dut.gated_edges_o.value)
    for cycle in range(2000):
        dut.en_d_i.value = int(rng.random() < 0.6)
        dut.test_en_i.value = int(rng.random() < 0.1)
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        gated = int(dut.gated_o.value)
        expected = int(dut.expected_o.value)
        assert gated == expected, (f"cycle {cycle}: the gated register holds {gated}, the enabled register "
                                   f"{expected} (counter now {int(dut.count_o.value)})")
        edges = int(dut.gated_edges_o.value)
        opened = int(dut.open_cycles_o.value)
        assert edges == opened, f"cycle {cycle}: {edges} gated edges for {opened} open cycles"
        steps[(edges - edges_before) % 256] += 1
        edges_before = edges
        await FallingEdge(dut.clk_i)
    assert min(steps.values()) > 200, f"closed and open cycles {steps}: the enable hardly varied"
