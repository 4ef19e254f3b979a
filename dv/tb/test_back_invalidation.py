"""Snoop-filter set full: back-invalidation, the set-lock livelock case and back-invalidation priority."""

import cocotb

from hnf_common import ST_I, expect, finish, read, sf_set_lines, start

SF_SET = 0x5A5


@cocotb.test()
async def full_set_back_invalidates_nru_victim(dut):
    env = await start(dut, dmt=True, dct=True)
    regs = env.regs
    await env.apb.write(regs.SHN_EVT_SEL(0), regs.SHN_EVT_SF_BACK_INV)
    lines = sf_set_lines(env, SF_SET, 18)
    for index, addr in enumerate(lines[:16]):
        await read(env, index, "ReadShared", addr)
    # The oldest holder writes its copy, so the back-invalidation returns dirty data to memory
    env.requesters[0].store(lines[0] >> 6, 0xD1E7 << 64)
    before = env.model.events["SF_BACK_INV"]
    await read(env, 20, "ReadShared", lines[16])
    expect(env.model.events["SF_BACK_INV"] == before + 1, "one back-invalidation")
    expect(env.requesters[0].state(lines[0] >> 6) == ST_I, "the victim's holder lost the line")
    await read(env, 21, "ReadClean", lines[0])
    expect(env.store.read(lines[0] >> 6)[0] == 0xD1E7 << 64, "dirty victim data reached memory")
    await finish(env)
    count = await env.apb.read(regs.SHN_EVT_CNT(0))
    expect(count == env.model.events["SF_BACK_INV"], f"back-invalidation counter {count}, model "
           f"{env.model.events['SF_BACK_INV']}")


@cocotb.test()
async def two_misses_in_one_full_set(dut):
    """Two head trackers missing in one full SF set must both finish (no livelock on the set locks)."""
    env = await start(dut, dmt=True, dct=True)
    lines = sf_set_lines(env, SF_SET, 24)
    for index, addr in enumerate(lines[:16]):
        await read(env, index % 8, "ReadClean", addr)
    for rounds in range(3):
        first = env.requesters[10 + rounds].read("ReadShared", lines[16 + 2 * rounds])
        second = env.requesters[20 + rounds].read("ReadShared", lines[17 + 2 * rounds])
        await env.wait_done([first, second], limit=5_000)
    expect(env.model.events["SF_BACK_INV"] == 6, f"{env.model.events['SF_BACK_INV']} back-invalidations")
    await finish(env)


@cocotb.test()
async def back_invalidation_uses_a_reserved_tracker(dut):
    """With every general tracker busy, a back-invalidation still starts and no read takes a reserved one."""
    env = await start(dut, dmt=True, dct=True)
    lines = sf_set_lines(env, SF_SET, 17)
    for index, addr in enumerate(lines[:16]):
        await read(env, index, "ReadClean", addr)
    for node in env.memory:
        node.latency = (3000, 3000)
    reads = [env.requesters[index % 30].read("ReadClean", (0x40_0000 + index * 0x1000) << 6)
             for index in range(59)]
    while sum(node.reads for node in env.memory) < 59:
        await env.wait_cycles(1)
    start_cycle = env.cycle
    last = env.requesters[31].read("ReadShared", lines[16])
    while env.model.events["SF_BACK_INV"] == 0 or not any(
            b.snooped for items in env.scoreboard.back_invs.values() for b in items):
        await env.wait_cycles(1)
        expect(env.cycle - start_cycle < 200, "the back-invalidation did not start within 200 cycles")
    back_inv = [b for items in env.scoreboard.back_invs.values() for b in items][0]
    expect(back_inv.trk is not None and back_inv.trk >= 60,
           f"back-invalidation took tracker {back_inv.trk} while every general one was busy")
    retried = [env.requesters[32 + index].read("ReadClean", (0x80_0000 + index) << 6, qos=index)
               for index in range(4)]
    await env.wait_done(reads + [last] + retried, limit=20_000)
    expect(env.scoreboard.retries >= 4, f"{env.scoreboard.retries} retries with every tracker busy")
    await finish(env)
