"""Layout model of set compaction, written from the engine's rules."""

WAYS = 8
SB_LINES = 4
ENTRIES = WAYS * SB_LINES
MAX_SIZE = 4


class Line:
    def __init__(self, valid=False, dirty=False, start=0, size=0):
        self.valid = valid
        self.dirty = dirty
        self.start = start
        self.size = size

    def copy(self):
        return Line(self.valid, self.dirty, self.start, self.size)


class Way:
    def __init__(self, tag=0, rrpv=0):
        self.tag = tag
        self.rrpv = rrpv
        self.lines = [Line() for _ in range(SB_LINES)]

    def resident(self):
        return any(line.valid for line in self.lines)

    def copy(self):
        way = Way(self.tag, self.rrpv)
        way.lines = [line.copy() for line in self.lines]
        return way


def run_mask(start, size):
    return ((1 << size) - 1) << start


def first_fit(free_map, size, segs):
    if size == 0:
        return 0
    for start in range(segs - size + 1):
        if (free_map >> start) & ((1 << size) - 1) == (1 << size) - 1:
            return start
    return None


def popcount(value):
    return bin(value).count("1")


def pack_tags(ways):
    """Set tags in the package's bit order: way 7 on top, line 3 on top within a way."""
    value = 0
    for index, way in enumerate(ways):
        lines = 0
        for number, line in enumerate(way.lines):
            bits = (int(line.valid) << 10) | (int(line.dirty) << 9) | (line.start << 3) | line.size
            lines |= bits << (11 * number)
        block = (way.tag << 46) | (way.rrpv << 44) | lines
        value |= block << (68 * index)
    return value


def check_invariant(ways, free_map, segs):
    """Sizes of valid lines plus free segments equal the set, and no segment is used twice."""
    used = 0
    total = 0
    for way in ways:
        for line in way.lines:
            if not line.valid:
                continue
            assert line.start + line.size <= segs, f"run at {line.start} of {line.size} wraps"
            mask = run_mask(line.start, line.size)
            assert used & mask == 0, f"run at {line.start} of {line.size} overlaps another"
            assert free_map & mask == 0, f"run at {line.start} of {line.size} is marked free"
            used |= mask
            total += line.size
    assert total + popcount(free_map) == segs, f"{total} used and {popcount(free_map)} free in {segs}"


def layout(entries, held, held_size, segs):
    """New starts of every entry, segments used below the held run, and the new free map.

    entries holds (valid, start, size) per entry (4 * way + line), held is the held entry.
    Live lines keep their order by old start and are packed from segment 0. The held entry
    goes just above them, and invalid entries report 0.
    """
    live = [valid and index != held for index, (valid, _, _) in enumerate(entries)]
    new_start = [0] * len(entries)
    used = sum(size for index, (_, _, size) in enumerate(entries) if live[index])
    for index, (_, start, _) in enumerate(entries):
        if live[index]:
            new_start[index] = sum(
                other_size
                for other, (_, other_start, other_size) in enumerate(entries)
                if live[other] and other_start < start
            )
    new_start[held] = used
    full = (1 << segs) - 1
    free_map = full & ~((1 << (used + held_size)) - 1)
    moved = run_mask(used, held_size)
    for index, (_, start, size) in enumerate(entries):
        if live[index] and new_start[index] != start:
            moved |= run_mask(new_start[index], size)
    return new_start, used, free_map, moved & full


def entries_of(ways):
    return [(line.valid, line.start, line.size) for way in ways for line in way.lines]
