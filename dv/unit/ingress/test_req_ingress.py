"""Request ingress: allocation, RetryAck, QoS-ordered PCrdGrants, starvation, reserved trackers
and back-invalidation priority."""

import random

import cocotb

from ingress_env import N_GEN, N_TRK, NODE_ID, P, IngressEnv, Req

GENERAL = range(N_GEN)
RESERVED = range(N_GEN, N_TRK)


@cocotb.test()
async def allocate_in_one_cycle(dut):
    """Reads take distinct general trackers, one a cycle, with the decoded class and the flit. Each
    reaches the tracker port the cycle after it is taken, while the trackers show it busy only a
    cycle later still, so back-to-back picks must not repeat a tracker."""
    env = IngressEnv(dut)
    await env.start()
    reqs = [env.send(Req(src=1 + i, txn=i, qos=i % 16)) for i in range(8)]
    env.send(Req(src=9, txn=9, op="REQ_READ_CLEAN"))
    await env.run(14)
    allocs = env.req_allocs()
    assert len(allocs) == 9 and not env.rsps
    taken = [i for i, ready in enumerate(env.req_ready_trace) if ready]
    assert allocs[0][0] == taken[0] + 1, f"taken in cycle {taken[0]}, allocated in {allocs[0][0]}"
    cycles = [a[0] for a in allocs]
    assert cycles == list(range(cycles[0], cycles[0] + 9)), f"not one a cycle: {cycles}"
    trackers = [a[2] for a in allocs]
    assert len(set(trackers)) == 9 and all(t in GENERAL for t in trackers)
    for (_, _, _, alloc, head), req in zip(allocs, reqs):
        assert alloc["kind"] == P["TRK_REQ"] and alloc["cls"] == P["CLS_READ"]
        assert alloc["req"] == req.word() and head is req
    assert allocs[-1][3]["cls"] == P["CLS_READ"]


@cocotb.test()
async def copy_backs_use_reserved_first(dut):
    """Copy-backs take reserved trackers first, then general ones; reads never take reserved ones."""
    env = IngressEnv(dut)
    await env.start()
    for i, op in enumerate(("REQ_WRITE_BACK_FULL", "REQ_EVICT", "REQ_WRITE_CLEAN_FULL",
                            "REQ_WRITE_EVICT_FULL", "REQ_WRITE_BACK_PTL")):
        env.send(Req(src=2, txn=i, op=op))
    await env.run(10)
    trackers = [a[2] for a in env.req_allocs()]
    assert sorted(trackers[:4]) == list(RESERVED), trackers
    assert trackers[4] in GENERAL
    assert [a[3]["cls"] for a in env.req_allocs()] == [
        P["CLS_COPY_BACK"], P["CLS_EVICT"], P["CLS_COPY_BACK"], P["CLS_COPY_BACK"],
        P["CLS_COPY_BACK"]]

    # Every general tracker busy and reserved ones free: a read is retried
    env.busy = 0
    env.occupy(GENERAL)
    env.send(Req(src=5, txn=0x40, qos=7))
    await env.run(5)
    _, flit = env.retry_acks()[-1]
    assert flit["pcrd_type"] == P["PCRD_GENERAL"] and flit["qos"] == 7
    assert (flit["tgt_id"], flit["txn_id"], flit["src_id"]) == (5, 0x40, NODE_ID)
    assert len(env.req_allocs()) == 5


@cocotb.test()
async def grants_by_qos_then_round_robin(dut):
    """PCrdGrants go to the highest waiting class; within a class, the entry counted or granted
    longest ago, so two requesters of one class take turns. Resent requests take the held tracker."""
    env = IngressEnv(dut)
    await env.start()
    env.occupy(range(N_TRK))
    env.send(Req(src=10, txn=1, qos=3))
    env.send(Req(src=10, txn=2, qos=3))
    env.send(Req(src=11, txn=1, qos=3))
    env.send(Req(src=12, txn=1, qos=12))
    await env.run(10)
    acks = env.retry_acks()
    assert [f["tgt_id"] for _, f in acks] == [10, 10, 11, 12]
    assert all(f["pcrd_type"] == P["PCRD_GENERAL"] for _, f in acks)
    assert int(dut.busy_o.value) == 1, "waiters must keep the unit busy"

    for index, trk in enumerate((5, 17, 30, 44)):
        env.free_at(env.cycle_no + 2 + 12 * index, trk)
    await env.run(60)
    grants = env.grants()
    assert [(f["tgt_id"], f["qos"]) for _, f in grants] == [(12, 12), (10, 3), (11, 3), (10, 3)]
    assert all(f["src_id"] == NODE_ID and f["txn_id"] == 0 for _, f in grants)
    # Each resend took the tracker that was held for it
    taken = [(a[4].src, a[2]) for a in env.req_allocs()]
    assert taken == [(12, 5), (10, 17), (11, 30), (10, 44)], taken
    assert all(a[4].allow_retry == 0 for a in env.req_allocs())
    await env.run(3)
    assert int(dut.busy_o.value) == 0


