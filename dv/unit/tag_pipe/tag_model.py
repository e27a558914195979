"""Set-state model of the tag pipeline, applied one operation at a time in pipeline order."""

from dataclasses import dataclass, field

WAYS = 8
SB_LINES = 4
SEGS = 64
MSHRS = 32
MSHR_TARGETS = 4
RRPV_MAX = 3
RRPV_INSERT = 2
SET_W = 10
SB_LINE_W = 2
ALL_FREE = (1 << SEGS) - 1

# Encodings of the shared package
OP = dict(INIT=0, EVICT=1, PLACE=2, LOCK=3, CCOMMIT=4, COMMIT=5, INSTALL=6, RELEASE=7,
          MAINT=8, READ=9, WRITE=10, PWRITE=11)
SRC = dict(INIT=0, ENGINE=1, COMMIT=2, MSHR=3, MAINT=4, FRONT=5)
RES = dict(DONE=0, HIT=1, MISS=2, MERGE_READ=3, ENGINE=4, REPLAY=5, ERROR=6)
RSN = dict(NONE=0, MSHR_FULL=1, MSHR_BUSY=2, WB_POOL=3, ENGINE_BUSY=4, SET_LOCKED=5,
           SAME_ID=6, NO_RESV=7, INIT=8)
DST = dict(NONE=0, R=1, MERGE=2, WB=3)
EVICT_MODE = dict(LINE=0, SBLOCK=1)


def addr_set(addr):
    return (addr >> SB_LINE_W) & ((1 << SET_W) - 1)


def addr_tag(addr):
    return addr >> (SB_LINE_W + SET_W)


def addr_line(addr):
    return addr & ((1 << SB_LINE_W) - 1)


def make_addr(tag, set_index, line):
    return (tag << (SB_LINE_W + SET_W)) | (set_index << SB_LINE_W) | line


def run_mask(start, size):
    return ((1 << size) - 1) << start


def first_fit(free, size):
    if size == 0:
        return 0
    for start in range(SEGS - size + 1):
        if (free >> start) & run_mask(0, size) == run_mask(0, size):
            return start
    return None


@dataclass
class Line:
    valid: bool = False
    dirty: bool = False
    start: int = 0
    size: int = 0


@dataclass
class Way:
    tag: int = 0
    rrpv: int = 0
    lines: list = field(default_factory=lambda: [Line() for _ in range(SB_LINES)])

    def resident(self):
        return any(line.valid for line in self.lines)

    def runs(self):
        mask = 0
        for line in self.lines:
            if line.valid:
                mask |= run_mask(line.start, line.size)
        return mask


@dataclass
class SetState:
    ways: list = field(default_factory=lambda: [Way() for _ in range(WAYS)])
    free: int = ALL_FREE


@dataclass
class Outcome:
    res: int
    reason: int = 0
    size: int = 0
    mshr_idx: int = None
    access: dict = None                              # own foreground access
    victims: list = field(default_factory=list)      # (line address, start, size, use_resv)
    resv_return: bool = False
    handoff: bool = False


