#!/usr/bin/env python3
"""Runs the testbench's agents, links and scoreboard against a port-level stand-in built on the model.

The stand-in is a checking aid for the testbench itself and never replaces the design in a test.
"""

import collections
import os
import sys
from pathlib import Path

sys.path[:0] = [str(Path(__file__).parent), str(Path(__file__).parents[1] / "model")]

from hnf_env import HnfEnv  # noqa: E402
from hnf_flits import BE_ALL, DAT, DAT_OP, REQ, REQ_OP, RSP, RSP_OP, SNP, SNP_OP, beat_data, beat_poison, resp, unpack  # noqa: E402
from hnf_model import Config, HomeModel, Request, SnoopOutcome  # noqa: E402
from hnf_arrays import Geometry  # noqa: E402
from hnf_flits import P  # noqa: E402


class Value(int):
    is_resolvable = True


class Signal:
    def __init__(self, name):
        self.name = name
        self._value = 0

    @property
    def value(self):
        return Value(self._value)

    @value.setter
    def value(self, new):
        self._value = int(new)


class FakeDut:
    def __init__(self):
        self._signals = {}
        self._log = None

    def __getattr__(self, name):
        if name.startswith("_"):
            raise AttributeError(name)
        if name not in self._signals:
            self._signals[name] = Signal(name)
        return self._signals[name]


