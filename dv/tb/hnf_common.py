"""Shared steps of the top-level tests."""

from hnf_arrays import SfEntry
from hnf_env import HnfEnv
from hnf_flits import PKG, ST_I, ST_SC, ST_UC, ST_UD
from hnf_links import value_of

# The RAM models holding the SLC tags and the snoop filter: (path of a bank's storage array with
# {bank} in it, number of banks). Set s lives in bank s % banks at row s // banks. The names were
# read from the simulator's hierarchy and the row order from the contents, so they wait for the
# designers' confirmation; with ARRAY_PATHS = None every test reports the contents as not checked.
ARRAY_PATHS = {"slc": ("u_dut.u_pipe.u_tag_array.g_bank[{bank}].u_ram.mem", 8),
               "sf": ("u_dut.u_sf.u_array.g_bank[{bank}].u_ram.mem", 16)}


# The SLC data RAMs: (path of a RAM's storage array with {ram} in it, RAM of (set, way), row of
# (set, beat), bit width of one stored word, offset of the data bits inside it). Way w of set s is
# stored in RAM (w + s) mod 4 of its way group of four.
DATA_RAM = ("u_dut.u_data.g_ram[{ram}].u_ram.mem",
            lambda set_index, way: way // 4 * 4 + (way + set_index) % 4,
            lambda set_index, beat: 2 * set_index + beat, 73, 0)


def flip_data_bits(env, set_index, way, beat, word, count):
    """Flip data bits of one stored 64-bit word in the data RAM model, as a soft error would."""
    if DATA_RAM is None:
        raise AssertionError("the SLC data RAM instance names and word layout are not known yet, "
                             "so no error can be injected")
    path, ram_of, row_of, word_bits, data_lsb = DATA_RAM
    handle = _row_handle(env.dut, path.format(ram=ram_of(set_index, way)), row_of(set_index, beat))
    value = int(handle.value)
    for bit in range(count):
        value ^= 1 << (word * word_bits + data_lsb + 7 + 13 * bit)
    handle.value = value
    env.model.corrupt.setdefault((set_index, way), {})[beat * 4 + word] = count


def _row_handle(dut, path, index):
    handle = dut
    for part in path.split("."):
        name, _, rest = part.partition("[")
        handle = getattr(handle, name)
        while rest:
            number, _, rest = rest.partition("]")
            handle = handle[int(number)]
            rest = rest[1:] if rest.startswith("[") else rest
    return handle[index]


