"""Transaction-level reference model of the home node."""

import collections
import copy
import random

from hnf_arrays import Geometry, Slc, SnoopFilter
import shn_pkg

REQ_CODES = {}
for _name, _code in shn_pkg.load().enums["shn_req_op_e"].items():
    REQ_CODES["".join(word.capitalize() for word in _name[4:].split("_"))] = _code

ST_I, ST_SC, ST_UC, ST_UD = 0, 1, 2, 3
STATE_NAMES = {ST_I: "I", ST_SC: "SC", ST_UC: "UC", ST_UD: "UD"}
ERR_OK, ERR_EXOK, ERR_DERR, ERR_NDERR = 0, 1, 2, 3

ERRK_ECC_CE, ERRK_ECC_UE, ERRK_PROTOCOL, ERRK_UNMAPPED, ERRK_MEM_ERR, ERRK_LINK = range(6)
IRQ_ENABLE_RESET = 0x3E

N_CLUSTER = 32
N_TRK = 64
N_RSV_TRK = 4
LINE_BYTES = 64
LINE_ENABLES = (1 << LINE_BYTES) - 1
WORDS = 8


# Requests whose completing passes the Copy-backs and Writes sections name
PASSES_GIVEN = ("WriteBackFull", "WriteBackPtl", "WriteCleanFull", "WriteEvictFull", "WriteUniqueFull",
                "WriteUniquePtl", "WriteNoSnpFull", "WriteNoSnpPtl", "Evict")


def merge_poison(old, new, byte_enables):
    """Poison of a merged line, one bit a 64-bit word.

    A partly written word is poisoned by either side, because it keeps bytes of the old word and
    takes bytes of the new one. Only a fully written word drops the old word's poison."""
    out = 0
    for word in range(8):
        written = (byte_enables >> (8 * word)) & 0xFF
        bit = 1 << word
        if written and new & bit:
            out |= bit
        if written != 0xFF and old & bit:
            out |= bit
    return out


class ModelError(AssertionError):
    """The node did something the specification does not allow."""


class PassReplays(ModelError):
    """The pass the model was given must replay, because every way of its SF set is locked. The
    model may already have applied part of the pass, so a run cannot go on after it."""

    def __init__(self, sf_set, locked):
        super().__init__(f"every way of SF set {sf_set:#x} is locked (locks {locked:#06x}), so the pass must replay")
        self.sf_set = sf_set
        self.locked = locked


class Region:
    def __init__(self, base, limit, first_node=0, node_cnt_log2=0, granule_log2=0, valid=True):
        self.valid = valid
        self.base = base
        self.limit = limit
        self.first_node = first_node
        self.node_cnt_log2 = node_cnt_log2
        self.granule_log2 = granule_log2

    def contains(self, addr):
        return self.valid and self.base <= addr >> 12 << 12 <= self.limit

    def node(self, addr):
        granule = addr >> (8 + self.granule_log2)
        return (self.first_node + (granule & ((1 << self.node_cnt_log2) - 1))) % 8


def reset_regions():
    """After reset region 0 maps every address to memory node 0."""
    return [Region(0, (1 << 48) - 4096)]


class Config:
    def __init__(self, node_id=0x40, dmt_en=True, dct_en=True, instr_alloc_en=False, regions=None):
        self.node_id = node_id
        self.dmt_en = dmt_en
        self.dct_en = dct_en
        self.instr_alloc_en = instr_alloc_en
        self.regions = reset_regions() if regions is None else list(regions)
        self.way_masks = collections.defaultdict(lambda: 0xFFFF)
        self.cap_limits = collections.defaultdict(lambda: 32768)
        self.group_on = 0xF

    def mem_node(self, addr):
        for region in self.regions:
            if region.contains(addr):
                return region.node(addr)
        return None


def memory_init(line, seed=0x5E5C):
    """Initial memory contents, a fixed function of the line address."""
    generator = random.Random((seed << 48) ^ line)
    return generator.getrandbits(LINE_BYTES * 8)


