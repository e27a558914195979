from dataclasses import dataclass, field

from .axi import BEAT_BYTES, DECERR, LINE_BYTES, LINE_MASK, OKAY, SLVERR, Burst, beat_halves, supported
from .compression import RAW_SIZE, compress, decompress
from .llc import full_line_write

PAGE_BYTES = 4096
PAGE_SHIFT = 12
LINES = 64
SEGMENT_BYTES = 16
ENTRY_BYTES = 64
BLOCK_UNIT = 512
CLASSES = 4
TOP_CLASS = CLASSES - 1
INFLATION_SLOTS = 8
INFLATION_BYTES = 64
BLOCK_LIMIT = 1 << 31
WORD_BYTES = 4
FREE_CACHE = 16
TRANSFER_WORDS = 8
ADDRESS_LIMIT = 1 << 40


def class_bytes(cls):
    return BLOCK_UNIT << cls


def needed_class(segments):
    """Smallest class whose block holds the packed area, or the top class."""
    for cls in range(TOP_CLASS):
        if SEGMENT_BYTES * segments <= class_bytes(cls):
            return cls
    return TOP_CLASS


def split(addr):
    return addr >> PAGE_SHIFT, (addr >> 6) & (LINES - 1)


# METADATA ENTRY
MAPPED_BIT = 0
CLASS_LOW = 1
BLOCK_LOW = 3
BLOCK_BITS = 31
STORED_LOW = 34
SLOT_LOW = 226
INFLATION_LOW = 418
INFLATION_STRIDE = 7
RESERVED_LOW = 474


@dataclass
class Entry:
    mapped: bool = False
    cls: int = 0
    block: int = 0
    stored: list = field(default_factory=lambda: [0] * LINES)
    slot: list = field(default_factory=lambda: [0] * LINES)
    inflation: list = field(default_factory=lambda: [None] * INFLATION_SLOTS)  # line held by each slot

    def copy(self):
        return Entry(self.mapped, self.cls, self.block, list(self.stored), list(self.slot), list(self.inflation))

    @property
    def size(self):
        return class_bytes(self.cls)

    @property
    def packed_bytes(self):
        return SEGMENT_BYTES * sum(self.slot)

    @property
    def inflations(self):
        return sum(line is not None for line in self.inflation)

    def inflation_slot(self, line):
        for slot, holder in enumerate(self.inflation):
            if holder == line:
                return slot
        return None

    def offset(self, line):
        """Byte offset of the line inside the block."""
        slot = self.inflation_slot(line)
        if slot is not None:
            return self.size - INFLATION_BYTES * (slot + 1)
        return SEGMENT_BYTES * sum(self.slot[:line])

    def address(self, line):
        return self.block * BLOCK_UNIT + self.offset(line)

    def encode(self):
        if not self.mapped:
            return 0
        value = 1 << MAPPED_BIT | self.cls << CLASS_LOW | self.block << BLOCK_LOW
        for line in range(LINES):
            value |= self.stored[line] << (STORED_LOW + 3 * line)
            value |= self.slot[line] << (SLOT_LOW + 3 * line)
        for slot, holder in enumerate(self.inflation):
            if holder is not None:
                value |= (holder | 1 << 6) << (INFLATION_LOW + INFLATION_STRIDE * slot)
        return value

    def to_bytes(self):
        return self.encode().to_bytes(ENTRY_BYTES, "little")

    @classmethod
    def decode(cls, value):
        """Entry and its reserved bits from the 512-bit vector."""
        if isinstance(value, (bytes, bytearray)):
            value = int.from_bytes(value, "little")
        entry = cls()
        entry.mapped = bool(value >> MAPPED_BIT & 1)
        entry.cls = value >> CLASS_LOW & 3
        entry.block = value >> BLOCK_LOW & ((1 << BLOCK_BITS) - 1)
        entry.stored = [value >> (STORED_LOW + 3 * line) & 7 for line in range(LINES)]
        entry.slot = [value >> (SLOT_LOW + 3 * line) & 7 for line in range(LINES)]
        for slot in range(INFLATION_SLOTS):
            field_value = value >> (INFLATION_LOW + INFLATION_STRIDE * slot) & 0x7F
            entry.inflation[slot] = field_value & 0x3F if field_value >> 6 else None
        return entry, value >> RESERVED_LOW

    def layout(self):
        """The fields that the specification fixes, without the block number."""
        if not self.mapped:
            return (False,)
        return (True, self.cls, tuple(self.stored), tuple(self.slot), tuple(self.inflation))

    def describe(self):
        if not self.mapped:
            return "unmapped"
        taken = {slot: line for slot, line in enumerate(self.inflation) if line is not None}
        return (f"class {self.cls} block {self.block} packed {self.packed_bytes} B stored {sum(self.stored)} seg"
                f" inflation {taken}")