@cocotb.test()
async def held_tracker_not_taken_by_new_request(dut):
    """A tracker held for a grant is not free: a new request is retried; the resend takes it."""
    env = IngressEnv(dut)
    await env.start()
    env.occupy(range(N_TRK))
    env.auto_resend = False
    first = env.send(Req(src=20, txn=1, qos=4))
    await env.run(4)
    env.free_at(env.cycle_no + 1, 9)
    await env.run(4)
    assert [f["tgt_id"] for _, f in env.grants()] == [20]
    assert int(dut.busy_o.value) == 1
    env.send(Req(src=21, txn=1, qos=15))
    await env.run(4)
    assert [f["tgt_id"] for _, f in env.retry_acks()] == [20, 21]
    assert not env.req_allocs()
    env.send(first.resend())
    await env.run(4)
    assert [(a[4].src, a[2]) for a in env.req_allocs()] == [(20, 9)]


async def starvation_run(dut, thresh):
    """One waiter of class 0 and twelve of class 14; one tracker freed every 8 cycles."""
    env = IngressEnv(dut, starve_thresh=thresh)
    await env.start()
    env.occupy(range(N_TRK))
    env.send(Req(src=30, txn=1, qos=0))
    for i in range(12):
        env.send(Req(src=31 + i % 3, txn=0x10 + i, qos=14))
    await env.run(20)
    assert len(env.retry_acks()) == 13
    start = env.cycle_no
    for i in range(8):
        env.free_at(start + 8 * i, i)
    await env.run(70)
    grants = env.grants()
    assert len(grants) == 8, grants
    return [f["tgt_id"] for _, f in grants]


@cocotb.test()
async def starvation_threshold(dut):
    """A waiter not granted for more than the threshold goes ahead of higher classes: the class-0
    waiter, counted first, starves by the second grant and takes it."""
    order = await starvation_run(dut, 20)
    assert 30 in order[:2], f"low-QoS waiter starved: grant order {order}"


@cocotb.test()
async def no_starvation_below_threshold(dut):
    """With the threshold at its maximum, class 14 takes every grant while it has waiters."""
    order = await starvation_run(dut, 0xFFFF)
    assert 30 not in order, f"grant order {order}"
    assert order[:3] == [31, 32, 33], f"class 14 did not take turns: {order}"


@cocotb.test()
async def reserved_only_to_copy_backs(dut):
    """A freed reserved tracker is granted only to a copy-back waiter, or kept free."""
    env = IngressEnv(dut)
    await env.start()
    env.occupy(range(N_TRK))
    env.send(Req(src=40, txn=1, qos=15))
    await env.run(6)
    env.free_at(env.cycle_no + 1, 62)
    await env.run(10)
    assert not env.grants(), "a reserved tracker went to a read"
    assert env.bi_avail_trace[-1] == 1
    env.send(Req(src=21, txn=2, qos=1, op="REQ_WRITE_BACK_FULL"))
    await env.run(10)
    # The copy-back finds the free reserved tracker at once
    assert [(a[4].src, a[2]) for a in env.req_allocs()] == [(21, 62)]
    env.send(Req(src=22, txn=3, qos=1, op="REQ_EVICT"))
    await env.run(6)
    assert [f["pcrd_type"] for _, f in env.retry_acks()] == [P["PCRD_GENERAL"], P["PCRD_COPY_BACK"]]
    env.free_at(env.cycle_no + 1, 61)
    await env.run(10)
    grants = env.grants()
    assert [(f["tgt_id"], f["pcrd_type"]) for _, f in grants] == [(22, P["PCRD_COPY_BACK"])]
    assert env.req_allocs()[-1][2] == 61 and env.req_allocs()[-1][4].src == 22
    env.free_at(env.cycle_no + 1, 3)
    await env.run(10)
    assert [(f["tgt_id"], f["pcrd_type"]) for _, f in env.grants()][-1] == (40, P["PCRD_GENERAL"])
    assert env.req_allocs()[-1][2] == 3