class StandIn:
    """Serves reads at the ports from its own model instance, one line at a time."""

    INBOUND = ("req", "rsp_in", "dat_in", "mem_rsp_in", "mem_dat_in")

    def __init__(self, dut, config, geometry, seed, retry_limit=60):
        self.dut = dut
        self.model = HomeModel(config, geometry, seed=seed)
        self.cycle = 0
        self.pending = {}
        self.credit_out = collections.Counter()
        self.mem_credit = [0] * 8
        self.queues = {name: collections.deque() for name in ("rsp_out", "snp_out", "dat_out", "mem_req", "mem_dat_out")}
        self.line_busy = {}
        self.waiting = collections.defaultdict(collections.deque)
        self.free_trk = list(range(60))
        self.busy = {}
        self.retry_limit = retry_limit
        self.credits_to_give = {name: P["REQ_RX_DEPTH"] for name in self.INBOUND}
        self.snoop_data = {}
        self.retried = collections.deque()
        self.held = 0
        self.fifo_grants = False

    def compute(self):
        dut = self.dut
        self.cycle += 1
        out = {}
        up = self.cycle > 10
        for name in self.INBOUND:
            out[f"{name}_lnkup_o"] = 1 if up else 0
            give = 0
            if up and self.credits_to_give[name] > 0:
                self.credits_to_give[name] -= 1
                give = 1
            out[f"{name}_lcrdv_o"] = give
        # Inbound flits driven during the ending cycle
        for name, channel in (("req", "REQ"), ("rsp_in", "RSP"), ("dat_in", "DAT"), ("mem_rsp_in", "RSP"),
                              ("mem_dat_in", "DAT")):
            if getattr(dut, f"{name}_flitv_i").value:
                flit = unpack(channel, getattr(dut, f"{name}_flit_i").value)
                self.credits_to_give[name] += 1
                getattr(self, f"_on_{name}")(flit)
        # Credits from the receivers
        for name in ("rsp_out", "snp_out", "dat_out"):
            if getattr(dut, f"{name}_lcrdv_i").value:
                self.credit_out[name] += 1
        bits = dut.mem_req_lcrdv_i.value
        for node in range(8):
            if (bits >> node) & 1:
                self.mem_credit[node] += 1
        # One flit a channel
        for name in ("rsp_out", "snp_out", "dat_out", "mem_req", "mem_dat_out"):
            queue = self.queues[name]
            valid = 0
            if queue:
                word = queue[0]
                if name == "mem_req":
                    node = REQ.unpack(word)["tgt_id"]
                    ok = self.mem_credit[node] > 0
                    if ok:
                        self.mem_credit[node] -= 1
                elif name == "mem_dat_out":
                    ok = True
                else:
                    ok = self.credit_out[name] > 0
                    if ok:
                        self.credit_out[name] -= 1
                if ok:
                    queue.popleft()
                    out[f"{name}_flit_o"] = word
                    valid = 1
            out[f"{name}_flitv_o"] = valid
            out[f"{name}_flitpend_o"] = 1
        self.pending = out

    def commit(self):
        for name, value in self.pending.items():
            getattr(self.dut, name).value = value

    # Requests
    def _on_req(self, flit):
        name = {v: k for k, v in REQ_OP.items()}[flit["opcode"]]
        if not self.free_trk or (flit["allow_retry"] and self.held):
            if not flit["allow_retry"]:
                raise AssertionError("a granted request found no tracker")
            self.queues["rsp_out"].append(RSP.pack(tgt_id=flit["src_id"], src_id=0x40, txn_id=flit["txn_id"],
                                                   opcode=RSP_OP["RetryAck"], pcrd_type=flit["pcrd_type"],
                                                   qos=flit["qos"]))
            self.retried.append(flit)
            return
        if not flit["allow_retry"]:
            self.held -= 1
        trk = self.free_trk.pop(0)
        request = Request(flit["src_id"], flit["txn_id"], name, flit["addr"], flit["qos"], flit["excl"],
                          flit["instr"], flit["part_id"], name)
        request.trk = trk
        request.flit = flit
        self.busy[trk] = request
        line = flit["addr"] >> 6
        if line in self.line_busy:
            self.waiting[line].append(request)
        else:
            self.line_busy[line] = request
            self._decide(request)

    def _decide(self, request):
        plan = self.model.decide_read(request)
        request.plan = plan
        if plan.back_inv:
            back_inv = plan.back_inv
            self.bi_count = getattr(self, "bi_count", 0) + 1
            for cluster in back_inv.targets():
                self.queues["snp_out"].append(SNP.pack(tgt_id=cluster, src_id=0x40, txn_id=60 + self.bi_count % 4,
                                                       opcode=SNP_OP["SnpCleanInvalid"], addr=back_inv.line, qos=15))
            self.bis = getattr(self, "bis", {})
            self.bis[60 + self.bi_count % 4] = back_inv
        if plan.snoop_targets:
            for cluster in plan.snoop_targets:
                self.queues["snp_out"].append(SNP.pack(
                    tgt_id=cluster, src_id=0x40, txn_id=request.trk, opcode=SNP_OP[plan.snoop_op],
                    addr=request.line, fwd_nid=request.src, fwd_txn_id=request.txn_id, qos=request.qos))
        else:
            self._serve(request, plan.source)

    def _serve(self, request, source):
        plan = request.plan
        if source in ("slc", "err", "snoop_lb", "mem_node_done"):
            for beat in range(2):
                self.queues["dat_out"].append(DAT.pack(
                    tgt_id=request.src, src_id=0x40, txn_id=request.txn_id, home_nid=0x40, qos=request.qos,
                    opcode=DAT_OP["CompData"], resp_err=plan.beat_err[beat], resp=resp(plan.grant), dbid=request.trk,
                    data_id=beat, be=BE_ALL, data=beat_data(plan.data or 0, beat),
                    poison=beat_poison(plan.poison, beat)))
        elif source in ("dmt", "mem_node"):
            direct = source == "dmt"
            self.queues["mem_req"].append(REQ.pack(
                tgt_id=self.model.cfg.mem_node(request.addr), src_id=0x40, txn_id=request.trk,
                return_nid=request.src if direct else 0x40,
                return_txn_id=request.txn_id if direct else request.trk,
                opcode=REQ_OP[{1: "ReadClean", 2: "ReadUnique"}[plan.grant] if direct else "ReadNoSnp"],
                addr=request.addr & ~0x3F, excl=request.excl if direct else 0, size=6,
                qos=request.qos, part_id=request.part_id))

    def _on_rsp_in(self, flit):
        name = {v: k for k, v in RSP_OP.items()}[flit["opcode"]]
        if name == "CompAck":
            request = self.busy.pop(flit["txn_id"])
            self.free_trk.append(request.trk)
            if self.retried:
                retried = self.retried.popleft() if self.fifo_grants else max(
                    self.retried, key=lambda f: (f["qos"], -self.retried.index(f)))
                if not self.fifo_grants:
                    self.retried.remove(retried)
                self.held += 1
                self.queues["rsp_out"].append(RSP.pack(tgt_id=retried["src_id"], src_id=0x40,
                                                       opcode=RSP_OP["PCrdGrant"], pcrd_type=retried["pcrd_type"],
                                                       qos=retried["qos"]))
            del self.line_busy[request.line]
            if self.waiting[request.line]:
                following = self.waiting[request.line].popleft()
                self.line_busy[request.line] = following
                self._decide(following)
        elif name in ("SnpResp", "SnpRespFwded"):
            self._snoop_outcome(flit, None)

    def _on_dat_in(self, flit):
        beats = self.snoop_data.setdefault((flit["src_id"], flit["txn_id"]), {})
        beats[flit["data_id"]] = flit
        if len(beats) == 2:
            del self.snoop_data[(flit["src_id"], flit["txn_id"])]
            self._snoop_outcome(flit, beat_data_join(beats))

    def _snoop_outcome(self, flit, data):
        state = flit["resp"] & 3
        pass_dirty = (flit["resp"] >> 2) & 1
        forwarded = flit.opname() in ("SnpRespFwded", "SnpRespDataFwded")
        outcome = SnoopOutcome(flit["src_id"], state, pass_dirty, data, 0, forwarded)
        if flit["txn_id"] >= 60:
            self.model.back_inv_response(self.bis[flit["txn_id"]], outcome)
            for line, data_, poison in self.model_writes():
                pass
            return
        request = self.busy[flit["txn_id"]]
        source = self.model.snoop_response(request.plan, outcome)
        if pass_dirty and data is not None:
            self.model.complete(request.plan)
        if source != "owner":
            self._serve(request, source)
        self._flush_writes()

    def model_writes(self):
        return []

    def _flush_writes(self):
        pass

    def _on_mem_rsp_in(self, flit):
        pass

    def _on_mem_dat_in(self, flit):
        request = self.busy[flit["txn_id"]]
        if flit["data_id"] == 1:
            self._serve(request, "mem_node_done")


