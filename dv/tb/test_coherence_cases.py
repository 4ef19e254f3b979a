"""Short request sequences reduced from random runs."""

import cocotb

from hnf_atomics import operand_enables
from hnf_common import ST_I, ST_UC, ST_UD, expect, fill_slc_set, finish, own_line, put_in_slc, start, step

ADDR = 0x0000_020D_A440
LINE = ADDR >> 6
OWNER = 11
READER = 9


def granted(txn):
    return txn.resp & 3


async def read_unique_of_dirty_owner(env):
    """The reader's ReadUnique snoops a UD owner, which passes its dirty data."""
    txn = await step(env, READER, "ReadUnique", ADDR)
    expect(granted(txn) == ST_UD, f"{txn} granted state {granted(txn)} from a dirty owner's data, expected UD")
    expect(env.requesters[OWNER].state(LINE) == ST_I, "the owner still holds the line")
    return txn


async def later_reader_sees_the_data(env, txn):
    """The reader writes the line back if UD or drops it silently if UC, and another cluster reads it."""
    reader = env.requesters[READER]
    data = reader.lines[LINE][1]
    if granted(txn) == ST_UD:
        await step(env, READER, "WriteBackFull", ADDR)
    else:
        reader.drop_clean(LINE)
    check = await step(env, 20, "ReadShared", ADDR)
    expect(check.data == data, f"{check} read {check.data:#x}, the reader last held {data:#x}")


@cocotb.test()
async def read_unique_of_dirty_owner_no_dct(dut):
    """ReadShared (UC), a store, then ReadUnique from another cluster without direct cache transfer."""
    env = await start(dut, dmt=False, dct=False)
    await own_line(env, OWNER, ADDR, dirty=True)
    txn = await read_unique_of_dirty_owner(env)
    await later_reader_sees_the_data(env, txn)
    await finish(env)


@cocotb.test()
async def read_unique_of_make_unique_owner_no_dct(dut):
    """MakeUnique leaves the owner in UD; then ReadUnique from another cluster without direct cache transfer."""
    env = await start(dut, dmt=False, dct=False)
    made = await step(env, OWNER, "MakeUnique", ADDR, data=env.rng.getrandbits(512))
    expect(env.requesters[OWNER].state(LINE) == ST_UD, f"{made} did not leave the owner in UD")
    txn = await read_unique_of_dirty_owner(env)
    await later_reader_sees_the_data(env, txn)
    await finish(env)


@cocotb.test()
async def read_unique_of_dirty_owner_after_discarded_slc_line(dut):
    """As the random mix had it: a dirty SLC line, a MakeUnique that discards it, then ReadUnique."""
    env = await start(dut, dmt=False, dct=False)
    await put_in_slc(env, ADDR, dirty=True)
    await step(env, OWNER, "MakeUnique", ADDR, data=env.rng.getrandbits(512))
    txn = await read_unique_of_dirty_owner(env)
    await later_reader_sees_the_data(env, txn)
    await finish(env)


@cocotb.test()
async def read_unique_of_dirty_owner_with_dct(dut):
    """The same owner with direct cache transfer, where the owner forwards UD itself."""
    env = await start(dut, dmt=False, dct=True)
    await own_line(env, OWNER, ADDR, dirty=True)
    txn = await read_unique_of_dirty_owner(env)
    await later_reader_sees_the_data(env, txn)
    await finish(env)


@cocotb.test()
async def read_unique_of_clean_owner_no_dct(dut):
    """A UC owner answers with clean data, so the grant is UC."""
    env = await start(dut, dmt=False, dct=False)
    await own_line(env, OWNER, ADDR, dirty=False)
    txn = await step(env, READER, "ReadUnique", ADDR)
    expect(granted(txn) == ST_UC, f"{txn} granted state {granted(txn)} from clean snoop data, expected UC")
    await later_reader_sees_the_data(env, txn)
    await finish(env)


@cocotb.test()
async def read_unique_of_clean_owner_after_write_clean(dut):
    """Random-mix seed 12 reduced. WriteCleanFull leaves the line dirty in the SLC beside a UC owner,
    whose SnpUnique answer then brings clean data. The grant is UC from that data, and the dirty SLC
    line is dropped, so memory must be written."""
    env = await start(dut, dmt=False, dct=False)
    await own_line(env, OWNER, ADDR, dirty=True)
    await step(env, OWNER, "WriteCleanFull", ADDR)
    expect(env.requesters[OWNER].state(LINE) == ST_UC, "the owner does not hold the line UC after WriteCleanFull")
    slc_set, way = env.model.slc.lookup(LINE)
    expect(way is not None and env.model.slc.row(slc_set)[way].dirty, "the model does not hold the line dirty in the SLC")
    txn = await step(env, READER, "ReadUnique", ADDR)
    expect(granted(txn) == ST_UC, f"{txn} granted state {granted(txn)} from clean snoop data, expected UC")
    await later_reader_sees_the_data(env, txn)
    await finish(env)


