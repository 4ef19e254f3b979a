"""Memory nodes that answer a write or a read with an error."""

import cocotb

from hnf_common import ST_UC, expect, finish, own_line, put_in_slc, set_way_mask, start, step
from hnf_model import ERR_DERR, ERR_NDERR, ERR_OK, ERRK_MEM_ERR
from test_atomics import atomic, line_addr, operand

ADDR = 0x0000_0D1E_5A40
LINE = ADDR >> 6
REQUESTER = 33
OWNER = 11
ATOMIC_REQUESTER = 32
ERROR_NAMES = {ERR_OK: "OK", ERR_DERR: "DERR", ERR_NDERR: "NDERR"}


def answer_writes(env, answers):
    """The memory node of ADDR answers the next writes of the line with these resp_err values."""
    node = env.memory[env.model.cfg.mem_node(ADDR)]
    node.write_answers[LINE] = list(answers)
    return node


async def memory_error_count(env):
    return await env.apb.read(env.regs.SHN_ERR_COUNT(ERRK_MEM_ERR))


def expect_comp(txn, resp_err):
    got = None if txn.comp is None else txn.comp["resp_err"]
    expect(got == resp_err, f"{txn}: Comp resp_err {ERROR_NAMES.get(got, got)}, expected {ERROR_NAMES[resp_err]}")


async def dirty_slc_line_and_dirty_owner(env):
    """The owner writes the line clean into the SLC and then stores again, so both are dirty."""
    await own_line(env, OWNER, ADDR, dirty=True)
    await step(env, OWNER, "WriteCleanFull", ADDR)
    env.requesters[OWNER].store(LINE, env.rng.getrandbits(512))
    slc_set, way = env.model.slc.lookup(LINE)
    expect(way is not None and env.model.slc.row(slc_set)[way].dirty, "the model has no dirty SLC copy after the setup")


@cocotb.test()
async def clean_shared_write_answered_with_error(dut):
    """CleanShared writes a dirty SLC line to memory, which answers NDERR, so the Comp carries NDERR."""
    env = await start(dut)
    await put_in_slc(env, ADDR, dirty=True)
    node = answer_writes(env, [ERR_NDERR])

    txn = await step(env, REQUESTER, "CleanShared", ADDR)
    expect_comp(txn, ERR_NDERR)
    expect(node.write_errors == 1, f"the memory node answered {node.write_errors} writes with an error, expected 1")
    count = await memory_error_count(env)
    expect(count == 1, f"ERR_COUNT of memory errors is {count}, expected 1")
    await finish(env)


@cocotb.test()
async def clean_shared_two_writes_derr_and_nderr(dut):
    """CleanShared of a dirty SLC line with a dirty owner writes the line twice. The first write to
    reach memory is answered DERR and the second NDERR, and DERR wins in the Comp."""
    env = await start(dut)
    await dirty_slc_line_and_dirty_owner(env)
    node = answer_writes(env, [ERR_DERR, ERR_NDERR])

    txn = await step(env, REQUESTER, "CleanShared", ADDR)
    expect_comp(txn, ERR_DERR)
    expect(env.requesters[OWNER].state(LINE) == ST_UC, "the owner is not left in UC after CleanShared")
    expect(node.write_errors == 2, f"the memory node answered {node.write_errors} writes with an error, expected 2")
    count = await memory_error_count(env)
    expect(count == 2, f"ERR_COUNT of memory errors is {count}, expected 2")
    await finish(env)


@cocotb.test()
async def clean_shared_two_writes_ok_and_nderr(dut):
    """The same two writes, the first answered OK and the second NDERR: the Comp carries NDERR."""
    env = await start(dut)
    await dirty_slc_line_and_dirty_owner(env)
    answer_writes(env, [ERR_OK, ERR_NDERR])

    txn = await step(env, REQUESTER, "CleanShared", ADDR)
    expect_comp(txn, ERR_NDERR)
    await finish(env)


@cocotb.test()
async def clean_invalid_one_write_for_dirty_slc_line_and_owner(dut):
    """CleanInvalid of a dirty SLC line with a dirty owner discards the older SLC line, so memory sees
    one write (the owner's data). Memory answers it DERR, and the Comp carries DERR."""
    env = await start(dut)
    await dirty_slc_line_and_dirty_owner(env)
    owner_data = env.requesters[OWNER].lines[LINE][1]
    node = answer_writes(env, [ERR_DERR, ERR_NDERR])

    txn = await step(env, REQUESTER, "CleanInvalid", ADDR)
    expect_comp(txn, ERR_DERR)
    expect(node.write_errors == 1, f"the memory node answered {node.write_errors} writes with an error, expected 1")
    got = env.store.read(LINE)[0]
    expect(got == owner_data, f"memory holds {got:#x}, expected the owner's data {owner_data:#x}")
    await finish(env)


