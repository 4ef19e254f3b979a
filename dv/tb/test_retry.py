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
async def grant_counted_once_with_a_late_resend(dut):
    """The PCrdGrant event is counted once when the requester resends only after the node has
    been idle for longer than any clock-enable hold, so that ingress may gate its clock right
    after the grant."""
    env = await start(dut, dmt=True, dct=True)
    regs = env.regs
    await env.apb.write(regs.SHN_STARVE_THRESH, 0xFFFF)
    env.scoreboard.starve_thresh = 0xFFFF
    await env.apb.write(regs.SHN_EVT_SEL(0), regs.SHN_EVT_PCRD_GRANT)
    await env.apb.write(regs.SHN_EVT_CNT(0), 0)
    requester = env.requesters[5]
    send_now = requester._send_request

    def send_late(txn):
        async def later():
            await env.wait_cycles(100)
            send_now(txn)
        if txn.allow_retry:
            send_now(txn)
        else:
            cocotb.start_soon(later())

    requester._send_request = send_late
    reads = await fill_trackers(env, latency=300)
    late = requester.read("ReadShared", 0x20_0000 << 6, qos=9)
    await env.wait_done(reads + [late], limit=30_000)
    await env.wait_cycles(100)
    expect(late.retries == 1, f"the late read was retried {late.retries} times")
    expect(env.scoreboard.grants == 1, f"{env.scoreboard.grants} PCrdGrants")
    count = await env.apb.read(regs.SHN_EVT_CNT(0))
    expect(count == 1, f"the PCrdGrant counter reads {count} after one grant")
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


# Grant order by the rules of retry and protocol credits, kept apart from the scoreboard's own check

GENERAL, COPY_BACK = 0, 1

# A RetryAck and a PCrdGrant made in one cycle leave on the one RSP channel in either order, and the
# starvation wait is only known to a cycle or two at the ports, so these are the margins allowed.
TIE = 1
STARVE_MARGIN = 2


class Waiter:
    def __init__(self, key, cycle):
        self.key = key
        self.count = 1
        self.counted = cycle
        self.stamp = cycle
        self.stamp_kind = "retry"


class GrantRules:
    def __init__(self, env, threshold):
        self.env = env
        self.threshold = threshold
        self.waiters = {}
        self.retries = []
        self.grants = []
        scoreboard = env.scoreboard
        board_retry, board_grant = scoreboard.retry, scoreboard.credit_grant

        def on_retry(txn, flit, cycle):
            board_retry(txn, flit, cycle)
            self.retry(txn, cycle)

        def on_grant(agent, flit, cycle):
            board_grant(agent, flit, cycle)
            self.grant((agent.nid, flit["qos"], flit["pcrd_type"]), cycle)

        scoreboard.retry = on_retry
        scoreboard.credit_grant = on_grant

    def restart(self, threshold):
        expect(not self.waiters, f"waiters left from the last round: {sorted(self.waiters)}")
        self.threshold = threshold
        self.retries = []
        self.grants = []

    def retry(self, txn, cycle):
        key = (txn.src, txn.qos, txn.pcrd_type)
        self.retries.append((cycle, key, txn))
        if key in self.waiters:
            self.waiters[key].count += 1
        else:
            self.waiters[key] = Waiter(key, cycle)

    def _oldest(self, group):
        first = min(group, key=lambda w: w.stamp)
        return {w.key for w in group if w.stamp == first.stamp
                or (w.stamp - first.stamp <= TIE and w.stamp_kind != first.stamp_kind)}

    def choices(self, cycle, types):
        """Every waiter that the rules can pick for a grant leaving in this cycle."""
        sure = [w for w in self.waiters.values() if w.key[2] in types and w.counted < cycle - 1]
        late = [w for w in self.waiters.values() if w.key[2] in types and w.counted == cycle - 1]
        picks = set()
        for pool in ([sure, sure + late] if late else [sure]):
            if not pool:
                continue
            wait = {w.key: cycle - w.stamp - 1 for w in pool}
            starving = [w for w in pool if wait[w.key] > self.threshold + STARVE_MARGIN]
            maybe = sorted((w for w in pool if abs(wait[w.key] - self.threshold) <= STARVE_MARGIN),
                           key=lambda w: -wait[w.key])
            for cut in range(len(maybe) + 1):
                group = starving + maybe[:cut]
                if group:
                    picks |= self._oldest(group)
                else:
                    top = max(w.key[1] for w in pool)
                    picks |= self._oldest([w for w in pool if w.key[1] == top])
        return picks

    def grant(self, key, cycle):
        kinds = [(GENERAL, COPY_BACK)] if key[2] == GENERAL else [(GENERAL, COPY_BACK), (COPY_BACK,)]
        picks = set()
        for types in kinds:
            picks |= self.choices(cycle, types)
        self.grants.append((cycle, key))
        waiter = self.waiters.get(key)
        if waiter is None or waiter.count == 0:
            raise AssertionError(f"cycle {cycle}: PCrdGrant to requester {key[0]} QoS {key[1]} type {key[2]}, "
                                 f"which has no waiter left")
        if key not in picks:
            table = ", ".join(f"{w.key}x{w.count} since {w.stamp}" for w in self.waiters.values())
            raise AssertionError(f"cycle {cycle}: PCrdGrant to {key}, the rules pick one of {sorted(picks)}; "
                                 f"waiters (requester, QoS, type): {table}")
        waiter.count -= 1
        if waiter.count:
            waiter.stamp = cycle
            waiter.stamp_kind = "grant"
        else:
            del self.waiters[key]

    def order(self, keys=None):
        return [key for _, key in self.grants if keys is None or key in keys]

    def check_done(self, transactions):
        expect(not self.waiters, f"waiters never granted: {sorted(self.waiters)}")
        expect(len(self.grants) == len(self.retries), f"{len(self.grants)} grants for {len(self.retries)} RetryAcks")
        for txn in transactions:
            expect(txn.retries <= 1, f"{txn} was retried {txn.retries} times")


