"""Metadata entries, line locations and write placement as the interface specification gives them."""

PAGE_LINES = 64
INFL_SLOTS = 8
SEG_BYTES = 16

MOP = dict(READ=0, MREAD=1, WRITE=2)
MRES = dict(ISSUED=0, ZERO=1, DONE=2, REPACK=3, REPLAY=4, ERROR=5)
MRSN = dict(NONE=0, MD_MISS=1, MSHR_FULL=2, LOCKED=3, REPACK_BUSY=4, POOL_WAIT=5)
DPD = dict(READ=0, MERGE=1, WRITE=2)
ERR = dict(MD_FILL=3, MD_WRITEBACK=4, POOL_EMPTY=7)


class Entry:
    """One metadata entry, bit b of the 64-byte line being bit b mod 8 of byte b div 8."""

    def __init__(self):
        self.mapped = 0
        self.cls = 0
        self.block = 0
        self.stored = [0] * PAGE_LINES
        self.slot = [0] * PAGE_LINES
        self.infl = [None] * INFL_SLOTS   # line held by each slot, or None

    def copy(self):
        other = Entry()
        other.mapped, other.cls, other.block = self.mapped, self.cls, self.block
        other.stored, other.slot, other.infl = list(self.stored), list(self.slot), list(self.infl)
        return other

    def pack(self):
        if not self.mapped:
            return 0
        word = 1 | (self.cls << 1) | (self.block << 3)
        for line in range(PAGE_LINES):
            word |= self.stored[line] << (34 + 3 * line)
            word |= self.slot[line] << (226 + 3 * line)
        for slot, line in enumerate(self.infl):
            if line is not None:
                word |= (line | 64) << (418 + 7 * slot)
        return word

    @classmethod
    def unpack(cls, word):
        entry = cls()
        entry.mapped = word & 1
        if not entry.mapped:
            return entry
        entry.cls = (word >> 1) & 3
        entry.block = (word >> 3) & ((1 << 31) - 1)
        for line in range(PAGE_LINES):
            entry.stored[line] = (word >> (34 + 3 * line)) & 7
            entry.slot[line] = (word >> (226 + 3 * line)) & 7
        for slot in range(INFL_SLOTS):
            field = (word >> (418 + 7 * slot)) & 127
            entry.infl[slot] = field & 63 if field & 64 else None
        return entry


def class_bytes(cls):
    return 512 << cls


def need_class(segments):
    for cls in range(3):
        if SEG_BYTES * segments <= class_bytes(cls):
            return cls
    return 3


def location(entry, line):
    """Byte address of a line of a mapped page."""
    base = entry.block * 512
    for slot, held in enumerate(entry.infl):
        if held == line:
            return base + class_bytes(entry.cls) - 64 * (slot + 1)
    return base + SEG_BYTES * sum(entry.slot[:line])


def layout(stored, cls, block):
    """Entry of a page laid out afresh by a repack."""
    entry = Entry()
    entry.mapped, entry.cls, entry.block = 1, cls, block
    entry.stored = list(stored)
    entry.slot = [4] * PAGE_LINES if cls == 3 else list(stored)
    return entry


def place(entry, line, size):
    """Case of the write placement table and the entry after it (None for a repack)."""
    if not entry.mapped and size == 0:
        return "NONE", entry, None
    if entry.mapped and (line in entry.infl or size <= entry.slot[line]):
        new = entry.copy()
        new.stored[line] = size
        return "INPLACE", new, location(entry, line)
    taken = sum(held is not None for held in entry.infl)
    if entry.mapped and taken < INFL_SLOTS and \
            SEG_BYTES * sum(entry.slot) + 64 * (taken + 1) <= class_bytes(entry.cls):
        new = entry.copy()
        new.stored[line] = size
        new.infl[taken] = line
        return "INFL", new, location(new, line)
    return "REPACK", entry, None


def repack_stored(entry, line, size):
    stored = list(entry.stored) if entry.mapped else [0] * PAGE_LINES
    stored[line] = size
    return stored


def check_layout(entry):
    """Packed slots and inflation slots lie inside the block and never overlap."""
    if not entry.mapped:
        return
    size = class_bytes(entry.cls)
    packed = SEG_BYTES * sum(entry.slot)
    taken = [slot for slot, held in enumerate(entry.infl) if held is not None]
    assert taken == list(range(len(taken))), "inflation slots not taken in order"
    assert packed + 64 * len(taken) <= size, "inflation slot over the packed area"
    for line in range(PAGE_LINES):
        assert entry.stored[line] <= 4 and entry.slot[line] <= 4
        if line not in entry.infl:
            assert entry.stored[line] <= entry.slot[line], f"line {line} larger than its slot"
