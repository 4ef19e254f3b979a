"""Memory request sender: credits per memory node and flit-pending around every flit."""

import collections
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

N_MEM = 8
CREDITS = 8


async def start(dut):
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    dut.rst_ni.value = 0
    dut.take_i.value = 0
    dut.pend_i.value = 0
    dut.in_valid_i.value = 0
    dut.lnkup_i.value = 0
    dut.lcrdv_i.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk_i)
    dut.rst_ni.value = 1


class Bench:
    """Drives the sender as the memory interface does and plays the memory nodes' receivers.

    A request waits with pend_i high, is picked (take_i) only while its node is shown available,
    and leaves as a flit two cycles after the pick, with pend_i high up to the cycle after the
    pick. The receivers issue eight credits per node after link-up and return one per flit after
    a random delay. Requests are picked oldest first, or round-robin over fixed slots as the read
    arbiter does once slots are given."""

    def __init__(self, dut, rng, return_delay):
        self.dut = dut
        self.rng = rng
        self.return_delay = return_delay
        self.waiting = collections.deque()
        self.picked = collections.deque()  # (cycle the flit leaves, node)
        self.lnkup = 0
        self.want_up = 0
        self.issued_left = [0] * N_MEM
        self.returns = [[] for _ in range(N_MEM)]
        self.held = [0] * N_MEM  # credits the sender holds, by the testbench's count
        self.outstanding = [0] * N_MEM  # credits the receiver issued and got no flit for yet
        self.avail_prev = [0] * N_MEM
        self.pend_prev = 0
        self.flitpend_prev = 0
        self.flits = 0
        self.sent_nodes = collections.Counter()
        self.slots = None
        self.refill = set()
        self.pointer = 0
        self.slot_picks = collections.defaultdict(list)
        self.initial = [CREDITS] * N_MEM
        self.lost = 0
        self.errors = []

    def add(self, count, nodes=range(N_MEM)):
        for _ in range(count):
            self.waiting.append(self.rng.choice(list(nodes)))

    def set_link(self, up):
        self.want_up = up

    def apply_link(self):
        if self.want_up and not self.lnkup:
            self.issued_left = list(self.initial)
        if not self.want_up:
            self.issued_left = [0] * N_MEM
            self.returns = [[] for _ in range(N_MEM)]
            self.outstanding = [0] * N_MEM
        self.lnkup = self.want_up

    async def cycle(self, cycle):
        dut = self.dut
        await FallingEdge(dut.clk_i)

        # Outputs of the cycle that starts now
        avail = [(int(dut.crd_avail_o.value) >> n) & 1 for n in range(N_MEM)]
        flitpend = int(dut.flitpend_o.value)
        for n in range(N_MEM):
            if avail[n] and self.held[n] < 1:
                self.errors.append(f"{cycle}: node {n} shown available with {self.held[n]} credits")
            if self.held[n] >= 1 and not avail[n]:
                self.errors.append(f"{cycle}: node {n} not available with {self.held[n]} credits")
        if self.pend_prev and not flitpend:
            self.errors.append(f"{cycle}: flit-pending low the cycle after pend_i")

        self.apply_link()

        # A flit picked two cycles ago leaves now. It is lost if link-up was low in any cycle
        # from its pick on, because its credit went with that link.
        if not self.lnkup:
            for entry in self.picked:
                entry[2] = True
        in_valid = 0
        node = None
        broken = False
        if self.picked and self.picked[0][0] == cycle:
            _, node, broken = self.picked.popleft()
            in_valid = 1
        flitv = in_valid and self.lnkup and not broken
        self.lost += int(in_valid and not flitv)
        if flitv:
            if not self.flitpend_prev:
                self.errors.append(f"{cycle}: flit to node {node} without flit-pending the cycle before")
            if not flitpend:
                self.errors.append(f"{cycle}: flit to node {node} with flit-pending low")
            if self.outstanding[node] < 1:
                self.errors.append(f"{cycle}: flit to node {node} without a credit")
            self.outstanding[node] -= 1
            self.returns[node].append(cycle + self.rng.randint(1, self.return_delay))
            self.flits += 1
            self.sent_nodes[node] += 1

        # One pick a cycle: the oldest waiting request whose node is available, or with slots
        # the first ready slot at or after the pointer, which then moves past it
        take = 0
        picked_node = None
        if self.slots is None:
            for index, node in enumerate(self.waiting):
                if avail[node]:
                    picked_node = node
                    del self.waiting[index]
                    break
        else:
            count = len(self.slots)
            for step in range(count):
                slot = (self.pointer + step) % count
                node = self.slots[slot]
                if node is not None and avail[node]:
                    picked_node = node
                    self.slot_picks[slot].append(cycle)
                    if slot not in self.refill:
                        self.slots[slot] = None
                    self.pointer = (slot + 1) % count
                    break
        if picked_node is not None:
            take = 1 << picked_node
            self.picked.append([cycle + 2, picked_node, not self.lnkup])
        pick_valid = any(entry[0] == cycle + 1 for entry in self.picked)
        slot_waiting = self.slots is not None and any(node is not None for node in self.slots)
        pend = int(bool(self.waiting) or slot_waiting or picked_node is not None or pick_valid)

        # Credits from the receivers: the initial set first, then the returns that are due
        lcrdv = 0
        if self.lnkup:
            for n in range(N_MEM):
                if self.issued_left[n]:
                    self.issued_left[n] -= 1
                    lcrdv |= 1 << n
                elif self.returns[n] and self.returns[n][0] <= cycle:
                    self.returns[n].pop(0)
                    lcrdv |= 1 << n
                if (lcrdv >> n) & 1:
                    self.outstanding[n] += 1

        dut.take_i.value = take
        dut.pend_i.value = pend
        dut.in_valid_i.value = in_valid
        dut.lcrdv_i.value = lcrdv
        dut.lnkup_i.value = self.lnkup

        # The sender's credits after this cycle, counted here from the credits and takes
        for n in range(N_MEM):
            self.held[n] -= (take >> n) & 1
            if self.held[n] < 0:
                self.errors.append(f"{cycle}: node {n} taken without a credit")
            self.held[n] = self.held[n] + ((lcrdv >> n) & 1) if self.lnkup else 0
        self.avail_prev = avail
        self.pend_prev = pend
        self.flitpend_prev = flitpend

        # The flit's valid passes through, and only while link-up is high
        await ReadOnly()
        if int(dut.flitv_o.value) != int(bool(flitv)):
            self.errors.append(f"{cycle}: flitv_o {int(dut.flitv_o.value)} for in_valid_i {in_valid}")