def line_on_node(base, index, node):
    """A line address served by one memory node (the whole-space region interleaves lines by four)."""
    return (base + index * 32 + node * 4) << 6


async def hold_trackers(env, count, latency, base, nodes=range(8)):
    for number in nodes:
        env.memory[number].latency = (latency, latency)
    before = sum(node.reads for node in env.memory)
    nodes = list(nodes)
    reads = [env.requesters[index % 30].read("ReadShared", line_on_node(base, index, nodes[index % len(nodes)]))
             for index in range(count)]
    while sum(node.reads for node in env.memory) < before + count:
        await env.wait_cycles(1)
        expect(env.cycle < 200_000, "the tracker-holding reads did not all reach memory")
    return reads


async def until_retried(env, transactions, limit=2_000):
    start_cycle = env.cycle
    while not all(txn.retries for txn in transactions):
        await env.wait_cycles(1)
        waiting = [txn for txn in transactions if not txn.retries]
        expect(env.cycle - start_cycle < limit, f"{waiting} got no RetryAck with every tracker busy")


async def set_threshold(env, threshold):
    await env.apb.write(env.regs.SHN_STARVE_THRESH, threshold)
    env.scoreboard.starve_thresh = threshold


async def burst_round(env, base, waiters, latency=800, spread=0, holders=60, reserved_holds=0):
    """Hold the general trackers (and, with reserved_holds, the reserved ones) with slow reads, retry
    every waiter, then let the trackers free one a cycle. waiters: (requester, QoS, opcode) in sending
    order; a spread of n cycles goes between the first waiter and the rest."""
    holds = await hold_trackers(env, holders, latency, base)
    blocked = []
    for index in range(reserved_holds):
        # A copy-back behind a live read of its line holds a reserved tracker until the read retires
        blocked.append(env.requesters[31].request("Evict", holds[holders - 1 - index].addr))
    late = []
    for index, (requester, qos, opcode) in enumerate(waiters):
        addr = line_on_node(base + 0x800, index, index % 8)
        agent = env.requesters[requester]
        txn = agent.request(opcode, addr, qos=qos) if opcode == "Evict" else agent.read(opcode, addr, qos=qos)
        late.append(txn)
        if index == 0 and spread:
            await env.wait_cycles(spread)
    await until_retried(env, late)
    await env.wait_done(holds + blocked + late, limit=20_000)
    await env.drain()
    return late


