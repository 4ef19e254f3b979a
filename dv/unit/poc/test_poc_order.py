"""POC queue: same-line chains, pass priority, age order and the round robin's turns, replays,
victim search, protocol errors, and a random mix of every read flow."""

import random

import cocotb

from poc_env import (ALLOC, DA_DONE, EV, MEM_DONE, P, PIPE_DEPTH, SNP_DONE, LineOrder, PocEnv,
                     Request, resp)

ST_SC, ST_UC = 1, 2
LINE = 0x3_0000_1000


def hit(request, word):
    return dict(slc_set=request.trk, slc_way=1, slc_lock=1, dsrc=P["DSRC_SLC"], grant=resp(ST_SC))


def replay(kind):
    return dict(replay=P[kind])


# A tracker counts as retired from the first cycle it shows free; the next tracker of its line
# may act in that same cycle.
def first_pass(env, trk):
    passes = env.events_of("pass", trk)
    assert passes, f"tracker {trk} never had a pass"
    return passes[0][0]


@cocotb.test()
async def same_line_chain_in_arrival_order(dut):
    """Three trackers of one line act one after the other in arrival order, not index order;
    a tracker of another line is not held up."""
    env = PocEnv(dut, hit)
    await env.start()
    chain = [env.add(Request(trk=trk, line=LINE)) for trk in (5, 2, 9)]
    other = env.add(Request(trk=30, line=LINE + 1))
    await env.run_until_idle()
    for older, younger in zip(chain, chain[1:]):
        assert first_pass(env, younger.trk) >= older.retired_at, (
            f"tracker {younger.trk} passed at {first_pass(env, younger.trk)} before tracker "
            f"{older.trk} retired at {older.retired_at}")
        assert len(env.events_of("pass", younger.trk)) == 1
    assert first_pass(env, other.trk) < chain[0].retired_at
    for request in chain + [other]:
        assert [how for _, how in request.data_sent] == ["slc"]
    env.check_clean()


@cocotb.test()
async def chain_behind_back_invalidation(dut):
    """A read of a line under back-invalidation waits for it, and a later one waits for the read."""

    def plan(request, word):
        if request.kind == P["TRK_BACK_INV"]:
            return dict(mem_write=1, wbq_idx=2)
        return hit(request, word)

    env = PocEnv(dut, plan, snoop_reply=lambda r, c: dict(data_rcvd=1, data_dirty=1, delay=12))
    await env.start()
    bi = env.add(Request(trk=62, line=LINE, kind=P["TRK_BACK_INV"], presence=0x5))
    read = env.add(Request(trk=0, line=LINE))
    last = env.add(Request(trk=63, line=LINE))
    await env.run_until_idle()
    assert first_pass(env, read.trk) >= bi.retired_at
    assert first_pass(env, last.trk) >= read.retired_at
    env.check_clean()


@cocotb.test()
async def first_passes_and_replays_take_turns(dut):
    """Waiting first passes and replays take turns between the oldest tracker and a round robin:
    the oldest goes first, every waiting pass goes within two issues of each waiting tracker, and
    a newer tracker's first pass is not kept behind the replays of older ones."""
    counts = {}

    def plan(request, word):
        counts[request.trk] = counts.get(request.trk, 0) + 1
        return replay("RPL_WAYS_LOCKED") if counts[request.trk] == 1 else hit(request, word)

    env = PocEnv(dut, plan)
    env.gate["pass"] = lambda cycle: 10 <= cycle < 13 or cycle >= 25
    await env.start()
    for trk, line in ((20, 1), (3, 2), (50, 3)):
        env.add(Request(trk=trk, line=LINE + line))
    late = Request(trk=1, line=LINE + 4)
    late.at = 14
    env.add(late)
    await env.run_until_idle()
    order = [(info["trk"], info["kind"]) for _, info in env.events_of("pass")]
    first, replays = P["PASS_FIRST"], P["PASS_REPLAY"]
    assert order[0] == (20, first), order
    assert sorted(order[:3]) == [(3, first), (20, first), (50, first)], order
    assert sorted(order[3:]) == [(1, first), (1, replays), (3, replays), (20, replays),
                                 (50, replays)], order
    # The newest tracker's first pass waits for at most two of the three older replays
    assert order.index((1, first)) <= 5, order
    env.check_clean()


