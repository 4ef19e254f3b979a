"""ReadShared, ReadClean and exclusive reads in each snoop-filter and SLC state."""

import cocotb

from hnf_common import ST_I, ST_SC, ST_UC, ST_UD, expect, finish, read, start
from hnf_model import ERR_EXOK, ERR_NDERR, Region

LINE_A = 0x0000_1234_5000
LINE_B = 0x0000_0ABC_D040


@cocotb.test()
async def miss_by_dmt(dut):
    env = await start(dut, dmt=True, dct=True)
    txn = await read(env, 1, "ReadShared", LINE_A)
    expect(txn.data_origin.startswith("memory"), f"data came from {txn.data_origin}")
    expect(env.requesters[1].state(LINE_A >> 6) == ST_UC, "a lone reader gets UC")
    txn = await read(env, 2, "ReadClean", LINE_B)
    expect(env.requesters[2].state(LINE_B >> 6) == ST_SC, "ReadClean grants SC")
    await finish(env)


@cocotb.test()
async def miss_to_node_without_dmt(dut):
    env = await start(dut, dmt=False, dct=True)
    txn = await read(env, 3, "ReadShared", LINE_A)
    expect(txn.data_origin == "node", f"data came from {txn.data_origin}")
    expect(env.memory[env.config.mem_node(LINE_A)].reads == 1, "one memory read")
    await finish(env)


@cocotb.test()
async def unique_owner_forwards(dut):
    env = await start(dut, dmt=True, dct=True)
    await read(env, 1, "ReadShared", LINE_A)
    txn = await read(env, 2, "ReadShared", LINE_A)
    expect(txn.data_origin == "cluster 1", f"clean owner did not forward ({txn.data_origin})")
    expect(env.requesters[1].state(LINE_A >> 6) == ST_SC, "the owner keeps SC")

    # A dirty owner forwards and passes the dirty data to the node, which keeps it in the SLC
    await read(env, 4, "ReadShared", LINE_B)
    env.requesters[4].store(LINE_B >> 6, 0x0BAD_CAFE << 200)
    txn = await read(env, 5, "ReadClean", LINE_B)
    expect(txn.data == 0x0BAD_CAFE << 200, "forwarded data is the owner's")
    txn = await read(env, 6, "ReadShared", LINE_B)
    expect(txn.data_origin == "node" and txn.data == 0x0BAD_CAFE << 200, "the SLC returns the passed data")
    expect(env.requesters[6].state(LINE_B >> 6) == ST_SC, "SC after an SLC hit")
    await finish(env)


@cocotb.test()
async def owner_without_dct(dut):
    env = await start(dut, dmt=True, dct=False)
    await read(env, 7, "ReadShared", LINE_A)
    env.requesters[7].store(LINE_A >> 6, 0x77 << 300)
    txn = await read(env, 8, "ReadShared", LINE_A)
    expect(txn.data_origin == "node" and txn.data == 0x77 << 300, "snoop data through the node")
    await read(env, 9, "ReadShared", LINE_B)
    txn = await read(env, 10, "ReadClean", LINE_B)
    expect(txn.data_origin == "node", "clean snoop data also comes through the node")
    await finish(env)


@cocotb.test()
async def owner_dropped_the_line(dut):
    env = await start(dut, dmt=True, dct=True)
    await read(env, 11, "ReadShared", LINE_A)
    expect(env.requesters[11].drop_clean(LINE_A >> 6), "silent drop")
    txn = await read(env, 12, "ReadShared", LINE_A)
    expect(txn.data_origin.startswith("memory"), f"fallback went to {txn.data_origin}")
    expect(env.requesters[12].state(LINE_A >> 6) == ST_SC, "SC after a snoop, also when it missed")
    await finish(env)


@cocotb.test()
async def shared_holders_are_not_snooped(dut):
    env = await start(dut, dmt=True, dct=True)
    for cluster in (13, 14, 15):
        await read(env, cluster, "ReadClean", LINE_A)
    snoops = env.snp_out.received
    txn = await read(env, 16, "ReadShared", LINE_A)
    expect(env.snp_out.received == snoops, "SC holders were snooped")
    expect(env.requesters[16].state(LINE_A >> 6) == ST_SC, "SC when others hold the line")
    await finish(env)


@cocotb.test()
async def exclusive_reads(dut):
    env = await start(dut, dmt=True, dct=True)
    txn = await read(env, 17, "ReadShared", LINE_A, excl=1)
    expect(all(beat["resp_err"] == ERR_EXOK for beat in txn.beats.values()), "EXOK by direct transfer")
    expect(env.model.monitors[17] == LINE_A >> 6, "monitor set")
    txn = await read(env, 18, "ReadClean", LINE_A, excl=1)
    expect(txn.data_origin == "node", "an exclusive read from a unique owner is not forwarded")
    await finish(env)


@cocotb.test()
async def instruction_fill_then_hit(dut):
    env = await start(dut, dmt=True, dct=True, instr_alloc=True)
    txn = await read(env, 19, "ReadShared", LINE_A, instr=1)
    expect(txn.data_origin == "node", "an allocating instruction read goes through the node")
    txn = await read(env, 20, "ReadShared", LINE_A)
    expect(txn.data_origin == "node", "hit")
    expect(env.model.events["SLC_READ_HIT"] == 1, "the model counted one hit")
    await finish(env)


@cocotb.test()
async def unmapped_address(dut):
    env = await start(dut, dmt=True, dct=True, regions=[Region(0, 0x0000_FFFF_F000)])
    txn = await read(env, 21, "ReadShared", 0x0100_0000_0000)
    expect(all(beat["resp_err"] == ERR_NDERR for beat in txn.beats.values()), "NDERR")
    expect(sum(node.reads for node in env.memory) == 0, "nothing was sent to memory")
    regs = env.regs
    status = await env.apb.read(regs.SHN_ERR_STATUS(regs.SHN_ERR_UNMAPPED))
    expect(status & regs.SHN_ERR_STATUS_VALID, "unmapped-address record valid")
    low = await env.apb.read(regs.SHN_ERR_ADDR_LO(regs.SHN_ERR_UNMAPPED))
    high = await env.apb.read(regs.SHN_ERR_ADDR_HI(regs.SHN_ERR_UNMAPPED))
    expect(high << 32 | low == 0x0100_0000_0000, f"recorded address {high:#x}_{low:#010x}")
    count = await env.apb.read(regs.SHN_ERR_COUNT(regs.SHN_ERR_UNMAPPED))
    expect(count == 1, f"error count {count}")
    expect(int(dut.irq_err_o.value) == 1, "error interrupt raised (enabled at reset)")
    await env.apb.write(regs.SHN_IRQ_STATUS, regs.SHN_IRQ_ERR(regs.SHN_ERR_UNMAPPED))
    await env.wait_cycles(2)
    expect(int(dut.irq_err_o.value) == 0, "error interrupt cleared by writing its status bit")
    await finish(env)
