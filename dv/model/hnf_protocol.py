"""Requests beyond the read path: ReadOnce, ReadNoSnp, ReadUnique, dataless, copy-backs, writes, CMOs,
atomics and stashing writes, as the protocol tables give them."""

import hnf_atomics
from hnf_model import (ERR_DERR, ERR_EXOK, ERR_NDERR, ERR_OK, ERRK_MEM_ERR, ERRK_PROTOCOL, ERRK_UNMAPPED, LINE_ENABLES, N_CLUSTER,
                       REQ_CODES, ST_I, ST_SC, ST_UC, ST_UD, HomeModel, ModelError, PassReplays, Plan,
                       BackInvalidation, merge_poison)

COPY_BACKS = ("WriteBackFull", "WriteBackPtl", "WriteCleanFull", "WriteEvictFull")
WRITES = ("WriteUniqueFull", "WriteUniquePtl", "WriteNoSnpFull", "WriteNoSnpPtl")
STASHES = ("WriteUniqueFullStash", "WriteUniquePtlStash")
ATOMICS = ("AtomicStore", "AtomicLoad", "AtomicSwap", "AtomicCompare")
CMOS = ("CleanShared", "CleanInvalid", "MakeInvalid")
LINE_MASK = (1 << 512) - 1


def bits(presence):
    return [c for c in range(N_CLUSTER) if (presence >> c) & 1]


def merge(old, new, byte_enables):
    """The old line with the enabled bytes of the new line."""
    out = old
    for byte in range(64):
        if (byte_enables >> byte) & 1:
            mask = 0xFF << (8 * byte)
            out = (out & ~mask) | (new & mask)
    return out


def atomic_result(opcode, atomic_op, size, addr, old_line, operand_line):
    """New line of a far atomic, or None for an illegal size, alignment or operation."""
    offset = addr & 0x3F
    if opcode == "AtomicCompare":
        if not 1 <= size <= 5:
            return None
        n = 1 << size
        half = n // 2
        if offset % half:
            return None
        window = offset - offset % n
        other = window + (half if offset == window else 0)
        current = (old_line >> (8 * offset)) & ((1 << (8 * half)) - 1)
        compare = (operand_line >> (8 * offset)) & ((1 << (8 * half)) - 1)
        if current != compare:
            return old_line
        swap = (operand_line >> (8 * other)) & ((1 << (8 * half)) - 1)
        mask = ((1 << (8 * half)) - 1) << (8 * offset)
        return (old_line & ~mask) | (swap << (8 * offset))
    if not 0 <= size <= 3:
        return None
    n = 1 << size
    if offset % n:
        return None
    width = 8 * n
    mask_n = (1 << width) - 1
    m = (old_line >> (8 * offset)) & mask_n
    d = (operand_line >> (8 * offset)) & mask_n
    if opcode == "AtomicSwap":
        value = d
    else:
        if atomic_op >= 8:
            return None

        def signed(value):
            return value - (1 << width) if value >> (width - 1) else value

        value = {
            0: (m + d) & mask_n,
            1: m & ~d & mask_n,
            2: m ^ d,
            3: m | d,
            4: m if signed(m) >= signed(d) else d,
            5: m if signed(m) <= signed(d) else d,
            6: max(m, d),
            7: min(m, d),
        }[atomic_op]
    mask = mask_n << (8 * offset)
    return (old_line & ~mask) | (value << (8 * offset))