@cocotb.test()
async def completing_pass_before_replay_before_first(dut):
    """A stalled pipeline keeps the pass it was offered. Meanwhile a completing pass, a replay and a
    first pass come to wait, younger to older; once the offered pass is taken the completing pass
    goes first, against its age, and the first pass and the younger replay follow it, one on the
    turn of age and one on the turn of the round robin."""

    def plan(request, word):
        if request.trk == 41 and env.cycle_no < 44:
            return replay("RPL_WAYS_LOCKED")
        if request.trk == 40 and word["kind"] == P["PASS_COMPLETE"]:
            return dict(mem_write=1, wbq_idx=1)
        if request.trk in (40, 43):
            return dict(snp_valid=1, snp_op=P["SNP_SHARED_FWD"], snp_targets=2, snp_fwd=1,
                        dsrc=P["DSRC_SNOOP"], dsrc_fallback=P["DSRC_SLC"], grant=resp(ST_SC))
        return hit(request, word)

    def reply(request, cmd):
        if request.trk == 43:
            return dict(fwded=1, delay=20)
        return dict(fwded=1, data_rcvd=1, data_dirty=1, delay=12)

    env = PocEnv(dut, plan, snoop_reply=reply)
    env.gate["pass"] = lambda cycle: cycle < 15 or cycle >= 44
    await env.start()
    env.add(Request(trk=43, line=LINE))
    env.add(Request(trk=42, line=LINE))
    env.add(Request(trk=40, line=LINE + 2))
    late = env.add(Request(trk=41, line=LINE + 1))
    late.at = 8
    offered = env.add(Request(trk=39, line=LINE + 3))
    offered.at = 14
    await env.run_until_idle()
    after = [(info["trk"], info["kind"]) for cycle, info in env.events_of("pass") if cycle >= 44]
    assert after[:2] == [(39, P["PASS_FIRST"]), (40, P["PASS_COMPLETE"])], after
    assert sorted(after[2:4]) == [(41, P["PASS_REPLAY"]), (42, P["PASS_FIRST"])], after
    env.check_clean()


# Eight reads that replay until one other tracker has had its pass keep a replay waiting in every
# cycle, as passes of one hot SF set do at the top level
REPLAYERS = range(40, 48)


def replay_until_passed(blocker):
    passed = set()

    def plan(request, word):
        if request.trk == blocker:
            passed.add(blocker)
        if request.trk in REPLAYERS and blocker not in passed:
            return replay("RPL_VICTIM_BUSY")
        if request.kind == P["TRK_FLUSH"]:
            return dict(slc_set=0x12, slc_way=13, slc_lock=1, slc_hit=1, slc_dirty=1, slc_to_lb=1,
                        mem_write=1, wbq_idx=4)
        if request.trk == 31:
            return dict(snp_valid=1, snp_op=P["SNP_SHARED"], snp_targets=2, dsrc=P["DSRC_SNOOP"],
                        dsrc_fallback=P["DSRC_SLC"], grant=resp(ST_SC))
        return hit(request, word)

    return plan


@cocotb.test()
async def older_first_pass_beats_replays(dut):
    """A read waits behind an older tracker of its line while younger reads replay on its line as
    their victim. Once it heads the line its first pass goes ahead of their replays, and all
    finish."""
    env = PocEnv(dut, replay_until_passed(30), snoop_reply=lambda r, c: dict(delay=60))
    await env.start()
    head = env.add(Request(trk=31, line=LINE))
    older = env.add(Request(trk=30, line=LINE))
    for trk in REPLAYERS:
        env.add(Request(trk=trk, line=LINE + trk))
    await env.run_until_idle()
    waited = first_pass(env, older.trk)
    assert waited >= head.retired_at
    between = [cycle for cycle, info in env.events_of("pass")
               if info["trk"] in REPLAYERS and head.retired_at <= cycle < waited]
    # A pass already in the issue register and one round-robin turn may go in between
    assert len(between) <= 2, (head.retired_at, waited, between)
    env.check_clean()


