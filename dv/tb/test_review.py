"""Directed cases for the design-review findings."""

import cocotb

from hnf_common import (ST_UC, expect, fill_slc_set, finish, flip_data_bits, own_line, put_in_slc, read,
                        set_way_mask, start, step)
from hnf_model import ERR_DERR, ERR_OK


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


async def lines_in_ways(env, slc_set, count, tag_base, dirty=True):
    """Lines placed in ways 0 to count - 1 of an empty SLC set, in that order (lowest invalid way first)."""
    geo = env.model.geo
    lines = []
    for index in range(count):
        addr = geo.slc_line(slc_set, tag_base + index) << 6
        await put_in_slc(env, addr, dirty=dirty, keeper=20 + index % 10)
        where = env.model.slc.lookup(addr >> 6)
        expect(where == (slc_set, index), f"{addr:#x} went to {where}, not way {index} of set {slc_set:#x}")
        lines.append(addr)
    return lines


@cocotb.test()
async def hits_to_two_idle_rams_back_to_back(dut):
    """Finding 13: read hits to two ways of one set, sent in consecutive cycles or a cycle or two apart,
    with and without held DAT-out credits. Two ways of one set are always in two RAMs, however the ways
    of a group are spread over its RAMs. Each CompData must come whole, with the line's data."""
    env = await start(dut, dmt=True, dct=True)
    slc_set = 0x2C5
    lines = await lines_in_ways(env, slc_set, 16, 0x4100)
    pairs = [(0, 4), (1, 2), (5, 13), (8, 9), (3, 15), (12, 6), (7, 10), (11, 14)]
    hits_before = env.model.events["SLC_READ_HIT"]
    rounds = 0
    for withhold in (0.0, 0.4):
        env.dat_out.withhold = withhold
        for gap in (0, 1, 2):
            for first, second in pairs:
                expected = [env.model.slc.data[(slc_set, way)] for way in (first, second)]
                txns = [env.requesters[32].read("ReadOnce", lines[first])]
                if gap:
                    await env.wait_cycles(gap)
                txns.append(env.requesters[33].read("ReadOnce", lines[second]))
                await env.wait_done(txns, limit=2_000)
                for txn, data in zip(txns, expected):
                    expect(sorted(txn.beats) == [0, 1], f"{txn}: beats {sorted(txn.beats)}")
                    expect(txn.data == data, f"{txn}: data {txn.data:#x}, the line holds {data:#x}")
                    expect(all(beat["poison"] == 0 and beat["resp_err"] == ERR_OK for beat in txn.beats.values()),
                           f"{txn}: poison or an error on a clean hit")
                rounds += 1
        env.dat_out.withhold = 0.0
        await env.drain()
    hits = env.model.events["SLC_READ_HIT"] - hits_before
    expect(hits == 2 * rounds, f"{hits} SLC read hits for {2 * rounds} reads")
    await finish(env)


async def double_bit_error_then_fill(env, slc_set, way, victim_tag, new_tag, outgoing, gap):
    """Line A, dirty in one way, gets a double-bit error in beat 1 word 2, and the outgoing request reads
    it out of the way. B's partition may use that way only. For a WriteBackFull of B the victim read and
    the fill are one swap; otherwise a WriteBackFull of B follows gap cycles after the outgoing request
    is done, when A's way is no longer locked. Returns the outgoing request, A, B and B's data."""
    geo = env.model.geo
    victim = geo.slc_line(slc_set, victim_tag) << 6
    new = geo.slc_line(slc_set, new_tag) << 6
    await put_in_slc(env, victim, dirty=True, keeper=21, part_id=1)
    expect(env.model.slc.lookup(victim >> 6) == (slc_set, way), f"{victim:#x} is not in way {way}")
    if outgoing == "ReadUnique":
        # A sharer makes the ReadUnique snoop, so the dirty line may also leave for memory
        await step(env, 25, "ReadShared", victim)
    await own_line(env, 22, new, dirty=True)
    new_data = env.requesters[22].lines[new >> 6][1]
    flip_data_bits(env, slc_set, way, 1, 2, 2)
    if outgoing == "WriteBackFull":
        first = env.requesters[22].request("WriteBackFull", new, part_id=1)
        await env.wait_done([first], limit=5_000)
    else:
        agent = env.requesters[23]
        first = agent.read(outgoing, victim) if outgoing.startswith("Read") else agent.request(outgoing, victim)
        await env.wait_done([first], limit=5_000)
        await env.wait_cycles(gap)
        fill = env.requesters[22].request("WriteBackFull", new, part_id=1)
        await env.wait_done([fill], limit=5_000)
    await env.drain()
    return first, victim, new, new_data


