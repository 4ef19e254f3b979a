"""Link-up across a reset of the node alone in mid-traffic: drop, flits refused, full credits, recount."""

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from hnf_accept import reset_node
from hnf_common import expect, finish, start
from hnf_flits import REQ, REQ_OP, RSP, RSP_OP

INBOUND = ("req", "rsp_in", "dat_in", "mem_rsp_in", "mem_dat_in")
OUTBOUND = ("rsp_out", "snp_out", "dat_out", "mem_req", "mem_dat_out")


async def mid_traffic(env, cycles=150):
    env.set_backpressure(withhold=0.3, gap=0.1)
    rng = env.rng
    for node in env.memory:
        node.latency = (10, 60)
    for index in range(cycles):
        agent = env.requesters[rng.randrange(32)]
        if len(agent.outstanding) < 4:
            if index % 5 == 4 and agent.lines:
                line = rng.choice(list(agent.lines))
                if agent.store(line, rng.getrandbits(512)):
                    agent.request("WriteBackFull", line << 6)
                    await env.wait_cycles(1)
                    continue
            agent.read("ReadShared", rng.getrandbits(30) << 6)
        await env.wait_cycles(1)


async def apb_first_cycle(env, seen):
    """An APB read whose setup cycle is the first cycle after reset."""
    dut = env.dut
    while True:
        await dut.rst_ni.value_change
        if int(dut.rst_ni.value) == 1:
            break
    # Reset ends at the third rising edge after rst_ni rises (Reset)
    for _ in range(3):
        await RisingEdge(dut.clk_i)
    dut.psel_i.value = 1
    dut.penable_i.value = 0
    dut.pwrite_i.value = 0
    dut.paddr_i.value = env.regs.SHN_ID
    await RisingEdge(dut.clk_i)
    dut.penable_i.value = 1
    await RisingEdge(dut.clk_i)
    seen["ready"] = dut.pready_o.value
    seen["data"] = dut.prdata_o.value
    dut.psel_i.value = 0
    dut.penable_i.value = 0


async def refused_flits(env, sent):
    """A request and a CompAck driven while link-up is still low after the reset."""
    dut = env.dut
    while True:
        await dut.rst_ni.value_change
        if int(dut.rst_ni.value) == 1:
            break
    # The first cycle after reset starts at the third rising edge after rst_ni rises (Reset)
    for _ in range(3):
        await RisingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    expect(int(dut.req_lnkup_o.value) == 0 and int(dut.rsp_in_lnkup_o.value) == 0,
           "link-up already high in the first cycle after reset")
    request = REQ.pack(tgt_id=env.node_id, src_id=5, txn_id=9, opcode=REQ_OP["ReadShared"], size=6,
                       addr=0x77_0000 << 6, allow_retry=1, exp_comp_ack=1)
    ack = RSP.pack(tgt_id=env.node_id, src_id=5, txn_id=3, opcode=RSP_OP["CompAck"])
    for name, word in (("req", request), ("rsp_in", ack)):
        getattr(dut, f"{name}_flitpend_i").value = 1
        getattr(dut, f"{name}_flitv_i").value = 1
        getattr(dut, f"{name}_flit_i").value = word
    await FallingEdge(dut.clk_i)
    for name in ("req", "rsp_in"):
        getattr(dut, f"{name}_flitpend_i").value = 0
        getattr(dut, f"{name}_flitv_i").value = 0
    sent["cycle"] = env.cycle
    # Sender-active rises at the edge that ends the first cycle after reset
    await ReadOnly()
    low = [name for name in OUTBOUND if getattr(dut.u_dut, f"{name}_txact_o").value != 1]
    sent["txact_low"] = low
    await RisingEdge(dut.clk_i)
    for late in range(1, 40):
        if all(getattr(dut.u_dut, f"{name}_txact_o").value == 1 for name in OUTBOUND):
            break
        await RisingEdge(dut.clk_i)
    sent["txact_late"] = late


