"""WriteUnique and WriteNoSnp at the top level, full, partial and cancelled, on each SLC and SF case."""

import cocotb

from hnf_common import (ST_I, ST_SC, ST_UD, expect, finish, own_line, put_in_slc, select_events, start, step)
from test_flows_copy_backs import expect_idle

ADDR = 0x0000_0BAD_CAC0
LINE = ADDR >> 6
WRITER = 33
OWNER = 7
SHARERS = (8, 9)
FULL = (1 << 64) - 1
PARTIAL = 0x00FF_F00F_0000_0F0F

# name: (request, SLC before, clusters before, cancelled)
ROWS = {
    "write_unique_full_miss_no_holder": ("WriteUniqueFull", None, None, False),
    "write_unique_full_miss_dirty_owner": ("WriteUniqueFull", None, "owner", False),
    "write_unique_full_hit_clean_sharers": ("WriteUniqueFull", "clean", "sharers", False),
    "write_unique_full_hit_dirty_owner": ("WriteUniqueFull", "dirty", "owner", False),
    "write_unique_full_from_a_sharer": ("WriteUniqueFull", None, "sharers", False),
    "write_unique_ptl_miss_no_holder": ("WriteUniquePtl", None, None, False),
    "write_unique_ptl_miss_dirty_owner": ("WriteUniquePtl", None, "owner", False),
    "write_unique_ptl_miss_sharers": ("WriteUniquePtl", None, "sharers", False),
    "write_unique_ptl_hit_clean": ("WriteUniquePtl", "clean", None, False),
    "write_unique_ptl_hit_dirty": ("WriteUniquePtl", "dirty", None, False),
    "write_unique_ptl_hit_dirty_owner": ("WriteUniquePtl", "dirty", "owner", False),
    "write_unique_ptl_cancel_hit_clean": ("WriteUniquePtl", "clean", None, True),
    "write_unique_ptl_cancel_hit_dirty_owner": ("WriteUniquePtl", "dirty", "owner", True),
    "write_unique_ptl_cancel_miss_dirty_owner": ("WriteUniquePtl", None, "owner", True),
    "write_unique_ptl_cancel_miss_no_holder": ("WriteUniquePtl", None, None, True),
    "write_no_snp_full_hit_clean": ("WriteNoSnpFull", "clean", None, False),
    "write_no_snp_full_miss": ("WriteNoSnpFull", None, None, False),
    "write_no_snp_ptl_hit_dirty": ("WriteNoSnpPtl", "dirty", None, False),
    "write_no_snp_ptl_miss": ("WriteNoSnpPtl", None, None, False),
    "write_no_snp_ptl_cancel_hit_clean": ("WriteNoSnpPtl", "clean", None, True),
}


async def write_row(dut, opcode, slc, holders, cancel):
    env = await start(dut)
    await select_events(env)
    writer = WRITER

    # The SLC and the clusters
    if holders == "owner":
        await own_line(env, OWNER, ADDR, dirty=True)
        if slc is not None:
            # WriteCleanFull leaves the line in the SLC and the owner in UC, which writes again
            await step(env, OWNER, "WriteCleanFull", ADDR)
            if slc == "clean":
                raise AssertionError("a clean SLC line under a dirty owner is not a row")
            env.requesters[OWNER].store(LINE, env.rng.getrandbits(512))
        expect(env.requesters[OWNER].state(LINE) == ST_UD, "the owner does not hold the line dirty")
    else:
        if slc is not None:
            await put_in_slc(env, ADDR, dirty=slc == "dirty")
        if holders == "sharers":
            for cluster in SHARERS:
                await step(env, cluster, "ReadShared" if slc else "ReadClean", ADDR)
                expect(env.requesters[cluster].state(LINE) == ST_SC, f"cluster {cluster} is not a sharer")
            if opcode == "WriteUniqueFull" and slc is None:
                writer = SHARERS[0]

    enables = FULL if opcode.endswith("Full") else PARTIAL
    txn = await step(env, writer, opcode, ADDR, events=True, data=env.rng.getrandbits(512), be=enables,
                     cancel=cancel)
    expect(txn.comp is not None and txn.comp["resp"] == 0 and txn.comp["resp_err"] == 0,
           f"{txn}: Comp {txn.comp}, expected state I and OK")
    if opcode.startswith("WriteUnique"):
        expect(env.model.sf.entry(LINE) is None, "the model kept the SF entry after WriteUnique")
        for cluster in (OWNER,) + SHARERS:
            expect(env.requesters[cluster].state(LINE) == ST_I, f"cluster {cluster} still holds the line")

    # A reader sees the written line, from the SLC or from memory
    await step(env, 34, "ReadOnce", ADDR)
    await finish(env)
    await expect_idle(env)


def row_test(name, opcode, slc, holders, cancel):
    async def run(dut):
        await write_row(dut, opcode, slc, holders, cancel)

    run.__doc__ = f"{opcode}, SLC {slc or 'miss'}, holders {holders or 'none'}{', cancelled' if cancel else ''}"
    return cocotb.test(name=name)(run)


for _name, _row in ROWS.items():
    globals()[_name] = row_test(_name, *_row)