@cocotb.test()
async def newer_pass_among_endless_replays(dut):
    """Eight reads replay at once on a line until a newer tracker has had its pass. In age order
    alone their replays would keep that pass out for ever, and the round robin's turn lets it in."""
    env = PocEnv(dut, replay_until_passed(50))
    await env.start()
    for trk in REPLAYERS:
        env.add(Request(trk=trk, line=LINE + trk))
    newer = Request(trk=50, line=LINE)
    newer.at = 6
    env.add(newer)
    await env.run_until_idle()
    passes = env.events_of("pass")
    taken = [index for index, (_, info) in enumerate(passes) if info["trk"] == 50]
    assert taken, "tracker 50 never had a pass"
    # Before its pass, at most two turns of each of the nine asking trackers
    assert taken[0] <= 2 * (len(REPLAYERS) + 1), (taken, len(passes))
    env.check_clean()


@cocotb.test()
async def flush_pass_beats_older_replays(dut):
    """A flush tracker allocated after eight reads that replay on its line as their victim gets its
    pass ahead of their replays."""
    env = PocEnv(dut, replay_until_passed(62))
    await env.start()
    for trk in REPLAYERS:
        env.add(Request(trk=trk, line=LINE + trk))
    flush = Request(trk=62, line=LINE, kind=P["TRK_FLUSH"])
    flush.at = 6
    env.add(flush)
    await env.run_until_idle()
    passes = env.events_of("pass", 62)
    assert [info["kind"] for _, info in passes] == [P["PASS_FIRST"]], passes
    env.check_clean()


@cocotb.test()
async def replay_waits_for_write_back_release(dut):
    """RPL_WBQ_HIT: no new pass until the write-back queue releases; a release seen while the pass
    was in flight lets it ask again at once."""
    counts = {}

    def plan(request, word):
        counts[request.trk] = counts.get(request.trk, 0) + 1
        if counts[request.trk] == 1:
            if request.trk == 21:
                env.wbq_release = 1
            return replay("RPL_WBQ_HIT")
        return hit(request, word)

    env = PocEnv(dut, plan)
    await env.start()
    waiting = env.add(Request(trk=20, line=LINE))
    for _ in range(40):
        await env.step()
    assert len(env.events_of("pass", 20)) == 1, "replayed without a release"
    release_cycle = env.cycle_no
    env.wbq_release = 1
    await env.run_until_idle()
    passes = env.events_of("pass", 20)
    assert [i["kind"] for _, i in passes] == [P["PASS_FIRST"], P["PASS_REPLAY"]]
    assert passes[1][0] > release_cycle
    assert [how for _, how in waiting.data_sent] == ["slc"]

    quick = env.add(Request(trk=21, line=LINE + 8))
    await env.run_until_idle()
    passes = env.events_of("pass", 21)
    assert [i["kind"] for _, i in passes] == [P["PASS_FIRST"], P["PASS_REPLAY"]]
    assert passes[1][0] - passes[0][0] <= 6, passes
    assert [how for _, how in quick.data_sent] == ["slc"]
    env.check_clean()


@cocotb.test()
async def back_invalidation_wakes_on_release_near_replay(dut):
    """A back-invalidation's completing pass replays on a write-back queue hit, and the queue
    releases an entry one cycle before the result, in the result's cycle, one cycle after it or
    five cycles after it. In every case the tracker asks for its completing pass again after that
    release, with no other release to wake it, and retires."""
    due = {}

    def plan(request, word):
        if request.kind == P["TRK_BACK_INV"] and request.trk not in due:
            due[request.trk] = env.cycle_no + PIPE_DEPTH
            return replay("RPL_WBQ_HIT")
        if request.kind == P["TRK_BACK_INV"]:
            return dict(mem_write=1, wbq_idx=2)
        return hit(request, word)

    env = PocEnv(dut, plan, snoop_reply=lambda r, c: dict(data_rcvd=1, data_dirty=1, delay=6))
    await env.start()
    for offset, trk in ((-1, 40), (0, 41), (1, 42), (5, 43)):
        bi = env.add(Request(trk=trk, line=LINE + trk, kind=P["TRK_BACK_INV"], presence=0x5))
        while trk not in due:
            await env.step()
        while env.cycle_no < due[trk] + offset:
            await env.step()
        release_cycle = env.cycle_no
        env.wbq_release = 1
        await env.run_until_idle()
        passes = env.events_of("pass", trk)
        assert [info["kind"] for _, info in passes] == [P["PASS_COMPLETE"]] * 2, (offset, passes)
        assert passes[1][0] > release_cycle, (offset, release_cycle, passes)
        assert bi.retired_at is not None, offset
    env.check_clean()


