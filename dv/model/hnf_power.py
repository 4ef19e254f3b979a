"""Way-group flush and power-up, and patrol scrub steps, applied to the home model."""

from hnf_model import ERRK_ECC_CE, ERRK_ECC_UE

WAYS_PER_GROUP = 4


def group_ways(group):
    return range(WAYS_PER_GROUP * group, WAYS_PER_GROUP * group + WAYS_PER_GROUP)


def flush_set(model, set_index, group):
    """One flush pass: the group's dirty lines go to memory, and its four ways become invalid and
    leave their partition's occupancy. Returns the lines written back."""
    slc = model.slc
    row = slc.sets.get(set_index)
    if row is None:
        return []
    written = []
    for way in group_ways(group):
        entry = row[way]
        if not entry.valid:
            continue
        line = slc.line_of(set_index, way)
        if entry.dirty:
            model.mem_write(line, slc.data[(set_index, way)], model.slc_poison.get((set_index, way), 0))
            written.append(line)
        model.occupancy[entry.part_id] -= 1
        slc.invalidate(set_index, way)
        model.slc_poison.pop((set_index, way), None)
        model.corrupt.pop((set_index, way), None)
    return written


def close_group(model, group):
    model.cfg.group_on &= ~(1 << group)


def flush_group(model, group):
    """The whole walk of a power-down: the group closes and every set is flushed."""
    close_group(model, group)
    written = []
    for set_index in sorted(model.slc.sets):
        written += flush_set(model, set_index, group)
    return written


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