def beat_data_join(beats):
    return sum(beats[b]["data"] << (256 * b) for b in beats)


class Runner:
    def __init__(self, seed=1, retry_limit=60, **config):
        self.dut = FakeDut()
        self.env = HnfEnv(self.dut, seed=seed)
        for name, value in config.items():
            setattr(self.env.config, name, value)
        self.env.config.regions = []
        self.env.in_reset = False
        for link in self.env.outbound:
            link.set_up(True)

    def attach(self):
        from hnf_model import Region
        self.env.config.regions = [Region(0, (1 << 48) - 4096, node_cnt_log2=3)]
        config = Config(node_id=0x40, dmt_en=self.env.config.dmt_en, dct_en=self.env.config.dct_en,
                        regions=self.env.config.regions)
        self.node = StandIn(self.dut, config, self.env.model.geo, self.env.seed)
        writes = []
        self.node.model.on_mem_write = lambda line, data, poison: writes.append((line, data, poison))
        self.node_writes = writes

    def run(self, cycles):
        for _ in range(cycles):
            self.node.compute()
            self.env.step()
            self.node.commit()
            while self.node_writes:
                line, data, poison = self.node_writes.pop(0)
                self.node.queues["mem_req"].append(REQ.pack(tgt_id=self.node.model.cfg.mem_node(line << 6),
                                                             src_id=0x40, txn_id=0x40, opcode=REQ_OP["WriteNoSnpFull"],
                                                             addr=line << 6, size=6))
                for beat in range(2):
                    self.node.queues["mem_dat_out"].append(DAT.pack(
                        tgt_id=0, src_id=0x40, txn_id=0x40, opcode=DAT_OP["NonCopyBackWrData"], data_id=beat,
                        be=BE_ALL, data=beat_data(data, beat)))


