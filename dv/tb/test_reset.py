"""Reset alone in mid-traffic, and an APB access and a request in the first cycle each is allowed."""

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from hnf_common import expect, finish, read, start


@cocotb.test()
async def reset_in_mid_traffic(dut):
    env = await start(dut, dmt=True, dct=True)
    env.set_backpressure(withhold=0.2, gap=0.1)
    rng = env.rng
    for node in env.memory:
        node.latency = (10, 60)
    for _ in range(120):
        agent = env.requesters[rng.randrange(32)]
        if len(agent.outstanding) < 4:
            agent.read("ReadShared", rng.getrandbits(30) << 6)
        await env.wait_cycles(1)

    # Reset while requests, snoops and memory reads are in flight
    dut.rst_ni.value = 0
    await ReadOnly()
    for name in ("req", "rsp_in", "dat_in", "mem_rsp_in", "mem_dat_in"):
        value = getattr(dut, f"{name}_lnkup_o").value
        expect(value.is_resolvable and int(value) == 0, f"{name}_lnkup_o not low as reset is asserted")
    await RisingEdge(dut.clk_i)
    await env.reset(cycles=5)
    cycles = await env.wait_link_up()
    env.log.info(f"links up {cycles} cycles after reset")
    env.store.lines.clear()
    env.model.memory.clear()
    env.set_backpressure()
    for index in range(40):
        await read(env, index % 32, "ReadShared", (0x55_0000 + index) << 6)
    await finish(env)


@cocotb.test()
async def apb_in_first_cycle_after_reset(dut):
    env = await start(dut, dmt=True, dct=True)
    regs = env.regs
    dut.rst_ni.value = 0
    env.in_reset = True
    await env.wait_cycles(4)
    # Release between edges; reset ends at the second rising edge after it (Reset), and the
    # setup cycle is the cycle that starts there
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await RisingEdge(dut.clk_i)
    await RisingEdge(dut.clk_i)
    dut.psel_i.value = 1
    dut.penable_i.value = 0
    dut.pwrite_i.value = 0
    dut.paddr_i.value = regs.SHN_ID
    await RisingEdge(dut.clk_i)
    dut.penable_i.value = 1
    await RisingEdge(dut.clk_i)
    ready = dut.pready_o.value
    data = dut.prdata_o.value
    dut.psel_i.value = 0
    dut.penable_i.value = 0
    expect(ready.is_resolvable and int(ready) == 1, "no pready in the first access cycle after reset")
    expect(data.is_resolvable and int(data) == regs.SHN_ID_VALUE, f"ID read {data}")
    await env.reset(cycles=2)
    await env.wait_link_up()
    await env.configure(dmt=True, dct=True)
    await read(env, 1, "ReadShared", 0x9000)
    await finish(env)


@cocotb.test()
async def request_in_first_allowed_cycle(dut):
    """The first REQ goes out in the cycle after the first REQ credit arrives, and is served."""
    env = await start(dut, dmt=True, dct=True)
    await env.reset(cycles=3)
    txn = env.requesters[2].read("ReadShared", 0xA000)
    while txn.sent_cycle is None:
        await RisingEdge(dut.clk_i)
        expect(env.cycle < 50_000, "the request never went out")
    credit_cycle = env.req_link.first_credit_cycle
    expect(txn.sent_cycle == credit_cycle + 1, f"request taken at edge {txn.sent_cycle}, first credit at {credit_cycle}")
    await env.wait_done([txn])
    expect(txn.data_origin == "memory 0", f"after reset every address maps to memory node 0 ({txn.data_origin})")
    await finish(env)
