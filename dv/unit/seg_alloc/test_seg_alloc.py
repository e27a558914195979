"""Segment allocator against a plain first-fit search."""

import random

import cocotb
from cocotb.triggers import Timer

MAX_RUN = 4


def first_fit(free_map, size, segs):
    """Lowest start of `size` free segments without wrapping, or None."""
    if size == 0:
        return 0
    for start in range(segs - size + 1):
        if all((free_map >> (start + k)) & 1 for k in range(size)):
            return start
    return None


class Port:
    def __init__(self, dut, segs):
        self.segs = segs
        self.free_map = getattr(dut, f"free_map_{segs}")
        self.size = getattr(dut, f"size_{segs}")
        self.found = getattr(dut, f"found_{segs}")
        self.start = getattr(dut, f"start_{segs}")
        self.checked = 0

    async def check(self, free_map, size):
        self.free_map.value = free_map
        self.size.value = size
        await Timer(1, unit="ns")
        expected = first_fit(free_map, size, self.segs)
        found = int(self.found.value)
        assert found == int(expected is not None), (
            f"SEGS {self.segs} map {free_map:#x} size {size}: found {found}, expected start {expected}"
        )
        if expected is not None:
            start = int(self.start.value)
            assert start == expected, f"SEGS {self.segs} map {free_map:#x} size {size}: start {start}, expected {expected}"
        self.checked += 1


def edge_maps(segs):
    full = (1 << segs) - 1
    maps = [0, full]
    for length in range(1, MAX_RUN + 2):
        run = (1 << length) - 1
        for position in range(segs - length + 1):
            maps.append(run << position)
            maps.append(full & ~(run << position))
    for position in range(segs):
        maps.append(1 << position)
        maps.append(full & ~(1 << position))
    # Free segments at both ends must not join across the wrap.
    for low in range(1, MAX_RUN):
        for high in range(1, MAX_RUN):
            maps.append(((1 << low) - 1) | (((1 << high) - 1) << (segs - high)))
    for period in range(2, 6):
        pattern = 0
        for seg in range(segs):
            if seg % period:
                pattern |= 1 << seg
        maps.append(pattern)
        maps.append(full & ~pattern)
    return maps


@cocotb.test()
async def test_exhaustive_8(dut):
    """Every free map and size at 8 segments."""
    port = Port(dut, 8)
    for free_map in range(1 << 8):
        for size in range(MAX_RUN + 1):
            await port.check(free_map, size)
    dut._log.info("%d cases checked", port.checked)


@cocotb.test()
async def test_edges_64(dut):
    """Empty, full, single runs and holes at every position, wrap candidates and periodic maps at 64 segments."""
    port = Port(dut, 64)
    for free_map in edge_maps(64):
        for size in range(MAX_RUN + 1):
            await port.check(free_map, size)
    dut._log.info("%d cases checked", port.checked)


@cocotb.test()
async def test_random_64(dut):
    """Random maps of every density at 64 segments."""
    rng = random.Random(cocotb.RANDOM_SEED)
    port = Port(dut, 64)
    for _ in range(20000):
        density = rng.choice((0.1, 0.3, 0.5, 0.7, 0.9, 0.97))
        free_map = 0
        for seg in range(64):
            if rng.random() < density:
                free_map |= 1 << seg
        await port.check(free_map, rng.randint(0, MAX_RUN))
    dut._log.info("%d cases checked", port.checked)