@cocotb.test()
async def back_invalidation_first(dut):
    """A back-invalidation wins over a request in the same cycle, and a freed tracker goes to a
    waiting back-invalidation before any grant."""
    env = IngressEnv(dut)
    await env.start()
    env.send(Req(src=50, txn=1))
    env.back_invalidate(0, presence=0x11)
    await env.run(4)
    kinds = [(a[1], a[0]) for a in env.allocs]
    # Both are taken in the same cycle, and the request reaches the tracker port after it
    assert kinds[0][0] == "bi" and kinds[1][0] == "req" and kinds[1][1] == kinds[0][1] + 1
    assert env.allocs[0][3]["bi_presence"] == 0x11

    # No tracker free: the back-invalidation is turned away and asks again
    env.busy = 0
    env.occupy(range(N_TRK))
    env.send(Req(src=51, txn=2, qos=15))
    await env.run(5)
    assert len(env.retry_acks()) == 1
    env.back_invalidate(env.cycle_no, presence=0x2)
    await env.run(2)
    assert env.bi_avail_trace[-1] == 0
    env.free_at(env.cycle_no + 1, 7)
    await env.run(4)
    assert not env.grants(), "a grant took the tracker a back-invalidation waits for"
    assert env.allocs[-1][1] == "bi" and env.allocs[-1][2] == 7
    env.free_at(env.cycle_no + 1, 8)
    await env.run(8)
    assert [f["tgt_id"] for _, f in env.grants()] == [51]


@cocotb.test()
async def back_invalidation_holds_registered_request(dut):
    """A back-invalidation that meets a taken request on its way to the tracker port goes first, on
    another tracker; the request follows in the next cycle, and the stream behind it goes on."""
    env = IngressEnv(dut)
    await env.start()
    for i in range(4):
        env.send(Req(src=1 + i, txn=i))
    await env.step()
    env.back_invalidate(env.cycle_no + 1, presence=0x4)
    await env.run(10)
    kinds = [a[1] for a in env.allocs]
    assert kinds == ["req", "req", "bi", "req", "req"], kinds
    cycles = [a[0] for a in env.allocs]
    assert cycles == list(range(cycles[0], cycles[0] + 5)), cycles
    assert [a[4].src for a in env.req_allocs()] == [1, 2, 3, 4]
    assert len({a[2] for a in env.allocs}) == 5
    assert env.allocs[2][3]["bi_presence"] == 0x4


@cocotb.test()
async def back_invalidation_refused_for_entering_request(dut):
    """A back-invalidation is refused in the cycle a request for the line the pipeline searched
    reaches the tracker port, because that request would enter the hazard CAM ahead of it. A
    request for another line does not stop it."""
    env = IngressEnv(dut)
    await env.start()
    env.send(Req(src=3, txn=5))
    await env.step()
    env.vcam = 0x1005
    env.back_invalidate(env.cycle_no)
    await env.step()
    assert [(a[0], a[1]) for a in env.allocs] == [(1, "req")]
    assert env.bi_avail_trace[-1] == 0
    env.vcam = None
    await env.run(3)
    assert [(a[0], a[1]) for a in env.allocs] == [(1, "req"), (3, "bi")]

    env.send(Req(src=3, txn=6))
    await env.step()
    env.vcam = 0x1005
    env.back_invalidate(env.cycle_no)
    await env.step()
    assert env.bi_avail_trace[-1] == 1
    env.vcam = None
    await env.run(3)
    assert [a[1] for a in env.allocs][2:] == ["req", "bi"]


@cocotb.test()
async def back_invalidation_takes_last_tracker_from_request(dut):
    """A back-invalidation and a read that meet on the last free general tracker: the
    back-invalidation takes it and the read is retried."""
    env = IngressEnv(dut)
    await env.start()
    env.occupy(t for t in range(N_TRK) if t != 10)
    env.send(Req(src=4, txn=1))
    env.back_invalidate(0, presence=0x8)
    await env.run(6)
    assert [(a[1], a[2]) for a in env.allocs] == [("bi", 10)]
    assert [f["tgt_id"] for _, f in env.retry_acks()] == [4]


@cocotb.test()
async def grant_before_new_request_on_last_tracker(dut):
    """When the one free general tracker meets a waiter and a new read, the waiter's grant takes it
    and the read is retried, also when a reserved tracker is free."""
    env = IngressEnv(dut)
    await env.start()
    env.occupy(range(N_GEN))
    env.auto_resend = False
    env.send(Req(src=80, txn=1, qos=2))
    await env.run(4)
    assert [f["tgt_id"] for _, f in env.retry_acks()] == [80]
    # The read reaches the head in the cycle the tracker shows free
    env.free_at(env.cycle_no + 1, 20)
    await env.step()
    env.send(Req(src=81, txn=1, qos=1))
    await env.run(8)
    assert [f["tgt_id"] for _, f in env.grants()] == [80]
    assert [f["tgt_id"] for _, f in env.retry_acks()] == [80, 81]
    assert not env.req_allocs()
    assert int(dut.busy_o.value) == 1


