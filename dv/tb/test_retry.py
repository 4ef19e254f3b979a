"""Retry with every general tracker busy, and protocol credits granted by QoS."""

import cocotb

from hnf_common import expect, finish, start


async def fill_trackers(env, count=60, latency=2000):
    for node in env.memory:
        node.latency = (latency, latency)
    reads = [env.requesters[index % 30].read("ReadShared", (0x10_0000 + index * 0x40) << 6)
             for index in range(count)]
    while sum(node.reads for node in env.memory) < count:
        await env.wait_cycles(1)
        expect(env.cycle < 50_000, "the tracker-filling reads did not all reach memory")
    return reads


@cocotb.test()
async def retry_and_grant_by_qos(dut):
    env = await start(dut, dmt=True, dct=True)
    await env.apb.write(env.regs.SHN_STARVE_THRESH, 0xFFFF)
    env.scoreboard.starve_thresh = 0xFFFF
    reads = await fill_trackers(env)
    qos_order = [3, 15, 0, 9, 15, 7, 1, 12, 4, 9, 2, 14]
    late = [env.requesters[index].read("ReadShared", (0x20_0000 + index) << 6, qos=qos)
            for index, qos in enumerate(qos_order)]
    await env.wait_cycles(200)
    expect(env.scoreboard.retries == len(late), f"{env.scoreboard.retries} RetryAcks, expected {len(late)}")
    await env.wait_done(reads + late, limit=30_000)
    expect(env.scoreboard.grants == len(late), f"{env.scoreboard.grants} PCrdGrants")
    expect(all(txn.retries == 1 for txn in late), "each late read was retried once")
    await finish(env)


@cocotb.test()
async def low_qos_not_starved(dut):
    """A low-QoS waiter is granted once it has waited past the starvation threshold."""
    env = await start(dut, dmt=True, dct=True)
    threshold = 300
    await env.apb.write(env.regs.SHN_STARVE_THRESH, threshold)
    env.scoreboard.starve_thresh = threshold
    for node in env.memory:
        node.latency = (150, 150)
    rng = env.rng
    stream = []
    low = None
    for index in range(3000):
        cluster = rng.randrange(30)
        if len(env.requesters[cluster].outstanding) < 4:
            stream.append(env.requesters[cluster].read("ReadShared", (0x31_0000 + index) << 6, qos=15))
        if index == 400:
            low = env.requesters[31].read("ReadShared", 0x30_0000 << 6, qos=0)
        await env.wait_cycles(1)
        if low is not None and low.done.is_set():
            break
    expect(low is not None and low.done.is_set(), "the low-QoS read was not served while high-QoS traffic went on")
    expect(low.retries >= 1, "the low-QoS read was never retried, so starvation was not exercised")
    waited = low.first_beat_cycle - low.first_sent_cycle
    env.log.info(f"low-QoS read served after {waited} cycles, {low.retries} retries, threshold {threshold}")
    await env.wait_done(stream, limit=30_000)
    await finish(env)
