"""Unit model of the tag pipeline: its arrays and the decision of every pass."""

LINE_W = 42
SLC_WAYS = 16
SF_WAYS = 16
N_CLUSTER = 32
WAYS_PER_GRP = 4

# Encodings from the shared package
CLS_READ, CLS_READ_ONCE, CLS_READ_NOSNP, CLS_READ_UNIQUE = 0, 1, 2, 3
CLS_DATALESS, CLS_EVICT, CLS_COPY_BACK, CLS_BACK_INV = 4, 5, 6, 11
CLS_WRITE_UNIQUE, CLS_WRITE_NOSNP, CLS_CMO, CLS_ATOMIC = 7, 8, 9, 10
PASS_FIRST, PASS_COMPLETE, PASS_REPLAY = 0, 1, 2
REQ_READ_SHARED, REQ_READ_CLEAN, REQ_READ_ONCE, REQ_READ_NO_SNP = 0x01, 0x02, 0x03, 0x04
REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE, REQ_MAKE_UNIQUE = 0x05, 0x09, 0x0A
REQ_EVICT, REQ_WRITE_EVICT_FULL, REQ_WRITE_CLEAN_FULL = 0x0B, 0x0C, 0x0D
REQ_WRITE_BACK_FULL, REQ_WRITE_BACK_PTL = 0x0E, 0x0F
REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_PTL = 0x10, 0x11
REQ_WRITE_NO_SNP_FULL, REQ_WRITE_NO_SNP_PTL = 0x14, 0x15
REQ_CLEAN_SHARED, REQ_CLEAN_INVALID, REQ_MAKE_INVALID = 0x06, 0x07, 0x08
REQ_ATOMIC_STORE, REQ_ATOMIC_LOAD, REQ_ATOMIC_SWAP, REQ_ATOMIC_COMPARE = 0x18, 0x19, 0x1A, 0x1B
ST_I, ST_SC, ST_UC, ST_UD = 0, 1, 2, 3
ERR_OK, ERR_EXOK, ERR_NDERR = 0, 1, 3
SNP_SHARED, SNP_ONCE, SNP_UNIQUE, SNP_CLEAN_SHARED = 0x1, 0x3, 0x4, 0x5
SNP_CLEAN_INVALID, SNP_MAKE_INVALID = 0x6, 0x7
SNP_SHARED_FWD, SNP_UNIQUE_FWD = 0x8, 0x9
DSRC_NONE, DSRC_SLC, DSRC_MEM_DMT, DSRC_MEM_NODE, DSRC_SNOOP = 0, 1, 2, 3, 4
RPL_NONE, RPL_WAYS_LOCKED, RPL_VICTIM_BUSY, RPL_WBQ_HIT, RPL_WBQ_FULL, RPL_NO_BI_TRK, RPL_NO_LB, \
    RPL_DEMOTED = range(8)
EXCL_SET, EXCL_CHECK, EXCL_CLEAR, EXCL_CLEAR_OTHERS, EXCL_SET_UNIQUE = range(5)
CLS_FLUSH = 12
REQ_WRITE_UNIQUE_FULL_STASH, REQ_WRITE_UNIQUE_PTL_STASH = 0x12, 0x13
STASHES = (REQ_WRITE_UNIQUE_FULL_STASH, REQ_WRITE_UNIQUE_PTL_STASH)
FULL_WRITES = (REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_FULL_STASH, REQ_WRITE_NO_SNP_FULL)


def fold(line, width):
    """XOR of consecutive width-bit chunks of the line address."""
    acc = 0
    while line:
        acc ^= line & ((1 << width) - 1)
        line >>= width
    return acc


class Geometry:
    def __init__(self, slc_sets=2048, sf_sets=4096):
        self.slc_set_w = slc_sets.bit_length() - 1
        self.sf_set_w = sf_sets.bit_length() - 1
        self.slc_sets = slc_sets
        self.sf_sets = sf_sets

    def slc_set(self, line):
        return fold(line, self.slc_set_w)

    def slc_tag(self, line):
        return line >> self.slc_set_w

    def sf_set(self, line):
        return fold(line, self.sf_set_w)

    def sf_tag(self, line):
        return line >> self.sf_set_w

    def slc_line(self, set_index, tag):
        high = tag << self.slc_set_w
        return high | (set_index ^ self.slc_set(high))

    def sf_line(self, set_index, tag):
        high = tag << self.sf_set_w
        return high | (set_index ^ self.sf_set(high))


