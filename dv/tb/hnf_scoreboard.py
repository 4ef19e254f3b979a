"""Checks every flit at the node's ports against the reference model."""

import collections

import hnf_atomics
from hnf_arrays import SnoopFilter, lock_subsets
from hnf_flits import BE_ALL, P, ST_SC, ST_UC, beat_data, beat_poison, resp_state


def beat_data_join_flits(beats):
    return sum(beats[beat]["data"] << (256 * beat) for beat in beats)
from hnf_model import (ERR_DERR, ERR_EXOK, ERR_NDERR, ERR_OK, LINE_ENABLES, N_CLUSTER, N_RSV_TRK, N_TRK, BackInvalidation,
                       ModelError, Request, SnoopOutcome, STATE_NAMES)

GENERAL_TRACKERS = N_TRK - N_RSV_TRK
PLACING_OPS = ("WriteBackFull", "WriteCleanFull", "WriteEvictFull")
CLEAN_INVALID_SENDERS = ("CleanUnique", "CleanInvalid", "WriteUniquePtl", "WriteUniquePtlStash")
RETIRE_GRACE = 64
STARVE_THRESH_RESET = 0x100
GRANT_SLACK = 16


class Mismatch(AssertionError):
    pass


class LoggedWrite(tuple):
    """A memory write the model made: (line, data, poison), with its byte enables beside."""

    enables = LINE_ENABLES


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
        self.sf_touches = {}
        self.sf_clearers = {}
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
        self.pending = collections.defaultdict(list)
        self.memory_writes_seen = 0
        self.writes_matched = collections.Counter()
        self.model.on_mem_write = self._model_wrote
        self.model.victim_hint = self._slc_victim_in_ram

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
        self.sf_touches.clear()
        self.sf_clearers.clear()
        self.back_invs.clear()
        self.waiting_retry.clear()
        self.granted.clear()
        self.retry_entries = {}
        self.starve_thresh = STARVE_THRESH_RESET
        self.presumed = []
        # A node reset loses every pass still due and every write-back not yet sent
        self.pending.clear()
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
        return live + recent + held + back_invs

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

    # Completing passes: their time is not seen at the ports, so they stay pending until an
    # observation orders them against other passes of their SLC set
    def defer(self, plan, action):
        """action(extra_locks) runs the completing pass with some more ways locked by other trackers."""
        slc_set = self.model.geo.slc_set(plan.request.line)
        _, possible = self.slc_locks(slc_set, plan.txn)
        self.pending[slc_set].append((plan, action, (possible, self.order)))

    def apply_pending(self, slc_set=None, upto=None, all_locked=False):
        """Apply pending passes of one set (or all), oldest first, up to and including plan upto."""
        sets = [slc_set] if slc_set is not None else list(self.pending)
        for index in sets:
            queue = self.pending.get(index, [])
            while queue:
                plan, action, (possible, since) = queue.pop(0)
                if all_locked:
                    # Trackers decided after the pass was due may also have held their ways during it
                    for other in self.plans.values():
                        if other is not plan and other.slc_set == index and other.decided_seq >= since:
                            if other.slc_hit and other.slc_way is not None:
                                possible |= 1 << other.slc_way
                action(possible if all_locked else 0)
                if plan is upto:
                    return

    def _decide(self, txn, request, locked, evidence):
        slc_set = self.model.geo.slc_set(txn.line)
        # Ways of trackers still live when the decision is seen are taken as locked at its pass, the
        # likelier case; another victim is still accepted when its write-back shows it
        slc_locked, _ = self.slc_locks(slc_set, txn)
        for other, plan in self._near(self.by_slc_set, slc_set):
            if other is not txn and not plan.retired:
                if plan.slc_way is not None and plan.slc_hit:
                    slc_locked |= 1 << plan.slc_way
                if plan.fill and plan.fill[2] is not None:
                    slc_locked |= 1 << plan.fill[2]
        waiting = self.pending.get(slc_set)
        same_line = [entry[0] for entry in waiting or [] if entry[0].request.line == txn.line]
        if same_line:
            self.apply_pending(slc_set, upto=same_line[-1])
            waiting = self.pending.get(slc_set)
        if not waiting:
            return self.model.decide(request, sf_locked=locked, slc_locked=slc_locked)
        if evidence is None:
            self.apply_pending(slc_set)
            return self.model.decide(request, sf_locked=locked, slc_locked=slc_locked)
        before = self.model.snapshot_sets({slc_set}, {self.model.geo.sf_set(txn.line)})
        log_length = len(self.write_log)
        saved = list(waiting)
        self.apply_pending(slc_set)
        plan = self.model.decide(request, sf_locked=locked, slc_locked=slc_locked)
        if evidence(plan):
            return plan
        self.model.restore_sets(before)
        del self.write_log[log_length:]
        self.pending[slc_set] = saved
        plan = self.model.decide(request, sf_locked=locked, slc_locked=slc_locked)
        if evidence(plan):
            self.notes.append(f"{txn} decided before {len(saved)} pending pass(es) of its set")
            return plan
        self.model.restore_sets(before)
        del self.write_log[log_length:]
        self.pending[slc_set] = list(saved)
        self.apply_pending(slc_set, all_locked=True)
        plan = self.model.decide(request, sf_locked=locked, slc_locked=slc_locked)
        if evidence(plan):
            self.notes.append(f"{txn} decided after {len(saved)} pending pass(es) that found their ways locked")
            return plan
        self.model.restore_sets(before)
        del self.write_log[log_length:]
        self.pending[slc_set] = saved
        self.apply_pending(slc_set)
        return self.model.decide(request, sf_locked=locked, slc_locked=slc_locked)

    def plan_for(self, txn, evidence=None):
        plan = self.plans.get(txn)
        if plan is None:
            if getattr(txn, "presumed_retry", False):
                self.fail(f"{txn} was served after a later request for its line")
            if txn.accepted is None:
                txn.accepted = True
            request = Request(txn.src, txn.txn_id, txn.opcode, txn.addr, txn.qos, txn.excl, txn.instr,
                              txn.part_id, txn.opcode)
            sure, possible = self._sf_locks(self.model.geo.sf_set(txn.line), txn)
            locked = sure | possible
            if possible and locked & 0xFFFF == 0xFFFF:
                # A pass was seen, so a way only possibly held (by a tracker that retired about then) was free
                locked = sure
            request.stash_valid = 1 if txn.stash_nid is not None else 0
            request.stash_nid = txn.stash_nid or 0
            request.size = getattr(txn, "size", 6)
            request.atomic_op = getattr(txn, "atomic_op", 0)
            sf_set = self.model.geo.sf_set(txn.line)
            clears = self.model.sf.clears.get(sf_set, 0)
            before = [entry.copy() for entry in self.model.sf.row(sf_set)]
            plan = self._decide(txn, request, locked, evidence)
            plan.txn = txn
            cleared = self.model.sf.clears.get(sf_set, 0) != clears
            if plan.sf_way is not None:
                self._open_nru_bits(sf_set, before, txn, cleared)
                self.sf_touches[(sf_set, txn.line)] = txn
            if cleared:
                self.sf_clearers[sf_set] = self.sf_clearers.get(sf_set, [])[-1:] + [txn]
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
        for items in self.back_invs.values():
            for back_inv in items:
                if not back_inv.retired and back_inv.sf_set == sf_set:
                    sure |= 1 << back_inv.sf_way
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
        if back_inv_snoop:
            repaired = self._repair_victim(line) or self._swap_victims(line)
            if repaired is not None:
                return repaired
        txn = self.head(line, cycle)
        if (back_inv_snoop and txn is not None and txn not in self.plans
                and (txn.qos != 15 or txn.opcode not in CLEAN_INVALID_SENDERS)):
            # The victim's own request may still sit in the REQ buffer without a tracker, so the line may
            # be taken; the back-invalidation then belongs to another request of the SF set
            found = self._decide_set_waiters(line, cycle, exclude=line)
            if found is not None:
                return found
        if txn is None:
            # A back-invalidation of a request not yet seen: decide the waiting requests of this SF set
            found = self._decide_set_waiters(line, cycle)
            if found is not None:
                return found
            repaired = self._repair_victim(line)
            if repaired is not None:
                return repaired
            sf_set = self.model.geo.sf_set(line)
            row = [(hex(self.model.geo.sf_line(sf_set, e.tag)), hex(e.presence), e.unique, e.nru) if e.valid else "-"
                   for e in self.model.sf.row(sf_set)]
            ram = ""
            try:
                import hnf_common
                if hnf_common.ARRAY_PATHS is not None:
                    rows = hnf_common.read_rows(self.env, "sf", [sf_set])[sf_set]
                    ram = "; the RAM row is " + str([
                        (hex(self.model.geo.sf_line(sf_set, e[1])), hex(e[2]), e[3], e[4]) if e[0] else "-"
                        for e in rows])
            except (AttributeError, KeyError, IndexError, TypeError):
                ram = "; the RAM row could not be read"
            self.fail(f"{what} for line {line:#x}, which no request or back-invalidation holds; the model's "
                      f"SF set {sf_set:#x} is {row}{ram}")
        return txn

    def _decide_set_waiters(self, line, cycle, exclude=None):
        """Decide the undecided head requests of the line's SF set, oldest first, until one of them turns
        out to back-invalidate the line."""
        sf_set = self.model.geo.sf_set(line)
        waiting = sorted((other for queue in self.queues.values() for other in queue
                          if other.accepted is not False and other not in self.plans and other.line != exclude
                          and self.model.geo.sf_set(other.line) == sf_set), key=lambda t: t.order)
        for other in waiting:
            if self.head(other.line, cycle) is not other:
                continue
            self.plan_for(other)
            for back_inv in self.back_invs.get(line, []):
                if not back_inv.retired:
                    return back_inv
            repaired = self._repair_victim(line)
            if repaired is not None:
                return repaired
        return None

    def overlapped(self, first, second):
        """Whether two requests were in the node at once, so that the ports do not order their passes."""
        def end(txn):
            return (txn.done_cycle if txn.done_cycle is not None else self.env.cycle) + RETIRE_GRACE
        if first.sent_cycle is None or second.sent_cycle is None:
            return False
        return first.sent_cycle <= end(second) and second.sent_cycle <= end(first)

    def sf_uncertain(self, sf_set, row, current=None):
        """Ways of an SF row whose NRU bit depends on the order of passes that the ports do not give.

        An entry's bit is uncertain where it was left open, or where the request that last touched it
        was in the node together with a request that recently cleared the set's NRU bits, or with the
        current request."""
        uncertain = 0
        clearers = self.sf_clearers.get(sf_set, [])
        for way, entry in enumerate(row):
            if not entry.valid:
                continue
            if entry.open:
                uncertain |= 1 << way
                continue
            toucher = self.sf_touches.get((sf_set, self.model.geo.sf_line(sf_set, entry.tag)))
            if toucher is None:
                continue
            others = clearers + ([current] if current is not None else [])
            if any(other is toucher or self.overlapped(toucher, other) for other in others):
                uncertain |= 1 << way
        return uncertain

    def _open_nru_bits(self, sf_set, before, txn, cleared):
        """Mark the NRU bits that another order of passes may have left different after txn's pass.

        A clear that depended on an open bit may not have happened in the node, and one that did not
        happen may have. An entry touched by a request that was in the node together with txn may have
        been touched after txn's clear, and txn's own entry may have been cleared by theirs."""
        geo = self.model.geo
        row = self.model.sf.row(sf_set)
        open_before = self.sf_uncertain(sf_set, before, txn)
        own = None
        for way, entry in enumerate(row):
            if entry.valid and geo.sf_line(sf_set, entry.tag) == txn.line:
                own = way
        touchers = {way: self.sf_touches.get((sf_set, geo.sf_line(sf_set, entry.tag)))
                    for way, entry in enumerate(row) if entry.valid and way != own}
        together = [way for way, toucher in touchers.items() if toucher is not None and self.overlapped(toucher, txn)]
        if own is not None:
            row[own].open = False
        if cleared:
            depended = any((open_before >> way) & 1 for way, entry in enumerate(before)
                           if entry.valid and geo.sf_line(sf_set, entry.tag) != txn.line)
            for way in touchers:
                if way in together or (depended and before[way].valid and before[way].nru and not row[way].nru):
                    row[way].open = True
            if own is not None and together:
                row[own].open = True
        elif all(entry.nru or entry.open or (open_before >> way) & 1 for way, entry in enumerate(row) if entry.valid):
            for way in touchers:
                row[way].open = True

    def _victim_allowed(self, plan, victim, sure, possible):
        """How the victim rule can give this way of the row that the pass saw, or False.

        Locks depend on timing, so any subset of the possible locks may be left out. Where a set's
        entries sit and which NRU bits are set also depend on the order of passes, which the ports do
        not show, so the rule is applied to the set's contents as well: the victim is not surely
        locked, and its NRU bit may be clear, or every unlocked entry's bit may be set."""
        pre = plan.sf_pre
        trial = SnoopFilter(self.model.geo)
        for extra in lock_subsets(possible):
            trial.sets[plan.sf_set] = [entry.copy() for entry in pre]
            if trial.choose_victim(plan.sf_set, sure | extra) == victim:
                return "given by the locks"
        if (sure >> victim) & 1:
            return False
        uncertain = self.sf_uncertain(plan.sf_set, pre, plan.txn)

        def may_be(way, value):
            return pre[way].nru == value or (uncertain >> way) & 1

        unlocked = [way for way in range(len(pre)) if pre[way].valid and not ((sure | possible) >> way) & 1]
        if may_be(victim, 0) or all(may_be(way, 1) for way in unlocked + [victim]):
            return f"taken by the set's contents (NRU bits {uncertain:#06x} open)"
        return False

    def _move_victim(self, plan, line, later):
        """Give the pass the node's victim after later passes of the set were decided: the predicted
        victim's entry comes back, and the new entry takes the way of the node's victim."""
        sf_set = plan.sf_set
        geo = self.model.geo
        old = plan.back_inv
        if any(other.request.line in (line, old.line) for other in later):
            return False
        if any(other.back_inv is not None and other.back_inv.line == line for other in later):
            return False
        row = self.model.sf.row(sf_set)
        lines = [geo.sf_line(sf_set, entry.tag) if entry.valid else None for entry in row]
        if old.line in lines or line not in lines or lines[plan.sf_way] != plan.request.line:
            return False
        victim = lines.index(line)
        entry = row[victim]
        row[victim] = row[plan.sf_way]
        row[plan.sf_way] = plan.sf_pre[old.sf_way].copy()

        # Later passes of the set saw the row with the new entry in the predicted victim's way. Give
        # them the row as the node had it, so that one of them can still take the predicted victim.
        for other in later:
            pre = getattr(other, "sf_pre", None)
            if pre is None or len(pre) <= max(victim, plan.sf_way):
                continue
            pre[victim] = pre[plan.sf_way]
            pre[plan.sf_way] = plan.sf_pre[old.sf_way].copy()
        plan.back_inv = BackInvalidation(line, entry.presence, entry.unique, sf_set, victim)
        plan.sf_way = victim
        return True

    def _repair_victim(self, line):
        """A back-invalidation of another victim than predicted, which the victim rule also allows."""
        sf_set = self.model.geo.sf_set(line)
        every = self.by_sf_set.get(sf_set, {})
        for txn, plan in self._near(self.by_sf_set, sf_set):
            back_inv = plan.back_inv
            if back_inv is None or back_inv.snooped or back_inv.sf_set != sf_set:
                continue
            ways = [way for way, entry in enumerate(plan.sf_pre)
                    if entry.valid and self.model.geo.sf_line(sf_set, entry.tag) == line]
            if not ways:
                continue
            sure, possible = self._sf_locks(sf_set, txn, row=plan.sf_pre)
            allowed = self._victim_allowed(plan, ways[0], sure, possible)
            if not allowed:
                continue
            later = [other for other in every.values() if other.sf_set == sf_set and other.decided_seq > plan.decided_seq]
            others = ((1 << len(plan.sf_pre)) - 1) & ~(1 << ways[0])
            old = back_inv
            before = self.model.sf.snapshot(sf_set)
            if later:
                if not self._move_victim(plan, line, later):
                    continue
            elif not self.model.redo_sf_victim(plan, line, 0, base_locked=others):
                continue

            # The node's victim can change which pass found every bit set and cleared the others, so
            # the bits of requests in the node together with this one are open
            self._open_nru_bits(sf_set, before, txn, True)
            self.sf_clearers[sf_set] = self.sf_clearers.get(sf_set, [])[-1:] + [txn]
            self.back_invs[old.line].remove(old)
            new = plan.back_inv
            new.retired = False
            new.snooped = set()
            new.trk = None
            new.cause = txn
            self.back_invs[line].append(new)
            self.notes.append(f"SF victim of {txn} is {line:#x}, not {old.line:#x}, {allowed}")
            return new
        return None

    def _swap_victims(self, line):
        """Two passes of one SF set whose victims the node took the other way round.

        An earlier pass may take the line of a younger undecided tracker (Locks), which a later pass may
        not, because that tracker is older than the later one. The back-invalidations of the two then
        tell the ports nothing about which pass took which victim, so the earlier pass gets this line
        and the later one the victim that the scoreboard gave the earlier one."""
        geo = self.model.geo
        sf_set = geo.sf_set(line)
        row = self.model.sf.row(sf_set)
        ways = [way for way, entry in enumerate(row) if entry.valid and geo.sf_line(sf_set, entry.tag) == line]
        if not ways:
            return None
        here = ways[0]
        near = sorted(self._near(self.by_sf_set, sf_set), key=lambda item: item[1].decided_seq)
        for first_txn, first in near:
            taken = first.back_inv
            if taken is None or taken.sf_set != sf_set or not taken.snooped:
                continue
            first_ways = [way for way, entry in enumerate(first.sf_pre)
                          if entry.valid and geo.sf_line(sf_set, entry.tag) == line]
            if not first_ways:
                continue
            sure, possible = self._sf_locks(sf_set, first_txn, row=first.sf_pre)
            if not self._victim_allowed(first, first_ways[0], sure, possible):
                continue
            for second_txn, second in near:
                predicted = second.back_inv
                if (second.decided_seq <= first.decided_seq or predicted is None or predicted.snooped
                        or predicted.sf_set != sf_set or second.sf_way is None or not row[second.sf_way].valid
                        or geo.sf_line(sf_set, row[second.sf_way].tag) != second.request.line):
                    continue

                # The row that the later pass saw had the earlier pass taken this line
                saved = second.sf_pre
                pre = [entry.copy() for entry in saved]
                moved = [way for way, entry in enumerate(pre)
                         if entry.valid and geo.sf_line(sf_set, entry.tag) == first.request.line]
                kept = [way for way, entry in enumerate(pre)
                        if entry.valid and geo.sf_line(sf_set, entry.tag) == line]
                if not moved or not kept:
                    continue
                pre[kept[0]] = pre[moved[0]]
                pre[moved[0]] = first.sf_pre[taken.sf_way].copy()
                second.sf_pre = pre

                # In this order the earlier pass locks the way it took from this line, and the
                # back-invalidation it was given belongs to the later pass, so it locks nothing yet
                first_way, taken_retired = first.sf_way, taken.retired
                first.sf_way, taken.retired = kept[0], True
                sure, possible = self._sf_locks(sf_set, second_txn, row=pre)
                first.sf_way, taken.retired = first_way, taken_retired
                allowed = self._victim_allowed(second, moved[0], sure, possible)
                if not allowed:
                    second.sf_pre = saved
                    continue

                before = self.model.sf.snapshot(sf_set)
                entry = row[here]
                row[here] = row[second.sf_way]
                row[second.sf_way] = saved[predicted.sf_way].copy()
                first.back_inv = BackInvalidation(line, entry.presence, entry.unique, sf_set, here)
                second.back_inv = taken
                second.sf_way = here
                taken.cause = second_txn
                self.back_invs[predicted.line].remove(predicted)
                new = first.back_inv
                new.retired = False
                new.snooped = set()
                new.trk = None
                new.cause = first_txn
                self.back_invs[line].append(new)
                self._open_nru_bits(sf_set, before, second_txn, True)
                self.notes.append(f"SF victims of {first_txn} and {second_txn} taken the other way round")
                return new
        return None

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
        if plan.source == "snoop_unique" or plan.request.opcode == "ReadUnique":
            if outcome.cluster not in plan.snoop_targets or outcome.cluster in plan.outcomes:
                self.fail(f"unexpected snoop answer from {agent.nid} for {plan.request}")
            plan.outcomes[outcome.cluster] = outcome
            if set(plan.outcomes) == set(plan.snoop_targets):
                self.model.read_unique_answers(plan)
        else:
            self.model.snoop_response(plan, outcome)
            if pass_dirty and data is not None:
                sure, _ = self.slc_locks(self.model.geo.slc_set(plan.request.line), plan.txn)
                self.defer(plan, lambda extra: self.model.complete(plan, base_locked=sure | extra))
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
            self.apply_pending(self.model.geo.slc_set(line))
            if not hnf_atomics.stash_reads_memory(self.model, plan) or plan.mem_reads or name != "ReadNoSnp":
                self.fail(f"{owner}: memory read {flit}, but the old line of the stash is not in memory")
            plan.mem_reads += 1
            self._bind_tracker(plan, flit["txn_id"], f"memory read {flit}")
            return
        if owner not in self.plans:
            self._evicted_for_read(owner)
        plan = self.plan_for(owner, lambda plan: plan.expected_data_source() in ("dmt", "mem_node", None))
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
            self.apply_pending(self.model.geo.slc_set(txn.line))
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
        if not any(entry[0] == line for entry in self.write_log):
            self.apply_pending(self.model.geo.slc_set(line))
            for slc_set in list(self.pending):
                if not any(entry[0] == line for entry in self.write_log):
                    self.apply_pending(slc_set)
        if not any(entry[0] == line for entry in self.write_log):
            self._decide_placing_passes(line, cycle)
        for attempt in range(2):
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
            if attempt == 0 and not self._repair_fill(line):
                break
        self.fail(f"memory write of {line:#x} that the model does not expect ({flit.opname()}, byte enables "
                  f"{enables if enables is None else hex(enables)}, {self.writes_matched[line]} writes of the line "
                  f"seen before)")

    def _decide_placing_passes(self, line, cycle):
        """A write-back decided at a deciding pass (a copy-back's victim, a dropped SLC line) can reach
        memory before the response that shows the pass, so decide the open requests that may have made it."""
        slc_set = self.model.geo.slc_set(line)
        waiting = sorted((txn for queue in self.queues.values() for txn in queue
                          if txn.accepted is not False and txn not in self.plans
                          and (txn.line == line or txn.opcode in PLACING_OPS)
                          and self.model.geo.slc_set(txn.line) == slc_set),
                         key=lambda txn: txn.order)
        for txn in waiting:
            if self.head(txn.line, cycle) is not txn:
                continue
            self.plan_for(txn)
            if any(entry[0] == line for entry in self.write_log):
                return

    def slc_locks(self, slc_set, txn):
        """SLC ways held by live trackers other than txn: (surely held, possibly held)."""
        sure = possible = 0
        for other, plan in self._near(self.by_slc_set, slc_set):
            if other is txn or plan.slc_set != slc_set:
                continue
            ways = 0
            if plan.slc_way is not None and plan.slc_hit:
                ways |= 1 << plan.slc_way
            if plan.fill and plan.fill[2] is not None:
                ways |= 1 << plan.fill[2]
            if not plan.retired and (other.held_ack is not None or not getattr(plan, "acked", False)):
                if other.held_ack is not None:
                    sure |= ways
                else:
                    possible |= ways
            elif plan.retired and self.env.cycle - (other.done_cycle or 0) < RETIRE_GRACE:
                possible |= ways
        return sure, possible & ~sure

    def _evicted_for_read(self, txn):
        """The node reads memory for a line that the model still holds clean in the SLC. Where no
        pending pass of the set removes it, a fill that a lock moved onto it may have evicted it."""
        model = self.model
        line = txn.line
        slc_set = model.geo.slc_set(line)
        if model.slc.lookup(line)[1] is None:
            return
        before = model.snapshot_sets({slc_set}, {model.geo.sf_set(line)})
        log_length = len(self.write_log)
        saved = list(self.pending.get(slc_set, []))
        self.apply_pending(slc_set)
        way = model.slc.lookup(line)[1]
        model.restore_sets(before)
        del self.write_log[log_length:]
        self.pending[slc_set] = saved
        if way is None or model.slc.row(slc_set)[way].dirty:
            return
        self.fill_moved_by_lock(slc_set, lambda: model.slc.lookup(line)[1] is None, victim_line=line)

    def fill_moved_by_lock(self, set_index, explains, ram_rrip=None, victim_line=None):
        """A fill that took an invalid way which another tracker may still have locked at its pass.

        The node then ages the other candidates and evicts a valid line instead, which the ports do not
        show for a clean victim. Other ways that trackers in the node at the same time may have locked
        are left out in every combination, as for any victim. The model takes the first such outcome
        that explains() accepts: the victim line goes, the filled line moves to the victim's way (or the
        way empties if the line has left since), and the candidates that no pass has touched since are
        aged, or take the RAM's values within the aging step where the RAM is given."""
        model = self.model
        geo = model.geo
        plans = self.by_slc_set.get(set_index, {})
        fills = sorted(((txn, plan) for txn, plan in plans.items()
                        if plan.fill and plan.fill[0] == "fill" and plan.fill[3] is None
                        and getattr(plan, "fill_undo", None) is not None),
                       key=lambda item: -item[1].decided_seq)
        for txn, plan in fills:
            way = plan.fill[2]
            held = 0
            for other, other_plan in plans.items():
                if other is txn or not self.overlapped(txn, other):
                    continue
                if other_plan.slc_hit and other_plan.slc_way is not None:
                    held |= 1 << other_plan.slc_way
                if other_plan.fill and other_plan.fill[2] is not None:
                    held |= 1 << other_plan.fill[2]
            if not (held >> way) & 1:
                continue

            # The fill's choices with its way locked, on the row its pass saw
            undo = plan.fill_undo
            request = plan.request
            own = None
            if undo["occupancy"][request.part_id] >= model.cfg.cap_limits[request.part_id]:
                own = request.part_id
            choices = {}
            saved_row = model.slc.sets[set_index]
            for extra in lock_subsets(held & ~(1 << way)):
                trial = [entry.copy() for entry in undo["rows"]]
                model.slc.sets[set_index] = trial
                candidates = model.slc.candidates(set_index, model.cfg.way_masks[request.part_id],
                                                  (1 << way) | extra | undo["args"][3], model.cfg.group_on, own)
                before = {w: (trial[w].tag, trial[w].rrip) for w in candidates if trial[w].valid}
                victim = model.slc.choose_victim(set_index, candidates)
                if victim is None or not trial[victim].valid or trial[victim].dirty or victim in choices:
                    continue
                if victim_line is not None and geo.slc_line(set_index, trial[victim].tag) != victim_line:
                    continue
                choices[victim] = (trial[victim].tag, {tag: (rrip, trial[w].rrip - rrip) for w, (tag, rrip) in before.items()})
            model.slc.sets[set_index] = saved_row

            for victim, (victim_tag, aged) in choices.items():
                current = model.slc.row(set_index)
                if not current[victim].valid or current[victim].tag != victim_tag:
                    continue
                state = model.snapshot_sets({set_index}, set())
                filled = [w for w, entry in enumerate(current) if entry.valid and entry.tag == geo.slc_tag(request.line)]
                model.events["SLC_EVICT"] += 1
                model.occupancy[current[victim].part_id] -= 1
                if filled:
                    current[victim] = current[filled[0]].copy()
                    for table in (model.slc.data, model.slc_poison, model.corrupt):
                        if (set_index, filled[0]) in table:
                            table[(set_index, victim)] = table.pop((set_index, filled[0]))
                        else:
                            table.pop((set_index, victim), None)
                    model.slc.invalidate(set_index, filled[0])
                else:
                    model.slc.invalidate(set_index, victim)
                    model.slc_poison.pop((set_index, victim), None)
                    model.corrupt.pop((set_index, victim), None)
                for entry in model.slc.row(set_index):
                    if not entry.valid or entry.tag not in aged:
                        continue
                    rrip, step = aged[entry.tag]
                    if not step:
                        continue
                    if ram_rrip is not None:
                        if entry.rrip < ram_rrip.get(entry.tag, -1) <= min(3, entry.rrip + step):
                            entry.rrip = ram_rrip[entry.tag]
                    elif entry.rrip == rrip:
                        entry.rrip += step
                        entry.aged += (step,)
                if explains():
                    plan.fill = ("fill", set_index, victim, geo.slc_line(set_index, victim_tag))
                    self.notes.append(f"SLC set {set_index:#x}: fill of {txn} moved by a lock on way {way} onto a "
                                      f"clean line")
                    return True
                model.restore_sets(state)
        return False

    def _fills_overlapped(self, slc_set):
        """Whether two fills of the set were in the node together, so that the ways its lines sit in
        may differ from the model's (Order of passes)."""
        fills = [txn for txn, plan in self.by_slc_set.get(slc_set, {}).items()
                 if plan.fill and plan.fill[0] == "fill"]
        return any(self.overlapped(first, second) for index, first in enumerate(fills) for second in fills[index + 1:])

    def _slc_victim_in_ram(self, plan, slc_set):
        """The model's way of the line that the node's SLC row shows evicted by this fill, or None.

        Used only where fills of the set overlapped, so that the ways its lines sit in are not known
        from the ports. The row must hold exactly the model's lines with the new line in place of one of
        them, so that no other pass has changed it yet. The model still checks that its rules allow
        that victim."""
        import hnf_common

        live = [other for other in self.by_slc_set.get(slc_set, {}).values()
                if other is not plan and not other.retired and other.fill and other.fill[0] == "fill"]
        if hnf_common.ARRAY_PATHS is None or not (live or self._fills_overlapped(slc_set)):
            return None
        ram = hnf_common.read_rows(self.env, "slc", [slc_set])[slc_set]
        if ram is None:
            return None
        geo = self.model.geo
        in_ram = {entry[2] for entry in ram if entry[0]}
        if geo.slc_tag(plan.request.line) not in in_ram:
            return None
        row = self.model.slc.row(slc_set)
        gone = [way for way, entry in enumerate(row) if entry.valid and entry.tag not in in_ram]
        if len(gone) != 1:
            return None
        kept = {entry.tag for entry in row if entry.valid} - {row[gone[0]].tag}
        if in_ram != kept | {geo.slc_tag(plan.request.line)}:
            return None

        # A live request for the missing line may already have dropped it in the node (a CMO not yet
        # decided here), or not yet written it (an atomic whose memory read is still out), so its
        # absence is then no sign of this fill's victim
        gone_line = self.model.slc.line_of(slc_set, gone[0])
        for txn in self.queues.get(gone_line, []):
            if txn.accepted is not False and (txn not in self.plans or not self.plans[txn].retired):
                return None
        self.notes.append(f"SLC set {slc_set:#x}: victim of {plan.request} taken from the node's row (way {gone[0]})")
        return gone[0]

    def _repair_fill(self, line):
        """A dirty SLC victim other than the predicted one, which a different set of locks allows."""
        slc_set = self.model.geo.slc_set(line)
        candidates = [(txn, plan) for txn, plan in self.plans.items()
                      if getattr(plan, "fill_undo", None) is not None and plan.fill_undo["set"] == slc_set]

        # The set's latest fill first, then a fill that took a free way moved behind later ones
        tries = [(txn, plan, False) for txn, plan in candidates]
        tries += [(txn, plan, True) for txn, plan in sorted(candidates, key=lambda item: -item[1].decided_seq)
                  if not plan.retired or self.env.cycle - (txn.done_cycle or 0) < RETIRE_GRACE]
        for txn, plan, moved_behind in tries:
            locked = 0
            for other, other_plan in self.plans.items():
                if other is txn or other_plan.slc_set != slc_set:
                    continue
                recent = other_plan.retired and self.env.cycle - (other.done_cycle or 0) < RETIRE_GRACE
                if not other_plan.retired or recent:
                    if other_plan.slc_way is not None:
                        locked |= 1 << other_plan.slc_way
                    if other_plan.fill and other_plan.fill[2] is not None:
                        locked |= 1 << other_plan.fill[2]
            withdrawn = self.model.redo_fill(plan, line, locked, self._fills_overlapped(slc_set), moved_behind)
            if withdrawn is None:
                continue
            for gone in withdrawn:
                for index, entry in enumerate(self.write_log):
                    if entry[0] == gone:
                        del self.write_log[index]
                        break
            self.notes.append(f"SLC victim of {txn} is {line:#x} (locks)")
            return True
        return False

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
        head = self.head(txn.line, cycle)
        while head is not txn and head is not None and head not in self.plans and head.allow_retry:
            # Its RetryAck may still be held up on RSP out; confirmed or refuted when it comes
            head.accepted = False
            head.presumed_retry = True
            self.presumed.append(head)
            head = self.head(txn.line, cycle)
        if head is not txn:
            self.fail(f"CompData for {txn} while {head} is ahead of it on the line")
        origin = txn.data_origin
        entry = self.model.sf.entry(txn.line)
        snooped = entry and entry.unique and txn.opcode != "ReadNoSnp"
        if origin == "node" and self.model.cfg.dmt_en and not txn.instr and not snooped:
            # With direct transfer on, only an SLC hit brings such a read's data from the node
            self._keep_evicted_line(txn)
        elif origin.startswith("memory"):
            self._evicted_for_read(txn)

        def evidence(plan):
            source = plan.expected_data_source()
            return source is None or (origin == "node") == (source not in ("dmt", "owner"))

        return self.plan_for(txn, evidence)

    def _keep_evicted_line(self, txn):
        """The node serves a line from the SLC that an earlier fill of the model evicted. The read's
        own pass must then have come first and locked the line, so the fill chooses again with that
        way locked."""
        slc_set = self.model.geo.slc_set(txn.line)
        if self.model.slc.lookup(txn.line)[1] is not None:
            return
        for other, plan in self._near(self.by_slc_set, slc_set):
            undo = getattr(plan, "fill_undo", None)
            if other is txn or not plan.fill or plan.fill[0] != "fill" or plan.fill[3] != txn.line or undo is None:
                continue
            ways = [way for way, entry in enumerate(undo["rows"])
                    if entry.valid and self.model.geo.slc_line(slc_set, entry.tag) == txn.line]
            if undo["rows"][ways[0]].dirty and not any(entry[0] == txn.line for entry in self.write_log):
                # Its write-back already reached memory, so the node did evict it
                continue
            withdrawn = self.model.redo_fill_locked(plan, 1 << ways[0])
            if withdrawn is None:
                continue
            for gone in withdrawn:
                for index, entry in enumerate(self.write_log):
                    if entry[0] == gone:
                        del self.write_log[index]
                        break
            self.notes.append(f"SLC victim of {other} is not {txn.line:#x}, which {txn} kept locked")
            return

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
        if plan.fill_clean and source == "mem_node" and not getattr(plan, "fill_early", False):
            # Ways of trackers that surely still hold them are no candidates, and so are not aged
            sure, _ = self.slc_locks(self.model.geo.slc_set(plan.request.line), plan.txn)
            self.defer(plan, lambda extra: self.model.complete(plan, base_locked=sure | extra))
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
            if getattr(plan, "stash_accepted", False) and plan.stash_target == agent.nid and plan.request.line == line:
                data = beat_data_join_flits(beats)
                poison = sum(flit["poison"] << (P["WORDS_PER_BEAT"] * beat) for beat, flit in beats.items())
                want_poison = getattr(plan, "stash_poison", 0)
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
            if plan.stash_target is not None and not getattr(plan, "stash_answered", False):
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
                self.defer(plan, lambda extra: self.model.copy_back_data(
                    plan, txn.write_data or 0, enables, state, 0, txn.write_poison))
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
                slc_set = self.model.geo.slc_set(txn.line)
                self.apply_pending(slc_set)
                sure, _ = self.slc_locks(slc_set, txn)
                hnf_atomics.atomic_data(self.model, plan, txn.write_data or 0, txn.write_poison, base_locked=sure)
        elif op.startswith("Write"):
            if answered and getattr(plan, "data_sent", False) and not getattr(plan, "placed", False):
                plan.placed = True
                line = self.model.write_data(plan, txn.write_data, txn.write_be, cancel=txn.cancel,
                                             poison=txn.write_poison)
                if plan.stash_target is not None:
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