@cocotb.test()
async def clean_invalid_dirty_slc_line_and_clean_owner(dut):
    """The owner has dropped its line clean, so its answer brings no data and the dirty SLC line is the one
    written. Memory answers NDERR, and the Comp carries NDERR."""
    env = await start(dut)
    await own_line(env, OWNER, ADDR, dirty=True)
    await step(env, OWNER, "WriteCleanFull", ADDR)
    slc_data = env.model.slc.data[env.model.slc.lookup(LINE)]
    node = answer_writes(env, [ERR_NDERR, ERR_DERR])

    txn = await step(env, REQUESTER, "CleanInvalid", ADDR)
    expect_comp(txn, ERR_NDERR)
    expect(node.write_errors == 1, f"the memory node answered {node.write_errors} writes with an error, expected 1")
    got = env.store.read(LINE)[0]
    expect(got == slc_data, f"memory holds {got:#x}, expected the SLC line {slc_data:#x}")
    await finish(env)


@cocotb.test()
async def clean_invalid_owner_write_answered_derr(dut):
    """CleanInvalid snoops a UD owner out and writes its dirty data, which memory answers DERR, so the
    Comp carries DERR (random-mix seed 25 reduced)."""
    env = await start(dut)
    await own_line(env, OWNER, ADDR, dirty=True)
    node = answer_writes(env, [ERR_DERR])

    txn = await step(env, REQUESTER, "CleanInvalid", ADDR)
    expect_comp(txn, ERR_DERR)
    expect(node.write_errors == 1, f"the memory node answered {node.write_errors} writes with an error, expected 1")
    await finish(env)


async def atomic_with_read_errors(env, opcode, index, errors):
    """An atomic of a line that only memory holds, whose read answers `errors` on beats 0 and 1."""
    addr = line_addr(900 + index) | 0x08
    line = addr >> 6
    node = env.memory[env.model.cfg.mem_node(addr)]
    node.read_errors[line] = errors
    env.model.memory_read_errors = {line: errors}
    before = env.model.mem_read(line)[0]
    size = 4 if opcode == "AtomicCompare" else 3
    txn = await atomic(env, ATOMIC_REQUESTER, opcode, addr, size, 0, operand(env, opcode, size, addr))
    del node.read_errors[line]
    env.model.memory_read_errors = {}

    # Not performed: memory keeps the line, and a later read sees it unchanged
    expect(txn.plan.new_line is None, f"{txn}: the model performed the atomic")
    again = await step(env, ATOMIC_REQUESTER, "ReadOnce", addr)
    expect(again.data == before, f"{txn}: the line changed after its memory read answered an error")
    return txn, before


def expect_beats(txn, errors, before):
    for beat, err in enumerate(errors):
        flit = txn.beats[beat]
        want = 0 if err == ERR_NDERR else (before >> (256 * beat)) & ((1 << 256) - 1)
        expect(flit["resp_err"] == err, f"{txn}: beat {beat} resp_err {ERROR_NAMES.get(flit['resp_err'])}, "
               f"expected {ERROR_NAMES[err]}")
        expect(flit["data"] == want, f"{txn}: beat {beat} data {flit['data']:#x}, expected {want:#x}")


@cocotb.test()
async def atomic_load_read_nderr_on_beat_1(dut):
    """AtomicLoad whose memory read answers OK then NDERR: beat 0 has the memory data, beat 1 is zero."""
    env = await start(dut)
    errors = (ERR_OK, ERR_NDERR)
    txn, before = await atomic_with_read_errors(env, "AtomicLoad", 0, errors)
    expect_beats(txn, errors, before)
    await finish(env)


@cocotb.test()
async def atomic_swap_read_nderr_on_beat_0(dut):
    """AtomicSwap whose memory read answers NDERR then OK."""
    env = await start(dut)
    errors = (ERR_NDERR, ERR_OK)
    txn, before = await atomic_with_read_errors(env, "AtomicSwap", 1, errors)
    expect_beats(txn, errors, before)
    await finish(env)


@cocotb.test()
async def atomic_store_read_derr_then_nderr(dut):
    """AtomicStore whose memory read answers DERR on beat 0 and NDERR on beat 1: Comp carries DERR."""
    env = await start(dut)
    txn, _ = await atomic_with_read_errors(env, "AtomicStore", 2, (ERR_DERR, ERR_NDERR))
    expect_comp(txn, ERR_DERR)
    await finish(env)


@cocotb.test()
async def atomic_store_read_nderr_then_derr(dut):
    """AtomicStore whose memory read answers NDERR on beat 0 and DERR on beat 1: Comp carries DERR,
    because only an access that is NDERR on both beats gives NDERR."""
    env = await start(dut)
    txn, _ = await atomic_with_read_errors(env, "AtomicStore", 3, (ERR_NDERR, ERR_DERR))
    expect_comp(txn, ERR_DERR)
    await finish(env)