@cocotb.test()
async def victim_search(dut):
    """Both victim ports hit on any busy tracker's line, from the cycle after its allocation."""

    def plan(request, word):
        return dict(dsrc=P["DSRC_MEM_DMT"], grant=resp(ST_UC))

    env = PocEnv(dut, plan, mem_err=lambda r, c: P["ERR_OK"])
    await env.start()
    env.add(Request(trk=7, line=LINE))
    await env.step()
    env.vcam = (0b11, LINE, LINE + 5)
    await env.step()
    assert env.vcam_hits[-1] == 0b01
    env.vcam = (0b10, LINE + 5, LINE)
    await env.step()
    assert env.vcam_hits[-1] == 0b10
    env.vcam = (0b00, LINE, LINE)
    await env.step()
    assert env.vcam_hits[-1] == 0
    env.add(Request(trk=8, line=LINE + 9))
    env.vcam = (0b01, LINE + 9, 0)
    await env.step()
    assert env.events_of("alloc", 8)[0][0] == env.cycle_no - 1
    assert env.vcam_hits[-1] == 0, "a tracker matched before it was busy"
    await env.step()
    assert env.vcam_hits[-1] == 0b01, "the tracker allocated in the cycle before was missed"
    env.vcam = (0, 0, 0)
    await env.run_until_idle()
    env.vcam = (0b11, LINE, LINE + 9)
    await env.step()
    assert env.vcam_hits[-1] == 0, "a retired tracker still matches"
    env.check_clean()


@cocotb.test()
async def victim_search_skips_younger_trackers(dut):
    """For a pass, both victim ports match trackers older than the pass and those past their
    deciding pass, but not a younger tracker whose pass has not come back, even once that pass is
    granted. The flush walk's search matches every busy tracker."""

    def plan(request, word):
        if request.trk == 5:
            return dict(snp_valid=1, snp_op=P["SNP_SHARED_FWD"], snp_targets=2, snp_fwd=1,
                        dsrc=P["DSRC_SNOOP"], dsrc_fallback=P["DSRC_SLC"], grant=resp(ST_SC))
        return hit(request, word)

    env = PocEnv(dut, plan, snoop_reply=lambda r, c: dict(fwded=1, delay=40))
    gate_open = [False]
    env.gate["pass"] = lambda cycle: gate_open[0]
    await env.start()
    older = env.add(Request(trk=12, line=LINE + 1))
    env.add(Request(trk=30, line=LINE + 2))
    younger = env.add(Request(trk=5, line=LINE + 3))
    for _ in range(6):
        await env.step()
    assert all(r.alloc_at is not None for r in (older, younger))

    async def search(line, trk):
        env.vcam = (0, 0, 0)
        env.vcam_pass_trk = None
        env.vcam_next_trk = trk or 0
        await env.step()
        env.vcam = (0b11, line, line)
        env.vcam_pass_trk = trk
        await env.step()
        return env.vcam_hits[-1]

    assert await search(older.line, 30) == 0b11, "an older tracker must block the victim"
    assert await search(younger.line, 30) == 0b00, "a younger tracker without its pass matched"
    assert await search(younger.line, None) == 0b11, "the flush walk must see every tracker"

    # Once the younger tracker's deciding pass is back, it blocks like any other. Its snoop
    # keeps it busy long after that.
    env.vcam = (0, 0, 0)
    env.vcam_pass_trk = None
    gate_open[0] = True
    while not younger.passes and env.cycle_no < 60:
        await env.step()
    assert younger.passes, "the younger tracker never got its pass"
    while env.cycle_no <= younger.passes[0][0] + 3 + 1:
        await env.step()
    assert younger.retired_at is None
    assert await search(younger.line, 30) == 0b11, "a tracker past its deciding pass must match"
    env.vcam = (0, 0, 0)
    env.vcam_pass_trk = None
    await env.run_until_idle()
    env.check_clean()


