#!/usr/bin/env python3
"""Self-checks of the reference model on hand-worked cases; exits non-zero on the first failure."""

import sys

from hnf_arrays import Geometry, Slc, SnoopFilter
from hnf_model import (LINE_ENABLES, ERR_EXOK, ERR_NDERR, ERRK_UNMAPPED, ST_I, ST_SC, ST_UC, ST_UD, Config, HomeModel,
                       ModelError, PassReplays, Region, Request, SnoopOutcome)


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


def test_sf_new_way():
    sf = SnoopFilter(Geometry())
    for way in range(16):
        sf.write(9, way, way << 12, 1, 0)
    sf.invalidate(9, 2)
    sf.invalidate(9, 5)
    check(sf.new_way(9) == (2, False), "the lowest invalid way when nothing is locked")
    check(sf.new_way(9, locked=1 << 2) == (2, False), "an invalid way is taken even when locked")
    check(sf.new_way(9, locked=0xFFFF) == (2, False), "a set with an invalid way is not full")
    sf.write(9, 2, 2 << 12, 1, 0)
    sf.write(9, 5, 5 << 12, 1, 0)
    check(sf.new_way(9, locked=0x7FFF) == (15, True), "a full set takes its one unlocked way")
    check(sf.new_way(9, locked=0xFFFF) == (None, False), "every way locked: no way, the pass replays")
    m = model()
    for way in range(16):
        m.sf.write(m.geo.sf_set(0x40), way, m.geo.sf_line(m.geo.sf_set(0x40), 0x100 + way), 1, 0)
    try:
        m.decide_read(Request(3, 0, "ReadShared", 0x40 << 6), sf_locked=0xFFFF)
    except PassReplays:
        pass
    else:
        raise AssertionError("a read into a fully locked SF set must replay")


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



def protocol_model(**kwargs):
    from hnf_protocol import ProtocolModel
    return ProtocolModel(Config(**kwargs))


def test_spec_examples():
    geo = Geometry()
    check(geo.slc_set(0x1234) == 0x236 and geo.sf_set(0x1234) == 0x235, "hash example of the specification")
    slc = Slc(geo)
    for way, rrip in zip(range(4, 8), (1, 2, 0, 2)):
        slc.fill(9, way, way << 11, 0, 0, 0)
        slc.row(9)[way].rrip = rrip
    for way in list(range(0, 4)) + list(range(8, 16)):
        slc.fill(9, way, (way + 64) << 11, 0, 0, 0)
    way = slc.choose_victim(9, [4, 5, 6, 7])
    check(way == 5 and [slc.row(9)[w].rrip for w in range(4, 8)] == [2, 3, 1, 3], "RRIP example")
    from hnf_protocol import atomic_result
    old = sum((0x40 + i) << (8 * i) for i in range(64))
    operand = old & (((1 << 128) - 1) << (8 * 0x30))
    operand |= 0xAB << (8 * 0x20)
    new = atomic_result("AtomicCompare", 0, 5, 0x1030, old, operand)
    check((new >> (8 * 0x30)) & 0xFF == 0xAB and (new >> (8 * 0x20)) & 0xFF == 0x60,
          "16-byte compare-and-swap example")
    check(atomic_result("AtomicStore", 0, 2, 0x1004, 0xFFFFFFFF << 32, 1 << 32) == 0, "add wraps")
    check(atomic_result("AtomicLoad", 4, 0, 0, 0x80, 0x01) == 0x01, "signed max")
    check(atomic_result("AtomicLoad", 6, 0, 0, 0x80, 0x01) == 0x80, "unsigned max")
    check(atomic_result("AtomicLoad", 9, 0, 0, 0, 0) is None, "illegal operation")


def test_read_unique_and_dataless():
    m = protocol_model()
    line = 0x8000
    for cluster in (1, 2):
        m.decide(Request(cluster, 0, "ReadClean", line << 6))
    plan = m.decide(Request(3, 0, "ReadUnique", line << 6))
    check(plan.snoop_op == "SnpUnique" and plan.snoop_targets == [1, 2], "SnpUnique to the sharers")
    for cluster in (1, 2):
        plan.outcomes[cluster] = SnoopOutcome(cluster, ST_I, 0, None)
    m.read_unique_answers(plan)
    check(plan.grant == ST_UC and plan.source_final == "dmt", "UC from memory when nobody sent data")
    entry = m.sf.entry(line)
    check(entry.presence == 1 << 3 and entry.unique == 1, "R alone and unique")
    plan = m.decide(Request(3, 1, "Evict", line << 6))
    check(m.sf.entry(line) is None, "Evict of the only holder invalidates the entry")
    plan = m.decide(Request(4, 0, "CleanUnique", line << 6))
    check(plan.grant == ST_I and plan.response == "Comp", "CleanUnique from a non-holder gets Comp I")
    m.decide(Request(4, 1, "ReadShared", line << 6, excl=1))
    m.decide(Request(5, 0, "ReadShared", line << 6))
    plan = m.decide(Request(4, 2, "CleanUnique", line << 6, excl=1))
    check(plan.grant == ST_UC and plan.resp_err == ERR_EXOK and plan.snoop_targets == [5], "exclusive pass")
    check(4 not in m.monitors, "CleanUnique clears every monitor on the line")


