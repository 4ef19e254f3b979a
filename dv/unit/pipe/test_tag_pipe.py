"""Tag pipeline with its snoop filter: read decisions against the model, victims, locks, interlock."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

import pipe_model as M
from shn_pkg import load

PKG = load()
P = PKG.params
PASS = PKG.structs["shn_pass_req_t"]
RES = PKG.structs["shn_pass_res_t"]
LOCK = PKG.structs["shn_trk_lock_t"]
CFG = PKG.structs["shn_cfg_t"]
PINFO = PKG.structs["shn_part_info_t"]
WBQA = PKG.structs["shn_wbq_alloc_t"]
TALLOC = PKG.structs["shn_trk_alloc_t"]
REQ = PKG.structs["shn_req_flit_t"]
SFE = PKG.structs["shn_sf_entry_t"]

GEO = M.Geometry(P["SLC_SETS"], P["SF_SETS"])
N_TRK = P["N_TRK"]
N_WBQ = P["N_WBQ"]
LINE_W = P["LINE_W"]
WBQ_IDX = 5
IO_NODE = 40
ALL_WAYS = (1 << 16) - 1
CLASS_OF = {M.REQ_READ_SHARED: M.CLS_READ, M.REQ_READ_CLEAN: M.CLS_READ,
            M.REQ_READ_ONCE: M.CLS_READ_ONCE, M.REQ_READ_NO_SNP: M.CLS_READ_NOSNP,
            M.REQ_EVICT: M.CLS_EVICT, M.REQ_WRITE_BACK_FULL: M.CLS_COPY_BACK,
            M.REQ_WRITE_EVICT_FULL: M.CLS_COPY_BACK, M.REQ_WRITE_CLEAN_FULL: M.CLS_COPY_BACK,
            M.REQ_WRITE_BACK_PTL: M.CLS_COPY_BACK, M.REQ_READ_UNIQUE: M.CLS_READ_UNIQUE,
            M.REQ_MAKE_UNIQUE: M.CLS_DATALESS, M.REQ_CLEAN_UNIQUE: M.CLS_DATALESS,
            M.REQ_WRITE_UNIQUE_FULL: M.CLS_WRITE_UNIQUE, M.REQ_WRITE_UNIQUE_PTL: M.CLS_WRITE_UNIQUE,
            M.REQ_WRITE_NO_SNP_FULL: M.CLS_WRITE_NOSNP, M.REQ_WRITE_NO_SNP_PTL: M.CLS_WRITE_NOSNP,
            M.REQ_WRITE_UNIQUE_FULL_STASH: M.CLS_WRITE_UNIQUE,
            M.REQ_WRITE_UNIQUE_PTL_STASH: M.CLS_WRITE_UNIQUE,
            M.REQ_CLEAN_SHARED: M.CLS_CMO, M.REQ_CLEAN_INVALID: M.CLS_CMO,
            M.REQ_MAKE_INVALID: M.CLS_CMO, M.REQ_ATOMIC_LOAD: M.CLS_ATOMIC,
            M.REQ_ATOMIC_COMPARE: M.CLS_ATOMIC}
INIT_CYCLES = max(P["SLC_SETS"] // P["SLC_BANKS"], P["SF_SETS"] // P["SF_BANKS"]) + 20


def pack_array(struct_or_width, items):
    width = struct_or_width if isinstance(struct_or_width, int) else struct_or_width.width
    word = 0
    for index, item in enumerate(items):
        word |= int(item) << (width * index)
    return word


class Bench:
    """Acts as the POC and the units around the pipeline; keeps tracker locks and busy lines."""

    def __init__(self, dut, dmt_en=1, dct_en=1, instr_alloc_en=0):
        self.dut = dut
        self.model = M.PipeModel(GEO, dmt_en, dct_en, instr_alloc_en)
        self.locks = [dict(slc_valid=0, slc_set=0, slc_way=0, sf_valid=0, sf_set=0, sf_way=0)
                      for _ in range(N_TRK)]
        self.busy = [None] * N_TRK
        self.way_mask = ALL_WAYS
        self.at_limit = 0
        self.closed = 0
        self.wbq_lines = []
        self.wbq_full = 0
        # One entry or none free; None follows wbq_full
        self.wbq_nearly_full = None
        self.bi_avail = 1
        self.excl_pass = 0
        self.demoted = 0
        self.coverage = set()
        self.outcomes = set()
        self.excl_ops = set()
        self.history = []
        self.nru_misses = []
        self.replays = {}
        self.cycle = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 2500, unit="ps").start())
        cocotb.start_soon(self._count())
        dut.rst_ni.value = 0
        dut.pass_valid_i.value = 0
        dut.pass_i.value = 0
        dut.flush_valid_i.value = 0
        dut.flush_set_i.value = 0
        dut.flush_grp_i.value = 0
        dut.scrub_valid_i.value = 0
        dut.scrub_set_i.value = 0
        dut.grp_off_i.value = 0
        dut.wbq_alloc_idx_i.value = WBQ_IDX
        self.apply_cfg()
        self.drive_env()
        await ClockCycles(dut.clk_i, 3)
        dut.rst_ni.value = 1
        for _ in range(INIT_CYCLES):
            await RisingEdge(dut.clk_i)
            if int(dut.init_done_o.value):
                return
        raise AssertionError("init_done_o never rose")

    async def _count(self):
        while True:
            await RisingEdge(self.dut.clk_i)
            self.cycle += 1

    def apply_cfg(self, flush_min_rate=0, waygrp_off_req=0):
        m = self.model
        self.dut.cfg_i.value = CFG.pack(dmt_en=m.dmt_en, dct_en=m.dct_en,
                                        instr_alloc_en=m.instr_alloc_en,
                                        flush_min_rate=flush_min_rate,
                                        waygrp_off_req=waygrp_off_req)

    def drive_env(self):
        dut = self.dut
        dut.trk_lock_i.value = pack_array(LOCK, [LOCK.pack(lock) for lock in self.locks])
        dut.trk_busy_i.value = sum(1 << t for t in range(N_TRK) if self.busy[t] is not None)
        dut.trk_line_i.value = pack_array(LINE_W, [line or 0 for line in self.busy])
        dut.part_lk_info_i.value = PINFO.pack(way_mask=self.way_mask, at_limit=self.at_limit)
        dut.grp_closed_i.value = self.closed
        lines = self.wbq_lines[:N_WBQ]
        dut.wbq_valid_i.value = (1 << len(lines)) - 1
        dut.wbq_line_i.value = pack_array(LINE_W, lines)
        dut.wbq_full_i.value = self.wbq_full
        dut.wbq_nearly_full_i.value = self.nearly_full()
        dut.bi_avail_i.value = self.bi_avail
        dut.excl_pass_i.value = self.excl_pass
        dut.pass_demoted_i.value = self.demoted

    def nearly_full(self):
        return self.wbq_full if self.wbq_nearly_full is None else self.wbq_nearly_full

    def lock_masks(self, p):
        slc_set, sf_set = GEO.slc_set(p["line"]), GEO.sf_set(p["line"])
        slc = sf = 0
        for t, lock in enumerate(self.locks):
            if t == p["trk"]:
                continue
            if lock["slc_valid"] and lock["slc_set"] == slc_set:
                slc |= 1 << lock["slc_way"]
            if lock["sf_valid"] and lock["sf_set"] == sf_set:
                sf |= 1 << lock["sf_way"]
        return slc, sf

    def model_env(self, p):
        slc, sf = self.lock_masks(p)
        busy = {line for t, line in enumerate(self.busy) if line is not None and t != p["trk"]}
        return dict(slc_lock=slc, sf_lock=sf, way_mask=self.way_mask, at_limit=self.at_limit,
                    shut_groups=self.closed, own_lock=self.locks[p["trk"]], busy_lines=busy,
                    wbq_lines=set(self.wbq_lines), wbq_full=self.wbq_full,
                    wbq_nearly_full=self.nearly_full(),
                    bi_avail=self.bi_avail, wbq_idx=WBQ_IDX, excl_pass=self.excl_pass,
                    demoted=self.demoted)

    @staticmethod
    def make_pass(trk, line, src_id, opcode=M.REQ_READ_SHARED, kind=M.PASS_FIRST, excl=0,
                  instr=0, part_id=0, has_lb=0, lb=0, data_in_lb=0, data_dirty=0, cls=None,
                  atomic_legal=1, stash_target=0, **outcome):
        cls = CLASS_OF[opcode] if cls is None else cls
        fields = dict(trk=trk, kind=kind, cls=cls, opcode=opcode, line=line, src_id=src_id,
                      part_id=part_id, excl=excl, instr=instr, has_lb=has_lb, lb=lb,
                      data_in_lb=data_in_lb, data_dirty=data_dirty, data_poison=0,
                      data_fwded=0, prior_hit=0, prior_dirty=0, data_placed=0, fill_unplaced=0,
                      atomic_legal=atomic_legal, stash_target=stash_target, stash_accepted=0)
        fields.update(outcome)
        return fields

    async def instr_fill(self, trk, line, src_id, opcode=M.REQ_READ_SHARED):
        """An instruction read: its deciding pass, then the completing pass that takes the way.
        Returns the completing pass, or the deciding pass where that planned no fill."""
        out = await self.run_pass(Bench.make_pass(trk, line, src_id, opcode=opcode, instr=1))
        if out.replay != M.RPL_NONE or not out.res["fill"]:
            return out
        return await self.run_pass(Bench.make_pass(trk, line, src_id, opcode=opcode, **FILL_PASS))

    def sample_side(self):
        """Side requests of the pass in P3; its result follows a cycle later."""
        dut = self.dut
        side = {}
        side["sf_upd"] = None
        if int(dut.sf_upd_valid_o.value):
            side["sf_upd"] = (int(dut.sf_upd_line_o.value), int(dut.sf_upd_way_o.value),
                              SFE.unpack(dut.sf_upd_entry_o.value))
        side["bi"] = TALLOC.unpack(dut.bi_req_o.value) if int(dut.bi_req_valid_o.value) else None
        side["wbq"] = WBQA.unpack(dut.wbq_alloc_o.value) if int(dut.wbq_alloc_valid_o.value) \
            else None
        side["part_inc"] = int(dut.part_inc_id_o.value) if int(dut.part_inc_valid_o.value) \
            else None
        side["part_dec"] = int(dut.part_dec_id_o.value) if int(dut.part_dec_valid_o.value) \
            else None
        side["excl"] = (int(dut.excl_op_o.value), int(dut.excl_cluster_o.value),
                        int(dut.excl_line_o.value)) if int(dut.excl_valid_o.value) else None
        return side

    def check(self, p, out, side):
        """Compare one result and its side requests with the model's outcome."""
        res = side["res"]
        # The snoop opcode means nothing without snoop targets
        ignored = () if out.res.get("snp_valid") else ("snp_op", "snp_fwd")

        # A pass that leaves its SF entry as it stands must still set the entry's NRU bit. The
        # node does not, which is recorded and fails the test at its end; the model then takes
        # the entry back as it was, so that the rest of the run is still checked.
        if out.touch_only and out.replay == M.RPL_NONE and side["sf_upd"] is None:
            self.nru_misses.append(p)
            self.dut._log.warning("NRU bit left clear by %s\nmodel found %s\nearlier passes:\n%s",
                                  p, out.found, self.recent(p))
            row = self.model.sf.row(GEO.sf_set(p["line"]))
            way = out.sf_update[0]
            for w, nru in [(way, 0)] + [(w, 1) for w in out.nru_cleared]:
                if row[w]["valid"] and row[w]["tag"] == out.sf_row_before[w]["tag"]:
                    row[w]["nru"] = nru
            out.sf_update = None
        for name, value in out.res.items():
            if name in ignored:
                continue
            assert res[name] == value, \
                f"pass {p}: res.{name} = {res[name]:#x}, model {value:#x}\n dut {res}\n model {out.res}"
        if out.sf_update is None:
            # Rewriting an entry as it stands changes nothing, so only a real change is a fault
            if side["sf_upd"] is not None:
                line, way, entry = side["sf_upd"]
                assert line == p["line"] and out.sf_row_before[way] == entry, \
                    f"pass {p}: unexpected SF update {side['sf_upd']}"
        else:
            assert side["sf_upd"] is not None, f"pass {p}: missing SF update {out.sf_update}"
            line, way, entry = side["sf_upd"]
            assert line == p["line"] and way == out.sf_update[0]
            assert entry == out.sf_update[1], f"pass {p}: SF entry {entry} model {out.sf_update[1]}"
        if out.bi is None:
            assert side["bi"] is None
        else:
            bi = side["bi"]
            assert bi is not None, "missing back-invalidation"
            req = REQ.unpack(bi["req"])
            assert req["addr"] >> 6 == out.bi["line"] and req["qos"] == 15
            assert bi["bi_presence"] == out.bi["presence"]
            assert bi["bi_unique"] == out.bi["unique"]
            assert bi["kind"] == 1 and bi["cls"] == 11
        if out.wbq is None:
            assert side["wbq"] is None
        else:
            assert side["wbq"] == out.wbq, f"wbq {side['wbq']} model {out.wbq}"
        assert side["part_inc"] == out.part_inc, f"part_inc {side['part_inc']} model {out.part_inc}"
        assert side["part_dec"] == out.part_dec, f"part_dec {side['part_dec']} model {out.part_dec}"

        # A plain clear names no cluster, so only the operation and the line are compared
        if out.excl is None:
            assert side["excl"] is None, f"monitor request {side['excl']}, model none"
        else:
            op, cluster, line = out.excl
            seen = side["excl"]
            assert seen is not None and (seen[0], seen[2]) == (op, line) and \
                (cluster is None or seen[1] == cluster), \
                f"pass {p}: monitor request {seen}, model {out.excl}"
            self.excl_ops.add(op)

    async def run_pass(self, p):
        """Issue one pass, wait for its result, check it against the model, record locks."""
        dut = self.dut
        self.drive_env()
        env = self.model_env(p)
        state = self.model.sf_state(p["src_id"], p["line"])
        slc_hit = self.model.slc.lookup(p["line"])[0]
        await FallingEdge(dut.clk_i)
        dut.pass_valid_i.value = 1
        dut.pass_i.value = PASS.pack(p)
        for _ in range(INIT_CYCLES):
            await ReadOnly()
            if int(dut.pass_ready_o.value):
                break
            await FallingEdge(dut.clk_i)
        else:
            raise AssertionError(f"pass {p} was never taken")
        accepted = self.cycle
        out = self.predict(p, env)
        await FallingEdge(dut.clk_i)
        dut.pass_valid_i.value = 0
        side = None
        while True:
            await ReadOnly()
            if int(dut.res_valid_o.value):
                break
            side = self.sample_side()
            await FallingEdge(dut.clk_i)
        assert self.cycle - accepted == 4, f"result {self.cycle - accepted} cycles after the pass"
        side["res"] = RES.unpack(dut.res_o.value)
        # Events leave the pipeline from a register, together with the result
        completed = (int(dut.evt_o.value) >> 11) & 1
        self.verify(p, out, side)
        completing = int(out.replay == M.RPL_NONE and p["kind"] == M.PASS_COMPLETE)
        assert completed == completing, \
            f"pass {p}: completing-pass event {completed}, expected {completing}"
        if out.replay == M.RPL_NONE and p["kind"] != M.PASS_COMPLETE and \
                p["cls"] == M.CLS_READ and p["src_id"] < M.N_CLUSTER:
            self.coverage.add((state, slc_hit, p["opcode"]))
        if out.replay == M.RPL_NONE:
            res = out.res
            for name in ("fill", "evict_dirty", "mem_write", "snp_valid", "slc_to_lb",
                         "slc_clean"):
                if res[name]:
                    self.outcomes.add((p["opcode"], p["kind"], name))
            if out.slc_change is not None and out.slc_change[0] == "discard":
                self.outcomes.add((p["opcode"], p["kind"], "slc_discard"))
            if out.sf_update is not None and not out.sf_update[1]["valid"]:
                self.outcomes.add((p["opcode"], p["kind"], "sf_invalidate"))
        self.replays[out.replay] = self.replays.get(out.replay, 0) + 1
        if out.replay == M.RPL_NONE:
            res = out.res
            lock = self.locks[p["trk"]]
            lock.update(slc_valid=res["slc_lock"], slc_set=res["slc_set"], slc_way=res["slc_way"],
                        sf_valid=res["sf_lock"], sf_set=res["sf_set"], sf_way=res["sf_way"])
        await FallingEdge(dut.clk_i)
        return out

    def predict(self, p, env):
        """The model's outcome, with what the pass will find kept for a failure message."""
        found = (self.model.sf.lookup(p["line"]), self.model.slc.lookup(p["line"]))
        out = self.model.decide(p, env)
        out.found = found
        return out

    def verify(self, p, out, side):
        try:
            self.check(p, out, side)
        except AssertionError as error:
            raise AssertionError(f"{error}\nSF update {side['sf_upd']}, model found {out.found}\n"
                                 f"earlier passes on its sets:\n{self.recent(p)}") from None
        self.history.append((p, side))

    def recent(self, p, count=12):
        """The last passes that touched the sets of p, for a failure message."""
        sets = (GEO.slc_set(p["line"]), GEO.sf_set(p["line"]))
        lines = []
        for earlier, side in reversed(self.history):
            if GEO.slc_set(earlier["line"]) == sets[0] or GEO.sf_set(earlier["line"]) == sets[1]:
                res = side["res"]
                lines.append(f"  op {earlier['opcode']:#x} cls {earlier['cls']} kind {earlier['kind']} "
                             f"src {earlier['src_id']} line {earlier['line']:#x} replay {res['replay']} "
                             f"slc way {res['slc_way']} lock {res['slc_lock']} fill {res['fill']} "
                             f"sf_upd {side['sf_upd']}")
            if len(lines) == count:
                break
        return "\n".join(lines)

    async def issue(self, p):
        """Issue one pass and return its result, without the model; for setting a set up."""
        dut = self.dut
        self.drive_env()
        await FallingEdge(dut.clk_i)
        dut.pass_valid_i.value = 1
        dut.pass_i.value = PASS.pack(p)
        while True:
            await ReadOnly()
            if int(dut.pass_ready_o.value):
                break
            await FallingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        dut.pass_valid_i.value = 0
        while True:
            await ReadOnly()
            if int(dut.res_valid_o.value):
                res = RES.unpack(dut.res_o.value)
                await FallingEdge(dut.clk_i)
                return res
            await FallingEdge(dut.clk_i)

    def retire(self, trk):
        self.busy[trk] = None
        self.locks[trk] = dict(slc_valid=0, slc_set=0, slc_way=0, sf_valid=0, sf_set=0, sf_way=0)