@cocotb.test()
async def grant_not_held_back_by_retried_stream(dut):
    """A copy-back waiter's grant for a freed reserved tracker goes out while a stream of reads is
    being retried, not after the stream."""
    env = IngressEnv(dut)
    await env.start()
    env.occupy(range(N_TRK))
    env.auto_resend = False
    env.send(Req(src=20, txn=1, op="REQ_WRITE_BACK_FULL"))
    await env.run(4)
    for i in range(12):
        env.send(Req(src=i, txn=2, qos=i))
    env.free_at(env.cycle_no + 3, 61)
    await env.run(24)
    grants = env.grants()
    assert [(f["tgt_id"], f["pcrd_type"]) for _, f in grants] == [(20, P["PCRD_COPY_BACK"])]
    read_acks = [cycle for cycle, f in env.retry_acks() if f["tgt_id"] != 20]
    assert len(read_acks) == 12
    assert grants[0][0] < read_acks[-1] - 4, f"grant in cycle {grants[0][0]}, reads retried until {read_acks[-1]}"


@cocotb.test()
async def no_credit_request_waits(dut):
    """A request with allow_retry = 0 and no held credit is not retried: it waits for a tracker."""
    env = IngressEnv(dut)
    await env.start()
    env.occupy(range(N_TRK))
    env.send(Req(src=60, txn=1, allow_retry=0, pcrd=P["PCRD_GENERAL"]))
    await env.run(10)
    assert not env.rsps and not env.allocs
    assert env.req_ready_trace[-1] == 0
    env.free_at(env.cycle_no + 1, 61)
    await env.run(4)
    assert not env.allocs, "a read took a reserved tracker"
    env.free_at(env.cycle_no + 1, 33)
    await env.run(4)
    assert [(a[4].src, a[2]) for a in env.req_allocs()] == [(60, 33)]


@cocotb.test()
async def retry_table_full(dut):
    """With every retry-table entry in use, a request of a new requester is neither retried nor
    allowed to lose the next freed tracker to a grant: it takes that tracker itself. Grants would
    otherwise hold trackers for resends that queue behind it."""
    env = IngressEnv(dut)
    await env.start()
    env.occupy(range(N_TRK))
    env.auto_resend = False
    for src in range(32):
        env.send(Req(src=src, txn=1, qos=src % 16))
    await env.run(40)
    assert len(env.retry_acks()) == 32
    env.send(Req(src=100, txn=1, qos=0))
    env.send(Req(src=0, txn=2, qos=0))
    await env.run(10)
    assert len(env.retry_acks()) == 32 and env.req_ready_trace[-1] == 0
    env.free_at(env.cycle_no + 1, 0)
    await env.run(10)
    assert not env.grants()
    assert [(a[4].src, a[2]) for a in env.req_allocs()] == [(100, 0)]
    # The next request matches a counted entry, so it is retried as usual
    assert [f["tgt_id"] for _, f in env.retry_acks()][32:] == [0]
    env.free_at(env.cycle_no + 1, 1)
    await env.run(6)
    assert [f["qos"] for _, f in env.grants()] == [15]


@cocotb.test()
async def no_credit_request_before_grants(dut):
    """A request without retry and without a held credit takes the next freed tracker ahead of a
    waiter's grant; the following freed tracker is granted."""
    env = IngressEnv(dut)
    await env.start()
    env.occupy(range(N_TRK))
    env.auto_resend = False
    env.send(Req(src=5, txn=1, qos=15))
    await env.run(4)
    env.send(Req(src=6, txn=1, allow_retry=0, pcrd=P["PCRD_GENERAL"]))
    await env.run(4)
    env.free_at(env.cycle_no + 1, 3)
    await env.run(6)
    assert not env.grants()
    assert [(a[4].src, a[2]) for a in env.req_allocs()] == [(6, 3)]
    env.free_at(env.cycle_no + 1, 4)
    await env.run(6)
    assert [f["tgt_id"] for _, f in env.grants()] == [5]


@cocotb.test()
async def response_backpressure(dut):
    """RetryAck and PCrdGrant hold while the response path is stalled, and come out in order."""
    env = IngressEnv(dut, rsp_ready=lambda cycle: int(cycle % 3 == 0))
    await env.start()
    env.occupy(range(N_TRK))
    for i in range(6):
        env.send(Req(src=70 + i, txn=i, qos=i))
    await env.run(30)
    assert [f["tgt_id"] for _, f in env.retry_acks()] == [70, 71, 72, 73, 74, 75]
    env.free_at(env.cycle_no + 1, 1)
    env.free_at(env.cycle_no + 2, 2)
    await env.run(30)
    assert [f["tgt_id"] for _, f in env.grants()] == [75, 74]
    assert [(a[4].src, a[2]) for a in env.req_allocs()] == [(75, 1), (74, 2)]


