"""POC queue testbench: the tag pipeline, the units and the requesters as Python stand-ins."""

import random
from collections import deque

from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, Timer

from shn_pkg import load

PKG = load()
P = PKG.params
S = PKG.structs
N_TRK = P["N_TRK"]
N_LB = P["N_LB"]
PIPE_DEPTH = 3
COPY_BACK_OPS = (P["REQ_WRITE_BACK_FULL"], P["REQ_WRITE_BACK_PTL"], P["REQ_WRITE_CLEAN_FULL"],
                 P["REQ_WRITE_EVICT_FULL"])
ATOMIC_OPS = (P["REQ_ATOMIC_STORE"], P["REQ_ATOMIC_LOAD"], P["REQ_ATOMIC_SWAP"],
              P["REQ_ATOMIC_COMPARE"])

ALLOC = S["shn_trk_alloc_t"]
REQ = S["shn_req_flit_t"]
PASS = S["shn_pass_req_t"]
RES = S["shn_pass_res_t"]
LOCK = S["shn_trk_lock_t"]
SNP_CMD = S["shn_snp_cmd_t"]
SNP_DONE = S["shn_snp_done_t"]
MEM_CMD = S["shn_mem_cmd_t"]
MEM_DONE = S["shn_mem_done_t"]
DA_CMD = S["shn_da_cmd_t"]
DA_DONE = S["shn_da_done_t"]
RSP_CMD = S["shn_rsp_cmd_t"]
EV = S["shn_trk_ev_t"]
RESP = S["shn_resp_t"]


def field(vector, index, width):
    return (int(vector) >> (index * width)) & ((1 << width) - 1)


def resp(state, pass_dirty=0):
    return RESP.pack(state=state, pass_dirty=pass_dirty)


class Request:
    """One request as the requester and the checks see it."""

    def __init__(self, trk, line, opcode=None, src_id=3, txn_id=0x21, qos=5, excl=0, instr=0,
                 kind=None, presence=0, part_id=0, size=0):
        self.trk = trk
        self.line = line
        self.opcode = P["REQ_READ_SHARED"] if opcode is None else opcode
        self.src_id = src_id
        self.txn_id = txn_id
        self.qos = qos
        self.excl = excl
        self.instr = instr
        self.kind = P["TRK_REQ"] if kind is None else kind
        self.presence = presence
        self.part_id = part_id
        self.size = size
        self.passes = []
        self.data_sent = []
        self.seen_busy = False
        # State the cluster reports with its copy-back data
        self.wdata_resp = resp(3)
        self.at = 0
        self.alloc_at = None
        self.retired_at = None

    def alloc_word(self):
        req = REQ.pack(qos=self.qos, src_id=self.src_id, txn_id=self.txn_id, opcode=self.opcode,
                       addr=self.line << P["LINE_OFS_W"], allow_retry=1, excl=self.excl,
                       instr=self.instr, part_id=self.part_id, exp_comp_ack=1, size=self.size)
        if self.kind == P["TRK_BACK_INV"]:
            cls = P["CLS_BACK_INV"]
        elif self.kind == P["TRK_FLUSH"]:
            cls = P["CLS_FLUSH"]
        elif self.opcode in (P["REQ_CLEAN_UNIQUE"], P["REQ_MAKE_UNIQUE"]):
            cls = P["CLS_DATALESS"]
        elif self.opcode == P["REQ_EVICT"]:
            cls = P["CLS_EVICT"]
        elif self.opcode in COPY_BACK_OPS:
            cls = P["CLS_COPY_BACK"]
        elif self.opcode in (P["REQ_WRITE_UNIQUE_FULL"], P["REQ_WRITE_UNIQUE_PTL"]):
            cls = P["CLS_WRITE_UNIQUE"]
        elif self.opcode in (P["REQ_CLEAN_SHARED"], P["REQ_CLEAN_INVALID"], P["REQ_MAKE_INVALID"]):
            cls = P["CLS_CMO"]
        elif self.opcode in ATOMIC_OPS:
            cls = P["CLS_ATOMIC"]
        else:
            cls = P["CLS_READ"]
        return ALLOC.pack(kind=self.kind, cls=cls, req=req, bi_presence=self.presence)


def da_queue(op):
    """The data-array queue that takes a command of this operation."""
    if op == P["DA_READ_OUT"]:
        return "out"
    if op == P["DA_WRITE_LB"]:
        return "write"
    return "read"