# REGISTERS
@dataclass(frozen=True)
class Register:
    offset: int
    name: str
    access: str  # RO, RW, WO, RW1C, CFG (RW only while disabled and idle)
    reset: int
    mask: int


def _class_registers():
    registers = []
    for cls in range(CLASSES):
        base = 0x100 + 0x20 * cls
        registers += [
            Register(base + 0x00, f"FL_BASE_LO{cls}", "CFG", 0, 0xFFFFFFE0),
            Register(base + 0x04, f"FL_BASE_HI{cls}", "CFG", 0, 0xFF),
            Register(base + 0x08, f"FL_CAP{cls}", "CFG", 0, 0xFFFFFFFF),
            Register(base + 0x0C, f"FL_COUNT{cls}", "CFG", 0, 0xFFFFFFFF),
            Register(base + 0x10, f"FL_CACHED{cls}", "RO", 0, 0x1F),
            Register(base + 0x14, f"FL_PUSH{cls}", "WO", 0, 0xFFFFFFFF),
            Register(base + 0x18, f"FL_LOW_WATER{cls}", "RW", 0, 0xFFFFFFFF),
        ]
        registers.append(Register(0x200 + 4 * cls, f"CNT_MAPPED{cls}", "RO", 0, 0xFFFFFFFF))
    return registers


REGISTERS = (
    Register(0x000, "ID", "RO", 0x434F4D43, 0xFFFFFFFF),
    Register(0x004, "VERSION", "RO", 0x00010000, 0xFFFFFFFF),
    Register(0x008, "CTRL", "RW", 0, 0x3),
    Register(0x00C, "CMD", "WO", 0, 0x3),
    Register(0x010, "STATUS", "RO", 0, 0x7),
    Register(0x014, "MD_BASE_LO", "CFG", 0, 0xFFFFFFC0),
    Register(0x018, "MD_BASE_HI", "CFG", 0, 0xFF),
    Register(0x01C, "PAGE_COUNT", "CFG", 0, 0x1FFFFFFF),
    Register(0x020, "IRQ_STATUS", "RW1C", 0, 0x3F),
    Register(0x024, "IRQ_ENABLE", "RW", 0, 0x3F),
    Register(0x028, "ERR_INFO", "RW1C", 0, 0x30F),
    Register(0x02C, "ERR_ADDR_LO", "RO", 0, 0xFFFFFFFF),
    Register(0x030, "ERR_ADDR_HI", "RO", 0, 0xFF),
    Register(0x210, "CNT_INFLATIONS", "RO", 0, 0xFFFFFFFF),
    Register(0x214, "CNT_REPACKS", "RO", 0, 0xFFFFFFFF),
    Register(0x218, "CNT_MD_HITS", "RO", 0, 0xFFFFFFFF),
    Register(0x21C, "CNT_MD_MISSES", "RO", 0, 0xFFFFFFFF),
    Register(0x220, "CNT_POOL_EMPTY", "RO", 0, 0xFFFFFFFF),
    *_class_registers(),
)

BY_NAME = {register.name: register for register in REGISTERS}
BY_OFFSET = {register.offset: register for register in REGISTERS}
OFFSET = {register.name: register.offset for register in REGISTERS}
LIST_SETUP = ("FL_BASE_LO", "FL_BASE_HI", "FL_CAP", "FL_COUNT")  # refused while a transfer of the list is in flight

# FIELDS
ENABLE = 1 << 0
COMP_EN = 1 << 1
CMD_FORMAT = 1 << 0
CMD_FLUSH = 1 << 1
STATUS_BUSY = 1 << 0
STATUS_REPACK = 1 << 1
STATUS_FL_BUSY = 1 << 2
IRQ_ERROR = 1 << 0
IRQ_POOL_EMPTY = 1 << 1
IRQ_LOW_WATER_SHIFT = 2
ERR_CODE_MASK = 0xF
ERR_VALID = 1 << 8
ERR_OVERFLOW = 1 << 9
COUNTER_MASK = 0xFFFFFFFF

ERROR_KINDS = ("DATA_READ", "DATA_WRITE", "MD_FILL", "MD_WRITEBACK", "REPACK_READ", "REPACK_WRITE",
               "POOL_EMPTY", "PUSH_REFUSED", "FREE_LIST")
ERROR_CODE = {kind: code for code, kind in enumerate(ERROR_KINDS, 1)}


def low_water_bit(cls):
    return 1 << (IRQ_LOW_WATER_SHIFT + cls)


def class_register(name, cls):
    return OFFSET[f"{name}{cls}"]


@dataclass
class LoggedError:
    kind: str
    addresses: tuple = None  # (first, end) of the addresses the log may hold, None when any


@dataclass
class Expected:
    """A register value of which only the bits in mask are fixed, or one of several readings."""
    value: int
    mask: int = 0xFFFFFFFF
    others: tuple = ()

    def matches(self, value):
        return value is not None and any((value ^ expected) & self.mask == 0
                                         for expected in (self.value, *self.others))