class Request:
    """A request as the requester sent it."""

    def __init__(self, src, txn_id, opcode, addr, qos=0, excl=0, instr=0, part_id=0, name="", size=6,
                 atomic_op=0, stash_valid=0, stash_nid=0):
        self.src = src
        self.txn_id = txn_id
        self.opcode = opcode
        self.addr = addr
        self.line = addr >> 6
        self.qos = qos
        self.excl = excl
        self.instr = instr
        self.part_id = part_id
        self.name = name or opcode
        self.size = size
        self.atomic_op = atomic_op
        self.stash_valid = stash_valid
        self.stash_nid = stash_nid

    @property
    def served(self):
        """The opcode the request is served as. An I/O requester's coherent reads are ReadOnce."""
        if self.src >= N_CLUSTER and self.opcode in ("ReadShared", "ReadClean", "ReadUnique"):
            return "ReadOnce"
        return self.opcode

    def __repr__(self):
        return f"{self.name}(src={self.src},txn={self.txn_id},addr={self.addr:#x})"


class SnoopOutcome:
    def __init__(self, cluster, state, pass_dirty=0, data=None, poison=0, forwarded=False, fwd_state=None):
        self.cluster = cluster
        self.state = state
        self.pass_dirty = pass_dirty
        self.data = data
        self.poison = poison
        self.forwarded = forwarded
        self.fwd_state = fwd_state


class BackInvalidation:
    def __init__(self, line, presence, unique, sf_set, sf_way):
        self.line = line
        self.presence = presence
        self.unique = unique
        self.sf_set = sf_set
        self.sf_way = sf_way
        self.outcomes = {}
        self.mem_writes = []

    def targets(self):
        return [c for c in range(N_CLUSTER) if (self.presence >> c) & 1]


class Plan:
    """What the node must do for one request, decided at its deciding pass."""

    def __init__(self, request):
        self.request = request
        self.unmapped = False
        self.mem_node = None
        self.source = None
        self.fallback = None
        self.grant = ST_SC
        self.resp_err = ERR_OK
        self.snoop_op = None
        self.snoop_targets = []
        self.forward = False
        self.slc_set = None
        self.slc_way = None
        self.slc_hit = False
        self.sf_set = None
        self.sf_way = None
        self.back_inv = None
        self.fill_clean = False
        self.outcomes = {}
        self.data = None
        self.poison = 0
        self.beat_err = [ERR_OK, ERR_OK]
        self.fill = None
        self.mem_writes = []
        self.done = False
        self.response = "CompData"
        self.stash_target = None
        # Whether the specification gives this request's completing passes, so EVT_PIPE_COMPLETE
        # can be predicted for it
        self.passes_given = request.opcode in PASSES_GIVEN

    def expected_data_source(self):
        """Where the requester's CompData comes from once the snoops are in."""
        if self.source == "snoop_unique" or (self.source == "snoop_fwd" and self.request.opcode == "ReadUnique"):
            if set(self.outcomes) != set(self.snoop_targets):
                return None
            return getattr(self, "source_final", None)
        if self.source in ("snoop_fwd", "snoop_data"):
            outcome = self.outcomes.get(self.snoop_targets[0])
            if outcome is None:
                return None
            if self.source == "snoop_fwd" and outcome.forwarded:
                return "owner"
            if self.source == "snoop_data" and outcome.data is not None:
                return "snoop_lb"
            return self.fallback
        return self.source


