"""Directed cases for the design-review findings that apply to reads."""

import cocotb

from hnf_common import expect, finish, read, start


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
