"""Event counters against the model, and the overflow and error interrupts."""

import cocotb

from hnf_common import expect, finish, read, sf_set_lines, start

COUNTED = ["SLC_READ_HIT", "SLC_READ_MISS", "SF_ALLOC", "SLC_FILL", "SNP_SENT", "MEM_READ", "DMT", "DCT"]


@cocotb.test()
async def counters_follow_the_model(dut):
    env = await start(dut, dmt=True, dct=True)
    regs = env.regs
    for counter, name in enumerate(COUNTED):
        await env.apb.write(regs.SHN_EVT_SEL(counter), regs[f"SHN_EVT_{name}"])
        await env.apb.write(regs.SHN_EVT_CNT(counter), 0)
    env.model.events.clear()

    lines = sf_set_lines(env, 0x321, 12)
    for index, addr in enumerate(lines):
        await read(env, index % 32, "ReadShared", addr)
    await read(env, 30, "ReadClean", lines[11])
    env.requesters[10].store(lines[10] >> 6, 1 << 500)
    await read(env, 31, "ReadShared", lines[10])
    await read(env, 29, "ReadShared", lines[10])
    await env.drain()
    env.scoreboard.apply_pending()

    for counter, name in enumerate(COUNTED):
        value = await env.apb.read(regs.SHN_EVT_CNT(counter))
        want = env.model.events[name]
        expect(value == want, f"counter {counter} ({name}) reads {value}, the model counted {want}")
        expect(want > 0, f"the traffic produced no {name} event, so the counter was not exercised")
    await finish(env)


@cocotb.test()
async def overflow_interrupt(dut):
    env = await start(dut, dmt=True, dct=True)
    regs = env.regs
    await env.apb.write(regs.SHN_EVT_SEL(5), regs.SHN_EVT_SLC_READ_MISS)
    await env.apb.write(regs.SHN_EVT_CNT(5), 0xFFFF_FFFF)
    enable = await env.apb.read(regs.SHN_IRQ_ENABLE)
    await env.apb.write(regs.SHN_IRQ_ENABLE, enable | regs.SHN_IRQ_EVT_OVF(5))
    expect(int(dut.irq_evt_o.value) == 0, "overflow interrupt before any event")
    await read(env, 3, "ReadShared", 0x7_0000)
    await env.wait_cycles(4)
    expect(int(dut.irq_evt_o.value) == 1, "overflow interrupt after the counter wrapped")
    status = await env.apb.read(regs.SHN_IRQ_STATUS)
    expect(status & regs.SHN_IRQ_EVT_OVF(5), f"IRQ_STATUS {status:#x} lacks counter 5's overflow bit")
    expect(await env.apb.read(regs.SHN_EVT_CNT(5)) == 0, "the counter wrapped to zero")
    await env.apb.write(regs.SHN_IRQ_STATUS, regs.SHN_IRQ_EVT_OVF(5))
    await env.wait_cycles(2)
    expect(int(dut.irq_evt_o.value) == 0, "overflow interrupt cleared")
    await finish(env)
