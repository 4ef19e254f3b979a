"""SLC tags and snoop filter of the reference model, with the node's hashes and replacement."""

LINE_W = 42
SLC_WAYS = 16
SF_WAYS = 16
WAYS_PER_GROUP = 4
N_CLUSTER = 32


def fold(line, width):
    """XOR of consecutive width-bit chunks of the line address."""
    acc = 0
    mask = (1 << width) - 1
    for shift in range(0, LINE_W, width):
        acc ^= (line >> shift) & mask
    return acc


class Geometry:
    def __init__(self, slc_sets=2048, sf_sets=4096):
        self.slc_sets = slc_sets
        self.sf_sets = sf_sets
        self.slc_set_w = slc_sets.bit_length() - 1
        self.sf_set_w = sf_sets.bit_length() - 1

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
        return high | (set_index ^ fold(high, self.slc_set_w))

    def sf_line(self, set_index, tag):
        high = tag << self.sf_set_w
        return high | (set_index ^ fold(high, self.sf_set_w))


class TagEntry:
    __slots__ = ("valid", "dirty", "tag", "part_id", "rrip")

    def __init__(self, valid=0, dirty=0, tag=0, part_id=0, rrip=0):
        self.valid = valid
        self.dirty = dirty
        self.tag = tag
        self.part_id = part_id
        self.rrip = rrip

    def copy(self):
        return TagEntry(self.valid, self.dirty, self.tag, self.part_id, self.rrip)

    def key(self):
        if not self.valid:
            return (0,)
        return (1, self.dirty, self.tag, self.part_id, self.rrip)

    def __repr__(self):
        if not self.valid:
            return "-"
        return f"T(tag={self.tag:#x},d={self.dirty},p={self.part_id},r={self.rrip})"


class SfEntry:
    __slots__ = ("valid", "tag", "presence", "unique", "nru")

    def __init__(self, valid=0, tag=0, presence=0, unique=0, nru=0):
        self.valid = valid
        self.tag = tag
        self.presence = presence
        self.unique = unique
        self.nru = nru

    def copy(self):
        return SfEntry(self.valid, self.tag, self.presence, self.unique, self.nru)

    def key(self):
        if not self.valid:
            return (0,)
        return (1, self.tag, self.presence, self.unique, self.nru)

    def __repr__(self):
        if not self.valid:
            return "-"
        return f"S(tag={self.tag:#x},p={self.presence:#010x},u={self.unique},n={self.nru})"


class Slc:
    """Tag sets with RRIP state, and the data of every valid way."""

    def __init__(self, geometry):
        self.geo = geometry
        self.sets = {}
        self.data = {}
        self.dropped = {}

    def row(self, set_index):
        if set_index not in self.sets:
            self.sets[set_index] = [TagEntry() for _ in range(SLC_WAYS)]
        return self.sets[set_index]

    def lookup(self, line):
        set_index = self.geo.slc_set(line)
        tag = self.geo.slc_tag(line)
        for way, entry in enumerate(self.row(set_index)):
            if entry.valid and entry.tag == tag:
                return set_index, way
        return set_index, None

    def line_of(self, set_index, way):
        return self.geo.slc_line(set_index, self.row(set_index)[way].tag)

    def candidates(self, set_index, way_mask=0xFFFF, locked=0, group_on=0xF, own_part=None):
        row = self.row(set_index)
        ways = []
        for way in range(SLC_WAYS):
            if not (way_mask >> way) & 1 or (locked >> way) & 1:
                continue
            if not (group_on >> (way // WAYS_PER_GROUP)) & 1:
                continue
            if own_part is not None and not (row[way].valid and row[way].part_id == own_part):
                continue
            ways.append(way)
        return ways

    def choose_victim(self, set_index, candidates):
        """Invalid candidate first, else age the candidates until one is at 3 and take the lowest."""
        row = self.row(set_index)
        if not candidates:
            return None
        for way in candidates:
            if not row[way].valid:
                return way
        oldest = max(row[way].rrip for way in candidates)
        step = 3 - oldest
        for way in candidates:
            row[way].rrip += step
        for way in candidates:
            if row[way].rrip == 3:
                return way
        raise AssertionError("aging left no candidate at 3")

    def hit(self, set_index, way):
        self.row(set_index)[way].rrip = 0

    def fill(self, set_index, way, line, data, dirty, part_id):
        self.row(set_index)[way] = TagEntry(1, dirty, self.geo.slc_tag(line), part_id, 2)
        self.data[(set_index, way)] = data

    def invalidate(self, set_index, way):
        entry = self.row(set_index)[way]
        if entry.valid:
            self.dropped[set_index] = (self.dropped.get(set_index, []) + [(way, entry.copy())])[-4:]
        self.row(set_index)[way] = TagEntry()
        self.data.pop((set_index, way), None)

    def snapshot(self, set_index):
        return [entry.copy() for entry in self.row(set_index)]


class SnoopFilter:
    def __init__(self, geometry):
        self.geo = geometry
        self.sets = {}
        self.clears = {}

    def row(self, set_index):
        if set_index not in self.sets:
            self.sets[set_index] = [SfEntry() for _ in range(SF_WAYS)]
        return self.sets[set_index]

    def lookup(self, line):
        set_index = self.geo.sf_set(line)
        tag = self.geo.sf_tag(line)
        for way, entry in enumerate(self.row(set_index)):
            if entry.valid and entry.tag == tag:
                return set_index, way
        return set_index, None

    def entry(self, line):
        set_index, way = self.lookup(line)
        return None if way is None else self.row(set_index)[way]

    def line_of(self, set_index, way):
        return self.geo.sf_line(set_index, self.row(set_index)[way].tag)

    def free_way(self, set_index):
        """Lowest invalid way, locked or not."""
        for way, entry in enumerate(self.row(set_index)):
            if not entry.valid:
                return way
        return None

    def choose_victim(self, set_index, locked=0):
        """Lowest unlocked way whose NRU bit is clear, else the lowest unlocked way."""
        row = self.row(set_index)
        unlocked = [way for way in range(SF_WAYS) if not (locked >> way) & 1]
        for way in unlocked:
            if not row[way].nru:
                return way
        return unlocked[0] if unlocked else None

    def new_way(self, set_index, locked=0):
        """Way for a new entry and whether it evicts one. None when the set is full and every way is
        locked, and the pass then replays."""
        way = self.free_way(set_index)
        if way is not None:
            return way, False
        way = self.choose_victim(set_index, locked)
        return (None, False) if way is None else (way, True)

    def touch(self, set_index, way):
        """Set the way's NRU bit; once every valid entry has it, clear the others."""
        row = self.row(set_index)
        row[way].nru = 1
        if all(entry.nru for entry in row if entry.valid):
            self.clears[set_index] = self.clears.get(set_index, 0) + 1
            for other, entry in enumerate(row):
                if other != way:
                    entry.nru = 0

    def write(self, set_index, way, line, presence, unique):
        row = self.row(set_index)
        row[way] = SfEntry(1, self.geo.sf_tag(line), presence, unique, row[way].nru if row[way].valid else 0)

    def invalidate(self, set_index, way):
        self.row(set_index)[way] = SfEntry()

    def snapshot(self, set_index):
        return [entry.copy() for entry in self.row(set_index)]