class PocEnv:
    """Cycle-stepped stand-ins around the DUT. Each cycle the inputs are driven after the
    falling edge, and the settled outputs are sampled before the next rising edge."""

    def __init__(self, dut, plan, snoop_reply=None, mem_err=None, ready=1.0, seed=1, write_err=None):
        self.dut = dut
        self.plan = plan
        self.snoop_reply = snoop_reply or (lambda req, cmd: {})
        self.mem_err = mem_err or (lambda req, cmd: P["ERR_OK"])
        # Memory's answer to a write that waits for it; other writes are done when queued
        self.write_err = write_err or (lambda req, cmd: P["ERR_OK"])
        self.ready = ready
        self.rng = random.Random(seed)
        # Under backpressure the data array's three queues are also held apart, from a stream of
        # their own, so the main stream of a seed draws as it did when the array had one ready
        self.da_rng = random.Random(seed + 1)
        self.cycle_no = 0
        self.requests = {}
        self.alloc_queue = deque()
        self.pipe = deque()
        self.results = deque()
        self.snp_done = deque()
        self.mem_done = deque()
        self.da_done = deque()
        self.events = [deque(), deque(), deque()]
        self.lb_pool = list(range(N_LB))
        self.lb_owner = {}
        self.wbq_lbs = deque()
        self.wbq_release = 0
        self.log = []
        self.proto_errs = 0
        self.errors = []
        self.locks_seen = {}
        self.all_requests = []
        # Per port: a function of the cycle that may force ready low
        self.gate = {}
        self.vcam = (0, 0, 0)
        # Port 0 searches for the pass of this tracker, when one is named, and the pipeline names
        # that tracker one cycle ahead
        self.vcam_pass_trk = None
        self.vcam_next_trk = 0
        # Chance that a request with no tracker named is allocated in a cycle with one free
        self.alloc_rate = 0.7
        self.vcam_hits = []
        # A function of the request at the head of the allocation queue that may hold it back
        self.alloc_check = None
        # Whether the tracker named by vcam_next_trk in the cycle before waits behind another
        self.demoted_seen = []

    async def start(self):
        dut = self.dut
        Clock(dut.clk_i, 10, unit="ns").start()
        dut.rst_ni.value = 0
        for name in ("alloc_valid_i", "alloc_trk_i", "alloc_i", "pass_ready_i", "res_valid_i",
                     "res_i", "vcam_valid_i", "vcam_line_i", "vcam_pass_i", "vcam_next_trk_i",
                     "snp_cmd_ready_i",
                     "snp_done_valid_i", "snp_done_i", "mem_cmd_ready_i", "mem_done_valid_i",
                     "mem_done_i", "da_out_ready_i", "da_read_ready_i", "da_write_ready_i",
                     "da_done_valid_i", "da_done_i",
                     "rsp_cmd_ready_i", "ev_valid_i", "ev_i", "atom_cmd_ready_i",
                     "atom_done_valid_i", "atom_done_trk_i", "lb_alloc_ready_i", "lb_alloc_idx_i",
                     "lb_alloc_pair_ready_i", "lb_alloc_pair_idx_i",
                     "wbq_release_i", "turn_wake_valid_i", "turn_wake_trk_i", "cfg_i",
                     "node_id_i"):
            getattr(dut, name).value = 0
        await ClockCycles(dut.clk_i, 3)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1

    def add(self, request):
        self.alloc_queue.append(request)
        return request

    def inject(self, cycle, port, word):
        """A completion at a chosen cycle, kept in time order with the stand-ins' own."""
        queue = {"snp": self.snp_done, "mem": self.mem_done, "da": self.da_done,
                 "ev0": self.events[0], "ev1": self.events[1], "ev2": self.events[2]}[port]
        items = sorted(list(queue) + [(cycle, word)], key=lambda item: item[0])
        queue.clear()
        queue.extend(items)

    def note(self, what, **info):
        self.log.append((self.cycle_no, what, info))

    def events_of(self, what, trk=None):
        return [(c, i) for c, w, i in self.log if w == what and (trk is None or i.get("trk") == trk)]

    def _ready(self):
        return int(self.rng.random() < self.ready)

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        now = self.cycle_no

        # Allocation: the next request if its tracker is free
        alloc = None
        if self.alloc_queue:
            free = int(dut.trk_free_o.value)
            head = self.alloc_queue[0]
            if head.at > now:
                head = None
            elif head.trk is None:
                choices = [t for t in range(N_TRK) if (free >> t) & 1]
                if choices and self.rng.random() < self.alloc_rate:
                    head.trk = self.rng.choice(choices)
            if head is not None and head.trk is not None and (free >> head.trk) & 1 and (
                    self.alloc_check is None or self.alloc_check(head)):
                alloc = self.alloc_queue.popleft()
        dut.alloc_valid_i.value = int(alloc is not None)
        dut.alloc_trk_i.value = alloc.trk if alloc else 0
        dut.alloc_i.value = alloc.alloc_word() if alloc else 0

        # Pipeline result, in order, PIPE_DEPTH cycles after acceptance
        result = None
        if self.pipe and self.pipe[0][0] <= now:
            _, trk, kind, fields = self.pipe.popleft()
            result = RES.pack(dict(fields, trk=trk, kind=kind))
        dut.res_valid_i.value = int(result is not None)
        dut.res_i.value = result or 0

        def pop_due(queue):
            if queue and queue[0][0] <= now:
                return queue.popleft()[1]
            return None

        snp = pop_due(self.snp_done)
        dut.snp_done_valid_i.value = int(snp is not None)
        dut.snp_done_i.value = snp or 0
        mem = pop_due(self.mem_done)
        dut.mem_done_valid_i.value = int(mem is not None)
        dut.mem_done_i.value = mem or 0
        da = pop_due(self.da_done)
        dut.da_done_valid_i.value = int(da is not None)
        dut.da_done_i.value = da or 0
        ev_valid = 0
        ev_word = 0
        for port in range(3):
            word = pop_due(self.events[port])
            if word is not None:
                ev_valid |= 1 << port
                ev_word |= word << (port * EV.width)
        dut.ev_valid_i.value = ev_valid
        dut.ev_i.value = ev_word
        dut.wbq_release_i.value = self.wbq_release
        release = self.wbq_release
        self.wbq_release = 0

        ready = {name: self._ready() for name in ("pass", "snp", "mem", "da", "rsp")}
        for name, gate in self.gate.items():
            if not gate(now):
                ready[name] = 0
        dut.vcam_valid_i.value = self.vcam[0]
        dut.vcam_line_i.value = self.vcam[1] | (self.vcam[2] << P["LINE_W"])
        dut.vcam_pass_i.value = int(self.vcam_pass_trk is not None)
        dut.vcam_next_trk_i.value = self.vcam_next_trk
        dut.pass_ready_i.value = ready["pass"]
        dut.snp_cmd_ready_i.value = ready["snp"]
        dut.mem_cmd_ready_i.value = ready["mem"]
        da_ready = {queue: int(ready["da"] and (self.ready >= 1.0 or self.da_rng.random() >= 0.2))
                    for queue in ("out", "read", "write")}
        for queue, value in da_ready.items():
            getattr(dut, f"da_{queue}_ready_i").value = value
        ready["da_queues"] = da_ready
        dut.rsp_cmd_ready_i.value = ready["rsp"]

        # Line buffers: granted in the cycle asked, when one is free, or two for a pair
        lb_gnt = 0
        lb_idx = self.lb_pool[0] if self.lb_pool else 0
        pair_idx = self.lb_pool[-1] if self.lb_pool else 0
        await ReadOnly()
        lb_req = int(dut.lb_alloc_req_o.value)
        lb_pair = int(dut.lb_alloc_pair_o.value)
        if lb_req and len(self.lb_pool) >= (2 if lb_pair else 1):
            lb_gnt = 2 if lb_pair else 1
        # The grant is an input of this same cycle, so it is driven once the request is seen
        await self._drive_late(int(bool(self.lb_pool)), lb_idx, int(len(self.lb_pool) >= 2),
                               pair_idx)

        self._sample(now, alloc, result, snp, mem, da, ev_valid, ev_word, ready,
                     [lb_idx, pair_idx][:lb_gnt], release)
        self.cycle_no += 1

    async def _drive_late(self, ready, idx, pair_ready, pair_idx):
        # Inputs cannot be written in the read-only phase, so step to a later time of the
        # same cycle. The request comes from flops, so it does not change with the ready.
        await Timer(1, unit="ns")
        self.dut.lb_alloc_ready_i.value = ready
        self.dut.lb_alloc_idx_i.value = idx
        self.dut.lb_alloc_pair_ready_i.value = pair_ready
        self.dut.lb_alloc_pair_idx_i.value = pair_idx
        await ReadOnly()

    def _sample(self, now, alloc, result, snp, mem, da, ev_valid, ev_word, ready, lb_taken,
                release):
        dut = self.dut
        if alloc:
            # A tracker is given out again in the first cycle it shows free
            previous = self.requests.get(alloc.trk)
            if previous is not None and previous.retired_at is None:
                previous.retired_at = now
                self.note("retire", trk=alloc.trk)
            self.requests[alloc.trk] = alloc
            self.all_requests.append(alloc)
            alloc.alloc_at = now
            self.note("alloc", trk=alloc.trk, request=alloc)
        self.vcam_hits.append(int(dut.vcam_hit_o.value))
        self.demoted_seen.append(int(dut.pass_demoted_o.value))
        if int(dut.proto_err_o.value):
            self.proto_errs += 1

        for idx in lb_taken:
            self.lb_pool.remove(idx)
            self.lb_owner[idx] = "pending"
            self.note("lb_alloc", lb=idx)
        if int(dut.lb_free_valid_o.value):
            idx = int(dut.lb_free_idx_o.value)
            owner = self.lb_owner.pop(idx, None)
            if owner is None or owner == "wbq":
                self.errors.append(f"cycle {now}: line buffer {idx} freed but owned by {owner}")
            else:
                self.lb_pool.append(idx)
                self.note("lb_free", lb=idx, trk=owner)

        if int(dut.pass_valid_o.value) and ready["pass"]:
            word = PASS.unpack(dut.pass_o.value)
            trk = word["trk"]
            request = self.requests[trk]
            request.passes.append((now, word["kind"]))
            self.note("pass", trk=trk, kind=word["kind"], word=word)
            fields = self.plan(request, word)
            self.pipe.append((now + PIPE_DEPTH, trk, word["kind"], fields))

        if int(dut.snp_cmd_valid_o.value) and ready["snp"]:
            cmd = SNP_CMD.unpack(dut.snp_cmd_o.value)
            self._own_lb(cmd["trk"], cmd["lb"], now, "snoop")
            self.note("snp", trk=cmd["trk"], cmd=cmd)
            reply = dict(self.snoop_reply(self.requests[cmd["trk"]], cmd))
            delay = reply.pop("delay", 4 + self.rng.randrange(3))
            done = dict(reply, trk=cmd["trk"])
            self.snp_done.append((now + delay, SNP_DONE.pack(done)))
            if done.get("fwded"):
                self.requests[cmd["trk"]].data_sent.append((now, "dct"))
                self.events[0].append((now + delay + 2, EV.pack(trk=cmd["trk"], ev=P["EV_COMP_ACK"])))

        if int(dut.mem_cmd_valid_o.value) and ready["mem"]:
            cmd = MEM_CMD.unpack(dut.mem_cmd_o.value)
            trk = cmd["trk"]
            self.note("mem", trk=trk, cmd=cmd)
            if cmd["kind"] != P["MEM_READ_DMT"]:
                self._own_lb(trk, cmd["lb"], now, "memory")
            err = P["ERR_OK"]
            write = cmd["kind"] in (P["MEM_WRITE"], P["MEM_WRITE_PTL"])
            if not write:
                err = self.mem_err(self.requests[trk], cmd)
            elif cmd["wait_comp"]:
                err = self.write_err(self.requests[trk], cmd)
            delay = 1 if write else {P["MEM_READ_DMT"]: 1, P["MEM_READ_NODE"]: 6}[cmd["kind"]]
            # A write that waits for memory is done one cycle after its entry retires
            if write and cmd["wait_comp"]:
                delay = 11
            self.mem_done.append((now + delay, MEM_DONE.pack(trk=trk, kind=cmd["kind"], err=err)))
            if cmd["kind"] == P["MEM_READ_DMT"] and err == P["ERR_OK"]:
                self._deliver_later(trk, now + delay, "dmt")
            if write:
                self.lb_owner[cmd["lb"]] = "wbq"
                self.wbq_lbs.append((now + 10, cmd["lb"]))

        da_cmd = DA_CMD.unpack(dut.da_cmd_o.value) if int(dut.da_cmd_valid_o.value) else None
        if da_cmd is not None and ready["da_queues"][da_queue(da_cmd["op"])]:
            cmd = da_cmd
            trk = cmd["trk"]
            self.note("da", trk=trk, cmd=cmd)
            if cmd["op"] != P["DA_READ_OUT"]:
                self._own_lb(trk, cmd["lb"], now, "data array")
            self.da_done.append((now + 2, DA_DONE.pack(trk=trk, op=cmd["op"])))
            if cmd["op"] == P["DA_READ_OUT"]:
                self._deliver_later(trk, now + 2, "slc")

        if int(dut.rsp_cmd_valid_o.value) and ready["rsp"]:
            cmd = RSP_CMD.unpack(dut.rsp_cmd_o.value)
            trk = cmd["trk"]
            self.note("rsp", trk=trk, cmd=cmd)
            if cmd["kind"] == P["RC_COMP_DATA_LB"]:
                self._own_lb(trk, cmd["lb"], now, "response")
            self.events[2].append((now + 2, EV.pack(trk=trk, ev=P["EV_RSP_SENT"])))
            if cmd["kind"] in (P["RC_COMP_DBID"], P["RC_DBID"]):
                self._own_lb(trk, cmd["lb"], now, "response")
                self.events[1].append((now + 5, EV.pack(trk=trk, ev=P["EV_WDATA"],
                                                        resp=self.requests[trk].wdata_resp)))
            if cmd["kind"] == P["RC_COMP"]:
                self.requests[trk].data_sent.append((now + 2, "comp"))
            if cmd["kind"] in (P["RC_COMP_DATA_LB"], P["RC_COMP_DATA_ERR"]):
                self._deliver_later(trk, now + 2, "lb" if cmd["kind"] == P["RC_COMP_DATA_LB"] else "err")

        # The write-back queue gives its line buffers back after the memory's Comp, one a cycle
        if self.wbq_lbs and self.wbq_lbs[0][0] <= now:
            _, idx = self.wbq_lbs.popleft()
            self.lb_owner.pop(idx, None)
            self.lb_pool.append(idx)
            self.wbq_release = 1
            self.note("wbq_release", lb=idx)

        # Locks and retirement
        free = int(dut.trk_free_o.value)
        locks = int(dut.trk_lock_o.value)
        for trk, request in self.requests.items():
            lock = LOCK.unpack(field(locks, trk, LOCK.width))
            if not (free >> trk) & 1:
                request.seen_busy = True
            if (free >> trk) & 1:
                if request.seen_busy and request.retired_at is None:
                    request.retired_at = now
                    self.note("retire", trk=trk)
                if lock["slc_valid"] or lock["sf_valid"]:
                    self.errors.append(f"cycle {now}: free tracker {trk} holds a lock")
            elif lock["slc_valid"] or lock["sf_valid"]:
                self.locks_seen[trk] = lock

    def _deliver_later(self, trk, when, how):
        request = self.requests[trk]
        request.data_sent.append((when, how))
        self.events[0].append((when + 3, EV.pack(trk=trk, ev=P["EV_COMP_ACK"])))

    def _own_lb(self, trk, idx, now, user):
        owner = self.lb_owner.get(idx)
        if owner == "pending":
            self.lb_owner[idx] = trk
            owner = trk
        if owner != trk:
            self.errors.append(f"cycle {now}: {user} command of tracker {trk} names line buffer "
                               f"{idx}, owned by {owner}")

    async def run_until_idle(self, limit=2000):
        for _ in range(limit):
            await self.step()
            idle = (not self.alloc_queue and not self.pipe and not self.snp_done
                    and not self.mem_done and not self.da_done and not any(self.events)
                    and all(r.retired_at is not None for r in self.requests.values()))
            if idle and int(self.dut.trk_free_o.value) == (1 << N_TRK) - 1:
                for _ in range(12):
                    await self.step()
                return
        raise AssertionError(f"not idle after {limit} cycles; busy trackers "
                             f"{~int(self.dut.trk_free_o.value) & ((1 << N_TRK) - 1):#x}")

    def check_clean(self):
        assert not self.errors, "\n".join(self.errors)
        assert self.proto_errs == 0, f"{self.proto_errs} protocol error pulses"
        assert not self.lb_owner, f"line buffers not returned: {sorted(self.lb_owner)}"