# Completing pass of an instruction fill whose memory data came in without an error
FILL_PASS = dict(instr=1, kind=M.PASS_COMPLETE, has_lb=1, data_in_lb=1, fill_unplaced=1)


def check_nru(bench):
    misses = bench.nru_misses
    classes = sorted({(p["cls"], p["opcode"]) for p in misses})
    assert not misses, f"{len(misses)} passes found their line in the SF and left the entry's " \
        f"NRU bit clear (class, opcode: {classes}); first {misses[0]}"


def follow_up(p, out):
    """The completing pass a tracker would ask for after this pass, with the outcome of its
    snoops and data picked at random, or None."""
    res = out.res
    op = p["opcode"]
    base = dict(p, kind=M.PASS_COMPLETE, has_lb=1, prior_hit=res["slc_hit"],
                prior_dirty=res["slc_dirty"], data_placed=0, data_fwded=0, data_in_lb=0,
                data_dirty=0)
    roll = random.random()
    if p["cls"] == M.CLS_COPY_BACK and op != M.REQ_WRITE_BACK_PTL:
        # Data in state I, clean or dirty; only a state other than the implied one needs a pass
        valid = int(roll >= 0.15)
        dirty = int(valid and random.random() < 0.5)
        implied = 0 if op == M.REQ_WRITE_EVICT_FULL else 1
        if valid and dirty == implied:
            return None
        # Valid data is written into a way the deciding pass kept for it as soon as it arrives
        return dict(base, data_in_lb=valid, data_dirty=dirty, data_placed=valid & res["fill"])
    if op in (M.REQ_WRITE_UNIQUE_FULL_STASH, M.REQ_WRITE_UNIQUE_PTL_STASH):
        cancelled = op == M.REQ_WRITE_UNIQUE_PTL_STASH and roll < 0.3
        accepted = int(not cancelled and random.random() < 0.5)
        dirty_snoop = int(res["snp_valid"] and random.random() < 0.5)
        data = dirty_snoop if cancelled else 1
        return dict(base, data_in_lb=data, data_dirty=data, stash_accepted=accepted)
    if p["cls"] in (M.CLS_WRITE_UNIQUE, M.CLS_WRITE_NOSNP):
        # WriteDataCancel of a partial write; dirty snoop data may still be in the buffer
        if op not in (M.REQ_WRITE_UNIQUE_PTL, M.REQ_WRITE_NO_SNP_PTL) or roll >= 0.5:
            return None
        dirty_snoop = int(res["snp_valid"] and random.random() < 0.5)
        return dict(base, data_in_lb=dirty_snoop, data_dirty=dirty_snoop)
    if p["cls"] == M.CLS_READ and res["fill"] and not res["complete_pass"]:
        # An instruction fill takes its way once the data is in. Data with an error takes no pass.
        return dict(base, data_in_lb=1, fill_unplaced=1) if roll >= 0.15 else None
    if op in (M.REQ_CLEAN_SHARED, M.REQ_CLEAN_INVALID, M.REQ_CLEAN_UNIQUE) and \
            res["snp_valid"] and not res["complete_pass"]:
        # Dirty snoop data makes the tracker ask for the completing pass
        return dict(base, data_in_lb=1, data_dirty=1) if roll < 0.4 else None
    if not res["complete_pass"]:
        return None
    if p["cls"] == M.CLS_ATOMIC:
        return dict(base, data_in_lb=1, data_dirty=1)
    fwded = int(res["snp_fwd"] and random.random() < 0.5)
    dirty = {M.REQ_WRITE_BACK_PTL: 0.9}.get(op, 0.5)
    data = int(random.random() < 0.85)
    if fwded and op == M.REQ_READ_UNIQUE:
        data = 0
    return dict(base, data_fwded=fwded, data_in_lb=data,
                data_dirty=int(data and random.random() < dirty))


