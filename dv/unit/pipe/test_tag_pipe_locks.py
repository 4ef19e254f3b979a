"""Ways that each pass locks, and completing passes whose victim line a live tracker holds."""

import cocotb
from cocotb.triggers import FallingEdge

import pipe_model as M
import test_tag_pipe as T
from test_tag_pipe import GEO, IO_NODE, Bench, fill_sf_set

NO_LOCK = dict(slc_valid=0, slc_set=0, slc_way=0, sf_valid=0, sf_set=0, sf_way=0)


async def dirty_line(bench, trk, line, src):
    """Place a line as dirty through the deciding pass of a WriteBackFull, then retire it."""
    bench.busy[trk] = line
    out = await bench.run_pass(Bench.make_pass(trk, line, src, opcode=M.REQ_WRITE_BACK_FULL,
                                               has_lb=1, lb=1))
    assert out.replay == M.RPL_NONE and out.res["fill"], out.res
    bench.retire(trk)
    return out.res["slc_way"]


async def full_slc_set(bench, set_index, first_tag=10):
    """Sixteen instruction fills in one SLC set, ways 0 to 15, all at RRIP 2."""
    lines = []
    for way in range(16):
        line = GEO.slc_line(set_index, first_tag + way)
        bench.busy[0] = line
        out = await bench.instr_fill(0, line, 1)
        assert out.res["fill"] == 1 and out.res["slc_way"] == way, out.res
        bench.retire(0)
        lines.append(line)
    return lines


async def flush_pass(bench, set_index, group):
    result = await T.flush_pass(bench, set_index, group)
    await FallingEdge(bench.dut.clk_i)
    return result


async def scrub_pass(bench, set_index):
    ways = await T.scrub_pass(bench, set_index)
    await FallingEdge(bench.dut.clk_i)
    return ways


def assert_slc_lock(out, way):
    res = out.res
    assert out.replay == M.RPL_NONE, f"replay {out.replay}"
    assert res["slc_lock"] == 1 and res["slc_way"] == way, \
        f"SLC lock {res['slc_lock']} way {res['slc_way']}, expected way {way}"


@cocotb.test()
async def write_back_ptl_locks_its_hit_way_between_passes(dut):
    """A WriteBackPtl that hits a dirty line locks the way from its deciding pass, so a flush of
    the group leaves the line alone until the tracker retires. The completing pass merges into
    the same way and keeps the lock. A WriteBackPtl that misses locks no SLC way."""
    bench = Bench(dut)
    await bench.start()
    set_index = 123
    line = GEO.slc_line(set_index, 40)
    way = await dirty_line(bench, 0, line, 2)
    assert way // 4 == 0

    bench.busy[1] = line
    decide = Bench.make_pass(1, line, 2, opcode=M.REQ_WRITE_BACK_PTL, has_lb=1, lb=2)
    out = await bench.run_pass(decide)
    assert_slc_lock(out, way)
    assert out.res["complete_pass"] == 1

    # The flush pass neither drops the way nor asks a flush tracker for it
    whole, request, dropped = await flush_pass(bench, set_index, 0)
    assert not whole and request is None and not dropped, (whole, request, dropped)

    merge = dict(decide, kind=M.PASS_COMPLETE, data_in_lb=1, data_dirty=1, prior_hit=1,
                 prior_dirty=1)
    out = await bench.run_pass(merge)
    assert_slc_lock(out, way)
    assert out.res["fill"] == 1 and out.res["slc_to_lb"] == 1, out.res
    whole, request, dropped = await flush_pass(bench, set_index, 0)
    assert not whole and request is None

    # Once the tracker has retired the dirty line goes to a flush tracker
    bench.retire(1)
    whole, request, dropped = await flush_pass(bench, set_index, 0)
    assert request is not None and request["cls"] == M.CLS_FLUSH

    # A miss locks no SLC way
    other = GEO.slc_line(set_index + 1, 41)
    bench.busy[2] = other
    out = await bench.run_pass(Bench.make_pass(2, other, 3, opcode=M.REQ_WRITE_BACK_PTL,
                                               has_lb=1, lb=3))
    assert out.replay == M.RPL_NONE and out.res["slc_lock"] == 0, out.res


