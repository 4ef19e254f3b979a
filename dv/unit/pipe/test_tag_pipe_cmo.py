"""Tag pipeline locks of cache maintenance passes."""

import cocotb

import pipe_model as M
from test_tag_pipe import GEO, IO_NODE, P, Bench


@cocotb.test()
async def clean_shared_dirty_snoop_keeps_slc_lock(dut):
    """A CleanShared whose unique holder returns dirty data fills the SLC line it found. Its
    completing pass must still report the lock on that way, and a fill into the full set while
    the tracker is live must take another way."""
    bench = Bench(dut, instr_alloc_en=1)
    bench.apply_cfg()
    await bench.start()
    set_index = 777 % P["SLC_SETS"]
    line = GEO.slc_line(set_index, 5)

    # Unique holder, then a WriteCleanFull copy in the SLC
    bench.busy[0] = line
    out = await bench.run_pass(Bench.make_pass(0, line, 1))
    assert out.res["grant"] == M.ST_UC
    bench.retire(0)
    bench.busy[0] = line
    out = await bench.run_pass(Bench.make_pass(0, line, 1, opcode=M.REQ_WRITE_CLEAN_FULL,
                                               has_lb=1, lb=3))
    assert out.res["fill"] == 1
    way = out.res["slc_way"]
    assert way == 0, f"copy-back took way {way} of an empty set"
    bench.retire(0)

    # Deciding pass: the holder is snooped and the hit way locked
    cmo = Bench.make_pass(1, line, IO_NODE, opcode=M.REQ_CLEAN_SHARED, has_lb=1, lb=4)
    bench.busy[1] = line
    out = await bench.run_pass(cmo)
    assert out.replay == M.RPL_NONE
    assert out.res["snp_valid"] == 1 and out.res["snp_op"] == M.SNP_CLEAN_SHARED
    assert (out.res["slc_lock"], out.res["slc_way"]) == (1, way)

    # Completing pass with the holder's dirty data
    done = dict(cmo, kind=M.PASS_COMPLETE, data_in_lb=1, data_dirty=1,
                prior_hit=out.res["slc_hit"], prior_dirty=out.res["slc_dirty"])
    out = await bench.run_pass(done)
    assert out.replay == M.RPL_NONE
    assert out.res["fill"] == 1 and out.res["mem_write"] == 1
    assert (out.res["slc_lock"], out.res["slc_way"]) == (1, way)
    assert bench.locks[1]["slc_valid"] and bench.locks[1]["slc_way"] == way

    # Fill the other ways, then one more line needs a victim with the tracker still live
    for tag in range(20, 36):
        other = GEO.slc_line(set_index, tag)
        bench.busy[2] = other
        out = await bench.instr_fill(2, other, 2)
        assert out.replay == M.RPL_NONE and out.res["fill"] == 1
        assert out.res["slc_way"] != way, f"line {other:#x} took the locked way {way}"
        bench.retire(2)

    # Aging lifts every line from RRIP 2 to 3, and the lowest unlocked way is the victim
    assert out.res["slc_way"] == 1, f"victim way {out.res['slc_way']}, expected 1"
