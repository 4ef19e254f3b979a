"""SLC read-hit latency on an idle node, against the 14-cycle target."""

import cocotb

from hnf_common import expect, finish, read, start

TARGET = 14


@cocotb.test()
async def slc_hit_latency(dut):
    env = await start(dut, dmt=True, dct=True)
    addr = 0x0000_2468_0000
    await read(env, 1, "ReadShared", addr)
    env.requesters[1].store(addr >> 6, 0x5EED << 100)
    await read(env, 2, "ReadShared", addr)
    await env.drain()
    measured = []
    for cluster in (3, 4, 5, 6):
        txn = await read(env, cluster, "ReadShared", addr)
        expect(txn.data_origin == "node", f"cluster {cluster} was not served by the SLC")
        measured.append(txn.first_beat_cycle - txn.sent_cycle)
        await env.drain()
    env.log.info(f"SLC read hit, idle node: REQ flit to first DAT beat in {measured} cycles (target {TARGET})")
    expect(max(measured) <= TARGET, f"SLC hit latency {max(measured)} cycles, target {TARGET}")
    await finish(env)