def test_copy_back_and_writes():
    m = protocol_model()
    line = 0x9000
    m.decide(Request(6, 0, "ReadShared", line << 6))
    plan = m.decide(Request(6, 1, "WriteBackFull", line << 6))
    check(plan.response == "CompDBIDResp", "copy-back response")
    m.copy_back_data(plan, 0x1111, (1 << 64) - 1, ST_UD, 0)
    slc_set, way = m.slc.lookup(line)
    check(way is not None and m.slc.row(slc_set)[way].dirty == 1, "dirty copy-back allocates dirty")
    check(m.sf.entry(line) is None, "the writer leaves the SF")
    plan = m.decide(Request(7, 0, "WriteBackFull", (line + 1) << 6))
    m.copy_back_data(plan, 0x2222, (1 << 64) - 1, 0, 0)
    check(m.slc.lookup(line + 1)[1] is None, "copy-back data in state I changes nothing")
    plan = m.decide(Request(40, 0, "WriteUniquePtl", line << 6))
    check(plan.response == "DBIDResp", "write response")
    m.write_data(plan, 0xFF00, 0x2)
    slc_set, way = m.slc.lookup(line)
    check(m.slc.data[(slc_set, way)] == 0xFF11, "partial write merges into the SLC line")
    plan = m.decide(Request(40, 1, "WriteNoSnpPtl", (line + 5) << 6))
    m.write_data(plan, 0xAB, 0x1)
    data, _ = m.mem_read(line + 5)
    check(data & 0xFF == 0xAB, "partial write to memory with its own byte enables")


def test_stash_and_cmo():
    m = protocol_model()
    line = 0xA000
    plan = m.decide(Request(33, 0, "WriteUniqueFullStash", line << 6, stash_valid=1, stash_nid=9))
    entry = m.sf.entry(line)
    check(entry.presence == 1 << 9 and entry.unique == 1, "stash target alone and unique")
    m.write_data(plan, 0x5151, (1 << 64) - 1)
    m.stash_answer(plan, accepted=False)
    slc_set, way = m.slc.lookup(line)
    check(way is not None and m.slc.data[(slc_set, way)] == 0x5151, "a declined stash stays in the SLC dirty")
    check(m.sf.entry(line) is None, "a decline takes the target out of the SF entry")
    plan = m.decide(Request(33, 1, "CleanInvalid", line << 6))
    check(plan.snoop_targets == [] and m.slc.lookup(line)[1] is None, "CleanInvalid drops the SLC line")
    check(m.mem_read(line)[0] == 0x5151 and m.sf.entry(line) is None, "the dirty line reached memory")


def test_partial_stash_unmapped():
    m = protocol_model(regions=[Region(0, 0xFFFFF000)])
    line = 0x1_0000_0000 >> 6
    plan = m.decide(Request(33, 0, "WriteUniquePtlStash", line << 6, stash_valid=1, stash_nid=9))
    m.write_data(plan, 0x77, 0xF)
    check(getattr(plan, "stash_withheld", False) and plan.resp_err == ERR_NDERR, "unmapped old line: no offer, NDERR")
    check(len(m.errors[ERRK_UNMAPPED]) == 1, "one record for the old-line read")
    check(m.sf.entry(line) is None and m.slc.lookup(line)[1] is None, "target dropped, nothing placed")


def test_victim_locks():
    from hnf_model import Plan
    m = model()
    geo = m.geo
    slc_set = 0x77
    lines = [geo.slc_line(slc_set, 0x100 + way) for way in range(17)]
    for way in range(16):
        m.slc.fill(slc_set, way, lines[way], way, 1, 0)
        m.slc.row(slc_set)[way].rrip = 3
    writes = []
    m.on_mem_write = lambda line, data, poison: writes.append(line)
    plan = Plan(Request(1, 0, "ReadShared", lines[16] << 6))
    m._fill(plan, 0xF00D, 0, 1, 0, None)
    check(plan.fill[2] == 0 and writes == [lines[0]], "no locks: way 0 is the victim")
    other = Plan(Request(2, 0, "ReadShared", geo.slc_line(slc_set, 0x200) << 6))
    m._fill(other, 0xBEEF, 0, 1, 0, None, base_locked=0b0111)
    check(other.fill[2] == 3 and writes == [lines[0], lines[3]], "ways 0 to 2 locked: way 3 is the victim")


