"""Throughput of 20,000 random reads at an 80% SLC hit ratio, with no mesh backpressure."""

# This run and the mix run of test_throughput take about as long as each other, so they are two
# modules to keep each well inside the time limit of one run.

import cocotb

from hnf_common import expect, start
from test_acceptance import DAT_OUT_BUSY_TARGET, HIT_TARGET, READ_MIX
from test_throughput import rate

# DAT-out carries two beats for every hit and none for a miss by direct transfer
DAT_OUT_BOUND = 1 / (2 * HIT_TARGET)


@cocotb.test()
async def random_read_rate(dut):
    """The budgets' reads alone, which DAT-out bounds at 0.625 a cycle. The rate must reach the
    streaming target's share of that bound, and DAT-out must be as busy as under streaming hits."""
    env = await start(dut, watchdog=2_000_000)
    figures = {}
    target = DAT_OUT_BUSY_TARGET * DAT_OUT_BOUND
    problems = await rate(env, READ_MIX, 20_000, "random_read_rate", check_passes=False,
                          module="test_throughput_reads.py", target=target, figures=figures)
    env.log.info(f"random_read_rate: {figures['rate']:.3f} reads a cycle against a DAT-out bound of "
                 f"{DAT_OUT_BOUND:.3f}, DAT-out busy {figures['dat_out_busy']:.3f} of cycles "
                 f"({figures['dat_out_beats']} beats in {figures['window']} cycles), target {DAT_OUT_BUSY_TARGET}")
    if figures["dat_out_busy"] < DAT_OUT_BUSY_TARGET:
        problems.append(f"DAT-out busy {figures['dat_out_busy']:.3f} of cycles, target {DAT_OUT_BUSY_TARGET}")
    expect(not problems, "; ".join(problems))