async def run(dut, bench, cycles, first=0):
    for cycle in range(first, first + cycles):
        await bench.cycle(cycle)
    return first + cycles


@cocotb.test()
async def credits_and_flit_pending(dut):
    """Random requests to every node, with credits returned after up to 30 cycles."""
    await start(dut)
    bench = Bench(dut, random.Random(11), return_delay=30)
    cycle = await run(dut, bench, 5)
    assert int(dut.flitpend_o.value) == 0, "flit-pending high with nothing to send"
    bench.set_link(1)
    total = 0
    for _ in range(40):
        burst = bench.rng.randint(0, 12)
        bench.add(burst)
        total += burst
        cycle = await run(dut, bench, bench.rng.randint(1, 25), cycle)
    cycle = await run(dut, bench, 300, cycle)
    assert not bench.errors, "\n".join(bench.errors[:20])
    assert not bench.waiting and not bench.picked, f"{len(bench.waiting)} requests never sent"
    assert bench.flits == total, f"{bench.flits} flits for {total} requests"
    assert int(dut.idle_o.value) == 1, "sender not idle with every credit back"
    assert int(dut.crd_avail_o.value) == (1 << N_MEM) - 1, "a node unavailable with all credits back"
    assert int(dut.flitpend_o.value) == 0, "flit-pending high with nothing to send"


@cocotb.test()
async def one_node_down_to_its_last_credit(dut):
    """Slow returns on one node drain its credits. The node stays available down to its last
    credit, and that credit is spent."""
    await start(dut)
    bench = Bench(dut, random.Random(5), return_delay=60)
    cycle = await run(dut, bench, 3)
    bench.set_link(1)
    cycle = await run(dut, bench, 12, cycle)
    bench.add(40, nodes=[3])
    cycle = await run(dut, bench, 600, cycle)
    assert not bench.errors, "\n".join(bench.errors[:20])
    assert bench.flits == 40, f"{bench.flits} flits for 40 requests"
    assert int(dut.idle_o.value) == 1, "sender not idle with every credit back"


