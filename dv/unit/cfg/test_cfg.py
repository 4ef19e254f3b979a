"""Configuration unit: register reset values, writes, W1C status, error records, counters, pslverr."""

import random
import re
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

CLK_NS = 10

# Register map, written from the register tables of the interface specification
ID_VALUE = 0x53484E46
RESET_VALUES = {
    0x0000: ID_VALUE,
    0x0004: 0x00000009,
    0x0010: 0x00000403,
    0x0014: 0x00001000,
    0x0018: 0x00000100,
    0x001C: 0x00000010,
    0x0020: 0x00000400,
    0x0024: 0x00000040,
    0x0028: 0x00000000,
    0x0200: 0x00000000,
    0x0400: 0x00000000,
    0x0404: 0x0000003E,
}
# Writable bits of the plain read/write registers
RW_MASKS = {
    0x0010: 0x00000F0F,
    0x0014: 0x0000FFFF,
    0x0018: 0x0000FFFF,
    0x001C: 0x000000FF,
    0x0020: 0x0000FFFF,
    0x0024: 0x0000FFFF,
    0x0028: 0x0000000F,
    0x0200: 0x0000003F,
    0x0404: 0x0000FF3F,
}


def mmap(region, reg):
    return 0x100 + 0x20 * region + 4 * reg


def err(kind, reg):
    return 0x300 + 0x20 * kind + 4 * reg


def evt_sel(counter):
    return 0x500 + 8 * counter


def evt_cnt(counter):
    return 0x504 + 8 * counter


N_ERR_KIND = 6
ERR_REC_W = 56
EVT_CYCLES = 23
N_EVT = 24

# shn_cfg_t, first field at the MSB
CFG_FIELDS = [
    ("dmt_en", 1),
    ("dct_en", 1),
    ("instr_alloc_en", 1),
    ("scrub_en", 1),
    ("scrub_interval", 16),
    ("cg_hold", 4),
    ("starve_thresh", 16),
    ("flush_min_rate", 8),
    ("bw_window", 16),
    ("waygrp_off_req", 4),
    ("pwr_up_delay", 16),
]
REGION_FIELDS = [
    ("valid", 1),
    ("base", 36),
    ("limit", 36),
    ("first_node", 3),
    ("node_cnt_log2", 2),
    ("granule_log2", 3),
]
REGION_W = sum(width for _, width in REGION_FIELDS)


def unpack(value, fields):
    out = {}
    position = sum(width for _, width in fields)
    for name, width in fields:
        position -= width
        out[name] = (value >> position) & ((1 << width) - 1)
    return out


def cfg_fields(dut):
    value = int(dut.cfg_o.value)
    map_bits = 8 * REGION_W
    top = unpack(value >> map_bits, CFG_FIELDS)
    regions = [unpack((value >> (REGION_W * r)) & ((1 << REGION_W) - 1), REGION_FIELDS) for r in range(8)]
    return top, regions


class Apb:
    def __init__(self, dut):
        self.dut = dut

    def idle(self):
        self.dut.psel_i.value = 0
        self.dut.penable_i.value = 0
        self.dut.pwrite_i.value = 0
        self.dut.paddr_i.value = 0
        self.dut.pwdata_i.value = 0
        self.dut.pstrb_i.value = 0
        self.dut.pprot_i.value = 0

    async def transfer(self, addr, write, data=0, strb=0xF):
        dut = self.dut
        dut.psel_i.value = 1
        dut.penable_i.value = 0
        dut.pwrite_i.value = int(write)
        dut.paddr_i.value = addr
        dut.pwdata_i.value = data
        dut.pstrb_i.value = strb if write else 0
        await RisingEdge(dut.clk_i)
        dut.penable_i.value = 1
        waits = 0
        while True:
            await ReadOnly()
            ready = int(dut.pready_o.value)
            rdata = int(dut.prdata_o.value)
            slverr = int(dut.pslverr_o.value)
            await RisingEdge(dut.clk_i)
            if ready:
                break
            waits += 1
            assert waits < 16, "pready never rose"
        self.idle()
        return rdata, slverr, waits

    async def write(self, addr, data, strb=0xF, expect_err=0):
        _, slverr, _ = await self.transfer(addr, True, data, strb)
        assert slverr == expect_err, f"write 0x{addr:04x}: pslverr {slverr}, expected {expect_err}"

    async def read(self, addr, expect_err=0):
        rdata, slverr, _ = await self.transfer(addr, False)
        assert slverr == expect_err, f"read 0x{addr:04x}: pslverr {slverr}, expected {expect_err}"
        return rdata


