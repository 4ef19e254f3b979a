"""Q-channel handshake and wake-up."""

import cocotb
from cocotb.triggers import Edge, FallingEdge, First, ReadOnly, RisingEdge, Timer

from hnf_accept import clock_enables, set_off_req, wait_group_state, waygroup_status
from hnf_common import ST_UC, ST_UD, expect, finish, read, start
from hnf_flits import P
from hnf_power import power_up_group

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


# Handshake rules, checked every cycle
class QMonitor:
    """Four-phase rules of the Q-channel, and a stopped node's clock enables and RAM states."""

    def __init__(self, env):
        self.env = env
        self.errors = []
        self.stopped_cycles = 0
        self.accepts = 0
        self.denies = 0
        self.previous = None
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk_i)
            request = dut.qreqn_i.value
            await ReadOnly()
            values = [request, dut.qacceptn_o.value, dut.qdeny_o.value, dut.rst_ni.value]
            if not all(value.is_resolvable for value in values):
                self.errors.append(f"{self.env.cycle}: unknown Q-channel value {values}")
                continue
            self.check(*(int(value) for value in values))

    def check(self, qreqn, qacceptn, qdeny, rst_n):
        """qreqn is the value the node saw at this edge, the outputs those after it."""
        cycle = self.env.cycle
        dut = self.env.dut
        if not rst_n or self.env.in_reset:
            if qacceptn != 1 or qdeny != 0:
                self.errors.append(f"{cycle}: qacceptn_o {qacceptn} qdeny_o {qdeny} in reset")
            self.previous = None
            return
        if qacceptn == 0 and qdeny == 1:
            self.errors.append(f"{cycle}: qdeny_o high while qacceptn_o is low")
        if self.previous is not None:
            was_qacceptn, was_qdeny = self.previous
            if was_qacceptn and not qacceptn:
                self.accepts += 1
                if qreqn:
                    self.errors.append(f"{cycle}: qacceptn_o fell while qreqn_i was high")
            if not was_qacceptn and qacceptn and not qreqn:
                self.errors.append(f"{cycle}: qacceptn_o rose while qreqn_i was low")
            if not was_qdeny and qdeny:
                self.denies += 1
                if qreqn:
                    self.errors.append(f"{cycle}: qdeny_o rose while qreqn_i was high")
            if was_qdeny and not qdeny and not qreqn:
                self.errors.append(f"{cycle}: qdeny_o fell while qreqn_i was low")
        self.previous = (qacceptn, qdeny)
        if not qacceptn and not qreqn:
            self.stopped_cycles += 1
            enables = clock_enables(dut)
            if any(enable != 0 for enable in enables):
                self.errors.append(f"{cycle}: unit clock enables {enables} while stopped")
            states = ram_states(dut)
            if ON in states:
                self.errors.append(f"{cycle}: RAM states {states} while stopped")

    def verdict(self, problems=()):
        self.task.cancel()
        found = list(problems) + ([f"Q-channel rules broken: {'; '.join(self.errors[:4])}"] if self.errors else [])
        expect(not found, "; ".join(found))


async def at_offset(env, offset_ps):
    """Wait for a rising edge, then offset_ps into the cycle (0 is at the edge)."""
    await RisingEdge(env.clock)
    if offset_ps:
        await Timer(offset_ps, unit="ps")


# The synchronizer passes a change of qreqn_i on at the second rising edge after it, and the
# registered answer follows at the next edge
ANSWER_EDGES = 3


async def answer_of(env, limit=200):
    """The answer to a falling qreqn_i, and the rising edge after the change at which it came."""
    dut = env.dut
    for edge in range(1, limit + 1):
        await RisingEdge(env.clock)
        await ReadOnly()
        if int(dut.qacceptn_o.value) == 0:
            return "accept", edge
        if int(dut.qdeny_o.value) == 1:
            return "deny", edge
    raise AssertionError(f"neither accept nor deny {limit} cycles after qreqn_i fell")


async def ask(env, offset_ps=0):
    """Lower qreqn_i offset_ps into a cycle; the answer must come at the third edge after it."""
    await at_offset(env, offset_ps)
    env.dut.qreqn_i.value = 0
    answer, edge = await answer_of(env)
    expect(edge == ANSWER_EDGES, f"{answer} at edge {edge} after qreqn_i fell {offset_ps} ps into a cycle, "
           f"expected edge {ANSWER_EDGES}")
    await RisingEdge(env.clock)
    return answer