def read_rows(env, kind, sets):
    """Rows of the SLC tag or SF array as the RAM models hold them, one entry tuple a way."""
    path, banks = ARRAY_PATHS[kind]
    struct = PKG.structs["shn_tag_entry_t" if kind == "slc" else "shn_sf_entry_t"]
    rows = {}
    for set_index in sets:
        word = value_of(_row_handle(env.dut, path.format(bank=set_index % banks), set_index // banks))
        if word is None:
            rows[set_index] = None
            continue
        entries = []
        for way in range(16):
            fields = struct.unpack(word >> (way * struct.width))
            if not fields["valid"]:
                entries.append((0,))
            elif kind == "slc":
                entries.append((1, fields["dirty"], fields["tag"], fields["part_id"], fields["rrip"]))
            else:
                entries.append((1, fields["tag"], fields["presence"], fields["unique_flag"], fields["nru"]))
        rows[set_index] = entries
    return rows


def compare_arrays(env):
    """Every set the model touched, and a few it did not, against the RAM models.

    Completing passes still pending are applied first; where the RAMs show that such a pass found
    its ways locked (which timing allows), that outcome is taken instead."""
    scoreboard = env.scoreboard
    if any(scoreboard.pending.values()):
        before = env.model.snapshot()
        log_length = len(scoreboard.write_log)
        saved = {index: list(queue) for index, queue in scoreboard.pending.items()}
        scoreboard.apply_pending()
        mismatches = _compare(env)
        if not mismatches:
            return []
        env.model.restore(before)
        del scoreboard.write_log[log_length:]
        scoreboard.pending.update({index: list(queue) for index, queue in saved.items()})
        scoreboard.apply_pending(all_locked=True)
        if not _compare(env):
            scoreboard.notes.append("pending passes found their ways locked")
            return []
        return mismatches
    return _compare(env)


def _compare(env):
    mismatches = []
    model = env.model
    for kind, sets, model_row in (("slc", model.slc.sets, model.slc_row), ("sf", model.sf.sets, model.sf_row)):
        chosen = set(sets) | {env.rng.randrange(model.geo.slc_sets if kind == "slc" else model.geo.sf_sets)
                              for _ in range(8)}
        for set_index, row in read_rows(env, kind, sorted(chosen)).items():
            want = model_row(set_index)
            if row != want and not (kind == "slc" and (_reordered_fills(env, set_index, row, want)
                                                        or _skipped_aging(env, set_index, row, want)
                                                        or _fill_moved_by_lock(env, set_index, row))) \
                    and not (kind == "sf" and _reordered_sf_passes(env, set_index, row, want)):
                mismatches.append(f"{kind} set {set_index:#x}: RAM {row}, model {want}")
    return mismatches


def _reordered_fills(env, set_index, row, want):
    """Fills of one set whose passes ran in another order, or under other locks, than the model applied them.

    Neither is seen at the ports, so the same lines, each with its own state, are taken in the ways
    where the RAM placed them, an invalid way included."""
    if row is None or sorted(entry[:4] for entry in row) != sorted(entry[:4] for entry in want):
        return False
    if sorted(row) != sorted(want):
        # Lines whose RRIP also differs must be explained by aging skipped under a lock
        state = env.model.snapshot_sets({set_index}, set())
        notes = len(env.scoreboard.notes)
        if _reordered_fills(env, set_index, [entry[:4] + (0,) if entry[0] else entry for entry in row],
                            [entry[:4] + (0,) if entry[0] else entry for entry in want]) \
                and _skipped_aging(env, set_index, row, env.model.slc_row(set_index)):
            return True
        env.model.restore_sets(state)
        del env.scoreboard.notes[notes:]
        return False
    moved = [way for way in range(16) if row[way] != want[way]]
    slc = env.model.slc
    poison = env.model.slc_poison
    old = {way: (slc.row(set_index)[way].copy(), slc.data.get((set_index, way)), poison.get((set_index, way)))
           for way in range(16)}
    by_tag = {old[way][0].tag: way for way in range(16) if old[way][0].valid}
    for way in moved:
        if not row[way][0]:
            slc.invalidate(set_index, way)
            poison.pop((set_index, way), None)
            continue
        entry, data, word_poison = old[by_tag[row[way][2]]]
        slc.row(set_index)[way] = entry
        slc.data[(set_index, way)] = data
        if word_poison is None:
            poison.pop((set_index, way), None)
        else:
            poison[(set_index, way)] = word_poison
    env.scoreboard.notes.append(f"SLC set {set_index:#x}: fills placed in another order (ways {moved})")
    return True


def _skipped_aging(env, set_index, row, want):
    """SLC lines whose RRIP value lacks aging steps that the model applied to them.

    A fill ages only the ways that no tracker locks, and locks depend on timing, so a line may have
    missed any of the steps since it was last filled or hit. Nothing else may differ. The model then
    takes the RAM's values."""
    if row is None:
        return False
    entries = env.model.slc.row(set_index)
    for way, (got, expected) in enumerate(zip(row, want)):
        if got == expected:
            continue
        if not got[0] or not expected[0] or got[:4] != expected[:4]:
            return False
        sums = {0}
        for step in entries[way].aged:
            sums |= {total + step for total in sums}
        if expected[4] - got[4] not in sums:
            return False
    for way, got in enumerate(row):
        if got != want[way]:
            entries[way].rrip = got[4]
            entries[way].aged = ()
            env.scoreboard.notes.append(f"SLC set {set_index:#x} way {way}: RRIP {got[4]}, aging skipped under a lock")
    return True


def _fill_moved_by_lock(env, set_index, row):
    """A fill that a lock moved onto a clean valid line, where that explains the RAM (see the scoreboard)."""
    if row is None:
        return False
    model = env.model

    def explains():
        want = model.slc_row(set_index)
        return row == want or _reordered_fills(env, set_index, row, want) or _skipped_aging(env, set_index, row, want)

    ram_rrip = {entry[2]: entry[4] for entry in row if entry[0]}
    return env.scoreboard.fill_moved_by_lock(set_index, explains, ram_rrip)


def _reordered_sf_passes(env, set_index, row, want):
    """SF entries whose way or NRU bit was decided by passes that ran in another order than the model
    decided them, which the ports do not show.

    Every entry must hold the same tag, presence and unique flag, in any way, and an NRU bit may differ
    only where the scoreboard finds it open. The model then takes the RAM's arrangement."""
    if row is None:
        return False
    scoreboard = env.scoreboard
    model_row = env.model.sf.row(set_index)

    def contents(entries):
        return sorted(entry[:4] for entry in entries)

    if contents(row) != contents(want):
        return False
    way_of = {entry[1]: way for way, entry in enumerate(want) if entry[0]}
    moved = [way for way in range(len(row)) if row[way][:2] != want[way][:2]]
    uncertain = scoreboard.sf_uncertain(set_index, model_row)
    for way, entry in enumerate(row):
        if entry[0] and entry[4] != want[way_of[entry[1]]][4] and not (uncertain >> way_of[entry[1]]) & 1:
            return False
    env.model.sf.sets[set_index] = [SfEntry(*entry) if entry[0] else SfEntry() for entry in row]
    scoreboard.notes.append(f"SF set {set_index:#x}: ways {moved} and NRU bits as the node's order of passes left them")
    return True


def arrays_status(env):
    if ARRAY_PATHS is None:
        env.log.warning("SLC and SF contents: NOT YET CHECKED (the RAM instance names are not known)")
        return "not checked"
    mismatches = compare_arrays(env)
    if mismatches:
        raise AssertionError("array contents differ from the model: " + "; ".join(mismatches[:6]))
    return "checked"


async def start(dut, watchdog=200_000, **config):
    env = HnfEnv(dut, watchdog=watchdog)
    await env.bring_up(**config)
    return env


async def finish(env, limit=40_000):
    await env.drain(limit)
    arrays_status(env)
    env.scoreboard.final_check()
    env.log.info(f"{env.scoreboard.checked_responses} responses checked in {env.cycle} cycles")

    # How often the order of passes or timing-dependent locks had to be allowed for
    notes = env.scoreboard.notes
    allowances = {"SF victims taken by the set's contents": "taken by the set's contents",
                  "SF victims of two passes swapped": "taken the other way round",
                  "SF sets compared by contents": "order of passes left them",
                  "SLC lines that missed an aging step": "aging skipped",
                  "SLC sets with fills in other ways": "fills placed in another order",
                  "SLC fills moved by a lock onto a valid line": "moved by a lock"}
    counts = [f"{label} {sum(text in note for note in notes)}" for label, text in allowances.items()]
    env.log.info("allowed for pass order and locks: " + ", ".join(counts))


async def read(env, requester, opcode, addr, **fields):
    """Issue one read, wait for its CompAck and, where the RAM names are known, check the arrays."""
    txn = env.requesters[requester].read(opcode, addr, **fields)
    await env.wait_done([txn], limit=5_000)
    if ARRAY_PATHS is not None:
        await env.drain()
        arrays_status(env)
    return txn


# Events compared around one request, eight counters' worth
FLOW_EVENTS = ["PIPE_COMPLETE", "SLC_FILL", "SLC_EVICT", "MEM_WRITE", "SLC_HIT", "SLC_MISS", "SNP_SENT", "SF_ALLOC"]


async def select_events(env, names=FLOW_EVENTS):
    for counter, name in enumerate(names):
        await env.apb.write(env.regs.SHN_EVT_SEL(counter), env.regs[f"SHN_EVT_{name}"])
    env.counted_events = list(names)


async def read_events(env):
    return {name: await env.apb.read(env.regs.SHN_EVT_CNT(counter))
            for counter, name in enumerate(env.counted_events)}


async def step(env, requester, opcode, addr, events=False, **fields):
    """One request alone on the node: wait for it, drain, compare the arrays and, with events, compare
    the counters' increments over the request with the model's."""
    if events:
        env.scoreboard.apply_pending()
        before = await read_events(env)
        predicted = dict(env.model.events)
    agent = env.requesters[requester]
    if opcode.startswith("Read"):
        txn = agent.read(opcode, addr, **fields)
    else:
        txn = agent.request(opcode, addr, **fields)
    await env.wait_done([txn], limit=5_000)
    await env.drain()
    if ARRAY_PATHS is not None:
        arrays_status(env)
    if events:
        env.scoreboard.apply_pending()
        await env.wait_cycles(8)
        after = await read_events(env)
        wrong = []
        for name in env.counted_events:
            if name == "PIPE_COMPLETE" and not txn.plan.passes_given:
                continue
            got = (after[name] - before[name]) & 0xFFFF_FFFF
            want = env.model.events[name] - predicted.get(name, 0)
            if got != want:
                wrong.append(f"{name} counted {got}, model {want}")
        expect(not wrong, f"{txn}: events " + ", ".join(wrong))
    return txn


async def set_way_mask(env, part_id, mask):
    await env.apb.write(env.regs.SHN_PART_SEL, part_id)
    await env.apb.write(env.regs.SHN_PART_WAY_MASK, mask)
    env.config.way_masks[part_id] = mask


async def set_capacity(env, part_id, limit):
    await env.apb.write(env.regs.SHN_PART_SEL, part_id)
    await env.apb.write(env.regs.SHN_PART_CAP_LIMIT, limit)
    env.config.cap_limits[part_id] = limit


async def own_line(env, requester, addr, dirty=True):
    """The requester reads the line as the only holder (UC) and, if dirty, writes it (UD)."""
    agent = env.requesters[requester]
    await step(env, requester, "ReadShared", addr)
    expect(agent.state(addr >> 6) == ST_UC, f"cluster {requester} got {addr:#x} in state "
           f"{agent.state(addr >> 6)}, not UC, so the setup is wrong")
    if dirty:
        agent.store(addr >> 6, env.rng.getrandbits(512))


async def put_in_slc(env, addr, dirty, keeper=30, part_id=0):
    """Leave the line in the SLC, clean or dirty, with no cluster holding it."""
    await own_line(env, keeper, addr, dirty)
    await step(env, keeper, "WriteBackFull" if dirty else "WriteEvictFull", addr, part_id=part_id)
    slc_set, way = env.model.slc.lookup(addr >> 6)
    expect(way is not None and env.model.slc.row(slc_set)[way].dirty == int(dirty),
           f"the model does not hold {addr:#x} {'dirty' if dirty else 'clean'} in the SLC after the setup")


async def fill_slc_set(env, addr, dirty, tag_base=0x5A00, part_id=0):
    """Fill every way of the line's SLC set with other lines."""
    geo = env.model.geo
    slc_set = geo.slc_set(addr >> 6)
    for index in range(16):
        other = geo.slc_line(slc_set, tag_base + index) << 6
        await put_in_slc(env, other, dirty, keeper=16 + index % 14, part_id=part_id)


def expect(condition, text):
    if not condition:
        raise AssertionError(text)


def sf_set_lines(env, sf_set, count, tag_base=0x2000):
    geo = env.model.geo
    return [geo.sf_line(sf_set, tag_base + index) << 6 for index in range(count)]


__all__ = ["ST_I", "ST_SC", "ST_UC", "ST_UD", "start", "finish", "read", "expect", "sf_set_lines",
           "arrays_status", "step", "select_events", "read_events", "set_way_mask", "set_capacity", "own_line",
           "put_in_slc", "fill_slc_set", "FLOW_EVENTS"]
