"""Far atomics, exclusive monitors and stashing writes of the reference model."""

from hnf_model import ERR_DERR, ERR_EXOK, ERR_NDERR, ERR_OK, ERRK_MEM_ERR, ERRK_PROTOCOL, ERRK_UNMAPPED, N_CLUSTER, ST_I, ST_SC, ST_UC, Plan

ATOMICS = ("AtomicStore", "AtomicLoad", "AtomicSwap", "AtomicCompare")
OPERATIONS = ("ADD", "CLR", "EOR", "SET", "SMAX", "SMIN", "UMAX", "UMIN")
WORD_MASKS = [0xFF << (8 * byte) for byte in range(64)]


def line_bytes(line):
    return bytearray(line.to_bytes(64, "little"))


def operand_window(opcode, size, addr):
    """(first byte, byte count) of the bytes an atomic changes, or None when size or alignment is illegal."""
    offset = addr & 0x3F
    if opcode == "AtomicCompare":
        if size < 1 or size > 5:
            return None
        half = 1 << (size - 1)
        if offset % half:
            return None
        return offset, half
    if size > 3:
        return None
    count = 1 << size
    if offset % count:
        return None
    return offset, count


def operand_enables(opcode, size, addr):
    """Byte enables of the write data: every operand byte at its own line offset."""
    window = operand_window(opcode, size, addr)
    if window is None:
        return 0
    first, count = window
    if opcode == "AtomicCompare":
        first = (addr & 0x3F) & ~((2 * count) - 1)
        count *= 2
    return ((1 << count) - 1) << first


def _alu(operation, old, operand, count):
    bits = 8 * count
    top = 1 << (bits - 1)

    def signed(value):
        return value - (1 << bits) if value & top else value

    name = OPERATIONS[operation]
    if name == "ADD":
        return (old + operand) % (1 << bits)
    if name == "CLR":
        return old & ~operand & ((1 << bits) - 1)
    if name == "EOR":
        return old ^ operand
    if name == "SET":
        return old | operand
    if name == "SMAX":
        return old if signed(old) >= signed(operand) else operand
    if name == "SMIN":
        return old if signed(old) <= signed(operand) else operand
    if name == "UMAX":
        return max(old, operand)
    return min(old, operand)


def atomic_line(opcode, atomic_op, size, addr, old_line, write_line):
    """New line of an atomic, or None for a protocol error (code 6)."""
    window = operand_window(opcode, size, addr)
    if window is None:
        return None
    if opcode in ("AtomicStore", "AtomicLoad") and atomic_op >= len(OPERATIONS):
        return None
    first, count = window
    old = line_bytes(old_line)
    data = line_bytes(write_line)
    current = int.from_bytes(old[first:first + count], "little")
    operand = int.from_bytes(data[first:first + count], "little")

    if opcode == "AtomicSwap":
        result = operand
    elif opcode == "AtomicCompare":
        # The swap value is the other half of the aligned compare-and-swap window
        other = first ^ count
        if current != operand:
            return old_line
        result = int.from_bytes(data[other:other + count], "little")
    else:
        result = _alu(atomic_op, current, operand, count)

    old[first:first + count] = result.to_bytes(count, "little")
    return int.from_bytes(old, "little")


def word_poison(byte_enables):
    """Poison bits (one a 64-bit word) of the words that hold enabled bytes."""
    poison = 0
    for word in range(8):
        if (byte_enables >> (8 * word)) & 0xFF:
            poison |= 1 << word
    return poison


def decide_atomic(model, request):
    """The deciding pass: snoop every holder away, invalidate the SF entry, clear other monitors.

    An illegal size, alignment or operation is a protocol error. It snoops nothing and changes
    nothing, and the node still takes the data."""
    plan = Plan(request)
    plan.response = "DBIDResp"
    plan.grant = ST_I
    plan.resp_err = ERR_OK
    plan.beat_err = [ERR_OK, ERR_OK]
    plan.source = None
    plan.atomic_illegal = atomic_line(request.opcode, request.atomic_op, request.size, request.addr, 0, 0) is None
    if plan.atomic_illegal:
        model.record_error(ERRK_PROTOCOL, request.line << 6, 6)
        return plan

    sf_set, sf_way = model.sf.lookup(request.line)
    entry = model.sf.row(sf_set)[sf_way] if sf_way is not None else None
    presence = entry.presence if entry else 0
    plan.snoop_op = "SnpUnique"
    plan.snoop_targets = [cluster for cluster in range(N_CLUSTER) if (presence >> cluster) & 1]
    model.events["SNP_SENT"] += len(plan.snoop_targets)
    plan.sf_set = sf_set
    plan.sf_pre = model.sf.snapshot(sf_set)
    plan.sf_way = sf_way
    if sf_way is not None:
        model.sf.invalidate(sf_set, sf_way)

    keep = request.src if request.src < N_CLUSTER else None
    for cluster, held in list(model.monitors.items()):
        if held == request.line and cluster != keep:
            del model.monitors[cluster]
    return plan