@cocotb.test()
async def partial_stash_read_nderr_on_beat_1(dut):
    """A partial stash to a line only memory holds, read back OK then NDERR, is accepted. Both beats
    hold written bytes, so the target gets them: beat 1 carries DERR, its unwritten bytes are zero
    and their words poisoned, and the requester gets Comp OK."""
    env = await start(dut)
    addr = line_addr(940)
    line = addr >> 6
    target = env.requesters[9]
    node = env.memory[env.model.cfg.mem_node(addr)]
    errors = (ERR_OK, ERR_NDERR)
    node.read_errors[line] = errors
    env.model.memory_read_errors = {line: errors}
    data = env.rng.getrandbits(512)
    be = ((1 << 16) - 1) | (((1 << 16) - 1) << 32)
    txn = env.requesters[REQUESTER].request("WriteUniquePtlStash", addr, data=data, be=be, stash_nid=target.nid)
    await env.wait_done([txn], limit=5_000)
    await env.drain()
    del node.read_errors[line]
    env.model.memory_read_errors = {}

    expect(getattr(txn.plan, "stash_accepted", False), f"{txn}: the target did not take the stash")
    expect_comp(txn, ERR_OK)
    held = target.lines[line][1]
    for byte in range(64):
        if (be >> byte) & 1:
            got = (held >> (8 * byte)) & 0xFF
            want = (data >> (8 * byte)) & 0xFF
            expect(got == want, f"{txn}: target byte {byte} is {got:#x}, written {want:#x}")
    want_poison = 0b1100 << 4
    got_poison = target.poison[line]
    expect(got_poison == want_poison, f"{txn}: target poison {got_poison:#x}, expected {want_poison:#x}")
    expect(txn.plan.stash_beat_err == [ERR_OK, ERR_DERR], f"{txn}: the model gives beats {txn.plan.stash_beat_err}")
    await finish(env)


async def partial_stash_full_beat_with_error(env, index, err, accept=True):
    """A partial stash that writes line bytes 0 to 47, whose memory line is read with err on beat 0
    and OK on beat 1. Beat 0 holds only written bytes, so it carries no error: an accepting target
    gets it with OK and no poison, and after a decline a ReadOnce gets it so. The requester gets
    Comp OK either way."""
    addr = line_addr(index)
    line = addr >> 6
    target = env.requesters[9]
    target.stash_accept = 1.0 if accept else 0.0
    node = env.memory[env.model.cfg.mem_node(addr)]
    errors = (err, ERR_OK)
    node.read_errors[line] = errors
    env.model.memory_read_errors = {line: errors}
    data = env.rng.getrandbits(512)
    be = (1 << 48) - 1
    txn = env.requesters[REQUESTER].request("WriteUniquePtlStash", addr, data=data, be=be, stash_nid=target.nid)
    await env.wait_done([txn], limit=5_000)
    await env.drain()
    del node.read_errors[line]
    env.model.memory_read_errors = {}
    target.stash_accept = 1.0

    expect(getattr(txn.plan, "stash_accepted", False) == accept, f"{txn}: the target's answer was not the one asked for")
    expect_comp(txn, ERR_OK)
    expect(txn.plan.stash_beat_err[0] == ERR_OK, f"{txn}: the model gives beats {txn.plan.stash_beat_err}")
    if accept:
        held = target.lines[line][1]
        poison = target.poison[line] & 0xF
        err0 = txn.plan.stash_beat_err[0]
    else:
        again = await step(env, REQUESTER + 1, "ReadOnce", addr)
        expect(again.data_origin == "node", f"{again}: data came from {again.data_origin}, expected the node")
        held = again.beats[0]["data"]
        poison = again.beats[0]["poison"]
        err0 = again.beats[0]["resp_err"]
    for byte in range(32):
        got = (held >> (8 * byte)) & 0xFF
        want = (data >> (8 * byte)) & 0xFF
        expect(got == want, f"{txn}: beat 0 byte {byte} is {got:#x}, written {want:#x}")
    expect(poison == 0, f"{txn}: beat 0 poison {poison:#x}, expected none")
    expect(err0 == ERR_OK, f"{txn}: beat 0 resp_err {ERROR_NAMES[err0]}, expected OK")


@cocotb.test()
async def partial_stash_full_beat_derr(dut):
    """Beat 0 of a partial stash is written whole and memory answers it DERR: the target gets OK."""
    env = await start(dut)
    await partial_stash_full_beat_with_error(env, 970, ERR_DERR)
    await finish(env)


