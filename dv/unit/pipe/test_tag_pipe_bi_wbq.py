"""A back-invalidation whose line an SLC victim write-back took in the tracker's allocation cycle."""

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

import pipe_model as M
from test_tag_pipe import FILL_PASS, GEO, PASS, RES, TALLOC, REQ, WBQA, Bench
from test_tag_pipe_demoted import watch_side

SF_SET = 700


async def issue_ok(bench, p):
    res = await bench.issue(p)
    assert res["replay"] == M.RPL_NONE, f"setup pass {p} replayed: {res}"
    return res


async def back_to_back(bench, first, second, cycles=8):
    """Issue two passes in consecutive cycles and record, per cycle, the back-invalidation
    requests, the write-back queue allocations and the results."""
    dut = bench.dut
    bench.drive_env()
    events = []
    for p in (first, second):
        await FallingEdge(dut.clk_i)
        dut.pass_valid_i.value = 1
        dut.pass_i.value = PASS.pack(p)
        await ReadOnly()
        assert int(dut.pass_ready_o.value), f"pass {p} not taken at once"
    await FallingEdge(dut.clk_i)
    dut.pass_valid_i.value = 0
    for _ in range(cycles):
        await ReadOnly()
        if int(dut.bi_req_valid_o.value):
            bi = TALLOC.unpack(dut.bi_req_o.value)
            events.append((bench.cycle, "bi", REQ.unpack(bi["req"])["addr"] >> 6))
        if int(dut.wbq_alloc_valid_o.value):
            events.append((bench.cycle, "wbq", WBQA.unpack(dut.wbq_alloc_o.value)["line"]))
        if int(dut.res_valid_o.value):
            events.append((bench.cycle, "res", RES.unpack(dut.res_o.value)))
        await FallingEdge(dut.clk_i)
    return events


@cocotb.test()
async def back_invalidation_waits_for_victim_write_back(dut):
    """Line L is dirty in the SLC (WriteCleanFull) and held by cluster 2. A read of another line
    in L's full SF set takes L's entry for a back-invalidation, and the pass one cycle behind it
    takes L as its dirty SLC victim. The back-invalidation tracker is only at the allocation port
    then, so the victim search misses it and the victim goes to the write-back queue. The
    back-invalidation's completing pass with the cluster's dirty data must then wait until that
    entry has retired, and only then queue its own write of L."""
    bench = Bench(dut, instr_alloc_en=1)
    bench.apply_cfg()
    await bench.start()

    # Fifteen lines of the SF set, each locked by a tracker so that L is the only SF victim
    for i in range(15):
        line = GEO.sf_line(SF_SET, 100 + i)
        res = await issue_ok(bench, Bench.make_pass(0, line, 1, opcode=M.REQ_READ_CLEAN))
        assert res["sf_lock"], res
        bench.locks[30 + i] = dict(slc_valid=0, slc_set=0, slc_way=0, sf_valid=1,
                                   sf_set=SF_SET, sf_way=res["sf_way"])

    # L: read by cluster 2, then cleaned into the SLC as a dirty copy
    victim = GEO.sf_line(SF_SET, 200)
    await issue_ok(bench, Bench.make_pass(0, victim, 2))
    clean = Bench.make_pass(0, victim, 2, opcode=M.REQ_WRITE_CLEAN_FULL, has_lb=1, lb=7,
                            data_in_lb=1, data_dirty=1)
    res = await issue_ok(bench, clean)
    if res["complete_pass"]:
        res = await issue_ok(bench, dict(clean, kind=M.PASS_COMPLETE))
    assert res["fill"] and res["slc_lock"], f"WriteCleanFull did not place L: {res}"
    victim_way = res["slc_way"]
    slc_set = GEO.slc_set(victim)

    # Y shares L's SLC set only; N shares L's SF set only
    newcomer = next(GEO.slc_line(slc_set, tag) for tag in range(300, 400)
                    if GEO.sf_set(GEO.slc_line(slc_set, tag)) != SF_SET)
    reader = next(GEO.sf_line(SF_SET, tag) for tag in range(900, 1000)
                  if GEO.slc_set(GEO.sf_line(SF_SET, tag)) != slc_set)
    await issue_ok(bench, Bench.make_pass(11, newcomer, 3, instr=1))

    # The partition may use only L's way, so the instruction fill of Y must evict L
    bench.way_mask = 1 << victim_way
    bench.busy[10] = reader
    bench.busy[11] = newcomer
    events = await back_to_back(bench, Bench.make_pass(10, reader, 4),
                                Bench.make_pass(11, newcomer, 3, **FILL_PASS))
    bi = [e for e in events if e[1] == "bi"]
    wbq = [e for e in events if e[1] == "wbq"]
    assert len(bi) == 1 and bi[0][2] == victim, f"no back-invalidation of L: {events}"
    assert len(wbq) == 1 and wbq[0][2] == victim and wbq[0][0] == bi[0][0] + 1, \
        f"the next pass did not write L back as its victim in the allocation cycle: {events}"
    results = [e[2] for e in events if e[1] == "res"]
    assert len(results) == 2 and all(r["replay"] == M.RPL_NONE for r in results), results
    assert results[1]["evict_dirty"] == 1, results[1]

    # The back-invalidation tracker now holds L, and the queue still has the victim's entry
    bench.retire(10)
    bench.retire(11)
    bench.way_mask = (1 << 16) - 1
    bench.busy[60] = victim
    bench.wbq_lines = [victim]
    back_inv = Bench.make_pass(60, victim, 0, opcode=0, cls=M.CLS_BACK_INV, kind=M.PASS_COMPLETE,
                               has_lb=1, lb=3, data_in_lb=1, data_dirty=1)
    res, seen = await watch_side(bench, back_inv)
    assert "wbq_alloc_valid_o" not in seen, \
        "the back-invalidation queued a second write of L beside the victim's write-back"
    assert res["replay"] == M.RPL_WBQ_HIT, f"result {res}, expected a write-back queue replay"

    # Once the entry has retired, the same pass queues the cluster's data
    bench.wbq_lines = []
    res, seen = await watch_side(bench, back_inv)
    assert res["replay"] == M.RPL_NONE and res["mem_write"], res
    assert "wbq_alloc_valid_o" in seen, seen

    # Clean data from the cluster writes nothing, so it does not wait for the queue
    bench.wbq_lines = [victim]
    res, seen = await watch_side(bench, dict(back_inv, data_dirty=0))
    assert res["replay"] == M.RPL_NONE and not res["mem_write"] and not seen, (res, seen)


