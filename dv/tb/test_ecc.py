"""Single- and double-bit errors injected into the SLC data RAM model."""

import cocotb

from hnf_common import expect, finish, flip_data_bits, read, start
from hnf_model import ERR_DERR, ERR_OK


async def dirty_line_in_slc(env, addr, data):
    await read(env, 1, "ReadShared", addr)
    env.requesters[1].store(addr >> 6, data)
    await read(env, 2, "ReadShared", addr)
    await env.drain()
    slc_set, way = env.model.slc.lookup(addr >> 6)
    expect(way is not None, "the dirty snoop data did not reach the SLC in the model")
    return slc_set, way


@cocotb.test()
async def single_and_double_bit_errors(dut):
    env = await start(dut, dmt=True, dct=True)
    regs = env.regs
    addr = 0x0000_1357_9BC0
    data = int.from_bytes(bytes(range(64)), "little")
    slc_set, way = await dirty_line_in_slc(env, addr, data)

    # Single-bit error in beat 0, word 2: corrected, recorded, no interrupt at the reset enables
    flip_data_bits(env, slc_set, way, 0, 2, 1)
    txn = await read(env, 3, "ReadShared", addr)
    expect(txn.data == data and all(beat["poison"] == 0 for beat in txn.beats.values()), "corrected data")
    record = regs.SHN_ERR_ECC_CE
    expect(await env.apb.read(regs.SHN_ERR_STATUS(record)) & regs.SHN_ERR_STATUS_VALID, "CE record valid")
    low = await env.apb.read(regs.SHN_ERR_ADDR_LO(record))
    expect(low == (addr & 0xFFFF_FFC0) + 16, f"CE record address {low:#x}, expected the word's byte address")
    expect(int(dut.irq_err_o.value) == 0, "corrected errors are not enabled as interrupts after reset")

    # Double-bit error in beat 1, word 1: poisoned and DERR on that beat, recorded with an interrupt
    flip_data_bits(env, slc_set, way, 1, 1, 2)
    txn = await read(env, 4, "ReadShared", addr)
    expect(txn.beats[1]["poison"] == 0b0010 and txn.beats[1]["resp_err"] == ERR_DERR, "poison and DERR")
    expect(txn.beats[0]["resp_err"] == ERR_OK, "the clean beat carries OK")
    record = regs.SHN_ERR_ECC_UE
    low = await env.apb.read(regs.SHN_ERR_ADDR_LO(record))
    expect(low == (addr & 0xFFFF_FFC0) + 32 + 8, f"UE record address {low:#x}")
    expect(int(dut.irq_err_o.value) == 1, "uncorrected error interrupt")

    # The poison stays with the word, and a later read carries it with OK
    txn = await read(env, 5, "ReadShared", addr)
    expect(txn.beats[1]["poison"] == 0b0010 and txn.beats[1]["resp_err"] == ERR_OK, "poison kept, resp_err OK")
    await finish(env)
