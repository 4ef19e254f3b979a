"""Snoop filter: lookup, NRU victims under lock masks, update merge, write-buffer forwarding."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

from pipe_model import Geometry, SfModel, SF_WAYS
from shn_pkg import load

PKG = load()
P = PKG.params
ENTRY = PKG.structs["shn_sf_entry_t"]
GEO = Geometry(P["SLC_SETS"], P["SF_SETS"])
ROWS = P["SF_SETS"] // P["SF_BANKS"]


async def reset(dut):
    cocotb.start_soon(Clock(dut.clk_i, 2500, unit="ps").start())
    dut.rst_ni.value = 0
    dut.sf_pwr_i.value = 0
    dut.lk_valid_i.value = 0
    dut.lk_line_i.value = 0
    dut.lock_mask_i.value = 0
    dut.upd_valid_i.value = 0
    dut.upd_line_i.value = 0
    dut.upd_way_i.value = 0
    dut.upd_entry_i.value = 0
    await ClockCycles(dut.clk_i, 3)
    dut.rst_ni.value = 1


async def wait_init(dut):
    for _ in range(ROWS + 20):
        await RisingEdge(dut.clk_i)
        if int(dut.init_done_o.value):
            return
    raise AssertionError("init_done_o never rose")


class Driver:
    """Runs lookups through S0..S3 the way the pipeline does, checking S2 against the model."""

    def __init__(self, dut, model):
        self.dut = dut
        self.model = model
        self.stages = [None, None, None]  # lookups in S1, S2, S3
        self.checked = 0
        self.full_seen = 0
        self.none_seen = 0
        self.all_used_seen = 0
        self.fwd_cases = 0
        self.stalls = 0

    def blocked(self, line):
        set_index = GEO.sf_set(line)
        return any(s is not None and s["set"] == set_index for s in self.stages)

    async def cycle(self, want_line, lock_mask, decide):
        """One clock: offer want_line (or None), supply the lock mask to S2, update at S3."""
        dut = self.dut
        await FallingEdge(dut.clk_i)
        s2, s3 = self.stages[1], self.stages[2]
        offer = want_line is not None and not self.blocked(want_line)
        dut.lk_valid_i.value = int(offer)
        dut.lk_line_i.value = want_line if offer else 0
        dut.lock_mask_i.value = lock_mask if s2 else 0
        if s3 and s3.get("update"):
            way, entry = s3["update"]
            dut.upd_valid_i.value = 1
            dut.upd_line_i.value = s3["line"]
            dut.upd_way_i.value = way
            dut.upd_entry_i.value = ENTRY.pack(entry)
        else:
            dut.upd_valid_i.value = 0
        await ReadOnly()
        fired = offer and int(dut.lk_ready_o.value)
        if offer and not fired:
            self.stalls += 1
        if s2:
            self.check_s2(s2, lock_mask)
            s2["update"] = decide(s2, lock_mask)
        if s3 and s3.get("update"):
            self.model.update(s3["line"], *s3["update"])
            if self.stages[0] is not None and self.stages[0]["set"] == s3["set"]:
                raise AssertionError("interlock broken in the driver")
        new = dict(line=want_line, set=GEO.sf_set(want_line)) if fired else None
        self.stages = [new, self.stages[0], self.stages[1]]
        return fired

    def check_s2(self, stage, lock_mask):
        dut = self.dut
        line = stage["line"]
        hit, way, entry = self.model.lookup(line)
        assert int(dut.lk_hit_o.value) == int(hit), f"line {line:#x}: hit {dut.lk_hit_o.value}"
        all_used = all(e["nru"] for e in self.model.row(stage["set"]) if e["valid"])
        assert int(dut.lk_all_used_o.value) == int(all_used), \
            f"line {line:#x}: every valid bit set {dut.lk_all_used_o.value}, model {all_used}"
        self.all_used_seen += int(all_used and hit)
        if hit:
            assert int(dut.lk_way_o.value) == way
            assert ENTRY.unpack(dut.lk_entry_o.value) == entry
            assert int(dut.vic_valid_o.value) == 0
        else:
            full, none, vway = self.model.victim(line, lock_mask)
            assert int(dut.vic_valid_o.value) == int(full), f"line {line:#x} full {full}"
            assert int(dut.vic_none_o.value) == int(none)
            if full:
                self.full_seen += 1
            if none:
                self.none_seen += 1
            else:
                assert int(dut.vic_way_o.value) == vway, \
                    f"victim way {int(dut.vic_way_o.value)} expected {vway}"
                if full:
                    row = self.model.row(stage["set"])
                    assert ENTRY.unpack(dut.vic_entry_o.value) == row[vway]
                    assert int(dut.vic_line_o.value) == self.model.victim_line(line, vway)
        stage["hit"], stage["way"] = hit, way
        self.checked += 1


def random_decide(model):
    """Pipeline-like update: add a cluster on a hit, allocate on a miss, sometimes invalidate."""

    def decide(stage, lock_mask):
        line = stage["line"]
        hit, way, entry = model.lookup(line)
        roll = random.random()
        if hit:
            if roll < 0.15:
                return way, dict(valid=0, tag=0, presence=0, unique_flag=0, nru=0)
            if roll < 0.25:
                return None
            entry = dict(entry, presence=entry["presence"] | (1 << random.randrange(32)),
                         unique_flag=0, nru=1)
            return way, entry
        full, none, vway = model.victim(line, lock_mask)
        if none or roll < 0.1:
            return None
        presence = 1 << random.randrange(32)
        return vway, dict(valid=1, tag=GEO.sf_tag(line), presence=presence,
                          unique_flag=random.randrange(2), nru=1)

    def wrapped(stage, lock_mask):
        upd = decide(stage, lock_mask)
        return upd

    return wrapped


@cocotb.test()
async def init_then_ready(dut):
    """No lookup is taken before initialization; the SF comes up with every set empty."""
    await reset(dut)
    await FallingEdge(dut.clk_i)
    dut.lk_valid_i.value = 1
    dut.lk_line_i.value = 0x123456
    await ReadOnly()
    assert int(dut.lk_ready_o.value) == 0
    assert int(dut.init_done_o.value) == 0
    await FallingEdge(dut.clk_i)
    dut.lk_valid_i.value = 0
    await wait_init(dut)
    model = SfModel(GEO)
    drv = Driver(dut, model)
    for tag in range(40):
        await drv.cycle(GEO.sf_line(random.randrange(P["SF_SETS"]), tag + 1), 0, lambda s, m: None)
    for _ in range(4):
        await drv.cycle(None, 0, lambda s, m: None)
    assert drv.checked == 40


@cocotb.test()
async def random_lookups_and_updates(dut):
    """Random traffic on a few crowded sets: hits, NRU victims under random locks, invalidations."""
    random.seed(11)
    await reset(dut)
    await wait_init(dut)
    model = SfModel(GEO)
    drv = Driver(dut, model)
    decide = random_decide(model)
    sets = random.sample(range(P["SF_SETS"]), 6)
    pool = [GEO.sf_line(s, tag) for s in sets for tag in range(1, 22)]
    pending = None
    for _ in range(12000):
        line = pending if pending is not None else random.choice(pool)
        lock = 0
        roll = random.random()
        if roll < 0.05:
            lock = (1 << SF_WAYS) - 1
        elif roll < 0.5:
            lock = random.getrandbits(SF_WAYS)
        fired = await drv.cycle(line if random.random() < 0.9 else None, lock, decide)
        pending = None if fired else line
    for _ in range(4):
        await drv.cycle(None, 0, decide)
    dut._log.info("checked %d lookups, %d full, %d all locked, %d hits with every bit set, "
                  "%d stalls", drv.checked, drv.full_seen, drv.none_seen, drv.all_used_seen,
                  drv.stalls)
    assert drv.full_seen > 200 and drv.none_seen > 10 and drv.all_used_seen >= 5


@cocotb.test()
async def forwarding_from_write_buffer(dut):
    """Back-to-back lookups on one bank keep its buffer full; each must see the row just written."""
    random.seed(5)
    await reset(dut)
    await wait_init(dut)
    model = SfModel(GEO)
    drv = Driver(dut, model)
    banks = P["SF_BANKS"]
    # Sets of one bank, alternating so the interlock never holds them
    sets = [b * banks + 3 for b in range(4)]
    lines = [GEO.sf_line(s, t) for s in sets for t in range(1, 5)]

    def decide(stage, lock_mask):
        hit, way, entry = model.lookup(stage["line"])
        if hit:
            return way, dict(entry, presence=entry["presence"] ^ (1 << random.randrange(32)),
                             nru=1)
        full, none, vway = model.victim(stage["line"], 0)
        return vway, dict(valid=1, tag=GEO.sf_tag(stage["line"]), presence=1, unique_flag=0,
                          nru=1)

    # One line again and again: each lookup reads its bank in the cycle after the previous
    # update went into the buffer, so its row can only come from the buffer
    order = [lines[i % len(lines)] for i in range(400)]
    random.shuffle(order)
    order = [lines[0]] * 40 + order
    index = 0
    fired_count = 0
    while index < len(order):
        line = order[index]
        if await drv.cycle(line, 0, decide):
            index += 1
            fired_count += 1
    for _ in range(4):
        await drv.cycle(None, 0, decide)
    dut._log.info("%d lookups, %d refused for a full buffer", fired_count, drv.stalls)
    assert drv.checked == len(order)
    assert drv.stalls > 0, "the bank's write buffer never filled"


@cocotb.test()
async def victim_skips_locked_ways(dut):
    """A full set: the victim is the lowest unlocked way with nru clear, none when all are locked."""
    await reset(dut)
    await wait_init(dut)
    model = SfModel(GEO)
    drv = Driver(dut, model)
    set_index = 77
    fills = [GEO.sf_line(set_index, t) for t in range(1, 17)]

    def allocate(stage, lock_mask):
        hit, way, entry = model.lookup(stage["line"])
        if hit:
            return None
        full, none, vway = model.victim(stage["line"], lock_mask)
        return vway, dict(valid=1, tag=GEO.sf_tag(stage["line"]), presence=2, unique_flag=0,
                          nru=1)

    for line in fills:
        while not await drv.cycle(line, 0, allocate):
            pass
    for _ in range(4):
        await drv.cycle(None, 0, allocate)
    assert all(e["valid"] for e in model.row(set_index))
    newcomer = GEO.sf_line(set_index, 99)
    for lock in (0, 0x00FF, 0x7FFF, 0xFFFF, 0xFF7F):
        while not await drv.cycle(newcomer, lock, lambda s, m: None):
            pass
        for _ in range(3):
            await drv.cycle(None, lock, lambda s, m: None)
    assert drv.none_seen == 1


@cocotb.test()
async def nru_rules_by_hand(dut):
    """NRU bits and victims in one set, worked out by hand from the SF replacement rules."""
    await reset(dut)
    await wait_init(dut)
    model = SfModel(GEO)
    drv = Driver(dut, model)
    set_index = 131
    lines = [GEO.sf_line(set_index, t) for t in range(1, 19)]
    plan = {}
    victims = []

    def apply(stage, lock_mask):
        if not stage["hit"]:
            victims.append(int(dut.vic_way_o.value))
        return plan.pop(stage["line"], None)

    async def step(line, update=None, lock=0):
        if update is not None:
            plan[line] = update
        while not await drv.cycle(line, lock, apply):
            pass
        for _ in range(3):
            await drv.cycle(None, lock, apply)

    def entry(line, valid=1):
        return dict(valid=valid, tag=GEO.sf_tag(line) if valid else 0, presence=2 if valid else 0,
                    unique_flag=0, nru=valid)

    async def expect_bits(expected):
        # Each lookup compares the node's entry, NRU bit included, with the reference rows
        for line in owner:
            if line is not None:
                await step(line)
        bits = [e["nru"] for e in model.row(set_index)]
        assert bits == expected, f"NRU bits {bits}, expected {expected}"

    owner = [None] * 16

    # Three new entries: each starts set, and the second finds every valid entry set
    for way in range(3):
        await step(lines[way], (way, entry(lines[way])))
        owner[way] = lines[way]
    await expect_bits([0, 1, 1] + [0] * 13)

    # Setting way 0 leaves every valid entry set, so ways 1 and 2 are cleared
    await step(lines[0], (0, entry(lines[0])))
    await expect_bits([1, 0, 0] + [0] * 13)

    # Invalidating way 1 clears nothing
    await step(lines[1], (1, entry(lines[1], valid=0)))
    owner[1] = None
    await expect_bits([1, 0, 0] + [0] * 13)

    # Fill the set: way 1 again, then ways 3 to 15, all new and set; way 2 stays clear
    for way in [1] + list(range(3, 16)):
        line = lines[3] if way == 1 else lines[way + 1]
        await step(line, (way, entry(line)))
        owner[way] = line
    await expect_bits([1, 1, 0] + [1] * 13)

    # A miss in the full set takes way 2, the only clear bit; with way 2 locked, way 0
    victims.clear()
    await step(lines[17])
    await step(lines[17], lock=1 << 2)
    assert victims == [2, 0], f"victims {victims}, expected [2, 0]"
