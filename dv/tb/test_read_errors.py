"""Reads whose memory data carries an error on one beat or on both."""

import cocotb

from hnf_common import expect, fill_slc_set, finish, read, start
from hnf_model import ERR_DERR, ERR_NDERR, ERR_OK, ERRK_MEM_ERR

ADDR = 0x0000_0E2F_1A80
ERROR_NAMES = {ERR_OK: "OK", ERR_DERR: "DERR", ERR_NDERR: "NDERR"}
BEAT_MASK = (1 << 256) - 1


def memory_answers(env, addr, errors):
    """The memory node of the line answers its reads with these resp_err values on beats 0 and 1."""
    line = addr >> 6
    node = env.memory[env.model.cfg.mem_node(addr)]
    node.read_errors[line] = errors
    env.model.memory_read_errors = {line: errors}
    return node


def memory_answers_cleanly(env, addr):
    env.memory[env.model.cfg.mem_node(addr)].read_errors.pop(addr >> 6, None)
    env.model.memory_read_errors = {}


async def memory_error_count(env):
    return await env.apb.read(env.regs.SHN_ERR_COUNT(ERRK_MEM_ERR))


def expect_beats(txn, errors, memory_data, zero_nderr):
    """Each beat carries its own error. Through the node an NDERR beat is zero, and every other
    beat has the memory data."""
    for beat, err in enumerate(errors):
        flit = txn.beats[beat]
        got = ERROR_NAMES.get(flit["resp_err"], flit["resp_err"])
        expect(flit["resp_err"] == err, f"{txn}: beat {beat} resp_err {got}, expected {ERROR_NAMES[err]}")
        want = (memory_data >> (256 * beat)) & BEAT_MASK
        if err == ERR_NDERR and zero_nderr:
            want = 0
        expect(flit["data"] == want, f"{txn}: beat {beat} data {flit['data']:#x}, expected {want:#x}")


async def node_read(dut, errors, opcode="ReadShared", requester=5):
    env = await start(dut, dmt=False, dct=True)
    memory_data = env.model.mem_read(ADDR >> 6)[0]
    memory_answers(env, ADDR, errors)
    txn = await read(env, requester, opcode, ADDR)
    memory_answers_cleanly(env, ADDR)

    expect(txn.data_origin == "node", f"data came from {txn.data_origin}")
    expect_beats(txn, errors, memory_data, zero_nderr=True)
    count = await memory_error_count(env)
    expect(count == 1, f"ERR_COUNT of memory errors is {count}, expected 1")
    await finish(env)


@cocotb.test()
async def node_read_nderr_on_beat_1(dut):
    """ReadShared into the node, memory answers OK then NDERR: beat 0 has the data with OK."""
    await node_read(dut, (ERR_OK, ERR_NDERR))


@cocotb.test()
async def node_read_nderr_on_beat_0(dut):
    """ReadClean into the node, memory answers NDERR then OK."""
    await node_read(dut, (ERR_NDERR, ERR_OK), opcode="ReadClean")


@cocotb.test()
async def node_read_nderr_then_derr(dut):
    """ReadShared into the node, memory answers NDERR then DERR."""
    await node_read(dut, (ERR_NDERR, ERR_DERR))


@cocotb.test()
async def node_read_nderr_on_both_beats(dut):
    """NDERR for the whole access gives zero data and NDERR on both beats, as before."""
    await node_read(dut, (ERR_NDERR, ERR_NDERR))


@cocotb.test()
async def dmt_read_nderr_on_beat_1(dut):
    """A DMT read goes past the node, so the requester gets each beat as memory sent it and the node
    makes no record."""
    env = await start(dut, dmt=True, dct=True)
    errors = (ERR_OK, ERR_NDERR)
    memory_data = env.model.mem_read(ADDR >> 6)[0]
    memory_answers(env, ADDR, errors)
    txn = await read(env, 6, "ReadShared", ADDR)
    memory_answers_cleanly(env, ADDR)

    expect(txn.data_origin.startswith("memory"), f"data came from {txn.data_origin}")
    expect_beats(txn, errors, memory_data, zero_nderr=False)
    count = await memory_error_count(env)
    expect(count == 0, f"ERR_COUNT of memory errors is {count}, expected 0")
    await finish(env)


@cocotb.test()
async def instruction_fill_nderr_on_beat_0(dut):
    """An allocating instruction read whose memory data has NDERR on beat 0 answers each beat's own
    error and leaves the line out of the SLC, so the next read of the line goes to memory again."""
    env = await start(dut, dmt=True, dct=True, instr_alloc=True)
    errors = (ERR_NDERR, ERR_OK)
    node = memory_answers(env, ADDR, errors)
    memory_data = env.model.mem_read(ADDR >> 6)[0]
    txn = await read(env, 19, "ReadShared", ADDR, instr=1)
    memory_answers_cleanly(env, ADDR)

    expect(txn.data_origin == "node", f"an allocating instruction read came from {txn.data_origin}")
    expect_beats(txn, errors, memory_data, zero_nderr=True)
    expect(env.model.slc.lookup(ADDR >> 6)[1] is None, "the model filled the line")
    reads = node.reads
    again = await read(env, 20, "ReadShared", ADDR, instr=1)
    expect(node.reads == reads + 1, "the second read did not go to memory, so the line was filled")
    expect(again.data == memory_data, f"{again}: data {again.data:#x}, expected {memory_data:#x}")
    expect(env.model.slc.lookup(ADDR >> 6)[1] is not None, "a clean read did not fill the line")
    count = await memory_error_count(env)
    expect(count == 1, f"ERR_COUNT of memory errors is {count}, expected 1")
    await finish(env)


@cocotb.test()
async def instruction_fill_error_in_full_set(dut):
    """The same fill into a set whose ways all hold dirty lines, with NDERR on beat 1 only. The way
    is chosen only once good data is in, so no victim leaves and the set keeps its lines."""
    env = await start(dut, dmt=True, dct=True, instr_alloc=True)
    await fill_slc_set(env, ADDR, dirty=True)
    slc_set = env.model.geo.slc_set(ADDR >> 6)
    before = [entry.tag for entry in env.model.slc.row(slc_set) if entry.valid]
    errors = (ERR_OK, ERR_NDERR)
    memory_data = env.model.mem_read(ADDR >> 6)[0]
    memory_answers(env, ADDR, errors)
    txn = await read(env, 19, "ReadShared", ADDR, instr=1)
    memory_answers_cleanly(env, ADDR)

    expect_beats(txn, errors, memory_data, zero_nderr=True)
    expect(env.model.slc.lookup(ADDR >> 6)[1] is None, "the model filled the line")
    after = [entry.tag for entry in env.model.slc.row(slc_set) if entry.valid]
    expect(sorted(after) == sorted(before), f"set {slc_set:#x} changed in the model")
    writes = sum(node.write_count for node in env.memory)
    await finish(env)
    expect(sum(node.write_count for node in env.memory) == writes, "a victim was written to memory")