def lowest(mask):
    """Lowest set bit index of a mask, or None."""
    if not mask:
        return None
    return (mask & -mask).bit_length() - 1


class SfModel:
    """Snoop filter rows: entry = dict(valid, tag, presence, unique_flag, nru)."""

    def __init__(self, geometry):
        self.geo = geometry
        self.rows = {}

    @staticmethod
    def empty():
        return dict(valid=0, tag=0, presence=0, unique_flag=0, nru=0)

    def row(self, set_index):
        return self.rows.setdefault(set_index, [self.empty() for _ in range(SF_WAYS)])

    def lookup(self, line):
        row = self.row(self.geo.sf_set(line))
        tag = self.geo.sf_tag(line)
        for way, entry in enumerate(row):
            if entry["valid"] and entry["tag"] == tag:
                return True, way, dict(entry)
        return False, None, None

    def victim(self, line, lock_mask):
        """(full, none, way): a free way if there is one, else NRU among unlocked ways."""
        set_index = self.geo.sf_set(line)
        row = self.row(set_index)
        free = [w for w in range(SF_WAYS) if not row[w]["valid"]]
        if free:
            return False, False, free[0]
        cands = [w for w in range(SF_WAYS) if not (lock_mask >> w) & 1]
        if not cands:
            return True, True, None
        old = [w for w in cands if not row[w]["nru"]]
        return True, False, (old or cands)[0]

    def victim_line(self, line, way):
        set_index = self.geo.sf_set(line)
        return self.geo.sf_line(set_index, self.row(set_index)[way]["tag"])

    def update(self, line, way, entry):
        row = self.row(self.geo.sf_set(line))
        row[way] = dict(entry)
        if entry["valid"] and entry["nru"]:
            self.mark_used(line, way)

    def mark_used(self, line, way):
        """Set the entry's bit, and clear every other one once every valid bit is set."""
        row = self.row(self.geo.sf_set(line))
        row[way]["nru"] = 1
        if all(e["nru"] for e in row if e["valid"]):
            for w in range(SF_WAYS):
                if w != way:
                    row[w]["nru"] = 0


