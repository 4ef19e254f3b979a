"""Checks every flit at the node's ports against the reference model."""

import collections

import hnf_atomics
import hnf_power
from hnf_flits import BE_ALL, P, PKG, ST_SC, ST_UC, beat_data, beat_poison, resp_state


def beat_data_join_flits(beats):
    return sum(beats[beat]["data"] << (256 * beat) for beat in beats)
from hnf_model import (ERR_DERR, ERR_EXOK, ERR_NDERR, ERR_OK, LINE_ENABLES, N_CLUSTER, N_RSV_TRK, N_TRK,
                       ModelError, PassReplays, Request, SnoopOutcome, STATE_NAMES)

GENERAL_TRACKERS = N_TRK - N_RSV_TRK
PLACING_OPS = ("WriteBackFull", "WriteCleanFull", "WriteEvictFull")
CLEAN_INVALID_SENDERS = ("CleanUnique", "CleanInvalid", "WriteUniquePtl", "WriteUniquePtlStash")
RETIRE_GRACE = 64
STARVE_THRESH_RESET = 0x100
GRANT_SLACK = 16
# A pass compares locks in P1 and its result is taken in P4, so a tracker that retired in the
# three cycles before the result still locked its ways for that pass
LOCK_LAG = 3
# The victim search of a pass runs in P3, so a tracker that retired in the cycle before the result
# still held its line for that pass
LINE_LAG = 1
DATALESS_DROPS = ("MakeUnique", "MakeInvalid")
# Deciding passes that lock no SLC way though the line may be there. A CleanUnique granted UC is
# the exception.
SLC_UNUSED = ("Evict", "CleanUnique")
SF_UNUSED = ("ReadNoSnp", "WriteNoSnpFull", "WriteNoSnpPtl")
TRK_REQ = PKG.enums["shn_trk_kind_e"]["TRK_REQ"]
TRK_BACK_INV = PKG.enums["shn_trk_kind_e"]["TRK_BACK_INV"]
TRK_FLUSH = PKG.enums["shn_trk_kind_e"]["TRK_FLUSH"]
PASS_COMPLETE = PKG.enums["shn_pass_kind_e"]["PASS_COMPLETE"]
# Without the pass monitor a group opens when the write that withdraws its power-down completes. A
# flush pass that was on its way then may still drop a clean line or hand a dirty one to a flush
# tracker, so the group counts as flushing for a few cycles after that.
FLUSH_GRACE = 16


class Mismatch(AssertionError):
    pass


class LoggedWrite(tuple):
    """A memory write the model made: (line, data, poison), with its byte enables beside."""

    enables = LINE_ENABLES


class FlushTracker:
    """A dirty line of a closing way group, handed by a flush pass to a tracker of its own."""

    def __init__(self, trk, line, group):
        self.trk = trk
        self.line = line
        self.group = group
        self.handed_way = None
        self.slc_set = None
        self.way = None

    def __repr__(self):
        return f"flush of {self.line:#x} (tracker {self.trk}, group {self.group})"


