"""Shared steps of the top-level tests."""

from hnf_env import HnfEnv
from hnf_flits import ST_I, ST_SC, ST_UC, ST_UD

# The RAM instances holding the SLC tags and the snoop filter are not known to the testbench yet, so
# every test reports the array contents as not checked, and test_arrays fails until they are.
ARRAY_PATHS = None


def arrays_status(env):
    if ARRAY_PATHS is None:
        env.log.warning("SLC and SF contents: NOT YET CHECKED (the RAM instance names are not known)")
        return "not checked"
    return "checked"


async def start(dut, watchdog=200_000, **config):
    env = HnfEnv(dut, watchdog=watchdog)
    await env.bring_up(**config)
    return env


async def finish(env, limit=40_000):
    await env.drain(limit)
    env.scoreboard.final_check()
    arrays_status(env)
    env.log.info(f"{env.scoreboard.checked_responses} responses checked in {env.cycle} cycles")


async def read(env, requester, opcode, addr, **fields):
    """Issue one read and wait for its CompAck."""
    txn = env.requesters[requester].read(opcode, addr, **fields)
    await env.wait_done([txn])
    return txn


def expect(condition, text):
    if not condition:
        raise AssertionError(text)


def sf_set_lines(env, sf_set, count, tag_base=0x2000):
    geo = env.model.geo
    return [geo.sf_line(sf_set, tag_base + index) << 6 for index in range(count)]


def slc_set_lines(env, slc_set, count, tag_base=0x3000):
    geo = env.model.geo
    return [geo.slc_line(slc_set, tag_base + index) << 6 for index in range(count)]


__all__ = ["ST_I", "ST_SC", "ST_UC", "ST_UD", "start", "finish", "read", "expect", "sf_set_lines",
           "slc_set_lines", "arrays_status"]