class PartitionTable:
    """The partitioning unit's table as the configuration port sees it."""

    def __init__(self, dut, ways_reset, limit_reset):
        self.dut = dut
        self.way_mask = [ways_reset] * 64
        self.limit = [limit_reset] * 64
        self.bw_limit = [0] * 64
        self.occupancy = [random.randrange(0, 1 << 15) for _ in range(64)]
        self.writes = []

    def drive(self):
        idx = int(self.dut.part_rd_idx_o.value)
        self.dut.part_rd_way_mask_i.value = self.way_mask[idx]
        self.dut.part_rd_limit_i.value = self.limit[idx]
        self.dut.part_rd_bw_limit_i.value = self.bw_limit[idx]
        self.dut.part_rd_occupancy_i.value = self.occupancy[idx]

    async def run(self):
        while True:
            await FallingEdge(self.dut.clk_i)
            self.drive()
            write = None
            if int(self.dut.part_wr_valid_o.value):
                raw = int(self.dut.part_wr_o.value)
                write = ((raw >> 34) & 0x3F, (raw >> 32) & 0x3, raw & 0xFFFFFFFF)
            await RisingEdge(self.dut.clk_i)
            if write:
                self.writes.append(write)
                idx, field, data = write
                if field == 0:
                    self.way_mask[idx] = data & 0xFFFF
                elif field == 1:
                    self.limit[idx] = data
                elif field == 2:
                    self.bw_limit[idx] = data


class GatedClock:
    """The unit's clock behind its gate: it stays low while the gate is closed."""

    def __init__(self, dut):
        self.dut = dut
        self.open = True

    async def run(self):
        while True:
            self.dut.clk_i.value = 0
            await Timer(CLK_NS / 2, unit="ns")
            if self.open:
                self.dut.clk_i.value = 1
            await Timer(CLK_NS / 2, unit="ns")


async def start(dut, node_id=0x2A, clock=None):
    if clock is None:
        cocotb.start_soon(Clock(dut.clk_i, CLK_NS, unit="ns").start())
    else:
        cocotb.start_soon(clock.run())
    apb = Apb(dut)
    apb.idle()
    dut.node_id_i.value = node_id
    dut.pwr_status_i.value = 0
    dut.grp_off_i.value = 0
    dut.init_done_i.value = 0
    dut.err_valid_i.value = 0
    dut.err_rec_i.value = 0
    dut.evt_i.value = 0
    dut.part_rd_way_mask_i.value = 0
    dut.part_rd_limit_i.value = 0
    dut.part_rd_bw_limit_i.value = 0
    dut.part_rd_occupancy_i.value = 0
    dut.rst_ni.value = 0
    await Timer(3 * CLK_NS, unit="ns")
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    return apb


async def report_error(dut, kind, addr, info):
    """One error report of a kind, held for one cycle."""
    rec = (addr << 8) | info
    await FallingEdge(dut.clk_i)
    dut.err_rec_i.value = rec << (ERR_REC_W * kind)
    dut.err_valid_i.value = 1 << kind
    await FallingEdge(dut.clk_i)
    dut.err_valid_i.value = 0
    dut.err_rec_i.value = 0


async def settle(dut, cycles=3):
    for _ in range(cycles):
        await RisingEdge(dut.clk_i)


