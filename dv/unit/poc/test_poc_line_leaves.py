"""POC queue: the data-array command marks reads whose line leaves the SLC, and victim reads."""

import cocotb

from poc_env import P, PocEnv, Request, resp

ST_I, ST_SC, ST_UC, ST_UD = 0, 1, 2, 3
LINE = 0x12_3456_789A


def scenarios():
    """Each case: name, request, plan, memory error, and the data-array commands expected as
    (op, line_leaves, victim, wbq_idx). A line leaves the SLC where the specification drops or
    evicts it (drop SLC, a flush, a dirty victim), and stays where it is cleaned or merged."""
    drop = dict(slc_set=0x31, slc_way=2, slc_lock=1, slc_hit=1, slc_dirty=1, slc_to_lb=1,
                mem_write=1, wbq_idx=7)
    clean = dict(slc_set=0x32, slc_way=4, slc_lock=1, slc_hit=1, slc_dirty=1, slc_to_lb=1,
                 slc_clean=1, mem_write=1, wbq_idx=6)
    flush = dict(slc_set=0x12, slc_way=13, slc_lock=1, slc_hit=1, slc_dirty=1, slc_to_lb=1,
                 mem_write=1, wbq_idx=4)
    swap = dict(slc_set=0x66, slc_way=6, slc_lock=1, fill=1, evict_dirty=1, wbq_idx=9)
    merge = dict(slc_set=0x31, slc_way=9, slc_lock=1, slc_hit=1, fill=1)

    def fill_error(request, word):
        if word["kind"] == P["PASS_COMPLETE"]:
            return dict(slc_set=0x10, slc_way=15, slc_lock=1, slc_hit=1)
        return dict(slc_set=0x10, slc_way=15, slc_lock=1, sf_set=1, sf_way=1, sf_lock=1,
                    dsrc=P["DSRC_MEM_NODE"], grant=resp(ST_SC), fill=1, evict_dirty=1, wbq_idx=3)

    read_lb, write_lb, swap_lb = P["DA_READ_LB"], P["DA_WRITE_LB"], P["DA_SWAP_LB"]
    return [
        ("CleanInvalid of a dirty line", Request(trk=6, line=LINE, opcode=P["REQ_CLEAN_INVALID"]),
         lambda r, w: drop, None, None, [(read_lb, 1, 0, None)]),
        ("flush of a dirty line", Request(trk=62, line=LINE + 1, kind=P["TRK_FLUSH"]),
         lambda r, w: flush, None, None, [(read_lb, 1, 0, None)]),
        ("CleanShared of a dirty line", Request(trk=8, line=LINE + 2, opcode=P["REQ_CLEAN_SHARED"]),
         lambda r, w: clean, None, None, [(read_lb, 0, 0, None)]),
        ("WriteCleanFull in state I over a dirty victim",
         Request(trk=61, line=LINE + 3, opcode=P["REQ_WRITE_CLEAN_FULL"]),
         lambda r, w: dict(slc_set=0x44, slc_way=3, slc_lock=1, fill=1, evict_dirty=1, wbq_idx=5)
         if w["kind"] != P["PASS_COMPLETE"] else dict(),
         None, resp(ST_I), [(read_lb, 1, 1, 5)]),
        ("instruction fill with DERR over a dirty victim", Request(trk=23, line=LINE + 4, instr=1),
         fill_error, P["ERR_DERR"], None, [(read_lb, 1, 1, 3)]),
        ("WriteBackFull swapping out a dirty victim",
         Request(trk=40, line=LINE + 5, opcode=P["REQ_WRITE_BACK_FULL"]),
         lambda r, w: swap, None, None, [(swap_lb, 0, 1, 9)]),
        ("WriteUniquePtl merging the SLC line",
         Request(trk=5, line=LINE + 6, opcode=P["REQ_WRITE_UNIQUE_PTL"], src_id=40),
         lambda r, w: merge, None, None, [(read_lb, 0, 0, None), (write_lb, 0, 0, None)]),
    ]


@cocotb.test()
async def line_leaves_and_victim_marks(dut):
    """Drop and flush reads and dirty victim reads are marked as leaving; victim reads and swaps
    carry the write-back queue entry of the victim; cleaning and merging reads are not marked."""
    started = False
    for name, request, plan, err, wdata_resp, expected in scenarios():
        env = PocEnv(dut, plan, mem_err=(lambda r, c, err=err: err) if err is not None else None)
        if not started:
            await env.start()
            started = True
        if wdata_resp is not None:
            request.wdata_resp = wdata_resp
        env.add(request)
        await env.run_until_idle()
        cmds = [info["cmd"] for _, info in env.events_of("da", request.trk)]
        got = [(c["op"], c["line_leaves"], c["victim"], c["wbq_idx"] if c["victim"] else None)
               for c in cmds]
        assert got == expected, (name, got, expected)
        assert all(c["line"] == request.line for c in cmds), name
        assert request.retired_at is not None, name
        env.check_clean()