@cocotb.test()
async def link_down_with_requests_waiting(dut):
    """Link-up falls with requests waiting and flits in flight. Flit-pending stays high while
    they wait, and after link-up rises again the requests go with the new credits."""
    await start(dut)
    bench = Bench(dut, random.Random(23), return_delay=20)
    cycle = await run(dut, bench, 3)
    bench.set_link(1)
    cycle = await run(dut, bench, 10, cycle)
    bench.add(30)
    cycle = await run(dut, bench, 6, cycle)
    avail = int(dut.crd_avail_o.value)
    ready = [n for n in set(bench.waiting) if (avail >> n) & 1 and bench.held[n] >= 2]
    assert ready, "no waiting request has an available node with two or more credits at the drop"
    bench.set_link(0)
    lost = bench.flits
    # Link-up is low from the next cycle on, and clears the counters at the end of that cycle
    cycle = await run(dut, bench, 1, cycle)
    for _ in range(20):
        cycle = await run(dut, bench, 1, cycle)
        if bench.waiting:
            assert int(dut.flitpend_o.value) == 1, f"{cycle}: flit-pending low with requests waiting"
        assert int(dut.crd_avail_o.value) == 0, f"{cycle}: a node available while link-up is low"
        assert int(dut.flitv_o.value) == 0, f"{cycle}: flit sent while link-up is low"
    waiting = len(bench.waiting)
    assert waiting, "every request left before link-up fell"
    bench.set_link(1)
    cycle = await run(dut, bench, 300, cycle)
    assert not bench.errors, "\n".join(bench.errors[:20])
    assert bench.flits - lost == waiting, f"{bench.flits - lost} flits for {waiting} waiting requests"
    assert int(dut.idle_o.value) == 1, "sender not idle with every credit back"


@cocotb.test()
async def short_link_drops(dut):
    """Link-up falls for one or two cycles with requests in flight. A request picked before the
    drop never reaches the new link, where it would have no credit."""
    await start(dut)
    bench = Bench(dut, random.Random(31), return_delay=12)
    cycle = await run(dut, bench, 3)
    bench.set_link(1)
    cycle = await run(dut, bench, 12, cycle)
    total = 0
    for length in (1, 2, 1, 2, 3, 1):
        bench.add(20)
        total += 20
        cycle = await run(dut, bench, bench.rng.randint(2, 5), cycle)
        bench.set_link(0)
        cycle = await run(dut, bench, length, cycle)
        bench.set_link(1)
        cycle = await run(dut, bench, 40, cycle)
    cycle = await run(dut, bench, 200, cycle)
    assert not bench.errors, "\n".join(bench.errors[:20])
    assert bench.lost, "no request was in flight at a drop"
    assert bench.flits + bench.lost == total, f"{bench.flits} sent and {bench.lost} lost of {total}"
    assert int(dut.idle_o.value) == 1, "sender not idle with every credit back"


async def last_credit_against_slots(dut, others):
    """Node 3 holds a single credit and its read sits in slot 0, behind the pointer, while the
    other slots always hold a read for a node with credits to spare. Round-robin over the
    slots must reach slot 0 within one round. The read is placed four times, a cycle later
    each time, so that it meets the pointer at either parity of the cycle."""
    await start(dut)
    bench = Bench(dut, random.Random(41), return_delay=2)
    bench.initial[3] = 1
    bench.slots = [None] + [n for n in range(N_MEM) if n != 3][:others]
    bench.refill = set(range(1, others + 1))
    bench.pointer = 1
    cycle = await run(dut, bench, 3)
    bench.set_link(1)
    cycle = await run(dut, bench, 12, cycle)
    for placement in range(4):
        cycle = await run(dut, bench, placement, cycle)
        assert bench.held[3] == 1, f"node 3 holds {bench.held[3]} credits before placement {placement}"
        bench.slots[0] = 3
        ready = cycle
        picked_before = len(bench.slot_picks[0])
        cycle = await run(dut, bench, 4 * (others + 1), cycle)
        picks = bench.slot_picks[0][picked_before:]
        assert picks, f"the read for node 3 was never picked against {others} ready slots"
        wait = picks[0] - ready
        assert wait <= others, f"the read for node 3 waited {wait} cycles against {others} ready slots"
        cycle = await run(dut, bench, 8, cycle)
    assert not bench.errors, "\n".join(bench.errors[:20])
    for slot in range(1, others + 1):
        assert bench.slot_picks[slot], f"slot {slot} was never picked"


@cocotb.test()
async def last_credit_against_two_slots(dut):
    await last_credit_against_slots(dut, 2)


@cocotb.test()
async def last_credit_against_four_slots(dut):
    await last_credit_against_slots(dut, 4)
