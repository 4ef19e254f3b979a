"""Throughput of 20,000 random requests at an 80% SLC hit ratio, with no mesh backpressure."""

# This module runs on the simulator of make test like every other. Neither dv/run/run.py nor the
# Makefile chooses a simulator per suite or module, so a faster one is not an option here yet.

import cocotb
from cocotb.triggers import RisingEdge

from hnf_accept import RequestLog, made_by
from hnf_common import expect, finish, start
from test_acceptance import BUDGET_MIX, HIT_TARGET, RATE_TARGET, READ_MIX, MixSource, fill_slc, spread_lines

PASS_BUDGET = 0.95
PASS_EVENTS = ("PIPE_PASS", "PIPE_REPLAY", "PIPE_COMPLETE")


async def pass_counts(env):
    return {name: await env.apb.read(env.regs.SHN_EVT_CNT(counter)) for counter, name in enumerate(PASS_EVENTS)}


async def rate(env, mix, requests, label, check_passes):
    """Issue the mix as fast as the node takes it; returns the problems found, with the figures logged."""
    for node in env.memory:
        node.latency = (100, 100)
    hot = spread_lines(env, 1024, 2)
    await fill_slc(env, hot)
    for counter, name in enumerate(PASS_EVENTS):
        await env.apb.write(env.regs.SHN_EVT_SEL(counter), env.regs[f"SHN_EVT_{name}"])
        await env.apb.write(env.regs.SHN_EVT_CNT(counter), 0)
    source = MixSource(env, mix, hot)
    log = RequestLog(env)
    events = dict(env.model.events)
    cap = 56
    issued = 0
    while issued < requests:
        outstanding = sum(len(agent.outstanding) for agent in env.requesters.values())
        while outstanding < cap and issued < requests and len(env.req_link.queue) < 6:
            if source.issue() is not None:
                issued += 1
                outstanding += 1
        await RisingEdge(env.clock)
    while len(log.sent) < requests + log.retried:
        await RisingEdge(env.clock)
    passes = await pass_counts(env)

    first, last = log.sent[0], log.sent[-1]
    window = last - first + 1
    accepted = len(log.sent) - log.retried
    request_rate = accepted / window
    hits = env.model.events["SLC_READ_HIT"] - events.get("SLC_READ_HIT", 0)
    misses = env.model.events["SLC_READ_MISS"] - events.get("SLC_READ_MISS", 0)
    hit_ratio = hits / max(1, hits + misses)
    # The counters ran from before the first request to just after the last one entered the node
    pass_rate = passes["PIPE_PASS"] / window
    deciding = passes["PIPE_PASS"] - passes["PIPE_REPLAY"] - passes["PIPE_COMPLETE"]
    env.log.info(f"{label}: mix run {source.described()}")
    env.log.info(f"{label}: {accepted} requests accepted in {window} cycles = {request_rate:.3f} a cycle "
                 f"({log.retried} retries), SLC read hit ratio {hit_ratio:.3f}, target {RATE_TARGET} a cycle; "
                 f"{made_by('test_throughput.py::' + label)}")
    env.log.info(f"{label}: pipeline passes {passes['PIPE_PASS']} = {pass_rate:.3f} a cycle "
                 f"({passes['PIPE_PASS'] / accepted:.3f} a request): {deciding} deciding or other, "
                 f"{passes['PIPE_COMPLETE']} completing, {passes['PIPE_REPLAY']} replays; budget {PASS_BUDGET} "
                 f"a cycle at {RATE_TARGET} requests a cycle")
    expect(abs(hit_ratio - HIT_TARGET) <= 0.05, f"the stimulus missed the 80% hit ratio ({hit_ratio:.3f}), so the "
           f"figure is not at the requirement's conditions")
    problems = []
    if request_rate < RATE_TARGET:
        problems.append(f"{request_rate:.3f} requests accepted a cycle, target {RATE_TARGET}")
    if check_passes:
        expect(passes["PIPE_PASS"] >= accepted, f"{passes['PIPE_PASS']} passes counted for {accepted} requests, "
               f"so the pass counter does not count every deciding pass")
        if pass_rate * RATE_TARGET / max(request_rate, 1e-9) > PASS_BUDGET:
            problems.append(f"{passes['PIPE_PASS'] / accepted:.3f} passes a request, which is "
                            f"{passes['PIPE_PASS'] / accepted * RATE_TARGET:.3f} a cycle at {RATE_TARGET} requests "
                            f"a cycle, budget {PASS_BUDGET}")
    try:
        await finish(env, limit=200_000)
    except AssertionError as error:
        problems.append(f"end-of-test check: {error}")
    return problems


@cocotb.test()
async def random_mix_rate(dut):
    """The budgets' mix of reads, copy-backs, upgrades and I/O writes."""
    env = await start(dut, watchdog=2_000_000)
    problems = await rate(env, BUDGET_MIX, 20_000, "random_mix_rate", check_passes=True)
    expect(not problems, "; ".join(problems))


@cocotb.test()
async def random_read_rate(dut):
    """The budgets' reads alone, which DAT-out bounds at 0.625 a cycle; a measurement only."""
    env = await start(dut, watchdog=2_000_000)
    problems = await rate(env, READ_MIX, 20_000, "random_read_rate", check_passes=False)
    expect(not [p for p in problems if not p.endswith(f"target {RATE_TARGET}")], "; ".join(problems))