async def release(env, offset_ps=0, limit=200):
    """Raise qreqn_i offset_ps into a cycle; the node must be back in run at the third edge after it."""
    dut = env.dut
    await at_offset(env, offset_ps)
    dut.qreqn_i.value = 1
    for edge in range(1, limit + 1):
        await RisingEdge(env.clock)
        await ReadOnly()
        if int(dut.qacceptn_o.value) == 1 and int(dut.qdeny_o.value) == 0:
            expect(edge == ANSWER_EDGES, f"back in run at edge {edge} after qreqn_i rose {offset_ps} ps into a "
                   f"cycle, expected edge {ANSWER_EDGES}")
            await RisingEdge(env.clock)
            return
    raise AssertionError(f"the node did not return to run {limit} cycles after qreqn_i rose")


OFFSETS_PS = (0, 1, 700, 1250, 1900, 2499)


@cocotb.test()
async def request_at_any_phase_of_the_clock(dut):
    """qreqn_i falls and rises at the edge and at points through the cycle; the answer and the
    return to run follow, whatever the synchronizer's delay."""
    env = await start(dut)
    monitor = QMonitor(env)
    await env.drain()
    for index, offset in enumerate(OFFSETS_PS):
        answer = await ask(env, offset)
        expect(answer == "accept", f"an idle node answered {answer} to a request at {offset} ps into the cycle")
        await env.wait_cycles(env.rng.randrange(2, 30))
        await release(env, OFFSETS_PS[-1 - index])
        await read(env, index, "ReadShared", (0x36_0000 + index) << 6)
        await env.drain()

    # Deny and its release at every offset, with a read waiting for slow memory
    for node in env.memory:
        node.latency = (400, 400)
    for index, offset in enumerate(OFFSETS_PS):
        txn = env.requesters[10 + index].read("ReadShared", (0x36_1000 + index) << 6)
        while not txn.sent_cycle or env.cycle < txn.sent_cycle + 20:
            await RisingEdge(env.clock)
        answer = await ask(env, offset)
        expect(answer == "deny", f"a node with an open read answered {answer} at {offset} ps into the cycle")
        await release(env, OFFSETS_PS[-1 - index])
        await env.wait_done([txn], limit=2_000)
    monitor.verdict()
    await finish(env)


@cocotb.test()
async def request_from_reset_through_initialization(dut):
    """qreqn_i low through reset and array initialization: no answer while the node initializes,
    and an answer once it is done."""
    env = await start(dut)
    monitor = QMonitor(env)
    dut.qreqn_i.value = 0
    await env.reset(cycles=4)
    initialized = None
    answer = None
    for _ in range(2_000):
        await RisingEdge(env.clock)
        await ReadOnly()
        up = int(dut.req_lnkup_o.value)
        if up and initialized is None:
            initialized = env.cycle
        if int(dut.qacceptn_o.value) == 0 or int(dut.qdeny_o.value) == 1:
            answer = "accept" if int(dut.qacceptn_o.value) == 0 else "deny"
            expect(initialized is not None, f"{answer} at cycle {env.cycle}, while the node initializes its arrays")
            break
    expect(answer is not None, "no answer to a request held low through reset and initialization")
    env.log.info(f"{answer} {env.cycle - initialized} cycles after link-up")
    await RisingEdge(env.clock)
    await release(env)
    await env.wait_link_up()
    await env.configure()
    await read(env, 3, "ReadShared", 0x37_0000 << 6)
    monitor.verdict()
    await finish(env)


