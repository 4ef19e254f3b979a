"""Request ingress testbench: the REQ buffer, the trackers and the requesters as Python stand-ins."""

from collections import deque

from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from shn_pkg import load

PKG = load()
P = PKG.params
S = PKG.structs
N_TRK = P["N_TRK"]
N_GEN = N_TRK - P["N_RSV_TRK"]
REQ = S["shn_req_flit_t"]
RSP = S["shn_rsp_flit_t"]
ALLOC = S["shn_trk_alloc_t"]
CFG = S["shn_cfg_t"]
NODE_ID = 0x50
# A victim line that no request of these tests uses
VICTIM_LINE = 0x3FFFFF
COPY_BACK_OPS = ("REQ_WRITE_BACK_FULL", "REQ_WRITE_BACK_PTL", "REQ_WRITE_CLEAN_FULL",
                 "REQ_WRITE_EVICT_FULL", "REQ_EVICT")


class Req:
    def __init__(self, src, txn, qos=0, op="REQ_READ_SHARED", allow_retry=1, pcrd=None):
        self.src = src
        self.txn = txn
        self.qos = qos
        self.op = op
        self.allow_retry = allow_retry
        self.pcrd = pcrd
        self.copy_back = op in COPY_BACK_OPS

    @property
    def ctype(self):
        return P["PCRD_COPY_BACK"] if self.copy_back else P["PCRD_GENERAL"]

    def word(self):
        pcrd = self.ctype if self.pcrd is None else self.pcrd
        return REQ.pack(qos=self.qos, src_id=self.src, txn_id=self.txn, opcode=P[self.op],
                        addr=(0x1000 + self.txn) << 6, allow_retry=self.allow_retry,
                        pcrd_type=pcrd if not self.allow_retry else 0, exp_comp_ack=1)

    def resend(self):
        return Req(self.src, self.txn, self.qos, self.op, allow_retry=0, pcrd=self.ctype)