def scenario(name, body, **config):
    runner = Runner(**config)
    runner.attach()
    env = runner.env
    body(runner, env)
    env.scoreboard.final_check()
    print(f"PASS   {name} ({env.scoreboard.checked_responses} responses, {env.cycle} cycles)")


def directed(runner, env):
    c = env.requesters
    t1 = c[1].read("ReadShared", 0x1000)
    runner.run(200)
    assert t1.done.is_set() and c[1].state(0x40) == 2, "UC by direct transfer"
    c[1].store(0x40, 0x1234)
    t2 = c[2].read("ReadShared", 0x1000)
    runner.run(200)
    assert t2.done.is_set() and t2.data == 0x1234 and t2.data_origin == "cluster 1", "forwarded by the owner"
    t3 = c[3].read("ReadClean", 0x1000, excl=1)
    runner.run(200)
    assert t3.done.is_set() and t3.data == 0x1234 and t3.data_origin == "node", "SLC hit"


def random_reads(runner, env):
    rng = env.rng
    lines = [rng.getrandbits(30) << 6 for _ in range(24)]
    for _ in range(300):
        agent = env.requesters[rng.randrange(8)]
        line = rng.choice(lines)
        if rng.random() < 0.1:
            agent.drop_clean(line >> 6)
        elif rng.random() < 0.1:
            agent.store(line >> 6, rng.getrandbits(512))
        elif len(agent.outstanding) < 4 and agent.state(line >> 6) == 0:
            agent.read(rng.choice(["ReadShared", "ReadClean"]), line, qos=rng.randrange(16))
        runner.run(rng.randrange(1, 8))
    runner.run(3000)


def sf_pressure(runner, env):
    geo = env.model.geo
    rng = env.rng
    lines = []
    for sf_set in (0x123, 0x456):
        for tag in range(20):
            lines.append(geo.sf_line(sf_set, 0x1000 + tag) << 6)
    for _ in range(400):
        agent = env.requesters[rng.randrange(6)]
        line = rng.choice(lines)
        if rng.random() < 0.1:
            agent.store(line >> 6, rng.getrandbits(512))
        elif len(agent.outstanding) < 2 and agent.state(line >> 6) == 0:
            agent.read("ReadShared", line)
        runner.run(rng.randrange(1, 30))
    runner.run(3000)
    assert env.model.events["SF_BACK_INV"] > 10, env.model.events


def retries(runner, env):
    env.scoreboard.starve_thresh = 0xFFFF
    for node in env.memory:
        node.latency = (400, 400)
    txns = [env.requesters[i % 32].read("ReadShared", (0x100000 + i) << 6, qos=i % 16) for i in range(70)]
    runner.run(3000)
    assert all(t.done.is_set() for t in txns)
    assert env.scoreboard.retries >= 10, env.scoreboard.retries


def fifo_grants_caught():
    try:
        runner = Runner(dmt_en=True, dct_en=True)
        runner.attach()
        runner.node.fifo_grants = True
        retries(runner, runner.env)
    except AssertionError as error:
        print(f"PASS   fifo_grants_caught ({error})")
        return
    raise AssertionError("a first-in first-out credit grant went unnoticed")


if __name__ == "__main__":
    scenario("directed", directed, dmt_en=True, dct_en=True)
    scenario("random_reads", random_reads, dmt_en=True, dct_en=True)
    scenario("random_reads_no_dmt", random_reads, dmt_en=False, dct_en=False)
    scenario("retries", retries, dmt_en=True, dct_en=True)
    fifo_grants_caught()
    scenario("sf_pressure", sf_pressure, dmt_en=True, dct_en=True)