POISONED_WORD = 1 * 4 + 2


@cocotb.test()
async def double_bit_error_in_a_way_filled_next(dut):
    """Finding 14: a double-bit error found by a victim read (a WriteBackFull swapping out dirty A) or by a
    read that drops A (ReadUnique of a line with a sharer, CleanInvalid), with B filled into A's way
    next. The outgoing copy of A carries the poison, the record holds A's word, and B reads back clean."""
    env = await start(dut, dmt=True, dct=True)
    await set_way_mask(env, 1, 1 << 5)
    regs = env.regs
    filled = {}
    problems = []

    def check(condition, text):
        if not condition:
            problems.append(text)
            env.log.error(text)

    cases = [("WriteBackFull", 0)] + [(op, gap) for op in ("ReadUnique", "CleanInvalid") for gap in (0, 2, 5, 10, 20)]
    for index, (outgoing, gap) in enumerate(cases):
        slc_set = 0x3A0 + index
        await env.apb.write(regs.SHN_ERR_STATUS(regs.SHN_ERR_ECC_UE), regs.SHN_ERR_STATUS_VALID)
        first, victim, new, new_data = await double_bit_error_then_fill(env, slc_set, 5, 0x6100, 0x6200, outgoing, gap)
        label = f"{outgoing} gap {gap}"
        if outgoing == "ReadUnique":
            env.log.info(f"{label}: the requester's data came from {first.plan.source_final}")

        # The outgoing copy of A
        if outgoing == "ReadUnique" and first.plan.source_final == "slc":
            check(first.beats[1]["poison"] == 1 << 2 and first.beats[1]["resp_err"] == ERR_DERR,
                  f"{label}: beat 1 poison {first.beats[1]['poison']:#x} resp_err {first.beats[1]['resp_err']}")
            check(first.beats[0]["resp_err"] == ERR_OK, f"{label}: beat 0 resp_err {first.beats[0]['resp_err']}")
        else:
            poison = env.store.read(victim >> 6)[1]
            check(poison == 1 << POISONED_WORD, f"{label}: memory holds A with poison {poison:#x}, expected "
                  f"word {POISONED_WORD} poisoned")
            reader = await step(env, 24, "ReadClean", victim)
            check(reader.beats[1]["poison"] == 1 << 2 and reader.beats[1]["resp_err"] == ERR_OK,
                  f"{label}: A read back from memory with beat 1 poison {reader.beats[1]['poison']:#x} resp_err "
                  f"{reader.beats[1]['resp_err']}")
        status = await env.apb.read(regs.SHN_ERR_STATUS(regs.SHN_ERR_ECC_UE))
        address = await env.apb.read(regs.SHN_ERR_ADDR_LO(regs.SHN_ERR_ECC_UE))
        check(status & regs.SHN_ERR_STATUS_VALID and address == (victim & 0xFFFF_FFC0) + 8 * POISONED_WORD,
               f"{label}: uncorrected-error record status {status:#x} address {address:#x}, expected A's word at "
               f"{(victim & 0xFFFF_FFC0) + 8 * POISONED_WORD:#x} (B is {new:#x})")

        # B, clean wherever it went
        where = env.model.slc.lookup(new >> 6)
        filled[label] = where == (slc_set, 5)
        txn = await step(env, 32, "ReadOnce", new)
        check(txn.data == new_data, f"{label}: B read back as {txn.data:#x}, written {new_data:#x}")
        check(all(beat["poison"] == 0 and beat["resp_err"] == ERR_OK for beat in txn.beats.values()),
               f"{label}: B read back with poison {[b['poison'] for b in txn.beats.values()]} resp_err "
               f"{[b['resp_err'] for b in txn.beats.values()]}")
    env.log.info("B filled into A's way: " + ", ".join(f"{label} {hit}" for label, hit in filled.items()))
    for outgoing, _ in cases:
        expect(any(hit for label, hit in filled.items() if label.startswith(outgoing)),
               f"B never took A's way after {outgoing}, so the fill after the error was not exercised")
    expect(not problems, "; ".join(problems))
    await finish(env)
