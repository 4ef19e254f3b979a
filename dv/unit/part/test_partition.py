"""Partition table: reset values, writes, lookup at the capacity limit, occupancy, bandwidth windows."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from shn_pkg import load

PKG = load()
P = PKG.params
CFG = PKG.structs["shn_cfg_t"]
WR = PKG.structs["shn_part_wr_t"]
INFO = PKG.structs["shn_part_info_t"]
N_PART = P["N_PART"]
LINES = P["SLC_SETS"] * P["SLC_WAYS"]
FIELD_WAY_MASK, FIELD_CAP_LIMIT, FIELD_BW_LIMIT = 0, 1, 2


class Table:
    """Reference partition table, written from the register and partition descriptions."""

    def __init__(self, window):
        self.way_mask = [0xFFFF] * N_PART
        self.cap = [LINES] * N_PART
        self.bw_limit = [0] * N_PART
        self.occupancy = [0] * N_PART
        self.sent = [0] * N_PART
        self.window = window
        self.age = 0
        # The node counts requests one cycle late, so its flags compare the counts of a cycle
        # before with the limits of now
        self.sent_seen = [0] * N_PART

    def over(self, part):
        return int(self.bw_limit[part] != 0 and self.sent_seen[part] >= self.bw_limit[part])

    def clock(self, write, inc, dec, events):
        self.sent_seen = list(self.sent)
        if write is not None:
            idx, field, data = write
            if field == FIELD_WAY_MASK:
                self.way_mask[idx] = data & 0xFFFF
            elif field == FIELD_CAP_LIMIT:
                self.cap[idx] = data
            elif field == FIELD_BW_LIMIT:
                self.bw_limit[idx] = data
        if inc is not None:
            self.occupancy[inc] += 1
        if dec is not None:
            self.occupancy[dec] -= 1
        if self.age == max(self.window, 1) - 1 or self.window == 0:
            self.age = 0
            self.sent = [0] * N_PART
        else:
            self.age += 1
        for part in events:
            self.sent[part] += 1


async def start(dut, window):
    cocotb.start_soon(Clock(dut.clk_i, 2500, unit="ps").start())
    dut.rst_ni.value = 0
    dut.cfg_i.value = CFG.pack(bw_window=window)
    dut.wr_valid_i.value = 0
    dut.wr_i.value = 0
    dut.rd_idx_i.value = 0
    dut.lk_id_i.value = 0
    dut.inc_valid_i.value = 0
    dut.inc_id_i.value = 0
    dut.dec_valid_i.value = 0
    dut.dec_id_i.value = 0
    dut.bw_evt_valid_i.value = 0
    dut.bw_evt_part_i.value = 0
    await ClockCycles(dut.clk_i, 3)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    table = Table(window)
    # The window counter runs from the first edge after reset, one edge before the first step
    table.clock(None, None, None, ())
    return table


async def step(dut, table, write=None, inc=None, dec=None, events=(), rd=0, lk=0):
    """Drive one cycle, check every output against the table, then let the table take the edge."""
    await FallingEdge(dut.clk_i)
    dut.wr_valid_i.value = int(write is not None)
    if write is not None:
        dut.wr_i.value = WR.pack(idx=write[0], field=write[1], data=write[2])
    dut.inc_valid_i.value = int(inc is not None)
    dut.inc_id_i.value = inc or 0
    dut.dec_valid_i.value = int(dec is not None)
    dut.dec_id_i.value = dec or 0
    dut.bw_evt_valid_i.value = sum(1 << i for i in range(len(events)))
    dut.bw_evt_part_i.value = sum(part << (6 * i) for i, part in enumerate(events))
    dut.rd_idx_i.value = rd
    dut.lk_id_i.value = lk
    await ReadOnly()
    assert int(dut.rd_way_mask_o.value) == table.way_mask[rd]
    assert int(dut.rd_limit_o.value) == table.cap[rd]
    assert int(dut.rd_bw_limit_o.value) == table.bw_limit[rd]
    assert int(dut.rd_occupancy_o.value) == table.occupancy[rd], \
        f"occupancy of {rd}: {int(dut.rd_occupancy_o.value)}, model {table.occupancy[rd]}"
    info = INFO.unpack(dut.lk_info_o.value)
    assert info["way_mask"] == table.way_mask[lk]
    assert info["at_limit"] == int(table.occupancy[lk] >= table.cap[lk])
    over = int(dut.bw_over_o.value)
    for part in range(N_PART):
        assert (over >> part) & 1 == table.over(part), \
            f"bw_over[{part}] = {(over >> part) & 1}, model sent {table.sent_seen[part]}"
    table.clock(write, inc, dec, events)


@cocotb.test()
async def reset_values(dut):
    """Every entry starts with all ways, a limit of every SLC line, no bandwidth limit, nothing held."""
    table = await start(dut, 1024)
    for part in range(N_PART):
        await step(dut, table, rd=part, lk=part)


@cocotb.test()
async def random_table_traffic(dut):
    """Random writes, lookups, allocations and evictions, with occupancy pushed past small limits."""
    random.seed(7)
    window = 64
    table = await start(dut, window)
    hot = [1, 2, 40, 63]
    at_limit_seen = 0
    for _ in range(6000):
        write = None
        if random.random() < 0.05:
            field = random.choice((FIELD_WAY_MASK, FIELD_CAP_LIMIT, FIELD_BW_LIMIT))
            data = random.getrandbits(32)
            if field == FIELD_CAP_LIMIT:
                data = random.randrange(0, 12)
            if field == FIELD_BW_LIMIT:
                data = random.randrange(0, 6)
            write = (random.choice(hot + [random.randrange(N_PART)]), field, data)
        inc = random.choice(hot) if random.random() < 0.5 else None
        dec_choices = [p for p in hot if table.occupancy[p] > (1 if p == inc else 0)]
        dec = random.choice(dec_choices) if dec_choices and random.random() < 0.45 else None
        if dec is not None and dec == inc and table.occupancy[dec] == 0:
            dec = None
        events = [random.choice(hot) for _ in range(random.choice((0, 0, 1, 2)))]
        lk = random.choice(hot)
        at_limit_seen += int(table.occupancy[lk] >= table.cap[lk])
        await step(dut, table, write, inc, dec, events, rd=random.choice(hot), lk=lk)
    assert at_limit_seen > 100, "the lookup never saw a partition at its limit"


@cocotb.test()
async def bandwidth_window(dut):
    """A partition with limit 4 is over after its fourth request and clear again in the next window."""
    window = 16
    table = await start(dut, window)
    await step(dut, table, write=(3, FIELD_BW_LIMIT, 4))
    await step(dut, table, write=(5, FIELD_BW_LIMIT, 0))
    seen_over = seen_clear_after = False
    for cycle in range(3 * window):
        events = [3, 3] if cycle % 3 == 0 else [5]
        await step(dut, table, events=events)
        over = (int(dut.bw_over_o.value) >> 3) & 1
        seen_over |= bool(over)
        if seen_over and not over:
            seen_clear_after = True
        assert not (int(dut.bw_over_o.value) >> 5) & 1, "a zero limit is never over"
    assert seen_over and seen_clear_after


@cocotb.test()
async def capacity_limit_lookup(dut):
    """at_limit rises when the occupancy reaches the limit and falls after an eviction."""
    table = await start(dut, 1024)
    await step(dut, table, write=(9, FIELD_CAP_LIMIT, 3), lk=9)
    for _ in range(3):
        await step(dut, table, inc=9, lk=9)
    await step(dut, table, lk=9, rd=9)
    assert INFO.unpack(dut.lk_info_o.value)["at_limit"] == 1
    await step(dut, table, inc=9, dec=9, lk=9)
    await step(dut, table, dec=9, lk=9)
    await step(dut, table, lk=9, rd=9)
    assert INFO.unpack(dut.lk_info_o.value)["at_limit"] == 0
