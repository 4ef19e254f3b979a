"""Exclusive sequences from two and three clusters racing on one line."""

import cocotb

from hnf_atomics import operand_enables, watch_monitors
from hnf_common import ST_I, ST_SC, ST_UC, expect, finish, sf_set_lines, start
from hnf_flits import resp_state
from hnf_model import ERR_EXOK, ERR_OK

IO = 32


async def get(env, requester, opcode, addr, **fields):
    """One read, waited for; the arrays are compared once, at the end of the test."""
    txn = env.requesters[requester].read(opcode, addr, **fields)
    await env.wait_done([txn], limit=5_000)
    return txn


def line_addr(index):
    return (0x71_0000 + index * 0x203) << 6


async def start_watched(dut):
    env = await start(dut)
    watch_monitors(env.model)
    return env


def clean_unique_result(txn):
    state, _ = resp_state(txn.comp["resp"])
    return state, txn.comp["resp_err"]


async def exclusive_round(env, clusters, addr, between=None, spread=3):
    """Each cluster reads the line exclusively, then all send exclusive CleanUnique close together.

    between(env) runs after the reads and before the CleanUniques. Returns the CleanUniques."""
    for cluster in clusters:
        agent = env.requesters[cluster]
        if agent.state(addr >> 6) != ST_I:
            agent.drop_clean(addr >> 6)
        if agent.state(addr >> 6) == ST_I:
            await get(env, cluster, "ReadClean", addr, excl=1)
    if between is not None:
        await between(env)
    sent = []
    for cluster in clusters:
        agent = env.requesters[cluster]
        if agent.state(addr >> 6) == ST_SC:
            sent.append(agent.request("CleanUnique", addr, excl=1))
        await env.wait_cycles(env.rng.randrange(spread + 1))
    await env.wait_done(sent, limit=10_000)
    return sent


def check_round(env, sent):
    """Exactly one CleanUnique may win a round with nothing in between; a winner holds UC with EXOK."""
    winners = [txn for txn in sent if clean_unique_result(txn) == (ST_UC, ERR_EXOK)]
    for txn in sent:
        state, resp_err = clean_unique_result(txn)
        expect((state, resp_err) in ((ST_UC, ERR_EXOK), (ST_SC, ERR_OK), (ST_I, ERR_OK)),
               f"{txn}: Comp {state} resp_err {resp_err}")
    expect(len(winners) <= 1, f"two exclusive CleanUniques passed: {winners}")
    return winners


@cocotb.test()
async def two_and_three_clusters(dut):
    """Plain races: with nothing in between, exactly one cluster wins each round."""
    env = await start_watched(dut)
    for round_index in range(12):
        clusters = [1, 2] if round_index % 2 else [3, 4, 5]
        addr = line_addr(round_index)
        sent = await exclusive_round(env, clusters, addr)
        winners = check_round(env, sent)
        expect(len(winners) == 1, f"round {round_index}: {len(winners)} winners")
        expect(env.requesters[winners[0].src].state(addr >> 6) == ST_UC, "the winner does not hold UC")
    expect(env.model.monitor_checks >= 40, f"only {env.model.monitor_checks} monitor outcomes checked")
    await finish(env)


@cocotb.test()
async def write_back_between(dut):
    """The winner writes and writes back; the losers then read again and retry."""
    env = await start_watched(dut)
    addr = line_addr(40)
    clusters = [6, 7, 8]
    for round_index in range(6):
        sent = await exclusive_round(env, clusters, addr)
        winners = check_round(env, sent)
        if winners:
            winner = env.requesters[winners[0].src]
            winner.store(addr >> 6, env.rng.getrandbits(512))
            txn = winner.request("WriteBackFull", addr)
            await env.wait_done([txn], limit=3_000)
    await finish(env)


@cocotb.test()
async def atomic_between(dut):
    """An atomic on the line between the exclusive reads and the CleanUniques fails every one of them."""
    env = await start_watched(dut)
    addr = line_addr(50)

    async def atomic(env):
        txn = env.requesters[IO].request("AtomicStore", addr | 8, data=1 << 64, be=operand_enables("AtomicStore", 3, 8),
                                         size=3, atomic_op=0)
        await env.wait_done([txn], limit=3_000)

    for clusters in ([9, 10], [9, 10, 11]):
        sent = await exclusive_round(env, clusters, addr, between=atomic)
        expect(not sent, "the atomic's SnpUnique left a cluster holding the line")
    for clusters in ([9, 10], [9, 10, 11]):
        for cluster in clusters:
            await get(env, cluster, "ReadClean", addr, excl=1)
        txns = [env.requesters[IO].request("AtomicLoad", addr | 16, data=5 << 128, be=0xFF << 16, size=3,
                                           atomic_op=0)]
        for cluster in clusters:
            agent = env.requesters[cluster]
            if agent.state(addr >> 6) == ST_SC:
                txns.append(agent.request("CleanUnique", addr, excl=1))
            await env.wait_cycles(env.rng.randrange(3))
        await env.wait_done(txns, limit=10_000)
        check_round(env, txns[1:])
    await finish(env)


