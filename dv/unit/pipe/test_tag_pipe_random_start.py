"""Tag pipeline from a random initial state: reset, initialization and idle cycles raise no check."""

import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from test_tag_pipe import Bench

# Draws of the P3 register; about one in 300 makes the decision logic ask for a fill
P3_DRAWS = 4000


@cocotb.test()
async def idle_after_reset_from_random_state(dut):
    """The simulator starts every register of the bench from the seed's random values. No assertion
    may fire through reset, initialization and idle cycles. A fired assertion fails the run."""
    bench = Bench(dut)
    await bench.start()
    await ClockCycles(dut.clk_i, 40)


@cocotb.test()
async def idle_with_random_p3_register(dut):
    """The P3 register has no reset and loads only with a pass, so after reset it holds whatever it
    started with while no pass is in P3. Here it is given many random values in turn on an idle
    pipeline, and no assertion may fire. Some draws must make the decision logic ask for a fill,
    which shows that the checks on a fill were reached."""
    bench = Bench(dut)
    await bench.start()
    commit = dut.u_pipe.u_commit
    width = len(commit.p3_q)
    fills = 0
    for _ in range(P3_DRAWS):
        await FallingEdge(dut.clk_i)
        commit.p3_q.value = random.getrandbits(width)
        await ReadOnly()
        assert not int(commit.p3_poc.value), "a pass reached P3 on an idle pipeline"
        fills += int(commit.dec_fill.value)
    dut._log.info(f"{fills} of {P3_DRAWS} random P3 values ask for a fill")
    assert fills > 0, "no random P3 value asked for a fill, so the fill checks were not reached"
