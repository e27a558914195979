"""Sparse byte memory holding the data every read must return."""

from .axi import LINE_BYTES, LINE_MASK


class LineMemory:
    def __init__(self):
        self.lines = {}

    def line(self, addr) -> bytes:
        return bytes(self.lines.get(addr & LINE_MASK, bytes(LINE_BYTES)))

    def set_line(self, addr, data):
        if len(data) != LINE_BYTES:
            raise ValueError("a line is 64 bytes")
        self.lines[addr & LINE_MASK] = bytearray(data)

    def merge(self, addr, offset, data: bytes, strobes: int):
        """Write the strobed bytes of data at byte offset of the line."""
        line = self.lines.setdefault(addr & LINE_MASK, bytearray(LINE_BYTES))
        for index, value in enumerate(data):
            if strobes >> index & 1:
                line[offset + index] = value

    def half(self, addr, half) -> int:
        line = self.line(addr)
        return int.from_bytes(line[32 * half:32 * half + 32], "little")

    def clear(self):
        self.lines.clear()
