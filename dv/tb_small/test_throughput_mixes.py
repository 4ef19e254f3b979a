"""Throughput of 20,000 random requests at 80% SLC hits on mixes of I/O reads and writes, reduced build."""

import cocotb

from hnf_mixes import MIX_A, MIX_B, mix_rate

WARM_LINES = 500
MODULE = "tb_small/test_throughput_mixes.py"


@cocotb.test()
async def mix_a_rate(dut):
    await mix_rate(dut, MIX_A, "mix_a_rate", MODULE, WARM_LINES)


@cocotb.test()
async def mix_b_rate(dut):
    await mix_rate(dut, MIX_B, "mix_b_rate", MODULE, WARM_LINES)
