"""Upstream burst rules of the slice."""

from dataclasses import dataclass

LINE_BYTES = 64
BEAT_BYTES = 32
LINE_MASK = ~(LINE_BYTES - 1)

FIXED, INCR, WRAP, RESERVED = range(4)
OKAY, EXOKAY, SLVERR, DECERR = range(4)
RESP_NAMES = ("OKAY", "EXOKAY", "SLVERR", "DECERR")
BURST_NAMES = ("FIXED", "INCR", "WRAP", "RESERVED")
FULL_BEAT_SIZE = 5  # 32-byte beats


@dataclass(frozen=True)
class Burst:
    addr: int
    len: int = 0
    size: int = FULL_BEAT_SIZE
    burst: int = INCR

    @property
    def beats(self):
        return self.len + 1

    @property
    def line(self):
        return self.addr & LINE_MASK

    def describe(self):
        return f"{self.addr:#012x} len {self.len} size {self.size} {BURST_NAMES[self.burst]}"


def supported(request: Burst) -> bool:
    if request.burst not in (INCR, WRAP):
        return False
    if request.size == FULL_BEAT_SIZE:
        if request.len == 0:
            return True
        if request.len != 1:
            return False
        if request.burst == INCR:
            return request.addr & BEAT_BYTES == 0
        return request.addr % BEAT_BYTES == 0
    return request.size < FULL_BEAT_SIZE and request.len == 0


def beat_halves(request: Burst):
    """Half of the line (0 lower, 1 upper) carried by each beat of a supported burst."""
    first = (request.addr >> 5) & 1
    if request.len == 0:
        return [first]
    return [first, first ^ 1]


def lane_strobes(request: Burst, beat: int) -> int:
    """Strobes an AXI master may set on one beat, as a 32-bit lane mask."""
    size_bytes = 1 << request.size
    if request.len == 0 or beat == 0:
        start = request.addr % BEAT_BYTES
        end = (request.addr // size_bytes) * size_bytes % BEAT_BYTES + size_bytes
    else:
        start, end = 0, BEAT_BYTES
    return ((1 << end) - 1) & ~((1 << start) - 1)