@cocotb.test()
async def grant_waiter_counted_just_before_a_free(dut):
    """One tracker frees while every other is held. A QoS 15 read is sent at a range of offsets around
    that free: alone it first finds the freed tracker at offset o; beside a waiting QoS 0 read it must
    take the grant when sent at o - 1 (counted a cycle before the free) and leave it to the QoS 0 read
    when sent at o (counted in the cycle of the free)."""
    env = await start(dut, dmt=True, dct=True)
    await set_threshold(env, 0xFFFF)
    rules = GrantRules(env, 0xFFFF)
    short, long = 100, 500
    high_key, low_key = (29, 15, GENERAL), (31, 0, GENERAL)
    trials = []

    async def trial(offset, with_low):
        base = 0x100_0000 + len(trials) * 0x4_0000
        first_grant = len(rules.grants)
        holds = await hold_trackers(env, 59, long, base, nodes=range(7))
        env.memory[7].latency = (short, short)
        reads_before = env.memory[7].reads
        freeing = env.requesters[30].read("ReadShared", line_on_node(base + 0x800, 0, 7))
        while env.memory[7].reads == reads_before:
            await env.wait_cycles(1)
        reached = env.cycle
        low = None
        if with_low:
            low = env.requesters[31].read("ReadShared", line_on_node(base + 0x1000, 0, 0), qos=0)
            await until_retried(env, [low])
        expect(env.cycle < reached + short + offset, f"offset {offset} is already past")
        await env.wait_cycles(reached + short + offset - env.cycle)
        high = env.requesters[29].read("ReadShared", line_on_node(base + 0x1800, 0, 1), qos=15)
        await env.wait_done(holds + [freeing, high] + ([low] if low else []), limit=10_000)
        await env.drain()
        first = rules.grants[first_grant][1] if len(rules.grants) > first_grant else None
        trials.append((offset, with_low, high.retries, first))
        env.log.info(f"offset {offset} {'beside' if with_low else 'without'} the QoS 0 waiter: QoS 15 read "
                     f"retried {high.retries} times, first grant to {first}")
        return high, first

    # Where the QoS 15 read alone first finds the freed tracker
    offsets = list(range(-40, 60, 10))
    accepted_at = None
    retried_below = None
    for offset in offsets:
        high, _ = await trial(offset, with_low=False)
        if high.retries == 0:
            accepted_at = offset
            break
        retried_below = offset
    expect(accepted_at is not None and retried_below is not None,
           f"the QoS 15 read was accepted at no offset or at every offset in {offsets[0]} to {offsets[-1]}")
    for offset in range(retried_below + 1, accepted_at + 1):
        high, _ = await trial(offset, with_low=False)
        if high.retries == 0:
            accepted_at = offset
            break
    high, _ = await trial(accepted_at - 1, with_low=False)
    expect(high.retries == 1, f"alone, the QoS 15 read was accepted at offset {accepted_at} but not retried at "
           f"{accepted_at - 1}")

    # Beside an older QoS 0 waiter
    for offset in (accepted_at - 2, accepted_at - 1):
        high, first = await trial(offset, with_low=True)
        expect(high.retries == 1 and first == high_key, f"QoS 15 read counted before the free (offset {offset}): "
               f"first grant to {first}, expected {high_key}")
    for offset in (accepted_at, accepted_at + 1):
        high, first = await trial(offset, with_low=True)
        expect(high.retries == 1, f"QoS 15 read sent as the tracker frees (offset {offset}) took it with a "
               f"waiter present")
        expect(first == low_key, f"QoS 15 read counted in the cycle of the free (offset {offset}): first grant "
               f"to {first}, expected {low_key}")
    rules.check_done([])
    await finish(env)


@cocotb.test()
async def grant_many_top_class_waiters_of_one_requester(dut):
    """Eight QoS 15 waiters of one requester beside one QoS 3 waiter, granted back to back."""
    env = await start(dut, dmt=True, dct=True)
    await set_threshold(env, 0xFFFF)
    rules = GrantRules(env, 0xFFFF)
    waiters = [(13, 3, "ReadShared")] + [(12, 15, "ReadShared")] * 8
    late = await burst_round(env, 0x200_0000, waiters)
    order = rules.order()
    expect(order == [(12, 15, GENERAL)] * 8 + [(13, 3, GENERAL)], f"grant order {order}")
    rules.check_done(late)
    await finish(env)