OPCODES = (M.REQ_READ_SHARED, M.REQ_READ_CLEAN, M.REQ_READ_ONCE, M.REQ_READ_NO_SNP, M.REQ_EVICT,
           M.REQ_WRITE_BACK_FULL, M.REQ_WRITE_EVICT_FULL, M.REQ_WRITE_CLEAN_FULL,
           M.REQ_WRITE_BACK_PTL, M.REQ_MAKE_UNIQUE, M.REQ_READ_UNIQUE, M.REQ_CLEAN_UNIQUE,
           M.REQ_WRITE_UNIQUE_FULL, M.REQ_WRITE_UNIQUE_PTL, M.REQ_WRITE_NO_SNP_FULL,
           M.REQ_WRITE_NO_SNP_PTL, M.REQ_CLEAN_SHARED, M.REQ_CLEAN_INVALID, M.REQ_MAKE_INVALID,
           M.REQ_ATOMIC_LOAD, M.REQ_ATOMIC_COMPARE, M.REQ_WRITE_UNIQUE_FULL_STASH,
           M.REQ_WRITE_UNIQUE_PTL_STASH)
OPCODE_WEIGHTS = (30, 10, 5, 3, 5, 15, 10, 5, 3, 5, 10, 5, 5, 5, 2, 2, 3, 2, 2, 2, 2, 2, 2)
IO_OPCODES = (M.REQ_READ_SHARED, M.REQ_READ_UNIQUE, M.REQ_READ_ONCE, M.REQ_READ_NO_SNP,
              M.REQ_WRITE_UNIQUE_FULL, M.REQ_WRITE_UNIQUE_PTL, M.REQ_WRITE_NO_SNP_PTL,
              M.REQ_CLEAN_SHARED, M.REQ_CLEAN_INVALID, M.REQ_MAKE_INVALID, M.REQ_ATOMIC_LOAD,
              M.REQ_WRITE_UNIQUE_FULL_STASH, M.REQ_WRITE_UNIQUE_PTL_STASH)
STASHES = (M.REQ_WRITE_UNIQUE_FULL_STASH, M.REQ_WRITE_UNIQUE_PTL_STASH)


def new_pass(trk, line, src, opcode, has_lb):
    """A first pass with random attributes. Stashes come from I/O requesters, and copy-backs,
    writes and CMOs take their line buffer before the deciding pass."""
    if opcode in STASHES:
        src = IO_NODE

    takes_buffer = CLASS_OF[opcode] in (M.CLS_COPY_BACK, M.CLS_WRITE_UNIQUE, M.CLS_WRITE_NOSNP,
                                        M.CLS_CMO)
    return Bench.make_pass(trk, line, src, opcode=opcode, excl=int(random.random() < 0.2),
                           instr=int(random.random() < 0.4), part_id=random.randrange(4),
                           has_lb=int(takes_buffer or has_lb), lb=random.randrange(32),
                           atomic_legal=int(random.random() < 0.9),
                           stash_target=random.choice((1, 2, 3, 7)))


def line_pool():
    sf_sets = random.sample(range(P["SF_SETS"]), 3)
    slc_sets = random.sample(range(P["SLC_SETS"]), 3)
    pool = [GEO.sf_line(s, t) for s in sf_sets for t in range(1, 26)]
    pool += [GEO.slc_line(s, t) for s in slc_sets for t in range(1, 26)]
    return pool


