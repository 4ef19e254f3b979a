"""Snoop engine: multicast sends, round robin, response collection, summaries, forwarding, errors."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer

from shn_pkg import load

PKG = load()
P = PKG.params
CMD = PKG.structs["shn_snp_cmd_t"]
DONE = PKG.structs["shn_snp_done_t"]
SNP = PKG.structs["shn_snp_flit_t"]
RSP = PKG.structs["shn_rsp_flit_t"]
DAT = PKG.structs["shn_dat_flit_t"]
RESP = PKG.structs["shn_resp_t"]

NODE_ID = 0x45
N_TRK = P["N_TRK"]
N_CLUSTER = P["N_CLUSTER"]
FWD_OPS = (P["SNP_SHARED_FWD"], P["SNP_UNIQUE_FWD"])
PLAIN_OPS = (P["SNP_SHARED"], P["SNP_CLEAN"], P["SNP_UNIQUE"], P["SNP_CLEAN_INVALID"],
             P["SNP_MAKE_INVALID"], P["SNP_CLEAN_SHARED"], P["SNP_ONCE"])
ST_I, ST_SC, ST_UC, ST_UD = 0, 1, 2, 3


def resp(state, pass_dirty=0):
    return RESP.pack(state=state, pass_dirty=pass_dirty)


class Reply:
    """How one snooped cluster answers."""

    def __init__(self, data=False, fwd=False, state=ST_I, pass_dirty=0, poison=(0, 0), err=0,
                 delay=1, swap_beats=False, beat_gap=0):
        self.data = data
        self.fwd = fwd
        self.state = state
        self.pass_dirty = pass_dirty
        self.poison = poison
        self.err = err
        self.delay = delay
        self.swap_beats = swap_beats
        self.beat_gap = beat_gap


class Snoop:
    def __init__(self, trk, op, replies, line=None, fwd_nid=0, fwd_txn_id=0, qos=0, lb=0):
        self.trk = trk
        self.op = op
        self.replies = replies
        self.line = random.getrandbits(P["LINE_W"]) if line is None else line
        self.fwd_nid = fwd_nid
        self.fwd_txn_id = fwd_txn_id
        self.qos = qos
        self.lb = lb
        self.sent = set()

    def word(self):
        targets = 0
        for cluster in self.replies:
            targets |= 1 << cluster
        return CMD.pack(trk=self.trk, line=self.line, op=self.op, targets=targets,
                        fwd_nid=self.fwd_nid, fwd_txn_id=self.fwd_txn_id, qos=self.qos, lb=self.lb)

    def expected_done(self):
        """The summary the tracker should get, worked out from the replies alone."""
        holding = 0
        for cluster, reply in self.replies.items():
            if reply.state != ST_I:
                holding |= 1 << cluster
        values = self.replies.values()
        return dict(
            trk=self.trk,
            data_rcvd=int(any(r.data for r in values)),
            data_dirty=int(any(r.pass_dirty for r in values)),
            data_poison=int(any(r.data and any(r.poison) for r in values)),
            fwded=int(any(r.fwd for r in values)),
            still_holding=holding,
            err=int(any(r.err in (2, 3) for r in values)),
            stash_accepted=int(self.op == P["SNP_STASH"] and any(r.state == ST_UD for r in values)),
        )


class Bench:
    def __init__(self, dut, ready_prob=1.0):
        self.dut = dut
        self.ready_prob = ready_prob
        self.cycle = 0
        self.cmd_queue = []
        self.active = {}
        self.rsp_queue = []
        self.dat_queue = []
        self.inject = []
        self.done = []
        self.flits = []
        self.accepts = {}
        self.proto_err = 0
        self.expected_err = 0
        self.evt_snp = 0
        self.evt_dct = 0
        self.errors = []
        self.running = True

    async def reset(self, start_clock=True):
        dut = self.dut
        dut.rst_ni.value = 0
        # Reset is low before the first clock edge, so no assertion sees the random start state
        if start_clock:
            await Timer(1, unit="ns")
            cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
        dut.node_id_i.value = NODE_ID
        dut.cmd_valid_i.value = 0
        dut.cmd_i.value = 0
        dut.snp_ready_i.value = 0
        dut.rsp_valid_i.value = 0
        dut.rsp_flit_i.value = 0
        dut.dat_valid_i.value = 0
        dut.dat_flit_i.value = 0
        await ClockCycles(dut.clk_i, 3)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        cocotb.start_soon(self.loop())

    def issue(self, snoop):
        self.cmd_queue.append(snoop)

    def schedule_reply(self, snoop, cluster):
        reply = snoop.replies[cluster]
        due = self.cycle + reply.delay
        if not reply.data:
            opcode = P["RSP_SNP_RESP_FWDED"] if reply.fwd else P["RSP_SNP_RESP"]
            word = RSP.pack(tgt_id=NODE_ID, src_id=cluster, txn_id=snoop.trk, opcode=opcode,
                            resp_err=reply.err, resp=resp(reply.state, reply.pass_dirty))
            self.rsp_queue.append((due, word))
            return
        opcode = P["DAT_SNP_RESP_DATA_FWDED"] if reply.fwd else P["DAT_SNP_RESP_DATA"]
        beats = [1, 0] if reply.swap_beats else [0, 1]
        for order, beat in enumerate(beats):
            word = DAT.pack(tgt_id=NODE_ID, src_id=cluster, txn_id=snoop.trk, home_nid=NODE_ID,
                            opcode=opcode, resp_err=reply.err, resp=resp(reply.state, reply.pass_dirty),
                            data_id=beat, be=(1 << 32) - 1, data=random.getrandbits(256),
                            poison=reply.poison[beat])
            self.dat_queue.append((due + order * (1 + reply.beat_gap), word))

    def check_flit(self, word):
        flit = SNP.unpack(word)
        snoop = self.active.get(flit["txn_id"])
        if snoop is None:
            self.errors.append(f"cycle {self.cycle}: SNP for tracker {flit['txn_id']} with no command")
            return
        cluster = flit["tgt_id"]
        want_fwd = snoop.op in FWD_OPS
        expect = dict(qos=snoop.qos, src_id=NODE_ID, opcode=snoop.op, addr=snoop.line, ret_to_src=0,
                      fwd_nid=snoop.fwd_nid if want_fwd else 0,
                      fwd_txn_id=snoop.fwd_txn_id if want_fwd else 0)
        for name, value in expect.items():
            if flit[name] != value:
                self.errors.append(f"cycle {self.cycle}: SNP to {cluster} for tracker {snoop.trk}: "
                                   f"{name} = {flit[name]:#x}, expected {value:#x}")
        if cluster not in snoop.replies:
            self.errors.append(f"cycle {self.cycle}: SNP to {cluster}, not a target of tracker {snoop.trk}")
            return
        if cluster in snoop.sent:
            self.errors.append(f"cycle {self.cycle}: second SNP to {cluster} for tracker {snoop.trk}")
            return
        snoop.sent.add(cluster)
        self.flits.append((self.cycle, snoop.trk, cluster))
        self.schedule_reply(snoop, cluster)

    def check_done(self, word):
        done = DONE.unpack(word)
        snoop = self.active.pop(done["trk"], None)
        if snoop is None:
            self.errors.append(f"cycle {self.cycle}: summary for tracker {done['trk']} with no command")
            return
        if snoop.sent != set(snoop.replies):
            self.errors.append(f"cycle {self.cycle}: tracker {snoop.trk} done before every target was snooped")
        expect = snoop.expected_done()
        if done != expect:
            self.errors.append(f"cycle {self.cycle}: tracker {snoop.trk} summary {done}, expected {expect}")
        self.done.append((self.cycle, done))

    def pop_due(self, queue):
        for index, (due, word) in enumerate(queue):
            if due <= self.cycle:
                return queue.pop(index)[1]
        return None

    async def loop(self):
        dut = self.dut
        holding = None
        # The first cycle is the one in which the reset ends
        first = True
        while True:
            if not first:
                await FallingEdge(dut.clk_i)
            first = False
            if not self.running:
                break
            self.cycle += 1

            # Commands, held until taken
            if holding is None and self.cmd_queue:
                candidate = self.cmd_queue[0]
                if candidate.trk not in self.active:
                    holding = self.cmd_queue.pop(0)
            dut.cmd_valid_i.value = int(holding is not None)
            dut.cmd_i.value = holding.word() if holding else 0
            dut.snp_ready_i.value = int(random.random() < self.ready_prob)

            # Responses: injected faults first, then the clusters' answers
            rsp_word = None
            dat_word = None
            if self.inject and self.inject[0][0] <= self.cycle:
                _, channel, word = self.inject.pop(0)
                if channel == "rsp":
                    rsp_word = word
                else:
                    dat_word = word
                self.expected_err += 1
            if rsp_word is None:
                rsp_word = self.pop_due(self.rsp_queue)
            if dat_word is None:
                dat_word = self.pop_due(self.dat_queue)
            dut.rsp_valid_i.value = int(rsp_word is not None)
            dut.rsp_flit_i.value = rsp_word or 0
            dut.dat_valid_i.value = int(dat_word is not None)
            dut.dat_flit_i.value = dat_word or 0

            await ReadOnly()
            if holding is not None and int(dut.cmd_ready_o.value):
                self.active[holding.trk] = holding
                self.accepts[holding.trk] = self.cycle
                holding = None
            if int(dut.snp_valid_o.value) and int(dut.snp_ready_i.value):
                self.check_flit(int(dut.snp_flit_o.value))
            if int(dut.done_valid_o.value):
                self.check_done(int(dut.done_o.value))
            self.proto_err += bin(int(dut.proto_err_o.value)).count("1")
            self.evt_snp += int(dut.evt_snp_o.value)
            self.evt_dct += int(dut.evt_dct_o.value)

    async def drain(self, limit=5000):
        for _ in range(limit):
            if not (self.cmd_queue or self.active or self.rsp_queue or self.dat_queue or self.inject):
                break
            await FallingEdge(self.dut.clk_i)
        await ClockCycles(self.dut.clk_i, 4)
        await ReadOnly()
        assert not self.active, f"trackers never reported: {sorted(self.active)}"
        assert int(self.dut.busy_o.value) == 0, "busy_o still high with nothing outstanding"

    def finish(self):
        self.running = False
        assert not self.errors, "\n".join(self.errors[:20])
        assert self.proto_err == self.expected_err, \
            f"proto_err_o pulsed {self.proto_err} times, expected {self.expected_err}"
        assert self.evt_snp == len(self.flits), f"evt_snp_o {self.evt_snp}, flits {len(self.flits)}"


@cocotb.test()
async def multicast_summary(dut):
    """SnpUnique to three sharers and SnpShared to a dirty owner; summaries and holders."""
    random.seed(1)
    bench = Bench(dut)
    await bench.reset()
    bench.issue(Snoop(3, P["SNP_UNIQUE"], {1: Reply(), 5: Reply(delay=4), 30: Reply(delay=2)}, qos=7))
    bench.issue(Snoop(40, P["SNP_SHARED"],
                      {12: Reply(data=True, state=ST_SC, pass_dirty=1, delay=3)}, qos=2))
    bench.issue(Snoop(63, P["SNP_CLEAN_SHARED"],
                      {0: Reply(state=ST_SC), 31: Reply(state=ST_UC, delay=6)}))
    await bench.drain()
    bench.finish()
    assert len(bench.done) == 3
    assert len(bench.flits) == 6


@cocotb.test()
async def data_beats_and_poison(dut):
    """Beats out of order, a gap between beats, poison on one beat, an error response."""
    random.seed(2)
    bench = Bench(dut)
    await bench.reset()
    bench.issue(Snoop(7, P["SNP_UNIQUE"], {
        2: Reply(data=True, state=ST_I, pass_dirty=1, poison=(0, 0b0100), swap_beats=True, delay=2),
        9: Reply(state=ST_I, err=2, delay=5),
    }))
    bench.issue(Snoop(8, P["SNP_CLEAN_INVALID"], {
        4: Reply(data=True, state=ST_I, beat_gap=6, delay=1),
    }))
    await bench.drain()
    bench.finish()
    assert len(bench.done) == 2


@cocotb.test()
async def empty_target_vector(dut):
    """A command with no targets reports at once with nothing received."""
    random.seed(3)
    bench = Bench(dut)
    await bench.reset()
    bench.issue(Snoop(11, P["SNP_UNIQUE"], {}))
    await bench.drain()
    bench.finish()
    assert len(bench.done) == 1 and len(bench.flits) == 0


@cocotb.test()
async def forwarding(dut):
    """SnpSharedFwd and SnpUniqueFwd carry the requester; forwarded answers with and without data."""
    random.seed(4)
    bench = Bench(dut)
    await bench.reset()
    bench.issue(Snoop(20, P["SNP_SHARED_FWD"], {6: Reply(fwd=True, state=ST_SC, delay=3)},
                      fwd_nid=40, fwd_txn_id=0x9A, qos=15))
    bench.issue(Snoop(21, P["SNP_SHARED_FWD"],
                      {17: Reply(data=True, fwd=True, state=ST_SC, pass_dirty=1, delay=2)},
                      fwd_nid=3, fwd_txn_id=0x11))
    bench.issue(Snoop(22, P["SNP_UNIQUE_FWD"], {25: Reply(fwd=True, state=ST_I)},
                      fwd_nid=33, fwd_txn_id=0xFE))
    # The owner had dropped the line: no forwarding
    bench.issue(Snoop(23, P["SNP_SHARED_FWD"], {8: Reply(state=ST_I)}, fwd_nid=5, fwd_txn_id=0x42))
    # A stash offer accepted (UD) and one declined (I); neither is a forwarding snoop
    bench.issue(Snoop(24, P["SNP_STASH"], {14: Reply(state=ST_UD)}))
    bench.issue(Snoop(25, P["SNP_STASH"], {15: Reply(state=ST_I)}))
    await bench.drain()
    bench.finish()
    assert bench.evt_dct == 4, f"evt_dct_o pulsed {bench.evt_dct} times, expected 4"
    fwded = {d["trk"]: d["fwded"] for _, d in bench.done}
    assert fwded == {20: 1, 21: 1, 22: 1, 23: 0, 24: 0, 25: 0}
    holding = {d["trk"]: d["still_holding"] for _, d in bench.done}
    assert holding[24] == 1 << 14 and holding[25] == 0
    accepted = {d["trk"]: d["stash_accepted"] for _, d in bench.done}
    assert accepted == {20: 0, 21: 0, 22: 0, 23: 0, 24: 1, 25: 0}


@cocotb.test()
async def stash_offers(dut):
    """SnpStash accepted and declined; any other answer to a stash offer is dropped as an error."""
    random.seed(9)
    bench = Bench(dut, ready_prob=0.8)
    await bench.reset()
    bench.issue(Snoop(40, P["SNP_STASH"], {9: Reply(state=ST_UD, delay=40)}, qos=5))
    bench.issue(Snoop(41, P["SNP_STASH"], {31: Reply(state=ST_I, delay=3)}))
    bench.issue(Snoop(42, P["SNP_STASH"], {0: Reply(state=ST_UD, delay=1)}))
    wrong_state = RSP.pack(tgt_id=NODE_ID, src_id=9, txn_id=40, opcode=P["RSP_SNP_RESP"],
                           resp=resp(ST_SC))
    unique_clean = RSP.pack(tgt_id=NODE_ID, src_id=9, txn_id=40, opcode=P["RSP_SNP_RESP"],
                            resp=resp(ST_UC))
    forwarded = RSP.pack(tgt_id=NODE_ID, src_id=9, txn_id=40, opcode=P["RSP_SNP_RESP_FWDED"],
                         resp=resp(ST_UD))
    with_data = DAT.pack(tgt_id=NODE_ID, src_id=9, txn_id=40, opcode=P["DAT_SNP_RESP_DATA"],
                         resp=resp(ST_UD), data_id=0, be=(1 << 32) - 1)
    bench.inject = [(12, "rsp", wrong_state), (14, "rsp", unique_clean), (16, "rsp", forwarded),
                    (18, "dat", with_data)]
    await bench.drain()
    bench.finish()
    summary = {d["trk"]: d for _, d in bench.done}
    assert sorted(summary) == [40, 41, 42]
    assert summary[40]["stash_accepted"] == 1 and summary[40]["still_holding"] == 1 << 9
    assert summary[41]["stash_accepted"] == 0 and summary[41]["still_holding"] == 0
    assert summary[42]["stash_accepted"] == 1
    assert all(d["data_rcvd"] == 0 for d in summary.values())


@cocotb.test()
async def round_robin(dut):
    """Three trackers with eight targets each share the channel one flit a cycle, in turn."""
    random.seed(5)
    bench = Bench(dut)
    await bench.reset()
    trackers = (10, 50, 33)
    for trk in trackers:
        clusters = random.sample(range(N_CLUSTER), 8)
        bench.issue(Snoop(trk, P["SNP_UNIQUE"], {c: Reply(delay=30) for c in clusters}))
    await bench.drain()
    bench.finish()
    cycles = [cycle for cycle, _, _ in bench.flits]
    assert cycles == list(range(cycles[0], cycles[0] + 24)), f"not one flit a cycle: {cycles}"
    # Once all three are in, every three consecutive flits come from three trackers
    start = max(bench.accepts.values())
    order = [trk for cycle, trk, _ in bench.flits if cycle > start]
    remaining = {trk: 8 - sum(1 for c, t, _ in bench.flits if t == trk and c <= start) for trk in trackers}
    rounds = min(remaining.values())
    for index in range(0, 3 * rounds - 2):
        window = order[index:index + 3]
        assert len(set(window)) == 3, f"flit order {order} is not round robin at {index}"


@cocotb.test()
async def protocol_errors(dut):
    """Answers for an idle tracker, from a node that was not a target, twice, or early are dropped."""
    random.seed(6)
    bench = Bench(dut)
    await bench.reset()
    snoop = Snoop(30, P["SNP_UNIQUE"], {4: Reply(delay=40), 5: Reply(delay=45)})
    bench.issue(snoop)
    idle_rsp = RSP.pack(tgt_id=NODE_ID, src_id=4, txn_id=31, opcode=P["RSP_SNP_RESP"], resp=resp(ST_I))
    stranger = RSP.pack(tgt_id=NODE_ID, src_id=6, txn_id=30, opcode=P["RSP_SNP_RESP"], resp=resp(ST_SC))
    out_of_range = RSP.pack(tgt_id=NODE_ID, src_id=4, txn_id=0x45, opcode=P["RSP_SNP_RESP"])
    io_node = DAT.pack(tgt_id=NODE_ID, src_id=40, txn_id=30, opcode=P["DAT_SNP_RESP_DATA"], data_id=0)
    wrong_dat = DAT.pack(tgt_id=NODE_ID, src_id=4, txn_id=30, opcode=P["DAT_COPY_BACK_WR"], data_id=0)
    bench.inject = [(10, "rsp", idle_rsp), (12, "rsp", stranger), (14, "rsp", out_of_range),
                    (16, "dat", io_node), (18, "dat", wrong_dat)]
    await bench.drain()
    # A second answer from the same cluster after the first was taken
    late = RSP.pack(tgt_id=NODE_ID, src_id=4, txn_id=30, opcode=P["RSP_SNP_RESP"])
    bench.inject = [(bench.cycle + 2, "rsp", late)]
    await bench.drain()
    bench.finish()
    assert len(bench.done) == 1
    assert bench.done[0][1]["still_holding"] == 0


@cocotb.test()
async def random_traffic(dut):
    """Many trackers at once, random targets, answers, delays and SNP backpressure."""
    random.seed(7)
    bench = Bench(dut, ready_prob=0.6)
    await bench.reset()
    for _ in range(400):
        trk = random.randrange(N_TRK)
        if random.random() < 0.25:
            op = random.choice(FWD_OPS)
            cluster = random.randrange(N_CLUSTER)
            forwarded = random.random() < 0.7
            replies = {cluster: Reply(data=random.random() < 0.4, fwd=forwarded,
                                      state=random.choice((ST_I, ST_SC)) if forwarded else ST_I,
                                      pass_dirty=random.randrange(2), delay=random.randrange(1, 20),
                                      swap_beats=random.random() < 0.5, beat_gap=random.randrange(3))}
            snoop = Snoop(trk, op, replies, fwd_nid=random.randrange(64), fwd_txn_id=random.randrange(256),
                          qos=random.randrange(16))
        else:
            clusters = random.sample(range(N_CLUSTER), random.randrange(0, 7))
            replies = {}
            for cluster in clusters:
                replies[cluster] = Reply(data=random.random() < 0.3, state=random.choice((ST_I, ST_I, ST_SC)),
                                         pass_dirty=int(random.random() < 0.2),
                                         poison=(random.randrange(16) if random.random() < 0.1 else 0, 0),
                                         err=random.choice((0, 0, 0, 0, 2)), delay=random.randrange(1, 25),
                                         swap_beats=random.random() < 0.5, beat_gap=random.randrange(3))
            snoop = Snoop(trk, random.choice(PLAIN_OPS), replies, qos=random.randrange(16),
                          lb=random.randrange(32))
        bench.issue(snoop)
    await bench.drain(limit=40000)
    bench.finish()
    assert len(bench.done) == 400


@cocotb.test()
async def reset_in_traffic(dut):
    """A reset in mid-traffic clears every output, and a command in the first cycle after it is taken."""
    random.seed(8)
    bench = Bench(dut, ready_prob=0.7)
    await bench.reset()
    for _ in range(60):
        clusters = random.sample(range(N_CLUSTER), random.randrange(1, 6))
        bench.issue(Snoop(random.randrange(N_TRK), random.choice(PLAIN_OPS),
                          {c: Reply(data=random.random() < 0.3, delay=random.randrange(5, 40)) for c in clusters}))
    await ClockCycles(dut.clk_i, 40)
    assert bench.active and bench.flits, "nothing in flight when the reset came"
    bench.running = False
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    await ReadOnly()
    for name in ("snp_valid_o", "done_valid_o", "busy_o", "evt_snp_o", "evt_dct_o"):
        assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
    await RisingEdge(dut.clk_i)

    bench = Bench(dut)
    bench.issue(Snoop(5, P["SNP_SHARED"], {3: Reply(data=True, state=ST_SC, pass_dirty=1)}))
    bench.issue(Snoop(6, P["SNP_UNIQUE"], {3: Reply(), 4: Reply(delay=3)}))
    await bench.reset(start_clock=False)
    await bench.drain()
    bench.finish()
    assert bench.accepts[5] == 1, f"command of the first cycle after reset taken in cycle {bench.accepts[5]}"
    assert len(bench.done) == 2


async def count_together(dut, counts):
    """Cycles in which a SnpResp and a second data beat for the same tracker arrive together."""
    while True:
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        if int(dut.rsp_valid_i.value) and int(dut.dat_valid_i.value):
            rsp = RSP.unpack(int(dut.rsp_flit_i.value))
            dat = DAT.unpack(int(dut.dat_flit_i.value))
            if rsp["txn_id"] == dat["txn_id"] and dat["data_id"] == 1:
                counts[0] += 1


@cocotb.test()
async def last_two_targets_close_together(dut):
    """A SnpResp and the last data beat from the other target of the same tracker arrive in
    the same cycle. The SnpResp's delay is swept so that some runs coincide."""
    random.seed(10)
    counts = [0]
    first = True
    for delay in (1, 4):
        for extra in range(6):
            if not first:
                await RisingEdge(dut.clk_i)
            bench = Bench(dut)
            await bench.reset(start_clock=first)
            if first:
                cocotb.start_soon(count_together(dut, counts))
            first = False
            trk = 9 * extra + delay
            bench.issue(Snoop(trk, P["SNP_UNIQUE"], {
                3: Reply(delay=delay + extra),
                20: Reply(data=True, state=ST_I, pass_dirty=1, delay=delay),
            }))
            await bench.drain()
            bench.finish()
            assert len(bench.done) == 1, f"{len(bench.done)} summaries for one tracker"
    assert counts[0] >= 2, f"the two answers came together in {counts[0]} runs"