@cocotb.test()
async def dropped_requests(dut):
    """An illegal opcode, and an Evict, CleanUnique or copy-back from an I/O requester, are taken
    from the buffer without an answer or a tracker, also with every tracker busy; they go to the
    POC queue marked illegal. The same requests from a cluster are served."""
    env = IngressEnv(dut)
    await env.start()
    env.occupy(range(N_TRK))
    illegal = Req(src=3, txn=1)
    illegal.op = "REQ_LCRD_RETURN"
    for req in (illegal, Req(src=32, txn=2, op="REQ_EVICT"), Req(src=40, txn=3, op="REQ_CLEAN_UNIQUE"),
                Req(src=63, txn=4, op="REQ_WRITE_BACK_FULL"), Req(src=50, txn=5, op="REQ_MAKE_UNIQUE")):
        env.send(req)
    await env.run(10)
    drops = [a for a in env.allocs if a[1] == "drop"]
    assert len(drops) == 5 and not env.rsps and not env.queue
    assert all(a[3]["cls"] == P["CLS_ILLEGAL"] for a in drops)
    # One protocol error a dropped request, the cycle after it: code 1 for the illegal opcode,
    # code 4 for a cluster-only request from an I/O requester
    assert [code for _, code in env.errors] == [1, 4, 4, 4, 4]
    assert [cycle for cycle, _ in env.errors] == [a[0] + 1 for a in drops]
    assert int(dut.busy_o.value) == 0
    env.busy = 0
    env.send(Req(src=31, txn=6, op="REQ_EVICT"))
    env.send(Req(src=40, txn=7, op="REQ_READ_SHARED"))
    await env.run(5)
    served = env.req_allocs()
    assert [(a[4].src, a[3]["cls"]) for a in served] == [(31, P["CLS_EVICT"]), (40, P["CLS_READ"])]


@cocotb.test()
async def random_traffic(dut):
    """Random reads and copy-backs against trackers that stay busy for random times, with
    back-invalidations. Every request is served in the end, each grant answers a retried request,
    and a general grant never passes over an older waiter of a higher class."""
    rng = random.Random(int(cocotb.RANDOM_SEED) + 7)
    env = IngressEnv(dut)
    await env.start()
    ops = ["REQ_READ_SHARED"] * 6 + ["REQ_READ_CLEAN", "REQ_WRITE_BACK_FULL", "REQ_EVICT"]
    sent = 0
    allocated = set()
    for cycle in range(20000):
        if sent < 600 and len(env.queue) < 3 and rng.random() < 0.8:
            env.send(Req(src=rng.randrange(32), txn=sent & 0xFF, qos=rng.randrange(16),
                         op=rng.choice(ops)))
            sent += 1
        if rng.random() < 0.01:
            env.back_invalidate(env.cycle_no, presence=rng.getrandbits(32) | 1)
        waiting_before = [(c, r) for c, r in env.retried if c < env.cycle_no - 1]
        grants_before = len(env.grants())
        allocs_before = len(env.allocs)
        await env.step()
        for _, _, trk, _, _ in env.allocs[allocs_before:]:
            allocated.add(trk)
            env.free_at(env.cycle_no + rng.randrange(40, 400), trk)
        for _, flit in env.grants()[grants_before:]:
            if flit["pcrd_type"] == P["PCRD_GENERAL"]:
                higher = [r for c, r in waiting_before if r.qos > flit["qos"]]
                assert not higher, (f"cycle {env.cycle_no}: general grant to class {flit['qos']} "
                                    f"while class {higher[0].qos} waited")
        if sent == 600 and not env.queue and not env.retried and not env.taken and not env.bi:
            break
    assert sent == 600 and not env.queue and not env.retried, (
        f"{len(env.queue)} queued, {len(env.retried)} still waiting for a grant")
    reads = [a for a in env.req_allocs() if not a[4].copy_back]
    assert all(a[2] in GENERAL for a in reads)
    assert len(env.req_allocs()) == 600
    assert len(env.retry_acks()) == len(env.grants())
    assert len(env.retry_acks()) > 50, "too few retries to exercise the grants"


@cocotb.test()
async def back_invalidation_wait_expires(dut):
    """A turned-away back-invalidation that is not presented again stops holding up grants after
    16 cycles."""
    env = IngressEnv(dut)
    await env.start()
    env.occupy(range(N_TRK))
    env.auto_resend = False
    env.send(Req(src=7, txn=1, qos=3))
    await env.run(4)
    env.back_invalidate(env.cycle_no, presence=0x1)
    await env.step()
    assert env.bi_avail_trace[-1] == 0
    env.bi.clear()
    env.free_at(env.cycle_no + 1, 12)
    await env.run(10)
    assert not env.grants(), "a grant took the tracker while the back-invalidation could return"
    await env.run(12)
    assert [f["tgt_id"] for _, f in env.grants()] == [7]