@cocotb.test()
async def back_invalidation_keeps_last_write_back_entry(dut):
    """The queue has one free entry. An instruction fill whose victim is a dirty line reaches P3
    one cycle ahead of a back-invalidation's completing pass with dirty data for memory. The fill
    must leave the entry to the back-invalidation and replay, because the back-invalidation would
    otherwise lose every freed entry to passes already in the pipeline. With the queue full, the
    back-invalidation replays too."""
    bench = Bench(dut, instr_alloc_en=1)
    bench.apply_cfg()
    await bench.start()

    # V: read by cluster 2, then cleaned into the SLC as a dirty copy
    dirty = GEO.sf_line(SF_SET, 200)
    await issue_ok(bench, Bench.make_pass(0, dirty, 2))
    clean = Bench.make_pass(0, dirty, 2, opcode=M.REQ_WRITE_CLEAN_FULL, has_lb=1, lb=7,
                            data_in_lb=1, data_dirty=1)
    res = await issue_ok(bench, clean)
    if res["complete_pass"]:
        res = await issue_ok(bench, dict(clean, kind=M.PASS_COMPLETE))
    assert res["fill"] and res["slc_lock"], f"WriteCleanFull did not place V: {res}"
    dirty_way = res["slc_way"]
    slc_set = GEO.slc_set(dirty)

    # Y shares V's SLC set only, and B shares no set with either
    newcomer = next(GEO.slc_line(slc_set, tag) for tag in range(300, 400)
                    if GEO.sf_set(GEO.slc_line(slc_set, tag)) != SF_SET)
    back_inv_line = next(GEO.sf_line(SF_SET + 7, tag) for tag in range(500, 600)
                         if GEO.slc_set(GEO.sf_line(SF_SET + 7, tag)) != slc_set)
    await issue_ok(bench, Bench.make_pass(11, newcomer, 3, instr=1))
    bench.way_mask = 1 << dirty_way
    bench.busy[11] = newcomer
    bench.busy[60] = back_inv_line
    fill = Bench.make_pass(11, newcomer, 3, **FILL_PASS)
    back_inv = Bench.make_pass(60, back_inv_line, 0, opcode=0, cls=M.CLS_BACK_INV,
                               kind=M.PASS_COMPLETE, has_lb=1, lb=3, data_in_lb=1, data_dirty=1)

    # One entry free: the queue is full from the cycle after an allocation
    bench.wbq_full = 0
    bench.wbq_nearly_full = 1
    bench.drive_env()
    events = []
    for p in (fill, back_inv):
        await FallingEdge(dut.clk_i)
        dut.pass_valid_i.value = 1
        dut.pass_i.value = PASS.pack(p)
        await ReadOnly()
        assert int(dut.pass_ready_o.value), f"pass {p} not taken at once"
    await FallingEdge(dut.clk_i)
    dut.pass_valid_i.value = 0
    for _ in range(8):
        await ReadOnly()
        allocated = int(dut.wbq_alloc_valid_o.value)
        if allocated:
            events.append(("wbq", WBQA.unpack(dut.wbq_alloc_o.value)["line"]))
        if int(dut.res_valid_o.value):
            events.append(("res", RES.unpack(dut.res_o.value)))
        await FallingEdge(dut.clk_i)
        if allocated:
            dut.wbq_full_i.value = 1
    results = [e[1] for e in events if e[0] == "res"]
    assert len(results) == 2, events
    assert results[0]["replay"] == M.RPL_WBQ_FULL, \
        f"the fill took the last entry ahead of the back-invalidation: {events}"
    assert results[1]["replay"] == M.RPL_NONE and results[1]["mem_write"], results[1]
    assert [e[1] for e in events if e[0] == "wbq"] == [back_inv_line], events

    # A full queue holds the back-invalidation back as well
    bench.wbq_full = 1
    res, seen = await watch_side(bench, back_inv)
    assert res["replay"] == M.RPL_WBQ_FULL and "wbq_alloc_valid_o" not in seen, (res, seen)
