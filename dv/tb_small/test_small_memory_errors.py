"""Memory read errors under a partial stash on the reduced arrays."""

import cocotb

from hnf_common import expect, finish, set_way_mask, start
from hnf_model import ERR_DERR, ERR_NDERR
from test_memory_errors import expect_void_beat_kept, partial_stash_full_beat_with_error, partial_stash_nderr_beat_without_bytes


@cocotb.test()
async def partial_stash_nderr_beat_without_bytes_declined(dut):
    """A declined partial stash keeps its NDERR beat without written bytes as zero in poisoned words."""
    env = await start(dut)
    txn, again, data = await partial_stash_nderr_beat_without_bytes(env, 1, accept=False)
    expect(again.data_origin == "node", f"{again}: data came from {again.data_origin}, expected the node")
    expect_void_beat_kept(txn, again, data)
    await finish(env)


@cocotb.test()
async def partial_stash_nderr_beat_without_bytes_declined_to_memory(dut):
    """The same decline without SLC ways for the partition, so memory takes the poisoned words."""
    env = await start(dut)
    part_id = 5
    await set_way_mask(env, part_id, 0)
    txn, again, data = await partial_stash_nderr_beat_without_bytes(env, 2, accept=False, part_id=part_id)
    held, poison = env.store.read(txn.line)
    expect(held >> 256 == 0 and poison == 0xF0,
           f"{txn}: memory holds beat 1 as {held >> 256:#x} with poison {poison:#x}, expected zero and 0xf0")
    expect_void_beat_kept(txn, again, data)
    await finish(env)


@cocotb.test()
async def partial_stash_full_beat_nderr(dut):
    """Beat 0 of a partial stash is written whole and memory answers it NDERR: the target gets OK."""
    env = await start(dut)
    await partial_stash_full_beat_with_error(env, 972, ERR_NDERR)
    await finish(env)


@cocotb.test()
async def partial_stash_full_beat_derr_declined(dut):
    """Beat 0 written whole, memory answers DERR, and the target declines: a ReadOnce gets OK."""
    env = await start(dut)
    await partial_stash_full_beat_with_error(env, 970, ERR_DERR, accept=False)
    await finish(env)