class IngressEnv:
    def __init__(self, dut, starve_thresh=0xFFFF, rsp_ready=lambda cycle: 1):
        self.dut = dut
        self.starve_thresh = starve_thresh
        self.rsp_ready = rsp_ready
        self.cycle_no = 0
        self.busy = 0
        self.queue = deque()
        self.bi = deque()
        self.allocs = []
        self.taken = deque()
        self.bi_taken = deque()
        self.vcam = None
        self.errors = []
        self.rsps = []
        self.retried = []
        self.retry_log = []
        self.grant_cycles = []
        self.free_log = {}
        self.frees = {}
        self.auto_resend = True
        self.busy_trace = []
        self.req_ready_trace = []
        self.bi_avail_trace = []

    async def start(self):
        dut = self.dut
        Clock(dut.clk_i, 10, unit="ns").start()
        dut.rst_ni.value = 0
        dut.cfg_i.value = CFG.pack(starve_thresh=self.starve_thresh)
        dut.node_id_i.value = NODE_ID
        for name in ("req_valid_i", "req_flit_i", "bi_req_valid_i", "bi_req_i", "rsp_ready_i", "vcam_valid_i",
                     "vcam_line_i"):
            getattr(dut, name).value = 0
        dut.trk_free_i.value = (1 << N_TRK) - 1
        await ClockCycles(dut.clk_i, 3)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1

    def occupy(self, trackers):
        for trk in trackers:
            self.busy |= 1 << trk

    def free_at(self, cycle, trk):
        self.frees.setdefault(cycle, []).append(trk)

    def send(self, req):
        self.queue.append(req)
        return req

    def back_invalidate(self, cycle, presence=0x3):
        self.bi.append((cycle, presence))

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        now = self.cycle_no
        for trk in self.frees.pop(now, []):
            assert (self.busy >> trk) & 1, f"tracker {trk} freed twice"
            self.busy &= ~(1 << trk)
            self.free_log.setdefault(now, []).append(trk)
        dut.trk_free_i.value = ~self.busy & ((1 << N_TRK) - 1)
        head = self.queue[0] if self.queue else None
        dut.req_valid_i.value = int(head is not None)
        dut.req_flit_i.value = head.word() if head else 0
        bi = self.bi[0] if self.bi and self.bi[0][0] <= now else None
        dut.bi_req_valid_i.value = int(bi is not None)
        dut.bi_req_i.value = ALLOC.pack(kind=P["TRK_BACK_INV"], cls=P["CLS_BACK_INV"],
                                        req=REQ.pack(qos=15), bi_presence=bi[1]) if bi else 0
        ready = self.rsp_ready(now)
        dut.rsp_ready_i.value = ready
        # The pipeline asks for a back-invalidation only while it searches the CAM for a victim
        searching = self.vcam is not None or bi is not None
        dut.vcam_valid_i.value = (1 << 1) if searching else 0
        dut.vcam_line_i.value = (VICTIM_LINE if self.vcam is None else self.vcam) << P["LINE_W"]
        await ReadOnly()

        self.busy_trace.append(int(dut.busy_o.value))
        if int(dut.err_valid_o.value):
            self.errors.append((now, int(dut.err_code_o.value)))
        self.bi_avail_trace.append(int(dut.bi_avail_o.value))
        accepted = head is not None and int(dut.req_ready_o.value)
        retried = accepted and int(dut.evt_retry_o.value)
        self.req_ready_trace.append(int(dut.req_ready_o.value) if head else None)
        # A taken request reaches the tracker port in a later cycle, in the order taken
        if int(dut.alloc_valid_o.value):
            trk = int(dut.alloc_trk_o.value)
            alloc = ALLOC.unpack(dut.alloc_o.value)
            kind = "bi" if alloc["kind"] == P["TRK_BACK_INV"] else "req"
            if alloc["cls"] == P["CLS_ILLEGAL"]:
                kind = "drop"
            else:
                assert not (self.busy >> trk) & 1, f"cycle {now}: busy tracker {trk} allocated"
                self.busy |= 1 << trk
            req = None
            if kind == "bi":
                assert self.bi_taken, f"cycle {now}: back-invalidation allocated that was never taken"
                taken_cycle, presence = self.bi_taken.popleft()
                assert taken_cycle == now - 1, f"cycle {now}: back-invalidation taken in cycle {taken_cycle}"
                assert alloc["bi_presence"] == presence
            else:
                assert self.taken, f"cycle {now}: allocation of a request that was never taken"
                taken_cycle, req = self.taken.popleft()
                assert taken_cycle < now, f"cycle {now}: allocation in the cycle the request was taken"
            self.allocs.append((now, kind, trk, alloc, req if kind == "req" else None))
        # A back-invalidation is taken in the cycle the node offers a tracker and reaches the
        # tracker port in the next one
        if bi is not None and int(dut.bi_avail_o.value):
            self.bi.popleft()
            self.bi_taken.append((now, bi[1]))
        # The PCrdGrant event leaves a register in the cycle after its grant was decided
        if int(dut.evt_pcrd_o.value):
            self.grant_cycles.append(now - 1)
        if accepted:
            self.queue.popleft()
            if retried:
                self.retried.append((now, head))
                self.retry_log.append((now, head))
            else:
                self.taken.append((now, head))
        if int(dut.rsp_valid_o.value) and ready:
            flit = RSP.unpack(dut.rsp_flit_o.value)
            self.rsps.append((now, flit))
            if flit["opcode"] == P["RSP_PCRD_GRANT"] and self.auto_resend:
                self._resend(flit)
        self.cycle_no += 1

    def _resend(self, flit):
        for index, (_, req) in enumerate(self.retried):
            if req.src == flit["tgt_id"] and req.ctype == flit["pcrd_type"] and req.qos == flit["qos"]:
                del self.retried[index]
                self.queue.append(req.resend())
                return
        raise AssertionError(f"PCrdGrant {flit} matches no retried request")

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    def grants(self):
        return [(c, f) for c, f in self.rsps if f["opcode"] == P["RSP_PCRD_GRANT"]]

    def retry_acks(self):
        return [(c, f) for c, f in self.rsps if f["opcode"] == P["RSP_RETRY_ACK"]]

    def req_allocs(self):
        return [a for a in self.allocs if a[1] == "req"]