@cocotb.test()
async def reset_alone_in_mid_traffic(dut):
    env = await start(dut)
    await mid_traffic(env)
    expect(any(agent.outstanding for agent in env.requesters.values()), "no request in flight at the reset")

    # Link-up and sender-active fall at the second rising edge after rst_ni falls, and no flit
    # leaves from then on (Reset)
    dut.rst_ni.value = 0
    await RisingEdge(dut.clk_i)
    await RisingEdge(dut.clk_i)
    await ReadOnly()
    for name in INBOUND:
        value = getattr(dut, f"{name}_lnkup_o").value
        expect(value.is_resolvable and int(value) == 0, f"{name}_lnkup_o not low at the reset edge")
    for name in OUTBOUND:
        value = getattr(dut, f"{name}_flitv_o").value
        expect(value.is_resolvable and int(value) == 0, f"{name}_flitv_o high during reset")
        value = getattr(dut.u_dut, f"{name}_txact_o").value
        expect(value.is_resolvable and int(value) == 0, f"{name}_txact_o not low at the reset edge")
    await RisingEdge(dut.clk_i)

    seen = {}
    sent = {}
    apb = cocotb.start_soon(apb_first_cycle(env, seen))
    refuse = cocotb.start_soon(refused_flits(env, sent))
    await reset_node(env, cycles=6)
    await apb
    await refuse
    # Problems of the first cycles are collected, so that the link checks after them still run
    problems = []
    ready, data = seen["ready"], seen["data"]
    if not (ready.is_resolvable and int(ready) == 1):
        problems.append("no pready in the access cycle of the first APB transfer after reset")
    elif not (data.is_resolvable and int(data) == env.regs.SHN_ID_VALUE):
        problems.append(f"ID read {data} in the first APB transfer after reset")
    if sent["txact_low"]:
        problems.append(f"{sent['txact_low']} sender-active low after the first cycle after reset, all high "
                        f"{sent['txact_late']} cycles later")

    cycles = await env.wait_link_up()
    env.log.info(f"inbound links up {cycles} cycles after reset; flits driven while down at cycle {sent['cycle']}")
    await env.wait_cycles(24)
    for link in env.inbound:
        expect(link.credits == link.depth, f"{link.name}: {link.credits} credits after link-up, expected "
               f"{link.depth}")
    for link in env.outbound:
        if link.has_credits:
            expect(all(count == link.depth for count in link.outstanding),
                   f"{link.name}: testbench issued {link.outstanding} credits, the node should hold {link.depth}")

    # The refused request got no answer and left a protocol-error record with code 5
    regs = env.regs
    status = await env.apb.read(regs.SHN_ERR_STATUS(regs.SHN_ERR_PROTOCOL))
    info = await env.apb.read(regs.SHN_ERR_INFO(regs.SHN_ERR_PROTOCOL))
    if not status & regs.SHN_ERR_STATUS_VALID:
        problems.append("no protocol-error record for the flits sent while link-up was low")
    elif info & 0xF != regs.SHN_PERR_LINK_OVERFLOW:
        problems.append(f"protocol-error code {info & 0xF} for the flits sent while link-up was low, expected 5")

    await env.configure()
    env.store.lines.clear()
    env.model.memory.clear()

    # Traffic again, then every credit in use under backpressure
    first = env.requesters[2].read("ReadShared", 0x78_0000 << 6)
    await env.wait_done([first])
    env.set_backpressure(withhold=0.6)
    burst = [env.requesters[index].read("ReadShared", (0x79_0000 + index) << 6) for index in range(32)]
    await env.wait_done(burst, limit=20_000)
    env.set_backpressure()
    await finish(env)
    expect(not problems, "; ".join(problems))


@cocotb.test()
async def request_at_first_credit_after_mid_traffic_reset(dut):
    env = await start(dut)
    await mid_traffic(env, cycles=80)
    await reset_node(env, cycles=3)
    # The random gaps of the traffic would otherwise hold the request back at its first credit
    env.set_backpressure()
    txn = env.requesters[6].read("ReadShared", 0x7A_0000 << 6)
    while txn.sent_cycle is None:
        await RisingEdge(dut.clk_i)
        expect(env.cycle < 50_000, "the request never went out")
    credit = env.req_link.first_credit_cycle
    expect(txn.sent_cycle == credit + 1, f"request taken at edge {txn.sent_cycle}, first credit at {credit}")
    await env.wait_done([txn])
    await finish(env)