def atomic_data(model, plan, write_line, write_poison=0, slc_locked=0, observed_victim=None, base_locked=0):
    """The operand is in and every snoop answered: read the old line, place the new one.

    Returns the old line, or None when the CompData or Comp carries an error and no data."""
    request = plan.request
    line = request.line
    plan.done = True
    plan.response_final = "Comp" if request.opcode == "AtomicStore" else "CompData"
    if plan.atomic_illegal:
        plan.resp_err = ERR_NDERR
        plan.beat_err = [ERR_NDERR, ERR_NDERR]
        plan.data = 0
        plan.poison = 0
        return None

    snooped = [outcome for outcome in plan.outcomes.values() if outcome.data is not None]
    slc_set, way = model.slc.lookup(line)
    if snooped:
        plan.atomic_source = "snoop"
        old, old_poison = snooped[0].data, snooped[0].poison
        plan.beat_err = [ERR_OK, ERR_OK]
    elif way is not None:
        plan.atomic_source = "slc"
        plan.slc_set, plan.slc_way, plan.slc_hit = slc_set, way, True
        model._data_from_slc(plan)
        old, old_poison = plan.data, plan.poison
    else:
        plan.atomic_source = "memory"
        if model.cfg.mem_node(request.addr) is None:
            model.record_error(ERRK_UNMAPPED, request.line << 6, None)
            return _atomic_failed(plan, [ERR_NDERR, ERR_NDERR])
        old, old_poison = model.mem_read(line)
        model.events["MEM_READ"] += 1
        plan.beat_err = [ERR_OK, ERR_OK]
        # A test that makes memory answer with errors lists them in memory_read_errors
        memory_err = getattr(model, "memory_read_errors", {}).get(line)
        if memory_err and any(memory_err):
            model.record_error(ERRK_MEM_ERR, line << 6, None)
            data = old
            for beat, err in enumerate(memory_err):
                if err == ERR_NDERR:
                    data &= ~(((1 << 256) - 1) << (256 * beat))
            return _atomic_failed(plan, list(memory_err), data, old_poison)

    new = atomic_line(request.opcode, request.atomic_op, request.size, request.addr, old, write_line)
    enables = operand_enables(request.opcode, request.size, request.addr)
    new_poison = old_poison | (write_poison & word_poison(enables))
    plan.data = old
    plan.poison = old_poison
    plan.new_line = new
    plan.new_poison = new_poison
    plan.resp_err = ERR_OK

    if way is not None:
        model.slc.data[(slc_set, way)] = new
        model.slc_poison[(slc_set, way)] = new_poison
        model.slc.row(slc_set)[way].dirty = 1
        plan.fill = ("update", slc_set, way, None)
    else:
        model.keep_dirty(plan, new, new_poison, slc_locked, observed_victim, base_locked)
    return old


def _atomic_failed(plan, beat_err, data=0, poison=0):
    """The old line could not be read: nothing is written, the errors go back to the requester."""
    plan.beat_err = beat_err
    plan.resp_err = ERR_NDERR if all(err == ERR_NDERR for err in beat_err) else ERR_DERR
    plan.data = data
    plan.poison = poison
    plan.new_line = None
    return None


def masked_equal(got, want, poison):
    """Lines equal outside the poisoned 64-bit words."""
    mask = (1 << 512) - 1
    for word in range(8):
        if (poison >> word) & 1:
            mask &= ~(((1 << 64) - 1) << (64 * word))
    return (got & mask) == (want & mask)


# Stashing writes
def stash_answer(model, plan, accepted, slc_locked=0, observed_victim=None):
    """T's answer to SnpStash. The SLC line stays in place until then. An accept discards it at the
    completing pass, and a decline keeps the new line dirty (in the hit way, RRIP unchanged) and
    takes T out of the SF entry."""
    if accepted:
        model.array_step(plan, lambda locks: stash_drop_slc_line(model, plan))
    else:
        poison = getattr(plan, "stash_poison", 0) | getattr(plan, "stash_void_poison", 0)
        model.keep_dirty(plan, plan.stash_line, poison, slc_locked, observed_victim)
        stash_drop_target(model, plan)
    plan.done = True


