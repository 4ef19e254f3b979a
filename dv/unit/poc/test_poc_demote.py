"""POC queue: a back-invalidation placed in front of the trackers of its line."""

import cocotb

from poc_env import N_LB, LineOrder, P, PocEnv, Request, resp

ST_SC = 1
LINE = 0x3_0000_2000


async def steps(env, count):
    for _ in range(count):
        await env.step()


def hit(request, word):
    return dict(slc_set=request.trk, slc_way=1, slc_lock=1, dsrc=P["DSRC_SLC"], grant=resp(ST_SC))


def bi_plan(request, word):
    if request.kind == P["TRK_BACK_INV"] or request.opcode == P["REQ_WRITE_UNIQUE_FULL"]:
        return dict(mem_write=1, wbq_idx=2)
    return hit(request, word)


def slow_dirty_snoop(request, cmd):
    return dict(data_rcvd=1, data_dirty=1, delay=20)


@cocotb.test()
async def back_invalidation_goes_in_front(dut):
    """Two reads of a line wait for their pass when a back-invalidation of the line is allocated.
    It acts at once, the first read waits for it, the second still waits for the first, and a
    read that arrives later links behind the second."""
    env = PocEnv(dut, None, snoop_reply=slow_dirty_snoop)
    order = LineOrder(env, bi_plan)
    gate_open = [False]
    env.gate["pass"] = lambda cycle: gate_open[0]
    await env.start()
    first = env.add(Request(trk=10, line=LINE))
    second = env.add(Request(trk=11, line=LINE))
    await steps(env, 4)
    bi = env.add(Request(trk=3, line=LINE, kind=P["TRK_BACK_INV"], presence=0x6, qos=15))
    await steps(env, 3)
    late = env.add(Request(trk=12, line=LINE))
    await steps(env, 2)
    gate_open[0] = True
    await env.run_until_idle()
    assert order.order[LINE] == [bi, first, second, late]
    order.check()
    assert order.acted(bi) < first.retired_at
    env.check_clean()


@cocotb.test()
async def displaced_pass_in_the_issue_register_replays(dut):
    """The head's first pass is already in the issue register when the back-invalidation is
    allocated. The pipeline takes it later and replays it, the tracker does not ask again while
    the back-invalidation lives, and its next pass follows the retirement. The queue flags the
    displaced tracker to the pipeline for exactly that time."""
    env = PocEnv(dut, None, snoop_reply=slow_dirty_snoop)
    order = LineOrder(env, bi_plan)
    gate_open = [False]
    env.gate["pass"] = lambda cycle: gate_open[0]
    await env.start()
    head = env.add(Request(trk=20, line=LINE))
    await steps(env, 4)
    assert int(dut.pass_valid_o.value) == 1, "the head's pass is not in the issue register"
    bi = env.add(Request(trk=40, line=LINE, kind=P["TRK_BACK_INV"], presence=0x1, qos=15))
    env.vcam_next_trk = head.trk
    await steps(env, 3)
    assert env.demoted_seen[-1] == 1, "the displaced head is not flagged"
    gate_open[0] = True
    while bi.retired_at is None and env.cycle_no < 400:
        await env.step()
        if bi.retired_at is None:
            assert env.demoted_seen[-1] == 1, f"cycle {env.cycle_no - 1}: the head is not flagged"
    await steps(env, 2)
    assert env.demoted_seen[-1] == 0, "the tracker is still flagged after the retirement"
    env.vcam_next_trk = 0
    await env.run_until_idle()
    passes = [cycle for cycle, _ in env.events_of("pass", head.trk)]
    assert len(passes) == 2, f"passes of the displaced head at {passes}"
    assert passes[0] < bi.retired_at <= passes[1]
    assert [trk for _, trk in order.demoted] == [head.trk]
    order.check()
    env.check_clean()