class TagModel:
    """Independent model of the set state, the stub MSHR file and the replay rules."""

    def __init__(self, engine_idle=False):
        self.sets = {}
        self.mshrs = {}          # index -> [line address, targets]
        self.engine_idle = engine_idle

    def state(self, set_index):
        return self.sets.setdefault(set_index, SetState())

    # MSHR STUB MIRROR
    def mshr_of(self, addr):
        for index, (line_addr, _) in self.mshrs.items():
            if line_addr == addr:
                return index
        return None

    def mshr_free_index(self):
        for index in range(MSHRS):
            if index not in self.mshrs:
                return index
        return None

    def release(self, index):
        self.mshrs.pop(index, None)

    # OPERATIONS
    def apply(self, op):
        kind = op["kind"]
        if kind == OP["READ"]:
            return self.read(op)
        if kind in (OP["WRITE"], OP["COMMIT"]):
            return self.write(op, dirty=True, check_mshr=True)
        if kind == OP["INSTALL"]:
            return self.write(op, dirty=op.get("dirty", 0) == 1, check_mshr=False, install=True)
        if kind == OP["EVICT"]:
            return self.evict(op)
        if kind == OP["MAINT"]:
            return self.maint(op)
        raise ValueError(f"kind {kind} not modelled")

    def match(self, state, addr):
        for index, way in enumerate(state.ways):
            if way.resident() and way.tag == addr_tag(addr):
                return index
        return None

    def read(self, op):
        addr = op["addr"]
        state = self.state(addr_set(addr))
        way_index = self.match(state, addr)
        if way_index is not None and state.ways[way_index].lines[addr_line(addr)].valid:
            way = state.ways[way_index]
            line = way.lines[addr_line(addr)]
            way.rrpv = 0
            access = dict(write=0, start=line.start, size=line.size, dst=DST["R"], dst_idx=op["rslot"])
            return Outcome(RES["HIT"], size=line.size, access=access)
        index = self.mshr_of(addr)
        if index is not None:
            if self.mshrs[index][1] >= MSHR_TARGETS:
                return Outcome(RES["REPLAY"], RSN["MSHR_BUSY"], mshr_idx=index)
            self.mshrs[index][1] += 1
            return Outcome(RES["MISS"], mshr_idx=index)
        index = self.mshr_free_index()
        if index is None:
            return Outcome(RES["REPLAY"], RSN["MSHR_FULL"])
        self.mshrs[index] = [addr, 1]
        return Outcome(RES["MISS"], mshr_idx=index)

    def rrip_victim(self, state, candidates):
        top = max(state.ways[index].rrpv for index in candidates)
        victim = min(index for index in candidates if state.ways[index].rrpv == top)
        return victim, RRPV_MAX - top

    def write(self, op, dirty, check_mshr, install=False):
        addr, size = op["addr"], op["size"]
        state = self.state(addr_set(addr))
        if check_mshr:
            index = self.mshr_of(addr)
            if index is not None:
                return Outcome(RES["REPLAY"], RSN["MSHR_BUSY"], mshr_idx=index)
        line_index = addr_line(addr)
        way_index = self.match(state, addr)
        victim_index = None
        age = 0
        fit_free = state.free
        keep_start = None
        if way_index is not None:
            line = state.ways[way_index].lines[line_index]
            if line.valid:
                fit_free |= run_mask(line.start, line.size)
                if size <= line.size:
                    keep_start = line.start
        else:
            free_ways = [index for index, way in enumerate(state.ways) if not way.resident()]
            if free_ways:
                way_index = free_ways[0]
            else:
                victim_index, age = self.rrip_victim(state, range(WAYS))
                way_index = victim_index
                fit_free |= state.ways[victim_index].runs()

        start = keep_start if keep_start is not None else first_fit(fit_free, size)
        if start is None:
            if self.engine_idle:
                return Outcome(RES["ENGINE"], handoff=True)
            return Outcome(RES["REPLAY"], RSN["ENGINE_BUSY"])

        victims = []
        if victim_index is not None:
            victim = state.ways[victim_index]
            for sub, line in enumerate(victim.lines):
                if line.valid and line.dirty:
                    line_addr = make_addr(victim.tag, addr_set(addr), sub)
                    victims.append((line_addr, line.start, line.size, install and not victims))
            for way in state.ways:
                if way.resident():
                    way.rrpv += age

        way = state.ways[way_index]
        new_sblock = way_index is not None and (victim_index is not None or not way.resident())
        if new_sblock:
            way.tag = addr_tag(addr)
            way.rrpv = RRPV_INSERT
            way.lines = [Line() for _ in range(SB_LINES)]
        else:
            way.rrpv = 0
        way.lines[line_index] = Line(True, dirty, start, size)
        state.free = fit_free & ~run_mask(start, size)

        access = None
        if size:
            access = dict(write=1, start=start, size=size, dst=DST["NONE"], data=op["data"])
        return Outcome(RES["DONE"], access=access, victims=victims,
                       resv_return=install and not victims)

    @staticmethod
    def dirty_lines(way, set_index):
        return [(make_addr(way.tag, set_index, sub), line.start, line.size, False)
                for sub, line in enumerate(way.lines) if line.valid and line.dirty]

    def evict(self, op):
        """Free space in the set of op's address without touching op's own super-block."""
        addr = op["addr"]
        set_index = addr_set(addr)
        state = self.state(set_index)
        own = self.match(state, addr)
        candidates = [index for index, way in enumerate(state.ways)
                      if way.resident() and index != own]
        if not candidates:
            return Outcome(RES["DONE"])
        sized = [index for index in candidates
                 if any(line.valid and line.size for line in state.ways[index].lines)]
        if op.get("evict_mode", EVICT_MODE["LINE"]) == EVICT_MODE["LINE"] and sized:
            way_index, _ = self.rrip_victim(state, sized)
            way = state.ways[way_index]
            sub = min(index for index, line in enumerate(way.lines) if line.valid and line.size)
            line = way.lines[sub]
            victims = []
            if line.dirty:
                victims.append((make_addr(way.tag, set_index, sub), line.start, line.size, False))
            state.free |= run_mask(line.start, line.size)
            way.lines[sub] = Line()
            return Outcome(RES["DONE"], victims=victims)
        way_index, age = self.rrip_victim(state, candidates)
        way = state.ways[way_index]
        victims = self.dirty_lines(way, set_index)
        state.free |= way.runs()
        for index in candidates:
            state.ways[index].rrpv += age
        way.lines = [Line() for _ in range(SB_LINES)]
        return Outcome(RES["DONE"], victims=victims)

    def maint(self, op):
        """Clean or flush one way of the set, writing back its dirty lines."""
        set_index = addr_set(op["addr"])
        way = self.state(set_index).ways[op["way"]]
        if not way.resident():
            return Outcome(RES["DONE"])
        victims = self.dirty_lines(way, set_index)
        if op.get("flush", 0):
            self.state(set_index).free |= way.runs()
            way.lines = [Line() for _ in range(SB_LINES)]
        else:
            for line in way.lines:
                line.dirty = False
        return Outcome(RES["DONE"], victims=victims)

    # SET STATE IN THE RESOLUTION FORMAT
    def packed_state(self, set_index):
        state = self.state(set_index)
        tags = 0
        for index in reversed(range(WAYS)):
            way = state.ways[index]
            word = way.tag
            word = (word << 2) | way.rrpv
            for line in reversed(way.lines):
                word = (word << 11) | (int(line.valid) << 10) | (int(line.dirty) << 9) \
                    | (line.start << 3) | line.size
            tags = (tags << 68) | word
        return tags, state.free