@cocotb.test()
async def test_reset_values(dut):
    """Every register reads its reset value, and cfg_o carries the same values."""
    apb = await start(dut)
    for addr, value in RESET_VALUES.items():
        got = await apb.read(addr)
        assert got == value, f"0x{addr:04x}: read 0x{got:08x}, reset value 0x{value:08x}"

    assert await apb.read(0x0008) == 0x2A
    sizes = await apb.read(0x000C)
    assert sizes & 0x1F in (11, 6), f"SLC set bits {sizes & 0x1F}"
    assert (sizes >> 16) & 0x1F == 16 and (sizes >> 24) & 0x7F == 64

    # Region 0 maps the whole address space to node 0, the others are invalid
    assert await apb.read(mmap(0, 0)) == 0
    assert await apb.read(mmap(0, 1)) == 0
    assert await apb.read(mmap(0, 2)) == 0xFFFFF000
    assert await apb.read(mmap(0, 3)) == 0x0000FFFF
    assert await apb.read(mmap(0, 4)) == 0x00000001
    for region in range(1, 8):
        for reg in range(5):
            assert await apb.read(mmap(region, reg)) == 0

    for kind in range(N_ERR_KIND):
        for reg in range(5):
            assert await apb.read(err(kind, reg)) == 0
    for counter in range(8):
        assert await apb.read(evt_sel(counter)) == 0
        assert await apb.read(evt_cnt(counter)) == 0

    top, regions = cfg_fields(dut)
    assert top == {
        "dmt_en": 1,
        "dct_en": 1,
        "instr_alloc_en": 0,
        "scrub_en": 0,
        "scrub_interval": 0x1000,
        "cg_hold": 4,
        "starve_thresh": 0x100,
        "flush_min_rate": 0x10,
        "bw_window": 0x400,
        "waygrp_off_req": 0,
        "pwr_up_delay": 0x40,
    }, top
    assert regions[0] == {
        "valid": 1,
        "base": 0,
        "limit": (1 << 36) - 1,
        "first_node": 0,
        "node_cnt_log2": 0,
        "granule_log2": 0,
    }
    assert all(region["valid"] == 0 for region in regions[1:])
    assert int(dut.irq_err_o.value) == 0 and int(dut.irq_evt_o.value) == 0


@cocotb.test()
async def test_reset_and_first_cycle(dut):
    """pready is low during reset, and a transfer set up in the first cycle after reset completes."""
    cocotb.start_soon(Clock(dut.clk_i, CLK_NS, unit="ns").start())
    apb = Apb(dut)
    apb.idle()
    dut.node_id_i.value = 1
    dut.err_valid_i.value = 0
    dut.evt_i.value = 0
    dut.rst_ni.value = 0
    await Timer(1, unit="ns")
    dut.psel_i.value = 1
    dut.penable_i.value = 0
    dut.pwrite_i.value = 1
    dut.paddr_i.value = 0x0018
    dut.pwdata_i.value = 0x1234
    dut.pstrb_i.value = 0xF
    await RisingEdge(dut.clk_i)
    dut.penable_i.value = 1
    for _ in range(3):
        await ReadOnly()
        assert int(dut.pready_o.value) == 0, "pready high in reset"
        await RisingEdge(dut.clk_i)
    apb.idle()
    await FallingEdge(dut.clk_i)
    assert (cfg_fields(dut)[0])["starve_thresh"] == 0x100, "write landed during reset"

    # Release reset, then set up a write in the first cycle
    dut.rst_ni.value = 1
    await RisingEdge(dut.clk_i)
    _, slverr, waits = await apb.transfer(0x0018, True, 0x0BEE)
    assert slverr == 0 and waits == 0, f"first transfer: pslverr {slverr}, {waits} wait states"
    assert await apb.read(0x0018) == 0x0BEE
    assert cfg_fields(dut)[0]["starve_thresh"] == 0x0BEE