# REFERENCE MODEL
class MccModel:
    """The controller as the upstream port, the registers and the memory image show it.

    Requests take effect in the order of their address handshakes, an AR ahead of an AW of the same
    cycle. Free lists are kept as stacks of block numbers, and a repack takes the top one. The
    controller may take any other, so the image checker compares layouts and counts, not numbers,
    and bind_blocks adopts the numbers that the image holds.
    """

    def __init__(self):
        self.lines = {}  # line address -> data
        self.payloads = {}  # line address -> (size, payload) as last stored
        self.undefined = set()  # lines whose last store met a write error
        self.pages = {}  # page -> Entry, unmapped when absent
        self.loose_pages = set()  # pages whose layout depends on a placement order the controller chooses
        self.faults = set()  # ("md_fill", page) or (kind, page, line) of injected downstream errors
        self.fault_hits = []
        self.error_codes = {}
        self.reset()

    # RESET AND SETUP
    def reset(self):
        """Registers and counters after reset. Contents and entries stay as memory describes them."""
        self.ctrl = 0
        self.md_base = 0
        self.page_count = 0
        self.irq_enable = 0
        self.irq_status = 0
        self.irq_may = 0
        self.fl_base = [0] * CLASSES
        self.fl_cap = [0] * CLASSES
        self.fl_low_water = [0] * CLASSES
        self.free = [[] for _ in range(CLASSES)]
        self.busy = False
        self.cnt_mapped = [0] * CLASSES
        self.cnt_inflations = 0
        self.cnt_inflated_writes = 0  # the same, with in-place writes to lines that hold a slot
        self.cnt_repacks = 0
        self.cnt_pool_empty = 0
        self.loose_counters = False  # CNT_MAPPED, CNT_INFLATIONS and CNT_REPACKS follow a free order
        self.errors = []  # every error logged since the log was last cleared
        self.outcomes = []  # (request, case) of every write, for cover points and tests
        self.last_repack = None  # (old class or None, new class) of the latest repack
        self.dropped = []  # (class, block) of old blocks dropped on a full list
        self.lists_in_flight = set()  # classes whose free-list transfer the testbench sees in flight

    @property
    def enabled(self):
        return bool(self.ctrl & ENABLE)

    @property
    def compression(self):
        return bool(self.ctrl & COMP_EN)

    def configure(self, md_base, page_count, fl_base, fl_cap, free_blocks, low_water=None):
        """Registers and free lists as software sets them while disabled."""
        self.md_base = md_base
        self.page_count = page_count
        self.fl_base = list(fl_base)
        self.fl_cap = list(fl_cap)
        self.free = [list(blocks) for blocks in free_blocks]
        if low_water is not None:
            self.fl_low_water = list(low_water)
        self._watch_low_water()

    def format(self):
        self.loose_pages.clear()
        self.pages.clear()
        self.lines.clear()
        self.payloads.clear()
        self.undefined.clear()
        self.cnt_mapped = [0] * CLASSES

    def free_count(self, cls):
        return len(self.free[cls])

    # CONTENTS
    def line(self, addr) -> bytes:
        return self.lines.get(addr & LINE_MASK, bytes(LINE_BYTES))

    def entry(self, page):
        return self.pages.get(page) or Entry()

    def half(self, addr, half):
        line = self.line(addr)
        return int.from_bytes(line[32 * half:32 * half + 32], "little")

    def in_range(self, addr):
        return addr >> PAGE_SHIFT < self.page_count

    def preload_page(self, page, lines, cls=None, block=None, compressed=True):
        """Map a page with a fresh packed layout, as software or an earlier run left it in memory."""
        addr = page << PAGE_SHIFT
        sizes = []
        for line, data in enumerate(lines):
            size, payload = compress(data, compressed)
            self.lines[addr + 64 * line] = bytes(data)
            self.payloads[addr + 64 * line] = (size, payload)
            sizes.append(size)
        cls = needed_class(sum(sizes)) if cls is None else cls
        entry = Entry(True, cls, block, list(sizes), list(sizes) if cls < TOP_CLASS else [RAW_SIZE] * LINES)
        self.pages[page] = entry
        return entry

    # FREE PLACEMENT ORDER
    def mark_loose(self, page):
        """Writes to different lines of the page met in flight, so the controller may place them in another
        order than the model. Sizes and contents stay exact, while the class, slots, inflation slots and the
        counters are taken from memory at the next image check."""
        self.loose_pages.add(page)
        self.loose_counters = True

    def total_free(self):
        return sum(len(blocks) for blocks in self.free)

    @staticmethod
    def _line_address(entry, line):
        """Downstream address of the line's first segment, when the block number is known."""
        return entry.address(line) if entry.block is not None else None

    # FAULTS
    def _fault(self, *key):
        if key in self.faults:
            self.faults.discard(key)
            self.fault_hits.append(key)
            return True
        return False

    # ERROR LOG AND INTERRUPTS
    def log_error(self, kind, addresses=None):
        if isinstance(addresses, int):
            addresses = (addresses, addresses + 1)
        self.errors.append(LoggedError(kind, addresses))
        self.irq_status |= IRQ_ERROR

    def _watch_low_water(self, dip=TRANSFER_WORDS + 1):
        """LOW_WATER is set while a count is below its mark. A count in motion may dip for a while
        (a repack takes its block before it frees the old one, and a transfer holds up to 8 numbers),
        so a bit within that distance of its mark may be set too."""
        for cls in range(CLASSES):
            count = len(self.free[cls])
            if count < self.fl_low_water[cls]:
                self.irq_status |= low_water_bit(cls)
            if count - dip < self.fl_low_water[cls]:
                self.irq_may |= low_water_bit(cls)

    # UPSTREAM READS
    def read(self, request: Burst):
        """Expected (data, response) per beat. Data None is not checked."""
        zeros = [(0, SLVERR)] * request.beats
        if not self.enabled or not supported(request):
            return zeros
        if not self.in_range(request.addr):
            return [(0, DECERR)] * request.beats
        page, line = split(request.addr)
        entry = self.entry(page)
        if self._fault("md_fill", page):
            self.log_error("MD_FILL", self.md_base + ENTRY_BYTES * page)
            return [(None, SLVERR)] * request.beats
        if entry.mapped and entry.stored[line] and self._fault("data_read", page, line):
            self.log_error("DATA_READ", self._line_address(entry, line))
            return [(None, SLVERR)] * request.beats
        if request.line in self.undefined:
            return [(None, OKAY)] * request.beats
        return [(self.half(request.addr, half), OKAY) for half in beat_halves(request)]

    # UPSTREAM WRITES
    def write(self, request: Burst, beats):
        """Apply a write given as (data, strobes) per beat and return its expected BRESP."""
        if len(beats) != request.beats:
            raise ValueError("one (data, strobes) pair per beat")
        if not self.enabled or not supported(request):
            return self._outcome(request, "refused", SLVERR)
        if not self.in_range(request.addr):
            return self._outcome(request, "decerr", DECERR)
        page, line = split(request.addr)
        entry = self.entry(page)
        if self._fault("md_fill", page):
            self.log_error("MD_FILL", self.md_base + ENTRY_BYTES * page)
            return self._outcome(request, "md_fill_error", SLVERR)

        full = full_line_write(request, [strobe for _, strobe in beats])
        old = bytearray(self.line(request.line))
        if not full:
            if entry.mapped and entry.stored[line] and self._fault("data_read", page, line):
                self.log_error("DATA_READ", self._line_address(entry, line))
                return self._outcome(request, "merge_read_error", SLVERR)
        for half, (data, strobe) in zip(beat_halves(request), beats):
            chunk = data.to_bytes(BEAT_BYTES, "little")
            for index in range(BEAT_BYTES):
                if strobe >> index & 1:
                    old[BEAT_BYTES * half + index] = chunk[index]
        keep_undefined = not full and request.line in self.undefined
        case, resp = self.place(request.addr, bytes(old))
        if keep_undefined and resp == OKAY:
            self.undefined.add(request.line)
        return self._outcome(request, case, resp)

    def _outcome(self, request, case, resp):
        self.outcomes.append((request, case))
        return resp

    def place(self, addr, data):
        """Place a full line and return (case, BRESP)."""
        request_addr = addr
        page, line = split(addr)
        line_addr = addr & LINE_MASK
        size, payload = compress(data, self.compression)
        entry = self.entry(page)

        if not entry.mapped and size == 0:
            self._store(line_addr, data, size, payload)
            return "zero_unmapped", OKAY

        if entry.mapped and (entry.inflation_slot(line) is not None or size <= entry.slot[line]):
            entry.stored[line] = size
            if entry.inflation_slot(line) is not None:
                self.cnt_inflated_writes = (self.cnt_inflated_writes + 1) & COUNTER_MASK
            return self._write_payload(page, line, line_addr, data, size, payload, "in_place")

        taken = entry.inflations
        if entry.mapped and taken < INFLATION_SLOTS and \
                entry.packed_bytes + INFLATION_BYTES * (taken + 1) <= entry.size:
            entry.inflation[taken] = line
            entry.stored[line] = size
            self.cnt_inflations = (self.cnt_inflations + 1) & COUNTER_MASK
            self.cnt_inflated_writes = (self.cnt_inflated_writes + 1) & COUNTER_MASK
            return self._write_payload(page, line, line_addr, data, size, payload, "inflation")

        return self._repack(page, line, request_addr, data, size, payload, entry)

    def _store(self, line_addr, data, size, payload):
        self.lines[line_addr] = bytes(data)
        self.payloads[line_addr] = (size, payload)
        self.undefined.discard(line_addr)

    def _write_payload(self, page, line, line_addr, data, size, payload, case):
        if size and self._fault("data_write", page, line):
            self.lines[line_addr] = bytes(data)
            self.payloads[line_addr] = (size, None)
            self.undefined.add(line_addr)
            self.log_error("DATA_WRITE", self._line_address(self.entry(page), line))
            return f"{case}_write_error", SLVERR
        self._store(line_addr, data, size, payload)
        return case, OKAY

    def _repack(self, page, line, request_addr, data, size, payload, entry):
        line_addr = request_addr & LINE_MASK
        stored = list(entry.stored) if entry.mapped else [0] * LINES
        stored[line] = size
        needed = needed_class(sum(stored))
        cls = next((cls for cls in range(needed, CLASSES) if self.free[cls]), None)
        if cls is None:
            self.cnt_pool_empty = (self.cnt_pool_empty + 1) & COUNTER_MASK
            self.log_error("POOL_EMPTY", line_addr)
            self.irq_status |= IRQ_POOL_EMPTY
            return "pool_empty", SLVERR

        gathered = entry.mapped and any(stored[other] for other in range(LINES) if other != line)
        if gathered and self._fault("repack_read", page, None):
            self.log_error("REPACK_READ", None)
            return "repack_read_error", SLVERR
        if self._fault("repack_write", page, None):
            self.log_error("REPACK_WRITE", None)
            return "repack_write_error", SLVERR

        block = self.free[cls].pop()
        self._watch_low_water()
        new = Entry(True, cls, block, stored, list(stored) if cls < TOP_CLASS else [RAW_SIZE] * LINES)
        if entry.mapped:
            self._free_old_block(entry)
            self.cnt_mapped[entry.cls] = (self.cnt_mapped[entry.cls] - 1) & COUNTER_MASK
        self.cnt_mapped[cls] = (self.cnt_mapped[cls] + 1) & COUNTER_MASK
        self.cnt_repacks = (self.cnt_repacks + 1) & COUNTER_MASK
        self.last_repack = (entry.cls if entry.mapped else None, cls)
        self.pages[page] = new
        self._store(line_addr, data, size, payload)
        self._watch_low_water()
        return ("repack_class_change" if entry.mapped and cls != entry.cls else
                "repack_first" if not entry.mapped else "repack"), OKAY

    def _free_old_block(self, entry):
        # Software must not give a class more blocks than FL_CAP, but a list already holding FL_CAP numbers
        # drops the old block and logs it with the block number as the address.
        if len(self.free[entry.cls]) >= self.fl_cap[entry.cls]:
            self.dropped.append((entry.cls, entry.block))
            self.log_error("PUSH_REFUSED", entry.block)
            return
        self.free[entry.cls].append(entry.block)

    def write_line(self, addr, data):
        """A full-line write as a 2-beat INCR burst. Returns the BRESP."""
        line_addr = addr & LINE_MASK
        beats = [(int.from_bytes(data[32 * half:32 * half + 32], "little"), (1 << 32) - 1) for half in (0, 1)]
        return self.write(Burst(line_addr, 1), beats)

    # FREE LISTS
    def push(self, cls, block):
        """FL_PUSH. Returns True when PSLVERR is expected."""
        if block >= BLOCK_LIMIT or block % (1 << cls) or len(self.free[cls]) + 1 > self.fl_cap[cls]:
            self.log_error("PUSH_REFUSED")
            return True
        self.free[cls].append(block)
        return False

    def count_written(self, cls, left):
        """A taken FL_COUNT write, with left the numbers of the stack in memory at and above the written count."""
        left = set(left)
        if left - set(self.free[cls]):
            raise ValueError(f"class {cls} numbers {sorted(left - set(self.free[cls]))} are not free in the model")
        self.free[cls] = [block for block in self.free[cls] if block not in left]
        self._watch_low_water()

    def lose_numbers(self, cls, blocks):
        """Numbers of a failed free-list transfer, lost to the list.

        The model hands out the top of its list, which need not be what the controller had cached. A page
        that the model gave a lost number has taken another one in the controller, so it is given the top
        number that was not lost, and the block numbers are bound again at the next image check."""
        lost = set(blocks)
        owners = [entry for entry in self.pages.values()
                  if entry.mapped and entry.cls == cls and entry.block in lost]
        unknown = lost - set(self.free[cls]) - {entry.block for entry in owners}
        if unknown:
            raise ValueError(f"class {cls} numbers {sorted(unknown)} are neither free nor owned in the model")
        self.free[cls] = [block for block in self.free[cls] if block not in lost]
        for entry in owners:
            if not self.free[cls]:
                raise ValueError(f"no class {cls} number is left for a page that the model gave a lost one")
            entry.block = self.free[cls].pop()
        self.log_error("FREE_LIST", None)
        self._watch_low_water()

    # REGISTERS
    def access_error(self, offset, write):
        register = BY_OFFSET.get(offset)
        if register is None:
            return True
        if not write:
            return False
        if register.access == "CFG":
            if register.name[:-1] in LIST_SETUP and int(register.name[-1]) in self.lists_in_flight:
                return True
            return self.enabled or self.busy
        if register.name == "CMD":
            return self.busy
        return False

    def register_write(self, offset, value):
        """Apply an APB write with every strobe set. Returns True when PSLVERR is expected."""
        if self.access_error(offset, True):
            return True
        register = BY_OFFSET[offset]
        name = register.name
        value &= 0xFFFFFFFF
        if name == "CTRL":
            self.ctrl = value & register.mask
        elif name == "MD_BASE_LO":
            self.md_base = self.md_base & ~0xFFFFFFFF | value & register.mask
        elif name == "MD_BASE_HI":
            self.md_base = self.md_base & 0xFFFFFFFF | (value & register.mask) << 32
        elif name == "PAGE_COUNT":
            self.page_count = value & register.mask
        elif name == "IRQ_STATUS":
            self.irq_status &= ~value
            self.irq_may &= ~value
            self._watch_low_water()
        elif name == "IRQ_ENABLE":
            self.irq_enable = value & register.mask
        elif name == "ERR_INFO":
            if value & ERR_VALID:
                self.errors.clear()
        elif name == "CMD":
            if value & (CMD_FORMAT | CMD_FLUSH):
                self.busy = True
                if value & CMD_FORMAT:
                    self.format()
        elif name.startswith("FL_"):
            cls = int(name[-1])
            field_name = name[:-1]
            if field_name == "FL_BASE_LO":
                self.fl_base[cls] = self.fl_base[cls] & ~0xFFFFFFFF | value & register.mask
            elif field_name == "FL_BASE_HI":
                self.fl_base[cls] = self.fl_base[cls] & 0xFFFFFFFF | (value & register.mask) << 32
            elif field_name == "FL_CAP":
                self.fl_cap[cls] = value
            elif field_name == "FL_COUNT":
                raise ValueError("FL_COUNT is set through configure, with the numbers it counts")
            elif field_name == "FL_PUSH":
                return self.push(cls, value)
            elif field_name == "FL_LOW_WATER":
                self.fl_low_water[cls] = value
                self._watch_low_water()
        return False

    def error_info(self):
        """ERR_INFO as an Expected value, and the first logged error."""
        if not self.errors:
            return Expected(0, ERR_VALID | ERR_OVERFLOW), None
        first = self.errors[0]
        info = ERROR_CODE[first.kind] | ERR_VALID | (ERR_OVERFLOW if len(self.errors) > 1 else 0)
        return Expected(info, ERR_CODE_MASK | ERR_VALID | ERR_OVERFLOW), first

    def register_read(self, offset):
        """Expected value of a register read, with the bits the specification fixes at rest."""
        register = BY_OFFSET[offset]
        name = register.name
        if name in ("ID", "VERSION"):
            return Expected(register.reset)
        if name == "CTRL":
            return Expected(self.ctrl)
        if name == "STATUS":
            return Expected(STATUS_BUSY if self.busy else 0, 0 if self.busy else STATUS_BUSY | STATUS_REPACK)
        if name == "MD_BASE_LO":
            return Expected(self.md_base & register.mask)
        if name == "MD_BASE_HI":
            return Expected(self.md_base >> 32 & register.mask)
        if name == "PAGE_COUNT":
            return Expected(self.page_count)
        if name == "IRQ_STATUS":
            fixed = ~(self.irq_may & ~self.irq_status) & 0xFFFFFFFF
            return Expected(self.irq_status, fixed)
        if name == "IRQ_ENABLE":
            return Expected(self.irq_enable)
        if name == "ERR_INFO":
            return self.error_info()[0]
        if name in ("ERR_ADDR_LO", "ERR_ADDR_HI", "CMD"):
            return Expected(0, 0)
        if name in ("CNT_INFLATIONS", "CNT_REPACKS") and self.loose_counters:
            return Expected(0, 0)
        if name == "CNT_INFLATIONS":
            # "Writes placed in an inflation slot" may also count in-place writes to a line that holds one.
            return Expected(self.cnt_inflations, others=(self.cnt_inflated_writes,))
        if name == "CNT_REPACKS":
            return Expected(self.cnt_repacks)
        if name == "CNT_POOL_EMPTY":
            return Expected(self.cnt_pool_empty)
        if name in ("CNT_MD_HITS", "CNT_MD_MISSES"):
            return Expected(0, 0)
        cls = int(name[-1])
        field_name = name[:-1]
        if field_name == "CNT_MAPPED":
            return Expected(self.cnt_mapped[cls], 0 if self.loose_pages else 0xFFFFFFFF)
        if field_name == "FL_BASE_LO":
            return Expected(self.fl_base[cls] & register.mask)
        if field_name == "FL_BASE_HI":
            return Expected(self.fl_base[cls] >> 32 & register.mask)
        if field_name == "FL_CAP":
            return Expected(self.fl_cap[cls])
        if field_name == "FL_LOW_WATER":
            return Expected(self.fl_low_water[cls])
        if field_name == "FL_CACHED":
            return Expected(0, 0xFFFFFFE0)
        return Expected(0, 0)

    def irq_expected(self):
        """(must, may) of the irq output: must when a set bit is enabled, may when a possible one is."""
        must = bool(self.irq_status & self.irq_enable)
        may = bool((self.irq_status | self.irq_may) & self.irq_enable)
        return must, may

    # MEMORY IMAGE
    def write_image(self, write):
        """Write the entries, payloads and free-list stacks into a memory given as write(addr, bytes)."""
        for page in range(self.page_count):
            write(self.md_base + ENTRY_BYTES * page, self.entry(page).to_bytes())
        for page, entry in self.pages.items():
            if not entry.mapped:
                continue
            for line in range(LINES):
                size = entry.stored[line]
                _, payload = self.payloads.get((page << PAGE_SHIFT) + 64 * line, (0, None))
                if size and payload is not None:
                    write(entry.address(line), payload.to_bytes(SEGMENT_BYTES * size, "little"))
        for cls in range(CLASSES):
            words = b"".join(block.to_bytes(WORD_BYTES, "little") for block in self.free[cls])
            if words:
                write(self.fl_base[cls], words)

    def bind_blocks(self, read, fl_count):
        """Adopt the block numbers that the memory image holds, after check_image has passed, and the
        layouts of the pages whose placement order was free."""
        for page, entry in list(self.pages.items()):
            if not entry.mapped:
                continue
            stored = Entry.decode(read(self.md_base + ENTRY_BYTES * page, ENTRY_BYTES))[0]
            if page in self.loose_pages:
                self.cnt_mapped[entry.cls] = (self.cnt_mapped[entry.cls] - 1) & COUNTER_MASK
                self.cnt_mapped[stored.cls] = (self.cnt_mapped[stored.cls] + 1) & COUNTER_MASK
                self.pages[page] = stored
            else:
                entry.block = stored.block
        self.loose_pages.clear()
        for cls in range(CLASSES):
            self.free[cls] = free_list_words(read, self.fl_base[cls], fl_count[cls])

    def rebase_counters(self, inflations, repacks):
        """After a free placement order, carry on from the counts that the controller reached."""
        self.cnt_inflations = self.cnt_inflated_writes = inflations
        self.cnt_repacks = repacks
        self.loose_counters = False

    def load_image(self, read, fl_count):
        """Rebuild the contents from a memory image, as after a reset of a flushed controller."""
        self.pages.clear()
        self.lines.clear()
        self.payloads.clear()
        self.undefined.clear()
        for page in range(self.page_count):
            entry, _ = Entry.decode(read(self.md_base + ENTRY_BYTES * page, ENTRY_BYTES))
            if not entry.mapped:
                continue
            self.pages[page] = entry
            for line in range(LINES):
                size = entry.stored[line]
                if not size:
                    continue
                raw = read(entry.address(line), SEGMENT_BYTES * size)
                payload = int.from_bytes(raw, "little")
                addr = (page << PAGE_SHIFT) + 64 * line
                self.lines[addr] = decompress(size, payload)
                self.payloads[addr] = (size, payload)
        for cls in range(CLASSES):
            self.free[cls] = free_list_words(read, self.fl_base[cls], fl_count[cls])