class ProtocolModel(HomeModel):
    """The reference model with every request of the protocol tables."""

    def decide(self, request, sf_locked=0, slc_locked=0):
        op = request.opcode
        io = request.src >= N_CLUSTER
        if op not in REQ_CODES or op == "LcrdReturn":
            return self._protocol_error(request, 1)
        if request.served != op:
            return self.decide_read_once(request, request.served)
        if io and (op in ("CleanUnique", "MakeUnique", "Evict") or op in COPY_BACKS):
            return self._protocol_error(request, 4)
        if op in ("ReadShared", "ReadClean"):
            plan = self.decide_read(request, sf_locked, slc_locked)
            plan.response = "CompData"
            return plan
        if op in ("ReadOnce", "ReadNoSnp"):
            return self.decide_read_once(request, op)
        if op == "ReadUnique":
            return self.decide_read_unique(request, sf_locked)
        if op in ("CleanUnique", "MakeUnique", "Evict"):
            return self.decide_dataless(request, sf_locked)
        if op in COPY_BACKS:
            return self.decide_copy_back(request, slc_locked)
        if op in WRITES or op in STASHES:
            return self.decide_write(request, sf_locked)
        if op in CMOS:
            return self.decide_cmo(request)
        if op in ATOMICS:
            return hnf_atomics.decide_atomic(self, request)
        raise ModelError(f"no rule for {op}")

    # Shared steps
    def _plan(self, request, response, grant, resp_err=ERR_OK):
        plan = Plan(request)
        plan.response = response
        plan.grant = grant
        plan.resp_err = resp_err
        plan.beat_err = [resp_err, resp_err]
        plan.source = None
        return plan

    def _protocol_error(self, request, code):
        """The request is dropped without an answer."""
        self.record_error(ERRK_PROTOCOL, request.line << 6, code)
        plan = self._plan(request, None, ST_I, ERR_OK)
        plan.protocol_error = code
        plan.done = True
        return plan

    def _sf(self, request):
        sf_set, sf_way = self.sf.lookup(request.line)
        entry = self.sf.row(sf_set)[sf_way] if sf_way is not None else None
        requester_bit = 1 << request.src if request.src < N_CLUSTER else 0
        presence = entry.presence if entry else 0
        others = presence & ~requester_bit
        unique_owner = None
        if entry and entry.unique and others:
            unique_owner = others.bit_length() - 1
        return sf_set, sf_way, entry, requester_bit, others, unique_owner

    def _sf_write(self, plan, request, presence, unique, sf_locked=0, allocate=True):
        """Write the final SF entry of a deciding pass: update, allocate (maybe back-invalidate) or invalidate."""
        sf_set, sf_way = self.sf.lookup(request.line)
        plan.sf_set = sf_set
        plan.sf_pre = self.sf.snapshot(sf_set)
        if presence == 0:
            if sf_way is not None:
                self.sf.invalidate(sf_set, sf_way)
            plan.sf_way = sf_way
            return
        if sf_way is None:
            if not allocate:
                return
            way, evicts = self.sf.new_way(sf_set, sf_locked)
            if way is None:
                raise PassReplays(sf_set, sf_locked)
            if evicts:
                victim = self.sf.row(sf_set)[way]
                plan.back_inv = BackInvalidation(self.sf.line_of(sf_set, way), victim.presence, victim.unique,
                                                 sf_set, way)
                self.events["SF_BACK_INV"] += 1
                self.events["SNP_SENT"] += len(plan.back_inv.targets())
            self.events["SF_ALLOC"] += 1
            sf_way = way
            plan.sf_new = (presence, unique)
        self.sf.write(sf_set, sf_way, request.line, presence, unique)
        self.sf.touch(sf_set, sf_way)
        plan.sf_way = sf_way

    def _sf_touch(self, plan, line):
        """A deciding pass that finds the line in the SF and leaves the entry as it is."""
        sf_set, sf_way = self.sf.lookup(line)
        plan.sf_set = sf_set
        if sf_way is not None:
            plan.sf_way = sf_way
            self.sf.touch(sf_set, sf_way)

    def _snoop(self, plan, op, targets, forward=False):
        plan.snoop_op = op
        plan.snoop_targets = list(targets)
        plan.forward = forward
        self.events["SNP_SENT"] += len(plan.snoop_targets)
        if forward:
            self.events["DCT"] += len(plan.snoop_targets)

    def _slc_hit_event(self, plan, read):
        self.events["SLC_HIT" if plan.slc_hit else "SLC_MISS"] += 1
        if read:
            self.events["SLC_READ_HIT" if plan.slc_hit else "SLC_READ_MISS"] += 1

    def _clear_monitors(self, line, keep=None):
        for cluster, held in list(self.monitors.items()):
            if held == line and cluster != keep:
                del self.monitors[cluster]

    def _drop_slc(self, plan, line, write_dirty=True):
        slc_set, way = self.slc.lookup(line)
        if way is None:
            return
        entry = self.slc.row(slc_set)[way]
        if write_dirty and entry.dirty:
            self.mem_write(line, self.slc.data[(slc_set, way)], self.read_out_poison(slc_set, way, line))
            plan.mem_writes.append(line)
        self.occupancy[entry.part_id] -= 1
        self.slc.invalidate(slc_set, way)
        self.slc_poison.pop((slc_set, way), None)

    def keep_dirty(self, plan, data, poison=0, slc_locked=0, observed_victim=None, base_locked=0):
        self.array_step(plan, lambda locks: self._fill(plan, data, poison, 1, slc_locked, observed_victim,
                                                       base_locked | locks))

    # ReadOnce and ReadNoSnp
    def decide_read_once(self, request, op):
        plan = self._plan(request, "CompData", ST_I)
        plan.mem_node = self.cfg.mem_node(request.addr)
        plan.unmapped = plan.mem_node is None
        plan.slc_set, plan.slc_way = self.slc.lookup(request.line)
        plan.slc_hit = plan.slc_way is not None
        self._slc_hit_event(plan, True)
        memory = "dmt" if self.cfg.dmt_en else "mem_node"
        owner = None
        if op == "ReadOnce":
            _, _, entry, _, _, _ = self._sf(request)
            if entry and entry.unique and entry.presence:
                owner = entry.presence.bit_length() - 1
                if owner == request.src:
                    owner = None
        if op == "ReadOnce":
            self._sf_touch(plan, request.line)
        if owner is not None:
            self._snoop(plan, "SnpOnce", [owner])
            plan.source = "snoop_data"
            plan.fallback = "slc" if plan.slc_hit else memory
        elif plan.slc_hit:
            plan.source = "slc"
            self.slc.hit(plan.slc_set, plan.slc_way)
            self._data_from_slc(plan)
        else:
            plan.source = memory
            if plan.unmapped:
                self._unmapped(plan)
            else:
                self._data_from_memory(plan)
        return plan

    # ReadUnique
    def decide_read_unique(self, request, sf_locked=0):
        plan = self._plan(request, "CompData", ST_UC)
        line = request.line
        plan.mem_node = self.cfg.mem_node(request.addr)
        plan.unmapped = plan.mem_node is None
        plan.slc_set, plan.slc_way = self.slc.lookup(line)
        plan.slc_hit = plan.slc_way is not None
        plan.slc_dirty = plan.slc_hit and self.slc.row(plan.slc_set)[plan.slc_way].dirty
        self._slc_hit_event(plan, True)
        _, _, entry, requester_bit, others, owner = self._sf(request)
        memory = "dmt" if self.cfg.dmt_en else "mem_node"
        plan.fallback = "slc" if plan.slc_hit else memory
        plan.fallback_grant = ST_UD if plan.slc_dirty else ST_UC
        if owner is not None:
            forward = self.cfg.dct_en
            self._snoop(plan, "SnpUniqueFwd" if forward else "SnpUnique", [owner], forward)
            plan.source = "snoop_fwd" if forward else "snoop_unique"
        elif others:
            self._snoop(plan, "SnpUnique", bits(others))
            plan.source = "snoop_unique"
        else:
            plan.grant = plan.fallback_grant
            plan.source = plan.fallback
            if plan.slc_hit:
                self._data_from_slc(plan)
                self._drop_slc(plan, line, write_dirty=False)
            elif plan.unmapped:
                self._unmapped(plan)
            else:
                self._data_from_memory(plan)
        self._sf_write(plan, request, requester_bit, 1, sf_locked)
        self._clear_monitors(line, keep=request.src)
        return plan

    def read_unique_answers(self, plan):
        """After every snoop answer: the data source and grant, and the SLC drop or discard."""
        outcomes = list(plan.outcomes.values())
        line = plan.request.line
        forwarded = [o for o in outcomes if o.forwarded]
        if forwarded:
            plan.source_final = "owner"
            plan.grant = forwarded[0].fwd_state if forwarded[0].fwd_state is not None else ST_UC
            self._drop_slc(plan, line, write_dirty=True)
            return
        dirty = [o for o in outcomes if o.data is not None and o.pass_dirty]
        clean = [o for o in outcomes if o.data is not None and not o.pass_dirty]
        if dirty or clean:
            chosen = (dirty or clean)[0]
            plan.grant = ST_UD if dirty else ST_UC
            plan.data = chosen.data
            plan.poison = chosen.poison
            plan.source_final = "snoop_lb"
            self._drop_slc(plan, line, write_dirty=True)
            return
        plan.grant = plan.fallback_grant
        plan.source_final = plan.fallback
        if plan.slc_hit:
            slc_set, way = self.slc.lookup(line)
            plan.slc_set, plan.slc_way = slc_set, way
            self._data_from_slc(plan)
            self._drop_slc(plan, line, write_dirty=False)
        elif plan.unmapped:
            self._unmapped(plan)
        else:
            self._data_from_memory(plan)

    # CleanUnique, MakeUnique, Evict
    def decide_dataless(self, request, sf_locked=0):
        op = request.opcode
        line = request.line
        _, _, entry, requester_bit, others, _ = self._sf(request)
        present = bool(entry and entry.presence & requester_bit)
        plan = self._plan(request, "Comp", ST_I)
        plan.passes_given = op == "Evict"
        plan.slc_set, plan.slc_way = self.slc.lookup(line)
        plan.slc_hit = plan.slc_way is not None
        self._slc_hit_event(plan, False)
        if op == "Evict":
            if present:
                self._sf_write(plan, request, entry.presence & ~requester_bit, 0, allocate=False)
            else:
                self._sf_touch(plan, line)
            plan.done = True
            return plan
        if op == "CleanUnique":
            if not present or (request.excl and self.monitors.get(request.src) != line):
                plan.grant = ST_SC if present else ST_I
                self._sf_touch(plan, line)
                plan.done = True
                return plan
            self._snoop(plan, "SnpCleanInvalid", bits(others))
            plan.grant = ST_UC
            plan.resp_err = ERR_EXOK if request.excl else ERR_OK
            self._sf_write(plan, request, requester_bit, 1, sf_locked)
            self._drop_slc(plan, line, write_dirty=True)
            self._clear_monitors(line)
            plan.comp_ack = True
            return plan
        # MakeUnique
        self._snoop(plan, "SnpMakeInvalid", bits(others))
        plan.grant = ST_UC
        self._sf_write(plan, request, requester_bit, 1, sf_locked)
        self._drop_slc(plan, line, write_dirty=False)
        self._clear_monitors(line, keep=request.src)
        plan.comp_ack = True
        return plan

    def dirty_answers_to_memory(self, plan):
        for outcome in plan.outcomes.values():
            if outcome.data is not None and outcome.pass_dirty:
                self.mem_write(plan.request.line, outcome.data, outcome.poison)
                plan.mem_writes.append(plan.request.line)

    # Copy-backs
    def decide_copy_back(self, request, slc_locked=0):
        """The deciding pass places the line as if the data will come in the state the request implies."""
        op = request.opcode
        line = request.line
        plan = self._plan(request, "CompDBIDResp", ST_I)
        plan.slc_set, way = self.slc.lookup(line)
        plan.slc_hit = way is not None
        self._slc_hit_event(plan, False)
        plan.implied_dirty = 0 if op == "WriteEvictFull" else 1
        plan.pre_dirty = None

        # R leaves the SF entry, except after WriteCleanFull. An R that already lost the line to a
        # snoop is not in the entry, and the entry is left alone, so a unique holder keeps its flag.
        sf_set, sf_way, entry, requester_bit, _, _ = self._sf(request)
        plan.sf_set, plan.sf_way = sf_set, sf_way
        plan.sf_pre = self.sf.snapshot(sf_set)
        if entry is not None:
            if op != "WriteCleanFull" and entry.presence & requester_bit:
                self._sf_write(plan, request, entry.presence & ~requester_bit, 0, allocate=False)
            else:
                self.sf.touch(sf_set, sf_way)

        if op == "WriteBackPtl":
            plan.slc_way = way
            return plan
        if way is not None:
            slot = self.slc.row(plan.slc_set)[way]
            plan.pre_dirty = slot.dirty
            slot.dirty |= plan.implied_dirty
            plan.slc_way = way
            plan.fill = ("update", plan.slc_set, way, None)
        else:
            self._fill(plan, None, 0, plan.implied_dirty, 0, None, slc_locked)
        return plan

    def copy_back_data(self, plan, data, byte_enables, state, pass_dirty, poison=0, slc_locked=0,
                       observed_victim=None, base_locked=0):
        """The data of a copy-back; returns what it did with it."""
        request = plan.request
        op = request.opcode
        line = request.line
        plan.done = True
        valid = state != ST_I
        dirty = 1 if (state == ST_UD or pass_dirty) else 0

        if op == "WriteBackPtl":
            self.events["PIPE_COMPLETE"] += 1
            if not valid:
                return "ignored"
            slc_set, way = self.slc.lookup(line)
            if way is not None:
                self.slc.data[(slc_set, way)] = merge(self.slc.data[(slc_set, way)], data, byte_enables)
                self.slc_poison[(slc_set, way)] = merge_poison(self.slc_poison.get((slc_set, way), 0), poison,
                                                               byte_enables)
                self.slc.row(slc_set)[way].dirty = 1
                return "merged"
            self._write_memory(plan, line, data, poison, byte_enables)
            return "memory"

        kind, slc_set, way, _ = plan.fill
        slot = self.slc.row(slc_set)[way] if way is not None else None
        if not valid:
            self.events["PIPE_COMPLETE"] += 1
            if kind == "fill":
                self.occupancy[slot.part_id] -= 1
                self.slc.invalidate(slc_set, way)
                self.slc_poison.pop((slc_set, way), None)
            elif kind == "update":
                slot.dirty = plan.pre_dirty
            return "ignored"

        if dirty == plan.implied_dirty:
            if slot is not None:
                if op == "WriteEvictFull" and kind == "update" and slot.dirty:
                    return "kept"
                self.slc.data[(slc_set, way)] = data
                self.slc_poison[(slc_set, way)] = poison
                return "written"
            if dirty:
                self._write_memory(plan, line, data, poison)
                return "memory"
            return "dropped"

        self.events["PIPE_COMPLETE"] += 1
        if dirty:
            if slot is None:
                self._write_memory(plan, line, data, poison)
                return "memory"
            slot.dirty = 1
        else:
            if slot is None:
                return "dropped"
            slot.dirty = plan.pre_dirty if kind == "update" else 0
        self.slc.data[(slc_set, way)] = data
        self.slc_poison[(slc_set, way)] = poison
        return "written"

    def _write_memory(self, plan, line, data, poison=0, byte_enables=LINE_ENABLES):
        """A memory write of the request's own line; NDERR in its answer if the line is unmapped."""
        if self.mem_write(line, data, poison, byte_enables):
            plan.mem_writes.append(line)
        else:
            plan.resp_err = ERR_NDERR

    def _write_partial(self, plan, line, data, byte_enables, poison=0):
        self._write_memory(plan, line, data, poison, byte_enables)

    # WriteUnique, WriteNoSnp and the stashing writes
    def decide_write(self, request, sf_locked=0):
        op = request.opcode
        plan = self._plan(request, "DBIDResp", ST_I)
        line = request.line
        stash = op in STASHES and request.stash_valid and request.stash_nid < N_CLUSTER
        plan.stash_target = request.stash_nid if stash else None
        base = op.replace("Stash", "")
        _, _, entry, _, _, _ = self._sf(request)
        presence = entry.presence if entry else 0
        if base.startswith("WriteUnique"):
            self._snoop(plan, "SnpMakeInvalid" if base == "WriteUniqueFull" else "SnpCleanInvalid", bits(presence))
            if stash:
                self._sf_write(plan, request, 1 << plan.stash_target, 1, sf_locked)
            else:
                self._sf_write(plan, request, 0, 0)
            self._clear_monitors(line, keep=None if stash else request.src)
        else:
            self._clear_monitors(line, keep=request.src)
        plan.partial = base.endswith("Ptl")
        plan.pre_dirty = None
        plan.slc_set, way = self.slc.lookup(line)
        plan.slc_hit = way is not None
        self._slc_hit_event(plan, False)
        if not stash and way is not None:
            slot = self.slc.row(plan.slc_set)[way]
            plan.pre_dirty = slot.dirty
            plan.slc_way = way
            slot.dirty = 1
        return plan

    def write_data(self, plan, data, byte_enables, cancel=False, poison=0, slc_locked=0, observed_victim=None):
        """The write is placed once its snoops are answered and its data is in."""
        request = plan.request
        line = request.line
        dirty_snoop = [o for o in plan.outcomes.values() if o.data is not None and o.pass_dirty]
        if plan.stash_target is not None:
            # An unmapped old line is not merged, so the stash ends as a cancelled one with NDERR
            unmapped = hnf_atomics.stash_reads_memory(self, plan) and self.cfg.mem_node(line << 6) is None
            if unmapped:
                self.record_error(ERRK_UNMAPPED, line << 6, None)
                plan.resp_err = ERR_NDERR
            if cancel or unmapped:
                plan.stash_withheld = True
                if dirty_snoop:
                    self.keep_dirty(plan, dirty_snoop[0].data, dirty_snoop[0].poison, slc_locked, observed_victim)
                hnf_atomics.stash_drop_target(self, plan)
                plan.done = True
                return None
            return self._stash_line(plan, data, byte_enables, dirty_snoop, poison)
        slc_set, way = self.slc.lookup(line)
        plan.done = True

        # A cancelled write takes a completing pass that undoes the dirty bit of the deciding pass
        if cancel:
            self.events["PIPE_COMPLETE"] += 1
            if way is not None and plan.pre_dirty is not None:
                self.slc.row(slc_set)[way].dirty = plan.pre_dirty
            if dirty_snoop:
                if way is not None:
                    self.slc.data[(slc_set, way)] = dirty_snoop[0].data
                    self.slc_poison[(slc_set, way)] = dirty_snoop[0].poison
                    self.slc.row(slc_set)[way].dirty = 1
                else:
                    self._write_memory(plan, line, dirty_snoop[0].data, dirty_snoop[0].poison)
            return None

        if dirty_snoop:
            old, old_poison = dirty_snoop[0].data, dirty_snoop[0].poison
        elif way is not None:
            old, old_poison = self.slc.data[(slc_set, way)], self.slc_poison.get((slc_set, way), 0)
        else:
            old, old_poison = None, 0
        new_poison = merge_poison(old_poison, poison, byte_enables)
        if way is not None:
            self.slc.data[(slc_set, way)] = merge(old, data, byte_enables)
            self.slc_poison[(slc_set, way)] = new_poison
            self.slc.row(slc_set)[way].dirty = 1
        elif old is not None or not plan.partial:
            self._write_memory(plan, line, merge(old or 0, data, byte_enables), new_poison)
        else:
            self._write_memory(plan, line, data, poison, byte_enables)
        return None

    def _stash_line(self, plan, data, byte_enables, dirty_snoop, poison=0):
        line = plan.request.line
        slc_set, way = self.slc.lookup(line)
        if dirty_snoop:
            old, old_poison = dirty_snoop[0].data, dirty_snoop[0].poison
        elif way is not None:
            old, old_poison = self.slc.data[(slc_set, way)], self.slc_poison.get((slc_set, way), 0)
        else:
            old, old_poison = self.mem_read(line)
            errors = getattr(self, "memory_read_errors", {}).get(line)
            if errors and any(errors):
                old, old_poison = self._stash_old_with_errors(plan, old, old_poison, byte_enables, errors)
        if plan.partial:
            plan.stash_line = merge(old, data, byte_enables)
            plan.stash_poison = merge_poison(old_poison, poison, byte_enables)
        else:
            plan.stash_line, plan.stash_poison = data, poison
        plan.snoop_stash = True
        return plan.stash_line

    def _stash_old_with_errors(self, plan, old, old_poison, byte_enables, errors):
        """The memory line under a partial stash, read with errors. A beat that holds written bytes,
        but not only those, goes to the target with DERR, and the unwritten bytes of an NDERR beat
        are zero in poisoned words. A beat whose every byte is written holds no memory data and goes
        with OK. A beat with no written byte keeps the memory answer, and an NDERR one is zero. If T
        declines, such a beat is kept as zero in poisoned words (stash_void_poison)."""
        self.record_error(ERRK_MEM_ERR, plan.request.line << 6, None)
        plan.stash_beat_err = list(errors)
        plan.stash_void_poison = 0
        beat_mask = (1 << 256) - 1
        for beat, err in enumerate(errors):
            written = (byte_enables >> (32 * beat)) & 0xFFFF_FFFF
            if err == ERR_NDERR and not written:
                old &= ~(beat_mask << (256 * beat))
                plan.stash_void_poison |= 0xF << (4 * beat)
            if written == 0xFFFF_FFFF:
                plan.stash_beat_err[beat] = ERR_OK
                continue
            if err == ERR_OK or not written:
                continue
            plan.stash_beat_err[beat] = ERR_DERR
            if err != ERR_NDERR:
                continue
            old &= ~(beat_mask << (256 * beat))
            for word in range(4 * beat, 4 * beat + 4):
                if (~byte_enables >> (8 * word)) & 0xFF:
                    old_poison |= 1 << word
        return old, old_poison

    def stash_answer(self, plan, accepted, slc_locked=0, observed_victim=None):
        return hnf_atomics.stash_answer(self, plan, accepted, slc_locked, observed_victim)

    # Cache maintenance
    def decide_cmo(self, request):
        op = request.opcode
        plan = self._plan(request, "Comp", ST_I)
        plan.passes_given = False
        line = request.line
        _, _, entry, _, _, _ = self._sf(request)
        presence = entry.presence if entry else 0
        plan.slc_set, plan.slc_way = self.slc.lookup(line)
        plan.slc_hit = plan.slc_way is not None
        self._slc_hit_event(plan, False)
        unmapped = len(self.errors[ERRK_UNMAPPED])
        if op == "CleanShared":
            if entry and entry.unique:
                self._snoop(plan, "SnpCleanShared", bits(presence))
            slc_set, way = self.slc.lookup(line)
            if way is not None and self.slc.row(slc_set)[way].dirty:
                self._write_memory(plan, line, self.slc.data[(slc_set, way)], self.slc_poison.get((slc_set, way), 0))
                self.slc.row(slc_set)[way].dirty = 0
            if entry:
                plan.sf_set, plan.sf_way = self.sf.lookup(line)
                self.sf.touch(plan.sf_set, plan.sf_way)
        elif op == "CleanInvalid":
            self._snoop(plan, "SnpCleanInvalid", bits(presence))
            slc_set, way = self.slc.lookup(line)
            if plan.snoop_targets and way is not None and self.slc.row(slc_set)[way].dirty:
                # Hold the dirty line until the answers are in, because dirty snoop data is newer and
                # replaces it, so memory then sees one write of the line
                plan.held_slc_line = (self.slc.data[(slc_set, way)], self.slc_poison.get((slc_set, way), 0),
                                      self.corrupt.pop((slc_set, way), {}))
                self._drop_slc(plan, line, write_dirty=False)
            else:
                self._drop_slc(plan, line, write_dirty=True)
            self._sf_write(plan, request, 0, 0)
        else:
            self._snoop(plan, "SnpMakeInvalid", bits(presence))
            self._drop_slc(plan, line, write_dirty=False)
            self._sf_write(plan, request, 0, 0)
        if len(self.errors[ERRK_UNMAPPED]) > unmapped:
            plan.resp_err = ERR_NDERR
        return plan

    def cmo_answers(self, plan):
        """Dirty snoop data of a CMO goes to memory; an unmapped line makes the Comp NDERR."""
        line = plan.request.line
        dirty_answer = False
        for outcome in plan.outcomes.values():
            if outcome.data is not None and outcome.pass_dirty:
                dirty_answer = True
                self._write_memory(plan, line, outcome.data, outcome.poison)

                # CleanShared also refreshes an SLC copy, which stays clean
                slc_set, way = self.slc.lookup(line)
                if plan.request.opcode == "CleanShared" and way is not None:
                    self.slc.data[(slc_set, way)] = outcome.data
                    self.slc_poison[(slc_set, way)] = outcome.poison
                    self.corrupt.pop((slc_set, way), None)

        # Dirty SLC line of a CleanInvalid, written only when no snoop brought newer data
        held = getattr(plan, "held_slc_line", None)
        if held is not None and not dirty_answer:
            data, poison, corrupt = held
            self._write_memory(plan, line, data, self.poison_read_out(line, poison, corrupt))
        plan.held_slc_line = None

    def cmo_write_answer(self, plan, resp_err):
        """Memory's Comp of a write that a CleanShared or CleanInvalid caused: DERR outranks NDERR."""
        rank = {ERR_OK: 0, ERR_NDERR: 1, ERR_DERR: 2}
        if rank.get(resp_err, 0) > rank.get(plan.resp_err, 0):
            plan.resp_err = resp_err

    # Atomics
    def decide_atomic(self, request):
        plan = self._plan(request, "DBIDResp", ST_I)
        _, _, entry, _, _, _ = self._sf(request)
        presence = entry.presence if entry else 0
        self._snoop(plan, "SnpUnique", bits(presence))
        self._sf_write(plan, request, 0, 0)
        self._clear_monitors(request.line, keep=request.src)
        return plan

    def atomic_data(self, plan, operand_line, slc_locked=0, observed_victim=None):
        request = plan.request
        line = request.line
        snooped = [o for o in plan.outcomes.values() if o.data is not None]
        slc_set, way = self.slc.lookup(line)
        if snooped:
            old = snooped[0].data
        elif way is not None:
            old = self.slc.data[(slc_set, way)]
        else:
            old = self.mem_read(line)[0]
        new = atomic_result(request.opcode, request.atomic_op, request.size, request.addr, old, operand_line)
        plan.done = True
        if new is None:
            self.record_error(ERRK_PROTOCOL, line << 6, 6)
            plan.resp_err = ERR_NDERR
            plan.data = 0
            return None
        plan.data = old
        plan.grant = ST_I
        if way is not None:
            self.slc.data[(slc_set, way)] = new
            self.slc.row(slc_set)[way].dirty = 1
        else:
            self.keep_dirty(plan, new, 0, slc_locked, observed_victim)
        plan.response_final = "Comp" if request.opcode == "AtomicStore" else "CompData"
        return old
