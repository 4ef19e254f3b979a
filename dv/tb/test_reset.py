"""Node reset and the first cycle after it."""

import cocotb
from cocotb.handle import Force, Release
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time

from hnf_accept import ram_states, reset_node
from hnf_common import expect, finish, read, start
from hnf_env import CLOCK_PS
from hnf_flits import BE_ALL, DAT, DAT_OP, P, REQ, REQ_OP, RSP, RSP_OP

INBOUND = ("req", "rsp_in", "dat_in", "mem_rsp_in", "mem_dat_in")
OUTBOUND = ("rsp_out", "snp_out", "dat_out", "mem_req", "mem_dat_out")
LINK_OUTPUTS = ([f"{name}_{signal}" for name in INBOUND for signal in ("lnkup_o", "lcrdv_o")]
                + [f"{name}_{signal}" for name in OUTBOUND
                   for signal in ("txact_o", "flitpend_o", "flitv_o", "flit_o")])

# Reset is taken at the second rising edge after rst_ni falls and ends at the third after it
# rises, for changes well clear of an edge (Reset)
ASSERT_EDGES = 2
RELEASE_EDGES = 3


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

    # Reset while requests, snoops and memory reads are in flight. Link-up stays high until the
    # second rising edge after rst_ni falls (Reset).
    dut.rst_ni.value = 0
    await ReadOnly()
    for name in INBOUND:
        value = getattr(dut, f"{name}_lnkup_o").value
        expect(value.is_resolvable and int(value) == 1, f"{name}_lnkup_o not high as reset is asserted")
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
    # Release between edges; reset ends at the third rising edge after it (Reset), and the
    # setup cycle is the cycle that starts there
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    for _ in range(RELEASE_EDGES):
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


# First cycle after reset, on every inbound channel
def first_cycle_flit(env, name):
    node = env.node_id
    if name == "req":
        return REQ.pack(tgt_id=node, src_id=1, txn_id=7, opcode=REQ_OP["ReadShared"], size=6, addr=0xB000,
                        allow_retry=1, exp_comp_ack=1)
    if name == "rsp_in":
        return RSP.pack(tgt_id=node, src_id=1, txn_id=3, opcode=RSP_OP["CompAck"])
    if name == "dat_in":
        return DAT.pack(tgt_id=node, src_id=1, txn_id=3, opcode=DAT_OP["CopyBackWrData"], be=BE_ALL)
    if name == "mem_rsp_in":
        return RSP.pack(tgt_id=node, src_id=0, txn_id=0x40, opcode=RSP_OP["Comp"])
    return DAT.pack(tgt_id=node, src_id=0, txn_id=3, home_nid=node, opcode=DAT_OP["CompData"], be=BE_ALL)


@cocotb.test()
async def flit_in_first_cycle_after_reset(dut):
    """A flit sent in the first cycle after reset is dropped and recorded with code 5, on every
    inbound channel; sender-active rises at the edge that ends that cycle."""
    env = await start(dut)
    regs = env.regs
    kind = regs.SHN_ERR_PROTOCOL
    for link in env.inbound:
        await reset_node(env)
        env.in_reset = True
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        low = [name for name in OUTBOUND if int(getattr(dut, f"{name}_txact_o").value) != 0]
        expect(not low, f"sender-active {low} already high in the first cycle after reset")
        expect(int(link.lnkup.value) == 0, f"{link.name}_lnkup_o high in the first cycle after reset")
        await Timer(100, unit="ps")
        link.flitpend.value = 1
        link.flitv.value = 1
        link.flit.value = first_cycle_flit(env, link.name)
        await RisingEdge(dut.clk_i)
        link.flitv.value = 0
        link.flitpend.value = 0
        await ReadOnly()
        high = [name for name in OUTBOUND if int(getattr(dut, f"{name}_txact_o").value) != 1]
        expect(not high, f"sender-active {high} still low after the first cycle after reset")
        await RisingEdge(dut.clk_i)
        env.in_reset = False
        await env.wait_link_up()
        env.model.record_error(kind, 0, 5)
        await env.wait_cycles(8)

        status = await env.apb.read(regs.SHN_ERR_STATUS(kind))
        info = await env.apb.read(regs.SHN_ERR_INFO(kind))
        count = await env.apb.read(regs.SHN_ERR_COUNT(kind))
        want = env.model.records[kind]
        expect(status & regs.SHN_ERR_STATUS_VALID and info & 0xF == want["info"] and count == want["count"],
               f"{link.name} flit in the first cycle after reset: protocol record status {status:#x} info "
               f"{info:#x} count {count}, expected code {want['info']} count {want['count']}")
    await env.configure()
    await read(env, 2, "ReadShared", 0xB000)
    await finish(env)