@cocotb.test()
async def test_read_write(dut):
    """Read/write registers keep their writable bits, honour byte strobes and drive cfg_o."""
    apb = await start(dut)
    rng = random.Random(11)
    for addr, mask in RW_MASKS.items():
        for _ in range(4):
            value = rng.getrandbits(32)
            await apb.write(addr, value)
            got = await apb.read(addr)
            assert got == value & mask, f"0x{addr:04x}: wrote 0x{value:08x}, read 0x{got:08x}"

    # Byte strobes: only lane 1 of CTRL changes (cg_hold)
    await apb.write(0x0010, 0x00000003)
    await apb.write(0x0010, 0xFFFFF7FC, strb=0x2)
    assert await apb.read(0x0010) == 0x00000703
    await settle(dut, 1)
    top, _ = cfg_fields(dut)
    assert (top["dmt_en"], top["dct_en"], top["cg_hold"]) == (1, 1, 7)

    await apb.write(0x0010, 0x0000000C)
    await apb.write(0x0014, 0x0000ABCD)
    await apb.write(0x0028, 0x00000005)
    await settle(dut, 1)
    top, _ = cfg_fields(dut)
    assert top["dmt_en"] == 0 and top["dct_en"] == 0
    assert top["instr_alloc_en"] == 1 and top["scrub_en"] == 1
    assert top["scrub_interval"] == 0xABCD and top["waygrp_off_req"] == 5

    # Read-only registers ignore writes without an error
    await apb.write(0x0000, 0)
    assert await apb.read(0x0000) == ID_VALUE
    await apb.write(0x0008, 0)
    assert await apb.read(0x0008) == 0x2A

    # Status inputs
    dut.grp_off_i.value = 0x9
    dut.pwr_status_i.value = 0x6
    dut.init_done_i.value = 1
    assert await apb.read(0x002C) == 0x69
    assert await apb.read(0x0030) == 1


@cocotb.test()
async def test_memory_map(dut):
    """Region registers reach cfg_o; granule codes past 4 KiB read back as 4 KiB."""
    apb = await start(dut)
    rng = random.Random(5)
    expect = []
    for region in range(8):
        base = rng.getrandbits(36)
        limit = rng.getrandbits(36)
        first, count, granule = rng.randrange(8), rng.randrange(4), rng.randrange(8)
        valid = rng.randrange(2)
        await apb.write(mmap(region, 0), (base & 0xFFFFF) << 12 | rng.getrandbits(12))
        await apb.write(mmap(region, 1), base >> 20 | rng.getrandbits(16) << 16)
        await apb.write(mmap(region, 2), (limit & 0xFFFFF) << 12)
        await apb.write(mmap(region, 3), limit >> 20)
        await apb.write(mmap(region, 4), valid | first << 4 | count << 8 | granule << 12 | 0xFFFF0000)
        expect.append(
            {
                "valid": valid,
                "base": base,
                "limit": limit,
                "first_node": first,
                "node_cnt_log2": count,
                "granule_log2": min(granule, 4),
            }
        )
    await settle(dut, 1)
    _, regions = cfg_fields(dut)
    assert regions == expect
    for region in range(8):
        ctrl = await apb.read(mmap(region, 4))
        e = expect[region]
        assert ctrl == e["valid"] | e["first_node"] << 4 | e["node_cnt_log2"] << 8 | e["granule_log2"] << 12
        assert await apb.read(mmap(region, 0)) == (e["base"] & 0xFFFFF) << 12
        assert await apb.read(mmap(region, 1)) == e["base"] >> 20


@cocotb.test()
async def test_partition_window(dut):
    """The window writes one field of the selected entry and reads the entry back."""
    apb = await start(dut)
    table = PartitionTable(dut, 0xFFFF, 0x8000)
    cocotb.start_soon(table.run())

    await apb.write(0x0200, 0x7F)
    assert await apb.read(0x0200) == 0x3F
    assert await apb.read(0x0204) == 0xFFFF
    assert await apb.read(0x0210) == table.occupancy[0x3F]

    await apb.write(0x0204, 0x00F0)
    await apb.write(0x0208, 0x1234)
    await apb.write(0x020C, 0x55)
    await settle(dut, 1)
    assert table.writes == [(0x3F, 0, 0x00F0), (0x3F, 1, 0x1234), (0x3F, 2, 0x55)]
    assert await apb.read(0x0204) == 0x00F0
    assert await apb.read(0x0208) == 0x1234
    assert await apb.read(0x020C) == 0x55

    # A partial write merges with the entry read back
    await apb.write(0x0208, 0xAB000000 | 0x00CD00, strb=0x2)
    await settle(dut, 1)
    assert table.writes[-1] == (0x3F, 1, 0xCD34)

    await apb.write(0x0200, 3)
    assert await apb.read(0x0208) == 0x8000
    assert await apb.read(0x0210) == table.occupancy[3]

    # Occupancy is read-only: no table write
    count = len(table.writes)
    await apb.write(0x0210, 0)
    await settle(dut, 1)
    assert len(table.writes) == count


