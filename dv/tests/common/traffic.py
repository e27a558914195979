"""Addresses, line contents and random traffic for the top-level tests."""

import os

from coo_model.axi import FULL_BEAT_SIZE, INCR, WRAP, Burst, lane_strobes

# A suite built at reduced size exports the define's value, COO_SET_W.
SET_W = int(os.environ.get("COO_SET_W", 10))
SET_SHIFT = 8
TAG_SHIFT = SET_SHIFT + SET_W
SETS = 1 << SET_W
LINES_PER_SBLOCK = 4
ERROR_BASE = 1 << 39  # the downstream memory answers SLVERR from here up
WRITEBACK_ERROR_BASE = 1 << 38  # write-backs from here up get SLVERR, fills only from ERROR_BASE up
DECERR_FLAG = 1 << 37  # with this bit a failing fill or write-back gets DECERR instead of SLVERR
FULL_STROBES = (1 << 32) - 1


def address(tag, set_index, line=0, offset=0):
    return tag << TAG_SHIFT | set_index << SET_SHIFT | line << 6 | offset


def sblock_lines(tag, set_index):
    return [address(tag, set_index, line) for line in range(LINES_PER_SBLOCK)]


# LINE CONTENTS
def random_line(rng):
    return bytes(rng.getrandbits(8) for _ in range(64))


def small_integer_line(rng):
    return b"".join((rng.randint(-100, 100) & 0xFFFFFFFF).to_bytes(4, "little") for _ in range(16))


def pointer_line(rng, base=None):
    base = rng.randrange(1 << 35) * 4096 if base is None else base
    return b"".join((base + 8 * rng.randint(0, 15)).to_bytes(8, "little") for _ in range(8))


def compressible_line(rng):
    """Contents that every encoding but RAW may take."""
    kind = rng.randrange(4)
    if kind == 0:
        return bytes(64)
    if kind == 1:
        return rng.getrandbits(64).to_bytes(8, "little") * 8
    if kind == 2:
        return small_integer_line(rng)
    return pointer_line(rng)


def mixed_line(rng):
    """Random, zero, repeated or base-delta friendly contents."""
    kind = rng.randrange(5)
    if kind == 0:
        return bytes(64)
    if kind == 1:
        return rng.getrandbits(64).to_bytes(8, "little") * 8
    if kind == 2:
        return small_integer_line(rng)
    if kind == 3:
        return pointer_line(rng)
    return random_line(rng)


def half(data, index):
    return int.from_bytes(data[32 * index:32 * index + 32], "little")


# REQUEST SHAPES
def random_read_shape(rng, line_addr):
    """A supported read of the line: (addr, len, size, burst)."""
    choice = rng.randrange(6)
    if choice == 0:
        return line_addr, 1, FULL_BEAT_SIZE, INCR
    if choice == 1:
        return line_addr + 32 * rng.randrange(2), 1, FULL_BEAT_SIZE, WRAP
    if choice == 2:
        return line_addr + rng.randrange(32), 1, FULL_BEAT_SIZE, INCR
    if choice == 3:
        return line_addr + rng.randrange(64), 0, FULL_BEAT_SIZE, rng.choice((INCR, WRAP))
    size = rng.randrange(FULL_BEAT_SIZE)
    return line_addr + rng.randrange(64) // (1 << size) * (1 << size), 0, size, rng.choice((INCR, WRAP))


def random_write_beats(rng, shape, density=0.7):
    """Data and legal strobes for a write of the given shape; density 1 sets every legal lane."""
    addr, length, size, burst = shape
    request = Burst(addr, length, size, burst)
    beats = []
    for beat in range(length + 1):
        legal = lane_strobes(request, beat)
        if density >= 1:
            strobes = legal
        else:
            strobes = sum(1 << lane for lane in range(32) if legal >> lane & 1 and rng.random() < density)
        beats.append((rng.getrandbits(256), strobes))
    return beats


def random_write_shape(rng, line_addr, full_share=0.4):
    if rng.random() < full_share:
        return (line_addr + 32 * rng.randrange(2), 1, FULL_BEAT_SIZE, WRAP), 1.0
    return random_read_shape(rng, line_addr), 0.7


def issue_random(env, rng, lines, identifiers, write_share=0.5, full_share=0.4, delay=0):
    """Queue one random supported request to one of the lines."""
    line_addr = rng.choice(lines)
    identifier = rng.choice(identifiers)
    if rng.random() < write_share:
        shape, density = random_write_shape(rng, line_addr, full_share)
        beats = random_write_beats(rng, shape, density)
        addr, length, size, burst = shape
        return env.write(addr, beats, identifier, length=length, size=size, burst=burst, delay=delay)
    addr, length, size, burst = random_read_shape(rng, line_addr)
    return env.read(addr, identifier, length=length, size=size, burst=burst, delay=delay)


# STREAMS
async def write_stream(env, rng, name, sets, requests, read_share=0.0, full_share=0.45, tags=11, outstanding=64,
                       side=None):
    """Full-line and strobed two-beat writes, and full-line reads if asked, to the super-blocks of the sets,
    offered back to back with 256 IDs. A draw for which side() returns True goes to it instead of to a
    request."""
    lines = [line for set_index in sets for tag in range(0x400, 0x400 + tags)
             for line in sblock_lines(tag, set_index)]
    for line in lines:
        env.preload(line, mixed_line(rng))
    issued = []
    for _ in range(requests):
        while len(env.upstream.pending) >= outstanding:
            await env.cycles(1)
        if side is not None and side():
            continue
        line = rng.choice(lines)
        identifier = rng.randrange(256)
        if read_share and rng.random() < read_share:
            issued.append(env.read(line, identifier))
        elif rng.random() < full_share:
            issued.append(env.write_line(line, mixed_line(rng), identifier))
        else:
            beats = random_write_beats(rng, (line, 1, FULL_BEAT_SIZE, INCR), density=0.5)
            issued.append(env.write(line, beats, identifier))
    await env.wait(issued)
    env.result(f"{name}_cycles", env.cycle - issued[0].submit_cycle, "cycles")
    env.result(f"{name}_longest_wait", max(t.done_cycle - t.start_cycle for t in issued), "cycles")
    return lines