@cocotb.test()
async def victim_search_sees_tracker_allocated_as_row_is_taken(dut):
    """A tracker slot that an older request left and a new request takes in the cycle the search
    takes its age row holds a younger, undecided tracker, which must not block the victim."""

    def plan(request, word):
        if request.trk == 30:
            return dict(snp_valid=1, snp_op=P["SNP_SHARED_FWD"], snp_targets=2, snp_fwd=1,
                        dsrc=P["DSRC_SNOOP"], dsrc_fallback=P["DSRC_SLC"], grant=resp(ST_SC))
        return hit(request, word)

    env = PocEnv(dut, plan, snoop_reply=lambda r, c: dict(fwded=1, delay=60))
    gate_open = [True]
    env.gate["pass"] = lambda cycle: gate_open[0]
    await env.start()
    first = env.add(Request(trk=12, line=LINE + 1))
    searcher = env.add(Request(trk=30, line=LINE + 2))
    while first.retired_at is None and env.cycle_no < 60:
        await env.step()
    assert first.retired_at is not None and searcher.retired_at is None

    # The new request on slot 12 is allocated in the cycle that takes tracker 30's row
    gate_open[0] = False
    env.vcam_next_trk = 30
    second = env.add(Request(trk=12, line=LINE + 4))
    await env.step()
    assert env.events_of("alloc", 12)[-1][0] == env.cycle_no - 1
    env.vcam = (0b11, second.line, second.line)
    env.vcam_pass_trk = 30
    await env.step()
    assert env.vcam_hits[-1] == 0, "a younger tracker without its pass blocked the victim"
    env.vcam = (0, 0, 0)
    env.vcam_pass_trk = None
    gate_open[0] = True
    await env.run_until_idle()
    env.check_clean()


@cocotb.test()
async def unexpected_completions(dut):
    """Completions for trackers that do not expect them pulse the protocol error and are dropped;
    the live transaction is not disturbed."""

    def plan(request, word):
        return dict(snp_valid=1, snp_op=P["SNP_SHARED_FWD"], snp_targets=8, snp_fwd=1,
                    dsrc=P["DSRC_SNOOP"], dsrc_fallback=P["DSRC_SLC"], grant=resp(ST_SC))

    env = PocEnv(dut, plan, snoop_reply=lambda r, c: dict(fwded=1, delay=40))
    await env.start()
    live = env.add(Request(trk=4, line=LINE))
    for _ in range(12):
        await env.step()
    assert env.events_of("snp", 4), "the live tracker should be waiting for its snoop"
    start = env.cycle_no
    injections = [
        ("ev0", EV.pack(trk=50, ev=P["EV_COMP_ACK"])),
        ("snp", SNP_DONE.pack(trk=50, data_rcvd=1)),
        ("mem", MEM_DONE.pack(trk=4, kind=P["MEM_READ_DMT"])),
        ("da", DA_DONE.pack(trk=4, op=P["DA_READ_OUT"])),
        ("ev2", EV.pack(trk=4, ev=P["EV_RSP_SENT"])),
        ("ev0", EV.pack(trk=4, ev=P["EV_RSP_SENT"])),
        ("ev1", EV.pack(trk=4, ev=P["EV_WDATA"], resp=resp(3))),
    ]
    for index, (port, word) in enumerate(injections):
        env.inject(start + 3 * index, port, word)
    await env.run_until_idle()
    assert env.proto_errs == len(injections), f"{env.proto_errs} pulses for {len(injections)}"
    assert [how for _, how in live.data_sent] == ["dct"]
    assert len(env.events_of("pass", 4)) == 1
    env.proto_errs = 0
    env.check_clean()


FLOWS = ("hit", "dmt", "node", "unmapped", "dct_clean", "dct_dirty", "dct_gone", "snoop_data",
         "snoop_dirty", "snoop_none", "instr_fill", "back_inv", "copy_back")


