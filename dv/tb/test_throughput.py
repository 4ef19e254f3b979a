"""Throughput of 20,000 random requests at an 80% SLC hit ratio, with no mesh backpressure."""

import cocotb

from hnf_common import start
from test_acceptance import BUDGET_MIX, READ_MIX, random_rate


@cocotb.test()
async def random_mix_rate(dut):
    """The budgets' mix of reads, copy-backs, upgrades and I/O writes."""
    env = await start(dut, watchdog=2_000_000)
    await random_rate(env, BUDGET_MIX, 20_000, "random_mix_rate")


@cocotb.test()
async def random_read_rate(dut):
    """The budgets' reads alone, in the same proportions among themselves."""
    env = await start(dut, watchdog=2_000_000)
    await random_rate(env, READ_MIX, 20_000, "random_read_rate")
