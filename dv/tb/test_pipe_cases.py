"""Tag-pipeline cases at the top level."""

from pathlib import Path

import cocotb

from hnf_common import expect, finish, start
from test_murphi_cases import locked_set5, release_holders

CASES = Path(__file__).resolve().parents[1] / "tests" / "cases"

# Lines of one SLC set that the stream shares, so that the interlock keeps first passes waiting
STREAM_SET = 9
STREAM_CYCLES = 600


def stream_line(k):
    """Line k of SLC set STREAM_SET, built as the Murphi cases build set 5, as a byte address."""
    return ((k << 11) | (STREAM_SET ^ (k & 0x7FF))) << 6


@cocotb.test()
async def victim_busy_replay_under_new_requests(dut):
    """A miss whose only victim has a younger tracker, in a dense stream of new requests.

    Set 5 is full and ways 1 to 15 are locked, so the instruction fill of M, which takes its way at
    its deciding pass, can only take H. A ReadShared for H is sent right behind it, so a younger tracker for H is busy when M's pass searches the
    hazard CAM. Reads of fresh lines of one other SLC set follow at once, and the interlock
    keeps some of their first passes waiting in every cycle. M must finish while the stream still
    runs.
    """
    expect((CASES / "murphi_pipe_victim_younger_stream.yaml").is_file(),
           "murphi_pipe_victim_younger_stream.yaml is missing")
    env = await start(dut, dmt=True, dct=True, instr_alloc=True)
    geo = env.model.geo
    h_addr, m_addr, holders = await locked_set5(env)

    # Stream lines stay clear of the SF sets of set 5's lines, so that only the SLC set is shared
    busy_sf = {geo.sf_set(((k << 11) | (5 ^ k))) for k in range(17)}
    lines = [addr for addr in (stream_line(k) for k in range(1, 4000))
             if geo.slc_set(addr >> 6) == STREAM_SET and geo.sf_set(addr >> 6) not in busy_sf]
    # Short memory latency keeps the stream's trackers cycling, so that first passes of set 9
    # wait in every cycle behind the interlock
    for node in env.memory:
        node.latency = (4, 4)
    env.requesters[0].drop_clean(m_addr >> 6)
    fill = env.requesters[0].read("ReadShared", m_addr, instr=1)
    await env.wait_cycles(1)
    env.requesters[1].drop_clean(h_addr >> 6)
    read_h = env.requesters[1].read("ReadShared", h_addr)
    sent = env.cycle
    stream = []
    fill_cycle = None
    while env.cycle < sent + STREAM_CYCLES:
        for nid in range(2, 16):
            agent = env.requesters[nid]
            if len(agent.outstanding) < 4 and lines:
                stream.append(agent.read("ReadShared", lines.pop(0)))
        await env.wait_cycles(1)
        if fill_cycle is None and fill.done.is_set():
            fill_cycle = env.cycle
    await env.wait_done([fill, read_h], limit=5_000)
    env.log.info(f"{len(stream)} stream reads sent in {STREAM_CYCLES} cycles; M done "
                 f"{fill.done_cycle - sent} cycles after H's read")
    expect(len(stream) >= STREAM_CYCLES // 8, f"only {len(stream)} stream reads were sent")
    expect(fill_cycle is not None, f"M's instruction fill finished {fill.done_cycle - sent} cycles "
           f"after H's read, only after the stream of new requests stopped at {STREAM_CYCLES}")
    release_holders(env)
    await env.wait_done(holders + stream, limit=40_000)
    # M either evicted H or found every way locked and was not allocated; a read of H tells which
    env.requesters[4].drop_clean(h_addr >> 6)
    again = env.requesters[4].read("ReadShared", h_addr)
    await env.wait_done([again], limit=5_000)
    env.log.info(f"M {'evicted H' if again.data_origin.startswith('memory') else 'was not allocated'}")
    await finish(env, limit=60_000)