@cocotb.test()
async def reset_in_mid_traffic(dut):
    """A reset with waiters, held trackers and a response in flight clears them all; a request in
    the first cycle after the reset is allocated."""
    from cocotb.triggers import FallingEdge, ReadOnly

    env = IngressEnv(dut, rsp_ready=lambda cycle: int(cycle < 8))
    await env.start()
    env.occupy(range(N_TRK))
    env.auto_resend = False
    for i in range(4):
        env.send(Req(src=i, txn=i, qos=i))
    await env.run(8)
    env.free_at(env.cycle_no + 1, 5)
    await env.run(6)
    assert int(dut.busy_o.value) == 1 and int(dut.rsp_valid_o.value) == 1

    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    dut.req_valid_i.value = 0
    dut.trk_free_i.value = (1 << N_TRK) - 1
    await ReadOnly()
    for name in ("busy_o", "rsp_valid_o", "alloc_valid_o", "req_ready_o"):
        assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1

    fresh = IngressEnv(dut)
    fresh.send(Req(src=9, txn=9))
    await fresh.run(2)
    assert [(a[0], a[4].src) for a in fresh.req_allocs()] == [(1, 9)]
    assert fresh.req_ready_trace[0] == 1
    await fresh.run(20)
    assert not fresh.rsps, "a grant or RetryAck from before the reset came out"


# Grant order, kept apart from the design
class CreditModel:
    """The retry table as the specification words it. A waiter entry is one requester, class and
    type. It can be granted from the cycle after it is counted. It starves once more than the
    threshold has passed since the cycle after it was counted or last granted. Starving entries
    go first, longest waiting first, then the highest class, then the entry counted or granted
    longest ago."""

    def __init__(self, thresh):
        self.thresh = thresh
        self.entries = {}

    def count(self, cycle, req):
        key = (req.src, req.qos, req.ctype)
        if key in self.entries:
            self.entries[key]["count"] += 1
        else:
            self.entries[key] = {"count": 1, "turn": cycle}

    def choices(self, cycle, reserved_only):
        live = {key: entry for key, entry in self.entries.items() if entry["turn"] < cycle
                and (not reserved_only or key[2] == P["PCRD_COPY_BACK"])}
        if not live:
            return set()
        starving = {key: entry for key, entry in live.items()
                    if cycle - (entry["turn"] + 1) > self.thresh}
        if starving:
            pool = starving
        else:
            top = max(key[1] for key in live)
            pool = {key: entry for key, entry in live.items() if key[1] == top}
        first = min(entry["turn"] for entry in pool.values())
        # Entries that entered in one cycle are in no stated order, so any of them will do
        return {key for key, entry in pool.items() if entry["turn"] == first}

    def grant(self, cycle, key):
        entry = self.entries[key]
        entry["count"] -= 1
        if entry["count"] == 0:
            del self.entries[key]
        else:
            entry["turn"] = cycle


def check_grants(env, thresh=0xFFFF, freed_in_grant_cycle=True):
    """Replays the counted waiters and the grants through the model. Each grant must go to a
    waiter that the model allows and, unless told otherwise, take the tracker freed in its own
    cycle. Returns the grants as (cycle, requester, class)."""
    grants = env.grants()
    assert len(grants) == len(env.grant_cycles)
    events = [(cycle, 1, req) for cycle, req in env.retry_log]
    events += [(cycle, 0, flit) for cycle, (_, flit) in zip(env.grant_cycles, grants)]
    model = CreditModel(thresh)
    seen = []
    for cycle, kind, item in sorted(events, key=lambda event: event[:2]):
        if kind:
            model.count(cycle, item)
            continue
        freed = env.free_log.get(cycle, [])
        if freed_in_grant_cycle:
            assert len(freed) == 1, f"cycle {cycle}: a grant without one tracker freed in its cycle"
        allowed = model.choices(cycle, reserved_only=bool(freed) and freed[0] in RESERVED)
        key = (item["tgt_id"], item["qos"], item["pcrd_type"])
        assert key in allowed, f"cycle {cycle}: grant to {key}, the model allows {allowed}"
        model.grant(cycle, key)
        seen.append((cycle, key[0], key[1]))
    return seen


async def run_until(env, done, limit=200):
    for _ in range(limit):
        if done():
            return
        await env.step()
    raise AssertionError(f"not done after {limit} cycles")


def free_in_a_row(env, first, trackers):
    for offset, trk in enumerate(trackers):
        env.free_at(first + offset, trk)


@cocotb.test()
async def waiter_counted_a_cycle_before_the_free(dut):
    """A class-13 waiter counted in the cycle before a tracker frees takes its grant ahead of an
    older class-2 waiter."""
    env = IngressEnv(dut)
    await env.start()
    env.occupy(range(N_TRK))
    env.send(Req(src=1, txn=1, qos=2))
    env.send(Req(src=2, txn=1, qos=13))
    await run_until(env, lambda: len(env.retry_log) == 2)
    counted = env.retry_log[-1][0]
    assert env.cycle_no == counted + 1
    env.free_at(env.cycle_no, 7)
    await env.run(10)
    env.free_at(env.cycle_no, 8)
    await env.run(10)
    grants = check_grants(env)
    assert [(src, qos) for _, src, qos in grants] == [(2, 13), (1, 2)]
    assert grants[0][0] == counted + 1


