"""SLC tag and snoop-filter contents read through the RAM models, against the model."""

import cocotb

import hnf_common
from hnf_common import expect, finish, read, sf_set_lines, start


@cocotb.test()
async def array_contents_follow_the_model(dut):
    env = await start(dut, dmt=True, dct=True)
    expect(hnf_common.ARRAY_PATHS is not None,
           "the SLC tag and SF RAM instance names are not known, so the array contents cannot be checked")
    lines = sf_set_lines(env, 0x44, 12)
    for index, addr in enumerate(lines):
        await read(env, index, "ReadShared" if index % 3 else "ReadClean", addr)
    for index, addr in enumerate(lines[:4]):
        env.requesters[index].store(addr >> 6, (index + 1) << 300)
        await read(env, 20 + index, "ReadShared", addr)
        await read(env, 24 + index, "ReadClean", addr)
    mismatches = hnf_common.compare_arrays(env)
    expect(not mismatches, "; ".join(mismatches[:8]))
    valid = sum(1 for row in hnf_common.read_rows(env, "sf", [env.model.geo.sf_set(lines[0] >> 6)]).values()
                for entry in row if entry[0])
    expect(valid == 12, f"{valid} valid SF entries in the set, 12 expected")
    await finish(env)