@cocotb.test()
async def decisions_against_model(dut):
    """Random reads, evictions and copy-backs on crowded sets, checked pass by pass."""
    random.seed(int(cocotb.RANDOM_SEED))
    bench = Bench(dut)
    await bench.start()
    pool = line_pool()
    clusters = [1, 2, 3, 7]
    pending = []  # (kind, pass) waiting for another pass
    done = []
    for step in range(12000):
        if step % 1000 == 0:
            bench.model.dmt_en = random.randrange(2)
            bench.model.dct_en = random.randrange(2)
            bench.model.instr_alloc_en = random.choice((0, 1, 1))
            bench.apply_cfg()
        bench.bi_avail = int(random.random() < 0.9)
        bench.wbq_full = int(random.random() < 0.1)
        bench.way_mask = ALL_WAYS if random.random() < 0.8 else random.getrandbits(16)
        bench.at_limit = int(random.random() < 0.1)
        bench.closed = 0 if random.random() < 0.9 else 1 << random.randrange(4)
        bench.wbq_lines = random.sample(pool, 2) if random.random() < 0.2 else []
        bench.excl_pass = random.randrange(2)

        roll = random.random()
        if done and (roll < 0.3 or len(done) > 20):
            bench.retire(done.pop(random.randrange(len(done))))
            continue
        if pending and roll < 0.6:
            kind, p = pending.pop(random.randrange(len(pending)))
        else:
            free = [t for t in range(60) if bench.busy[t] is None]
            idle = [line for line in pool if line not in bench.busy]
            if not free or not idle:
                continue
            trk = random.choice(free)
            line = random.choice(idle)
            bench.busy[trk] = line
            src = random.choice(clusters) if random.random() < 0.9 else IO_NODE
            opcode = random.choices(OPCODES, weights=OPCODE_WEIGHTS)[0]
            if src == IO_NODE:
                # I/O requesters send no evictions, copy-backs or upgrades
                opcode = random.choice(IO_OPCODES)
            p = new_pass(trk, line, src, opcode, random.randrange(2))
            kind = "first"
            # Some trackers wait in the hazard CAM before their first pass, holding no lock
            if random.random() < 0.4:
                pending.append((kind, p))
                continue
        # Now and then a back-invalidation has displaced the tracker from the head of its line
        bench.demoted = int(p["kind"] != M.PASS_COMPLETE and random.random() < 0.05)
        out = await bench.run_pass(p)
        bench.demoted = 0
        if out.replay != M.RPL_NONE:
            p = dict(p, kind=M.PASS_REPLAY if p["kind"] != M.PASS_COMPLETE else M.PASS_COMPLETE)
            if out.replay == M.RPL_WBQ_HIT:
                bench.wbq_lines = []
            pending.append((kind, p))
        elif p["kind"] != M.PASS_COMPLETE and (after := follow_up(p, out)) is not None:
            pending.append(("complete", after))
        else:
            done.append(p["trk"])
        # A back-invalidation takes a reserved tracker and comes back with the snoop outcome.
        # Dirty data matters most where the line has an SLC copy, so it comes more often there.
        free_reserved = [t for t in range(60, 64) if bench.busy[t] is None]
        if out.bi is not None and free_reserved:
            trk = free_reserved[0]
            bench.busy[trk] = out.bi["line"]
            copy = bench.model.slc.lookup(out.bi["line"])[0]
            data = int(random.random() < (0.8 if copy else 0.5))
            pending.append(("complete", Bench.make_pass(
                trk, out.bi["line"], 0, opcode=0, cls=M.CLS_BACK_INV, kind=M.PASS_COMPLETE,
                has_lb=1, lb=3, data_in_lb=data, data_dirty=random.randrange(2))))
        # Now and then a flush tracker moves a dirty line of the pool to memory
        free_reserved = [t for t in range(60, 64) if bench.busy[t] is None]
        dirty = [line for line in pool if line not in bench.busy and bench.model.slc.lookup(line)[0]
                 and bench.model.slc.row(GEO.slc_set(line))[bench.model.slc.lookup(line)[1]]["dirty"]]
        if free_reserved and dirty and random.random() < 0.03:
            trk = free_reserved[0]
            line = random.choice(dirty)
            bench.busy[trk] = line
            pending.append(("first", Bench.make_pass(trk, line, 0, opcode=0, cls=M.CLS_FLUSH,
                                                     has_lb=1, lb=4)))

    expected = {(s, h, o) for s in ("miss", "self_only", "shared_other", "unique_other",
                                    "unique_self")
                for h in (False, True) for o in (M.REQ_READ_SHARED, M.REQ_READ_CLEAN)}

    # States that random traffic missed are built on fresh lines and checked the same way
    await FallingEdge(dut.clk_i)
    for trk in range(N_TRK):
        bench.retire(trk)
    bench.way_mask, bench.at_limit, bench.closed = ALL_WAYS, 0, 0
    bench.wbq_lines, bench.wbq_full, bench.bi_avail = [], 0, 1
    bench.model.instr_alloc_en = 1
    bench.apply_cfg()
    for tag, (state, hit, opcode) in enumerate(sorted(expected - bench.coverage)):
        line = GEO.slc_line(999, 3000 + tag)
        holder = 1 if state in ("self_only", "unique_self") else 2
        setup = []
        if state == "miss" and hit:
            setup = [dict(src=3, opcode=M.REQ_READ_CLEAN, instr=1),
                     dict(src=3, opcode=M.REQ_READ_CLEAN, **FILL_PASS),
                     dict(src=3, opcode=M.REQ_EVICT)]
        elif state in ("self_only", "shared_other"):
            setup = [dict(src=holder, opcode=M.REQ_READ_CLEAN, instr=int(hit))]
            if hit:
                setup.append(dict(src=holder, opcode=M.REQ_READ_CLEAN, **FILL_PASS))
        elif state in ("unique_self", "unique_other"):
            setup = [dict(src=holder, opcode=M.REQ_READ_SHARED)]
            if hit:
                # WriteCleanFull leaves a dirty SLC copy next to the unique holder
                setup.append(dict(src=holder, opcode=M.REQ_WRITE_CLEAN_FULL))
                setup.append(dict(src=holder, opcode=M.REQ_WRITE_CLEAN_FULL,
                                  kind=M.PASS_COMPLETE, has_lb=1, data_in_lb=1, data_dirty=1))
        steps = setup + [dict(src=1, opcode=opcode)]
        for index, step in enumerate(steps):
            bench.busy[0] = line
            src = step.pop("src")
            out = await bench.run_pass(Bench.make_pass(0, line, src, **step))
            assert out.replay == M.RPL_NONE

            # The tracker stays for a completing pass that comes next
            following = steps[index + 1] if index + 1 < len(steps) else {}
            if not out.res["complete_pass"] and following.get("kind") != M.PASS_COMPLETE:
                bench.retire(0)
        bench.retire(0)
    missing = expected - bench.coverage
    dut._log.info("replays by cause: %s", bench.replays)
    dut._log.info("outcomes seen: %s", sorted(bench.outcomes))
    dut._log.info("monitor requests seen: %s", sorted(bench.excl_ops))
    assert not missing, f"SF/SLC states never reached: {sorted(missing)}"
    for cause in (M.RPL_WBQ_HIT, M.RPL_VICTIM_BUSY, M.RPL_NO_BI_TRK, M.RPL_WBQ_FULL):
        assert bench.replays.get(cause, 0) > 0, f"replay cause {cause} never seen"
    first, complete = M.PASS_FIRST, M.PASS_COMPLETE
    wanted = {(M.REQ_WRITE_BACK_FULL, first, "evict_dirty"),
              (M.REQ_WRITE_BACK_FULL, first, "fill"),
              (M.REQ_WRITE_BACK_FULL, first, "mem_write"),
              (M.REQ_WRITE_BACK_FULL, first, "sf_invalidate"),
              (M.REQ_WRITE_EVICT_FULL, first, "fill"),
              (M.REQ_WRITE_EVICT_FULL, complete, "slc_discard"),
              (M.REQ_WRITE_BACK_FULL, complete, "slc_clean"),
              (M.REQ_WRITE_BACK_PTL, complete, "mem_write"),
              (M.REQ_WRITE_BACK_PTL, complete, "slc_to_lb"),
              (M.REQ_EVICT, first, "sf_invalidate"),
              (M.REQ_READ_ONCE, first, "snp_valid"),
              (M.REQ_READ_SHARED, first, "fill"),
              (M.REQ_READ_SHARED, complete, "fill"),
              (M.REQ_READ_UNIQUE, first, "snp_valid"),
              (M.REQ_READ_UNIQUE, first, "slc_discard"),
              (M.REQ_READ_UNIQUE, complete, "slc_to_lb"),
              (M.REQ_READ_UNIQUE, complete, "slc_discard"),
              (M.REQ_MAKE_UNIQUE, first, "snp_valid"),
              (M.REQ_MAKE_UNIQUE, first, "slc_discard"),
              (M.REQ_CLEAN_UNIQUE, first, "snp_valid"),
              (M.REQ_CLEAN_UNIQUE, complete, "mem_write"),
              (M.REQ_CLEAN_UNIQUE, complete, "slc_to_lb"),
              (M.REQ_WRITE_UNIQUE_FULL, first, "fill"),
              (M.REQ_WRITE_UNIQUE_FULL, first, "mem_write"),
              (M.REQ_WRITE_UNIQUE_PTL, first, "snp_valid"),
              (M.REQ_WRITE_UNIQUE_PTL, complete, "fill"),
              (M.REQ_WRITE_UNIQUE_PTL, complete, "slc_clean"),
              (M.REQ_WRITE_NO_SNP_FULL, first, "mem_write"),
              (M.REQ_CLEAN_SHARED, first, "slc_clean"),
              (M.REQ_CLEAN_SHARED, first, "snp_valid"),
              (M.REQ_CLEAN_SHARED, complete, "mem_write"),
              (M.REQ_CLEAN_INVALID, first, "slc_to_lb"),
              (M.REQ_CLEAN_INVALID, complete, "mem_write"),
              (M.REQ_MAKE_INVALID, first, "sf_invalidate"),
              (M.REQ_ATOMIC_LOAD, first, "snp_valid"),
              (M.REQ_ATOMIC_LOAD, complete, "fill"),
              (M.REQ_WRITE_UNIQUE_FULL_STASH, complete, "slc_discard"),
              (M.REQ_WRITE_UNIQUE_FULL_STASH, complete, "fill"),
              (M.REQ_WRITE_UNIQUE_FULL_STASH, complete, "sf_invalidate"),
              (0, complete, "mem_write"),
              (0, complete, "fill"),
              (0, first, "slc_to_lb")}
    assert not wanted - bench.outcomes, f"outcomes never seen: {wanted - bench.outcomes}"
    assert bench.excl_ops == {M.EXCL_SET, M.EXCL_CLEAR, M.EXCL_CLEAR_OTHERS, M.EXCL_SET_UNIQUE}, \
        f"monitor requests seen: {bench.excl_ops}"
    check_nru(bench)