@cocotb.test()
async def read_unique_of_dirty_slc_line(dut):
    """No cluster holds the line and the SLC holds it dirty: UD from the SLC."""
    env = await start(dut, dmt=False, dct=False)
    await put_in_slc(env, ADDR, dirty=True)
    txn = await step(env, READER, "ReadUnique", ADDR)
    expect(granted(txn) == ST_UD, f"{txn} granted state {granted(txn)} from a dirty SLC line, expected UD")
    await later_reader_sees_the_data(env, txn)
    await finish(env)


@cocotb.test()
async def read_unique_of_sharers_and_dirty_slc_line(dut):
    """Sharers without data and a dirty SLC line: UD from the SLC once every sharer has answered."""
    env = await start(dut, dmt=False, dct=False)
    await put_in_slc(env, ADDR, dirty=True)
    for cluster in (4, 5):
        await step(env, cluster, "ReadShared", ADDR)
    txn = await step(env, READER, "ReadUnique", ADDR)
    expect(granted(txn) == ST_UD, f"{txn} granted state {granted(txn)} from a dirty SLC line, expected UD")
    expect(all(env.requesters[c].state(LINE) == ST_I for c in (4, 5)), "a sharer still holds the line")
    await later_reader_sees_the_data(env, txn)
    await finish(env)


@cocotb.test()
async def atomic_compare_after_partial_write_over_poisoned_words(dut):
    """Random-mix seeds 13 and 26 reduced. A dirty SLC line with words 1, 3 and 5 poisoned takes a
    partial write that covers word 1 in part and word 3 whole. Word 1 keeps its poison, word 3 loses
    it, and an AtomicCompare then returns the old line with words 1 and 5 poisoned."""
    env = await start(dut, dmt=False, dct=False)
    await own_line(env, OWNER, ADDR, dirty=True)
    env.requesters[OWNER].poison[LINE] = 0b0010_1010
    await step(env, OWNER, "WriteBackFull", ADDR)
    slc_set, way = env.model.slc.lookup(LINE)
    expect(way is not None and env.model.slc_poison.get((slc_set, way)) == 0b0010_1010,
           "the model does not hold the poisoned line in the SLC")

    enables = 0xFF << 24 | 0x0F << 8
    await step(env, 33, "WriteUniquePtl", ADDR, data=env.rng.getrandbits(512), be=enables)
    compare_addr = ADDR | 0x30
    data = env.rng.getrandbits(512)
    txn = env.requesters[33].request("AtomicCompare", compare_addr, data=data, size=5,
                                     be=((1 << 32) - 1) << 32)
    await env.wait_done([txn], limit=5_000)
    poison = sum(flit["poison"] << (4 * beat) for beat, flit in txn.beats.items())
    expect(poison == 0b0010_0010, f"{txn} returned the old line with poison {poison:#x}, expected 0x22")
    await finish(env)


VICTIM_SET = 0x2A5


def lines_at_node(env, sf_set, node, count, tag_base):
    """Lines of one SF set (or of any set, with sf_set None) that memory node `node` serves."""
    geo = env.model.geo
    found = []
    tag = tag_base
    while len(found) < count:
        line = geo.sf_line(sf_set, tag) if sf_set is not None else 0x3A5 << 24 | tag * 0x29
        if env.config.mem_node(line << 6) == node and (sf_set is not None or geo.sf_set(line) != VICTIM_SET):
            found.append(line)
        tag += 1
    return found


