"""Two-level data-array arbiter against a flat round robin that holds its winner until ready."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

N = 64
ALL = (1 << N) - 1


def lowest(bits):
    return bits & -bits


class FlatRoundRobin:
    """Pointer past the last round-robin pick; a winner that waits for ready is kept."""

    def __init__(self):
        self.mask = ALL
        self.hold = False
        self.hold_gnt = 0

    def pick(self, req):
        masked = req & self.mask
        return lowest(masked if masked else req)

    def grant(self, req):
        return self.hold_gnt if self.hold else self.pick(req)

    def clock(self, req, ready):
        gnt = self.grant(req)
        if ready and req:
            self.mask = ALL & ~((self.pick(req) << 1) - 1)
        self.hold = bool(gnt) and not ready
        self.hold_gnt = gnt


async def start(dut):
    cocotb.start_soon(Clock(dut.clk_i, 2500, unit="ps").start())
    dut.rst_ni.value = 0
    dut.req_i.value = 0
    dut.data_i.value = 0
    dut.ready_i.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1


async def run(dut, rng, cycles, density, ready_rate):
    model = FlatRoundRobin()
    seen = set()
    held = 0
    for cycle in range(cycles):
        req = 0
        for bit in range(N):
            if rng.random() < density:
                req |= 1 << bit
        # A tracker whose command waits keeps asking, as in the POC queue
        if model.hold:
            req |= model.hold_gnt
        data = rng.getrandbits(N)
        ready = int(rng.random() < ready_rate)
        dut.req_i.value = req
        dut.data_i.value = data
        dut.ready_i.value = ready
        await ReadOnly()

        expected = model.grant(req)
        gnt = int(dut.gnt_o.value)
        assert gnt == expected, f"cycle {cycle}: grant {gnt:#x}, expected {expected:#x} (requests {req:#x})"
        assert int(dut.valid_o.value) == int(expected != 0), f"cycle {cycle}: valid does not follow the grant"
        winner_data = (data >> (expected.bit_length() - 1)) & 1 if expected else 0
        assert int(dut.data_o.value) == winner_data, f"cycle {cycle}: payload is not the winner's"
        if expected:
            seen.add(expected.bit_length() - 1)
        held += int(model.hold)

        await RisingEdge(dut.clk_i)
        model.clock(req, ready)
        await FallingEdge(dut.clk_i)
    return seen, held


@cocotb.test()
async def sparse_requests_match_flat_round_robin(dut):
    """Few requesters at a time, so the pointer wraps within and across groups of eight; ready is
    low half the time, so winners are held while new requesters arrive in front of them."""
    await start(dut)
    seen, held = await run(dut, random.Random(11), 4000, 0.04, 0.5)
    assert len(seen) == N, f"only {len(seen)} of {N} requesters ever won"
    assert held > 500, f"a winner was held in only {held} cycles"


@cocotb.test()
async def dense_requests_match_flat_round_robin(dut):
    """Most requesters ask, ready is mostly high: every requester must win in turn."""
    await start(dut)
    seen, _ = await run(dut, random.Random(12), 2000, 0.7, 0.9)
    assert len(seen) == N, f"only {len(seen)} of {N} requesters ever won"