def stash_drop_slc_line(model, plan):
    """The SLC copy of a line that T accepted goes, with no write, because T holds it dirty."""
    slc_set, way = model.slc.lookup(plan.request.line)
    if way is not None:
        model.occupancy[model.slc.row(slc_set)[way].part_id] -= 1
        model.slc.invalidate(slc_set, way)


def stash_drop_target(model, plan):
    """T leaves the SF entry after a decline or a stash that is not offered."""

    # The entry can free a way that another pass would take, so it changes at the completing pass
    def drop_target(locks):
        sf_set, sf_way = model.sf.lookup(plan.request.line)
        if sf_way is not None:
            entry = model.sf.row(sf_set)[sf_way]
            presence = entry.presence & ~(1 << plan.stash_target)
            if presence:
                model.sf.write(sf_set, sf_way, plan.request.line, presence, 0)
            else:
                model.sf.invalidate(sf_set, sf_way)

    model.array_step(plan, drop_target)


def stash_reads_memory(model, plan):
    """Whether a partial stash takes its old line from memory: no dirty snoop data and an SLC miss."""
    if plan.stash_target is None or not plan.partial:
        return False
    dirty = any(outcome.data is not None and outcome.pass_dirty for outcome in plan.outcomes.values())
    return not dirty and model.slc.lookup(plan.request.line)[1] is None


# Exclusive monitors
CLEAR_OTHERS = ("ReadUnique", "MakeUnique", "WriteUniqueFull", "WriteUniquePtl", "WriteNoSnpFull", "WriteNoSnpPtl")
STASHES = ("WriteUniqueFullStash", "WriteUniquePtlStash")


def monitor_outcome(monitors, presence, request):
    """Expected (grant, resp_err) of a request that reads or changes the monitors, or None for others,
    and the monitors after it. Presence is the SF presence vector of the line at the deciding pass."""
    op = request.served
    line = request.line
    src = request.src
    cluster = src < N_CLUSTER
    after = dict(monitors)

    def clear(keep=None):
        for holder, held in list(after.items()):
            if held == line and holder != keep:
                del after[holder]

    outcome = None
    if op in ("ReadShared", "ReadClean") and request.excl and cluster:
        after[src] = line
        outcome = (None, ERR_EXOK)
    elif op == "CleanUnique" and cluster:
        if not (presence >> src) & 1:
            outcome = (ST_I, ERR_OK)
        elif request.excl and monitors.get(src) != line:
            outcome = (ST_SC, ERR_OK)
        else:
            clear()
            outcome = (ST_UC, ERR_EXOK if request.excl else ERR_OK)
    elif op in STASHES and request.stash_valid and request.stash_nid < N_CLUSTER:
        clear()
    elif op in CLEAR_OTHERS or op in STASHES:
        clear(src if cluster else None)
    elif op in ATOMICS:
        if atomic_line(op, request.atomic_op, request.size, request.addr, 0, 0) is not None:
            clear(src if cluster else None)
    return outcome, after


def watch_monitors(model):
    """Check every deciding pass of the model against monitor_outcome, with monitors of our own.

    They are kept in the model object so that the scoreboard's snapshots and restores cover them."""
    decide = model.decide
    model.own_monitors = {}
    model.monitor_checks = 0

    def checked(request, *args, **kwargs):
        entry = model.sf.entry(request.line)
        presence = entry.presence if entry else 0
        outcome, after = monitor_outcome(model.own_monitors, presence, request)
        plan = decide(request, *args, **kwargs)
        if getattr(plan, "protocol_error", None):
            return plan
        if outcome is not None:
            grant, resp_err = outcome
            if plan.resp_err != resp_err or (grant is not None and plan.grant != grant):
                raise AssertionError(f"{request}: model plans grant {plan.grant} resp_err {plan.resp_err}, the "
                                     f"monitor rules give {grant} {resp_err}")
            model.monitor_checks += 1
        if request.opcode == "ReadShared" and request.src < N_CLUSTER and plan.grant == ST_UC:
            # R can write a UC line without asking again, so no other exclusive sequence may pass
            after = {holder: held for holder, held in after.items()
                     if held != request.line or holder == request.src}
        model.own_monitors = after
        if model.monitors != after:
            raise AssertionError(f"after {request} the model's monitors are {model.monitors}, the monitor rules "
                                 f"give {after}")
        return plan

    model.decide = checked
