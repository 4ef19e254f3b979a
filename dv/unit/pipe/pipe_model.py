"""Reference model of the tag pipeline's arrays and read decisions, from the protocol decisions."""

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
ERR_OK, ERR_EXOK = 0, 1
SNP_SHARED, SNP_ONCE, SNP_UNIQUE, SNP_CLEAN_INVALID, SNP_MAKE_INVALID = 0x1, 0x3, 0x4, 0x6, 0x7
SNP_SHARED_FWD, SNP_UNIQUE_FWD = 0x8, 0x9
DSRC_NONE, DSRC_SLC, DSRC_MEM_DMT, DSRC_MEM_NODE, DSRC_SNOOP = 0, 1, 2, 3, 4
RPL_NONE, RPL_WAYS_LOCKED, RPL_VICTIM_BUSY, RPL_WBQ_HIT, RPL_WBQ_FULL, RPL_NO_BI_TRK, RPL_NO_LB = range(7)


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
        self.excl_set = False
        self.excl_clear = False
        self.slc_change = None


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

    def decide(self, p, env):
        """p: pass fields; env: locks, partition, groups, searches, resources. Applies the changes."""
        out = Outcome()
        geo = self.geo
        line = p["line"]
        slc_set, sf_set = geo.slc_set(line), geo.sf_set(line)
        res = dict(trk=p["trk"], kind=p["kind"], replay=RPL_NONE, slc_set=slc_set, sf_set=sf_set,
                   slc_lock=0, slc_way=0, sf_lock=0, sf_way=0, slc_hit=0, slc_dirty=0,
                   snp_valid=0, snp_op=0, snp_targets=0, snp_fwd=0, dsrc=DSRC_NONE,
                   dsrc_fallback=DSRC_NONE, grant=ST_I, resp_err=ERR_OK, fill=0,
                   evict_dirty=0, wbq_idx=env["wbq_idx"], mem_write=0, complete_pass=0,
                   bi_issued=0)
        is_cluster = p["src_id"] < N_CLUSTER
        mine = (1 << p["src_id"]) if is_cluster else 0
        slc_hit, slc_way = self.slc.lookup(line)
        slc_row = self.slc.row(slc_set)
        sf_hit, sf_way, sf_entry = self.sf.lookup(line)
        cands = self.slc.candidates(line, env["way_mask"], env["at_limit"], p["part_id"],
                                    env["slc_lock"], env["shut_groups"])
        vic_way, aged = self.slc.victim(line, cands)
        need_sf_alloc = need_slc_victim = need_wbq = wbq_victim = False
        slc_change = None

        complete = p["kind"] == PASS_COMPLETE
        others = (sf_entry["presence"] & ~mine) if sf_hit else 0
        unique_other = sf_hit and sf_entry["unique_flag"] and others != 0
        shared_other = others != 0 and not unique_other
        mem_src = DSRC_MEM_DMT if self.dmt_en else DSRC_MEM_NODE
        home_src = DSRC_SLC if slc_hit else mem_src
        read_coherent = p["cls"] == CLS_READ and is_cluster
        read_once = p["cls"] == CLS_READ_ONCE or \
            (p["cls"] in (CLS_READ, CLS_READ_UNIQUE) and not is_cluster)
        keep = None
        sf_remove = sf_touch = False
        own_sf = discard = drop = sf_clear = False
        present = sf_entry["presence"] if sf_hit else 0
        if complete:
            own = env["own_lock"]
            res.update(slc_lock=own["slc_valid"], slc_way=own["slc_way"],
                       sf_lock=own["sf_valid"], sf_way=own["sf_way"])
        res["slc_hit"] = int(slc_hit)
        res["slc_dirty"] = int(slc_hit and slc_row[slc_way]["dirty"])

        if read_coherent and not complete:
            res["grant"] = ST_SC
            res["resp_err"] = ERR_EXOK if p["excl"] else ERR_OK
            out.excl_set = bool(p["excl"])
            if slc_hit:
                res.update(slc_lock=1, slc_way=slc_way)
            if unique_other:
                fwd = self.dct_en and not p["excl"] and bin(others).count("1") == 1
                res.update(snp_valid=1, snp_targets=others, snp_fwd=int(fwd),
                           snp_op=SNP_SHARED_FWD if fwd else SNP_SHARED, dsrc=DSRC_SNOOP,
                           dsrc_fallback=home_src, complete_pass=1)
            elif slc_hit:
                res["dsrc"] = DSRC_SLC
                if slc_row[slc_way]["rrip"] != 0:
                    slc_change = ("touch", slc_way)
            elif p["instr"] and self.instr_alloc_en:
                # Instruction fill: through a line buffer, SC because the SLC keeps a copy. The
                # way is taken by the completing pass once the data is in.
                res["dsrc"] = DSRC_MEM_NODE
                res["fill"] = 1
            else:
                res["dsrc"] = mem_src
                if not shared_other and p["opcode"] == REQ_READ_SHARED:
                    res["grant"] = ST_UC
            need_sf_alloc = not sf_hit
            way = sf_way if sf_hit else self.sf.victim(line, env["sf_lock"])[2]
            res.update(sf_lock=1, sf_way=way if way is not None else 0)
            out.sf_update = (way, dict(valid=1, tag=geo.sf_tag(line), presence=others | mine,
                                       unique_flag=int(res["grant"] == ST_UC), nru=1))
            # A UC grant clears the other clusters' monitors on the line
            out.excl_clear = res["grant"] == ST_UC
        elif read_coherent:
            if p["data_in_lb"] and p["data_dirty"]:
                keep = "dirty"
            elif p["data_in_lb"] and p.get("fill_unplaced"):
                keep = "clean"
        elif read_once and not complete:
            sf_touch = True
            if slc_hit:
                res.update(slc_lock=1, slc_way=slc_way)
            if sf_hit:
                res.update(sf_lock=1, sf_way=sf_way)
            if unique_other:
                res.update(snp_valid=1, snp_targets=others, snp_op=SNP_ONCE, dsrc=DSRC_SNOOP,
                           dsrc_fallback=home_src)
            else:
                res["dsrc"] = home_src
                if slc_hit and slc_row[slc_way]["rrip"] != 0:
                    slc_change = ("touch", slc_way)
        elif p["cls"] == CLS_READ_NOSNP and not complete:
            if slc_hit:
                res.update(slc_lock=1, slc_way=slc_way)
                if slc_row[slc_way]["rrip"] != 0:
                    slc_change = ("touch", slc_way)
            res["dsrc"] = home_src
        elif p["cls"] == CLS_DATALESS and is_cluster:
            present = sf_hit and bool(sf_entry["presence"] & mine)
            slc_dirty = slc_hit and slc_row[slc_way]["dirty"]
            if p["opcode"] == REQ_MAKE_UNIQUE and not complete:
                res.update(grant=ST_UC, snp_valid=int(others != 0), snp_op=SNP_MAKE_INVALID,
                           snp_targets=others)
                out.excl_clear = True
                discard = slc_hit
                own_sf = True
            elif p["opcode"] == REQ_CLEAN_UNIQUE and not complete:
                if not present:
                    res["grant"] = ST_I
                elif p["excl"] and not env["excl_pass"]:
                    res["grant"] = ST_SC
                else:
                    res.update(grant=ST_UC, resp_err=ERR_EXOK if p["excl"] else ERR_OK,
                               snp_valid=int(others != 0), snp_op=SNP_CLEAN_INVALID,
                               snp_targets=others,
                               complete_pass=int(others != 0 or bool(slc_dirty)))
                    if slc_hit:
                        res.update(slc_lock=1, slc_way=slc_way)
                    discard = slc_hit and not slc_dirty
                    out.excl_clear = True
                    own_sf = True
            elif p["opcode"] == REQ_CLEAN_UNIQUE:
                if p["data_in_lb"] and p["data_dirty"]:
                    res["mem_write"] = 1
                    need_wbq = True
                    discard = slc_hit
                else:
                    drop = slc_hit
        elif p["cls"] == CLS_READ_UNIQUE and is_cluster:
            slc_dirty = slc_hit and slc_row[slc_way]["dirty"]
            if not complete:
                res["grant"] = ST_UD if slc_dirty else ST_UC
                if slc_hit:
                    res.update(slc_lock=1, slc_way=slc_way)
                out.excl_clear = True
                own_sf = True
                if not others:
                    res["dsrc"] = home_src
                    discard = slc_hit
                else:
                    fwd = self.dct_en and unique_other and bin(others).count("1") == 1
                    res.update(snp_valid=1, snp_targets=others, snp_fwd=int(fwd),
                               snp_op=SNP_UNIQUE_FWD if fwd else SNP_UNIQUE, dsrc=DSRC_SNOOP,
                               dsrc_fallback=home_src, complete_pass=int(bool(slc_dirty)))
                    discard = slc_hit and not slc_dirty
            elif slc_hit:
                if p["data_in_lb"]:
                    drop = True
                else:
                    discard = True
        elif p["cls"] in (CLS_WRITE_UNIQUE, CLS_WRITE_NOSNP):
            if not complete:
                res["complete_pass"] = 1
                if slc_hit:
                    res.update(slc_lock=1, slc_way=slc_way)
                out.excl_clear = True
                if p["cls"] == CLS_WRITE_UNIQUE:
                    res.update(snp_valid=int(present != 0), snp_targets=present,
                               snp_op=SNP_MAKE_INVALID if p["opcode"] == REQ_WRITE_UNIQUE_FULL
                               else SNP_CLEAN_INVALID)
                    sf_clear = True
            elif p["data_in_lb"]:
                if slc_hit:
                    res.update(fill=1, slc_lock=1, slc_way=slc_way)
                    if not slc_row[slc_way]["dirty"]:
                        slc_change = ("dirty", slc_way)
                else:
                    res["mem_write"] = 1
                    need_wbq = True
        elif p["cls"] == CLS_CMO:
            slc_dirty = slc_hit and slc_row[slc_way]["dirty"]
            if p["opcode"] == REQ_MAKE_INVALID and not complete:
                res.update(snp_valid=int(present != 0), snp_op=SNP_MAKE_INVALID,
                           snp_targets=present)
                sf_clear = True
                discard = slc_hit
            elif p["opcode"] == REQ_CLEAN_INVALID and not complete:
                res.update(snp_valid=int(present != 0), snp_op=SNP_CLEAN_INVALID,
                           snp_targets=present,
                           complete_pass=int(present != 0 or bool(slc_dirty)))
                if slc_hit:
                    res.update(slc_lock=1, slc_way=slc_way)
                sf_clear = True
                discard = slc_hit and not slc_dirty
            elif p["opcode"] == REQ_CLEAN_INVALID:
                if p["data_in_lb"] and p["data_dirty"]:
                    res["mem_write"] = 1
                    need_wbq = True
                    discard = slc_hit
                else:
                    drop = slc_hit
        elif p["cls"] == CLS_ATOMIC:
            home_node = DSRC_SLC if slc_hit else DSRC_MEM_NODE
            if not complete:
                res.update(snp_valid=int(present != 0), snp_op=SNP_UNIQUE, snp_targets=present,
                           dsrc=DSRC_SNOOP if present else home_node, dsrc_fallback=home_node,
                           complete_pass=1)
                if slc_hit:
                    res.update(slc_lock=1, slc_way=slc_way)
                out.excl_clear = True
                sf_clear = True
            elif p["data_in_lb"]:
                keep = "dirty"
        elif p["cls"] == CLS_EVICT and not complete:
            sf_remove = sf_touch = is_cluster
        elif p["cls"] == CLS_COPY_BACK and is_cluster:
            if not complete:
                res["complete_pass"] = 1
            elif p["data_in_lb"]:
                if p["opcode"] == REQ_WRITE_BACK_PTL:
                    keep = "partial"
                else:
                    keep = "dirty" if p["data_dirty"] else "clean"
                sf_remove = is_cluster and p["opcode"] != REQ_WRITE_CLEAN_FULL
        elif p["cls"] == CLS_BACK_INV and complete:
            if p["data_in_lb"] and p["data_dirty"]:
                res["mem_write"] = 1
                need_wbq = True

        if sf_clear and sf_hit:
            res.update(sf_lock=1, sf_way=sf_way)
            out.sf_update = (sf_way, SfModel.empty())
        if own_sf:
            need_sf_alloc = not sf_hit
            way = sf_way if sf_hit else self.sf.victim(line, env["sf_lock"])[2]
            res.update(sf_lock=1, sf_way=way if way is not None else 0)
            out.sf_update = (way, dict(valid=1, tag=geo.sf_tag(line), presence=mine,
                                       unique_flag=1, nru=1))
        if drop:
            discard = True
            res.update(fill=1, evict_dirty=1, slc_lock=1, slc_way=slc_way)
            need_wbq = True
        if discard:
            slc_change = ("discard", slc_way)
            out.part_dec = slc_row[slc_way]["part_id"]
        if sf_remove and sf_hit and sf_entry["presence"] & mine:
            res.update(sf_lock=1, sf_way=sf_way)
            if others:
                entry = dict(sf_entry, presence=others, unique_flag=0, nru=1)
            else:
                entry = SfModel.empty()
            out.sf_update = (sf_way, entry)
        elif sf_touch and sf_hit and not sf_entry["nru"]:
            # Finding the line marks its entry used
            res.update(sf_lock=1, sf_way=sf_way)
            out.sf_update = (sf_way, dict(sf_entry, nru=1))

        def allocate(dirty):
            nonlocal need_slc_victim, need_wbq, wbq_victim, slc_change
            res.update(fill=1, slc_lock=1, slc_way=vic_way)
            victim = slc_row[vic_way]
            out.part_inc = p["part_id"]
            slc_change = ("fill", vic_way, dirty, aged)
            if victim["valid"]:
                need_slc_victim = True
                out.part_dec = victim["part_id"]
                if victim["dirty"]:
                    res["evict_dirty"] = 1
                    need_wbq = wbq_victim = True

        if keep in ("dirty", "partial"):
            if slc_hit:
                res.update(fill=1, slc_lock=1, slc_way=slc_way)
                if not slc_row[slc_way]["dirty"]:
                    slc_change = ("dirty", slc_way)
            elif vic_way is not None and keep == "dirty":
                allocate(dirty=1)
            else:
                res["mem_write"] = 1
                need_wbq = True
        elif keep == "clean":
            if slc_hit:
                res.update(fill=int(not slc_row[slc_way]["dirty"]), slc_lock=1, slc_way=slc_way)
            elif vic_way is not None:
                allocate(dirty=0)

        # Replay causes, first match wins
        sf_full = need_sf_alloc and self.sf.victim(line, env["sf_lock"])[0]
        sf_none = sf_full and self.sf.victim(line, env["sf_lock"])[1]
        sf_vic_line = None
        if sf_full and not sf_none:
            sf_vic_line = self.sf.victim_line(line, self.sf.victim(line, env["sf_lock"])[2])
        slc_vic_line = geo.slc_line(slc_set, slc_row[vic_way]["tag"]) if need_slc_victim else None
        busy = env["busy_lines"]
        replay = RPL_NONE
        if not complete and p["cls"] != CLS_EVICT and line in env["wbq_lines"]:
            replay = RPL_WBQ_HIT
        elif sf_none:
            replay = RPL_WAYS_LOCKED
        elif (sf_vic_line is not None and sf_vic_line in busy) or \
                (slc_vic_line is not None and slc_vic_line in busy):
            replay = RPL_VICTIM_BUSY
        elif need_wbq and not p["has_lb"]:
            replay = RPL_NO_LB
        elif need_wbq and env["wbq_full"]:
            replay = RPL_WBQ_FULL
        elif sf_full and not env["bi_avail"]:
            replay = RPL_NO_BI_TRK

        if replay != RPL_NONE:
            out.replay = replay
            out.res = {k: 0 for k in res}
            out.res.update(trk=p["trk"], kind=p["kind"], replay=replay)
            out.sf_update = None
            out.part_inc = out.part_dec = None
            out.excl_set = out.excl_clear = False
            return out

        if sf_full:
            vic = self.sf.row(sf_set)[out.sf_update[0]]
            out.bi = dict(line=sf_vic_line, presence=vic["presence"], unique=vic["unique_flag"])
            res["bi_issued"] = 1
        if need_wbq:
            if wbq_victim:
                out.wbq = dict(line=slc_vic_line, lb=p["lb"],
                               part_id=slc_row[vic_way]["part_id"])
            else:
                part = slc_row[slc_way]["part_id"] if slc_hit else p["part_id"]
                out.wbq = dict(line=line, lb=p["lb"], part_id=part)
        out.res = res
        out.slc_change = slc_change

        # Apply
        if out.sf_update is not None:
            self.sf.update(line, *out.sf_update)
        if slc_change is not None:
            if slc_change[0] == "touch":
                slc_row[slc_change[1]]["rrip"] = 0
            elif slc_change[0] == "dirty":
                slc_row[slc_change[1]]["dirty"] = 1
            elif slc_change[0] == "discard":
                slc_row[slc_change[1]]["valid"] = 0
            else:
                _, way, dirty, rrip = slc_change
                for w in range(SLC_WAYS):
                    slc_row[w]["rrip"] = rrip[w]
                slc_row[way] = dict(valid=1, dirty=dirty, tag=geo.slc_tag(line),
                                    part_id=p["part_id"], rrip=2)
        return out
