"""Poison carried through memory by full and partial writes, and read back through the node."""

import cocotb

from hnf_common import expect, finish, start, step
from hnf_model import ERR_OK

ADDR = 0x0000_0C0F_FEC0
LINE = ADDR >> 6
WRITER = 33
READER = 3
# Words 0, 1, 4 and 6 of the line poisoned
POISON = 0b0101_0011


async def poisoned_line_in_memory(env):
    await step(env, WRITER, "WriteUniqueFull", ADDR, data=env.rng.getrandbits(512), poison=POISON)
    expect(env.store.read(LINE)[1] == POISON, f"memory holds poison {env.store.read(LINE)[1]:#x} after the write, "
           f"expected {POISON:#x}")


@cocotb.test()
async def poisoned_memory_line_read_through_node(dut):
    """The line comes from memory to a line buffer and on to R with its poison bits and resp_err OK."""
    env = await start(dut, dmt=False, dct=False)
    await poisoned_line_in_memory(env)

    txn = await step(env, READER, "ReadShared", ADDR)
    for beat in range(2):
        flit = txn.beats[beat]
        expect(flit["resp_err"] == ERR_OK, f"beat {beat} of CompData carries resp_err {flit['resp_err']}, "
               f"expected OK for a word poisoned in memory")
    await finish(env)


@cocotb.test()
async def partial_write_keeps_poison_of_unwritten_words(dut):
    """A partial write to memory clears the poison of the words it writes whole and keeps the others'."""
    env = await start(dut, dmt=True, dct=True)
    await poisoned_line_in_memory(env)

    # Word 0 written whole and half of word 4, so only word 0 loses its poison
    enables = 0x0000_000F_0000_00FF
    await step(env, WRITER, "WriteNoSnpPtl", ADDR, data=env.rng.getrandbits(512), be=enables)
    expect(env.store.read(LINE)[1] == 0b0101_0010, f"memory holds poison {env.store.read(LINE)[1]:#x} after the "
           f"partial write, expected 0x52")

    # A cancelled partial write that misses carries no byte, so memory keeps every poison bit
    await step(env, WRITER, "WriteUniquePtl", ADDR, data=env.rng.getrandbits(512), be=enables, cancel=True)
    expect(env.store.read(LINE)[1] == 0b0101_0010, f"memory holds poison {env.store.read(LINE)[1]:#x} after a "
           f"cancelled write, expected 0x52")
    await finish(env)
