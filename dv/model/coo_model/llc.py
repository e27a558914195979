"""Request-level model of the slice as seen at its upstream port."""

from .axi import BEAT_BYTES, LINE_BYTES, LINE_MASK, OKAY, SLVERR, Burst, beat_halves, supported
from .compression import compress, line_class
from .memory import LineMemory

FULL_STROBES = (1 << BEAT_BYTES) - 1


class NotModeled(Exception):
    pass


def full_line_write(request: Burst, strobes):
    """True when the strobes of a supported write cover all 64 bytes of its line."""
    covered = 0
    for half, strobe in zip(beat_halves(request), strobes):
        covered |= strobe << (BEAT_BYTES * half)
    return covered == (1 << LINE_BYTES) - 1


class LlcModel:
    """Memory contents as seen through the slice.

    Every request takes effect at its address handshake, in handshake order, with an AR ordered
    ahead of an AW accepted in the same cycle. The caller keeps that order.

    The model does not follow residency. A line counts as stored by its first read or by any write,
    and a test that evicts or flushes lines calls forget_residency for them.
    """

    def __init__(self, compression=True, fill_fails=None, fill_error_resp=None):
        self.memory = LineMemory()
        self.compression = compression  # COMP_EN, which resets to 1
        self.fill_fails = fill_fails or (lambda line: False)
        self.fill_error_resp = fill_error_resp or (lambda line: SLVERR)  # SLVERR or DECERR of a failing fill
        self.full_written = set()
        self.stored_compressed = {}  # line -> COMP_EN when the line was last stored

    # CONTENTS
    def preload(self, addr, data: bytes):
        self.memory.set_line(addr, data)

    def line(self, addr) -> bytes:
        return self.memory.line(addr)

    def stored_size(self, addr):
        """Segments of the line as last stored: its current data under the COMP_EN of that store."""
        line = addr & LINE_MASK
        enabled = self.stored_compressed.get(line, self.compression)
        return compress(self.memory.line(line), enabled)[0]

    def store(self, addr):
        """Record that the line was stored again (a fill or a write) under the current COMP_EN."""
        self.stored_compressed[addr & LINE_MASK] = self.compression

    def forget_residency(self, lines=None):
        """Lines that left the cache, so that their next fill stores them again."""
        if lines is None:
            self.stored_compressed.clear()
        for line in lines or ():
            self.stored_compressed.pop(line & LINE_MASK, None)

    def hit_class(self, addr):
        return line_class(self.stored_size(addr))

    def _fill_error(self, line):
        if not self.fill_fails(line):
            return False
        if line in self.full_written:
            raise NotModeled(f"line {line:#x} was written whole and its write-back will fail")
        return True

    # REQUESTS
    def read(self, request: Burst):
        """Expected (data, response) per beat. Data None is not checked."""
        if not supported(request):
            return [(0, SLVERR)] * request.beats
        if self._fill_error(request.line):
            return [(None, self.fill_error_resp(request.line))] * request.beats
        self.stored_compressed.setdefault(request.line, self.compression)
        return [(self.memory.half(request.addr, half), OKAY) for half in beat_halves(request)]

    def write(self, request: Burst, beats):
        """Apply a write given as (data, strobes) per beat and return its expected BRESP."""
        if len(beats) != request.beats:
            raise ValueError("one (data, strobes) pair per beat")
        if not supported(request):
            return SLVERR
        strobes = [strobe for _, strobe in beats]
        full = full_line_write(request, strobes)
        if self.fill_fails(request.line):
            if full:
                self.full_written.add(request.line)
                raise NotModeled(f"full-line write to {request.line:#x}, whose write-back will fail")
            return SLVERR
        for half, (data, strobe) in zip(beat_halves(request), beats):
            self.memory.merge(request.addr & LINE_MASK, BEAT_BYTES * half,
                              data.to_bytes(BEAT_BYTES, "little"), strobe)
        self.store(request.line)
        return OKAY

    def lose(self, addr, data: bytes):
        """A failed write-back leaves memory's older data as the truth of the line."""
        self.memory.set_line(addr, data)
        self.stored_compressed.pop(addr & LINE_MASK, None)

    def reset(self):
        """A reset of the slice loses every dirty line, so the truth becomes the memory behind it."""
        self.memory.clear()
        self.full_written.clear()
        self.stored_compressed.clear()
        self.compression = True


class FailingWritebackLine:
    """A line whose every write-back fails, so the slice may lose its dirty data at any eviction.

    Each loss brings back memory's data, and the writes after it merge on top, so whatever the
    evictions, the line always holds memory's data merged with a suffix of its writes.
    """

    def __init__(self, addr, memory_data: bytes):
        self.addr = addr & LINE_MASK
        self.memory_data = bytes(memory_data)
        self.writes = []  # (request, beats) of supported writes in handshake order

    def write(self, request: Burst, beats):
        if supported(request):
            self.writes.append((request, list(beats)))

    def contents(self, first, count):
        """Memory's data with writes[first:count] merged."""
        line = LineMemory()
        line.set_line(self.addr, self.memory_data)
        for request, beats in self.writes[first:count]:
            for half, (data, strobe) in zip(beat_halves(request), beats):
                line.merge(self.addr, BEAT_BYTES * half, data.to_bytes(BEAT_BYTES, "little"), strobe)
        return line.line(self.addr)

    def read_matches(self, request: Burst, data, count, lost):
        """Suffix start that explains the read's beats, or None.

        count is the number of writes ordered before the read, and lost tells whether a write-back of
        the line has failed before the read completed. Without a loss every write must be present.
        """
        halves = beat_halves(request)
        for first in range(count + 1 if lost else 1):
            line = self.contents(first, count)
            if all(value == int.from_bytes(line[32 * half:32 * half + 32], "little")
                   for half, value in zip(halves, data)):
                return first
        return None