class LineOrder:
    """Same-line order as the specification gives it, kept beside a PocEnv: requests in arrival
    order, and a back-invalidation in front of the trackers of its line when the head of the line
    has not had its deciding pass (the victim search lets it through only then), else behind them.
    It stands in for the pipeline's replay of a pass whose tracker is not the head of its line."""

    def __init__(self, env, plan):
        self.env = env
        self.plan = plan
        self.live = {}
        self.order = {}
        self.decided_at = {}
        self.demoted = []
        self.deciding = set()
        self.seen = 0
        env.plan = self.decide
        env.alloc_check = self.may_allocate

    def sync(self):
        log = self.env.log
        fresh = log[self.seen:]
        self.seen = len(log)
        # A retirement shows in the cycle the tracker is free, ahead of that cycle's allocation
        fresh.sort(key=lambda entry: (entry[0], entry[1] != "retire"))
        for cycle, what, info in fresh:
            if what == "retire":
                for chain in self.live.values():
                    for request in chain:
                        if request.trk == info["trk"] and request.retired_at is not None:
                            chain.remove(request)
                            break
            elif what == "alloc":
                request = info["request"]
                chain = self.live.setdefault(request.line, [])
                order = self.order.setdefault(request.line, [])
                head = chain[0] if chain else None
                if request.kind == P["TRK_BACK_INV"]:
                    self.decided_at[id(request)] = cycle
                in_front = request.kind == P["TRK_BACK_INV"] and head is not None and not (
                    id(head) in self.decided_at and self.decided_at[id(head)] <= cycle)
                if in_front:
                    chain.insert(0, request)
                    order.insert(order.index(head), request)
                else:
                    chain.append(request)
                    order.append(request)

    def may_allocate(self, request):
        """A back-invalidation comes from a pass whose victim search found no tracker of the line
        that had, or was having, its deciding pass. The interlock keeps every pass of the line out of
        the pipeline at that time, so no such pass is in flight either."""
        if request.kind != P["TRK_BACK_INV"]:
            return True
        self.sync()
        return all(id(other) not in self.decided_at and not self.in_flight(other)
                   for other in self.live.get(request.line, []))

    def in_flight(self, request):
        passes = [c for c, i in self.env.events_of("pass", request.trk) if c >= request.alloc_at]
        return bool(passes) and passes[-1] + PIPE_DEPTH >= self.env.cycle_no

    def decide(self, request, word):
        self.sync()
        chain = self.live.get(request.line, [])
        if not chain or chain[0] is not request:
            self.demoted.append((self.env.cycle_no, request.trk))
            return dict(replay=P["RPL_DEMOTED"])
        fields = self.plan(request, word)
        if fields.get("replay", 0) == 0:
            self.deciding.add((self.env.cycle_no, request.trk))
        if fields.get("replay", 0) == 0 and id(request) not in self.decided_at:
            # The deciding result reaches the tracker PIPE_DEPTH cycles on, and the CAM a cycle later
            self.decided_at[id(request)] = self.env.cycle_no + PIPE_DEPTH + 1
        return fields

    def acted(self, request):
        """First cycle a tracker acted on its line: a pass that was not replayed, or a snoop."""
        env = self.env
        span = (request.alloc_at, request.retired_at)
        passes = [c for c, i in env.events_of("pass", request.trk)
                  if span[0] <= c <= span[1] and (c, request.trk) in self.deciding]
        snoops = [c for c, i in env.events_of("snp", request.trk) if span[0] <= c <= span[1]]
        return min(passes + snoops)

    def check(self):
        self.sync()
        for line, order in self.order.items():
            for ahead, behind in zip(order, order[1:]):
                assert ahead.retired_at is not None, f"tracker {ahead.trk} never retired"
                assert self.acted(behind) >= ahead.retired_at, (
                    f"line {line:#x}: tracker {behind.trk} acted at {self.acted(behind)} before "
                    f"tracker {ahead.trk} retired at {ahead.retired_at}; the line's order "
                    f"(tracker, back-invalidation, allocated, acted, retired): "
                    f"{[(r.trk, int(r.kind == P['TRK_BACK_INV']), r.alloc_at, self.acted(r), r.retired_at) for r in order]}")