class SlcModel:
    """SLC tag rows: entry = dict(valid, dirty, tag, part_id, rrip)."""

    def __init__(self, geometry):
        self.geo = geometry
        self.rows = {}

    @staticmethod
    def empty():
        return dict(valid=0, dirty=0, tag=0, part_id=0, rrip=0)

    def row(self, set_index):
        return self.rows.setdefault(set_index, [self.empty() for _ in range(SLC_WAYS)])

    def lookup(self, line):
        row = self.row(self.geo.slc_set(line))
        tag = self.geo.slc_tag(line)
        for way, entry in enumerate(row):
            if entry["valid"] and entry["tag"] == tag:
                return True, way
        return False, None

    def candidates(self, line, way_mask, at_limit, part_id, lock_mask, shut_groups):
        row = self.row(self.geo.slc_set(line))
        cands = 0
        for w in range(SLC_WAYS):
            if not (way_mask >> w) & 1 or (lock_mask >> w) & 1:
                continue
            if (shut_groups >> (w // WAYS_PER_GRP)) & 1:
                continue
            if at_limit and not (row[w]["valid"] and row[w]["part_id"] == part_id):
                continue
            cands |= 1 << w
        return cands

    def victim(self, line, cands):
        """Way to fill, and the RRIP values after aging (None when no candidate)."""
        row = self.row(self.geo.slc_set(line))
        if not cands:
            return None, None
        ways = [w for w in range(SLC_WAYS) if (cands >> w) & 1]
        rrip = [e["rrip"] for e in row]
        for w in ways:
            if not row[w]["valid"]:
                return w, rrip
        while not any(rrip[w] == 3 for w in ways):
            for w in ways:
                rrip[w] += 1
        return next(w for w in ways if rrip[w] == 3), rrip


class Outcome:
    """Expected result of one pass and the array changes it makes."""

    def __init__(self):
        self.res = {}
        self.replay = RPL_NONE
        self.sf_update = None
        self.bi = None
        self.wbq = None
        self.part_inc = None
        self.part_dec = None
        self.excl = None
        self.slc_change = None
        self.touch_only = False
        self.sf_used = None
        self.sf_row_before = None
        self.nru_cleared = []


class PassState:
    """What one pass found in the arrays, and the plan it builds up."""

    def __init__(self, model, p, env):
        geo = model.geo
        self.p = p
        self.env = env
        self.line = p["line"]
        self.complete = p["kind"] == PASS_COMPLETE
        self.is_cluster = p["src_id"] < N_CLUSTER
        self.mine = (1 << p["src_id"]) if self.is_cluster else 0
        self.slc_set, self.sf_set = geo.slc_set(self.line), geo.sf_set(self.line)
        self.slc_row = model.slc.row(self.slc_set)
        self.slc_hit, self.slc_way = model.slc.lookup(self.line)
        self.slc_dirty = bool(self.slc_hit and self.slc_row[self.slc_way]["dirty"])
        self.sf_hit, self.sf_way, self.sf_entry = model.sf.lookup(self.line)
        self.present = self.sf_entry["presence"] if self.sf_hit else 0
        self.others = self.present & ~self.mine
        self.unique_other = bool(self.sf_hit and self.sf_entry["unique_flag"] and self.others)
        self.shared_other = self.others != 0 and not self.unique_other
        mem_src = DSRC_MEM_DMT if model.dmt_en else DSRC_MEM_NODE
        self.mem_src = mem_src
        self.home_src = DSRC_SLC if self.slc_hit else mem_src

        self.res = dict(trk=p["trk"], kind=p["kind"], replay=RPL_NONE, slc_set=self.slc_set,
                        sf_set=self.sf_set, slc_lock=0, slc_way=0, sf_lock=0, sf_way=0,
                        slc_hit=int(self.slc_hit), slc_dirty=int(self.slc_dirty), snp_valid=0,
                        snp_op=0, snp_targets=0, snp_fwd=0, dsrc=DSRC_NONE,
                        dsrc_fallback=DSRC_NONE, grant=ST_I, resp_err=ERR_OK, fill=0,
                        evict_dirty=0, wbq_idx=env["wbq_idx"], mem_write=0, complete_pass=0,
                        bi_issued=0, slc_clean=0, slc_to_lb=0)
        if self.complete:
            own = env["own_lock"]
            self.res.update(slc_lock=own["slc_valid"], slc_way=own["slc_way"],
                            sf_lock=own["sf_valid"], sf_way=own["sf_way"])

        # Plan
        self.sf_action = None
        self.slc_change = None
        self.keep = None
        self.drop = False
        self.clean = False
        self.discard = False
        self.own_write = False
        self.excl = None

    def lock_hit(self):
        if self.slc_hit:
            self.res.update(slc_lock=1, slc_way=self.slc_way)

    def snoop(self, op, targets, fwd=False):
        if targets:
            self.res.update(snp_valid=1, snp_op=op, snp_targets=targets, snp_fwd=int(fwd))

    def set_dirty(self, value):
        """Give the hit line's dirty bit a value; the tag is written only when it changes."""
        if self.slc_row[self.slc_way]["dirty"] != value:
            self.slc_change = ("dirty", self.slc_way, value)
            self.res["slc_clean"] = int(not value)

    def restore_dirty(self, value):
        """Put back the dirty bit a deciding pass found; a clean value is written even when the
        bit is already clear."""
        self.set_dirty(value)
        if not value:
            self.res["slc_clean"] = 1

    def clear_others(self):
        """Every monitor on the line but a cluster requester's own."""
        if self.is_cluster:
            self.excl = (EXCL_CLEAR_OTHERS, self.p["src_id"])
        else:
            self.excl = (EXCL_CLEAR, None)


class PipeModel:
    def __init__(self, geometry, dmt_en=1, dct_en=1, instr_alloc_en=0):
        self.geo = geometry
        self.sf = SfModel(geometry)
        self.slc = SlcModel(geometry)
        self.dmt_en = dmt_en
        self.dct_en = dct_en
        self.instr_alloc_en = instr_alloc_en

    def sf_state(self, src_id, line):
        """Label of the SF state as the requester sees it."""
        hit, _, entry = self.sf.lookup(line)
        mine = 1 << src_id if src_id < N_CLUSTER else 0
        if not hit:
            return "miss"
        others = entry["presence"] & ~mine
        if entry["unique_flag"] and others:
            return "unique_other"
        if others:
            return "shared_other"
        if entry["unique_flag"]:
            return "unique_self"
        if entry["presence"]:
            return "self_only"
        return "empty"

    # Reads
    def _read(self, s):
        p, res = s.p, s.res
        if s.complete:
            if p["data_in_lb"] and p["data_dirty"]:
                s.keep = "dirty"
            elif p["data_in_lb"] and p["fill_unplaced"]:
                # The fill's way is chosen here, with the tables of this cycle
                s.keep = "clean"
            return
        res["grant"] = ST_SC
        if p["excl"]:
            res["resp_err"] = ERR_EXOK
        s.lock_hit()
        if s.unique_other:
            fwd = bool(self.dct_en and not p["excl"])
            s.snoop(SNP_SHARED_FWD if fwd else SNP_SHARED, s.others, fwd)
            res.update(dsrc=DSRC_SNOOP, dsrc_fallback=s.home_src, complete_pass=1)
        elif s.slc_hit:
            res["dsrc"] = DSRC_SLC
            if s.slc_row[s.slc_way]["rrip"] != 0:
                s.slc_change = ("touch", s.slc_way)
        elif p["instr"] and self.instr_alloc_en:
            # Through a line buffer and never by DMT, and SC because the SLC keeps a copy. No way
            # is taken until the completing pass, once the data is in.
            res.update(dsrc=DSRC_MEM_NODE, fill=1)
        else:
            res["dsrc"] = s.mem_src
            if not s.shared_other and p["opcode"] == REQ_READ_SHARED:
                res["grant"] = ST_UC
        unique = int(res["grant"] == ST_UC)
        s.sf_action = ("write", s.others | s.mine, unique)
        if unique:
            s.excl = (EXCL_SET_UNIQUE if p["excl"] else EXCL_CLEAR_OTHERS, p["src_id"])
        elif p["excl"]:
            s.excl = (EXCL_SET, p["src_id"])

    def _read_once(self, s):
        if s.complete:
            return
        res = s.res
        s.sf_action = ("touch",)
        s.lock_hit()
        if s.sf_hit:
            res.update(sf_lock=1, sf_way=s.sf_way)
        if s.unique_other:
            s.snoop(SNP_ONCE, s.others)
            res.update(dsrc=DSRC_SNOOP, dsrc_fallback=s.home_src)
        else:
            res["dsrc"] = s.home_src
            if s.slc_hit and s.slc_row[s.slc_way]["rrip"] != 0:
                s.slc_change = ("touch", s.slc_way)

    def _read_no_snp(self, s):
        if s.complete:
            return
        s.lock_hit()
        if s.slc_hit and s.slc_row[s.slc_way]["rrip"] != 0:
            s.slc_change = ("touch", s.slc_way)
        s.res["dsrc"] = s.home_src

    def _read_unique(self, s):
        p, res = s.p, s.res
        if s.complete:
            if s.slc_hit:
                s.lock_hit()
                # The SLC line is older than data a snoop brought or a holder forwarded
                if p["data_in_lb"] or p["data_fwded"]:
                    s.drop = True
                else:
                    s.discard = True
            return
        res["grant"] = ST_UD if s.slc_dirty else ST_UC
        s.lock_hit()
        s.clear_others()
        s.sf_action = ("write", s.mine, 1)
        if not s.others:
            res["dsrc"] = s.home_src
            s.discard = s.slc_hit
            return
        fwd = bool(self.dct_en and s.unique_other)
        s.snoop(SNP_UNIQUE_FWD if fwd else SNP_UNIQUE, s.others, fwd)
        res.update(dsrc=DSRC_SNOOP, dsrc_fallback=s.home_src, complete_pass=int(s.slc_dirty))
        s.discard = s.slc_hit and not s.slc_dirty

    # Dataless requests
    def _dataless(self, s):
        p, res = s.p, s.res
        mine_present = bool(s.present & s.mine)
        if p["opcode"] == REQ_MAKE_UNIQUE:
            if s.complete:
                return
            res["grant"] = ST_UC
            s.snoop(SNP_MAKE_INVALID, s.others)
            s.clear_others()
            s.discard = s.slc_hit
            s.sf_action = ("write", s.mine, 1)
            return
        if s.complete:
            if p["data_in_lb"] and p["data_dirty"]:
                s.own_write = True
                s.discard = s.slc_hit
            else:
                s.drop = True
            return
        if not mine_present:
            res["grant"] = ST_I
            s.sf_action = ("touch",)
        elif p["excl"] and not s.env["excl_pass"]:
            res["grant"] = ST_SC
            s.sf_action = ("touch",)
        else:
            res.update(grant=ST_UC, resp_err=ERR_EXOK if p["excl"] else ERR_OK,
                       complete_pass=int(s.slc_dirty))
            s.snoop(SNP_CLEAN_INVALID, s.others)
            s.lock_hit()
            s.discard = s.slc_hit and not s.slc_dirty
            s.excl = (EXCL_CLEAR, None)
            s.sf_action = ("write", s.mine, 1)

    def _evict(self, s):
        if not s.complete:
            s.sf_action = ("remove", s.mine)

    # Copy-backs
    def _copy_back(self, s):
        p, res = s.p, s.res
        op = p["opcode"]
        implied = 0 if op == REQ_WRITE_EVICT_FULL else 1
        if not s.complete:
            s.sf_action = ("touch",) if op == REQ_WRITE_CLEAN_FULL else ("remove", s.mine)
            if op == REQ_WRITE_BACK_PTL:
                # The hit way stays locked for the merge of the completing pass
                s.lock_hit()
                res["complete_pass"] = 1
                return
            s.keep = "dirty" if implied else "clean"
            return

        valid = p["data_in_lb"]
        dirty = int(bool(p["data_dirty"]))
        if op == REQ_WRITE_BACK_PTL:
            if valid:
                s.keep = "partial"
            return
        if not s.slc_hit:
            # No way was found: only data that turned out dirty still has to reach memory
            if valid and dirty and not implied:
                s.own_write = True
            return
        s.lock_hit()
        if not valid:
            if p["prior_hit"]:
                s.restore_dirty(p["prior_dirty"])
            else:
                s.discard = True
            return
        res["fill"] = int(not p["data_placed"])
        if dirty:
            s.set_dirty(1)
        else:
            s.restore_dirty(p["prior_dirty"] if p["prior_hit"] else 0)

    # Writes
    def _write(self, s):
        p, res = s.p, s.res
        op = p["opcode"]
        stash = op in STASHES
        unique = p["cls"] == CLS_WRITE_UNIQUE
        if stash:
            self._stash(s)
            return
        if s.complete:
            # WriteDataCancel: only dirty snoop data is written
            if s.slc_hit:
                s.lock_hit()
                if p["data_in_lb"] and p["data_dirty"]:
                    res["fill"] = 1
                    s.set_dirty(1)
                elif p["prior_hit"]:
                    s.restore_dirty(p["prior_dirty"])
            return
        s.clear_others()
        if unique:
            s.snoop(SNP_MAKE_INVALID if op in FULL_WRITES else SNP_CLEAN_INVALID, s.present)
            s.sf_action = ("invalidate",)
        if s.slc_hit:
            s.lock_hit()
            res["fill"] = 1
            s.set_dirty(1)
        else:
            s.own_write = True

    def _stash(self, s):
        p, res = s.p, s.res
        target = 1 << p["stash_target"]
        if s.complete:
            if p["stash_accepted"]:
                if s.slc_hit:
                    s.lock_hit()
                    s.discard = True
                return
            if p["data_in_lb"]:
                s.keep = "dirty"
            s.sf_action = ("remove", target)
            return
        s.snoop(SNP_MAKE_INVALID if p["opcode"] in FULL_WRITES else SNP_CLEAN_INVALID, s.present)
        s.sf_action = ("write", target, 1)
        s.excl = (EXCL_CLEAR, None)
        s.lock_hit()
        res["complete_pass"] = 1

    # Cache maintenance
    def _cmo(self, s):
        p, res = s.p, s.res
        op = p["opcode"]
        dirty_data = p["data_in_lb"] and p["data_dirty"]
        if op == REQ_MAKE_INVALID:
            if not s.complete:
                s.snoop(SNP_MAKE_INVALID, s.present)
                s.sf_action = ("invalidate",)
                s.discard = s.slc_hit
            return
        if op == REQ_CLEAN_SHARED:
            if s.complete:
                s.lock_hit()
                if dirty_data:
                    s.own_write = True
                    if s.slc_hit:
                        # The holder's data is newer than the SLC copy, which stays clean
                        res["fill"] = 1
                        s.clean = s.slc_dirty
                elif s.slc_dirty:
                    s.clean = True
                return
            targets = s.present if (s.sf_hit and s.sf_entry["unique_flag"]) else 0
            s.snoop(SNP_CLEAN_SHARED, targets)
            s.sf_action = ("touch",)
            s.lock_hit()
            # A dirty SLC line goes to memory at once, also with snoops out. A tracker whose snoop
            # brings dirty data asks for the completing pass itself.
            if s.slc_dirty:
                s.clean = True
            return
        # CleanInvalid
        if s.complete:
            if dirty_data:
                s.own_write = True
                if s.slc_hit:
                    s.lock_hit()
                    s.discard = True
            else:
                s.drop = True
            return
        s.snoop(SNP_CLEAN_INVALID, s.present)
        s.sf_action = ("invalidate",)
        if s.present:
            res["complete_pass"] = int(s.slc_dirty)
            s.lock_hit()
            s.discard = s.slc_hit and not s.slc_dirty
        else:
            s.drop = True

    def _atomic(self, s):
        p, res = s.p, s.res
        if s.complete:
            if p["data_in_lb"]:
                s.keep = "dirty"
            return
        if not p["atomic_legal"]:
            res["resp_err"] = ERR_NDERR
            return
        home = DSRC_SLC if s.slc_hit else DSRC_MEM_NODE
        s.snoop(SNP_UNIQUE, s.present)
        res.update(dsrc=DSRC_SNOOP if s.present else home, dsrc_fallback=home, complete_pass=1)
        s.lock_hit()
        s.clear_others()
        s.sf_action = ("invalidate",)

    def _back_inv(self, s):
        # Dirty data goes into an SLC copy of the victim line, else to memory
        if s.complete and s.p["data_in_lb"] and s.p["data_dirty"]:
            s.keep = "back_inv"

    def _flush(self, s):
        if not s.complete:
            s.drop = True

    HANDLERS = {CLS_READ: "_read", CLS_READ_ONCE: "_read_once", CLS_READ_NOSNP: "_read_no_snp",
                CLS_READ_UNIQUE: "_read_unique", CLS_DATALESS: "_dataless", CLS_EVICT: "_evict",
                CLS_COPY_BACK: "_copy_back", CLS_WRITE_UNIQUE: "_write",
                CLS_WRITE_NOSNP: "_write", CLS_CMO: "_cmo", CLS_ATOMIC: "_atomic",
                CLS_BACK_INV: "_back_inv", CLS_FLUSH: "_flush"}

    def decide(self, p, env):
        """p: pass fields; env: locks, partition, groups, searches, resources. Applies the changes."""
        p = dict(dict(prior_hit=0, prior_dirty=0, data_placed=0, data_fwded=0, fill_unplaced=0,
                      atomic_legal=0, stash_target=0, stash_accepted=0), **p)
        geo = self.geo
        s = PassState(self, p, env)
        res = s.res
        line = s.line
        cls = p["cls"]

        # Requests from I/O requesters: reads are served as ReadOnce
        if cls in (CLS_READ, CLS_READ_UNIQUE) and not s.is_cluster:
            cls = CLS_READ_ONCE
        cluster_only = (CLS_READ, CLS_READ_UNIQUE, CLS_DATALESS, CLS_EVICT, CLS_COPY_BACK)
        if cls in self.HANDLERS and (s.is_cluster or cls not in cluster_only):
            getattr(self, self.HANDLERS[cls])(s)

        out = Outcome()
        slc_row, slc_way = s.slc_row, s.slc_way
        cands = self.slc.candidates(line, env["way_mask"], env["at_limit"], p["part_id"],
                                    env["slc_lock"], env["shut_groups"])
        vic_way, aged = self.slc.victim(line, cands)
        # A completing pass takes no victim whose line a live tracker holds, and keeps the data
        # as if there were no candidate
        if s.complete and vic_way is not None and slc_row[vic_way]["valid"] and \
                geo.slc_line(s.slc_set, slc_row[vic_way]["tag"]) in env["busy_lines"]:
            vic_way, aged = None, None
        need_sf_alloc = need_slc_victim = wbq_victim = False
        own_wbq = s.own_write
        if s.own_write:
            res["mem_write"] = 1

        # SLC line given up, written to memory first if dirty
        if s.drop and s.slc_hit:
            s.lock_hit()
            if s.slc_dirty:
                res.update(slc_to_lb=1, mem_write=1)
                own_wbq = True
            s.discard = True
        if s.clean and s.slc_hit:
            res.update(slc_clean=1, slc_to_lb=int(not res["fill"]), mem_write=1)
            own_wbq = True
            s.slc_change = ("dirty", slc_way, 0)
        if s.discard and s.slc_hit:
            s.slc_change = ("discard", slc_way)
            out.part_dec = slc_row[slc_way]["part_id"]

        def allocate(dirty):
            nonlocal need_slc_victim, wbq_victim
            res.update(fill=1, slc_lock=1, slc_way=vic_way)
            victim = slc_row[vic_way]
            out.part_inc = p["part_id"]
            s.slc_change = ("fill", vic_way, dirty, aged)
            if victim["valid"]:
                need_slc_victim = True
                out.part_dec = victim["part_id"]
                if victim["dirty"]:
                    res["evict_dirty"] = 1
                    wbq_victim = True

        # Data the node keeps
        if s.keep in ("dirty", "partial", "back_inv"):
            if s.slc_hit:
                # A partial line is merged over the SLC line, which is read into the buffer
                res.update(fill=1, slc_lock=1, slc_way=slc_way, slc_to_lb=int(s.keep == "partial"))
                s.set_dirty(1)
            elif vic_way is not None and s.keep == "dirty":
                allocate(dirty=1)
            else:
                res["mem_write"] = 1
                own_wbq = True
        elif s.keep == "clean":
            if s.slc_hit:
                res.update(fill=int(not s.slc_dirty), slc_lock=1, slc_way=slc_way)
            elif vic_way is not None:
                allocate(dirty=0)

        # Snoop filter
        action = s.sf_action
        if action is not None and action[0] == "write":
            need_sf_alloc = not s.sf_hit
            way = s.sf_way if s.sf_hit else self.sf.victim(line, env["sf_lock"])[2]
            res.update(sf_lock=1, sf_way=way if way is not None else 0)
            out.sf_update = (way, dict(valid=1, tag=geo.sf_tag(line), presence=action[1],
                                       unique_flag=action[2], nru=1))
        elif action is not None and action[0] == "invalidate":
            if s.sf_hit:
                res.update(sf_lock=1, sf_way=s.sf_way)
                out.sf_update = (s.sf_way, SfModel.empty())
        elif action is not None and action[0] == "remove" and s.sf_hit and s.present & action[1]:
            res.update(sf_lock=1, sf_way=s.sf_way)
            rest = s.present & ~action[1]
            entry = dict(s.sf_entry, presence=rest, unique_flag=0, nru=1) if rest \
                else SfModel.empty()
            out.sf_update = (s.sf_way, entry)
        elif action is not None and s.sf_hit:
            # Finding the line locks its entry and marks it used, also where the pass leaves the
            # entry as it stands
            res.update(sf_lock=1, sf_way=s.sf_way)
            if not s.sf_entry["nru"]:
                out.sf_update = (s.sf_way, dict(s.sf_entry, nru=1))
                out.touch_only = cls not in (CLS_READ_ONCE, CLS_EVICT, CLS_CMO)
            elif all(e["nru"] for e in self.sf.row(s.sf_set) if e["valid"]):
                # The bit is set already, but an invalidation left every valid bit of the set
                # on, so the pass writes its entry as it stands to clear the others
                out.sf_used = s.sf_way


        out.sf_row_before = [dict(entry) for entry in self.sf.row(s.sf_set)]

        # Replay causes, first match wins
        need_wbq = own_wbq or wbq_victim
        sf_full, sf_none, sf_vic = self.sf.victim(line, env["sf_lock"]) if need_sf_alloc \
            else (False, False, None)
        sf_vic_line = self.sf.victim_line(line, sf_vic) if sf_full and not sf_none else None
        slc_vic_line = geo.slc_line(s.slc_set, slc_row[vic_way]["tag"]) if need_slc_victim \
            else None
        busy = env["busy_lines"]
        replay = RPL_NONE
        if env.get("demoted"):
            replay = RPL_DEMOTED
        elif (not s.complete or (cls == CLS_BACK_INV and p["data_in_lb"] and p["data_dirty"])) \
                and cls != CLS_EVICT and line in env["wbq_lines"]:
            replay = RPL_WBQ_HIT
        elif sf_none:
            replay = RPL_WAYS_LOCKED
        elif sf_vic_line in busy or slc_vic_line in busy:
            replay = RPL_VICTIM_BUSY
        elif need_wbq and not p["has_lb"]:
            replay = RPL_NO_LB
        elif need_wbq and (env["wbq_full"] if cls == CLS_BACK_INV
                           else env.get("wbq_nearly_full", env["wbq_full"])):
            replay = RPL_WBQ_FULL
        elif sf_full and not env["bi_avail"]:
            replay = RPL_NO_BI_TRK

        if replay != RPL_NONE:
            out.replay = replay
            out.res = {k: 0 for k in res}
            out.res.update(trk=p["trk"], kind=p["kind"], replay=replay)
            out.sf_update = None
            out.sf_used = None
            out.touch_only = False
            out.part_inc = out.part_dec = None
            return out

        if sf_full:
            vic = self.sf.row(s.sf_set)[sf_vic]
            out.bi = dict(line=sf_vic_line, presence=vic["presence"], unique=vic["unique_flag"])
            res["bi_issued"] = 1
        if wbq_victim:
            out.wbq = dict(line=slc_vic_line, lb=p["lb"], part_id=slc_row[vic_way]["part_id"])
        elif own_wbq:
            part = slc_row[slc_way]["part_id"] if s.slc_hit else p["part_id"]
            out.wbq = dict(line=line, lb=p["lb"], part_id=part)
        if s.excl is not None:
            out.excl = (s.excl[0], s.excl[1], line)
        out.res = res
        out.slc_change = s.slc_change

        # Apply
        if out.sf_update is not None or out.sf_used is not None:
            if out.sf_update is not None:
                self.sf.update(line, *out.sf_update)
            else:
                self.sf.mark_used(line, out.sf_used)
            row = self.sf.row(s.sf_set)
            out.nru_cleared = [w for w in range(SF_WAYS)
                               if out.sf_row_before[w]["nru"] and not row[w]["nru"]]
        change = s.slc_change
        if change is not None:
            if change[0] == "touch":
                slc_row[change[1]]["rrip"] = 0
            elif change[0] == "dirty":
                slc_row[change[1]]["dirty"] = change[2]
            elif change[0] == "discard":
                slc_row[change[1]]["valid"] = 0
            else:
                _, way, dirty, rrip = change
                for w in range(SLC_WAYS):
                    slc_row[w]["rrip"] = rrip[w]
                slc_row[way] = dict(valid=1, dirty=dirty, tag=geo.slc_tag(line),
                                    part_id=p["part_id"], rrip=2)
        return out
