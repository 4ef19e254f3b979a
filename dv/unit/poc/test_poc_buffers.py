"""POC queue: line-buffer pairs of atomics against single requests and same-line chains."""

import cocotb

from poc_env import S, LineOrder, P, PocEnv, Request, resp

ATOM_CMD = S["shn_atom_cmd_t"]
MEM_CMD = S["shn_mem_cmd_t"]

ST_I = 0
LINE = 0x05_1234_5678


def miss_plan(request, word):
    """Misses with no holder: an atomic reads its old line from memory, a write or a
    back-invalidation queues its own."""
    if request.opcode == P["REQ_WRITE_UNIQUE_FULL"] or request.kind == P["TRK_BACK_INV"]:
        return dict(mem_write=1, wbq_idx=2)
    return dict(sf_set=0x1C, sf_way=4, sf_lock=1, dsrc=P["DSRC_MEM_NODE"], grant=resp(ST_I))


async def steps(env, count):
    for _ in range(count):
        await env.step()


def allocations(env):
    return [(cycle, info["lb"]) for cycle, info in env.events_of("lb_alloc")]


@cocotb.test()
async def pair_reserves_pool_against_single_requests(dut):
    """An AtomicStore waits for its pair while one buffer is free. A write that arrives later on a
    lower tracker, which the round robin alone would serve first, gets no buffer until the pair
    has been granted."""
    env = PocEnv(dut, miss_plan)
    env.lb_pool = [0]
    await env.start()
    env.add(Request(trk=40, line=LINE, opcode=P["REQ_ATOMIC_STORE"], src_id=33))
    await steps(env, 8)
    assert not allocations(env), "a pair was granted with one buffer free"

    env.add(Request(trk=10, line=LINE + 1, opcode=P["REQ_WRITE_UNIQUE_FULL"], src_id=34))
    await steps(env, 10)
    assert not allocations(env), "a single request took the buffer that the waiting pair needs"
    assert not env.events_of("pass"), "a pass went without its buffers"

    env.lb_pool.append(1)
    await steps(env, 10)
    pair = allocations(env)
    assert len(pair) == 2 and pair[0][0] == pair[1][0], pair
    assert {lb for _, lb in pair} == {0, 1}, pair
    (_, first), = env.events_of("pass", 40)
    assert first["word"]["has_lb"] and first["word"]["lb"] in (0, 1), first
    assert not env.events_of("pass", 10)

    env.lb_pool.append(2)
    await steps(env, 10)
    assert [lb for _, lb in allocations(env)[2:]] == [2], allocations(env)
    assert env.events_of("pass", 10), "the write never had its pass"
    assert not env.errors, env.errors


@cocotb.test()
async def pair_asked_only_by_line_head(dut):
    """Two atomics to one line: the head takes its pair, and the one behind it asks for none
    while it waits, although the pool has buffers enough for both."""
    env = PocEnv(dut, miss_plan)
    await env.start()
    env.add(Request(trk=20, line=LINE, opcode=P["REQ_ATOMIC_STORE"], src_id=33))
    env.add(Request(trk=30, line=LINE, opcode=P["REQ_ATOMIC_LOAD"], src_id=34))
    await steps(env, 30)
    pair = allocations(env)
    assert len(pair) == 2 and pair[0][0] == pair[1][0], pair
    assert env.events_of("pass", 20), "the head had no pass"
    assert not env.events_of("pass", 30), "the tracker behind the head had a pass"
    assert not env.errors, env.errors


@cocotb.test()
async def illegal_atomic_takes_one_buffer(dut):
    """An AtomicCompare of size 0 is illegal, so it has no old line and takes one buffer."""
    env = PocEnv(dut, miss_plan)
    await env.start()
    env.add(Request(trk=3, line=LINE, opcode=P["REQ_ATOMIC_COMPARE"], src_id=33, size=0))
    await steps(env, 20)
    assert len(allocations(env)) == 1, allocations(env)
    assert env.events_of("pass", 3), "the atomic had no pass"
    assert not env.errors, env.errors


def slow_dirty_snoop(request, cmd):
    return dict(data_rcvd=1, data_dirty=1, delay=20)


@cocotb.test()
async def displaced_atomic_returns_both_buffers(dut):
    """An AtomicLoad holds its pair and its first pass waits in the issue register when a
    back-invalidation is placed in front of it. Once that pass has replayed, the tracker gives
    back both buffers, and after the back-invalidation retires it takes a new pair and has its
    deciding pass. The write data and the old line then go to different buffers of that pair,
    which the ALU command names."""
    env = PocEnv(dut, None, snoop_reply=slow_dirty_snoop)
    LineOrder(env, miss_plan)
    gate_open = [False]
    env.gate["pass"] = lambda cycle: gate_open[0]
    await env.start()
    atomic = env.add(Request(trk=9, line=LINE, opcode=P["REQ_ATOMIC_LOAD"], src_id=33))
    await steps(env, 6)
    first_pair = {lb for _, lb in allocations(env)}
    assert len(first_pair) == 2, allocations(env)
    bi = env.add(Request(trk=41, line=LINE, kind=P["TRK_BACK_INV"], presence=0x3, qos=15))
    await steps(env, 2)
    gate_open[0] = True

    alu = None
    for _ in range(600):
        await env.step()
        if int(dut.atom_cmd_valid_o.value):
            alu = ATOM_CMD.unpack(dut.atom_cmd_o.value)
            break
    assert bi.retired_at is not None, "the back-invalidation never retired"
    assert alu is not None and alu["trk"] == atomic.trk, "the atomic never asked the ALU"
    freed = {info["lb"] for cycle, info in env.events_of("lb_free") if cycle < bi.retired_at}
    assert first_pair <= freed, f"buffers {sorted(first_pair - freed)} kept while displaced"
    later = [(cycle, lb) for cycle, lb in allocations(env) if cycle > bi.alloc_at]
    pair_cycles = [cycle for cycle, _ in later if cycle >= bi.retired_at]
    assert len(pair_cycles) >= 2 and pair_cycles[0] == pair_cycles[1], later
    new_pair = {lb for cycle, lb in later if cycle == pair_cycles[0]}
    deciding = [cycle for cycle, info in env.events_of("pass", atomic.trk)]
    assert deciding[-1] > pair_cycles[0], "the deciding pass went before the new pair"
    (_, read), = [(c, i["cmd"]) for c, i in env.events_of("mem", atomic.trk)]
    dbid = [i["cmd"] for _, i in env.events_of("rsp", atomic.trk)
            if i["cmd"]["kind"] == P["RC_DBID"]]
    assert len(dbid) == 1, dbid
    assert {read["lb"], dbid[0]["lb"]} == new_pair, (read["lb"], dbid[0]["lb"], new_pair)
    assert (alu["line_lb"], alu["operand_lb"]) == (read["lb"], dbid[0]["lb"]), alu
    assert not env.errors, env.errors