@cocotb.test()
async def back_to_back_and_interlock(dut):
    """Distinct sets stream one pass a cycle; same-set passes wait until the older one has left P3."""
    random.seed(3)
    bench = Bench(dut)
    await bench.start()

    def line_in_banks(slc_bank, sf_bank):
        while True:
            line = random.getrandbits(LINE_W)
            if GEO.slc_set(line) % 8 == slc_bank and GEO.sf_set(line) % 16 == sf_bank:
                return line

    stream = [Bench.make_pass(i, line_in_banks(i % 8, i % 16), 1 + i % 4) for i in range(32)]
    same_slc = [Bench.make_pass(32 + i, GEO.slc_line(100, 50 + i), 2) for i in range(4)]
    same_sf = [Bench.make_pass(36 + i, GEO.sf_line(200, 50 + i), 3) for i in range(4)]
    order = stream + same_slc + same_sf
    for p in order:
        bench.busy[p["trk"]] = p["line"]
    bench.drive_env()

    results = []

    async def monitor():
        side = None
        while True:
            await ReadOnly()
            if int(dut.res_valid_o.value):
                results.append((bench.cycle, dict(side, res=RES.unpack(dut.res_o.value))))
            side = bench.sample_side()
            await FallingEdge(dut.clk_i)

    watcher = cocotb.start_soon(monitor())
    accepted = []
    stalls = 0
    queue = list(order)
    waited = 0
    while queue:
        waited += 1
        assert waited < 40 * len(order), "the pipeline stopped taking passes"
        await FallingEdge(dut.clk_i)
        dut.pass_valid_i.value = 1
        dut.pass_i.value = PASS.pack(queue[0])
        await ReadOnly()
        stalls += int(dut.evt_o.value) >> 10 & 1
        if int(dut.pass_ready_o.value):
            p = queue.pop(0)
            accepted.append((bench.cycle, p, bench.model.decide(p, bench.model_env(p))))
    await FallingEdge(dut.clk_i)
    dut.pass_valid_i.value = 0
    await ClockCycles(dut.clk_i, 6)
    watcher.cancel()

    assert len(results) == len(order)
    for (cycle, p, out), (res_cycle, side) in zip(accepted, results):
        assert res_cycle - cycle == 4
        bench.check(p, out, side)
    stream_cycles = [c for c, _, _ in accepted[:len(stream)]]
    assert stream_cycles == list(range(stream_cycles[0], stream_cycles[0] + len(stream))), \
        f"distinct sets did not stream: {stream_cycles}"
    for group in (range(32, 36), range(36, 40)):
        cycles = [c for c, p, _ in accepted if p["trk"] in group]
        gaps = [b - a for a, b in zip(cycles, cycles[1:])]
        assert all(gap == 4 for gap in gaps), f"same-set passes accepted at {cycles}"
    assert stalls > 0


async def fill_sf_set(bench, set_index, count, first_trk=0, src=1):
    """Allocate count lines in one SF set through ReadClean passes, then retire their trackers."""
    lines = []
    for i in range(count):
        line = GEO.sf_line(set_index, 100 + i)
        trk = first_trk + i
        bench.busy[trk] = line
        out = await bench.run_pass(Bench.make_pass(trk, line, src, opcode=M.REQ_READ_CLEAN))
        assert out.replay == M.RPL_NONE
        bench.retire(trk)
        lines.append(line)
    return lines


@cocotb.test()
async def full_sf_set_back_invalidates(dut):
    """A miss in a full SF set takes the NRU victim and sends it to a back-invalidation tracker."""
    bench = Bench(dut)
    await bench.start()
    await fill_sf_set(bench, 321, 16)
    line = GEO.sf_line(321, 900)
    bench.busy[10] = line
    bench.bi_avail = 0
    out = await bench.run_pass(Bench.make_pass(10, line, 4))
    assert out.replay == M.RPL_NO_BI_TRK
    bench.bi_avail = 1
    out = await bench.run_pass(Bench.make_pass(10, line, 4, kind=M.PASS_REPLAY))
    assert out.replay == M.RPL_NONE and out.bi is not None and out.res["bi_issued"] == 1


@cocotb.test()
async def nru_after_an_invalidation(dut):
    """An invalidation can leave every valid entry of an SF set with its NRU bit set. The next
    pass that finds a line of the set then clears every other bit, even though its own bit was
    set already, and bits set after that survive the next allocation."""
    bench = Bench(dut)
    await bench.start()
    set_index = 654
    lines = await fill_sf_set(bench, set_index, 16)
    row = bench.model.sf.row(set_index)

    # Way 0 holds the only clear bit, and MakeInvalid removes its entry
    bench.busy[0] = lines[0]
    out = await bench.run_pass(Bench.make_pass(0, lines[0], IO_NODE, opcode=M.REQ_MAKE_INVALID,
                                               has_lb=1))
    assert out.sf_update is not None and out.sf_update[0] == 0 and not out.sf_update[1]["valid"]
    bench.retire(0)
    assert all(row[way]["nru"] for way in range(1, 16))

    # A hit on way 5 clears the rest, and a hit on way 1 sets its bit again
    for trk, way in ((1, 5), (2, 1)):
        bench.busy[trk] = lines[way]
        out = await bench.run_pass(Bench.make_pass(trk, lines[way], 2, opcode=M.REQ_READ_CLEAN))
        assert out.replay == M.RPL_NONE and out.res["sf_way"] == way
        bench.retire(trk)
    assert [way for way in range(16) if row[way]["nru"]] == [1, 5]

    # The free way is taken, which leaves ways 2 to 4 as the oldest
    fresh = GEO.sf_line(set_index, 800)
    bench.busy[3] = fresh
    out = await bench.run_pass(Bench.make_pass(3, fresh, 3, opcode=M.REQ_READ_UNIQUE))
    assert out.replay == M.RPL_NONE and out.res["sf_way"] == 0
    bench.retire(3)

    newer = GEO.sf_line(set_index, 801)
    bench.busy[4] = newer
    out = await bench.run_pass(Bench.make_pass(4, newer, 3, opcode=M.REQ_READ_CLEAN))
    assert out.replay == M.RPL_NONE and out.bi is not None and out.res["sf_way"] == 2
    bench.retire(4)
    check_nru(bench)