class HomeModel:
    def __init__(self, config, geometry=None, seed=0x5E5C):
        self.cfg = config
        self.geo = geometry or Geometry()
        self.slc = Slc(self.geo)
        self.sf = SnoopFilter(self.geo)
        self.seed = seed
        self.memory = {}
        self.monitors = {}
        self.errors = collections.defaultdict(list)
        self.records = {}
        self.irq_status = 0
        self.irq_enable = IRQ_ENABLE_RESET
        self.events = collections.Counter()
        self.slc_poison = {}
        self.corrupt = {}
        self.on_mem_write = None
        # Set by a scoreboard that runs tag changes of completing steps at the node's completing pass,
        # and, while such a pass runs, to the test of a victim line that a live tracker holds
        self.defer_arrays = None
        # Set by that scoreboard during a completing pass: whether a victim line is held by a tracker
        self.victim_held = None
        self.occupancy = collections.Counter()
        self.write_enables = LINE_ENABLES

    def snapshot(self):
        """A copy of the whole state."""
        state = copy.deepcopy({k: v for k, v in self.__dict__.items()
                               if k not in ("cfg", "geo", "on_mem_write", "defer_arrays", "victim_held")})
        return state

    def restore(self, state):
        self.__dict__.update(copy.deepcopy({k: v for k, v in state.items()
                                            if k not in ("on_mem_write", "defer_arrays", "victim_held")}))

    def reset_arrays(self):
        """A node reset leaves the arrays invalid and the records clear; memory keeps its contents."""
        self.slc = Slc(self.geo)
        self.sf = SnoopFilter(self.geo)
        self.monitors.clear()
        self.errors.clear()
        self.records.clear()
        self.irq_status = 0
        self.irq_enable = IRQ_ENABLE_RESET
        self.events.clear()
        self.slc_poison.clear()
        self.corrupt.clear()
        self.occupancy.clear()

    # Memory
    def mem_read(self, line):
        return self.memory.get(line, (memory_init(line, self.seed), 0))

    def mem_write(self, line, data, poison=0, byte_enables=LINE_ENABLES):
        """A write through the write-back queue; a partial one merges into what memory holds."""
        if self.cfg.mem_node(line << 6) is None:
            self.record_error(ERRK_UNMAPPED, line << 6, None)
            return False
        if byte_enables != LINE_ENABLES:
            old, old_poison = self.mem_read(line)
            for byte in range(LINE_BYTES):
                if (byte_enables >> byte) & 1:
                    mask = 0xFF << (8 * byte)
                    old = (old & ~mask) | (data & mask)
            data, poison = old, merge_poison(old_poison, poison, byte_enables)
        self.memory[line] = (data, poison)
        self.events["MEM_WRITE"] += 1
        self.write_enables = byte_enables
        if self.on_mem_write:
            self.on_mem_write(line, data, poison)
        return True

    # Errors
    def record_error(self, kind, addr, info=None):
        """The first report while the record is clear fills it; every report counts."""
        record = self.records.setdefault(kind, {"valid": 0, "overflow": 0, "count": 0, "addr": 0, "info": 0})
        if record["valid"]:
            record["overflow"] = 1
        else:
            record.update(valid=1, addr=addr, info=info)
        record["count"] = min(record["count"] + 1, 0xFFFF)
        self.errors[kind].append((addr, info))
        self.irq_status |= 1 << kind

    def irq_err(self):
        return bool(self.irq_status & self.irq_enable & 0x3F)

    # Requests
    def decide_read(self, request, sf_locked=0, slc_locked=0):
        """The deciding pass of ReadShared, ReadClean and their exclusive forms."""
        plan = Plan(request)
        line = request.line
        requester_bit = 1 << request.src if request.src < N_CLUSTER else 0
        plan.mem_node = self.cfg.mem_node(request.addr)
        plan.unmapped = plan.mem_node is None

        slc_set, slc_way = self.slc.lookup(line)
        plan.slc_set = slc_set
        plan.slc_hit = slc_way is not None
        plan.slc_way = slc_way

        sf_set, sf_way = self.sf.lookup(line)
        plan.sf_pre = self.sf.snapshot(sf_set)
        plan.sf_new = None
        entry = self.sf.row(sf_set)[sf_way] if sf_way is not None else None
        if entry is None and requester_bit and self.sf.new_way(sf_set, sf_locked)[0] is None:
            raise PassReplays(sf_set, sf_locked)
        others = (entry.presence & ~requester_bit) if entry else 0
        owner = None
        if entry and entry.unique and others:
            owner = others.bit_length() - 1

        memory_source = "dmt" if self.cfg.dmt_en else "mem_node"
        allocate = bool(request.instr and self.cfg.instr_alloc_en and owner is None and not plan.slc_hit)

        if owner is not None:
            plan.snoop_targets = [owner]
            plan.forward = self.cfg.dct_en and not request.excl
            plan.snoop_op = "SnpSharedFwd" if plan.forward else "SnpShared"
            plan.source = "snoop_fwd" if plan.forward else "snoop_data"
            plan.fallback = "slc" if plan.slc_hit else memory_source
            plan.grant = ST_SC
        elif plan.slc_hit:
            plan.source = "slc"
            plan.grant = ST_SC
        else:
            plan.source = "mem_node" if allocate else memory_source
            no_other = others == 0
            plan.grant = ST_UC if (request.opcode == "ReadShared" and no_other and not allocate) else ST_SC
            plan.fill_clean = allocate

        if request.opcode == "ReadClean":
            plan.grant = ST_SC
        if request.excl:
            plan.resp_err = ERR_EXOK
            if request.src < N_CLUSTER:
                self.monitors[request.src] = line

        # A UC grant lets R write without asking again, so every other monitor on the line goes
        if plan.grant == ST_UC:
            for cluster, held in list(self.monitors.items()):
                if held == line and cluster != request.src:
                    del self.monitors[cluster]

        # Events of the deciding pass
        self.events["SLC_HIT" if plan.slc_hit else "SLC_MISS"] += 1
        self.events["SLC_READ_HIT" if plan.slc_hit else "SLC_READ_MISS"] += 1
        # Only a read served from the SLC at this pass makes the line young; a snooped owner
        # leaves its RRIP value alone
        if plan.source == "slc":
            self.slc.hit(slc_set, slc_way)

        # Snoop filter: the final state is written now
        presence = (entry.presence if entry else 0) | requester_bit
        unique = 1 if plan.grant == ST_UC else 0
        if entry is not None:
            self.sf.write(sf_set, sf_way, line, presence, unique)
            self.sf.touch(sf_set, sf_way)
        elif requester_bit:
            way, evicts = self.sf.new_way(sf_set, sf_locked)
            if evicts:
                victim = self.sf.row(sf_set)[way]
                plan.back_inv = BackInvalidation(self.sf.line_of(sf_set, way), victim.presence,
                                                 victim.unique, sf_set, way)
                self.events["SF_BACK_INV"] += 1
            self.sf.write(sf_set, way, line, presence, unique)
            self.sf.touch(sf_set, way)
            self.events["SF_ALLOC"] += 1
            sf_way = way
            plan.sf_new = (presence, unique)
        plan.sf_set = sf_set
        plan.sf_way = sf_way

        if plan.snoop_targets:
            self.events["SNP_SENT"] += len(plan.snoop_targets)
            if plan.forward:
                self.events["DCT"] += 1
        if plan.back_inv:
            self.events["SNP_SENT"] += len(plan.back_inv.targets())

        if plan.unmapped and plan.source in ("dmt", "mem_node"):
            self._unmapped(plan)
        elif plan.source == "slc":
            self._data_from_slc(plan)
        elif plan.source in ("dmt", "mem_node"):
            self._data_from_memory(plan)
        return plan

    def _unmapped(self, plan):
        """Zero data with NDERR; the record's info holds the tracker index, which is not predicted."""
        plan.source = "err"
        plan.resp_err = ERR_NDERR
        plan.data = 0
        plan.poison = 0
        plan.beat_err = [ERR_NDERR, ERR_NDERR]
        plan.fill_clean = False
        self.record_error(ERRK_UNMAPPED, plan.request.line << 6, None)

    def _data_from_slc(self, plan):
        """Single-bit errors are corrected and written back; double-bit errors poison the word."""
        data = self.slc.data[(plan.slc_set, plan.slc_way)]
        poison = self.slc_poison.get((plan.slc_set, plan.slc_way), 0)
        corrupt = self.corrupt.pop((plan.slc_set, plan.slc_way), {})
        beat_err = [plan.resp_err, plan.resp_err]
        line_addr = plan.request.line << 6
        single = [word for word, bits in sorted(corrupt.items()) if bits == 1]
        double = [word for word, bits in sorted(corrupt.items()) if bits == 2]
        if single:
            self.record_error(ERRK_ECC_CE, line_addr + 8 * single[0])
            self.events["ECC_CE"] += 1
        if double:
            for word in double:
                poison |= 1 << word
                beat_err[word // 4] = ERR_DERR
            self.record_error(ERRK_ECC_UE, line_addr + 8 * double[0])
            self.events["ECC_UE"] += 1
        self.slc_poison[(plan.slc_set, plan.slc_way)] = poison
        plan.data = data
        plan.poison = poison
        plan.beat_err = beat_err

    def read_out_poison(self, slc_set, way, line):
        """Poison of a line read out of its way to leave it (victim or drop): errors are found as on a hit,
        but a double-bit error poisons the outgoing copy only."""
        return self.poison_read_out(line, self.slc_poison.get((slc_set, way), 0), self.corrupt.pop((slc_set, way), {}))

    def poison_read_out(self, line, poison, corrupt):
        single = [word for word, bits in sorted(corrupt.items()) if bits == 1]
        double = [word for word, bits in sorted(corrupt.items()) if bits == 2]
        if single:
            self.record_error(ERRK_ECC_CE, (line << 6) + 8 * single[0])
            self.events["ECC_CE"] += 1
        if double:
            for word in double:
                poison |= 1 << word
            self.record_error(ERRK_ECC_UE, (line << 6) + 8 * double[0])
            self.events["ECC_UE"] += 1
        return poison

    def _data_from_memory(self, plan):
        plan.data, plan.poison = self.mem_read(plan.request.line)
        plan.beat_err = [plan.resp_err, plan.resp_err]
        self.events["MEM_READ"] += 1
        if plan.source == "dmt":
            self.events["DMT"] += 1

        # A test that makes memory answer with errors lists them in memory_read_errors. DMT data
        # goes past the node as memory sent it. Data read into the node keeps each beat's error,
        # an NDERR beat is zero, and the line is not filled.
        errors = getattr(self, "memory_read_errors", {}).get(plan.request.line)
        if errors and any(errors):
            plan.beat_err = list(errors)
            if plan.source == "dmt":
                plan.memory_beat_err = list(errors)
                return
            self.record_error(ERRK_MEM_ERR, plan.request.line << 6, None)
            plan.resp_err = ERR_NDERR if all(err == ERR_NDERR for err in errors) else ERR_DERR
            for beat, err in enumerate(errors):
                if err == ERR_NDERR:
                    plan.data &= ~(((1 << 256) - 1) << (256 * beat))
            if plan.resp_err == ERR_NDERR:
                plan.poison = 0
            plan.fill_clean = False

    def snoop_response(self, plan, outcome):
        """A snoop answer for a request's own snoop."""
        if outcome.cluster not in plan.snoop_targets:
            raise ModelError(f"snoop answer from cluster {outcome.cluster}, not a target of {plan.request}")
        if outcome.cluster in plan.outcomes:
            raise ModelError(f"second snoop answer from cluster {outcome.cluster} for {plan.request}")
        plan.outcomes[outcome.cluster] = outcome
        source = plan.expected_data_source()
        if source == "owner":
            plan.data = outcome.data
        elif source == "snoop_lb":
            plan.data = outcome.data
            plan.poison = outcome.poison
            plan.beat_err = [plan.resp_err, plan.resp_err]
        elif source == "slc":
            self._data_from_slc(plan)
        elif source in ("dmt", "mem_node"):
            if plan.unmapped:
                self._unmapped(plan)
            else:
                self._data_from_memory(plan)
        return source

    def complete(self, plan, slc_locked=0, observed_victim=None, base_locked=0):
        """The completing pass: dirty snoop data or an instruction fill goes into the SLC."""
        request = plan.request
        dirty = [o for o in plan.outcomes.values() if o.pass_dirty and o.data is not None]
        if dirty:
            self._fill(plan, dirty[0].data, dirty[0].poison, 1, slc_locked, observed_victim, base_locked)
        elif plan.fill_clean and plan.source == "mem_node":
            self._fill(plan, plan.data, plan.poison, 0, slc_locked, observed_victim, base_locked)
        plan.done = True
        return plan.fill

    def array_step(self, plan, step):
        """An allocation of a completing step: run now, or hand it to the scoreboard, which runs it
        with the locks of the node's completing pass. Other changes of a completing step touch only
        the tracker's own locked ways, so their time does not matter to other passes."""
        if self.defer_arrays is None:
            step(0)
        else:
            self.defer_arrays(plan, step)

    def _fill(self, plan, data, poison, dirty, slc_locked, observed_victim, base_locked=0):
        request = plan.request
        slc_set, hit_way = self.slc.lookup(request.line)
        if hit_way is not None:
            entry = self.slc.row(slc_set)[hit_way]
            entry.dirty |= dirty
            self.slc.data[(slc_set, hit_way)] = data
            self.slc_poison[(slc_set, hit_way)] = poison
            plan.fill = ("update", slc_set, hit_way, None)
            return
        way_mask = self.cfg.way_masks[request.part_id]
        own = request.part_id if self.occupancy[request.part_id] >= self.cfg.cap_limits[request.part_id] else None
        candidates = self.slc.candidates(slc_set, way_mask, slc_locked | base_locked, self.cfg.group_on, own)
        ages = [entry.rrip for entry in self.slc.row(slc_set)]
        way = self.slc.choose_victim(slc_set, candidates)
        # A completing pass whose victim is a held line allocates nothing and writes no ages back
        if (way is not None and self.victim_held is not None and self.slc.row(slc_set)[way].valid
                and self.victim_held(self.slc.line_of(slc_set, way))):
            for entry, age in zip(self.slc.row(slc_set), ages):
                entry.rrip = age
            way = None
        if observed_victim is not None and observed_victim != way:
            raise ModelError(f"SLC victim way {observed_victim} in set {slc_set:#x}, the rule gives way {way}")
        if way is None:
            # A copy-back's deciding pass only places the line; its data comes later
            if dirty and data is not None:
                self.mem_write(request.line, data, poison)
                plan.mem_writes.append(request.line)
            plan.fill = ("memory" if dirty else "dropped", slc_set, None, None)
            return
        victim = self.slc.row(slc_set)[way]
        victim_line = None
        if victim.valid:
            victim_line = self.slc.line_of(slc_set, way)
            self.events["SLC_EVICT"] += 1
            self.occupancy[victim.part_id] -= 1
            if victim.dirty:
                victim_data = self.slc.data[(slc_set, way)]
                victim_poison = self.read_out_poison(slc_set, way, victim_line)
                self.mem_write(victim_line, victim_data, victim_poison)
                plan.mem_writes.append(victim_line)
        self.slc.fill(slc_set, way, request.line, data, dirty, request.part_id)
        self.occupancy[request.part_id] += 1
        self.slc_poison[(slc_set, way)] = poison
        self.corrupt.pop((slc_set, way), None)
        self.events["SLC_FILL"] += 1
        plan.fill = ("fill", slc_set, way, victim_line)

    # Back-invalidation
    def back_inv_response(self, back_inv, outcome):
        if outcome.cluster not in back_inv.targets():
            raise ModelError(f"back-invalidation answer from cluster {outcome.cluster}, not present "
                             f"for line {back_inv.line:#x}")
        if outcome.cluster in back_inv.outcomes:
            raise ModelError(f"second back-invalidation answer from cluster {outcome.cluster}")
        back_inv.outcomes[outcome.cluster] = outcome
        if not (outcome.pass_dirty and outcome.data is not None):
            return

        # Dirty data goes into an SLC copy of the line, which may be older (left by WriteCleanFull)
        slc_set, way = self.slc.lookup(back_inv.line)
        if way is not None:
            self.slc.data[(slc_set, way)] = outcome.data
            self.slc_poison[(slc_set, way)] = outcome.poison
            self.corrupt.pop((slc_set, way), None)
            self.slc.row(slc_set)[way].dirty = 1
            back_inv.slc_update = (slc_set, way)
            return
        self.mem_write(back_inv.line, outcome.data, outcome.poison)
        back_inv.mem_writes.append(back_inv.line)

    # Array contents in the form the RAMs hold them
    def slc_row(self, set_index):
        return [entry.key() for entry in self.slc.row(set_index)]

    def sf_row(self, set_index):
        return [entry.key() for entry in self.sf.row(set_index)]
