"""Passes of a tracker that a back-invalidation displaced from the head of its line."""

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

import pipe_model as M
from test_tag_pipe import GEO, PASS, RES, Bench, fill_sf_set


async def watch_side(bench, p):
    """Issue one pass and record every side request from acceptance to its result."""
    dut = bench.dut
    bench.drive_env()
    await FallingEdge(dut.clk_i)
    dut.pass_valid_i.value = 1
    dut.pass_i.value = PASS.pack(p)
    while True:
        await ReadOnly()
        if int(dut.pass_ready_o.value):
            break
        await FallingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    dut.pass_valid_i.value = 0
    seen = []
    while True:
        await ReadOnly()
        for name in ("sf_upd_valid_o", "bi_req_valid_o", "wbq_alloc_valid_o", "part_inc_valid_o",
                     "part_dec_valid_o", "excl_valid_o"):
            if int(getattr(dut, name).value):
                seen.append(name)
        if int(dut.res_valid_o.value):
            res = RES.unpack(dut.res_o.value)
            await FallingEdge(dut.clk_i)
            return res, seen
        await FallingEdge(dut.clk_i)


@cocotb.test()
async def demoted_pass_writes_nothing(dut):
    """A displaced tracker's pass replays and leaves both arrays and every side port alone, whatever
    it would have done: allocate in a full SF set (a back-invalidation), fill the SLC with a dirty
    victim, or hit. Run again once the tracker heads its line, the same passes give the model's
    outcome on the untouched arrays."""
    bench = Bench(dut)
    await bench.start()
    set_index = 900
    lines = await fill_sf_set(bench, set_index, 16)
    new_line = GEO.sf_line(set_index, 40)
    copy_back_line = lines[2]
    cases = [
        Bench.make_pass(20, new_line, 4),
        Bench.make_pass(21, copy_back_line, 1, opcode=M.REQ_WRITE_BACK_FULL, has_lb=1, lb=5),
        Bench.make_pass(22, lines[7], 1, opcode=M.REQ_READ_ONCE),
        Bench.make_pass(23, lines[9], 3, opcode=M.REQ_READ_UNIQUE),
    ]
    for p in cases:
        bench.busy[p["trk"]] = p["line"]
        sf_before = [dict(e) for e in bench.model.sf.row(set_index)]
        bench.demoted = 1
        res, seen = await watch_side(bench, p)
        bench.demoted = 0
        assert res["replay"] == M.RPL_DEMOTED, f"pass {p}: replay {res['replay']}"
        assert res["trk"] == p["trk"] and res["kind"] == p["kind"]
        assert not res["slc_lock"] and not res["sf_lock"] and not res["bi_issued"], res
        assert not seen, f"pass {p}: side requests {seen}"
        assert bench.model.sf.row(set_index) == sf_before

        # The same tracker asks again once it heads its line, and the arrays are as they were
        out = await bench.run_pass(dict(p, kind=M.PASS_REPLAY))
        assert out.replay == M.RPL_NONE, f"pass {p}: replay {out.replay} once head again"
        bench.retire(p["trk"])
    # The first case did allocate in a full set once it headed its line
    assert bench.replays.get(M.RPL_NONE, 0) >= len(cases)


@cocotb.test()
async def demoted_replay_comes_first(dut):
    """Being displaced decides the replay ahead of every other cause (a write-back queue hit, no
    tracker for the back-invalidation, every SF way locked), so the tracker does not wait for
    the queue or a tracker it does not need yet."""
    bench = Bench(dut)
    await bench.start()
    set_index = 901
    lines = await fill_sf_set(bench, set_index, 16)
    line = GEO.sf_line(set_index, 41)
    bench.busy[30] = line
    for setup in ("wbq", "bi", "locked"):
        bench.wbq_lines = [line] if setup == "wbq" else []
        bench.bi_avail = int(setup != "bi")
        if setup == "locked":
            for t in range(16):
                bench.locks[40 + t] = dict(slc_valid=0, slc_set=0, slc_way=0, sf_valid=1,
                                           sf_set=set_index, sf_way=t)
        bench.demoted = 1
        res, seen = await watch_side(bench, Bench.make_pass(30, line, 4))
        bench.demoted = 0
        assert res["replay"] == M.RPL_DEMOTED, f"{setup}: replay {res['replay']}"
        assert not seen, f"{setup}: side requests {seen}"
        out = await bench.run_pass(Bench.make_pass(30, line, 4, kind=M.PASS_REPLAY))
        expected = {"wbq": M.RPL_WBQ_HIT, "bi": M.RPL_NO_BI_TRK, "locked": M.RPL_WAYS_LOCKED}
        assert out.replay == expected[setup], f"{setup}: replay {out.replay} without the flag"
    for t in range(16):
        bench.retire(40 + t)
    del lines
    await ClockCycles(dut.clk_i, 2)
