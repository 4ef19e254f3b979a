"""Inbound link buffer: link-up, the full set of credits, and flits beyond the credits."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

DEPTH = 8


async def start(dut):
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    dut.rst_ni.value = 0
    dut.enable_i.value = 0
    dut.partner_down_i.value = 0
    dut.flitpend_i.value = 0
    dut.flitv_i.value = 0
    dut.flit_i.value = 0
    dut.out_ready_i.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await RisingEdge(dut.clk_i)


async def collect_credits(dut, limit=40):
    """Cycles of link-up and the credits returned in them."""
    credits = 0
    for _ in range(limit):
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        credits += int(dut.lcrdv_o.value)
    return credits


@cocotb.test()
async def full_credits_after_link_up(dut):
    await start(dut)
    await FallingEdge(dut.clk_i)
    assert int(dut.lnkup_o.value) == 0, "link-up high before enable"
    assert await collect_credits(dut, 10) == 0, "credit returned before link-up"
    await FallingEdge(dut.clk_i)
    dut.enable_i.value = 1
    credits = await collect_credits(dut)
    assert credits == DEPTH, f"{credits} credits after link-up, expected {DEPTH}"
    assert int(dut.lnkup_o.value) == 1


@cocotb.test()
async def flit_beyond_credits_is_dropped_and_flagged(dut):
    """Eight flits fill the buffer; a ninth, sent without a credit, is flagged and not kept."""
    await start(dut)
    await FallingEdge(dut.clk_i)
    dut.enable_i.value = 1
    assert await collect_credits(dut) == DEPTH
    errors = 0
    for index in range(DEPTH + 1):
        await FallingEdge(dut.clk_i)
        dut.flitpend_i.value = 1
        dut.flitv_i.value = 1
        dut.flit_i.value = index & 1
        await ReadOnly()
        errors += int(dut.err_overflow_o.value)
        if index < DEPTH:
            assert int(dut.err_overflow_o.value) == 0, f"flit {index} within the credits flagged"
    assert errors == 1, f"{errors} overflow flags for one flit beyond the credits"
    await FallingEdge(dut.clk_i)
    dut.flitv_i.value = 0
    dut.flitpend_i.value = 0
    dut.out_ready_i.value = 1
    delivered = 0
    for _ in range(20):
        await ReadOnly()
        delivered += int(dut.out_valid_o.value)
        await RisingEdge(dut.clk_i)
    assert delivered == DEPTH, f"{delivered} flits delivered, expected the {DEPTH} sent with credits"


@cocotb.test()
async def random_flow_keeps_order(dut):
    """A sender that keeps to its credits and a reader with random ready: every flit, in order."""
    random.seed(31)
    await start(dut)
    await FallingEdge(dut.clk_i)
    dut.enable_i.value = 1
    credits = 0
    sent = []
    received = []
    for cycle in range(3000):
        await FallingEdge(dut.clk_i)
        burst = (cycle // 200) % 3
        send = credits > 0 and random.random() < (0.9, 0.5, 0.2)[burst] and len(sent) < 1500
        bit = random.getrandbits(1)
        dut.flitv_i.value = int(send)
        dut.flitpend_i.value = int(send)
        dut.flit_i.value = bit
        dut.out_ready_i.value = int(random.random() < (0.3, 0.6, 0.95)[burst])
        await ReadOnly()
        assert int(dut.err_overflow_o.value) == 0, f"cycle {cycle}: flit within its credits flagged"
        if send:
            sent.append(bit)
            credits -= 1
        credits += int(dut.lcrdv_o.value)
        if int(dut.out_valid_o.value) and int(dut.out_ready_i.value):
            received.append(int(dut.out_flit_o.value))
    assert len(sent) > 1000
    assert received == sent[:len(received)], "flits out of order, lost or repeated"
    assert len(sent) - len(received) <= DEPTH


@cocotb.test()
async def partner_reset_relinks_after_drain(dut):
    """A partner's reset drops link-up at once; the kept flits drain, then 8 fresh credits follow."""
    await start(dut)
    await FallingEdge(dut.clk_i)
    dut.enable_i.value = 1
    assert await collect_credits(dut) == DEPTH
    for bit in (1, 0, 1):
        await FallingEdge(dut.clk_i)
        dut.flitpend_i.value = 1
        dut.flitv_i.value = 1
        dut.flit_i.value = bit
    await FallingEdge(dut.clk_i)
    dut.flitv_i.value = 0
    dut.flitpend_i.value = 0

    # The partner is down for four cycles; link-up follows it a cycle later
    dut.partner_down_i.value = 1
    await ReadOnly()
    assert int(dut.lnkup_o.value) == 1, "link-up fell in the cycle of the partner's fall"
    await FallingEdge(dut.clk_i)
    assert int(dut.lnkup_o.value) == 0, "link-up still high the cycle after the partner's fall"
    dut.flitpend_i.value = 1
    dut.flitv_i.value = 1
    dut.flit_i.value = 0
    await ReadOnly()
    assert int(dut.err_overflow_o.value) == 1, "flit while link-up is low not flagged"
    await FallingEdge(dut.clk_i)
    dut.flitv_i.value = 0
    dut.flitpend_i.value = 0
    for _ in range(2):
        await FallingEdge(dut.clk_i)
    dut.partner_down_i.value = 0

    # Still three flits kept, so link-up waits for the reader
    for _ in range(5):
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        assert int(dut.lnkup_o.value) == 0, "link-up rose with flits still in the buffer"
        assert int(dut.lcrdv_o.value) == 0, "credit returned while the link is down"
    await FallingEdge(dut.clk_i)
    dut.out_ready_i.value = 1
    received = []
    rise = None
    credits = 0
    for cycle in range(30):
        await ReadOnly()
        if int(dut.out_valid_o.value):
            received.append(int(dut.out_flit_o.value))
        if int(dut.lnkup_o.value) and rise is None:
            rise = cycle
        credits += int(dut.lcrdv_o.value)
        if not int(dut.lnkup_o.value):
            assert int(dut.lcrdv_o.value) == 0, "credit returned while the link is down"
        await RisingEdge(dut.clk_i)
    assert received == [1, 0, 1], f"kept flits {received}, expected [1, 0, 1]"
    assert rise == 4, f"link-up rose {rise} cycles after the reader started, expected 4"
    assert credits == DEPTH, f"{credits} credits after the relink, expected {DEPTH}"
