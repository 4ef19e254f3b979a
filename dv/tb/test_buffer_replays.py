"""Deciding passes that replay on an older tracker's line while every line buffer is taken."""

import cocotb

from hnf_replays import copy_backs_behind_atomic, copy_backs_behind_back_invalidation, stashes_behind_atomic


@cocotb.test()
async def atomic_behind_replaying_copy_backs(dut):
    """Thirty-one write-backs whose SLC victim is the line of an AtomicStore that waits for its pair
    of buffers ask for buffers while sixteen atomics hold them all and memory holds its answers."""
    await copy_backs_behind_atomic(dut)


@cocotb.test()
async def atomic_behind_replaying_stashes(dut):
    """Thirty-one partial stashing writes whose SF victim is the entry of an AtomicStore's line ask
    for buffers while the AtomicStore waits for its pair and sixteen atomics hold every buffer."""
    await stashes_behind_atomic(dut)


@cocotb.test()
async def back_invalidation_behind_replaying_copy_backs(dut):
    """Forty write-backs whose SLC victim is the line of a back-invalidation ask for buffers beside
    it while sixteen atomics hold them all, and the back-invalidation needs one for its snoop data."""
    await copy_backs_behind_back_invalidation(dut)