@cocotb.test()
async def reset_while_stopped(dut):
    """A reset while the node is stopped: in reset qacceptn_o is high, and the node comes out
    running, with its RAM groups on."""
    env = await start(dut)
    await read(env, 1, "ReadShared", 0xC000)
    await env.drain()
    answer = await env.qch.request_stop()
    expect(answer == "accept", f"an idle node answered {answer}")
    dut.rst_ni.value = 0
    await env.wait_cycles(2)
    await ReadOnly()
    expect(int(dut.qacceptn_o.value) == 1 and int(dut.qdeny_o.value) == 0 and int(dut.qactive_o.value) == 0,
           "Q-channel outputs in reset")
    await RisingEdge(dut.clk_i)
    dut.qreqn_i.value = 1
    await reset_node(env)
    await env.wait_link_up()
    expect(all(state == P["PWR_ON"] for state in ram_states(dut)), f"RAM states {ram_states(dut)} after reset")
    expect(int(dut.qacceptn_o.value) == 1, "qacceptn_o low after reset")
    await env.configure()
    await read(env, 2, "ReadShared", 0xC000)
    await read(env, 3, "ReadShared", 0xC040)
    await finish(env)


@cocotb.test()
async def reset_during_register_write(dut):
    """A reset in the access cycle of a register write: the register keeps its reset value, and a
    read in the first cycle after reset returns it."""
    env = await start(dut)
    regs = env.regs
    dut.psel_i.value = 1
    dut.penable_i.value = 0
    dut.pwrite_i.value = 1
    dut.paddr_i.value = regs.SHN_SCRUB_INTERVAL
    dut.pwdata_i.value = 0x0123
    dut.pstrb_i.value = 0xF
    await RisingEdge(dut.clk_i)
    dut.penable_i.value = 1
    await Timer(1000, unit="ps")
    dut.rst_ni.value = 0
    await RisingEdge(dut.clk_i)
    dut.psel_i.value = 0
    dut.penable_i.value = 0
    await reset_node(env)
    env.in_reset = True
    await RisingEdge(dut.clk_i)
    dut.psel_i.value = 1
    dut.pwrite_i.value = 0
    dut.paddr_i.value = regs.SHN_SCRUB_INTERVAL
    await RisingEdge(dut.clk_i)
    dut.penable_i.value = 1
    await RisingEdge(dut.clk_i)
    ready, data = dut.pready_o.value, dut.prdata_o.value
    dut.psel_i.value = 0
    dut.penable_i.value = 0
    env.in_reset = False
    expect(ready.is_resolvable and int(ready) == 1, "no pready in the first access cycle after reset")
    expect(data.is_resolvable and int(data) == 0x1000, f"SCRUB_INTERVAL reads {data} after a reset that cut "
           f"its write, expected the reset value 0x1000")
    await env.wait_link_up()
    await env.configure()
    await read(env, 4, "ReadShared", 0xD000)
    await finish(env)


async def record_edges(clock, times):
    while True:
        await RisingEdge(clock)
        times.add(get_sim_time("ps"))