def test_atomic_on_a_line_owned_elsewhere():
    m = protocol_model()
    line = 0xB000
    m.decide(Request(3, 0, "ReadShared", line << 6))
    plan = m.decide(Request(40, 0, "AtomicLoad", (line << 6) | 8, size=3, atomic_op=0))
    check(plan.response == "DBIDResp" and plan.snoop_op == "SnpUnique" and plan.snoop_targets == [3],
          "the owner is invalidated")
    check(m.sf.entry(line) is None, "the SF entry is invalidated")
    plan.outcomes[3] = SnoopOutcome(3, ST_I, 1, 5 << 64, 0)
    old = m.atomic_data(plan, 7 << 64)
    check(old == 5 << 64 and plan.response_final == "CompData", "the old line is returned")
    slc_set, way = m.slc.lookup(line)
    check(way is not None and m.slc.data[(slc_set, way)] == 12 << 64 and m.slc.row(slc_set)[way].dirty,
          "the sum is kept dirty in the SLC")


def test_copy_back_deciding_pass():
    m = protocol_model()
    geo = m.geo
    slc_set = 0x155
    lines = [geo.slc_line(slc_set, 0x200 + way) for way in range(17)]
    for way in range(16):
        m.slc.fill(slc_set, way, lines[way], way, 0, 0)
        m.slc.row(slc_set)[way].rrip = 3 if way == 6 else 1
    m.slc.row(slc_set)[6].dirty = 1
    writes = []
    m.on_mem_write = lambda line, data, poison: writes.append(line)

    # The example of the specification: way 6 is taken and its dirty victim written back at once
    m.decide(Request(3, 0, "ReadUnique", lines[16] << 6))
    plan = m.decide(Request(3, 1, "WriteBackFull", lines[16] << 6))
    check(plan.fill[2] == 6 and writes == [lines[6]], "the deciding pass evicts way 6")
    entry = m.slc.row(slc_set)[6]
    check(entry.dirty == 1 and entry.rrip == 2 and m.sf.entry(lines[16]) is None, "placed dirty, R removed")
    m.copy_back_data(plan, 0xD00D, LINE_ENABLES, ST_UD, 0)
    check(m.slc.data[(slc_set, 6)] == 0xD00D and m.events["PIPE_COMPLETE"] == 0, "data written, no second pass")

    # WriteEvictFull that turns out dirty, and WriteBackFull that turns out clean, each take a second pass
    plan = m.decide(Request(4, 0, "WriteEvictFull", lines[1] << 6))
    check(m.slc.row(slc_set)[1].dirty == 0, "WriteEvictFull leaves a clean hit clean")
    m.copy_back_data(plan, 0xE1, LINE_ENABLES, ST_UD, 0)
    check(m.slc.row(slc_set)[1].dirty == 1 and m.events["PIPE_COMPLETE"] == 1, "dirty data makes it dirty")
    plan = m.decide(Request(5, 0, "WriteBackFull", lines[2] << 6))
    check(m.slc.row(slc_set)[2].dirty == 1, "the deciding pass sets the dirty bit")
    m.copy_back_data(plan, 0xE2, LINE_ENABLES, ST_UC, 0)
    check(m.slc.row(slc_set)[2].dirty == 0 and m.slc.data[(slc_set, 2)] == 0xE2, "clean data restores it")
    plan = m.decide(Request(5, 1, "WriteCleanFull", lines[6] << 6))
    written = list(writes)
    m.copy_back_data(plan, 0xE3, LINE_ENABLES, ST_I, 0)
    check(m.slc.lookup(lines[6])[1] is None, "data in state I gives back the allocated way")
    check(writes == written and m.events["PIPE_COMPLETE"] == 3, "no write for state I data")


def test_write_placement():
    m = protocol_model()
    line = 0xC000
    m.decide(Request(6, 0, "ReadUnique", line << 6))
    plan = m.decide(Request(6, 1, "WriteEvictFull", line << 6))
    m.copy_back_data(plan, 0x77, LINE_ENABLES, ST_UC, 0)
    slc_set, way = m.slc.lookup(line)
    plan = m.decide(Request(40, 0, "WriteUniquePtl", line << 6))
    check(m.slc.row(slc_set)[way].dirty == 1, "a write hit marks the line dirty at its deciding pass")
    m.write_data(plan, 0, 0, cancel=True)
    check(m.slc.row(slc_set)[way].dirty == 0 and m.slc.data[(slc_set, way)] == 0x77, "a cancel undoes it")
    writes = []
    m.on_mem_write = lambda line, data, poison: writes.append((line, m.write_enables))
    plan = m.decide(Request(40, 1, "WriteUniquePtl", (line + 1) << 6))
    m.write_data(plan, 0xAB00, 0x2)
    check(writes == [(line + 1, 0x2)], "a partial miss goes to memory with its own byte enables")


if __name__ == "__main__":
    sys.exit(main())