@cocotb.test()
async def grant_back_to_back_both_credit_types(dut):
    """Trackers free one a cycle under general and copy-back waiters of several classes. Reserved trackers
    serve copy-back waiters only, so no retried read may show a reserved tracker in its CompData."""
    env = await start(dut, dmt=True, dct=True)
    await set_threshold(env, 0xFFFF)
    rules = GrantRules(env, 0xFFFF)
    general = [(2 + index, (index * 5) % 16, "ReadShared") for index in range(10)]
    copy_back = [(14 + index, (index * 7 + 3) % 16, "Evict") for index in range(10)]
    waiters = [item for pair in zip(general, copy_back) for item in pair]
    late = await burst_round(env, 0x300_0000, waiters, reserved_holds=4)
    kinds = {key[2] for key in rules.order()}
    expect(kinds == {GENERAL, COPY_BACK}, f"grants of credit types {kinds} only")
    gaps = [b[0] - a[0] for a, b in zip(rules.grants, rules.grants[1:])]
    expect(min(gaps) == 1, f"no two grants left in consecutive cycles (gaps {gaps})")
    reserved = [txn for txn in late if txn.pcrd_type == GENERAL and txn.dbid >= 60]
    expect(not reserved, f"general requests served by reserved trackers: {reserved}")
    rules.check_done(late)
    await finish(env)


@cocotb.test()
async def grant_starvation_crossed_at_a_grant(dut):
    """A QoS 1 requester with two waiters crosses the starvation threshold at the first to the fifth grant
    of a burst. After its starving grant the next grant goes to the top class, and its second waiter,
    no longer starving, comes last."""
    env = await start(dut, dmt=True, dct=True)
    low = (20, 1, GENERAL)
    waiters = [(20, 1, "ReadShared"), (20, 1, "ReadShared")]
    waiters += [(21 + index % 4, 14, "ReadShared") for index in range(12)] + [(25, 8, "ReadShared")] * 2

    await set_threshold(env, 0xFFFF)
    rules = GrantRules(env, 0xFFFF)
    await burst_round(env, 0x400_0000, waiters, spread=150)
    low_retry = min(cycle for cycle, key, _ in rules.retries if key == low)
    first_grant = rules.grants[0][0]
    env.log.info(f"QoS 1 waiter retried in cycle {low_retry}, grants {rules.grants}")
    expect(rules.order()[-2:] == [low, low], f"without starvation the QoS 1 waiters were not last: {rules.order()}")

    for position in range(-1, 5):
        threshold = first_grant + position - low_retry - 1
        await set_threshold(env, threshold)
        rules.restart(threshold)
        late = await burst_round(env, 0x400_0000 + (position + 2) * 0x4_0000, waiters, spread=150)
        order = rules.order()
        env.log.info(f"threshold {threshold}: grant order {order}")
        picked = order.index(low)
        expect(picked <= max(position, 0) + STARVE_MARGIN, f"threshold {threshold}: the starving waiter was "
               f"granted {picked}th")
        expect(order[picked + 1][1] == 14, f"threshold {threshold}: after the starving grant came {order[picked + 1]}")
        expect(order[-1] == low and order.count(low) == 2, f"threshold {threshold}: the second QoS 1 waiter was "
               f"not last ({order})")
        rules.check_done(late)
    await finish(env)


@cocotb.test()
async def grant_two_requesters_of_one_class_take_turns(dut):
    env = await start(dut, dmt=True, dct=True)
    await set_threshold(env, 0xFFFF)
    rules = GrantRules(env, 0xFFFF)
    waiters = [(10, 9, "ReadShared")] * 4 + [(11, 9, "ReadShared")] * 4 + [(12, 2, "ReadShared")]
    late = await burst_round(env, 0x500_0000, waiters)
    order = rules.order()
    turns = [(10, 9, GENERAL), (11, 9, GENERAL)] * 4 + [(12, 2, GENERAL)]
    expect(order == turns, f"grant order {order}")
    gaps = [b[0] - a[0] for a, b in zip(rules.grants, rules.grants[1:])]
    expect(max(gaps[:7]) == 1, f"the QoS 9 grants were not back to back (gaps {gaps})")
    rules.check_done(late)
    await finish(env)


def trackers_freed_first(holds, exclude=()):
    """The trackers of the earliest-retiring holds, ties included."""
    left = [txn for txn in holds if txn.dbid not in exclude]
    first = min(txn.done_cycle for txn in left)
    return {txn.dbid for txn in left if txn.done_cycle == first}


