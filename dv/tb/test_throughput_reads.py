"""Throughput of 20,000 random reads at an 80% SLC hit ratio, with no mesh backpressure."""

# This run and the mix run of test_throughput take about as long as each other, so they are two
# modules to keep each well inside the time limit of one run.

import cocotb

from hnf_common import expect, start
from test_acceptance import RATE_TARGET, READ_MIX
from test_throughput import rate


@cocotb.test()
async def random_read_rate(dut):
    """The budgets' reads alone, which DAT-out bounds at 0.625 a cycle; a measurement only."""
    env = await start(dut, watchdog=2_000_000)
    problems = await rate(env, READ_MIX, 20_000, "random_read_rate", check_passes=False,
                           module="test_throughput_reads.py")
    expect(not [p for p in problems if not p.endswith(f"target {RATE_TARGET}")], "; ".join(problems))