@cocotb.test()
async def waiter_arriving_in_the_cycle_of_the_free(dut):
    """A class-13 request that reaches the head in the cycle a tracker frees is not yet a waiter:
    the grant of that cycle goes to the class-2 waiter, the request is counted behind it, and the
    next freed tracker, one cycle after the count, is granted to it."""
    env = IngressEnv(dut)
    await env.start()
    env.occupy(range(N_TRK))
    env.auto_resend = False
    env.send(Req(src=1, txn=1, qos=2))
    env.send(Req(src=1, txn=2, qos=2))
    await run_until(env, lambda: len(env.retry_log) == 2)
    env.free_at(env.cycle_no, 7)
    env.send(Req(src=2, txn=1, qos=13))
    await run_until(env, lambda: len(env.retry_log) == 3)
    counted = env.retry_log[-1][0]
    assert counted > env.grant_cycles[0], "counted in the cycle of a grant"
    env.free_at(env.cycle_no, 8)
    await env.run(10)
    grants = check_grants(env)
    assert [(src, qos) for _, src, qos in grants] == [(1, 2), (2, 13)]
    assert grants[1][0] == counted + 1


@cocotb.test()
async def waiter_counted_in_the_cycle_of_the_free(dut):
    """A class-13 waiter is counted in the very cycle a tracker frees, which a refused
    back-invalidation keeps from grants. When the wait for the back-invalidation ends, the grant
    goes to the class-13 waiter ahead of an older class-2 one."""
    env = IngressEnv(dut)
    await env.start()
    env.occupy(range(N_TRK))
    env.auto_resend = False
    env.send(Req(src=1, txn=1, qos=2))
    await run_until(env, lambda: len(env.retry_log) == 1)
    env.back_invalidate(env.cycle_no, presence=0x1)
    await env.step()
    assert env.bi_avail_trace[-1] == 0
    env.bi.clear()
    await env.step()
    freed_at = env.cycle_no
    env.free_at(freed_at, 7)
    env.send(Req(src=2, txn=1, qos=13))
    await env.step()
    assert [cycle for cycle, _ in env.retry_log] == [env.retry_log[0][0], freed_at]
    await env.run(24)
    grants = check_grants(env, freed_in_grant_cycle=False)
    assert [(src, qos) for _, src, qos in grants] == [(2, 13)]
    assert grants[0][0] > freed_at


@cocotb.test()
async def many_waiters_of_one_requester_beside_a_lower_class(dut):
    """Five waiters of one class-12 requester take five grants in a row as trackers free on
    consecutive cycles, and the single class-1 waiter takes the sixth."""
    env = IngressEnv(dut)
    await env.start()
    env.occupy(range(N_TRK))
    env.send(Req(src=4, txn=1, qos=1))
    for txn in range(5):
        env.send(Req(src=3, txn=txn, qos=12))
    await run_until(env, lambda: len(env.retry_log) == 6)
    first = env.cycle_no + 1
    free_in_a_row(env, first, range(10, 16))
    await env.run(20)
    grants = check_grants(env)
    assert [(src, qos) for _, src, qos in grants] == [(3, 12)] * 5 + [(4, 1)]
    assert [cycle for cycle, _, _ in grants] == list(range(first, first + 6))
    assert sorted(a[2] for a in env.req_allocs()) == list(range(10, 16))


@cocotb.test()
async def back_to_back_grants_of_both_types(dut):
    """General trackers freed on consecutive cycles are granted on consecutive cycles in the
    model's order. Reserved trackers freed in a row then go to copy-back waiters alone, on
    consecutive cycles, while a class-15 read waits."""
    env = IngressEnv(dut)
    await env.start()
    env.occupy(range(N_TRK))
    for src, qos in ((1, 3), (2, 9), (3, 9), (4, 6)):
        env.send(Req(src=src, txn=1, qos=qos))
    await run_until(env, lambda: len(env.retry_log) == 4)
    first = env.cycle_no + 1
    free_in_a_row(env, first, (20, 21, 22, 23))
    await env.run(20)
    grants = check_grants(env)
    assert [src for _, src, _ in grants] == [2, 3, 4, 1]
    assert [cycle for cycle, _, _ in grants] == list(range(first, first + 4))

    env.send(Req(src=9, txn=2, qos=15))
    for src, qos in ((5, 4), (6, 11), (7, 11), (5, 4), (8, 0)):
        env.send(Req(src=src, txn=3 + len(env.queue), qos=qos, op="REQ_WRITE_BACK_FULL"))
    await run_until(env, lambda: len(env.retry_log) == 10)
    first = env.cycle_no + 1
    free_in_a_row(env, first, RESERVED)
    await env.run(20)
    grants = check_grants(env)[4:]
    assert [src for _, src, _ in grants] == [6, 7, 5, 5]
    assert [cycle for cycle, _, _ in grants] == list(range(first, first + 4))
    assert all(f["pcrd_type"] == P["PCRD_COPY_BACK"] for _, f in env.grants()[4:])
    assert sorted(a[2] for a in env.req_allocs()[4:]) == list(RESERVED)