@cocotb.test()
async def retry_table_full_request_waits_at_head(dut):
    """32 waiters fill the retry table while every general tracker is held. A 33rd requester's new
    ReadOnce gets no RetryAck and takes the first freed tracker ahead of any grant, and the QoS 15
    ReadOnce behind it waits. One round frees the first tracker well ahead of the rest, the other frees
    them back to back."""
    env = await start(dut, dmt=True, dct=True)
    await set_threshold(env, 0xFFFF)
    rules = GrantRules(env, 0xFFFF)

    for number, lead in enumerate((True, False)):
        rules.restart(0xFFFF)
        base = 0x600_0000 + number * 0x4_0000

        # Hold every general tracker
        if lead:
            holds = await hold_trackers(env, 1, 500, base + 0x1800, nodes=[7])
            holds += await hold_trackers(env, 59, 800, base, nodes=range(7))
        else:
            holds = await hold_trackers(env, 60, 800, base)

        # Fill the table, then send past it
        table = [env.requesters[index].read("ReadShared", line_on_node(base + 0x800, index, index % 8),
                                            qos=index % 16)
                 for index in range(32)]
        await until_retried(env, table)
        overflow = env.requesters[33].read("ReadOnce", line_on_node(base + 0x1000, 0, 0), qos=5)
        behind = env.requesters[34].read("ReadOnce", line_on_node(base + 0x1000, 1, 1), qos=15)
        await env.wait_done(holds + table + [overflow, behind], limit=20_000)
        await env.drain()

        label = "first tracker freed ahead" if lead else "trackers freed back to back"
        first_free = min(txn.done_cycle for txn in holds)
        behind_retry = [cycle for cycle, _, txn in rules.retries if txn is behind]
        env.log.info(f"{label}: first hold retired in cycle {first_free}, grants {rules.grants[0][0]} to "
                     f"{rules.grants[-1][0]}; 33rd request tracker {overflow.dbid}, {overflow.retries} retries; "
                     f"request behind it tracker {behind.dbid}, retried in cycles {behind_retry}")
        expect(overflow.first_sent_cycle < first_free and behind.first_sent_cycle < first_free,
               f"{label}: the two new requests were sent after the first tracker freed")
        expect(all(txn.retries == 1 for txn in table), f"{label}: a table waiter was retried more than once")

        # The 33rd request takes the first freed tracker
        expect(overflow.retries == 0, f"{label}: the 33rd request got RetryAck with all 32 entries taken")
        first = trackers_freed_first(holds)
        expect(overflow.dbid in first, f"{label}: the 33rd request took tracker {overflow.dbid}, not the first "
               f"freed ({sorted(first)})")

        # The table as the grants have left it decides the request behind. Both outcomes are allowed.
        # Still full, it gets no RetryAck and takes the next freed tracker. With an entry emptied by a
        # grant, it gets RetryAck and waits for its own grant like any other waiter.
        if behind.retries == 0:
            after = trackers_freed_first(holds, exclude={overflow.dbid})
            expect(behind.dbid in after, f"{label}: with the table full, the request behind took tracker "
                   f"{behind.dbid}, not the next freed ({sorted(after)})")
            direct = 2
        else:
            expect(behind.retries == 1, f"{label}: the request behind was retried {behind.retries} times")
            expect(behind_retry[0] > first_free, f"{label}: the request behind got RetryAck in cycle "
                   f"{behind_retry[0]}, before the 33rd request could take a tracker")
            expect(rules.grants[0][0] <= behind_retry[0] + TIE, f"{label}: the request behind got RetryAck in "
                   f"cycle {behind_retry[0]} while the table was still full (first grant in cycle "
                   f"{rules.grants[0][0]})")
            direct = 1
        if lead:
            expect(behind.retries == 0, f"{label}: no grant had emptied an entry, yet the request behind was "
                   f"retried")

        # No grant ahead of the trackers taken directly
        retired = sorted(txn.done_cycle for txn in holds)
        for index, (cycle, key) in enumerate(rules.grants):
            expect(cycle > retired[index + direct], f"{label}: grant {index} to {key} in cycle {cycle}, but only "
                   f"{index + direct} trackers had freed by then and {direct} went to new requests")
        rules.check_done(table + [overflow, behind])
    await finish(env)
