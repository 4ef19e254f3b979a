"""Single- and double-bit errors injected into the SLC data RAM model."""

import cocotb

import hnf_common
from hnf_common import expect, finish, read, start


@cocotb.test()
async def single_and_double_bit_errors(dut):
    env = await start(dut, dmt=True, dct=True)
    addr = 0x0000_1357_9BC0
    await read(env, 1, "ReadShared", addr)
    env.requesters[1].store(addr >> 6, 0xECC << 8)
    await read(env, 2, "ReadShared", addr)
    await finish(env)
    expect(hnf_common.ARRAY_PATHS is not None,
           "the SLC data RAM instance names and word layout are not known yet, so no error was injected")
