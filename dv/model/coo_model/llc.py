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
    """

    def __init__(self, compression=False, fill_fails=None):
        self.memory = LineMemory()
        self.compression = compression
        self.fill_fails = fill_fails or (lambda line: False)
        self.full_written = set()

    # CONTENTS
    def preload(self, addr, data: bytes):
        self.memory.set_line(addr, data)

    def line(self, addr) -> bytes:
        return self.memory.line(addr)

    def stored_size(self, addr):
        return compress(self.memory.line(addr), self.compression)[0]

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
            return [(None, SLVERR)] * request.beats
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
        return OKAY

    def reset(self):
        """A reset of the slice loses every dirty line, so the truth becomes the memory behind it."""
        self.memory.clear()
        self.full_written.clear()
