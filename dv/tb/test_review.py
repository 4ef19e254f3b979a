"""Directed cases for the design-review findings."""

import cocotb

from hnf_common import ST_UC, expect, fill_slc_set, finish, own_line, put_in_slc, read, start, step


def twin_lines(env, base, count):
    """Lines that share both the SLC set and the SF set of the base line."""
    geo = env.model.geo
    lines = []
    for index in range(count):
        flip = 0
        for bit in range(5):
            if (index >> bit) & 1:
                position = 2 * bit
                flip |= (1 << position) | (1 << (position + 11)) | (1 << (position + 12)) | (1 << (position + 23))
        line = (base >> 6) ^ flip
        assert geo.slc_set(line) == geo.slc_set(base >> 6) and geo.sf_set(line) == geo.sf_set(base >> 6)
        lines.append(line << 6)
    return lines


@cocotb.test()
async def same_set_passes_back_to_back(dut):
    """Requests to different lines of one SLC set and one SF set, sent in consecutive cycles."""
    env = await start(dut, dmt=True, dct=True)
    lines = twin_lines(env, 0x0000_0246_8AC0, 8)
    # Two of the lines become SLC hits through a dirty owner's forwarded data
    for index, addr in enumerate(lines[:2]):
        await read(env, 2 * index, "ReadShared", addr)
        env.requesters[2 * index].store(addr >> 6, (0xA0 + index) << 128)
        await read(env, 2 * index + 1, "ReadShared", addr)
    await env.drain()
    for round_index in range(3):
        batch = []
        for index, addr in enumerate(lines):
            cluster = 8 + (round_index * 8 + index) % 24
            if env.requesters[cluster].state(addr >> 6) == 0:
                batch.append(env.requesters[cluster].read("ReadShared" if index % 2 else "ReadClean", addr))
        await env.wait_done(batch, limit=5_000)
    expect(env.model.events["SLC_READ_HIT"] >= 6, f"only {env.model.events['SLC_READ_HIT']} hits")
    await finish(env)


@cocotb.test()
async def reads_never_take_reserved_trackers(dut):
    """Credit types: with the general trackers full, reads are retried and never use trackers 60 to 63."""
    env = await start(dut, dmt=True, dct=True)
    for node in env.memory:
        node.latency = (1500, 1500)
    reads = [env.requesters[index % 32].read("ReadShared", (0x60_0000 + index) << 6) for index in range(64)]
    await env.wait_done(reads, limit=40_000)
    expect(env.scoreboard.retries >= 4, f"{env.scoreboard.retries} retries for 64 reads and 60 general trackers")
    trackers = {txn.plan.trk for txn in reads}
    expect(max(trackers) < 60, f"reads used trackers {sorted(t for t in trackers if t >= 60)}")
    await finish(env)


@cocotb.test()
async def read_waits_for_dirty_victim_write_back(dut):
    """A WriteBackFull evicts the dirty SLC line V while a ReadShared or WriteUniqueFull of V arrives
    around it, with slow memory writes: the second request must wait for V's write-back to finish."""
    env = await start(dut)
    geo = env.model.geo
    for round_index, second in enumerate(("ReadShared", "ReadShared", "WriteUniqueFull", "ReadShared")):
        offset = (-1, 0, 1, 3)[round_index]
        slc_set = 0x1D0 + 0x40 * round_index
        lines = [geo.slc_line(slc_set, 0x300 + index) << 6 for index in range(17)]
        await fill_slc_set(env, lines[0], dirty=True, tag_base=0x300)
        env.scoreboard.apply_pending()
        before = env.model.slc.snapshot(slc_set)
        victim_way = env.model.slc.choose_victim(slc_set, list(range(16)))
        victim = env.model.slc.line_of(slc_set, victim_way) << 6
        env.model.slc.sets[slc_set] = before
        await own_line(env, 3, lines[16], dirty=True)
        for node in env.memory:
            node.write_latency = 400
        txns = []
        write_back = None
        for cycle in range(-2, 5):
            if cycle == 0:
                write_back = env.requesters[3].request("WriteBackFull", lines[16])
                txns.append(write_back)
            if cycle == offset:
                if second == "ReadShared":
                    txns.append(env.requesters[4].read("ReadShared", victim))
                else:
                    txns.append(env.requesters[33].request(second, victim, data=env.rng.getrandbits(512)))
            await env.wait_cycles(1)
        await env.wait_done(txns, limit=10_000)
        await env.drain()
        for node in env.memory:
            node.write_latency = None
        expect(write_back.plan.fill is not None and write_back.plan.fill[3] is not None,
               f"round {round_index}: the model's WriteBackFull evicted nothing")
    await finish(env)


@cocotb.test()
async def clean_unique_leaves_requester_alone_and_unique(dut):
    """Three sharers, one CleanUnique and writes: a later reader must snoop the writer and see its data,
    also when the SLC holds a clean copy."""
    env = await start(dut)
    for round_index, in_slc in enumerate((False, True)):
        addr = (0x77_0000 + round_index) << 6
        line = addr >> 6
        if in_slc:
            await put_in_slc(env, addr, dirty=False)
        for cluster in (1, 2, 3):
            await step(env, cluster, "ReadShared" if in_slc else "ReadClean", addr)
        txn = await step(env, 1, "CleanUnique", addr)
        expect(txn.comp is not None and txn.comp["resp"] & 3 == ST_UC, f"{txn} was not granted UC")
        entry = env.model.sf.entry(line)
        expect(entry is not None and entry.presence == 1 << 1 and entry.unique == 1,
               f"the model's SF entry after CleanUnique is {entry}")
        data = env.rng.getrandbits(512)
        env.requesters[1].store(line, data)
        reader = await step(env, 4, "ReadShared", addr)
        expect(reader.data == data, f"the reader got {reader.data:#x}, the writer wrote {data:#x}")
    await finish(env)
