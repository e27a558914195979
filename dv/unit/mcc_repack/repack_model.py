"""Metadata entries, line locations and repack outcomes as the specification gives them."""

LINES = 64
INFL_SLOTS = 8
SEG_BYTES = 16
CLASS_FIXED = 3
OKAY = 0
SLVERR = 2
ERR_REPACK_READ = 5
ERR_REPACK_WRITE = 6


def class_bytes(cls):
    return 512 << cls


class Entry:
    def __init__(self, mapped=False, cls=0, block=0, stored=None, slot=None, infl=None):
        self.mapped = mapped
        self.cls = cls
        self.block = block
        self.stored = list(stored or [0] * LINES)
        self.slot = list(slot or [0] * LINES)
        self.infl = list(infl or [])  # line of each valid inflation slot, from k = 0

    def pack(self):
        """The 474 used bits of the entry, bit b of the entry at bit b of the integer."""
        if not self.mapped:
            return 0
        value = 1 | self.cls << 1 | self.block << 3
        for line in range(LINES):
            value |= self.stored[line] << (34 + 3 * line)
            value |= self.slot[line] << (226 + 3 * line)
        for k, line in enumerate(self.infl):
            value |= (line | 1 << 6) << (418 + 7 * k)
        return value

    @classmethod
    def unpack(cls_, value):
        entry = cls_()
        entry.mapped = bool(value & 1)
        entry.cls = value >> 1 & 3
        entry.block = value >> 3 & ((1 << 31) - 1)
        entry.stored = [value >> (34 + 3 * line) & 7 for line in range(LINES)]
        entry.slot = [value >> (226 + 3 * line) & 7 for line in range(LINES)]
        entry.infl = []
        for k in range(INFL_SLOTS):
            field = value >> (418 + 7 * k) & 0x7F
            if field >> 6:
                entry.infl.append(field & 0x3F)
            else:
                entry.infl.append(None)
        while entry.infl and entry.infl[-1] is None:
            entry.infl.pop()
        return entry

    def base(self):
        return self.block * 512

    def location(self, line):
        """Byte address of the line's first segment."""
        if line in self.infl:
            k = self.infl.index(line)
            return self.base() + class_bytes(self.cls) - 64 * (k + 1)
        return self.base() + SEG_BYTES * sum(self.slot[:line])

    def __eq__(self, other):
        return self.pack() == other.pack()

    def __repr__(self):
        if not self.mapped:
            return "Entry(unmapped)"
        return f"Entry(class {self.cls}, block {self.block:#x}, stored {self.stored}, slot {self.slot}, infl {self.infl})"


def needed_class(stored):
    total = sum(stored)
    for cls in range(3):
        if SEG_BYTES * total <= class_bytes(cls):
            return cls
    return CLASS_FIXED


def new_stored(entry, line, size):
    stored = list(entry.stored) if entry.mapped else [0] * LINES
    stored[line] = size
    return stored


def repacked_entry(entry, line, size, block, cls):
    stored = new_stored(entry, line, size)
    slot = [4] * LINES if cls == CLASS_FIXED else list(stored)
    return Entry(True, cls, block, stored, slot, [])


class Memory:
    """Downstream memory by 16-byte segment."""

    def __init__(self):
        self.segments = {}
        self.writes = []

    def read(self, addr, size):
        value = 0
        for index in range(size):
            value |= self.segments.get(addr + SEG_BYTES * index, 0) << (128 * index)
        return value

    def write(self, addr, size, payload):
        self.writes.append((addr, size))
        for index in range(size):
            self.segments[addr + SEG_BYTES * index] = payload >> (128 * index) & ((1 << 128) - 1)

    def line(self, entry, line):
        return self.read(entry.location(line), entry.stored[line])


def random_entry(rng, cls, block, infl_count=None):
    """A mapped entry of class cls whose packed and inflation slots fit its block."""
    if cls == CLASS_FIXED:
        stored = [rng.choice([0, 0, 1, 2, 3, 4]) for _ in range(LINES)]
        return Entry(True, cls, block, stored, [4] * LINES, [])
    budget = class_bytes(cls) // SEG_BYTES
    if infl_count is None:
        infl_count = rng.choice([0, 0, 1, 2, 3, 8])
    infl_count = min(infl_count, budget // 4 - 1)
    room = budget - 4 * infl_count
    slot = [0] * LINES
    order = list(range(LINES))
    rng.shuffle(order)
    used = 0
    for line in order:
        want = rng.choice([0, 1, 1, 2, 2, 3, 4])
        if used + want <= room:
            slot[line] = want
            used += want
    stored = [rng.randint(0, value) for value in slot]
    infl_lines = rng.sample(range(LINES), infl_count)
    for line in infl_lines:
        stored[line] = rng.randint(1, 4)
    return Entry(True, cls, block, stored, slot, infl_lines)