@cocotb.test()
async def set_lock_livelock(dut):
    """Two head trackers on different lines miss in one full SF set before either had its pass.

    The first pass takes an unlocked victim and locks its way, the second then takes another.
    With one way left unlocked, the second replays until the first retires. A victim whose line
    a waiting tracker holds in the hazard CAM makes the pass replay, and it succeeds once that
    tracker's own pass has locked the way.
    """
    bench = Bench(dut)
    await bench.start()
    lines = await fill_sf_set(bench, 77, 16)
    line_a, line_b = GEO.sf_line(77, 500), GEO.sf_line(77, 501)
    bench.busy[20], bench.busy[21] = line_a, line_b
    out_a = await bench.run_pass(Bench.make_pass(20, line_a, 5))
    out_b = await bench.run_pass(Bench.make_pass(21, line_b, 6))
    assert out_a.replay == M.RPL_NONE and out_b.replay == M.RPL_NONE
    assert out_a.res["sf_way"] != out_b.res["sf_way"]
    bench.retire(20)
    bench.retire(21)

    # Every way but one locked by other trackers
    for way in range(16):
        bench.locks[30 + way] = dict(slc_valid=0, slc_set=0, slc_way=0, sf_valid=1,
                                     sf_set=77, sf_way=way)
    free_way = 9
    bench.locks[30 + free_way]["sf_valid"] = 0
    line_c, line_d = GEO.sf_line(77, 600), GEO.sf_line(77, 601)
    bench.busy[22], bench.busy[23] = line_c, line_d
    out_c = await bench.run_pass(Bench.make_pass(22, line_c, 5))
    assert out_c.replay == M.RPL_NONE and out_c.res["sf_way"] == free_way
    out_d = await bench.run_pass(Bench.make_pass(23, line_d, 6))
    assert out_d.replay == M.RPL_WAYS_LOCKED
    bench.retire(22)
    out_d = await bench.run_pass(Bench.make_pass(23, line_d, 6, kind=M.PASS_REPLAY))
    assert out_d.replay == M.RPL_NONE and out_d.res["sf_way"] == free_way
    bench.retire(23)
    for way in range(16):
        bench.retire(30 + way)

    # Victim held by a waiting tracker: replay, then that tracker's hit locks the way
    line_e = GEO.sf_line(77, 700)
    bench.busy[24] = line_e
    env = bench.model_env(Bench.make_pass(24, line_e, 5))
    full, none, victim_way = bench.model.sf.victim(line_e, env["sf_lock"])
    victim_line = bench.model.sf.victim_line(line_e, victim_way)
    bench.busy[25] = victim_line
    out_e = await bench.run_pass(Bench.make_pass(24, line_e, 5))
    assert out_e.replay == M.RPL_VICTIM_BUSY
    out_v = await bench.run_pass(Bench.make_pass(25, victim_line, 7))
    assert out_v.replay == M.RPL_NONE and out_v.res["sf_way"] == victim_way
    out_e = await bench.run_pass(Bench.make_pass(24, line_e, 5, kind=M.PASS_REPLAY))
    assert out_e.replay == M.RPL_NONE and out_e.res["sf_way"] != victim_way


@cocotb.test()
async def rrip_victims(dut):
    """Instruction fills into one SLC set, hits on half of them, then fills that age the rest."""
    bench = Bench(dut, instr_alloc_en=1)
    bench.apply_cfg()
    await bench.start()
    set_index = 1234 % P["SLC_SETS"]
    trk = 0
    for tag in range(16):
        line = GEO.slc_line(set_index, 10 + tag)
        bench.busy[trk] = line
        out = await bench.instr_fill(trk, line, 1)
        assert out.res["fill"] == 1 and out.res["slc_way"] == tag
        bench.retire(trk)
    for tag in range(0, 16, 2):
        line = GEO.slc_line(set_index, 10 + tag)
        bench.busy[trk] = line
        out = await bench.run_pass(Bench.make_pass(trk, line, 1))
        assert out.res["dsrc"] == M.DSRC_SLC
        bench.retire(trk)
    ways = []
    for tag in range(40, 46):
        line = GEO.slc_line(set_index, tag)
        bench.busy[trk] = line
        out = await bench.instr_fill(trk, line, 3)
        ways.append(out.res["slc_way"])
        bench.retire(trk)
    assert ways == [1, 3, 5, 7, 9, 11], f"victims {ways}"


@cocotb.test()
async def scrub_and_flush(dut):
    """Scrub reports valid unlocked ways; flush invalidates clean unlocked ways of its group."""
    bench = Bench(dut, instr_alloc_en=1)
    bench.apply_cfg()
    await bench.start()
    set_index = 77
    for tag in range(6):
        line = GEO.slc_line(set_index, 10 + tag)
        bench.busy[0] = line
        await bench.instr_fill(0, line, 1)
        bench.retire(0)
    bench.locks[5] = dict(slc_valid=1, slc_set=set_index, slc_way=2, sf_valid=0, sf_set=0,
                          sf_way=0)
    bench.drive_env()

    async def maintenance(valid, set_sig, ready, done, extra=None):
        await FallingEdge(dut.clk_i)
        valid.value = 1
        set_sig.value = set_index
        if extra:
            extra()
        while True:
            await ReadOnly()
            if int(ready.value):
                break
            await FallingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        valid.value = 0
        while True:
            await ReadOnly()
            if int(done.value):
                return
            await FallingEdge(dut.clk_i)

    await maintenance(dut.scrub_valid_i, dut.scrub_set_i, dut.scrub_ready_o, dut.scrub_res_valid_o)
    assert int(dut.scrub_res_ways_o.value) == 0b111011

    def group0():
        dut.flush_grp_i.value = 0

    wholes = []
    for _ in range(4):
        await maintenance(dut.flush_valid_i, dut.flush_set_i, dut.flush_ready_o,
                          dut.flush_done_valid_o, group0)
        wholes.append(int(dut.flush_done_whole_o.value))
    assert wholes == [0, 0, 0, 0], "way 2 is locked, so the group is never whole"
    await FallingEdge(dut.clk_i)
    bench.retire(5)
    bench.drive_env()
    await maintenance(dut.flush_valid_i, dut.flush_set_i, dut.flush_ready_o,
                      dut.flush_done_valid_o, group0)
    assert int(dut.flush_done_whole_o.value) == 1
    await FallingEdge(dut.clk_i)
    await maintenance(dut.scrub_valid_i, dut.scrub_set_i, dut.scrub_ready_o, dut.scrub_res_valid_o)
    assert int(dut.scrub_res_ways_o.value) == 0b110000


async def flush_pass(bench, set_index, group):
    """One flush pass; returns what P3 reported: whole, flush request, clean way dropped."""
    dut = bench.dut
    await FallingEdge(dut.clk_i)
    bench.drive_env()
    dut.flush_valid_i.value = 1
    dut.flush_set_i.value = set_index
    dut.flush_grp_i.value = group
    while True:
        await ReadOnly()
        if int(dut.flush_ready_o.value):
            break
        await FallingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    dut.flush_valid_i.value = 0
    while True:
        await ReadOnly()
        if int(dut.flush_done_valid_o.value):
            break
        await FallingEdge(dut.clk_i)
    request = TALLOC.unpack(dut.bi_req_o.value) if int(dut.bi_req_valid_o.value) else None
    dropped = int(dut.part_dec_valid_o.value)
    return int(dut.flush_done_whole_o.value), request, dropped


@cocotb.test()
async def flush_hands_dirty_lines_to_trackers(dut):
    """A flush pass asks for a flush tracker for one dirty unlocked way of its group, unless the
    line already has a tracker or no tracker is free; clean ways are dropped in place."""
    bench = Bench(dut, instr_alloc_en=1)
    bench.apply_cfg()
    await bench.start()
    set_index = 91
    clean = [GEO.slc_line(set_index, 20 + tag) for tag in range(2)]
    dirty = GEO.slc_line(set_index, 40)
    for line in clean:
        bench.busy[0] = line
        await bench.instr_fill(0, line, 1)
        bench.retire(0)
    # The dirty line is set up without the reference model, so that the test does not depend on
    # which pass of a copy-back places its line: a read, then the copy-back with its data
    await bench.issue(Bench.make_pass(0, dirty, 2))
    res = await bench.issue(Bench.make_pass(0, dirty, 2, opcode=M.REQ_WRITE_BACK_FULL, has_lb=1,
                                            data_in_lb=1, data_dirty=1))
    if res["complete_pass"]:
        res = await bench.issue(Bench.make_pass(0, dirty, 2, opcode=M.REQ_WRITE_BACK_FULL,
                                                kind=M.PASS_COMPLETE, has_lb=1, data_in_lb=1,
                                                data_dirty=1))
    assert res["replay"] == M.RPL_NONE and res["fill"] and res["slc_way"] == 2, \
        f"the copy-back did not place the dirty line in way 2: {res}"

    whole, request, dropped = await flush_pass(bench, set_index, 0)
    assert not whole and dropped, "clean way 0 is dropped and the set is not whole"
    assert request is not None, "no flush tracker asked for the dirty way"
    assert request["kind"] == 2 and request["cls"] == 12
    req = REQ.unpack(request["req"])
    assert req["addr"] == dirty << 6, f"flush of {req['addr']:#x}, dirty line {dirty << 6:#x}"
    assert request["bi_presence"] == 0 and request["bi_unique"] == 0

    # The tracker is now busy on the line, so the next pass does not ask again
    bench.busy[62] = dirty
    whole, request, dropped = await flush_pass(bench, set_index, 0)
    assert not whole and dropped and request is None

    # No tracker free: nothing is asked and the walk must come back
    bench.retire(62)
    bench.bi_avail = 0
    whole, request, dropped = await flush_pass(bench, set_index, 0)
    assert not whole and not dropped and request is None
    bench.bi_avail = 1

    # Its pass locks the way, which a flush pass then leaves alone
    bench.busy[62] = dirty
    bench.locks[62] = dict(slc_valid=1, slc_set=set_index, slc_way=2, sf_valid=0, sf_set=0,
                           sf_way=0)
    whole, request, dropped = await flush_pass(bench, set_index, 0)
    assert not whole and not dropped and request is None

    # A group with nothing of its own is whole, whatever the other groups hold
    whole, request, dropped = await flush_pass(bench, set_index, 1)
    assert whole and not dropped and request is None