async def record_changes(signal, name, changes):
    while True:
        await signal.value_change
        changes.append((get_sim_time("ps"), name))


def watch_link_outputs(dut):
    """Every value change of the node's link outputs, with the times of the rising clock edges."""
    edges = set()
    changes = []
    tasks = [cocotb.start_soon(record_edges(dut.clk_i, edges))]
    for name in LINK_OUTPUTS:
        tasks.append(cocotb.start_soon(record_changes(getattr(dut.u_dut, name), name, changes)))
    return edges, changes, tasks


def off_edge(edges, changes):
    return [f"{name} at {time} ps" for time, name in changes if time not in edges]


async def txact_at_edges(dut, count):
    """The sender-active outputs after each of the next count rising edges."""
    seen = []
    for _ in range(count):
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        seen.append([int(getattr(dut.u_dut, f"{name}_txact_o").value) for name in OUTBOUND])
    return seen


def partner_resets(links_out, links_in, up):
    """A link partner lowers or raises its link-ups by hand, between clock edges."""
    for link in links_out:
        link.set_up(up)
        link.lnkup.value = int(up)
        link.up_q = up
    if not up:
        for link in links_in:
            link.queue.clear()
            link.credits = 0


async def release_after_first_edge(dut, signal):
    """Releases a forced register in the middle of the cycle after the next edge."""
    await RisingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    signal.value = Release()