@cocotb.test()
async def requests_under_traffic(dut):
    """Quiescence requests at random cycles and offsets under random reads and copy-backs. An accept
    must find no transaction open, and senders hold their flits while the node is stopped."""
    env = await start(dut)
    monitor = QMonitor(env)
    rng = env.rng
    state = {"stop": False}

    async def traffic():
        while not state["stop"]:
            agent = env.requesters[rng.randrange(32)]
            # Bursts of 400 cycles with quiet stretches between, so that both answers come
            if (env.cycle // 400) % 2 == 0 and len(agent.outstanding) < 2:
                held = [line for line, (st, _) in agent.lines.items() if st in (ST_UC, ST_UD)
                        and not any(t.line == line for t in agent.outstanding.values())]
                if held and rng.random() < 0.3:
                    line = rng.choice(held)
                    agent.store(line, rng.getrandbits(512))
                    agent.request("WriteBackFull", line << 6)
                else:
                    agent.read(rng.choice(("ReadShared", "ReadUnique")), (rng.randrange(1 << 12) | 0x38 << 12) << 6)
            await env.wait_cycles(rng.randrange(1, 40))

    runner = cocotb.start_soon(traffic())
    answers = {"accept": 0, "deny": 0}
    for _ in range(30):
        await env.wait_cycles(rng.randrange(10, 120))
        answer = await ask(env, rng.choice(OFFSETS_PS))
        answers[answer] += 1
        if answer == "accept":
            env.log.info(f"accepted at cycle {env.cycle}")
            for link in env.inbound:
                link.blocked = True
            open_long = [txn for agent in env.requesters.values() for txn in agent.outstanding.values()
                         if txn.sent_cycle is not None and txn.sent_cycle < env.cycle - 16]
            expect(not open_long, f"accepted with {len(open_long)} transactions open, e.g. {open_long[:2]}")
            await env.wait_cycles(rng.randrange(4, 100))
        await release(env, rng.choice(OFFSETS_PS))
        if answer == "accept":
            env.log.info(f"running again at cycle {env.cycle}")
        for link in env.inbound:
            link.blocked = False
    state["stop"] = True
    await runner
    env.log.info(f"answers under traffic: {answers}; {monitor.stopped_cycles} cycles stopped")
    expect(answers["accept"] and answers["deny"], f"answers {answers}: the traffic never showed both cases")
    await finish(env)
    monitor.verdict()


@cocotb.test()
async def flit_pending_wakes_stopped_node(dut):
    """While stopped, flit-pending on any inbound channel raises qactive_o within the same cycle, and
    qactive_o falls with it. The controller then wakes the node, and the held request is served."""
    env = await start(dut)
    monitor = QMonitor(env)
    await env.drain()
    for link in env.inbound:
        expect(await ask(env) == "accept", "an idle node did not accept")
        await at_offset(env, 900)
        link.flitpend.value = 1
        await ReadOnly()
        expect(int(dut.qactive_o.value) == 1, f"qactive_o low in the cycle {link.name}_flitpend_i rose")
        await Timer(600, unit="ps")
        link.flitpend.value = link.pend_q
        await ReadOnly()
        expect(int(dut.qactive_o.value) == 0, f"qactive_o high after {link.name}_flitpend_i fell")
        await release(env)

    # A request held by its sender wakes the node through the controller
    expect(await ask(env) == "accept", "an idle node did not accept")
    env.req_link.blocked = True
    txn = env.requesters[5].read("ReadShared", 0x39_0000 << 6)
    woke = None
    for _ in range(50):
        await RisingEdge(env.clock)
        if int(dut.qactive_o.value):
            woke = env.cycle
            break
    expect(woke is not None, "qactive_o never rose for a held request")
    expect(int(dut.qacceptn_o.value) == 0, "the node left the stopped state by itself")
    await release(env)
    env.req_link.blocked = False
    await env.wait_done([txn], limit=3_000)
    monitor.verdict()
    await finish(env)


@cocotb.test()
async def flit_pending_wakes_node_with_clock_stopped(dut):
    """The controller stops clk_i after the node accepts. Flit-pending on each inbound channel must
    then raise qactive_o with no clock edge. The controller restarts the clock, releases the node,
    and a request from a sender that held its flit is served."""
    env = await start(dut)
    monitor = QMonitor(env)
    await env.drain()
    for link in env.inbound:
        expect(await ask(env) == "accept", "an idle node did not accept")

        # Stop the clock low from a falling edge. The clock driver itself is stopped, because a
        # forced value does not hold against it in every simulator.
        await FallingEdge(env.clock)
        env.clock_driver.stop()
        dut.clk_i.value = 0
        edges = []

        async def count_edges():
            while True:
                await RisingEdge(env.clock)
                edges.append(env.cycle)

        counter = cocotb.start_soon(count_edges())
        # A failed check must not leave the clock held for the tests after this one
        try:
            await Timer(3 * 2500, unit="ps")
            await ReadOnly()
            expect(int(dut.qactive_o.value) == 0, "qactive_o high on a stopped, idle node")

            # The sender raises and holds flit-pending, and the controller waits for active
            await Timer(1, unit="ps")
            link.hold = True
            link.pend_q = 1
            link.flitpend.value = 1
            await First(Edge(dut.qactive_o), Timer(10_000, unit="ps"))
            await ReadOnly()
            expect(int(dut.qactive_o.value) == 1 and not edges,
                   f"qactive_o {dut.qactive_o.value} after {link.name}_flitpend_i rose with the clock held low "
                   f"({len(edges)} rising edges of clk_i)")
            await Timer(5_000, unit="ps")
            await ReadOnly()
            expect(int(dut.qactive_o.value) == 1, f"qactive_o did not stay high for {link.name}_flitpend_i")
        finally:
            await Timer(1, unit="ps")
            counter.cancel()
            env.clock_driver.start(start_high=False)

        # Release the node. The request link's sender then sends the request it held
        # flit-pending for.
        await release(env)
        if link is env.req_link:
            txn = env.requesters[4].read("ReadShared", 0x3B_0000 << 6)
            link.hold = False
            await env.wait_done([txn], limit=3_000)
        link.hold = False
        await env.drain()
    monitor.verdict()
    await finish(env)


@cocotb.test()
async def flit_sent_to_stopped_node_is_kept(dut):
    """A sender that sends to a stopped node anyway: the flit is kept, qactive_o rises, nothing is
    answered while stopped, and the request is served once the node runs again."""
    env = await start(dut)
    monitor = QMonitor(env)
    await env.drain()
    expect(await ask(env) == "accept", "an idle node did not accept")
    received = [link.received for link in env.outbound]
    txn = env.requesters[6].read("ReadShared", 0x3A_0000 << 6)
    while txn.sent_cycle is None:
        await RisingEdge(env.clock)
    await env.wait_cycles(4)
    await ReadOnly()
    problems = []
    if int(dut.qactive_o.value) != 1:
        problems.append("qactive_o low with a request kept in a stopped node")
    expect(int(dut.qacceptn_o.value) == 0, "the node left the stopped state by itself")
    await RisingEdge(env.clock)
    await env.wait_cycles(100)
    expect([link.received for link in env.outbound] == received, "a stopped node sent flits")
    await release(env)
    for _ in range(3_000):
        if txn.done.is_set():
            break
        await RisingEdge(env.clock)
    else:
        regs = env.regs
        status = await env.apb.read(regs.SHN_ERR_STATUS(regs.SHN_ERR_PROTOCOL))
        info = await env.apb.read(regs.SHN_ERR_INFO(regs.SHN_ERR_PROTOCOL))
        problems.append(f"{txn} not served 3,000 cycles after the node ran again (protocol error record "
                        f"status {status:#x} info {info:#x}, qactive_o {dut.qactive_o.value})")
    monitor.verdict(problems)
    await finish(env)


@cocotb.test()
async def deny_during_way_group_transition(dut):
    """The flush walk of a power-down and the wait of a power-up are deny conditions."""
    env = await start(dut)
    monitor = QMonitor(env)
    regs = env.regs
    await env.drain()
    await env.apb.write(regs.SHN_PWR_UP_DELAY, 3_000)
    await set_off_req(env, 0b1000)
    await env.wait_cycles(20)
    answer = await ask(env, 700)
    off, busy = await waygroup_status(env)
    expect(answer == "deny", f"{answer} during the flush walk of group 3 (OFF {off:#x}, BUSY {busy:#x})")
    await release(env, 300)
    await wait_group_state(env, 3, off=1, limit=50_000)

    await set_off_req(env, 0)
    await env.wait_cycles(20)
    answer = await ask(env, 1900)
    off, busy = await waygroup_status(env)
    expect(answer == "deny", f"{answer} while group 3 powers up (OFF {off:#x}, BUSY {busy:#x})")
    await release(env)
    await wait_group_state(env, 3, off=0, limit=50_000)
    power_up_group(env.model, 3)
    await env.drain()
    expect(await ask(env) == "accept", "no accept once the power-up was over")
    await release(env)
    monitor.verdict()
    await read(env, 4, "ReadShared", 0x3B_0000 << 6)
    await finish(env)


async def count_cycles_on_counter_0(env):
    regs = env.regs
    await env.drain()
    await env.apb.write(regs.SHN_EVT_SEL(0), regs.SHN_EVT_CYCLES)


@cocotb.test()
async def idle_node_with_cycle_counter_accepts(dut):
    """A counter on EVT_CYCLES keeps no unit busy, so an idle node accepts after any idle gap."""
    env = await start(dut)
    monitor = QMonitor(env)
    await count_cycles_on_counter_0(env)
    for gap in (40, 53, 67, 80):
        await env.wait_cycles(gap)
        answer = await env.qch.request_stop()
        expect(answer == "accept", f"an idle node with a cycle counter answered {answer} after {gap} idle cycles")
        await env.wait_cycles(5)
        await env.qch.exit()
    expect(monitor.accepts == 4 and monitor.denies == 0,
           f"{monitor.accepts} accepts and {monitor.denies} denies, expected 4 and 0")
    monitor.verdict()
    await finish(env)


@cocotb.test()
async def cycle_counter_holds_while_stopped(dut):
    """A counter on EVT_CYCLES reads the same at every APB read while the node is stopped, and counts
    every cycle again after the exit."""
    env = await start(dut)
    regs = env.regs
    await count_cycles_on_counter_0(env)
    await env.wait_cycles(10)
    answer = await env.qch.request_stop()
    expect(answer == "accept", f"an idle node answered {answer}")
    stopped = env.cycle
    values = []
    for offset in (20, 43, 66, 89):
        await env.wait_cycles(stopped + offset - env.cycle)
        values.append(await env.apb.read(regs.SHN_EVT_CNT(0)))
    expect(len(set(values)) == 1, f"EVT_CNT0 read {values} while the node was stopped")

    await env.qch.exit()
    resumed = env.cycle
    await env.wait_cycles(100)
    after = await env.apb.read(regs.SHN_EVT_CNT(0))
    running = env.cycle - resumed
    expect(running - 4 <= after - values[-1] <= running,
           f"EVT_CNT0 went from {values[-1]} to {after} over {running} cycles after the exit")
    await finish(env)