async def scrub_pass(bench, set_index, off=0):
    dut = bench.dut
    await FallingEdge(dut.clk_i)
    bench.drive_env()
    dut.grp_off_i.value = off
    dut.scrub_valid_i.value = 1
    dut.scrub_set_i.value = set_index
    while True:
        await ReadOnly()
        if int(dut.scrub_ready_o.value):
            break
        await FallingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    dut.scrub_valid_i.value = 0
    while True:
        await ReadOnly()
        if int(dut.scrub_res_valid_o.value):
            return int(dut.scrub_res_ways_o.value)
        await FallingEdge(dut.clk_i)


@cocotb.test()
async def scrub_skips_locked_ways_and_groups_off(dut):
    """A scrub step names every valid way of its set but locked ways and ways of groups that are off."""
    bench = Bench(dut, instr_alloc_en=1)
    bench.apply_cfg()
    await bench.start()
    set_index = 301
    for tag in range(8):
        line = GEO.slc_line(set_index, 60 + tag)
        bench.busy[0] = line
        await bench.instr_fill(0, line, 1)
        bench.retire(0)
    bench.locks[9] = dict(slc_valid=1, slc_set=set_index, slc_way=5, sf_valid=0, sf_set=0,
                          sf_way=0)
    assert await scrub_pass(bench, set_index) == 0b11011111
    assert await scrub_pass(bench, set_index, off=0b0001) == 0b11010000
    assert await scrub_pass(bench, set_index, off=0b0010) == 0b00001111
    bench.retire(9)
    assert await scrub_pass(bench, set_index) == 0b11111111


@cocotb.test()
async def pipelined_bursts_against_model(dut):
    """Bursts of back-to-back passes on crowded sets: interlock, forwarding and results in order.

    Locks and busy lines stay fixed during a burst and are brought up to date between bursts, so
    the model can take the passes one by one in the order the pipeline accepted them.
    """
    random.seed(int(cocotb.RANDOM_SEED) + 17)
    bench = Bench(dut, dmt_en=1, dct_en=1, instr_alloc_en=1)
    bench.apply_cfg()
    await bench.start()
    pool = line_pool()
    results = []

    async def monitor():
        side = None
        while True:
            await ReadOnly()
            if int(dut.res_valid_o.value):
                results.append((bench.cycle, dict(side, res=RES.unpack(dut.res_o.value))))
            side = bench.sample_side()
            await FallingEdge(dut.clk_i)

    watcher = cocotb.start_soon(monitor())
    pending = []
    done = []
    stalls = passes = 0
    for burst in range(60):
        for trk in list(done):
            if random.random() < 0.6:
                done.remove(trk)
                bench.retire(trk)

        # Build a burst of distinct trackers and lines
        burst_passes = []
        lines = set()
        for kind, p in list(pending):
            if len(burst_passes) < 8 and p["line"] not in lines:
                pending.remove((kind, p))
                burst_passes.append(p)
                lines.add(p["line"])
        free = [t for t in range(60) if bench.busy[t] is None]
        random.shuffle(free)
        for trk in free[:random.randrange(10, 30)]:
            idle = [line for line in pool if line not in bench.busy and line not in lines]
            line = random.choice(idle)
            bench.busy[trk] = line
            lines.add(line)
            opcode = random.choices(OPCODES, weights=OPCODE_WEIGHTS)[0]
            src = random.choice((1, 2, 3, 9))

            # A burst is predicted before any of it is checked, so a missing NRU update cannot be
            # taken back before the next pass of its set. Copy-backs therefore come from a cluster
            # in the SF entry here, and the single-pass test covers the others.
            hit, _, entry = bench.model.sf.lookup(line)
            if CLASS_OF[opcode] == M.CLS_COPY_BACK and hit and not (entry["presence"] >> src) & 1:
                src = (entry["presence"] & -entry["presence"]).bit_length() - 1
            burst_passes.append(new_pass(trk, line, src, opcode, 1))
        bench.bi_avail = int(random.random() < 0.8)
        bench.wbq_full = int(random.random() < 0.1)
        await FallingEdge(dut.clk_i)
        bench.drive_env()

        accepted = []
        queue = list(burst_passes)
        results.clear()
        waited = 0
        while queue:
            waited += 1
            assert waited < 40 * len(burst_passes), "the pipeline stopped taking passes"
            await FallingEdge(dut.clk_i)
            dut.pass_valid_i.value = 1
            dut.pass_i.value = PASS.pack(queue[0])
            await ReadOnly()
            stalls += (int(dut.evt_o.value) >> 10) & 1
            if int(dut.pass_ready_o.value):
                p = queue.pop(0)
                env = bench.model_env(p)
                accepted.append((bench.cycle, p, bench.predict(p, env)))
        await FallingEdge(dut.clk_i)
        dut.pass_valid_i.value = 0
        await ClockCycles(dut.clk_i, 5)
        await FallingEdge(dut.clk_i)

        assert len(results) == len(accepted)
        for (cycle, p, out), (res_cycle, side) in zip(accepted, results):
            assert res_cycle - cycle == 4
            bench.verify(p, out, side)
            passes += 1
            if out.replay != M.RPL_NONE:
                kind = M.PASS_COMPLETE if p["kind"] == M.PASS_COMPLETE else M.PASS_REPLAY
                pending.append(("again", dict(p, kind=kind)))
                continue
            res = out.res
            bench.locks[p["trk"]].update(slc_valid=res["slc_lock"], slc_set=res["slc_set"],
                                         slc_way=res["slc_way"], sf_valid=res["sf_lock"],
                                         sf_set=res["sf_set"], sf_way=res["sf_way"])
            after = follow_up(p, out) if p["kind"] != M.PASS_COMPLETE else None
            if after is not None:
                pending.append(("complete", after))
            else:
                done.append(p["trk"])
    watcher.cancel()
    dut._log.info("%d passes checked, %d cycles held by the interlock", passes, stalls)
    check_nru(bench)
    assert passes > 800 and stalls > 0


@cocotb.test()
async def maintenance_minimum_rate(dut):
    """Under a steady stream of tracker passes a scrub waits at most about FLUSH_RATE cycles."""
    bench = Bench(dut)
    await bench.start()
    rate = 6
    bench.apply_cfg(flush_min_rate=rate)
    random.seed(9)

    def line_in_banks(slc_bank, sf_bank):
        while True:
            line = random.getrandbits(LINE_W)
            if GEO.slc_set(line) % 8 == slc_bank and GEO.sf_set(line) % 16 == sf_bank:
                return line

    stream = [Bench.make_pass(i % 60, line_in_banks(i % 8, i % 16), 1, opcode=M.REQ_READ_ONCE)
              for i in range(120)]
    waits = []
    waiting = 0
    dut.scrub_set_i.value = 5
    while stream:
        await FallingEdge(dut.clk_i)
        dut.pass_valid_i.value = 1
        dut.pass_i.value = PASS.pack(stream[0])
        dut.scrub_valid_i.value = 1
        await ReadOnly()
        if int(dut.pass_ready_o.value):
            stream.pop(0)
        if int(dut.scrub_ready_o.value):
            waits.append(waiting)
            waiting = 0
        else:
            waiting += 1
    await FallingEdge(dut.clk_i)
    dut.pass_valid_i.value = 0
    # The scrub request is held until it is taken
    while True:
        await ReadOnly()
        if int(dut.scrub_ready_o.value):
            break
        await FallingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    dut.scrub_valid_i.value = 0
    await ClockCycles(dut.clk_i, 5)
    assert len(waits) >= 10, f"scrub granted {len(waits)} times"
    assert max(waits) <= rate + 3, f"scrub waited {max(waits)} cycles"