def free_list_words(read, base, count):
    raw = read(base, WORD_BYTES * count) if count else b""
    return [int.from_bytes(raw[WORD_BYTES * index:WORD_BYTES * index + WORD_BYTES], "little") for index in range(count)]


# IMAGE CHECKER
def check_image(model, read, fl_count, fl_cached, universe=None, pages=None):
    """Walk the memory image through the metadata table and return the violated invariants.

    read(addr, length) gives memory bytes. fl_count and fl_cached are the register values per class,
    read after FLUSH. universe is the set of (block, class) given to the controller, when known. pages
    limits the walk to those pages and the ones the model holds, for a table too large to walk whole.
    """
    problems = []
    owners = {}  # 512-byte unit -> owner
    free = [0] * CLASSES

    def claim(block, cls, owner):
        if block % (1 << cls) or block >= BLOCK_LIMIT:
            problems.append(f"{owner}: block {block} is misaligned for class {cls} or out of range")
        if universe is not None and (block, cls) not in universe:
            problems.append(f"{owner}: block {block} of class {cls} was never given to the controller")
        for unit in range(block, block + (1 << cls)):
            if unit in owners:
                problems.append(f"{owner}: block {block} unit {unit} is also held by {owners[unit]}")
                return
            owners[unit] = owner

    # FREE LISTS
    for cls in range(CLASSES):
        if fl_cached[cls]:
            problems.append(f"FL_CACHED{cls} reads {fl_cached[cls]} after FLUSH")
        if fl_count[cls] > model.fl_cap[cls]:
            problems.append(f"FL_COUNT{cls} {fl_count[cls]} exceeds FL_CAP {model.fl_cap[cls]}")
            continue
        words = free_list_words(read, model.fl_base[cls], fl_count[cls])
        free[cls] = len(words)
        for index, block in enumerate(words):
            claim(block, cls, f"free list {cls} entry {index}")

    # PAGES
    mapped = [0] * CLASSES
    walked = range(model.page_count) if pages is None else sorted(
        page for page in set(pages) | set(model.pages) if page < model.page_count)
    for page in walked:
        entry_addr = model.md_base + ENTRY_BYTES * page
        entry, reserved = Entry.decode(read(entry_addr, ENTRY_BYTES))
        expected = model.entry(page)
        name = f"page {page}"
        if reserved:
            problems.append(f"{name}: reserved entry bits are {reserved:#x}")
        if page in model.loose_pages:
            same = entry.mapped == expected.mapped and (not entry.mapped or entry.stored == expected.stored)
        else:
            same = entry.layout() == expected.layout()
        if not same:
            problems.append(f"{name}: memory holds {entry.describe()}, the model expects {expected.describe()}")
        if not entry.mapped:
            if entry.encode() != 0 or int.from_bytes(read(entry_addr, ENTRY_BYTES), "little"):
                problems.append(f"{name}: unmapped entry has nonzero fields")
            continue
        mapped[entry.cls] += 1
        claim(entry.block, entry.cls, name)
        problems += layout_problems(entry, name)

        # LINES
        for line in range(LINES):
            addr = (page << PAGE_SHIFT) + 64 * line
            size = entry.stored[line]
            if addr in model.undefined:
                continue
            if size == 0:
                if any(model.line(addr)):
                    problems.append(f"{name} line {line}: stored size 0 but the model holds data")
                continue
            if size != expected.stored[line]:
                continue
            raw = read(entry.address(line), SEGMENT_BYTES * size)
            _, payload = model.payloads.get(addr, compress(model.line(addr), True))
            if payload is None:
                continue
            if int.from_bytes(raw, "little") != payload:
                problems.append(f"{name} line {line}: memory at {entry.address(line):#x} holds"
                                f" {raw.hex()}, expected payload {payload:0{32 * size}x}")

    # BLOCK COUNTS
    # A block never changes class, so the free and owned blocks of a class add up to the same number
    # whatever class each page took.
    for cls in range(CLASSES):
        expected = sum(1 for entry in model.pages.values() if entry.mapped and entry.cls == cls)
        if model.loose_pages:
            if free[cls] + mapped[cls] != model.free_count(cls) + expected:
                problems.append(f"class {cls}: {free[cls]} free and {mapped[cls]} owned blocks in memory, the model"
                                f" expects {model.free_count(cls) + expected} in all")
        elif free[cls] != model.free_count(cls) or mapped[cls] != expected:
            problems.append(f"class {cls}: {free[cls]} free blocks and {mapped[cls]} pages in memory, the model"
                            f" expects {model.free_count(cls)} and {expected}")
    return problems


