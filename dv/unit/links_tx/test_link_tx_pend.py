"""Outbound channel without credits (memory write data): registered flit-pending."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge


async def start(dut):
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    dut.rst_ni.value = 0
    dut.in_valid_i.value = 0
    dut.in_flit_i.value = 0
    dut.lnkup_i.value = 0
    dut.lcrdv_i.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk_i)
    dut.rst_ni.value = 1


class Source:
    """A queue in front of the channel that holds its head until it is taken, as the memory
    interface's write data queue does, and a receiver that checks every flit."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.queue = []
        self.next_value = 0
        self.expected = []
        self.received = []
        self.lnkup = 0
        self.flitpend_prev = 0
        self.valid_prev = 0
        self.errors = []
        self.taken = False
        self.received_cycles = []

    async def cycle(self, cycle, add=0):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        flitpend = int(dut.flitpend_o.value)
        if int(dut.flitv_o.value):
            if not self.flitpend_prev:
                self.errors.append(f"{cycle}: flit without flit-pending the cycle before")
            if not flitpend:
                self.errors.append(f"{cycle}: flit with flit-pending low")
            self.received.append(int(dut.flit_o.value))
            self.received_cycles.append(cycle)
        elif flitpend and not self.valid_prev:
            self.errors.append(f"{cycle}: flit-pending high with no flit waiting or sent")

        if self.taken:
            self.expected.append(self.queue.pop(0))
        for _ in range(add):
            self.queue.append(self.next_value & 1)
            self.next_value += 1
        dut.in_valid_i.value = int(bool(self.queue))
        dut.in_flit_i.value = self.queue[0] if self.queue else 0
        dut.lnkup_i.value = self.lnkup
        self.valid_prev = int(bool(self.queue))
        self.flitpend_prev = flitpend

        # The head leaves at the next edge when the channel is ready for it
        await ReadOnly()
        self.taken = bool(self.queue) and int(dut.in_ready_o.value) == 1


@cocotb.test()
async def flit_pending_before_every_flit(dut):
    await start(dut)
    source = Source(dut, random.Random(3))
    cycle = 0
    for _ in range(4):
        await source.cycle(cycle)
        cycle += 1
    source.lnkup = 1
    sent = 0
    for _ in range(2000):
        add = source.rng.choice([0, 0, 0, 1, 2]) if sent < 1500 else 0
        sent += add
        await source.cycle(cycle, add)
        cycle += 1
    for _ in range(10):
        await source.cycle(cycle)
        cycle += 1
    assert not source.errors, "\n".join(source.errors[:20])
    assert not source.queue, f"{len(source.queue)} flits never taken"
    assert source.received == source.expected, "flits lost, repeated or out of order"
    assert len(source.received) == sent, f"{len(source.received)} flits for {sent}"
    assert int(dut.flitpend_o.value) == 0, "flit-pending high after the last flit"
    assert int(dut.idle_o.value) == 1, "channel not idle after the last flit"


@cocotb.test()
async def stream_costs_one_cycle(dut):
    """A run of flits from an idle channel starts a cycle after its first flit is offered and
    then leaves one a cycle."""
    await start(dut)
    source = Source(dut, random.Random(4))
    source.lnkup = 1
    cycle = 0
    for _ in range(4):
        await source.cycle(cycle)
        cycle += 1
    await source.cycle(cycle, 16)
    offered = cycle
    for _ in range(30):
        cycle += 1
        await source.cycle(cycle)
    assert not source.errors, "\n".join(source.errors[:20])
    assert source.received == source.expected, "flits lost, repeated or out of order"
    assert len(source.received) == 16, f"{len(source.received)} flits of 16"
    # Offered in cycle n, taken in n + 1 once flit-pending is up, and on the link in n + 2
    first = source.received_cycles[0]
    assert first == offered + 2, f"first flit {first - offered} cycles after it was offered"
    assert source.received_cycles == list(range(first, first + 16)), "the run left with gaps"


@cocotb.test()
async def link_down_holds_flit_pending(dut):
    """While link-up is low a waiting flit keeps flit-pending high and nothing is sent."""
    await start(dut)
    source = Source(dut, random.Random(5))
    cycle = 0
    await source.cycle(cycle, 3)
    for _ in range(10):
        cycle += 1
        await source.cycle(cycle)
        assert int(dut.flitv_o.value) == 0, f"{cycle}: flit sent while link-up is low"
        assert int(dut.flitpend_o.value) == 1, f"{cycle}: flit-pending low with flits waiting"
    source.lnkup = 1
    for _ in range(10):
        cycle += 1
        await source.cycle(cycle)
    assert not source.errors, "\n".join(source.errors[:20])
    assert source.received == [0, 1, 0]


@cocotb.test()
async def no_credits_nothing_owed(dut):
    """A channel without credits never reports a flit owed, so its receiver's reset finds none."""
    await start(dut)
    source = Source(dut, random.Random(6))
    source.lnkup = 1
    cycle = 0
    await source.cycle(cycle, 12)
    for _ in range(30):
        cycle += 1
        await source.cycle(cycle)
        assert int(dut.owed_o.value) == 0, f"{cycle}: flit owed on a channel without credits"
        if cycle == 8:
            source.lnkup = 0
        if cycle == 12:
            source.lnkup = 1
    assert not source.errors, "\n".join(source.errors[:20])
    assert source.received == source.expected, "flits lost, repeated or out of order"