@cocotb.test()
async def reset_in_mid_traffic(dut):
    """A reset during a burst empties both arrays; no pass is taken until they are initialized."""
    random.seed(21)
    bench = Bench(dut, instr_alloc_en=1)
    bench.apply_cfg()
    await bench.start()
    lines = [GEO.slc_line(40 + i, 7) for i in range(12)]
    for trk, line in enumerate(lines):
        bench.busy[trk] = line
    bench.drive_env()
    for trk, line in enumerate(lines[:6]):
        await bench.instr_fill(trk, line, 1)

    # Reset while passes stream in
    stream = [Bench.make_pass(6 + i, line, 2, instr=1) for i, line in enumerate(lines[6:])]
    for p in stream[:3]:
        await FallingEdge(dut.clk_i)
        dut.pass_valid_i.value = 1
        dut.pass_i.value = PASS.pack(p)
    dut.rst_ni.value = 0
    await FallingEdge(dut.clk_i)
    dut.pass_valid_i.value = 0
    await ClockCycles(dut.clk_i, 2)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1

    # From the first cycle after reset, a waiting pass is refused until initialization is done
    dut.pass_valid_i.value = 1
    dut.pass_i.value = PASS.pack(stream[3])
    refused = 0
    while True:
        await ReadOnly()
        if int(dut.pass_ready_o.value):
            break
        assert not int(dut.init_done_o.value)
        refused += 1
        await FallingEdge(dut.clk_i)
    assert refused >= P["SF_SETS"] // P["SF_BANKS"]
    await FallingEdge(dut.clk_i)
    dut.pass_valid_i.value = 0
    await ClockCycles(dut.clk_i, 4)

    # Every earlier line is gone: the model starts empty again
    bench.model = M.PipeModel(GEO, 1, 1, 1)
    for trk in range(N_TRK):
        bench.retire(trk)
    for trk, line in enumerate(lines):
        if line == stream[3]["line"]:
            continue
        bench.busy[trk] = line
        out = await bench.run_pass(Bench.make_pass(trk, line, 3))
        assert out.res["slc_hit"] == 0 and out.res["snp_valid"] == 0
        bench.retire(trk)


@cocotb.test()
async def fill_replays_when_its_group_closes_after_p2(dut):
    """Group 0 closes while an instruction fill's completing pass is between its victim choice (P2)
    and its decision (P3). The pass replays and allocates nothing, and run again it takes a way of
    an open group."""
    await fill_replay_on_close(dut, by_request=False)


@cocotb.test()
async def fill_replays_when_a_power_down_is_written_after_p2(dut):
    """As above, but the group closes by its OFF_REQ bit in the configuration alone, in the cycle it
    is written and before the power controller shows the group closed."""
    await fill_replay_on_close(dut, by_request=True)


async def fill_replay_on_close(dut, by_request):
    bench = Bench(dut, instr_alloc_en=1)
    bench.apply_cfg()
    await bench.start()
    line = GEO.slc_line(321, 5)
    bench.busy[0] = line
    first = await bench.run_pass(Bench.make_pass(0, line, 1, instr=1))
    assert first.replay == M.RPL_NONE and first.res["fill"] == 1 and first.res["slc_lock"] == 0, \
        f"deciding pass {first.res}"
    fill = Bench.make_pass(0, line, 1, **FILL_PASS)

    # With every group open the victim is way 0, in group 0
    expected = bench.model.slc.victim(line, ALL_WAYS)[0]
    assert expected == 0

    bench.drive_env()
    await FallingEdge(dut.clk_i)
    dut.pass_valid_i.value = 1
    dut.pass_i.value = PASS.pack(fill)
    for _ in range(INIT_CYCLES):
        await ReadOnly()
        if int(dut.pass_ready_o.value):
            break
        await FallingEdge(dut.clk_i)
    else:
        raise AssertionError("the completing pass was never taken")
    accepted = bench.cycle

    # Taken at the next edge: P1, then P2 with the group open, then P3 with it closed
    await FallingEdge(dut.clk_i)
    dut.pass_valid_i.value = 0
    await FallingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    if by_request:
        bench.apply_cfg(waygrp_off_req=1)
    else:
        dut.grp_closed_i.value = 1
    allocated = False
    for _ in range(4):
        await ReadOnly()
        allocated = allocated or bool(int(dut.wbq_alloc_valid_o.value)) or \
            bool(int(dut.part_inc_valid_o.value)) or bool(int(dut.sf_upd_valid_o.value))
        if int(dut.res_valid_o.value):
            break
        await FallingEdge(dut.clk_i)
    else:
        raise AssertionError("no result for the completing pass")
    assert bench.cycle - accepted == 4, f"result {bench.cycle - accepted} cycles after the pass"
    res = RES.unpack(dut.res_o.value)
    assert res["replay"] == M.RPL_VICTIM_BUSY, f"result {res}, expected a victim-busy replay"
    assert res["fill"] == 0 and res["slc_lock"] == 0, f"the replayed pass kept a way: {res}"
    assert not allocated, "the replayed pass still allocated"
    await FallingEdge(dut.clk_i)

    # Run again with group 0 closed, checked against the model
    bench.closed = 1
    again = await bench.run_pass(fill)
    assert again.replay == M.RPL_NONE and again.res["fill"] == 1 and again.res["slc_way"] == 4, \
        f"second try {again.res}"


@cocotb.test()
async def exclusive_check_sees_the_monitor_set_just_before(dut):
    """Cluster 3 sends an exclusive ReadShared of line A and, in the next cycle, an exclusive
    CleanUnique of line B that its monitor held. The ReadShared moves the monitor to A in P3 while
    the CleanUnique is in P2, so the CleanUnique must fail its check. Alone, it passes."""
    bench = Bench(dut)
    bench.apply_cfg()
    await bench.start()
    line_a = GEO.slc_line(40, 3)
    line_b = GEO.slc_line(90, 5)
    assert GEO.sf_set(line_a) != GEO.sf_set(line_b)

    # Cluster 3 holds line B shared, so its CleanUnique can be granted
    bench.busy[0] = line_b
    first = await bench.run_pass(Bench.make_pass(0, line_b, 3))
    assert first.res["grant"] != M.ST_I, f"cluster 3 did not get line B: {first.res}"
    bench.retire(0)

    # Control: the CleanUnique alone, with the monitor matching, passes
    bench.excl_pass = 1
    bench.busy[1] = line_b
    alone = await bench.run_pass(Bench.make_pass(1, line_b, 3, opcode=M.REQ_CLEAN_UNIQUE, excl=1))
    assert alone.res["resp_err"] == M.ERR_EXOK, f"the CleanUnique alone failed: {alone.res}"
    bench.retire(1)

    # Back to back: the ReadShared in P3 sets the monitor of cluster 3 while the CleanUnique is in P2
    bench.busy[2] = line_a
    bench.busy[3] = line_b
    passes = [Bench.make_pass(2, line_a, 3, excl=1),
              Bench.make_pass(3, line_b, 3, opcode=M.REQ_CLEAN_UNIQUE, excl=1)]
    bench.drive_env()
    results = {}
    sets = []
    await FallingEdge(dut.clk_i)
    for cycle in range(40):
        dut.pass_valid_i.value = int(bool(passes))
        if passes:
            dut.pass_i.value = PASS.pack(passes[0])
        await ReadOnly()
        if passes and int(dut.pass_ready_o.value):
            taken = passes.pop(0)
            assert taken["trk"] == 2 or cycle_taken + 1 == bench.cycle, "the passes were not back to back"
            cycle_taken = bench.cycle
        if int(dut.excl_valid_o.value):
            sets.append((int(dut.excl_op_o.value), int(dut.excl_cluster_o.value)))
        if int(dut.res_valid_o.value):
            res = RES.unpack(dut.res_o.value)
            results[res["trk"]] = res
        if len(results) == 2:
            break
        await FallingEdge(dut.clk_i)
    assert len(results) == 2, f"results {results}"
    assert any(op in (M.EXCL_SET, M.EXCL_SET_UNIQUE) and cluster == 3 for op, cluster in sets), \
        f"the ReadShared set no monitor of cluster 3: {sets}"
    assert results[3]["resp_err"] != M.ERR_EXOK and results[3]["grant"] == M.ST_SC, \
        f"the CleanUnique passed against a monitor that had moved: {results[3]}"
