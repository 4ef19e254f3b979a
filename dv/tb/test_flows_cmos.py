"""CleanShared, CleanInvalid and MakeInvalid at the top level, on each SLC and SF case."""

import cocotb

from hnf_common import ST_I, ST_SC, ST_UC, expect, finish, own_line, put_in_slc, select_events, start, step
from test_flows_copy_backs import expect_idle

ADDR = 0x0000_0CAF_E100
LINE = ADDR >> 6
OWNER = 11
SHARERS = (12, 13)
IO = 35

# name: (request, SLC before, clusters before, requester)
ROWS = {
    "clean_shared_dirty_owner": ("CleanShared", None, "owner", IO),
    "clean_shared_dirty_owner_asks": ("CleanShared", None, "owner", OWNER),
    "clean_shared_dirty_owner_slc_dirty": ("CleanShared", "dirty", "owner", IO),
    "clean_shared_sharers_slc_dirty": ("CleanShared", "dirty", "sharers", IO),
    "clean_shared_no_holder_slc_clean": ("CleanShared", "clean", None, IO),
    "clean_shared_no_holder_slc_miss": ("CleanShared", None, None, IO),
    "clean_invalid_dirty_owner": ("CleanInvalid", None, "owner", IO),
    "clean_invalid_sharers_slc_dirty": ("CleanInvalid", "dirty", "sharers", SHARERS[0]),
    "clean_invalid_no_holder_slc_clean": ("CleanInvalid", "clean", None, IO),
    "clean_invalid_no_holder_slc_miss": ("CleanInvalid", None, None, IO),
    "make_invalid_dirty_owner_slc_dirty": ("MakeInvalid", "dirty", "owner", IO),
    "make_invalid_sharers_slc_clean": ("MakeInvalid", "clean", "sharers", IO),
    "make_invalid_no_holder_slc_dirty": ("MakeInvalid", "dirty", None, IO),
}


async def cmo_row(dut, opcode, slc, holders, requester):
    env = await start(dut)
    await select_events(env)
    if holders == "owner":
        await own_line(env, OWNER, ADDR, dirty=True)
        if slc == "dirty":
            await step(env, OWNER, "WriteCleanFull", ADDR)
            env.requesters[OWNER].store(LINE, env.rng.getrandbits(512))
    else:
        if slc is not None:
            await put_in_slc(env, ADDR, dirty=slc == "dirty")
        if holders == "sharers":
            for cluster in SHARERS:
                await step(env, cluster, "ReadShared" if slc else "ReadClean", ADDR)
                expect(env.requesters[cluster].state(LINE) == ST_SC, f"cluster {cluster} is not a sharer")

    txn = await step(env, requester, opcode, ADDR, events=True)
    expect(txn.comp is not None and txn.comp["resp"] == 0 and txn.comp["resp_err"] == 0,
           f"{txn}: Comp {txn.comp}, expected state I and OK")
    if opcode == "CleanShared" and holders == "owner":
        expect(env.requesters[OWNER].state(LINE) == ST_UC, "the owner is not left in UC after CleanShared")
    if opcode != "CleanShared":
        expect(env.model.sf.entry(LINE) is None, "the model kept the SF entry")
        for cluster in (OWNER,) + SHARERS:
            expect(env.requesters[cluster].state(LINE) == ST_I, f"cluster {cluster} still holds the line")

    await step(env, 34, "ReadOnce", ADDR)
    await finish(env)
    await expect_idle(env)


def row_test(name, opcode, slc, holders, requester):
    async def run(dut):
        await cmo_row(dut, opcode, slc, holders, requester)

    run.__doc__ = f"{opcode} from {requester}, SLC {slc or 'miss'}, holders {holders or 'none'}"
    return cocotb.test(name=name)(run)


for _name, _row in ROWS.items():
    globals()[_name] = row_test(_name, *_row)