@cocotb.test()
async def test_pslverr(dut):
    """Unmapped addresses answer pslverr, read zero and change nothing."""
    apb = await start(dut)
    holes = [0x0034, 0x00FC, 0x0114, 0x0118, 0x01FC, 0x0214, 0x02FC, 0x0314, 0x03B4, 0x03C0, 0x03FC,
             0x0408, 0x04FC, 0x0540, 0x0600, 0x8000, 0xFFFC]
    for addr in holes:
        assert await apb.read(addr, expect_err=1) == 0
        await apb.write(addr, 0xFFFFFFFF, expect_err=1)
    for addr, value in RESET_VALUES.items():
        assert await apb.read(addr) == value
    # The two low address bits are ignored
    assert await apb.read(0x0003) == ID_VALUE


@cocotb.test()
async def test_error_records(dut):
    """The first error is captured, later ones count and set overflow, W1C clears."""
    apb = await start(dut)
    for kind in range(N_ERR_KIND):
        addr = random.getrandbits(48)
        await report_error(dut, kind, addr, 0x40 + kind)
        await settle(dut)
        assert await apb.read(err(kind, 0)) == 0x1
        assert await apb.read(err(kind, 1)) == 1
        assert await apb.read(err(kind, 2)) == addr & 0xFFFFFFFF
        assert await apb.read(err(kind, 3)) == addr >> 32
        assert await apb.read(err(kind, 4)) == 0x40 + kind
        assert (await apb.read(0x0400)) & 0x3F == (1 << (kind + 1)) - 1

        # A second error keeps the record and sets overflow
        await report_error(dut, kind, 0x123456789, 0x99)
        await settle(dut)
        assert await apb.read(err(kind, 0)) == 0x3
        assert await apb.read(err(kind, 1)) == 2
        assert await apb.read(err(kind, 2)) == addr & 0xFFFFFFFF

        # W1C of valid alone, then overflow; a write to the count clears it
        await apb.write(err(kind, 0), 0x1)
        assert await apb.read(err(kind, 0)) == 0x2
        await apb.write(err(kind, 0), 0x2)
        assert await apb.read(err(kind, 0)) == 0x0
        await apb.write(err(kind, 1), 0x1234)
        assert await apb.read(err(kind, 1)) == 0

        # A new error after the clear is captured
        await report_error(dut, kind, 0xABCDEF, 0x07)
        await settle(dut)
        assert await apb.read(err(kind, 0)) == 0x1
        assert await apb.read(err(kind, 2)) == 0xABCDEF
        assert await apb.read(err(kind, 4)) == 0x07


@cocotb.test()
async def test_interrupts(dut):
    """IRQ_STATUS sets on every report, clears by W1C; irq_err_o follows the enables."""
    apb = await start(dut)
    # Corrected errors are not enabled after reset
    await report_error(dut, 0, 0x40, 0x11)
    await settle(dut)
    assert await apb.read(0x0400) == 0x1
    assert int(dut.irq_err_o.value) == 0
    await apb.write(0x0404, 0x1F)
    await settle(dut, 1)
    assert int(dut.irq_err_o.value) == 1
    await apb.write(0x0400, 0x1)
    assert await apb.read(0x0400) == 0
    await settle(dut, 1)
    assert int(dut.irq_err_o.value) == 0

    # Uncorrected error raises the interrupt with the reset enables
    await apb.write(0x0404, 0x3E)
    await report_error(dut, 1, 0x80, 0x22)
    await settle(dut)
    assert int(dut.irq_err_o.value) == 1
    assert int(dut.irq_evt_o.value) == 0
    await apb.write(0x0400, 0xFFFFFFFF)
    await settle(dut, 1)
    assert int(dut.irq_err_o.value) == 0
    assert await apb.read(0x0400) == 0