@cocotb.test()
async def starvation_crossed_in_the_cycle_of_a_grant(dut):
    """A class-1 waiter starts starving in the second of two back-to-back grants: the first goes
    to class 14, the second to the starving waiter."""
    thresh = 20
    env = IngressEnv(dut, starve_thresh=thresh)
    await env.start()
    env.occupy(range(N_TRK))
    env.send(Req(src=5, txn=1, qos=1))
    for txn in range(3):
        env.send(Req(src=6, txn=txn, qos=14))
    await run_until(env, lambda: len(env.retry_log) == 4)
    counted = env.retry_log[0][0]
    starving_from = counted + thresh + 2
    assert env.cycle_no < starving_from - 1
    free_in_a_row(env, starving_from - 1, (30, 31, 32))
    await env.run(starving_from + 10 - env.cycle_no)
    grants = check_grants(env, thresh)
    assert [(cycle - starving_from, src) for cycle, src, _ in grants] == [(-1, 6), (0, 5), (1, 6)]


@cocotb.test()
async def starving_entry_granted_with_higher_class_waiting(dut):
    """A starving class-2 entry with two waiters is granted once. Its wait starts again with that
    grant, so the next grant, one cycle later, goes to the class-12 waiter and not to its second
    waiter; the older class-2 entry of another requester goes before it after that."""
    thresh = 30
    env = IngressEnv(dut, starve_thresh=thresh)
    await env.start()
    env.occupy(range(N_TRK))
    env.send(Req(src=7, txn=1, qos=2))
    env.send(Req(src=7, txn=2, qos=2))
    await run_until(env, lambda: len(env.retry_log) == 2)
    await env.run(18)
    env.send(Req(src=9, txn=1, qos=2))
    env.send(Req(src=8, txn=1, qos=12))
    env.send(Req(src=8, txn=2, qos=12))
    await run_until(env, lambda: len(env.retry_log) == 5)
    starving_from = env.retry_log[0][0] + thresh + 2
    first = max(starving_from, env.cycle_no + 1)
    assert first - (env.retry_log[2][0] + 1) <= thresh, "the later waiters starve too"
    free_in_a_row(env, first, (40, 41, 42, 43, 44))
    await env.run(first + 12 - env.cycle_no)
    grants = check_grants(env, thresh)
    assert [(src, qos) for _, src, qos in grants] == [(7, 2), (8, 12), (8, 12), (9, 2), (7, 2)]
    assert [cycle for cycle, _, _ in grants] == list(range(first, first + 5))


@cocotb.test()
async def two_requesters_of_one_class_take_turns(dut):
    """Two class-5 requesters with three waiters each alternate over six grants on consecutive
    cycles."""
    env = IngressEnv(dut)
    await env.start()
    env.occupy(range(N_TRK))
    for txn in range(3):
        env.send(Req(src=10, txn=txn, qos=5))
    for txn in range(3):
        env.send(Req(src=11, txn=txn, qos=5))
    await run_until(env, lambda: len(env.retry_log) == 6)
    first = env.cycle_no + 1
    free_in_a_row(env, first, range(50, 56))
    await env.run(20)
    grants = check_grants(env)
    assert [src for _, src, _ in grants] == [10, 11, 10, 11, 10, 11]
    assert [cycle for cycle, _, _ in grants] == list(range(first, first + 6))


@cocotb.test()
async def full_table_next_requester_completes(dut):
    """With all 32 entries in use, a request of a new requester waits at the head without a
    RetryAck, takes the next freed tracker in the cycle it frees, and reaches the tracker port.
    Trackers freed after it are granted in the model's order."""
    env = IngressEnv(dut)
    await env.start()
    env.occupy(range(N_TRK))
    for src in range(32):
        env.send(Req(src=src, txn=1, qos=(src * 7) % 16))
    await run_until(env, lambda: len(env.retry_log) == 32)
    late = env.send(Req(src=90, txn=4, qos=15))
    await env.run(6)
    assert len(env.retry_acks()) == 32 and env.req_ready_trace[-1] == 0
    freed_at = env.cycle_no + 1
    env.free_at(freed_at, 9)
    await env.run(4)
    assert not env.grants()
    assert [(a[4], a[2]) for a in env.req_allocs()] == [(late, 9)]
    assert env.req_ready_trace[freed_at] == 1
    first = env.cycle_no + 1
    free_in_a_row(env, first, (10, 11, 12))
    await env.run(12)
    grants = check_grants(env)
    assert [qos for _, _, qos in grants] == [15, 15, 14]
    assert [cycle for cycle, _, _ in grants] == list(range(first, first + 3))