@cocotb.test()
async def displaced_write_holds_its_line_buffer(dut):
    """A WriteUniqueFull head holds its line buffer before its first pass, and has sent no
    DBIDResp, when a back-invalidation is placed in front of it. It sends DBIDResp only after its
    deciding pass, which follows the back-invalidation's retirement."""
    env = PocEnv(dut, None, snoop_reply=slow_dirty_snoop)
    order = LineOrder(env, bi_plan)
    gate_open = [False]
    env.gate["pass"] = lambda cycle: gate_open[0]
    await env.start()
    write = env.add(Request(trk=7, line=LINE, opcode=P["REQ_WRITE_UNIQUE_FULL"]))
    await steps(env, 6)
    assert env.events_of("lb_alloc"), "the write took no line buffer"
    assert not env.events_of("rsp", write.trk)
    env.add(Request(trk=41, line=LINE, kind=P["TRK_BACK_INV"], presence=0x3, qos=15))
    await steps(env, 2)
    gate_open[0] = True
    await env.run_until_idle()
    bi = env.requests[41]
    dbid = [cycle for cycle, info in env.events_of("rsp", write.trk)
            if info["cmd"]["kind"] in (P["RC_DBID"], P["RC_COMP_DBID"])]
    assert dbid and dbid[0] > bi.retired_at, f"DBIDResp at {dbid}, retirement at {bi.retired_at}"
    order.check()
    env.check_clean()


@cocotb.test()
async def back_invalidations_back_to_back(dut):
    """Two back-invalidations in consecutive cycles, each in front of the undecided head of its
    own line. Once the first is allocated the victim search of its line hits, so a second
    back-invalidation of the same line cannot follow."""
    env = PocEnv(dut, None, snoop_reply=slow_dirty_snoop)
    order = LineOrder(env, bi_plan)
    gate_open = [False]
    env.gate["pass"] = lambda cycle: gate_open[0]
    await env.start()
    reads = [env.add(Request(trk=30 + i, line=LINE + i)) for i in range(2)]
    await steps(env, 4)
    bis = [env.add(Request(trk=50 + i, line=LINE + i, kind=P["TRK_BACK_INV"], presence=0x5,
                           qos=15)) for i in range(2)]
    await steps(env, 2)
    assert bis[1].alloc_at == bis[0].alloc_at + 1, "the back-invalidations were not back to back"
    env.vcam_pass_trk = 0
    env.vcam_next_trk = 0
    env.vcam = (0b10, 0, LINE)
    await env.step()
    assert env.vcam_hits[-1] == 0b10, "the first back-invalidation's line did not block its victim"
    env.vcam = (0, 0, 0)
    env.vcam_pass_trk = None
    gate_open[0] = True
    await env.run_until_idle()
    for i in range(2):
        assert order.order[LINE + i] == [bis[i], reads[i]]
        order.check()
    env.check_clean()



# Displaced heads and scarce line buffers

HOLDER_OPS = (P["REQ_WRITE_UNIQUE_FULL"], P["REQ_WRITE_BACK_FULL"], P["REQ_CLEAN_INVALID"])


def holder_plan(request, word):
    if request.opcode == P["REQ_WRITE_UNIQUE_FULL"]:
        return dict(mem_write=1, wbq_idx=2)
    if request.opcode == P["REQ_WRITE_BACK_FULL"]:
        return dict(slc_set=request.trk, slc_way=2, slc_lock=1, sf_set=request.trk, sf_way=3,
                    sf_lock=1, grant=0)
    if request.opcode == P["REQ_CLEAN_INVALID"]:
        return dict(slc_set=request.trk, slc_way=4, slc_lock=1, slc_hit=1, slc_dirty=1,
                    slc_to_lb=1, mem_write=1, wbq_idx=7)
    return hit(request, word)