@cocotb.test()
async def completing_pass_with_a_held_victim_takes_no_way(dut):
    """In a full SLC set whose RRIP victim is way 0, the line of way 0 belongs to a live
    tracker. An instruction fill's completing pass then allocates nothing, and an atomic's
    completing pass that misses sends its result to memory. Neither replays. A deciding pass
    with the same victim still replays, and once the tracker retires the victim is taken."""
    bench = Bench(dut, instr_alloc_en=1)
    bench.apply_cfg()
    await bench.start()
    set_index = 321
    lines = await full_slc_set(bench, set_index)
    held = lines[0]
    bench.busy[40] = held
    before = [dict(entry) for entry in bench.model.slc.row(set_index)]

    fill_line = GEO.slc_line(set_index, 60)
    bench.busy[1] = fill_line
    out = await bench.instr_fill(1, fill_line, 2)
    assert out.replay == M.RPL_NONE, f"the instruction fill replayed ({out.replay})"
    assert out.res["fill"] == 0 and out.res["slc_lock"] == 0, out.res
    assert out.res["mem_write"] == 0
    bench.retire(1)

    atomic_line = GEO.slc_line(set_index, 61)
    bench.busy[2] = atomic_line
    atomic = Bench.make_pass(2, atomic_line, IO_NODE, opcode=M.REQ_ATOMIC_LOAD, has_lb=1, lb=4)
    out = await bench.run_pass(atomic)
    assert out.replay == M.RPL_NONE and out.res["complete_pass"] == 1, out.res
    out = await bench.run_pass(dict(atomic, kind=M.PASS_COMPLETE, data_in_lb=1, data_dirty=1))
    assert out.replay == M.RPL_NONE, f"the atomic's completing pass replayed ({out.replay})"
    assert out.res["fill"] == 0 and out.res["mem_write"] == 1 and out.wbq is not None, out.res
    assert out.wbq["line"] == atomic_line
    bench.retire(2)
    assert bench.model.slc.row(set_index) == before, "the set changed"

    # A deciding pass replays on the same victim
    copy_line = GEO.slc_line(set_index, 62)
    bench.busy[3] = copy_line
    copy_back = Bench.make_pass(3, copy_line, 3, opcode=M.REQ_WRITE_BACK_FULL, has_lb=1, lb=5)
    out = await bench.run_pass(copy_back)
    assert out.replay == M.RPL_VICTIM_BUSY, f"replay {out.replay}"

    # With the tracker gone the completing pass of a new fill takes way 0
    bench.retire(40)
    bench.busy[4] = GEO.slc_line(set_index, 63)
    out = await bench.instr_fill(4, bench.busy[4], 2)
    assert out.replay == M.RPL_NONE and out.res["fill"] == 1 and out.res["slc_way"] == 0, out.res


@cocotb.test()
async def completing_and_discarding_passes_lock_their_ways(dut):
    """The SLC way that each of these passes locks, checked pass by pass and by a scrub step,
    which skips locked ways: a back-invalidation writing dirty data into an SLC copy, a ReadUnique
    that discards a clean hit, a CleanUnique granted UC, a declined stash that keeps a line that
    missed, and an atomic whose result misses."""
    bench = Bench(dut, instr_alloc_en=1)
    bench.apply_cfg()
    await bench.start()

    # Back-invalidation with dirty data on a hit
    set_index = 410
    copy = GEO.slc_line(set_index, 30)
    bench.busy[0] = copy
    await bench.instr_fill(0, copy, 1)
    bench.retire(0)
    way = bench.model.slc.lookup(copy)[1]
    bench.busy[60] = copy
    out = await bench.run_pass(Bench.make_pass(60, copy, 0, opcode=0, cls=M.CLS_BACK_INV,
                                               kind=M.PASS_COMPLETE, has_lb=1, lb=3,
                                               data_in_lb=1, data_dirty=1))
    assert_slc_lock(out, way)
    assert not (await scrub_pass(bench, set_index)) >> way & 1, "scrub took the locked way"
    bench.retire(60)

    # ReadUnique with no other holder discards a clean hit and keeps the invalid way
    set_index = 411
    clean = GEO.slc_line(set_index, 31)
    bench.busy[0] = clean
    await bench.instr_fill(0, clean, 1)
    bench.retire(0)
    way = bench.model.slc.lookup(clean)[1]
    bench.busy[1] = clean
    out = await bench.run_pass(Bench.make_pass(1, clean, 2, opcode=M.REQ_READ_UNIQUE))
    assert_slc_lock(out, way)
    assert out.slc_change == ("discard", way)
    # A copy-back miss in the set must not take the invalid way while it is locked
    miss = GEO.slc_line(set_index, 32)
    bench.busy[2] = miss
    out = await bench.run_pass(Bench.make_pass(2, miss, 3, opcode=M.REQ_WRITE_BACK_FULL,
                                               has_lb=1, lb=2))
    assert out.replay == M.RPL_NONE and out.res["fill"] == 1 and out.res["slc_way"] != way, \
        out.res
    bench.retire(1)
    bench.retire(2)

    # CleanUnique from the only holder of a line that WriteCleanFull left dirty in the SLC
    set_index = 412
    line = GEO.slc_line(set_index, 33)
    bench.busy[0] = line
    out = await bench.run_pass(Bench.make_pass(0, line, 4, opcode=M.REQ_READ_SHARED))
    assert out.res["grant"] == M.ST_UC
    bench.retire(0)
    out = await bench.run_pass(Bench.make_pass(0, line, 4, opcode=M.REQ_WRITE_CLEAN_FULL,
                                               has_lb=1, lb=1))
    assert out.res["fill"] == 1, out.res
    way = out.res["slc_way"]
    bench.retire(0)
    bench.busy[1] = line
    out = await bench.run_pass(Bench.make_pass(1, line, 4, opcode=M.REQ_CLEAN_UNIQUE))
    assert out.res["grant"] == M.ST_UC and out.res["complete_pass"] == 1, out.res
    assert_slc_lock(out, way)
    assert not (await scrub_pass(bench, set_index)) >> way & 1, "scrub took the locked way"
    bench.retire(1)

    # Declined stash of a line that missed: the completing pass allocates and locks the way
    set_index = 413
    line = GEO.slc_line(set_index, 35)
    bench.busy[4] = line
    stash = Bench.make_pass(4, line, IO_NODE, opcode=M.REQ_WRITE_UNIQUE_FULL_STASH, has_lb=1,
                            lb=6, stash_target=3)
    out = await bench.run_pass(stash)
    assert out.replay == M.RPL_NONE and out.res["slc_lock"] == 0, out.res
    out = await bench.run_pass(dict(stash, kind=M.PASS_COMPLETE, data_in_lb=1, data_dirty=1,
                                    stash_accepted=0))
    assert out.res["fill"] == 1, out.res
    assert_slc_lock(out, out.slc_change[1])
    assert not (await scrub_pass(bench, set_index)) >> out.slc_change[1] & 1
    bench.retire(4)

    # Atomic whose result misses
    set_index = 414
    line = GEO.slc_line(set_index, 36)
    bench.busy[5] = line
    atomic = Bench.make_pass(5, line, IO_NODE, opcode=M.REQ_ATOMIC_LOAD, has_lb=1, lb=7)
    out = await bench.run_pass(atomic)
    assert out.replay == M.RPL_NONE and out.res["slc_lock"] == 0, out.res
    out = await bench.run_pass(dict(atomic, kind=M.PASS_COMPLETE, data_in_lb=1, data_dirty=1))
    assert out.res["fill"] == 1, out.res
    assert_slc_lock(out, out.slc_change[1])
    assert not (await scrub_pass(bench, set_index)) >> out.slc_change[1] & 1
    bench.retire(5)