@cocotb.test()
async def back_invalidation_between(dut):
    """A back-invalidation of the line takes it from both clusters but leaves their monitors."""
    env = await start_watched(dut)
    hits = 0
    for round_index in range(4):
        sf_set = 0x1C0 + 7 * round_index
        lines = sf_set_lines(env, sf_set, 17, tag_base=0x4000 + 0x40 * round_index)
        victim = lines[0]
        await get(env, 12, "ReadClean", victim, excl=1)
        await get(env, 13, "ReadClean", victim, excl=1)
        for addr in lines[1:16]:
            await get(env, 12, "ReadClean", addr)
        env.scoreboard.apply_pending()
        predicted = env.model.sf.line_of(sf_set, env.model.sf.choose_victim(sf_set)) << 6
        await get(env, 14, "ReadShared", lines[16])
        if predicted != victim:
            continue
        hits += 1
        expect(env.requesters[12].state(victim >> 6) == ST_I and env.requesters[13].state(victim >> 6) == ST_I,
               "a cluster still holds the back-invalidated line")
        await get(env, 13, "ReadClean", victim)
        await get(env, 12, "ReadClean", victim)
        txns = [env.requesters[13].request("CleanUnique", victim, excl=1)]
        await env.wait_cycles(env.rng.randrange(3))
        txns.append(env.requesters[12].request("CleanUnique", victim, excl=1))
        await env.wait_done(txns, limit=3_000)
        expect(len(check_round(env, txns)) == 1, "no CleanUnique passed after the back-invalidation")
    expect(hits >= 2, f"the exclusive line was the SF victim in only {hits} rounds")
    await finish(env)


@cocotb.test()
async def own_monitor_spared(dut):
    """ReadUnique and atomics clear every monitor on the line but the requester's."""
    env = await start_watched(dut)
    addr = line_addr(60)
    r, s = env.requesters[15], env.requesters[16]

    # R's own ReadUnique
    await get(env, r.nid, "ReadClean", addr, excl=1)
    await get(env, s.nid, "ReadClean", addr, excl=1)
    r.drop_clean(addr >> 6)
    await get(env, r.nid, "ReadUnique", addr)
    await get(env, s.nid, "ReadShared", addr)
    expect(r.state(addr >> 6) == ST_SC, "R does not hold SC after the other read")
    txn = r.request("CleanUnique", addr, excl=1)
    await env.wait_done([txn], limit=3_000)
    expect(clean_unique_result(txn) == (ST_UC, ERR_EXOK), "R's own ReadUnique cleared its monitor")

    # R's own atomic
    addr = line_addr(61)
    await get(env, r.nid, "ReadClean", addr, excl=1)
    await get(env, s.nid, "ReadClean", addr, excl=1)
    txn = r.request("AtomicStore", addr, data=3, be=0xFF, size=3, atomic_op=3)
    await env.wait_done([txn], limit=3_000)
    await get(env, r.nid, "ReadClean", addr)
    await get(env, s.nid, "ReadClean", addr)
    txns = [s.request("CleanUnique", addr, excl=1)]
    await env.wait_done(txns, limit=3_000)
    expect(clean_unique_result(txns[0]) == (ST_SC, ERR_OK), "S's monitor survived R's atomic")
    txn = r.request("CleanUnique", addr, excl=1)
    await env.wait_done([txn], limit=3_000)
    expect(clean_unique_result(txn) == (ST_UC, ERR_EXOK), "R's own atomic cleared its monitor")
    await finish(env)


@cocotb.test()
async def random_exclusive_mix(dut):
    """Exclusive sequences from three clusters among writes, atomics and reads from others."""
    env = await start_watched(dut)
    rng = env.rng
    lines = [line_addr(80 + index) for index in range(2)]
    issued = []
    for step in range(300):
        addr = rng.choice(lines)
        line = addr >> 6
        cluster = rng.choice([17, 18, 19, 20, IO])
        agent = env.requesters[cluster]
        if any(txn.line == line for txn in agent.outstanding.values()):
            await env.wait_cycles(1)
            continue
        state = agent.state(line)
        if cluster == IO:
            kind = rng.random()
            if kind < 0.5:
                issued.append(agent.request("AtomicStore", addr, data=1, be=0xFF, size=3, atomic_op=0))
            else:
                issued.append(agent.request("WriteUniqueFull", addr, data=rng.getrandbits(512)))
        elif state == ST_I:
            issued.append(agent.read(rng.choice(["ReadClean", "ReadShared"]), addr, excl=rng.random() < 0.8))
        elif state == ST_SC:
            issued.append(agent.request("CleanUnique", addr, excl=rng.random() < 0.8))
        elif state == ST_UC:
            agent.store(line, rng.getrandbits(512))
        else:
            issued.append(agent.request("WriteBackFull", addr))
        await env.wait_cycles(rng.randrange(5))
    await env.wait_done(issued, limit=40_000)
    expect(env.model.monitor_checks >= 100, f"only {env.model.monitor_checks} monitor outcomes checked")
    await finish(env)