def layout_problems(entry, name):
    """Slots inside the block and never overlapping, for a mapped entry."""
    problems = []
    size = entry.size
    if entry.cls == TOP_CLASS:
        if entry.slot != [RAW_SIZE] * LINES or entry.inflations:
            problems.append(f"{name}: a class {TOP_CLASS} entry needs every slot 4 and no inflation slot")
    if any(value > RAW_SIZE for value in entry.stored + entry.slot):
        problems.append(f"{name}: a stored size or slot above {RAW_SIZE}")
    if entry.packed_bytes > size:
        problems.append(f"{name}: packed area of {entry.packed_bytes} B exceeds its {size} B block")
    taken = [line for line in entry.inflation if line is not None]
    valid = [line is not None for line in entry.inflation]
    if valid != sorted(valid, reverse=True):
        problems.append(f"{name}: inflation slots not taken in order {valid}")
    if len(set(taken)) != len(taken):
        problems.append(f"{name}: one line holds two inflation slots {taken}")
    if taken and entry.packed_bytes + INFLATION_BYTES * len(taken) > size:
        problems.append(f"{name}: inflation slot {len(taken) - 1} overlaps the packed area")
    for line in range(LINES):
        if entry.inflation_slot(line) is None and entry.stored[line] > entry.slot[line]:
            problems.append(f"{name} line {line}: stored {entry.stored[line]} exceeds its slot {entry.slot[line]}")
    return problems