@cocotb.test()
async def test_event_counters(dut):
    """Counters count the selected event; a wrap sets the overflow status and interrupt."""
    apb = await start(dut)
    rng = random.Random(3)
    selects = [1, 2, 9, 12, 17, 22, 40, EVT_CYCLES]
    for counter, select in enumerate(selects):
        await apb.write(evt_sel(counter), select)
        assert await apb.read(evt_sel(counter)) == select
        await apb.write(evt_cnt(counter), 0)

    # Random event pulses for a fixed number of cycles, counted here
    expected = [0] * 8
    await FallingEdge(dut.clk_i)
    for cycle in range(200):
        bits = rng.getrandbits(N_EVT - 1) & ~1
        dut.evt_i.value = bits | (1 << EVT_CYCLES)
        for counter, select in enumerate(selects[:-1]):
            if select < N_EVT and (bits >> select) & 1:
                expected[counter] += 1
        await FallingEdge(dut.clk_i)
    dut.evt_i.value = 1 << EVT_CYCLES
    await settle(dut)
    for counter in range(7):
        got = await apb.read(evt_cnt(counter))
        assert got == expected[counter], f"counter {counter}: {got}, expected {expected[counter]}"
    cycles_start = await apb.read(evt_cnt(7))
    await settle(dut, 10)
    cycles_end = await apb.read(evt_cnt(7))
    # From one access phase to the next: its end, ten cycles, the next setup
    assert cycles_end - cycles_start == 12, (cycles_start, cycles_end)
    assert int(dut.keep_clock_o.value) == 1, "a cycle counter must keep the clock running"
    await settle(dut, 3)
    assert int(dut.busy_o.value) == 0, "a cycle counter alone makes the unit busy, so the node would deny"

    # Overflow of counter 2
    await apb.write(evt_cnt(2), 0xFFFFFFFE)
    await FallingEdge(dut.clk_i)
    for _ in range(3):
        dut.evt_i.value = (1 << 9) | (1 << EVT_CYCLES)
        await FallingEdge(dut.clk_i)
    dut.evt_i.value = 1 << EVT_CYCLES
    await settle(dut)
    assert await apb.read(evt_cnt(2)) == 1
    assert await apb.read(0x0400) == 1 << (8 + 2)
    assert int(dut.irq_evt_o.value) == 0, "overflow interrupts are disabled after reset"
    await apb.write(0x0404, 0xFF00)
    await settle(dut, 1)
    assert int(dut.irq_evt_o.value) == 1
    assert int(dut.irq_err_o.value) == 0
    await apb.write(0x0400, 1 << 10)
    await settle(dut, 1)
    assert int(dut.irq_evt_o.value) == 0


async def peek(dut, addr):
    """A register's value from the combinational read path, with no clock edge in between."""
    dut.psel_i.value = 1
    dut.penable_i.value = 1
    dut.pwrite_i.value = 0
    dut.paddr_i.value = addr
    await Timer(1, unit="ns")
    value = int(dut.prdata_o.value)
    Apb(dut).idle()
    await Timer(1, unit="ns")
    return value


@cocotb.test()
async def test_cycle_count_before_stop(dut):
    """The node's stop lowers the cycle event at the edge that closes the unit's clock. The last
    running cycle has counted by then, so the APB accesses while stopped, which open the clock,
    change nothing, and counting goes on after the exit."""
    clock = GatedClock(dut)
    apb = await start(dut, clock=clock)
    dut.evt_i.value = 1 << EVT_CYCLES
    await apb.write(evt_sel(0), EVT_CYCLES)
    await settle(dut, 10)

    # Stop, then an APB access while stopped
    await RisingEdge(dut.clk_i)
    dut.evt_i.value = 0
    clock.open = False
    await Timer(2 * CLK_NS, unit="ns")
    at_stop = await peek(dut, evt_cnt(0))
    clock.open = True
    assert await apb.read(0x0000) == ID_VALUE
    clock.open = False
    await Timer(2 * CLK_NS, unit="ns")
    after_access = await peek(dut, evt_cnt(0))
    assert after_access == at_stop, f"EVT_CNT0 went from {at_stop} to {after_access} over an APB access while stopped"

    # Exit
    clock.open = True
    await RisingEdge(dut.clk_i)
    dut.evt_i.value = 1 << EVT_CYCLES
    await settle(dut, 20)
    after = await apb.read(evt_cnt(0))
    assert 20 <= after - at_stop <= 24, f"EVT_CNT0 went from {at_stop} to {after} over 20 running cycles"