async def two_new_lines_and_a_read_of_the_victim(dut, reader, opcode):
    """Two new lines of a full SF set, and between them a read of the line the first would take.

    The snoop credits and memory node 0's request credits are kept back, and the memory credits are
    returned first, so that both reads show at the memory port before either back-invalidation snoop.
    The read of the victim line arrives after the first pass, so the node may take its line, and the
    second new line then takes the line that the first was predicted to take."""
    env = await start(dut, dmt=False, dct=False)
    node = 0

    # A full set, every NRU bit set but way 0's
    held_lines = lines_at_node(env, VICTIM_SET, 1, 16, 0x3100)
    for cluster, line in enumerate(held_lines):
        await step(env, cluster, "ReadShared", line << 6)
    first, second = lines_at_node(env, VICTIM_SET, node, 2, 0x3300)

    # Use up the node's snoop credits and memory node 0's request credits
    env.snp_out.held.add(0)
    env.mem_req.held.add(node)
    owned = lines_at_node(env, None, 2, 8, 0x40)
    for index, line in enumerate(owned):
        await own_line(env, 20 + index % 8, line << 6, dirty=False)
    fillers = lines_at_node(env, None, node, 8, 0x80)
    started = [env.requesters[28 + index % 4].read("ReadShared", line << 6) for index, line in enumerate(owned)]
    started += [env.requesters[8 + index].read("ReadClean", line << 6) for index, line in enumerate(fillers)]
    await env.wait_done(started)

    # The two new lines and the read of way 0's line, with every snoop and memory read held
    reads = [env.requesters[16].read("ReadShared", first << 6)]
    await env.wait_cycles(40)
    reads.append(env.requesters[reader].read(opcode, held_lines[0] << 6 | 0x24))
    await env.wait_cycles(4)
    reads.append(env.requesters[17].read("ReadShared", second << 6))
    await env.wait_cycles(40)
    expect(not any(txn.done.is_set() for txn in reads), "a read finished while its memory read was held")

    # The memory reads first, then the snoops
    env.mem_req.held.clear()
    await env.wait_cycles(20)
    env.snp_out.held.clear()

    await env.wait_done(reads)
    holders = {16: first, 17: second}
    if env.requesters[reader].cache:
        holders[reader] = held_lines[0]
    missing = [cluster for cluster, line in holders.items() if env.requesters[cluster].state(line) == ST_I]
    expect(not missing, f"clusters {missing} do not hold the lines they read")
    await finish(env)


@cocotb.test()
async def back_invalidations_of_two_new_lines_with_a_request_for_the_victim(dut):
    """Random-read seed 3 reduced. An I/O ReadOnce of the victim line allocates no SF entry, so no
    other pass can take the line that the first new line was predicted to take."""
    await two_new_lines_and_a_read_of_the_victim(dut, 33, "ReadOnce")


@cocotb.test()
async def back_invalidations_of_two_new_lines_with_a_cluster_read_of_the_victim(dut):
    """The same with a cluster's ReadShared of the victim line, which waits behind the
    back-invalidation, misses the SF and takes an entry of its own."""
    await two_new_lines_and_a_read_of_the_victim(dut, 18, "ReadShared")


SWAP_SET = 0x1D9


def slc_lines_at_node(env, slc_set, node, count, tag_base):
    """Lines of one SLC set that memory node `node` serves."""
    geo = env.model.geo
    found = []
    tag = tag_base
    while len(found) < count:
        line = geo.slc_line(slc_set, tag)
        if env.config.mem_node(line << 6) == node:
            found.append(line)
        tag += 1
    return found


@cocotb.test()
async def atomic_fill_after_a_copy_back_of_its_set(dut):
    """Random-mix seed 24 reduced. An AtomicSwap that misses the SLC places its new line at its
    completing pass, once memory has sent the old line. A WriteBackFull of the same full set that is
    decided in the meantime evicts first, so it takes way 0 and the atomic takes way 1. The scoreboard
    used to place the atomic's line as soon as its operand was in, ahead of the copy-back."""
    env = await start(dut)
    swap, = slc_lines_at_node(env, SWAP_SET, 0, 1, 0x7100)
    copied, = slc_lines_at_node(env, SWAP_SET, 1, 1, 0x7200)
    await fill_slc_set(env, swap << 6, dirty=False)
    await own_line(env, 5, copied << 6, dirty=True)

    # The atomic's memory read waits while the copy-back of the same set is decided
    env.mem_req.held.add(0)
    size = 3
    atomic = env.requesters[33].request("AtomicSwap", swap << 6, data=env.rng.getrandbits(512), size=size,
                                        be=operand_enables("AtomicSwap", size, swap << 6))
    await env.wait_cycles(40)
    expect(not atomic.done.is_set(), f"{atomic} finished while its memory read was held")
    copy_back = env.requesters[5].request("WriteBackFull", copied << 6)
    await env.wait_done([copy_back])
    env.mem_req.held.clear()
    await env.wait_done([atomic])

    ways = (copy_back.plan.fill[2], atomic.plan.fill[2])
    expect(ways == (0, 1), f"the copy-back and the atomic took SLC ways {ways}, expected 0 and 1")
    await finish(env)
