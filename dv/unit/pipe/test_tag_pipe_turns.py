"""Turns for the kept write-back queue entry when a burst of releases frees several entries."""

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

import pipe_model as M
from test_tag_pipe import GEO, PASS, RES, WBQA, Bench


def back_inv_pass(trk, line):
    return Bench.make_pass(trk, line, 0, opcode=0, cls=M.CLS_BACK_INV, kind=M.PASS_COMPLETE,
                           has_lb=1, lb=trk % 8, data_in_lb=1, data_dirty=1)


async def burst(bench, passes, free):
    """Issue passes in consecutive cycles with `free` queue entries, taking one away in the cycle
    after each allocation. Returns the results, the allocated lines and the turn wake-ups."""
    dut = bench.dut
    pipe = dut.u_pipe
    bench.wbq_full = int(free == 0)
    bench.wbq_nearly_full = int(free <= 1)
    bench.drive_env()
    results, allocs, wakes = [], [], []

    def sample():
        if int(dut.res_valid_o.value):
            results.append(RES.unpack(dut.res_o.value))
        if int(pipe.turn_wake_valid_o.value):
            wakes.append(int(pipe.turn_wake_trk_o.value))
        if int(dut.wbq_alloc_valid_o.value):
            allocs.append(WBQA.unpack(dut.wbq_alloc_o.value)["line"])
            return True
        return False

    pending = list(passes)
    allocated = False
    for _ in range(len(passes) + 10):
        await FallingEdge(dut.clk_i)
        if allocated:
            free -= 1
            dut.wbq_full_i.value = int(free == 0)
            dut.wbq_nearly_full_i.value = int(free <= 1)
        dut.pass_valid_i.value = int(bool(pending))
        if pending:
            dut.pass_i.value = PASS.pack(pending[0])
        await ReadOnly()
        if pending:
            assert int(dut.pass_ready_o.value), f"pass {pending[0]} not taken at once"
            pending.pop(0)
        allocated = sample()
    await FallingEdge(dut.clk_i)
    dut.pass_valid_i.value = 0
    return results, allocs, wakes


async def next_waiter_behind_holder(dut, holder, follower, third):
    """The queue is full while the back-invalidations of holder, follower and third replay, in that
    order, so the turn goes to holder. Three entries then free at once, and the three completing
    passes reach P3 in consecutive cycles. Holder and follower take an entry each, follower out of
    turn, because two were free. The turn must then go to third at once, which takes the last entry
    one cycle later. A turn that named the served follower for a cycle would make third replay."""
    bench = Bench(dut)
    bench.apply_cfg()
    await bench.start()

    trackers = (holder, follower, third)
    lines = {trk: GEO.sf_line(40 + 9 * index, 300 + index) for index, trk in enumerate(trackers)}
    for trk, line in lines.items():
        bench.busy[trk] = line
    passes = {trk: back_inv_pass(trk, line) for trk, line in lines.items()}

    # All three wait on a full queue, the holder first
    bench.wbq_full = 1
    for trk in trackers:
        res = await bench.issue(passes[trk])
        assert res["replay"] == M.RPL_WBQ_FULL, f"tracker {trk} did not replay on a full queue: {res}"

    # Burst release of three entries
    results, allocs, wakes = await burst(bench, [passes[trk] for trk in trackers], free=3)
    assert [res["replay"] for res in results] == [M.RPL_NONE] * 3, \
        f"results {[(res['trk'], res['replay']) for res in results]}, expected three entries taken"
    assert allocs == [lines[trk] for trk in trackers], f"allocations {allocs}"
    assert wakes == [third], f"turn wake-ups {wakes}, expected only tracker {third}"


@cocotb.test()
async def turn_wraps_from_last_tracker(dut):
    await next_waiter_behind_holder(dut, 63, 0, 5)


@cocotb.test()
async def turn_moves_past_waiter_served_early(dut):
    await next_waiter_behind_holder(dut, 20, 21, 40)
