"""Atomics and stashing writes to lines that miss, enough of them to hold every line buffer."""

import cocotb
from cocotb.triggers import RisingEdge

from hnf_atomics import operand_enables
from hnf_common import expect, finish, start
from hnf_replays import copy_backs_behind_atomic, copy_backs_behind_back_invalidation, stashes_behind_atomic

IO = 32
N_IO = 4


def line_addr(index):
    return (0x5C_0000 + index * 0x83) << 6


async def burst(env, requests, limit=5_000):
    """Issue one request a cycle, then wait for every one to complete."""
    sent = []
    for requester, opcode, addr, fields in requests:
        sent.append(env.requesters[requester].request(opcode, addr, **fields))
        await RisingEdge(env.clock)
    done = 0
    try:
        await env.wait_done(sent, limit=limit)
    finally:
        done = sum(txn.done.is_set() for txn in sent)
        env.log.info(f"{done} of {len(sent)} requests complete")
    expect(done == len(sent), f"only {done} of {len(sent)} requests complete")


def atomic(opcode, index, size, env):
    addr = line_addr(index)
    be = operand_enables(opcode, size, addr)
    data = env.rng.getrandbits(512)
    return (IO + index % N_IO, opcode, addr,
            dict(data=data, be=be, size=size, atomic_op=0 if opcode == "AtomicCompare" else 1, qos=8))


@cocotb.test()
async def forty_atomic_stores_that_miss(dut):
    """Forty AtomicStores from the I/O requesters, each to its own line held nowhere."""
    env = await start(dut)
    for memory in env.memory:
        memory.latency = (4, 30)
    await burst(env, [atomic("AtomicStore", index, 3, env) for index in range(40)])
    await finish(env)


@cocotb.test()
async def atomic_compares_and_stashes_that_miss(dut):
    """Forty AtomicCompares beside sixteen partial stashing writes, every line a miss."""
    env = await start(dut)
    for memory in env.memory:
        memory.latency = (4, 30)
    requests = [atomic("AtomicCompare", index, 4, env) for index in range(40)]
    for index in range(16):
        addr = line_addr(100 + index)
        requests.append((IO + index % N_IO, "WriteUniquePtlStash", addr,
                         dict(data=env.rng.getrandbits(512), be=0xFF, stash_nid=index)))
    await burst(env, requests)
    await finish(env)


@cocotb.test()
async def atomic_chains_beside_partial_writes(dut):
    """Four atomics on each of six lines beside thirty-two partial writes that miss, mixed in one
    burst. Only the head of a line asks for its pair, and the writes, which take one buffer
    each, cannot keep a waiting pair from its buffers."""
    env = await start(dut)
    for memory in env.memory:
        memory.latency = (4, 30)
    kinds = [("AtomicStore", 3), ("AtomicLoad", 2), ("AtomicSwap", 1), ("AtomicCompare", 4)]
    atomics = []
    for index in range(24):
        opcode, size = kinds[index % len(kinds)]
        _, opcode, addr, fields = atomic(opcode, 200 + index % 6, size, env)
        atomics.append((IO + index % N_IO, opcode, addr, fields))
    writes = [(IO + index % N_IO, "WriteUniquePtl", line_addr(300 + index),
               dict(data=env.rng.getrandbits(512), be=0xFF << (8 * (index % 8))))
              for index in range(32)]
    requests = []
    while atomics or writes:
        for queue in (atomics, writes):
            if queue:
                requests.append(queue.pop(0))
    await burst(env, requests)
    await finish(env)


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
