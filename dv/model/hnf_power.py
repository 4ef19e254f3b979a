"""Way-group flush and power-up, and patrol scrub steps, applied to the home model."""

from hnf_model import ERRK_ECC_CE, ERRK_ECC_UE

WAYS_PER_GROUP = 4
N_GROUPS = 4


def group_ways(group):
    return range(WAYS_PER_GROUP * group, WAYS_PER_GROUP * group + WAYS_PER_GROUP)


def way_group(way):
    return way // WAYS_PER_GROUP


def close_group(model, group):
    model.cfg.group_on &= ~(1 << group)


def flush_line(model, line):
    """The pass of a flush tracker: the dirty line goes to memory, and its way becomes invalid and
    leaves its partition's occupancy. Returns the way, or None where the model holds no such line."""
    slc = model.slc
    set_index, way = slc.lookup(line)
    if way is None or not slc.row(set_index)[way].dirty:
        return None
    entry = slc.row(set_index)[way]
    poison = model.read_out_poison(set_index, way, line)
    model.mem_write(line, slc.data[(set_index, way)], poison)
    model.occupancy[entry.part_id] -= 1
    slc.invalidate(set_index, way)
    model.slc_poison.pop((set_index, way), None)
    return way


def group_lines(model, group):
    """(set, way, dirty) of every valid way of the group."""
    found = []
    for set_index, row in model.slc.sets.items():
        for way in group_ways(group):
            if row[way].valid:
                found.append((set_index, way, row[way].dirty))
    return found


def drop_clean_line(model, set_index, way):
    """A flush pass dropped the clean line of this way: it writes nothing and leaves its partition's
    occupancy. Returns the line."""
    entry = model.slc.row(set_index)[way]
    line = model.slc.line_of(set_index, way)
    model.occupancy[entry.part_id] -= 1
    model.slc.invalidate(set_index, way)
    model.slc_poison.pop((set_index, way), None)
    model.corrupt.pop((set_index, way), None)
    return line


def power_up_group(model, group):
    model.cfg.group_on |= 1 << group


def scrub_address(set_index, way, word):
    """Record address of a scrub step: {set, way, beat, word, 3'b000}."""
    beat, word_in_beat = divmod(word, 4)
    return (((set_index << 4 | way) << 1 | beat) << 2 | word_in_beat) << 3


def scrub_step(model, set_index, locked=0, groups=None):
    """One scrub step over a set: every valid, unlocked way of the scrubbed groups is read and
    rewritten. A single-bit error is corrected and a double-bit error poisons its word, each with a
    record of the lowest failing word of the way. Returns the reports as (kind, address).

    A closing group is still scrubbed, but the model has already taken it out of group_on, so a
    caller stepping during a power-down passes the groups itself."""
    groups = model.cfg.group_on if groups is None else groups
    slc = model.slc
    row = slc.sets.get(set_index)
    reports = []
    if row is None:
        return reports
    for way in range(len(row)):
        if not row[way].valid or (locked >> way) & 1 or not (groups >> (way // WAYS_PER_GROUP)) & 1:
            continue
        corrupt = model.corrupt.pop((set_index, way), {})
        single = sorted(word for word, bits in corrupt.items() if bits == 1)
        double = sorted(word for word, bits in corrupt.items() if bits == 2)
        if single:
            address = scrub_address(set_index, way, single[0])
            model.record_error(ERRK_ECC_CE, address)
            model.events["ECC_CE"] += 1
            reports.append((ERRK_ECC_CE, address))
        if double:
            poison = model.slc_poison.get((set_index, way), 0)
            for word in double:
                poison |= 1 << word
            model.slc_poison[(set_index, way)] = poison
            address = scrub_address(set_index, way, double[0])
            model.record_error(ERRK_ECC_UE, address)
            model.events["ECC_UE"] += 1
            reports.append((ERRK_ECC_UE, address))
    return reports
