"""Mesh responses and data that no tracker expects: one protocol-error record each, and no line buffer
written."""

import cocotb

from hnf_common import ST_SC, ST_UD, expect, finish, own_line, start
from hnf_flits import BE_ALL, DAT, DAT_OP, RSP, RSP_OP, resp


async def record(env):
    """Protocol-error record as (valid, code, count), cleared after the read."""
    regs = env.regs
    kind = regs.SHN_ERR_PROTOCOL
    status = await env.apb.read(regs.SHN_ERR_STATUS(kind))
    info = await env.apb.read(regs.SHN_ERR_INFO(kind))
    count = await env.apb.read(regs.SHN_ERR_COUNT(kind))
    await env.apb.write(regs.SHN_ERR_STATUS(kind), regs.SHN_ERR_STATUS_VALID | regs.SHN_ERR_STATUS_OVERFLOW)
    await env.apb.write(regs.SHN_ERR_COUNT(kind), 0)
    return bool(status & regs.SHN_ERR_STATUS_VALID), info & 0xF, count & regs.SHN_ERR_COUNT_MASK


def write_beats(env, src, txn_id, data=0):
    for beat in range(2):
        env.dat_link.send(DAT.pack(tgt_id=env.node_id, src_id=src, txn_id=txn_id,
                                   opcode=DAT_OP["NonCopyBackWrData"], data_id=beat, be=BE_ALL,
                                   data=data))


@cocotb.test()
async def idle_node_responses(dut):
    """CompAck and SnpResp for trackers that are not live, one at a time, each give code 3."""
    env = await start(dut)
    flits = [("CompAck", 5, 9), ("SnpResp", 7, 3), ("SnpResp", 100, 3), ("CompAck", 200, 9)]
    for opcode, txn_id, src in flits:
        env.rsp_link.send(RSP.pack(tgt_id=env.node_id, src_id=src, txn_id=txn_id, opcode=RSP_OP[opcode],
                                   resp=resp(0)))
        await env.wait_cycles(40)
        valid, code, count = await record(env)
        expect(valid and code == env.regs.SHN_PERR_IDLE_TRACKER and count == 1,
               f"{opcode} with txn_id {txn_id} on an idle node: record valid {valid}, code {code}, count "
               f"{count}, expected one record with code 3")
    await finish(env)


@cocotb.test()
async def idle_node_write_data(dut):
    """Write data for an idle tracker and for a txn_id of 64 or more: each beat is dropped with code 3."""
    env = await start(dut)
    for txn_id in (9, 70):
        write_beats(env, 9, txn_id)
        await env.wait_cycles(40)
        valid, code, count = await record(env)
        expect(valid and code == env.regs.SHN_PERR_IDLE_TRACKER and count == 2,
               f"two NonCopyBackWrData beats with txn_id {txn_id} on an idle node: record valid {valid}, "
               f"code {code}, count {count}, expected code 3 counted twice")

    # Two CompAcks a cycle behind two write beats. A DAT flit is checked a cycle later than an RSP
    # flit, so the drops meet in the same cycles, and each still counts.
    write_beats(env, 9, 12)
    await env.wait_cycles(1)
    for _ in range(2):
        env.rsp_link.send(RSP.pack(tgt_id=env.node_id, src_id=9, txn_id=12, opcode=RSP_OP["CompAck"]))
    await env.wait_cycles(40)
    valid, code, count = await record(env)
    expect(valid and code == env.regs.SHN_PERR_IDLE_TRACKER and count == 4,
           f"two write beats and two CompAcks on an idle node: record valid {valid}, code {code}, "
           f"count {count}, expected code 3 counted four times")
    await finish(env)


@cocotb.test()
async def write_data_while_snoop_data_is_due(dut):
    """Write data with the txn_id of a tracker that waits for dirty snoop data is dropped with code 2,
    and the reader still gets the snooped cluster's line."""
    env = await start(dut, dct=False)
    addr = 0x4_3210 << 6
    owner = env.requesters[5]
    await own_line(env, 5, addr, dirty=True)
    expect(owner.state(addr >> 6) == ST_UD, "cluster 5 does not hold the line in UD")
    owner.hold_snoops = True
    txn = env.requesters[7].read("ReadShared", addr)
    for _ in range(2_000):
        if owner.held_snoops:
            break
        await env.wait_cycles(1)
    expect(len(owner.held_snoops) == 1, "cluster 5 got no snoop")
    snoop = owner.held_snoops[0]
    tracker = snoop["txn_id"]

    write_beats(env, 9, tracker)
    await env.wait_cycles(200)
    owner.release_snoops()
    expect(owner.state(addr >> 6) == ST_SC, "cluster 5 did not keep the line in SC")
    await env.wait_done([txn], limit=5_000)
    valid, code, count = await record(env)
    expect(valid and code == env.regs.SHN_PERR_UNEXPECTED and count == 2,
           f"write data for tracker {tracker}, which waits for snoop data: record valid {valid}, code {code}, "
           f"count {count}, expected code 2 counted twice")
    await finish(env)
