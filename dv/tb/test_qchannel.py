"""Q-channel handshake: accept when idle, deny when busy, wake-up by flit-pending."""

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from hnf_common import expect, finish, read, start
from hnf_flits import P

RETAIN = P["PWR_RETAIN"]
ON = P["PWR_ON"]


def ram_states(dut):
    value = int(dut.sram_pwr_o.value)
    return [(value >> (2 * group)) & 3 for group in range(P["N_RAM_GRP"])]


@cocotb.test()
async def accept_when_idle_and_wake_by_flit_pending(dut):
    env = await start(dut, dmt=True, dct=True)
    await read(env, 1, "ReadShared", 0x0000_0042_0000)
    await env.drain()
    answer = await env.qch.request_stop()
    expect(answer == "accept", f"an idle node answered {answer}")
    await env.wait_cycles(2)
    expect(all(state == RETAIN for state in ram_states(dut)), f"RAM states while stopped: {ram_states(dut)}")
    expect(int(dut.qactive_o.value) == 0, "qactive_o high on a stopped, idle node")

    # A sender holding a flit raises flit-pending, which drives qactive_o combinationally
    for link in env.inbound:
        link.blocked = True
    txn = env.requesters[2].read("ReadShared", 0x0000_0042_1000)
    for _ in range(4):
        await RisingEdge(dut.clk_i)
    await ReadOnly()
    expect(int(dut.req_flitpend_i.value) == 1 and int(dut.qactive_o.value) == 1,
           "qactive_o does not follow the held request's flit-pending")
    await RisingEdge(dut.clk_i)
    await env.qch.exit()
    for link in env.inbound:
        link.blocked = False
    await env.wait_done([txn], limit=2_000)
    expect(all(state == ON for state in ram_states(dut)), f"RAM states after exit: {ram_states(dut)}")
    await finish(env)


@cocotb.test()
async def deny_while_a_read_is_open(dut):
    env = await start(dut, dmt=True, dct=True)
    for node in env.memory:
        node.latency = (600, 600)
    txn = env.requesters[3].read("ReadShared", 0x0000_0043_0000)
    while not any(node.reads for node in env.memory):
        await env.wait_cycles(1)
        expect(env.cycle < 20_000, "the read never reached memory")
    answer = await env.qch.request_stop()
    expect(answer == "deny", f"a node with an open read answered {answer}")
    expect(int(dut.qactive_o.value) == 1, "qactive_o low with a busy tracker")
    await env.qch.exit()
    await env.wait_done([txn], limit=2_000)
    await finish(env)
