"""Random ReadShared and ReadClean traffic on fixed seeds, with backpressure on every channel."""

import cocotb

import hnf_common
from hnf_common import finish, start


async def random_traffic(dut, seed, requests, dmt, dct, withhold, gap, sf_sets=4, lines_per_set=20, check_every=0):
    env = await start(dut, dmt=dmt, dct=dct)
    env.rng.seed(seed)
    env.set_backpressure(withhold=withhold, gap=gap)
    rng = env.rng
    for node in env.memory:
        node.latency = (10, 80)
    geo = env.model.geo
    pool = []
    for index in range(sf_sets):
        sf_set = rng.randrange(geo.sf_sets)
        pool += [geo.sf_line(sf_set, rng.getrandbits(20)) << 6 for _ in range(lines_per_set)]
    pool += [rng.getrandbits(42) << 6 for _ in range(64)]
    issued = 0
    # Outstanding reads stay below the general trackers, so no read is retried; the retry tests cover
    # that, on lines that never meet
    cap = 48
    last_progress = env.cycle
    while issued < requests:
        if sum(len(a.outstanding) for a in env.requesters.values()) >= cap:
            await env.wait_cycles(1)
            if env.cycle - last_progress > 20_000:
                raise AssertionError(f"no request finished for 20,000 cycles; {env.outstanding_summary()}")
            continue
        last_progress = env.cycle
        agent = env.requesters[rng.randrange(32)]
        addr = rng.choice(pool)
        line = addr >> 6
        roll = rng.random()
        if roll < 0.08:
            agent.drop_clean(line)
        elif roll < 0.16:
            agent.store(line, rng.getrandbits(512))
        elif len(agent.outstanding) < 6 and agent.state(line) == 0 and not any(
                t.line == line for t in agent.outstanding.values()):
            agent.read(rng.choice(["ReadShared", "ReadShared", "ReadClean"]), addr | rng.randrange(64),
                       qos=rng.randrange(16),
                       excl=1 if rng.random() < 0.1 else 0)
            issued += 1
            if check_every and issued % check_every == 0 and hnf_common.ARRAY_PATHS is not None:
                # Bursts: drain, then compare every set the model holds with the RAMs
                await env.drain()
                mismatches = hnf_common.compare_arrays(env)
                if mismatches:
                    raise AssertionError(f"after {issued} requests: " + "; ".join(mismatches[:3]))
        await env.wait_cycles(rng.randrange(0, 3))
    await finish(env, limit=100_000)
    env.log.info(f"seed {seed}: {issued} requests, {env.scoreboard.retries} retries, "
                 f"{env.model.events['SF_BACK_INV']} back-invalidations, {env.model.events['DCT']} forwards")


@cocotb.test()
async def seed_5_spread_lines_backpressure(dut):
    """Lines spread over the whole snoop filter, so no set fills up."""
    await random_traffic(dut, 5, 1500, dmt=True, dct=True, withhold=0.3, gap=0.2, sf_sets=0)


@cocotb.test()
async def seed_6_bursts_checked(dut):
    """Traffic in bursts of 20 requests, with the SLC and SF compared after each burst."""
    await random_traffic(dut, 3, 600, dmt=False, dct=False, withhold=0.2, gap=0.1, sf_sets=2, check_every=20)


@cocotb.test()
async def seed_1_no_backpressure(dut):
    await random_traffic(dut, 1, 1500, dmt=True, dct=True, withhold=0.0, gap=0.0)


@cocotb.test()
async def seed_2_backpressure(dut):
    await random_traffic(dut, 2, 1500, dmt=True, dct=True, withhold=0.3, gap=0.2)


@cocotb.test()
async def seed_3_no_dmt_no_dct(dut):
    await random_traffic(dut, 3, 1000, dmt=False, dct=False, withhold=0.2, gap=0.1)


@cocotb.test()
async def seed_4_heavy_backpressure(dut):
    await random_traffic(dut, 4, 800, dmt=True, dct=True, withhold=0.7, gap=0.5, sf_sets=2)