@cocotb.test()
async def test_busy(dut):
    """The unit is idle without APB traffic, events, errors or a cycle counter."""
    apb = await start(dut)
    dut.evt_i.value = 1 << EVT_CYCLES
    await settle(dut, 3)
    await ReadOnly()
    assert int(dut.busy_o.value) == 0
    await RisingEdge(dut.clk_i)
    await apb.read(0x0000)
    dut.evt_i.value = (1 << EVT_CYCLES) | (1 << 1)
    await RisingEdge(dut.clk_i)
    dut.evt_i.value = 1 << EVT_CYCLES
    await ReadOnly()
    assert int(dut.busy_o.value) == 1
    await settle(dut, 2)
    await ReadOnly()
    assert int(dut.busy_o.value) == 0


def header_values():
    header = Path(__file__).resolve().parents[3] / "include" / "shn_hnf_regs.h"
    values = {}
    for name, value in re.findall(r"#define\s+(SHN_\w+)\s+(0x[0-9A-Fa-f]+|\d+)u?\b", header.read_text()):
        values[name] = int(value, 0)
    return values


@cocotb.test()
async def test_header_matches_map(dut):
    """The software header gives the same offsets, masks and reset values as the register tables."""
    await start(dut)
    values = header_values()
    expect = {
        "SHN_ID": 0x0000, "SHN_ID_VALUE": ID_VALUE, "SHN_VERSION": 0x0004, "SHN_NODE": 0x0008,
        "SHN_SIZES": 0x000C, "SHN_CTRL": 0x0010, "SHN_SCRUB_INTERVAL": 0x0014,
        "SHN_STARVE_THRESH": 0x0018, "SHN_FLUSH_RATE": 0x001C, "SHN_BW_WINDOW": 0x0020,
        "SHN_PWR_UP_DELAY": 0x0024, "SHN_WAYGRP_CTRL": 0x0028, "SHN_WAYGRP_STATUS": 0x002C,
        "SHN_STATUS": 0x0030, "SHN_PART_SEL": 0x0200, "SHN_PART_WAY_MASK": 0x0204,
        "SHN_PART_CAP_LIMIT": 0x0208, "SHN_PART_BW_LIMIT": 0x020C, "SHN_PART_OCCUPANCY": 0x0210,
        "SHN_IRQ_STATUS": 0x0400, "SHN_IRQ_ENABLE": 0x0404, "SHN_IRQ_ENABLE_RESET": 0x3E,
        "SHN_IRQ_ERR_MASK": 0x3F, "SHN_ERR_KINDS": N_ERR_KIND, "SHN_ERR_LINK": 5,
        "SHN_LERR_CHANNEL_MASK": 0x1F, "SHN_LERR_RSP_OUT": 0x01, "SHN_LERR_SNP_OUT": 0x02,
        "SHN_LERR_DAT_OUT": 0x04, "SHN_LERR_MEM_REQ": 0x08, "SHN_LERR_MEM_DAT_OUT": 0x10,
        "SHN_LERR_READ": 0x20, "SHN_LERR_WRITE": 0x40, "SHN_LERR_TRACKER": 0x80,
        "SHN_LERR_NODE_MASK": 0xFF,
        "SHN_CTRL_DMT_EN": 0x1, "SHN_CTRL_DCT_EN": 0x2, "SHN_CTRL_INSTR_ALLOC_EN": 0x4,
        "SHN_CTRL_SCRUB_EN": 0x8, "SHN_CTRL_CG_HOLD_MASK": 0xF00, "SHN_EVT_CYCLES": EVT_CYCLES,
        "SHN_ERR_STATUS_VALID": 0x1, "SHN_ERR_STATUS_OVERFLOW": 0x2,
    }
    for name, value in expect.items():
        assert values.get(name) == value, f"{name}: header {values.get(name)}, table {value:#x}"
    for addr, mask in RW_MASKS.items():
        assert addr in values.values(), f"register 0x{addr:04x} is missing from the header"

    # The indexed blocks are macros of the index
    text = (Path(__file__).resolve().parents[3] / "include" / "shn_hnf_regs.h").read_text()
    assert "#define SHN_MMAP(r)               (0x0100u + 0x20u * (r))" in text
    assert "#define SHN_ERR(k)                (0x0300u + 0x20u * (k))" in text
    assert "#define SHN_EVT_SEL(c)            (0x0500u + 0x08u * (c))" in text
    assert "#define SHN_EVT_CNT(c)            (0x0504u + 0x08u * (c))" in text