async def reset_between_edges(dut, late):
    """rst_ni falls between edges in mid-traffic, and the link outputs are watched until the node
    has taken the reset. With late set, the first synchronizer stage is held through the first
    edge, as when rst_ni falls within its setup window, and the reset edge is one later."""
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
    expect(any(agent.outstanding for agent in env.requesters.values()), "no request in flight at the reset")

    # The watch starts at a rising edge, whose changes count as at an edge
    await RisingEdge(dut.clk_i)
    edges, changes, tasks = watch_link_outputs(dut)
    edges.add(get_sim_time("ps"))
    await RisingEdge(dut.clk_i)
    await Timer(CLOCK_PS * 2 // 5, unit="ps")
    dut.rst_ni.value = 0
    stages = dut.u_dut.u_rst_sync.sync_q
    if late:
        stages.value = Force(3)
        cocotb.start_soon(release_after_first_edge(dut, stages))
    reset_edge = ASSERT_EDGES + late
    txact = await txact_at_edges(dut, reset_edge + 2)
    after = {name: getattr(dut.u_dut, name).value for name in LINK_OUTPUTS if not name.endswith("flit_o")}
    for task in tasks:
        task.cancel()

    problems = []
    moved = off_edge(edges, changes)
    if moved:
        problems.append(f"link outputs changed between edges: {moved[:6]}")
    if any(value != 1 for value in txact[reset_edge - 2]):
        problems.append(f"sender-active {txact[reset_edge - 2]} before the reset edge")
    if any(value != 0 for value in txact[reset_edge - 1]):
        problems.append(f"sender-active {txact[reset_edge - 1]} after edge {reset_edge} after rst_ni fell")
    high = [name for name, value in after.items() if not (value.is_resolvable and int(value) == 0)]
    if high:
        problems.append(f"{high} not low in reset")
    expect(not problems, "; ".join(problems))

    await RisingEdge(dut.clk_i)
    await env.reset(cycles=5)
    await env.wait_link_up()
    env.store.lines.clear()
    env.model.memory.clear()
    env.set_backpressure()
    for index in range(16):
        await read(env, index % 32, "ReadShared", (0x56_0000 + index) << 6)
    await finish(env)


@cocotb.test()
async def link_outputs_move_only_at_edges(dut):
    """rst_ni falls between edges in mid-traffic. Every link output keeps its value until a rising
    edge, and the node takes the reset at the second edge after the fall."""
    await reset_between_edges(dut, late=0)


@cocotb.test()
async def link_outputs_move_only_at_edges_with_the_later_reset_edge(dut):
    """As above, with the first synchronizer stage held through the first edge, so the node takes
    the reset at the third edge after the fall."""
    await reset_between_edges(dut, late=1)


@cocotb.test()
async def reset_pulse_while_clock_stopped(dut):
    """A short rst_ni pulse while the controller has stopped clk_i. No output moves while the
    clock is stopped, and the node takes the reset at the second edge after the clock restarts."""
    env = await start(dut)
    await read(env, 1, "ReadShared", 0xC000)
    await env.drain()
    answer = await env.qch.request_stop()
    expect(answer == "accept", f"an idle node answered {answer}")
    await FallingEdge(dut.clk_i)
    env.clock_driver.stop()

    edges, changes, tasks = watch_link_outputs(dut)
    await Timer(4 * CLOCK_PS, unit="ps")
    dut.rst_ni.value = 0
    await Timer(CLOCK_PS // 5, unit="ps")
    dut.rst_ni.value = 1
    await Timer(4 * CLOCK_PS, unit="ps")
    for task in tasks:
        task.cancel()
    moved = [f"{name} at {time} ps" for time, name in changes]
    expect(not moved, f"link outputs changed while clk_i was stopped: {moved[:6]}")

    dut.qreqn_i.value = 1
    env.clock_driver.start()
    txact = await txact_at_edges(dut, ASSERT_EDGES + 1)
    expect(all(value == 1 for value in txact[ASSERT_EDGES - 2]),
           f"sender-active {txact[ASSERT_EDGES - 2]} at the first edge after the clock restarted")
    expect(all(value == 0 for value in txact[ASSERT_EDGES - 1]),
           f"sender-active {txact[ASSERT_EDGES - 1]} at the second edge after the clock restarted: the "
           f"reset pulse was lost")
    lnkup = [int(getattr(dut.u_dut, f"{name}_lnkup_o").value) for name in INBOUND]
    expect(not any(lnkup), f"link-ups {lnkup} high in the reset taken from the pulse")
    await FallingEdge(dut.clk_i)

    await reset_node(env)
    await env.wait_link_up()
    expect(all(state == P["PWR_ON"] for state in ram_states(dut)), f"RAM states {ram_states(dut)} after reset")
    await env.configure()
    await read(env, 2, "ReadShared", 0xC000)
    await finish(env)


@cocotb.test()
async def link_drop_while_clock_stopped(dut):
    """The memory partner lowers and raises its link-ups while clk_i is stopped. The node takes the
    stopped stretch as the cycle of the fall: the memory inbound link-ups are low for the first
    cycle after the clock restarts, and the channels start again with fresh credits."""
    env = await start(dut)
    await read(env, 1, "ReadShared", 0xC000)
    await env.drain()
    answer = await env.qch.request_stop()
    expect(answer == "accept", f"an idle node answered {answer}")
    await FallingEdge(dut.clk_i)
    env.clock_driver.stop()

    links_out = [env.mem_req, env.mem_dat_out]
    links_in = [env.mem_rsp_link, env.mem_dat_link]
    await Timer(2 * CLOCK_PS, unit="ps")
    partner_resets(links_out, links_in, False)
    await Timer(2 * CLOCK_PS, unit="ps")
    partner_resets(links_out, links_in, True)
    await Timer(2 * CLOCK_PS, unit="ps")

    env.clock_driver.start()
    seen = []
    for _ in range(4):
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        seen.append([int(getattr(dut.u_dut, f"{link.name}_lnkup_o").value) for link in links_in])
    expect(seen == [[0, 0], [1, 1], [1, 1], [1, 1]],
           f"memory inbound link-ups {seen} at the edges after the clock restarted, expected low for "
           f"the first cycle only")
    await FallingEdge(dut.clk_i)

    await env.qch.exit()
    await env.wait_link_up()
    for index in range(4):
        await read(env, index, "ReadShared", (0x57_0000 + index) << 6)
    await finish(env)


@cocotb.test()
async def apb_read_started_at_each_edge_after_release(dut):
    """An APB read whose setup cycle starts at the first to fourth edge after rst_ni rises. pready_o
    is low while the node is in reset and in the first cycle after it, and every read completes
    with the register's reset value. Each case runs again with a late release, in which the
    capture register is held clear through the first edge, as when rst_ni rises within its
    recovery window."""
    env = await start(dut)
    regs = env.regs
    held = dut.u_dut.u_rst_sync.held_q
    problems = []
    for late, start_edge in [(late, edge) for late in (0, 1) for edge in range(1, 5)]:
        case = f"read set up at edge {start_edge}{' after a late release' if late else ''}"
        dut.rst_ni.value = 0
        env.in_reset = True
        await env.wait_cycles(4)
        await FallingEdge(dut.clk_i)
        if late:
            held.value = Force(0)
            cocotb.start_soon(release_after_first_edge(dut, held))
        dut.rst_ni.value = 1
        for _ in range(start_edge):
            await RisingEdge(dut.clk_i)
        dut.psel_i.value = 1
        dut.penable_i.value = 0
        dut.pwrite_i.value = 0
        dut.paddr_i.value = regs.SHN_ID
        await RisingEdge(dut.clk_i)
        dut.penable_i.value = 1
        waits = 0
        while True:
            await RisingEdge(dut.clk_i)
            ready = dut.pready_o.value
            expect(ready.is_resolvable, f"pready_o unknown in an access cycle started at edge {start_edge}")
            if int(ready) == 1:
                break
            waits += 1
            expect(waits < 8, f"no pready for a read started at edge {start_edge}")
        data = dut.prdata_o.value
        dut.psel_i.value = 0
        dut.penable_i.value = 0
        # The access cycle that ends with pready is the first one after the first cycle after reset
        done_edge = start_edge + 2 + waits
        if done_edge != max(start_edge + 2, RELEASE_EDGES + late + 2):
            problems.append(f"{case} completed at edge {done_edge}")
        if not (data.is_resolvable and int(data) == regs.SHN_ID_VALUE):
            problems.append(f"{case} returned {data}")
    expect(not problems, "; ".join(problems))
    await env.reset(cycles=2)
    await env.wait_link_up()
    await env.configure()
    await read(env, 1, "ReadShared", 0x9040)
    await finish(env)


@cocotb.test()
async def reset_during_quiescence_request(dut):
    """rst_ni falls a cycle after qreqn_i, before the node answers, and the controller, reset with
    the node, raises qreqn_i again once the node is in reset. After the reset edge the node is
    running, with qacceptn_o high and qdeny_o low, and it serves requests."""
    env = await start(dut)
    await read(env, 1, "ReadShared", 0xE000)
    await env.drain()
    await RisingEdge(dut.clk_i)
    dut.qreqn_i.value = 0
    await RisingEdge(dut.clk_i)
    await Timer(CLOCK_PS // 2, unit="ps")
    dut.rst_ni.value = 0
    env.in_reset = True
    for _ in range(ASSERT_EDGES):
        await RisingEdge(dut.clk_i)
    dut.qreqn_i.value = 1
    for _ in range(2):
        await RisingEdge(dut.clk_i)
    await ReadOnly()
    qacceptn, qdeny = dut.qacceptn_o.value, dut.qdeny_o.value
    expect(qacceptn.is_resolvable and int(qacceptn) == 1 and qdeny.is_resolvable and int(qdeny) == 0,
           f"qacceptn_o {qacceptn} qdeny_o {qdeny} in reset")
    await RisingEdge(dut.clk_i)
    await reset_node(env)
    await env.wait_link_up()
    expect(int(dut.qacceptn_o.value) == 1, "qacceptn_o low after reset")
    await env.configure()
    await read(env, 2, "ReadShared", 0xE000)
    await read(env, 3, "ReadShared", 0xE040)
    await finish(env)