class BufferModel:
    """Line buffers and line chains as the Locks paragraph and the tracker description give them,
    stepped by event rather than by cycle. Heads that take their buffer before the first pass get
    one in arrival order while the pool lasts, and the first of them has its pass put into the
    issue register, which the closed pipeline does not take. Every head that a back-invalidation
    displaces while holding a buffer gives it back unused, the first one only once the opened
    pipeline has replayed that pass, and takes a new one when it heads its line again. A
    back-invalidation takes one buffer."""

    def __init__(self, pool, heads, bis):
        holding = heads[:pool]
        self.unused_frees = len(holding)
        self.demoted = [holding[0].trk] if holding else []
        self.allocs = {bi.trk: 1 for bi in bis}
        for head in heads:
            self.allocs[head.trk] = 2 if head in holding else 1
        self.order = {bi.line: [bi, head] for bi, head in zip(bis, heads)}


async def displaced_holders(dut, pool, count):
    env = PocEnv(dut, None, snoop_reply=slow_dirty_snoop)
    order = LineOrder(env, holder_plan)
    env.lb_pool = list(range(pool))
    gate_open = [False]
    env.gate["pass"] = lambda cycle: gate_open[0]
    await env.start()
    heads = [env.add(Request(trk=i, line=LINE + 64 * i, opcode=HOLDER_OPS[i % 3],
                             txn_id=0x40 + i)) for i in range(count)]
    await steps(env, count + 6)
    # The last lines first, so that every head still waiting for a buffer is displaced before a
    # holder gives one back
    bis = [env.add(Request(trk=32 + i, line=LINE + 64 * i, kind=P["TRK_BACK_INV"],
                           presence=0x9, qos=15)) for i in reversed(range(count))]
    bis.reverse()
    model = BufferModel(pool, heads, bis)
    while env.alloc_queue:
        await env.step()
    assert all(head.retired_at is None and not head.passes for head in heads)
    gate_open[0] = True
    await env.run_until_idle(limit=4000)

    unused = [info for _, info in env.events_of("lb_free") if info["trk"] == "pending"]
    assert len(unused) == model.unused_frees, (
        f"{len(unused)} buffers given back unused, the model expects {model.unused_frees}")
    total = len(env.events_of("lb_alloc"))
    expected = sum(model.allocs.values())
    assert total == expected, f"{total} buffer allocations, the model expects {expected}"

    for head in heads:
        assert head.retired_at is not None, f"tracker {head.trk} never retired"
        firsts = [(cycle, info["word"]) for cycle, info in env.events_of("pass", head.trk)
                  if info["word"]["kind"] != P["PASS_COMPLETE"]]
        assert firsts, f"tracker {head.trk} had no pass"
        for cycle, word in firsts:
            assert word["has_lb"] == 1, f"tracker {head.trk} passed at {cycle} without a buffer"
        bi = model.order[head.line][0]
        if head.opcode != P["REQ_CLEAN_INVALID"]:
            dbid = [cycle for cycle, info in env.events_of("rsp", head.trk)
                    if info["cmd"]["kind"] in (P["RC_DBID"], P["RC_COMP_DBID"])]
            assert dbid and dbid[0] > bi.retired_at, (
                f"tracker {head.trk}: DBIDResp at {dbid}, its back-invalidation retired at "
                f"{bi.retired_at}")
    assert [trk for _, trk in order.demoted] == model.demoted
    for line, expected_order in model.order.items():
        assert order.order[line] == expected_order, f"line {line:#x} in the wrong order"
    order.check()
    env.check_clean()


@cocotb.test()
async def displaced_heads_give_back_line_buffers(dut):
    """All 32 line buffers are held by undecided writes, copy-backs and CleanInvalids, one a line,
    when 32 back-invalidations with dirty snoop data are placed in front of them, which fills all
    64 trackers. Every displaced head gives its buffer back, once a pass that names it has
    replayed, so the back-invalidations get buffers, and every head takes one again before its
    deciding pass."""
    await displaced_holders(dut, pool=N_LB, count=N_LB)


@cocotb.test()
async def displaced_heads_with_few_line_buffers(dut):
    """The same with four line buffers and twelve lines, so eight heads still wait for a buffer
    when the back-invalidations arrive and have none to give back. A displaced head withdraws its
    request for a buffer, and the pool must not hand it one."""
    await displaced_holders(dut, pool=4, count=12)