@cocotb.test()
async def test_version(dut):
    """VERSION reads 0.9 over APB, the value the software header gives."""
    apb = await start(dut)
    values = header_values()
    data = await apb.read(values["SHN_VERSION"])
    assert data == values["SHN_VERSION_VALUE"], f"VERSION {data:#010x}, header {values['SHN_VERSION_VALUE']:#010x}"

    major = (data & values["SHN_VERSION_MAJOR_MASK"]) >> values["SHN_VERSION_MAJOR_SHIFT"]
    minor = data & values["SHN_VERSION_MINOR_MASK"]
    assert (major, minor) == (0, 9), f"VERSION reads {major}.{minor}"
    assert data & ~(values["SHN_VERSION_MAJOR_MASK"] | values["SHN_VERSION_MINOR_MASK"]) == 0


async def write_with_side_input(dut, addr, data, inputs):
    """An APB write whose setup cycle also drives an input, so that its registered copy meets the
    access cycle."""
    await FallingEdge(dut.clk_i)
    dut.psel_i.value = 1
    dut.penable_i.value = 0
    dut.pwrite_i.value = 1
    dut.paddr_i.value = addr
    dut.pwdata_i.value = data
    dut.pstrb_i.value = 0xF
    for name, word in inputs.items():
        getattr(dut, name).value = word
    await FallingEdge(dut.clk_i)
    dut.penable_i.value = 1
    for name in inputs:
        getattr(dut, name).value = 0
    await FallingEdge(dut.clk_i)
    Apb(dut).idle()


@cocotb.test()
async def test_same_cycle_rules(dut):
    """A report wins over a clear, a counter write wins over an event, and granules saturate."""
    apb = await start(dut)

    # Report arrives in the cycle VALID is cleared: the new record is captured
    await report_error(dut, 3, 0x1000, 0x11)
    await settle(dut)
    assert await apb.read(err(3, 0)) == 0x1
    await write_with_side_input(dut, err(3, 0), 0x1,
                                {"err_valid_i": 1 << 3, "err_rec_i": ((0x2040 << 8) | 0x22) << (ERR_REC_W * 3)})
    await settle(dut)
    assert await apb.read(err(3, 0)) == 0x1, "record not re-armed by the report"
    assert await apb.read(err(3, 2)) == 0x2040
    assert await apb.read(err(3, 4)) == 0x22
    assert await apb.read(err(3, 1)) == 2

    # An event in the cycle of a counter write is not counted and cannot wrap
    await apb.write(evt_sel(4), 5)
    await apb.write(evt_cnt(4), 0xFFFFFFFF)
    await write_with_side_input(dut, evt_cnt(4), 0x1234, {"evt_i": 1 << 5})
    await settle(dut)
    assert await apb.read(evt_cnt(4)) == 0x1234
    assert (await apb.read(0x0400)) & (1 << (8 + 4)) == 0, "wrap flagged for an event the write replaced"

    # Granule codes 5 to 7 are stored as 4 KiB
    for granule in (5, 6, 7):
        await apb.write(mmap(2, 4), granule << 12 | 1)
        assert await apb.read(mmap(2, 4)) == 4 << 12 | 1