class Scoreboard:
    def __init__(self, env):
        self.env = env
        self.model = env.model
        self.node_id = env.node_id
        self.queues = collections.defaultdict(collections.deque)
        self.plans = {}
        self.by_slc_set = {}
        self.by_sf_set = {}
        self.trackers = {}
        self.live = {}
        self.just_retired = []
        self.alloc_seq = 0
        self.unbound_back_invs = []
        self.unbound_back_inv_trks = []
        self.exact = False
        self.back_invs = collections.defaultdict(list)
        self.write_log = []
        self.waiting_retry = []
        self.granted = collections.Counter()
        self.completed = []
        self.order = 0
        self.checked_responses = 0
        self.notes = []
        self.latencies = []
        self.retries = 0
        self.grants = 0
        self.starve_thresh = STARVE_THRESH_RESET
        self.retry_entries = {}
        self.presumed = []
        self.writes_in_memory = collections.Counter()
        # Kept empty for tests that clear it: completing passes no longer wait here
        self.pending = {}
        self.memory_writes_seen = 0
        self.writes_matched = collections.Counter()
        self.model.on_mem_write = self._model_wrote
        # Way groups: OFF_REQ as last written, groups closing to a power-down, and the cycle each
        # withdrawn power-down opened its group again
        self.off_req = 0
        self.closing = 0
        self.reopened = {}
        self.powered_off = 0
        self.flushes = 0
        self.clean_drops = 0
        # Dirty ways handed on by flush passes of this cycle: (cycle, set, way, line)
        self.handoffs = []

    def _model_wrote(self, line, data, poison):
        entry = LoggedWrite((line, data, poison))
        entry.enables = self.model.write_enables
        self.write_log.append(entry)

    def fail(self, text):
        raise Mismatch(f"cycle {self.env.cycle}: {text}")

    def reset(self):
        self.queues.clear()
        self.plans.clear()
        self.by_slc_set.clear()
        self.by_sf_set.clear()
        self.trackers.clear()
        self.live.clear()
        self.just_retired.clear()
        self.unbound_back_invs.clear()
        self.unbound_back_inv_trks.clear()
        self.back_invs.clear()
        self.waiting_retry.clear()
        self.granted.clear()
        self.retry_entries = {}
        self.starve_thresh = STARVE_THRESH_RESET
        self.presumed = []
        # A node reset returns every way group to ON and open
        self.off_req = 0
        self.closing = 0
        self.reopened = {}
        self.powered_off = 0
        self.handoffs = []
        self.model.cfg.group_on = 0xF
        # A node reset loses every pass still due and every write-back not yet sent
        for plan in self.plans.values():
            plan.array_steps = []
        self.write_log.clear()
        self.writes_in_memory.clear()

    # Arrival order
    def request_sent(self, txn, cycle):
        txn.order = self.order
        self.order += 1
        txn.accepted = None
        self.queues[txn.line].append(txn)
        if txn.allow_retry == 0:
            key = (txn.src, txn.pcrd_type)
            if self.granted[key] <= 0:
                self.fail(f"{txn} sent without retry permission and without a granted credit")
            self.granted[key] -= 1
            txn.accepted = True

    def _busy_upper_bound(self):
        live = sum(1 for queue in self.queues.values() for t in queue if t.accepted is not False)
        recent = sum(1 for t in self.completed if self.env.cycle - t.done_cycle < RETIRE_GRACE)
        held = sum(self.granted.values())
        back_invs = sum(1 for items in self.back_invs.values() for b in items if not b.retired)
        flushes = sum(1 for owner in self.live.values() if isinstance(owner, FlushTracker))
        return live + recent + held + back_invs + flushes

    def retry(self, txn, flit, cycle):
        if flit["src_id"] != self.node_id or flit["dbid"] != 0 or flit["qos"] != txn.qos:
            self.fail(f"RetryAck {flit} for {txn}: src_id, dbid 0 or the request's QoS wrong")
        if flit["pcrd_type"] != txn.pcrd_type:
            self.fail(f"RetryAck for {txn} carries credit type {flit['pcrd_type']}, expected {txn.pcrd_type}")
        if txn.accepted:
            self.fail(f"RetryAck for {txn}, which the node already served")
        if getattr(txn, "presumed_retry", False):
            self.presumed.remove(txn)
            txn.presumed_retry = False
        txn.accepted = False
        queue = self.queues[txn.line]
        if txn in queue:
            queue.remove(txn)
        busy = self._busy_upper_bound()
        limit = GENERAL_TRACKERS if txn.pcrd_type == 0 else N_TRK
        if busy < limit:
            self.fail(f"RetryAck for {txn} while at most {busy} trackers can be busy")
        txn.retry_cycle = cycle
        self.waiting_retry.append(txn)
        self.retry_entries.setdefault((txn.src, txn.qos, txn.pcrd_type), cycle)
        self.retries += 1
        self.model.events["RETRY"] += 1

    def credit_grant(self, agent, flit, cycle):
        """Starving waiters first (longest first), else the highest QoS class, else the oldest entry."""
        kind = flit["pcrd_type"]
        granted_class = flit["qos"]
        if flit["src_id"] != self.node_id or flit["txn_id"] != 0 or flit["dbid"] != 0:
            self.fail(f"PCrdGrant {flit} must come from the node with txn_id 0 and dbid 0")
        waiting = [t for t in self.waiting_retry if t.pcrd_type == kind]
        mine = [t for t in waiting if t.src == agent.nid and t.qos == granted_class]
        if not mine:
            self.fail(f"PCrdGrant to {agent.nid} QoS {granted_class} type {kind}, which has no retried request there")
        entries = self.retry_entries
        key = (agent.nid, granted_class, kind)
        threshold = self.starve_thresh
        starving = [k for k, since in entries.items() if k[2] == kind and cycle - since > threshold + GRANT_SLACK]
        if starving:
            oldest = min(entries[k] for k in starving)
            if cycle - entries[key] <= threshold and entries[key] > oldest + GRANT_SLACK:
                self.fail(f"PCrdGrant to {key} while starving waiter {min(starving, key=entries.get)} waits")
        else:
            top = max(t.qos for t in waiting)
            if granted_class != top and cycle - entries[key] <= threshold:
                self.fail(f"PCrdGrant for QoS {granted_class} while QoS {top} waits")
            same = [k for k in entries if k[1] == granted_class and k[2] == kind]
            oldest = min(entries[k] for k in same)
            if entries[key] > oldest + GRANT_SLACK:
                self.fail(f"PCrdGrant to {key}, but entry {min(same, key=entries.get)} of the class waited longer")
        txn = min(mine, key=lambda t: t.retry_cycle)
        self.waiting_retry.remove(txn)
        if any(t.src == agent.nid and t.qos == granted_class and t.pcrd_type == kind for t in self.waiting_retry):
            entries[key] = cycle
        else:
            del entries[key]
        self.granted[(agent.nid, kind)] += 1
        self.grants += 1
        self.model.events["PCRD_GRANT"] += 1

    # Serialization: the head transaction of a line
    def head(self, line, cycle):
        queue = self.queues.get(line)
        if not queue:
            return None
        for txn in list(queue):
            if txn.accepted is False:
                queue.remove(txn)
                continue
            return txn
        return None

    # Tracker events of the pass monitor. The node's deciding and completing passes are applied in
    # the order in which it took their results, with the ways of the trackers live at that time locked.
    def tracker_allocated(self, trk, kind, src, txn_id, addr=None):
        if trk in self.live:
            self.fail(f"tracker {trk} allocated while {self.live[trk]} still holds it")
        self.alloc_seq += 1
        if kind == TRK_REQ:
            found = [txn for queue in self.queues.values() for txn in queue
                     if txn.src == src and txn.txn_id == txn_id and txn.accepted is not False
                     and getattr(txn, "tracker", None) is None]
            if not found:
                self.fail(f"tracker {trk} allocated to request {src}/{txn_id:#x}, which is not open")
            txn = max(found, key=lambda t: t.order)
            txn.tracker = trk
            txn.alloc_seq = self.alloc_seq
            self.live[trk] = txn
        elif kind == TRK_BACK_INV:
            self.live[trk] = None
            self.unbound_back_inv_trks.append(trk)
            self._bind_back_invs()
        elif kind == TRK_FLUSH:
            self.live[trk] = self._flush_allocated(trk, addr)
        else:
            self.fail(f"tracker {trk} allocated with kind {kind}, which the node does not have")

    # Way-group power-down. The model follows the flush walk pass by pass: a clean line leaves at
    # the flush pass that drops it, and a dirty line at the pass of the flush tracker it was handed to.
    def off_request(self, mask):
        """WAYGRP_CTRL.OFF_REQ was written: a group closes to allocation at once, and a power-down that
        is withdrawn before the group is OFF opens the group again with the lines the walk left. With
        the pass monitor, both happen at its group events instead."""
        model = self.model
        for group in range(0 if self.exact else hnf_power.N_GROUPS):
            bit = 1 << group
            if mask & bit and not self.off_req & bit:
                hnf_power.close_group(model, group)
                self.closing |= bit
            elif self.off_req & bit and not mask & bit and self.closing & bit:
                self.closing &= ~bit
                self.reopened[group] = self.env.cycle
                hnf_power.power_up_group(model, group)
        self.off_req = mask

    def group_events(self, close, close_due, opened, open_due):
        """Way groups that closed or opened as the pass monitor saw them, beside the cycles that the rules
        give. A group closes in the first cycle that OFF_REQ is set. A withdrawn power-down opens the
        group once the write has taken effect and the group's last flush pass has written its tag row.
        The opening after a power-up is taken when the monitor reports it."""
        model = self.model
        for group in range(hnf_power.N_GROUPS):
            bit = 1 << group
            if close & bit and not close_due & bit:
                self.fail(f"way group {group} closed, but not in the first cycle that OFF_REQ[{group}] was set")
            if close_due & bit and not close & bit:
                self.fail(f"OFF_REQ[{group}] was set, but way group {group} did not close in that cycle")
            if close & bit:
                if not self.off_req & bit:
                    self.fail(f"way group {group} closed, but the test has not set OFF_REQ[{group}]")
                hnf_power.close_group(model, group)
                self.closing |= bit
            withdrawn = bool(self.closing & bit)
            if open_due & bit and not opened & bit:
                self.fail(f"way group {group} stayed closed, though its power-down was withdrawn and its last "
                          f"flush pass has passed")
            if not opened & bit:
                continue
            if withdrawn and not open_due & bit:
                self.fail(f"way group {group} opened before its withdrawn power-down allowed it")
            if not withdrawn and not self.powered_off & bit:
                self.fail(f"way group {group} opened, but it was neither going down nor OFF")
            if self.off_req & bit:
                self.fail(f"way group {group} opened while the test holds OFF_REQ[{group}] set")
            self.closing &= ~bit
            self.powered_off &= ~bit
            self.reopened[group] = self.env.cycle
            hnf_power.power_up_group(model, group)
            if self.env.trace is not None:
                self.env.trace.write(f"{self.env.cycle} OPEN group {group}\n")

    def group_went_off(self, group):
        """sram_pwr_o shows the group OFF, so every line of it has left through a flush pass."""
        self.closing &= ~(1 << group)
        self.powered_off |= 1 << group
        left = hnf_power.group_lines(self.model, group)
        if left:
            lines = [f"{self.model.slc.line_of(s, w):#x} ({'dirty' if dirty else 'clean'}, set {s:#x} way {w})"
                     for s, w, dirty in left[:4]]
            self.fail(f"way group {group} went OFF while the model still holds {len(left)} lines in it, "
                      f"which no flush pass dropped or handed on: {', '.join(lines)}")

    def flush_pass(self, flush):
        """A flush pass of the walk: its clean line leaves the model now, and its dirty line goes to the
        flush tracker allocated in the same cycle."""
        group = flush.group
        slc_set = flush.slc_set
        if not self._flushing(group):
            self.fail(f"{flush} while way group {group} is not going down")
        if flush.clean_way is None and flush.dirty_way is None:
            self.fail(f"{flush} reported with neither a clean nor a dirty way")
        row = self.model.slc.row(slc_set)
        for way, dirty in ((flush.clean_way, False), (flush.dirty_way, True)):
            if way is None:
                continue
            entry = row[way]
            if hnf_power.way_group(way) != group:
                self.fail(f"{flush} names way {way}, outside way group {group}")
            if not entry.valid or entry.dirty != dirty:
                held = "nothing" if not entry.valid else (
                    f"line {self.model.slc.line_of(slc_set, way):#x} {'dirty' if entry.dirty else 'clean'}")
                self.fail(f"{flush} {'hands on' if dirty else 'drops'} way {way}, where the model holds {held}")

        # The lowest clean way that no tracker locks
        if flush.clean_way is not None:
            locked, _ = self.live_locks(slc_set, None)
            lower = [way for way in hnf_power.group_ways(group) if way < flush.clean_way and row[way].valid
                     and not row[way].dirty and not locked >> way & 1]
            if lower:
                self.fail(f"{flush} drops way {flush.clean_way}, but clean way {lower[0]} below it is not locked "
                          f"(locks {locked:#06x})")
            line = hnf_power.drop_clean_line(self.model, slc_set, flush.clean_way)
            self.clean_drops += 1
            if self.env.trace is not None:
                self.env.trace.write(f"{self.env.cycle} DROP line {line:#x} set {slc_set:#x} way "
                                     f"{flush.clean_way}\n")
        if flush.dirty_way is not None:
            line = self.model.slc.line_of(slc_set, flush.dirty_way)
            self.handoffs.append((self.env.cycle, slc_set, flush.dirty_way, line))

    def monitor_cycle_done(self):
        """Every dirty way handed on in this cycle has its flush tracker by now."""
        if self.handoffs:
            left = ", ".join(f"line {line:#x} (set {slc_set:#x} way {way})" for _, slc_set, way, line in self.handoffs)
            self.fail(f"flush pass handed on {left}, but no flush tracker was allocated for it in the same cycle")

    def _flushing(self, group):
        if self.closing >> group & 1:
            return True
        since = self.reopened.get(group)
        return not self.exact and since is not None and self.env.cycle - since <= FLUSH_GRACE

    def _flush_allocated(self, trk, addr):
        line = addr >> 6
        handed = [entry for entry in self.handoffs if entry[3] == line and entry[0] == self.env.cycle]
        if not handed:
            given = ", ".join(f"{entry[3]:#x}" for entry in self.handoffs) or "none"
            self.fail(f"flush tracker {trk} allocated for line {line:#x}, which no flush pass of this cycle "
                      f"handed on (lines handed on: {given})")
        self.handoffs.remove(handed[0])
        slc_set, way = self.model.slc.lookup(line)
        if way is None or not self.model.slc.row(slc_set)[way].dirty:
            self.fail(f"flush tracker {trk} allocated for line {line:#x}, which the model does not hold dirty "
                      f"in the SLC")
        group = hnf_power.way_group(way)
        if not self._flushing(group):
            self.fail(f"flush tracker {trk} allocated for line {line:#x} in way {way} of set {slc_set:#x}, "
                      f"but way group {group} is not going down")
        for owner in self.live.values():
            if isinstance(owner, FlushTracker) and owner.line == line:
                self.fail(f"flush tracker {trk} allocated for line {line:#x}, which {owner} already holds")
        flush = FlushTracker(trk, line, group)
        flush.handed_way = handed[0][2]
        return flush

    def _flush_pass(self, flush, kind):
        if flush.way is not None or kind == PASS_COMPLETE:
            self.fail(f"a second pass result of {flush}")
        way = hnf_power.flush_line(self.model, flush.line)
        if way is None:
            self.fail(f"pass of {flush}, but the model no longer holds the line dirty in the SLC")
        if way != flush.handed_way:
            self.fail(f"pass of {flush} writes back way {way}, but the flush pass handed on way {flush.handed_way}")
        flush.slc_set = self.model.geo.slc_set(flush.line)
        flush.way = way
        self.flushes += 1
        if self.env.trace is not None:
            self.env.trace.write(f"{self.env.cycle} FLUSH trk {flush.trk} line {flush.line:#x} set "
                                 f"{flush.slc_set:#x} way {way}\n")

    def _unfollowed(self, txn):
        """Why the model cannot apply a pass of txn where the node took it, or None."""
        line = txn.line
        for owner in self.live.values():
            if isinstance(owner, FlushTracker) and owner.line == line:
                return f"{owner} holds its line, and a flush tracker counts as decided from allocation"
        return None

    def _bind_back_invs(self):
        """Back-invalidations take trackers in the order of the passes that made them."""
        while self.unbound_back_inv_trks and self.unbound_back_invs:
            trk = self.unbound_back_inv_trks.pop(0)
            back_inv = self.unbound_back_invs.pop(0)
            back_inv.tracker = trk
            self.live[trk] = back_inv

    def pass_taken(self, trk, kind):
        if trk not in self.live:
            self.fail(f"pass result of tracker {trk}, which holds nothing")
        owner = self.live[trk]
        if isinstance(owner, FlushTracker):
            self._flush_pass(owner, kind)
            return
        if hasattr(owner, "presence"):
            self._back_inv_pass(owner, kind)
            return
        if owner is None:
            return
        plan = self.plans.get(owner)
        if plan is None:
            if kind == PASS_COMPLETE:
                self.fail(f"completing pass of tracker {trk} ({owner}) before its deciding pass")
            self._decide_now(owner)
        else:
            self._complete_now(plan)

    def _back_inv_pass(self, back_inv, kind):
        """A back-invalidation has only a completing pass, and one that writes dirty data into the
        SLC copy locks that way."""
        update = getattr(back_inv, "slc_update", None)
        if update is not None:
            back_inv.slc_lock = update

    def tracker_retired(self, trk):
        owner = self.live.pop(trk, "none")
        if owner == "none":
            self.fail(f"tracker {trk} retired while it held nothing")
        self.just_retired = [(cycle, other) for cycle, other in self.just_retired
                             if self.env.cycle - cycle < LOCK_LAG] + [(self.env.cycle, owner)]
        plan = self.plans.get(owner) if owner is not None and hasattr(owner, "txn_id") else None
        if plan is not None and plan.array_steps:
            # A change of the SLC or SF that no completing pass made is a node fault or a model fault
            self.fail(f"{owner} retired with SLC or SF changes that no completing pass made")

    def live_locks(self, slc_set, sf_set, exclude=None):
        """SLC and SF ways locked by the live trackers other than exclude."""
        slc = sf = 0
        recent = [owner for cycle, owner in self.just_retired if self.env.cycle - cycle <= LOCK_LAG]
        for owner in list(self.live.values()) + recent:
            if owner is exclude or owner is None:
                continue
            if isinstance(owner, FlushTracker):
                if owner.way is not None and owner.slc_set == slc_set:
                    slc |= 1 << owner.way
                continue
            # A back-invalidation locks only the SLC way taking its dirty data. The SF way it left
            # holds the new entry, which the tracker that made it locks.
            if hasattr(owner, "presence"):
                held = getattr(owner, "slc_lock", None)
                if held is not None and held[0] == slc_set:
                    slc |= 1 << held[1]
                continue
            plan = self.plans.get(owner)
            if plan is None:
                continue
            if plan.lock_slc_set == slc_set:
                slc |= plan.slc_lock
            if plan.lock_sf_set == sf_set:
                sf |= plan.sf_lock
        return slc, sf

    def _lock_masks(self, plan, before):
        """Record the ways that a pass used or allocated: where the line was, and where it is now.

        A line that MakeUnique or MakeInvalid drops, whose data nothing reads, leaves its way unlocked."""
        geo = self.model.geo
        line = plan.request.line
        opcode = plan.request.opcode
        slc_way = self.model.slc.lookup(line)[1]
        sf_way = self.model.sf.lookup(line)[1]
        plan.lock_slc_set = geo.slc_set(line)
        plan.lock_sf_set = geo.sf_set(line)
        if getattr(plan, "atomic_illegal", False):
            return
        used = before[0]
        if used is not None and slc_way is None and opcode in DATALESS_DROPS:
            used = None
        if opcode in SLC_UNUSED and not (opcode == "CleanUnique" and plan.grant == ST_UC):
            used = slc_way = None
        for way in (used, slc_way, plan.fill[2] if plan.fill and plan.fill[1] == plan.lock_slc_set else None):
            if way is not None:
                plan.slc_lock |= 1 << way
        if plan.request.opcode in SF_UNUSED:
            return
        for way in (before[1], sf_way):
            if way is not None:
                plan.sf_lock |= 1 << way

    def _before(self, line):
        slc_set, slc_way = self.model.slc.lookup(line)
        dirty = slc_way is not None and self.model.slc.row(slc_set)[slc_way].dirty
        return slc_way, self.model.sf.lookup(line)[1], dirty

    def _decide_now(self, txn):
        geo = self.model.geo
        line = txn.line
        head = self._pass_retried_heads(txn)
        if head is not txn:
            self.fail(f"deciding pass of {txn} while {head} is ahead of it on the line")
        reason = self._unfollowed(txn)
        if reason:
            self.fail(f"deciding pass of {txn}: {reason}")
        slc_locked, sf_locked = self.live_locks(geo.slc_set(line), geo.sf_set(line), exclude=txn)
        before = self._before(line)
        self.model.defer_arrays = None
        try:
            plan = self.plan_for(txn, sf_locked=sf_locked, slc_locked=slc_locked)
        except PassReplays as replay:
            self.fail(f"{txn} (tracker {txn.tracker}) passed without a replay, but {replay}")
        finally:
            self.model.defer_arrays = self._queue_step
        self._lock_masks(plan, before)
        if self.env.trace is not None:
            self.env.trace.write(f"{self.env.cycle} DECIDE trk {txn.tracker} {txn} slc set {plan.lock_slc_set:#x} "
                                 f"lock {plan.slc_lock:#06x} locks slc {slc_locked:#06x} sf "
                                 f"{sf_locked:#06x} fill {plan.fill} back_inv "
                                 f"{None if plan.back_inv is None else hex(plan.back_inv.line)} sf_way {plan.sf_way}\n")

        # A victim whose line an older or decided live tracker holds makes the pass replay
        victims = []
        if plan.fill and plan.fill[0] == "fill" and plan.fill[3] is not None:
            victims.append(("SLC", plan.fill[3]))
        if plan.back_inv is not None:
            victims.append(("SF", plan.back_inv.line))
        self._check_victims(txn, victims)
        if plan.fill_clean and plan.source == "mem_node":
            self._defer_complete(plan)

    def _check_victims(self, txn, victims, completing=False):
        if completing:
            for array, line in victims:
                if self._victim_held(txn, line):
                    self.fail(f"completing pass of {txn} (tracker {txn.tracker}): its {array} victim by the "
                              f"replacement rule is {line:#x}, a held line, so the node allocates nothing, "
                              f"and the model cannot follow that path")
            return
        for array, line in victims:
            for owner in self.live.values():
                # Back-invalidations and flush trackers count as decided from allocation
                if isinstance(owner, FlushTracker) and owner.line == line:
                    self.fail(f"{txn} (tracker {txn.tracker}) passed without a replay, but its {array} victim by "
                              f"the replacement rule is {line:#x}, the line of {owner}, so the pass must replay")
                if hasattr(owner, "presence") and owner.line == line:
                    self.fail(f"{txn} (tracker {txn.tracker}) passed without a replay, but its {array} victim by "
                              f"the replacement rule is {line:#x}, the line of the back-invalidation on tracker "
                              f"{owner.tracker}, so the pass must replay")
                if owner is txn or owner is None or not hasattr(owner, "txn_id") or owner.line != line:
                    continue
                if owner.alloc_seq < txn.alloc_seq or owner in self.plans:
                    self.fail(f"{txn} (tracker {txn.tracker}) passed without a replay, but its {array} victim by "
                              f"the replacement rule is {line:#x}, the line of {owner} (tracker {owner.tracker}, "
                              f"{'decided' if owner in self.plans else 'allocated earlier'}), so the pass must replay")

    def _victim_held(self, txn, line):
        recent = [owner for cycle, owner in self.just_retired if self.env.cycle - cycle <= LINE_LAG]
        for owner in list(self.live.values()) + recent:
            if owner is txn or owner is None or getattr(owner, "line", None) != line:
                continue
            if isinstance(owner, FlushTracker) or hasattr(owner, "presence"):
                return True
            if hasattr(owner, "txn_id") and (owner.alloc_seq < txn.alloc_seq or owner in self.plans):
                return True
        return False

    def _complete_now(self, plan):
        steps, plan.array_steps = plan.array_steps, []
        if plan.request.opcode == "WriteBackPtl":
            self._merge_lock(plan)
        if not steps:
            plan.completed_early = True
            return
        self._run_steps(plan, steps)

    def _merge_lock(self, plan):
        """A WriteBackPtl's merge goes into the hit way that its deciding pass locked. The model
        merged the bytes when the data was sent, and the lock kept the line in its way since."""
        if not getattr(plan, "placed", False):
            self.fail(f"completing pass of {plan.txn} before its data was sent")
        if getattr(plan, "copy_back_result", None) != "merged":
            return
        slc_set, way = self.model.slc.lookup(plan.request.line)
        if way is None or slc_set != plan.lock_slc_set or not plan.slc_lock >> way & 1:
            self.fail(f"{plan.txn} merged into SLC way {way}, which its deciding pass did not lock "
                      f"(locks {plan.slc_lock:#06x})")
        if self.env.trace is not None:
            self.env.trace.write(f"{self.env.cycle} COMPLETE trk {plan.txn.tracker} {plan.txn} merge into locked "
                                 f"slc set {slc_set:#x} way {way}\n")

    def _run_steps(self, plan, steps):
        line = plan.request.line
        reason = self._unfollowed(plan.txn)
        if reason:
            self.fail(f"completing pass of {plan.txn}: {reason}")
        geo = self.model.geo
        slc_locked, _ = self.live_locks(geo.slc_set(line), geo.sf_set(line), exclude=plan.txn)
        before = self._before(line)
        placed = plan.fill
        self.model.defer_arrays = None
        self.model.victim_held = lambda victim: self._victim_held(plan.txn, victim)
        try:
            for step in steps:
                step(slc_locked)
        finally:
            self.model.defer_arrays = self._queue_step if self.exact else None
            self.model.victim_held = None
        self._lock_masks(plan, before)
        # A completing pass whose victim is a held line allocates nothing (Locks), and the model
        # takes that path itself, so a held victim here is a model fault
        if plan.fill is not placed and plan.fill and plan.fill[0] == "fill" and plan.fill[3] is not None:
            self._check_victims(plan.txn, [("SLC", plan.fill[3])], completing=True)
        if self.env.trace is not None:
            self.env.trace.write(f"{self.env.cycle} COMPLETE trk {plan.txn.tracker} {plan.txn} locks slc "
                                 f"{slc_locked:#06x} fill {plan.fill}\n")

    def _queue_step(self, plan, step):
        """A tag change of a completing step waits for the tracker's completing pass."""
        if getattr(plan, "completed_early", False):
            self.fail(f"{plan.txn}: completing pass taken before the inputs it places were seen")
        plan.array_steps.append(step)

    def defer(self, plan, action):
        """action(locks) runs at the tracker's completing pass, or at once without the monitor."""
        if self.exact:
            self._queue_step(plan, action)
        else:
            slc_set = self.model.geo.slc_set(plan.request.line)
            sure, _ = self.slc_locks(slc_set, plan.txn)
            action(sure)

    def _defer_complete(self, plan):
        """The read's completing pass places dirty snoop data or an instruction fill, once."""
        if not getattr(plan, "complete_queued", False):
            plan.complete_queued = True
            self.defer(plan, lambda locks: self.model.complete(plan, base_locked=locks))

    def apply_pending(self, *args, **kwargs):
        """Nothing waits: completing passes run when the node takes them."""

    def plan_for(self, txn, evidence=None, sf_locked=None, slc_locked=None):
        plan = self.plans.get(txn)
        if plan is None and self.exact and sf_locked is None:
            self.fail(f"{txn} is answered before its deciding pass")
        if plan is None:
            if getattr(txn, "presumed_retry", False):
                self.fail(f"{txn} was served after a later request for its line")
            if txn.accepted is None:
                txn.accepted = True
            request = Request(txn.src, txn.txn_id, txn.opcode, txn.addr, txn.qos, txn.excl, txn.instr,
                              txn.part_id, txn.opcode)
            if sf_locked is None:
                sf_locked, _ = self._sf_locks(self.model.geo.sf_set(txn.line), txn)
                slc_locked, _ = self.slc_locks(self.model.geo.slc_set(txn.line), txn)
            request.stash_valid = 1 if txn.stash_nid is not None else 0
            request.stash_nid = txn.stash_nid or 0
            request.size = getattr(txn, "size", 6)
            request.atomic_op = getattr(txn, "atomic_op", 0)
            plan = self.model.decide(request, sf_locked=sf_locked, slc_locked=slc_locked)
            plan.txn = txn
            plan.array_steps = []
            plan.slc_lock = plan.sf_lock = 0
            plan.lock_slc_set = plan.lock_sf_set = None
            plan.trk = None
            plan.snooped = set()
            plan.mem_reads = 0
            plan.comp_data_seen = False
            plan.retired = False
            plan.decided_seq = self.order
            self.order += 1
            self.plans[txn] = plan
            self.by_slc_set.setdefault(plan.slc_set, {})[txn] = plan
            self.by_sf_set.setdefault(plan.sf_set, {})[txn] = plan
            txn.plan = plan
            if plan.back_inv is not None:
                plan.back_inv.retired = False
                plan.back_inv.snooped = set()
                plan.back_inv.trk = None
                plan.back_inv.cause = txn
                self.back_invs[plan.back_inv.line].append(plan.back_inv)
                if self.exact:
                    self.unbound_back_invs.append(plan.back_inv)
                    self._bind_back_invs()
        return plan

    def _near(self, index, key):
        """Plans of one set that are live or retired less than RETIRE_GRACE cycles ago. The per-set
        index keeps the lock searches short on long runs."""
        now = self.env.cycle
        return [(txn, plan) for txn, plan in index.get(key, {}).items()
                if not plan.retired or now - (txn.done_cycle or 0) < RETIRE_GRACE]

    def _sf_locks(self, sf_set, txn, row=None):
        """SF ways that other trackers lock at txn's pass: (surely locked, possibly locked).

        A request that reached the node before txn was decoded before it and holds a tracker until
        it retires, so its line is never a victim. One that came later may still sit in the REQ
        buffer without a tracker, and its line may then be taken."""
        sure = possible = 0
        row = self.model.sf.row(sf_set) if row is None else row
        for way, entry in enumerate(row):
            if not entry.valid:
                continue
            queue = self.queues.get(self.model.geo.sf_line(sf_set, entry.tag)) or []
            others = [other for other in queue if other is not txn and other.accepted is not False]
            if any(other.order < txn.order for other in others):
                sure |= 1 << way
            elif others:
                possible |= 1 << way
        for other, plan in self._near(self.by_sf_set, sf_set):
            if other is txn or plan.sf_set != sf_set or plan.sf_way is None:
                continue
            if not plan.retired:
                sure |= 1 << plan.sf_way
            else:
                possible |= 1 << plan.sf_way
        return sure, possible & ~sure

    def _bind_tracker(self, owner, trk, what):
        if trk >= N_TRK:
            self.fail(f"{what} names tracker {trk}, past the last one")
        current = getattr(owner, "trk", None)
        if current is None:
            holder = self.trackers.get(trk)
            if holder is not None and holder is not owner and not holder.retired:
                self.fail(f"{what} uses tracker {trk}, still held by {getattr(holder, 'txn', holder)}")
            owner.trk = trk
            self.trackers[trk] = owner
        elif current != trk:
            self.fail(f"{what} names tracker {trk}, but the transaction uses tracker {current}")

    def _owner_of(self, line, cycle, what, back_inv_snoop=False, may_be_back_inv=True):
        """The request or back-invalidation that a flit for this line belongs to."""
        for back_inv in self.back_invs.get(line, []):
            if not back_inv.retired and may_be_back_inv:
                return back_inv
        txn = self.head(line, cycle)
        if txn is None:
            sf_set = self.model.geo.sf_set(line)
            row = [(hex(self.model.geo.sf_line(sf_set, e.tag)), hex(e.presence), e.unique, e.nru) if e.valid else "-"
                   for e in self.model.sf.row(sf_set)]
            self.fail(f"{what} for line {line:#x}, which no request or back-invalidation holds; the model's "
                      f"SF set {sf_set:#x} is {row}")
        return txn

    # Snoops
    def snoop_sent(self, flit, cycle):
        line = flit["addr"]
        back_inv_snoop = flit.opname() == "SnpCleanInvalid" and flit["qos"] == 15
        for back_inv in self.back_invs.get(line, []):
            if not back_inv.retired and not back_inv_snoop:
                self.fail(f"snoop {flit} for line {line:#x} while its back-invalidation is open (targets "
                          f"{back_inv.targets()}, snooped {sorted(back_inv.snooped)}, answered "
                          f"{sorted(back_inv.outcomes)})")
        owner = self._owner_of(line, cycle, f"snoop {flit}", back_inv_snoop)
        target = flit["tgt_id"]
        name = flit.opname()
        if flit.opname() == "SnpStash":
            plan = self.plans.get(owner)
            if plan is None or not getattr(plan, "stash_offered", False) or target != plan.stash_target:
                self.fail(f"SnpStash {flit} with no stash offer due")
            self._bind_tracker(plan, flit["txn_id"], f"snoop {flit}")
            return
        if hasattr(owner, "presence"):
            back_inv = owner
            self._bind_tracker(back_inv, flit["txn_id"], f"snoop {flit}")
            if flit["qos"] != 15:
                self.fail(f"back-invalidation snoop {flit} has QoS {flit['qos']}, expected 15")
            if name != "SnpCleanInvalid":
                self.fail(f"back-invalidation of {line:#x} sent {name}, expected SnpCleanInvalid")
            if target not in back_inv.targets():
                self.fail(f"back-invalidation of {line:#x} snooped cluster {target}, presence "
                          f"{back_inv.presence:#010x}")
            if target in back_inv.snooped:
                self.fail(f"back-invalidation of {line:#x} snooped cluster {target} twice")
            back_inv.snooped.add(target)
            return
        txn = owner
        plan = self.plan_for(txn, lambda plan: target in plan.snoop_targets)
        self._bind_tracker(plan, flit["txn_id"], f"snoop {flit}")
        if target not in plan.snoop_targets:
            self.fail(f"{txn}: snoop to cluster {target}; expected targets {plan.snoop_targets}")
        if target in plan.snooped:
            self.fail(f"{txn}: cluster {target} snooped twice")
        if name != plan.snoop_op:
            self.fail(f"{txn}: sent {name}, expected {plan.snoop_op}")
        if plan.forward and (flit["fwd_nid"] != txn.src or flit["fwd_txn_id"] != txn.txn_id):
            self.fail(f"{txn}: forwarding snoop {flit} names the wrong requester")
        if flit["src_id"] != self.node_id or flit["ret_to_src"] != 0:
            self.fail(f"snoop {flit}: src_id must be the node's ID {self.node_id:#x} and ret_to_src 0")
        if flit["qos"] != txn.qos:
            self.fail(f"{txn}: snoop {flit} QoS differs from the request's {txn.qos}")
        plan.snooped.add(target)

    def snoop_answer(self, agent, flit, old_state, final_state, pass_dirty, data, forwarded, cycle, poison=0):
        line = flit["addr"]
        fwd_state = None
        if forwarded:
            fwd_state = ST_SC if flit.opname() == "SnpSharedFwd" else old_state
        outcome = SnoopOutcome(agent.nid, final_state, pass_dirty, data, poison, forwarded, fwd_state)
        for back_inv in self.back_invs.get(line, []):
            if not back_inv.retired and agent.nid in back_inv.snooped and agent.nid not in back_inv.outcomes:
                self.model.back_inv_response(back_inv, outcome)
                if set(back_inv.outcomes) == set(back_inv.targets()):
                    back_inv.answered_cycle = cycle
                    back_inv.retired = True
                return
        txn = self.head(line, cycle)
        plan = self.plans.get(txn) if txn else None
        if plan is None:
            self.fail(f"snoop answer from {agent.nid} for {line:#x} matches no snoop")
        if flit.opname() == "SnpStash":
            if not getattr(plan, "stash_offered", False) or agent.nid != plan.stash_target:
                self.fail(f"SnpStash answer from {agent.nid} for {plan.request} matches no stash offer")
            plan.stash_accepted = final_state == 3
            self.model.stash_answer(plan, plan.stash_accepted)
            plan.stash_answered = True
            if not plan.stash_accepted:
                plan.finished_stash = True
            return
        if plan.response != "CompData":
            if outcome.cluster not in plan.snoop_targets or outcome.cluster in plan.outcomes:
                self.fail(f"unexpected snoop answer from {agent.nid} for {plan.request}")
            plan.outcomes[outcome.cluster] = outcome
            self._advance(plan)
            return
        if plan.source == "snoop_unique" or plan.request.served == "ReadUnique":
            if outcome.cluster not in plan.snoop_targets or outcome.cluster in plan.outcomes:
                self.fail(f"unexpected snoop answer from {agent.nid} for {plan.request}")
            plan.outcomes[outcome.cluster] = outcome
            if set(plan.outcomes) == set(plan.snoop_targets):
                self.model.read_unique_answers(plan)
        else:
            self.model.snoop_response(plan, outcome)
            if pass_dirty and data is not None:
                self._defer_complete(plan)
        self._maybe_retire(plan)

    # Memory port
    def memory_request(self, node, flit, cycle):
        name = flit.opname()
        line = flit["addr"] >> 6
        if flit["src_id"] != self.node_id:
            self.fail(f"memory request {flit} src_id is not the node's ID")
        read = name.startswith("Read")
        zero = ["allow_retry", "pcrd_type", "instr", "stash_valid", "stash_nid", "atomic_op", "exp_comp_ack"]
        if not read:
            zero += ["return_nid", "return_txn_id", "excl"]
        wrong = [f"{field}={flit[field]:#x}" for field in zero if flit[field]]
        if flit["addr"] & 0x3F or flit["size"] != 6:
            wrong.append(f"addr={flit['addr']:#x} size={flit['size']}")
        if wrong:
            self.fail(f"memory request {flit}: {', '.join(wrong)} (the memory port wants addr[5:0] = 0, size 6, "
                      f"and every field that the specification does not name at 0)")
        if name.startswith("Write"):
            if name not in ("WriteNoSnpFull", "WriteNoSnpPtl") or not 0x40 <= flit["txn_id"] <= 0x4F:
                self.fail(f"memory write {flit}: opcode or write-back queue txn_id out of range")
            self.writes_in_memory[line] += 1
            self.memory_writes_seen += 1
            return
        if self.writes_in_memory[line]:
            self.fail(f"memory read {flit} of a line whose write-back memory has not completed")
        if name not in ("ReadNoSnp", "ReadClean", "ReadUnique"):
            self.fail(f"memory request {flit} has an opcode the node never sends to memory")
        owner = self._owner_of(line, cycle, f"memory read {flit}")
        if hasattr(owner, "presence"):
            self.fail(f"memory read {flit} for a line under back-invalidation")
        if owner.opcode in hnf_atomics.ATOMICS:
            self._atomic_memory_read(owner, node, flit)
            return
        if owner.opcode == "WriteUniquePtlStash" and owner.stash_nid is not None and owner.stash_nid < N_CLUSTER:
            plan = self.plan_for(owner)
            if not hnf_atomics.stash_reads_memory(self.model, plan) or plan.mem_reads or name != "ReadNoSnp":
                self.fail(f"{owner}: memory read {flit}, but the old line of the stash is not in memory")
            plan.mem_reads += 1
            self._bind_tracker(plan, flit["txn_id"], f"memory read {flit}")
            return
        plan = self.plan_for(owner)
        self._bind_tracker(plan, flit["txn_id"], f"memory read {flit}")
        source = plan.expected_data_source()
        if source not in ("dmt", "mem_node"):
            self.fail(f"{owner}: memory read {flit}, but the data comes from {source}")
        if plan.mem_reads:
            self.fail(f"{owner}: second memory read {flit}")
        plan.mem_reads += 1
        if flit["qos"] != owner.qos:
            self.fail(f"{owner}: memory read {flit} QoS differs from the request's {owner.qos}")
        expected_node = self.model.cfg.mem_node(owner.addr)
        if node.number != expected_node:
            self.fail(f"{owner}: memory read went to node {node.number}, the map says {expected_node}")
        direct = flit["return_nid"] != flit["src_id"]
        if direct != (source == "dmt"):
            self.fail(f"{owner}: memory read {flit} direct={direct}, expected source {source}")
        if direct:
            if flit["return_nid"] != owner.src or flit["return_txn_id"] != owner.txn_id:
                self.fail(f"{owner}: direct memory read {flit} returns to the wrong requester")
            want = {ST_SC: "ReadClean", ST_UC: "ReadUnique", 0: "ReadNoSnp"}[plan.grant]
            if name != want:
                self.fail(f"{owner}: direct memory read is {name}, the grant {STATE_NAMES[plan.grant]} needs {want}")
            if flit["excl"] != (1 if plan.resp_err == ERR_EXOK else 0):
                self.fail(f"{owner}: direct memory read excl={flit['excl']}, expected {int(plan.resp_err == ERR_EXOK)}")
        else:
            if name != "ReadNoSnp" or flit["return_txn_id"] != flit["txn_id"] or flit["excl"]:
                self.fail(f"{owner}: memory read to the node {flit} must be ReadNoSnp returning to the "
                          f"tracker, excl 0")
        if flit["part_id"] != owner.part_id:
            self.fail(f"{owner}: memory read {flit} part_id {flit['part_id']}, expected {owner.part_id}")

    def _atomic_memory_read(self, txn, node, flit):
        plan = self.plan_for(txn)
        source = getattr(plan, "atomic_source", None)
        if source is None:
            # Read ahead of the operand: allowed while neither the SLC nor a snoop has the line
            held = self.model.slc.lookup(txn.line)[1] is not None
            snooped = any(outcome.data is not None for outcome in plan.outcomes.values())
            source = "memory" if not held and not snooped and not plan.atomic_illegal else "the SLC or a snoop"
        if source != "memory" or plan.mem_reads:
            self.fail(f"{txn}: memory read {flit}, but the old line comes from {source}")
        plan.mem_reads += 1
        self._bind_tracker(plan, flit["txn_id"], f"memory read {flit}")
        if flit.opname() != "ReadNoSnp" or flit["return_nid"] != flit["src_id"] or flit["excl"]:
            self.fail(f"{txn}: memory read {flit} must be ReadNoSnp to the node")
        if node.number != self.model.cfg.mem_node(txn.addr) or flit["qos"] != txn.qos:
            self.fail(f"{txn}: memory read {flit} to node {node.number} or QoS wrong")

    def memory_write(self, node, flit, data, poison, cycle, enables=None):
        line = flit["addr"] >> 6
        expected_node = self.model.cfg.mem_node(flit["addr"])
        if node.number != expected_node:
            self.fail(f"memory write of {line:#x} went to node {node.number}, the map says {expected_node}")
        for attempt in range(1):
            for index, entry in enumerate(self.write_log):
                want_line, want_data, want_poison = entry
                if want_line == line:
                    # Data of a poisoned word is not specified
                    if want_poison != poison or not hnf_atomics.masked_equal(data, want_data, want_poison):
                        # Two queued writes of one line may leave in either order; the final memory
                        # check still sees which one memory kept
                        later = [i for i, e in enumerate(self.write_log) if e[0] == line and e[2] == poison
                                 and hnf_atomics.masked_equal(data, e[1], poison)]
                        if not later:
                            self.fail(f"memory write of {line:#x}: data {data:#x} poison {poison:#x}, expected "
                                      f"{want_data:#x} poison {want_poison:#x} ({self.writes_matched[line]} "
                                      f"writes of the line seen before)")
                        index = later[0]
                        entry = self.write_log[index]
                        self.notes.append(f"memory writes of {line:#x} out of the model's order")
                    want_name = "WriteNoSnpFull" if entry.enables == LINE_ENABLES else "WriteNoSnpPtl"
                    if flit.opname() != want_name or (enables is not None and enables != entry.enables):
                        self.fail(f"memory write of {line:#x}: {flit.opname()} with byte enables "
                                  f"{enables if enables is None else hex(enables)}, expected {want_name} with "
                                  f"{entry.enables:#x}")
                    del self.write_log[index]
                    self.writes_matched[line] += 1
                    return
        self.fail(f"memory write of {line:#x} that the model does not expect ({flit.opname()}, byte enables "
                  f"{enables if enables is None else hex(enables)}, {self.writes_matched[line]} writes of the line "
                  f"seen before)")

    def slc_locks(self, slc_set, txn):
        """SLC ways held by live trackers other than txn: (surely held, possibly held)."""
        sure = possible = 0
        for other, plan in self._near(self.by_slc_set, slc_set):
            if other is txn or plan.slc_set != slc_set:
                continue
            ways = self._table_slc_ways(plan)
            if not plan.retired and (other.held_ack is not None or not getattr(plan, "acked", False)):
                if other.held_ack is not None:
                    sure |= ways
                else:
                    possible |= ways
            elif plan.retired and self.env.cycle - (other.done_cycle or 0) < RETIRE_GRACE:
                possible |= ways

        # A back-invalidation's dirty answer may already have reached its way
        for items in self.back_invs.values():
            for back_inv in items:
                update = getattr(back_inv, "slc_update", None)
                answered = getattr(back_inv, "answered_cycle", None)
                if update is not None and update[0] == slc_set and (
                        answered is None or self.env.cycle - answered < RETIRE_GRACE):
                    possible |= 1 << update[1]
        return sure, possible & ~sure

    def _table_slc_ways(self, plan):
        """SLC ways that a request's passes may lock, read from the plan without the pass monitor."""
        opcode = plan.request.opcode
        ways = 0
        if getattr(plan, "atomic_illegal", False):
            return 0
        hit = plan.slc_way is not None and plan.slc_hit
        if opcode in SLC_UNUSED and not (opcode == "CleanUnique" and plan.grant == ST_UC):
            hit = False
        elif opcode in DATALESS_DROPS:
            hit = False
        if hit:
            ways |= 1 << plan.slc_way
        if plan.fill and plan.fill[2] is not None:
            ways |= 1 << plan.fill[2]
        return ways

    def memory_write_done(self, line, resp_err=ERR_OK):
        """The memory node sent Comp for a write of this line.

        Writes of a line ahead of a CleanShared or CleanInvalid get their Comp before its pass, so a
        Comp that comes while the CMO is decided and unanswered is for one of its own writes."""
        self.writes_in_memory[line] -= 1
        txn = self.head(line, self.env.cycle)
        plan = self.plans.get(txn) if txn is not None else None
        if plan is not None and txn.opcode in ("CleanShared", "CleanInvalid") and not getattr(plan, "comp_seen", False):
            self.model.cmo_write_answer(plan, resp_err)

    # Data to the requester
    def data_started(self, txn, cycle):
        """The first beat of a CompData: the read's deciding pass is over, so it is decided now, ahead of
        any flit seen in the same cycle or after it."""
        if txn not in self.plans:
            self._plan_for_data(txn, cycle)

    def _plan_for_data(self, txn, cycle):
        self._pass_retried_heads(txn)
        return self.plan_for(txn)

    def _pass_retried_heads(self, txn):
        """Earlier requests of the line that hold no tracker were retried, though their RetryAck may
        still be held up on RSP out; confirmed or refuted when it comes."""
        head = self.head(txn.line, self.env.cycle)
        while (head is not txn and head is not None and head not in self.plans and head.allow_retry
               and getattr(head, "tracker", None) is None):
            head.accepted = False
            head.presumed_retry = True
            self.presumed.append(head)
            head = self.head(txn.line, self.env.cycle)
        return head

    def comp_data(self, txn, cycle):
        plan = self.plans.get(txn)
        if plan is None:
            plan = self._plan_for_data(txn, cycle)
        if txn.opcode in hnf_atomics.ATOMICS:
            self._atomic_comp_data(txn, plan)
            return
        if plan.comp_data_seen:
            self.fail(f"{txn}: second CompData")
        plan.comp_data_seen = True
        source = plan.expected_data_source()
        origin = txn.data_origin
        beats = txn.beats
        first = beats[0]
        if source is None:
            self.fail(f"{txn}: CompData from {origin} before every snoop was answered")
        if source == "dmt":
            want_origin = f"memory {plan.mem_node}"
        elif source == "owner":
            want_origin = f"cluster {plan.snoop_targets[0]}"
        else:
            want_origin = "node"
        if origin != want_origin:
            self.fail(f"{txn}: CompData from {origin}, expected from {want_origin} (source {source})")
        if origin == "node":
            self._bind_tracker(plan, first["dbid"], f"CompData {first}")
            if first["src_id"] != self.node_id:
                self.fail(f"{txn}: CompData src_id {first['src_id']:#x}, expected the node {self.node_id:#x}")
        else:
            self._bind_tracker(plan, first["dbid"], f"CompData {first} from {origin}")
        if plan.trk is not None and plan.trk >= GENERAL_TRACKERS and not txn.opcode.startswith("Write"):
            self.fail(f"{txn} occupies reserved tracker {plan.trk}")
        if first["home_nid"] != self.node_id:
            self.fail(f"{txn}: CompData home_nid {first['home_nid']:#x}, expected {self.node_id:#x}")
        state, pass_dirty = resp_state(first["resp"])
        if state != plan.grant or pass_dirty:
            self.fail(f"{txn}: granted {STATE_NAMES[state]} pass_dirty={pass_dirty}, expected "
                      f"{STATE_NAMES[plan.grant]}")
        for beat in range(2):
            flit = beats[beat]
            if origin != "node":
                want_err = getattr(plan, "memory_beat_err", [plan.resp_err] * 2)[beat]
            else:
                want_err = plan.beat_err[beat]
            if flit["resp_err"] != want_err:
                self.fail(f"{txn}: beat {beat} resp_err {flit['resp_err']}, expected {want_err}")
            if origin == "node" and flit["qos"] != txn.qos:
                self.fail(f"{txn}: beat {beat} QoS {flit['qos']}, expected the request's {txn.qos}")
            if flit["be"] != BE_ALL:
                self.fail(f"{txn}: beat {beat} byte enables {flit['be']:#x}")
            if flit["tgt_id"] != txn.src or flit["txn_id"] != txn.txn_id:
                self.fail(f"{txn}: beat {beat} addressed to {flit['tgt_id']}/{flit['txn_id']}")
            want = beat_data(plan.data, beat) if plan.data is not None else None
            mask = 0
            for word in range(4):
                if not (beat_poison(plan.poison, beat) >> word) & 1:
                    mask |= ((1 << 64) - 1) << (64 * word)
            if want is not None and (flit["data"] & mask) != (want & mask):
                self.fail(f"{txn}: beat {beat} data {flit['data']:#x}, expected {want:#x}")
            want_poison = beat_poison(plan.poison, beat)
            if origin != "cluster" and flit["poison"] != want_poison:
                self.fail(f"{txn}: beat {beat} poison {flit['poison']:#x}, expected {want_poison:#x}")
        if plan.fill_clean and source == "mem_node" and not self.exact:
            self._defer_complete(plan)
        if txn.first_beat_cycle is not None and txn.sent_cycle is not None:
            self.latencies.append((txn, plan.source, txn.first_beat_cycle - txn.sent_cycle))
        self.checked_responses += 1

    def _atomic_comp_data(self, txn, plan):
        if plan.comp_data_seen or txn.opcode == "AtomicStore":
            self.fail(f"{txn}: unexpected CompData")
        plan.comp_data_seen = True
        if not getattr(plan, "placed", False):
            self.fail(f"{txn}: CompData before the operand and every snoop answer were in")
        first = txn.beats[0]
        if txn.data_origin != "node" or first["src_id"] != self.node_id or first["home_nid"] != self.node_id:
            self.fail(f"{txn}: CompData {first} from {txn.data_origin}, expected from the node")
        self._bind_tracker(plan, first["dbid"], f"CompData {first}")
        for beat in range(2):
            flit = txn.beats[beat]
            state, pass_dirty = resp_state(flit["resp"])
            if state or pass_dirty or flit["resp_err"] != plan.beat_err[beat] or flit["be"] != BE_ALL:
                self.fail(f"{txn}: beat {beat} {flit}, expected state I, resp_err {plan.beat_err[beat]} and "
                          f"every byte enabled")
            if flit["tgt_id"] != txn.src or flit["txn_id"] != txn.txn_id or flit["qos"] != txn.qos:
                self.fail(f"{txn}: beat {beat} addressed to {flit['tgt_id']}/{flit['txn_id']} QoS {flit['qos']}")
            want_poison = beat_poison(plan.poison, beat)
            if flit["poison"] != want_poison:
                self.fail(f"{txn}: beat {beat} poison {flit['poison']:#x}, expected {want_poison:#x}")
        if not hnf_atomics.masked_equal(txn.data, plan.data, plan.poison):
            self.fail(f"{txn}: old line {txn.data:#x}, expected {plan.data:#x}")
        self.checked_responses += 1

    def comp_ack(self, txn, cycle):
        plan = self.plans[txn]
        plan.acked = True
        self._maybe_retire(plan)

    def _maybe_retire(self, plan):
        if plan.retired or not getattr(plan, "acked", False):
            return
        if plan.stash_target is not None and not getattr(plan, "finished_stash", False):
            return
        if set(plan.outcomes) != set(plan.snoop_targets) or plan.snooped != set(plan.snoop_targets):
            return
        txn = plan.txn
        plan.retired = True
        queue = self.queues[txn.line]
        if queue and queue[0] is txn:
            queue.popleft()
        elif txn in queue:
            self.fail(f"{txn} finished while an older request for its line is still open")
        self.completed.append(txn)
        if len(self.completed) > 4096:
            self.completed = self.completed[-1024:]

    def retire_back_invs(self):
        for items in self.back_invs.values():
            for back_inv in items:
                if not back_inv.retired and set(back_inv.outcomes) == set(back_inv.targets()):
                    back_inv.retired = True

    def stash_data(self, agent, line, beats, cycle):
        for plan in self.plans.values():
            # An earlier stash of the line to the same cluster may still be listed, so finished ones are skipped
            if getattr(plan, "finished_stash", False):
                continue
            if getattr(plan, "stash_accepted", False) and plan.stash_target == agent.nid and plan.request.line == line:
                data = beat_data_join_flits(beats)
                poison = sum(flit["poison"] << (P["WORDS_PER_BEAT"] * beat) for beat, flit in beats.items())
                want_poison = getattr(plan, "stash_poison", 0)
                want_err = getattr(plan, "stash_beat_err", [ERR_OK, ERR_OK])
                got_err = [beats[beat]["resp_err"] for beat in range(2)]
                if got_err != want_err:
                    self.fail(f"stash data to cluster {agent.nid}: resp_err {got_err}, expected {want_err}")
                if poison != want_poison or not hnf_atomics.masked_equal(data, plan.stash_line, want_poison):
                    self.fail(f"stash data to cluster {agent.nid}: {data:#x} poison {poison:#x}, expected "
                              f"{plan.stash_line:#x} poison {want_poison:#x}")
                plan.finished_stash = True
                self._advance(plan)
                return
        self.fail(f"cluster {agent.nid} got stash data for {line:#x} without an accepted stash")

    # Copy-backs, writes, dataless requests and Evict
    def response(self, txn, flit, cycle):
        """CompDBIDResp, DBIDResp or Comp to the requester of a non-read request."""
        plan = self.plans.get(txn)
        if plan is None:
            head = self.head(txn.line, cycle)
            if head is not txn:
                self.fail(f"{flit.opname()} for {txn} while {head} is ahead of it on the line")
            plan = self.plan_for(txn)
        name = flit.opname()
        self._bind_tracker(plan, flit["dbid"], f"{name} {flit}")
        if flit["src_id"] != self.node_id or flit["qos"] != txn.qos:
            self.fail(f"{txn}: {flit} src_id or QoS wrong")
        if name in ("CompDBIDResp", "DBIDResp"):
            if name != plan.response:
                self.fail(f"{txn}: got {name}, expected {plan.response}")
            if flit["resp"] or flit["resp_err"]:
                self.fail(f"{txn}: {name} must carry state I and OK")
            plan.dbid_seen = True
            return
        # Comp
        if txn.opcode in hnf_atomics.ATOMICS and txn.opcode != "AtomicStore":
            self.fail(f"{txn}: got Comp, expected CompData")
        if plan.response == "Comp":
            if set(plan.outcomes) != set(plan.snoop_targets):
                self.fail(f"{txn}: Comp before every snoop was answered")
            if txn.opcode in ("CleanShared", "CleanInvalid"):
                self._advance(plan)
                if any(entry[0] == txn.line for entry in self.write_log) or self.writes_in_memory[txn.line] > 0:
                    self.fail(f"{txn}: Comp before memory answered every write of the line")
        else:
            if not getattr(plan, "placed", False):
                self.fail(f"{txn}: Comp before the write was placed")
            if (plan.stash_target is not None and not getattr(plan, "stash_withheld", False)
                    and not getattr(plan, "stash_answered", False)):
                self.fail(f"{txn}: Comp before the stash target answered")
        state, pass_dirty = resp_state(flit["resp"])
        want = plan.grant if txn.opcode in ("CleanUnique", "MakeUnique") else 0
        if state != want or pass_dirty or flit["resp_err"] != plan.resp_err:
            self.fail(f"{txn}: Comp {STATE_NAMES[state]} resp_err {flit['resp_err']}, expected "
                      f"{STATE_NAMES[want]} resp_err {plan.resp_err}")
        plan.comp_seen = True
        if txn.opcode not in ("CleanUnique", "MakeUnique"):
            plan.acked = True
        self._advance(plan)

    def write_data_sent(self, txn, cycle):
        plan = self.plans[txn]
        plan.data_sent = True
        self._advance(plan)

    def _advance(self, plan):
        """Completing steps of non-read requests once their inputs are in."""
        txn = plan.txn
        op = txn.opcode
        answered = set(plan.outcomes) == set(plan.snoop_targets)
        if op in ("WriteBackFull", "WriteBackPtl", "WriteCleanFull", "WriteEvictFull"):
            if getattr(plan, "data_sent", False) and not getattr(plan, "placed", False):
                plan.placed = True
                state = txn.sent_state
                enables = txn.write_be if op == "WriteBackPtl" else LINE_ENABLES
                plan.copy_back_result = self.model.copy_back_data(plan, txn.write_data or 0, enables, state, 0,
                                                                  txn.write_poison)
                plan.acked = True
        elif op in ("CleanShared", "CleanInvalid", "MakeInvalid"):
            if answered and not getattr(plan, "placed", False):
                plan.placed = True
                self.model.cmo_answers(plan)
        elif op in ("CleanUnique", "MakeUnique"):
            if answered and not getattr(plan, "placed", False):
                plan.placed = True
                if op == "CleanUnique":
                    self.model.dirty_answers_to_memory(plan)
        elif op in hnf_atomics.ATOMICS:
            if answered and getattr(plan, "data_sent", False) and not getattr(plan, "placed", False):
                plan.placed = True
                sure = 0 if self.exact else self.slc_locks(self.model.geo.slc_set(txn.line), txn)[0]
                hnf_atomics.atomic_data(self.model, plan, txn.write_data or 0, txn.write_poison, base_locked=sure)
        elif op.startswith("Write"):
            if answered and getattr(plan, "data_sent", False) and not getattr(plan, "placed", False):
                plan.placed = True
                line = self.model.write_data(plan, txn.write_data, txn.write_be, cancel=txn.cancel,
                                             poison=txn.write_poison)
                if getattr(plan, "stash_withheld", False):
                    plan.finished_stash = True
                elif plan.stash_target is not None:
                    plan.stash_offered = True
        self._maybe_retire(plan)

    # End of test
    def final_check(self):
        self.apply_pending()
        self.retire_back_invs()
        problems = []
        for txn, plan in self.plans.items():
            if not plan.retired:
                problems.append(f"{txn} never finished (snooped {sorted(plan.snooped)}, answered "
                                f"{sorted(plan.outcomes)}, CompData {plan.comp_data_seen})")
        for line, items in self.back_invs.items():
            for back_inv in items:
                if not back_inv.retired:
                    problems.append(f"back-invalidation of {line:#x} left clusters "
                                    f"{sorted(set(back_inv.targets()) - set(back_inv.outcomes))} unanswered")
        for line, queue in self.queues.items():
            for txn in queue:
                if txn.accepted is not False and txn not in self.plans:
                    problems.append(f"{txn} got no response")
        for trk, owner in self.live.items():
            problems.append(f"tracker {trk} ({owner}) never retired")
        for txn, plan in self.plans.items():
            if plan.array_steps:
                problems.append(f"{txn} never took the completing pass that places its data")
        for line, data, poison in self.write_log:
            problems.append(f"expected memory write of {line:#x} never came")
        for txn in self.waiting_retry:
            problems.append(f"{txn} was retried and never granted a credit")
        for txn in self.presumed:
            problems.append(f"{txn} was passed by a later request for its line and never got RetryAck")
        store = self.env.store
        for line, (data, poison) in self.model.memory.items():
            got = store.read(line)
            if got[1] != poison or not hnf_atomics.masked_equal(got[0], data, poison):
                problems.append(f"memory line {line:#x} holds {got[0]:#x}/{got[1]:#x}, expected {data:#x}/{poison:#x}")
        for line, (data, poison) in store.lines.items():
            if line not in self.model.memory:
                problems.append(f"memory line {line:#x} was written, the model wrote nothing there")
        for nid, agent in self.env.requesters.items():
            for line, (state, _) in agent.lines.items():
                entry = self.model.sf.entry(line)
                if entry is None or not (entry.presence >> nid) & 1:
                    problems.append(f"cluster {nid} holds {line:#x} in {STATE_NAMES[state]}, the model SF "
                                    f"does not show it")
        if problems:
            raise Mismatch("; ".join(problems[:20]) + (f" (and {len(problems) - 20} more)" if len(problems) > 20 else ""))