@cocotb.test()
async def partial_stash_full_beat_nderr_declined(dut):
    """Beat 0 of a partial stash is written whole and memory answers it NDERR. The target declines,
    and a ReadOnce gets the beat with OK."""
    env = await start(dut)
    await partial_stash_full_beat_with_error(env, 972, ERR_NDERR, accept=False)
    await finish(env)


async def partial_stash_nderr_beat_without_bytes(env, index, accept, part_id=0):
    """A partial stash with bytes 0 to 15 written, whose memory line is read OK then NDERR, so beat 1
    has no written byte and no data. The target accepts or declines, and a ReadOnce follows."""
    addr = line_addr(960 + index)
    line = addr >> 6
    target = env.requesters[9]
    target.stash_accept = 1.0 if accept else 0.0
    node = env.memory[env.model.cfg.mem_node(addr)]
    errors = (ERR_OK, ERR_NDERR)
    node.read_errors[line] = errors
    env.model.memory_read_errors = {line: errors}
    data = env.rng.getrandbits(512)
    be = (1 << 16) - 1
    txn = env.requesters[REQUESTER].request("WriteUniquePtlStash", addr, data=data, be=be, stash_nid=target.nid,
                                            part_id=part_id)
    await env.wait_done([txn], limit=5_000)
    await env.drain()
    del node.read_errors[line]
    env.model.memory_read_errors = {}
    target.stash_accept = 1.0

    expect(getattr(txn.plan, "stash_answered", False), f"{txn}: no SnpStash was answered")
    expect(getattr(txn.plan, "stash_accepted", False) == accept, f"{txn}: the target's answer was not the one asked for")
    expect_comp(txn, ERR_OK)
    again = await step(env, REQUESTER + 1, "ReadOnce", addr)
    return txn, again, data


def expect_void_beat_kept(txn, again, data):
    """Beat 0 holds the written bytes over memory's beat, beat 1 is zero in poisoned words."""
    beat0 = again.beats[0]
    for byte in range(16):
        got = (beat0["data"] >> (8 * byte)) & 0xFF
        want = (data >> (8 * byte)) & 0xFF
        expect(got == want, f"{again}: byte {byte} is {got:#x}, written {want:#x}")
    beat1 = again.beats[1]
    expect(beat1["poison"] == 0xF, f"{again}: beat 1 poison {beat1['poison']:#x}, expected 0xf")
    expect(beat1["data"] == 0, f"{again}: beat 1 data {beat1['data']:#x}, expected zero")
    expect(beat0["resp_err"] == ERR_OK and beat1["resp_err"] == ERR_OK,
           f"{again}: resp_err {beat0['resp_err']} {beat1['resp_err']}, expected OK on both beats")


@cocotb.test()
async def partial_stash_nderr_beat_without_bytes_accepted(dut):
    """The target takes beat 1, which has no written byte, as memory answered it: zero data with NDERR."""
    env = await start(dut)
    txn, _, _ = await partial_stash_nderr_beat_without_bytes(env, 0, accept=True)
    expect(txn.plan.stash_beat_err == [ERR_OK, ERR_NDERR], f"{txn}: the model gives beats {txn.plan.stash_beat_err}")
    held = env.requesters[9].lines[txn.line][1]
    expect(held >> 256 == 0, f"{txn}: the target holds beat 1 as {held >> 256:#x}, expected zero")
    await finish(env)


@cocotb.test()
async def partial_stash_nderr_beat_without_bytes_declined(dut):
    """After a decline the kept line goes into the SLC with beat 1 zero in poisoned words, and a ReadOnce
    gets the poison bits, never memory's NDERR beat as good data."""
    env = await start(dut)
    txn, again, data = await partial_stash_nderr_beat_without_bytes(env, 1, accept=False)
    expect(again.data_origin == "node", f"{again}: data came from {again.data_origin}, expected the node")
    expect_void_beat_kept(txn, again, data)
    await finish(env)


@cocotb.test()
async def partial_stash_nderr_beat_without_bytes_declined_to_memory(dut):
    """The same decline in a partition without SLC ways, so the kept line is written to memory, which
    then holds beat 1 zero in poisoned words."""
    env = await start(dut)
    part_id = 5
    await set_way_mask(env, part_id, 0)
    txn, again, data = await partial_stash_nderr_beat_without_bytes(env, 2, accept=False, part_id=part_id)
    expect(txn.plan.fill[0] == "memory", f"{txn}: the model placed the kept line as {txn.plan.fill[0]}")
    held, poison = env.store.read(txn.line)
    expect(held >> 256 == 0 and poison == 0xF0,
           f"{txn}: memory holds beat 1 as {held >> 256:#x} with poison {poison:#x}, expected zero and 0xf0")
    expect_void_beat_kept(txn, again, data)
    await finish(env)
