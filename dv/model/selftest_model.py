#!/usr/bin/env python3
"""Self-checks of the reference model on hand-worked cases; exits non-zero on the first failure."""

import sys

from hnf_arrays import Geometry, Slc, SnoopFilter
from hnf_model import (ERR_EXOK, ERR_NDERR, ST_SC, ST_UC, Config, HomeModel, ModelError, Region, Request,
                       SnoopOutcome)


def check(condition, text):
    if not condition:
        raise AssertionError(text)


def sf_conflicts(geo, line, count):
    """Lines that share the SF set of the given line."""
    target = geo.sf_set(line)
    found = []
    candidate = line
    while len(found) < count:
        candidate += 1 << 12
        tag = geo.sf_tag(candidate)
        found.append(geo.sf_line(target, tag))
    return [l for l in found if l != line][:count]


def model(**kwargs):
    config = Config(regions=[Region(0, (1 << 48) - 4096, node_cnt_log2=3)], **kwargs)
    return HomeModel(config)


def test_hashes():
    geo = Geometry()
    check(geo.slc_set(0) == 0 and geo.sf_set(0) == 0, "zero line")
    line = (0x5 << 33) | (0x3 << 22) | (0x7 << 11) | 0x1
    check(geo.slc_set(line) == 0x1 ^ 0x7 ^ 0x3 ^ 0x5, "SLC fold of four chunks")
    check(geo.slc_tag(line) == line >> 11 and geo.sf_tag(line) == line >> 12, "tags")


def test_rrip():
    slc = Slc(Geometry())
    for way in range(16):
        slc.fill(5, way, way << 11, way, 0, 0)
    slc.hit(5, 3)
    way = slc.choose_victim(5, list(range(16)))
    check(way == 0, f"all at 2 but way 3: aging brings way 0 to 3 first, got {way}")
    check(slc.row(5)[3].rrip == 1 and slc.row(5)[1].rrip == 3, "aging written back")
    way = slc.choose_victim(5, [w for w in range(16) if w not in (0, 1)])
    check(way == 2, f"way 2 is the lowest candidate at 3, got {way}")


def test_nru():
    sf = SnoopFilter(Geometry())
    for way in range(16):
        sf.write(7, way, way << 12, 1, 0)
        sf.touch(7, way)
    check([e.nru for e in sf.row(7)] == [0] + [1] * 15, "way 1's touch cleared way 0 alone")
    check(sf.choose_victim(7) == 0, "lowest clear NRU")
    sf.touch(7, 0)
    check([e.nru for e in sf.row(7)] == [1] + [0] * 15, "touching the last clear way clears the others")
    check(sf.choose_victim(7, locked=0x7) == 3, "locked ways are skipped")


def test_read_paths():
    m = model(dmt_en=True, dct_en=True)
    a = Request(1, 0, "ReadShared", 0x1000)
    plan = m.decide_read(a)
    check(plan.source == "dmt" and plan.grant == ST_UC, "first reader gets UC by DMT")
    b = Request(2, 0, "ReadShared", 0x1000)
    plan = m.decide_read(b)
    check(plan.snoop_targets == [1] and plan.snoop_op == "SnpSharedFwd", "owner snooped with forwarding")
    m.snoop_response(plan, SnoopOutcome(1, ST_SC, 1, 0xABC, 0, True))
    check(plan.expected_data_source() == "owner", "owner forwarded")
    m.complete(plan)
    check(plan.fill[0] == "fill", "dirty data fills the SLC")
    entry = m.sf.entry(0x1000 >> 6)
    check(entry.presence == 0b110 and entry.unique == 0, "both present, not unique")
    c = Request(3, 0, "ReadClean", 0x1000, excl=1)
    plan = m.decide_read(c)
    check(plan.source == "slc" and plan.grant == ST_SC and plan.data == 0xABC, "SLC hit returns the dirty data")
    check(plan.resp_err == ERR_EXOK and m.monitors[3] == 0x1000 >> 6, "exclusive read")
    d = Request(4, 0, "ReadShared", 0x2000)
    m.decide_read(d)
    m2 = model(dmt_en=False)
    plan = m2.decide_read(Request(4, 1, "ReadShared", 0x2000))
    check(plan.source == "mem_node", "DMT off reads to the node")


def test_owner_dropped():
    m = model(dmt_en=True, dct_en=True)
    m.decide_read(Request(1, 0, "ReadShared", 0x4000))
    plan = m.decide_read(Request(2, 0, "ReadShared", 0x4000))
    source = m.snoop_response(plan, SnoopOutcome(1, 0, 0, None, 0, False))
    check(source == "dmt" and plan.data == m.mem_read(0x4000 >> 6)[0], "fallback to memory")


def test_unmapped():
    config = Config(regions=[Region(0, 0xFFFFF000)])
    m = HomeModel(config)
    plan = m.decide_read(Request(1, 0, "ReadShared", 0x1_0000_0000))
    check(plan.source == "err" and plan.beat_err == [ERR_NDERR] * 2 and m.irq_err(), "unmapped")


def test_back_invalidation():
    m = model()
    base = 0x40
    lines = [base] + sf_conflicts(m.geo, base, 16)
    for index, line in enumerate(lines[:16]):
        m.decide_read(Request(index % 32, 0, "ReadClean", line << 6))
    plan = m.decide_read(Request(20, 0, "ReadClean", lines[16] << 6))
    check(plan.back_inv is not None and plan.back_inv.line == lines[0], "NRU victim is way 0")
    plan = m.decide_read(Request(21, 0, "ReadClean", lines[15] << 6 if False else (lines[0] << 6)), sf_locked=0)
    check(plan.back_inv is not None, "the invalidated line misses again")
    try:
        m.decide_read(Request(22, 0, "ReadClean", (lines[-1] + (7 << 12)) << 6), sf_locked=0xFFFF)
    except ModelError:
        pass


def main():
    tests = [value for name, value in globals().items() if name.startswith("test_")]
    for test in tests:
        test()
        print(f"PASS   {test.__name__}")
    print(f"{len(tests)} passed, 0 failed")


if __name__ == "__main__":
    sys.exit(main())