async def count_crossed(dut, counts, rsp_trk, dat_trk):
    """Cycles in which a SnpResp for one tracker meets the last data beat for another."""
    while True:
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        if int(dut.rsp_valid_i.value) and int(dut.dat_valid_i.value):
            rsp = RSP.unpack(int(dut.rsp_flit_i.value))
            dat = DAT.unpack(int(dut.dat_flit_i.value))
            if rsp["txn_id"] == rsp_trk and dat["txn_id"] == dat_trk and dat["data_id"] == 1:
                counts[0] += 1


@cocotb.test()
async def answers_for_two_trackers_together(dut):
    """Tracker 12 waits on clusters 3 and 20, and tracker 30 on clusters 3 and 11. The SnpResp
    from cluster 3 to tracker 30 meets the last data beat from cluster 20 to tracker 12, which
    must stay open because its own answer from cluster 3 is still to come."""
    random.seed(12)
    counts = [0]
    first = True
    for delay in range(2, 10):
        if not first:
            await RisingEdge(dut.clk_i)
        bench = Bench(dut)
        await bench.reset(start_clock=first)
        if first:
            cocotb.start_soon(count_crossed(dut, counts, 30, 12))
        first = False
        bench.issue(Snoop(12, P["SNP_UNIQUE"], {
            3: Reply(delay=30),
            20: Reply(data=True, state=ST_I, delay=4),
        }))
        bench.issue(Snoop(30, P["SNP_SHARED"], {
            3: Reply(delay=delay),
            11: Reply(delay=30),
        }))
        await bench.drain()
        bench.finish()
        assert len(bench.done) == 2, f"{len(bench.done)} summaries for two trackers"
    assert counts[0] >= 1, f"the two answers came together in {counts[0]} runs"