def random_plan(rng):
    def plan(request, word):
        if request.replays > 0 and word["kind"] != P["PASS_COMPLETE"]:
            request.replays -= 1
            return replay(rng.choice(("RPL_WAYS_LOCKED", "RPL_VICTIM_BUSY", "RPL_WBQ_HIT",
                                      "RPL_NO_BI_TRK")))
        flow = request.flow
        base = dict(slc_set=rng.randrange(2048), slc_way=rng.randrange(16), slc_lock=1,
                    sf_set=rng.randrange(4096), sf_way=rng.randrange(16), sf_lock=1,
                    grant=resp(ST_SC))
        if word["kind"] == P["PASS_COMPLETE"]:
            choice = rng.randrange(4)
            return dict(base, fill=int(choice in (1, 2)), evict_dirty=int(choice == 2),
                        mem_write=int(choice == 3), wbq_idx=rng.randrange(16))
        if flow == "hit":
            return dict(base, dsrc=P["DSRC_SLC"])
        if flow == "copy_back":
            return dict(base, grant=0)
        if flow in ("dmt", "unmapped"):
            return dict(base, dsrc=P["DSRC_MEM_DMT"])
        if flow == "node":
            return dict(base, dsrc=P["DSRC_MEM_NODE"])
        if flow == "instr_fill":
            return dict(base, dsrc=P["DSRC_MEM_NODE"], fill=1, evict_dirty=rng.randrange(2),
                        wbq_idx=rng.randrange(16))
        fwd = flow.startswith("dct")
        return dict(base, snp_valid=1, snp_op=P["SNP_SHARED_FWD" if fwd else "SNP_SHARED"],
                    snp_targets=1 << rng.randrange(32), snp_fwd=int(fwd), dsrc=P["DSRC_SNOOP"],
                    dsrc_fallback=rng.choice((P["DSRC_SLC"], P["DSRC_MEM_DMT"])))

    return plan


def random_reply(request, cmd):
    delay = 2 + request.line % 9
    return {
        "dct_clean": dict(fwded=1), "dct_dirty": dict(fwded=1, data_rcvd=1, data_dirty=1),
        "dct_gone": dict(), "snoop_data": dict(data_rcvd=1),
        "snoop_dirty": dict(data_rcvd=1, data_dirty=1), "snoop_none": dict(),
        "back_inv": dict(data_rcvd=request.txn_id & 1, data_dirty=request.txn_id & 1),
    }[request.flow] | dict(delay=delay)


@cocotb.test()
async def random_read_mix(dut):
    """Every read flow, copy-backs, back-invalidations and replays on a few lines, under
    backpressure: each read gets exactly one CompData, each line is served in arrival order, and
    every buffer comes back."""
    await random_mix(dut, int(cocotb.RANDOM_SEED), line_buffers=32)


@cocotb.test()
async def random_mix_few_line_buffers(dut):
    """The same mix with three line buffers, so trackers wait for buffers."""
    await random_mix(dut, int(cocotb.RANDOM_SEED) + 1, line_buffers=3)


async def random_mix(dut, seed, line_buffers):
    rng = random.Random(seed)
    env = PocEnv(dut, None, snoop_reply=random_reply,
                 mem_err=lambda r, c: P["ERR_NDERR"] if r.flow == "unmapped" else P["ERR_OK"],
                 ready=0.6, seed=rng.randrange(1 << 30))
    order = LineOrder(env, random_plan(rng))
    env.lb_pool = list(range(line_buffers))
    await env.start()
    hot = [LINE + 64 * i for i in range(4)]
    cold = [LINE + 0x10000 + 64 * i for i in range(40)]
    for index in range(400):
        flow = rng.choice(FLOWS)
        line = rng.choice(hot if rng.random() < 0.5 else cold)
        request = Request(trk=None, line=line, txn_id=index & 0xFF, qos=rng.randrange(16),
                          src_id=rng.randrange(64),
                          opcode=P["REQ_WRITE_BACK_FULL"] if flow == "copy_back" else None,
                          kind=P["TRK_BACK_INV"] if flow == "back_inv" else P["TRK_REQ"],
                          presence=rng.getrandbits(32) | 1)
        request.flow = flow
        request.replays = rng.choice((0, 0, 0, 1, 2)) if flow != "back_inv" else 0
        env.add(request)
    for cycle in range(30000):
        if cycle % 23 == 0:
            env.wbq_release = 1
        await env.step()
        if not env.alloc_queue and all(r.retired_at is not None for r in env.all_requests):
            break
    stuck = [r for r in env.all_requests if r.retired_at is None]
    for request in stuck[:5]:
        cocotb.log.error("stuck: tracker %s flow %s replays %s passes %s data %s", request.trk,
                         request.flow, request.replays, request.passes, request.data_sent)
        cocotb.log.error("  events %s", [(c, w) for c, w, i in env.log if i.get("trk") == request.trk
                                         and c >= (request.alloc_at or 0)][:30])
    assert not stuck, f"{len(stuck)} requests never retired"
    await env.run_until_idle()

    assert len(env.all_requests) == 400
    for request in env.all_requests:
        sent = [how for _, how in request.data_sent]
        if request.flow in ("back_inv", "copy_back"):
            assert sent == [], (request.trk, sent)
        else:
            assert len(sent) == 1, (request.trk, request.flow, sent)
        assert request.retired_at is not None
    # Arrival order on each line, but a back-invalidation whose line's head had not decided
    # goes in front of the line's trackers
    order.check()
    fronts = sum(1 for line in order.order.values() for a, b in zip(line, line[1:])
                 if a.kind == P["TRK_BACK_INV"] and a.alloc_at > b.alloc_at)
    cocotb.log.info("%d back-invalidations went in front, %d passes replayed as displaced",
                    fronts, len(order.demoted))
    env.check_clean()