async def found_entry_holds_off_a_victim(bench, set_index, src, opcode):
    """A full SF set where only ways 0 and 5 have their NRU bits set, and trackers lock every way
    but 0 and 5. A copy-back of line 0 that leaves the entry unwritten must lock way 0, so a new
    entry of the set takes way 5 and back-invalidates its line."""
    lines = await fill_sf_set(bench, set_index, 16)
    for trk, way in ((1, 0), (2, 5)):
        bench.busy[trk] = lines[way]
        await bench.run_pass(Bench.make_pass(trk, lines[way], 1, opcode=M.REQ_READ_CLEAN))
        bench.retire(trk)
    row = bench.model.sf.row(set_index)
    assert [way for way in range(16) if row[way]["nru"]] == [0, 5]

    bench.busy[3] = lines[0]
    out = await bench.run_pass(Bench.make_pass(3, lines[0], src, opcode=opcode, has_lb=1, lb=1))
    assert out.replay == M.RPL_NONE and out.sf_update is None, out.res
    assert out.res["sf_lock"] == 1 and out.res["sf_way"] == 0, out.res

    for way in range(16):
        if way not in (0, 5):
            bench.locks[30 + way] = dict(NO_LOCK, sf_valid=1, sf_set=set_index, sf_way=way)
    fresh = GEO.sf_line(set_index, 900)
    bench.busy[4] = fresh
    out = await bench.run_pass(Bench.make_pass(4, fresh, 6, opcode=M.REQ_READ_SHARED))
    assert out.replay == M.RPL_NONE and out.res["sf_way"] == 5, out.res
    assert out.bi is not None and out.bi["line"] == lines[5]
    for trk in [3, 4] + [30 + way for way in range(16)]:
        bench.retire(trk)


@cocotb.test()
async def write_clean_full_locks_the_entry_it_leaves(dut):
    """WriteCleanFull from the holder, with the entry's NRU bit already set."""
    bench = Bench(dut)
    await bench.start()
    await found_entry_holds_off_a_victim(bench, 501, 1, M.REQ_WRITE_CLEAN_FULL)


@cocotb.test()
async def copy_back_from_an_absent_cluster_locks_the_entry(dut):
    """WriteBackFull from a cluster that is not in the entry, whose NRU bit is already set."""
    bench = Bench(dut)
    await bench.start()
    await found_entry_holds_off_a_victim(bench, 502, 9, M.REQ_WRITE_BACK_FULL)
