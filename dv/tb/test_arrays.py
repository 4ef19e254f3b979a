"""SLC tag and snoop-filter contents read through the RAM models, against the model."""

import cocotb

import hnf_common
from hnf_common import expect, finish, read, sf_set_lines, start


@cocotb.test()
async def array_contents_follow_the_model(dut):
    env = await start(dut, dmt=True, dct=True)
    lines = sf_set_lines(env, 0x44, 17)
    for index, addr in enumerate(lines):
        await read(env, index, "ReadShared", addr)
    await finish(env)
    expect(hnf_common.ARRAY_PATHS is not None,
           "the SLC tag and SF RAM instance names are not known yet, so the array contents were not checked")
    mismatches = hnf_common.compare_arrays(env)
    expect(not mismatches, "; ".join(mismatches[:8]))
