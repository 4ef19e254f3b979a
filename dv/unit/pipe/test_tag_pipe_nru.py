"""NRU bits of the snoop filter where an invalidation leaves every valid bit of a set on."""

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

import pipe_model as M
from test_tag_pipe import IO_NODE, PASS, RES, Bench, fill_sf_set


async def back_to_back(bench, passes):
    """Offer passes one a cycle, predict each when it is taken and check the results in order."""
    dut = bench.dut
    results = []

    async def monitor():
        side = None
        while True:
            await ReadOnly()
            if int(dut.res_valid_o.value):
                results.append(dict(side, res=RES.unpack(dut.res_o.value)))
            side = bench.sample_side()
            await FallingEdge(dut.clk_i)

    watcher = cocotb.start_soon(monitor())
    bench.drive_env()
    accepted = []
    queue = list(passes)
    while queue:
        await FallingEdge(dut.clk_i)
        dut.pass_valid_i.value = 1
        dut.pass_i.value = PASS.pack(queue[0])
        await ReadOnly()
        if int(dut.pass_ready_o.value):
            p = queue.pop(0)
            accepted.append((bench.cycle, p, bench.predict(p, bench.model_env(p))))
    await FallingEdge(dut.clk_i)
    dut.pass_valid_i.value = 0
    await ClockCycles(dut.clk_i, 6)
    watcher.cancel()
    assert len(results) == len(accepted)
    for (_, p, out), side in zip(accepted, results):
        bench.verify(p, out, side)
    return [cycle for cycle, _, _ in accepted]


@cocotb.test()
async def nru_clear_by_a_copy_back_behind_an_invalidation(dut):
    """An invalidation removes the only clear NRU bit of an SF set, and a WriteBackFull from a
    cluster that is not present then finds another line of the set. It sets a bit that is set
    already, so every other bit is cleared. We try it with the two passes apart and back to back,
    and a later copy-back from an absent cluster must then set its clear bit again."""
    bench = Bench(dut)
    await bench.start()
    missed = []
    for set_index, spacing in ((700, "apart"), (701, "back to back")):
        lines = await fill_sf_set(bench, set_index, 16)
        invalidate = Bench.make_pass(0, lines[0], IO_NODE, opcode=M.REQ_MAKE_INVALID, has_lb=1)
        copy_back = Bench.make_pass(1, lines[5], 4, opcode=M.REQ_WRITE_BACK_FULL, has_lb=1, lb=1)
        bench.busy[0], bench.busy[1] = lines[0], lines[5]
        if spacing == "apart":
            await bench.run_pass(invalidate)
            await bench.run_pass(copy_back)
        else:
            cycles = await back_to_back(bench, [invalidate, copy_back])
            assert cycles[1] - cycles[0] == 4, f"same-set passes taken at {cycles}"
        bench.retire(0)
        bench.retire(1)
        row = bench.model.sf.row(set_index)
        assert [way for way in range(16) if row[way]["nru"]] == [5]

        # Line 3's bit is clear now, so its copy-back must set it
        before = len(bench.nru_misses)
        bench.busy[2] = lines[3]
        await bench.run_pass(Bench.make_pass(2, lines[3], 4, opcode=M.REQ_WRITE_BACK_FULL,
                                             has_lb=1, lb=2))
        bench.retire(2)
        if len(bench.nru_misses) > before:
            missed.append(spacing)
    assert not missed, f"the other NRU bits were not cleared with the passes {missed}"