@cocotb.test()
async def dropped_request_is_an_error(dut):
    """A request that ingress marks illegal takes no tracker and pulses the protocol error once."""
    env = PocEnv(dut, hit)
    await env.start()
    bad = Request(trk=12, line=LINE)
    fields = ALLOC.unpack(bad.alloc_word())
    fields["cls"] = P["CLS_ILLEGAL"]
    bad.alloc_word = lambda: ALLOC.pack(fields)
    bad.retired_at = 0
    env.add(bad)
    good = env.add(Request(trk=13, line=LINE))
    for _ in range(4):
        await env.step()
    assert (int(dut.trk_free_o.value) >> 12) & 1, "the dropped request took a tracker"
    assert env.proto_errs == 1
    await env.run_until_idle()
    assert not env.events_of("pass", 12)
    assert [how for _, how in good.data_sent] == ["slc"]
    env.proto_errs = 0
    env.check_clean()


@cocotb.test()
async def reset_in_mid_traffic(dut):
    """A reset with trackers in every phase leaves every tracker free and every request low, and a
    request allocated in the first cycle after the reset is served."""
    from cocotb.triggers import FallingEdge, ReadOnly

    env = PocEnv(dut, random_plan(random.Random(3)), snoop_reply=random_reply)
    await env.start()
    for index, flow in enumerate(FLOWS):
        request = Request(trk=index * 5, line=LINE + 64 * index, txn_id=index)
        request.flow = flow
        request.replays = index % 2
        request.kind = P["TRK_BACK_INV"] if flow == "back_inv" else P["TRK_REQ"]
        request.presence = 0x3
        env.add(request)
    for _ in range(14):
        await env.step()
    assert int(dut.trk_free_o.value) != (1 << 64) - 1, "no tracker was busy at the reset"

    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    for name in ("alloc_valid_i", "res_valid_i", "snp_done_valid_i", "mem_done_valid_i",
                 "da_done_valid_i", "ev_valid_i", "lb_alloc_ready_i", "wbq_release_i",
                 "turn_wake_valid_i"):
        getattr(dut, name).value = 0
    await ReadOnly()
    for name in ("pass_valid_o", "snp_cmd_valid_o", "mem_cmd_valid_o", "da_cmd_valid_o",
                 "rsp_cmd_valid_o", "lb_alloc_req_o", "lb_free_valid_o", "busy_o", "occupancy_o"):
        assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
    assert int(dut.trk_free_o.value) == (1 << 64) - 1
    assert int(dut.trk_lock_o.value) == 0
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1

    fresh = PocEnv(dut, hit)
    request = fresh.add(Request(trk=0, line=LINE))
    await fresh.step()
    assert fresh.events_of("alloc", 0)[0][0] == 0
    await fresh.run_until_idle()
    assert [how for _, how in request.data_sent] == ["slc"]
    fresh.check_clean()
