"""Compression corner cases: zero transitions, every encoding, growing and shrinking lines, full sets."""

import random

import cocotb

import cover_points
from coo_model.compression import ORDER, compress, encoding_name
from llc_env import LlcEnv
from traffic import FULL_STROBES, address, compressible_line, issue_random, random_line, sblock_lines


async def start(dut, **options):
    env = await LlcEnv.create(dut, **options)
    return env, random.Random(env.rng.random())


async def finish(env):
    await env.drain()
    env.check()
    cover_points.export()


def pack(values, width):
    return b"".join((value & (1 << 8 * width) - 1).to_bytes(width, "little") for value in values)


def encoding_example(rng, name):
    """Random contents whose chosen encoding is the named one."""
    while True:
        if name == "ZERO":
            data = bytes(64)
        elif name == "REP8":
            data = rng.getrandbits(64).to_bytes(8, "little") * 8
        elif name == "RAW":
            data = random_line(rng)
        else:
            k, d = int(name[1]), int(name[3])
            base = rng.getrandbits(8 * k - 1) | 1 << (8 * k - 2)
            span = 1 << (8 * d - 1)
            values = [base] + [base + rng.randrange(-span, span) if rng.random() < 0.6
                               else rng.randrange(-span, span) for _ in range(64 // k - 1)]
            data = pack(values, k)
        if encoding_name(data) == name:
            return data


def with_bytes(data, offset, chunk):
    line = bytearray(data)
    line[offset:offset + len(chunk)] = chunk
    return bytes(line)


async def write_partial_bytes(env, line, offset, chunk, identifier=0):
    """Single-beat write of the bytes at offset within one 32-byte half."""
    half = offset // 32
    lane = offset % 32
    data = int.from_bytes(bytes(lane) + chunk + bytes(32 - lane - len(chunk)), "little")
    strobes = ((1 << len(chunk)) - 1) << lane
    write = env.write(line + 32 * half, [(data, strobes)], identifier, length=0)
    await env.wait([write])


async def expect_segments(env, lines, when):
    await env.cycles(30)
    expected_lines, expected_segments = env.occupancy(lines)
    for name, expected in (("CNT_LINES", expected_lines), ("CNT_SEGS", expected_segments)):
        value = await env.reg_read(name)
        if value != expected:
            env.error(f"{name} reads {value} {when}, expected {expected}")


# ZERO LINES
@cocotb.test()
async def test_zero_line_transitions(dut):
    env, rng = await start(dut)
    lines = [address(0x10, 20 + index) for index in range(4)]
    for line in lines:
        env.preload(line, random_line(rng))
    await env.read_back(lines)

    # Full-line write to zeros, then a zero line made nonzero by a full-line write.
    await env.wait([env.write_line(lines[0], bytes(64))])
    await env.read_back(lines[:1])
    await env.wait([env.write_line(lines[0], compressible_line(rng))])
    await env.read_back(lines[:1])

    # Partial writes that clear the last nonzero bytes, then set one byte again.
    await env.wait([env.write_line(lines[1], with_bytes(bytes(64), 40, b"\x11\x22\x33"))])
    await write_partial_bytes(env, lines[1], 40, bytes(3))
    await env.read_back(lines[1:2])
    await write_partial_bytes(env, lines[1], 63, b"\x80")
    await env.read_back(lines[1:2])

    # Both halves zeroed by two beats of one burst with every strobe set, on a raw line.
    await env.wait([env.write(lines[2], [(0, FULL_STROBES), (0, FULL_STROBES)])])
    await env.read_back(lines[2:3])
    await write_partial_bytes(env, lines[2], 5, b"\x01")
    await env.read_back(lines[2:3])

    # A zero line that misses, turned nonzero by a partial write.
    absent = address(0x11, 23)
    env.preload(absent, bytes(64))
    await write_partial_bytes(env, absent, 17, b"\xFE\xFF")
    lines.append(absent)
    await env.read_back(lines)
    await expect_segments(env, lines, "after the zero-line writes")
    await finish(env)


# ENCODINGS
@cocotb.test()
async def test_every_encoding_round_trip(dut):
    env, rng = await start(dut)
    lines = []
    for index, name in enumerate(ORDER):
        written = address(0x20 + index, 40 + index)
        filled = address(0x30 + index, 40 + index)
        env.preload(filled, encoding_example(rng, name))
        lines += [written, filled]
        await env.wait([env.write_line(written, encoding_example(rng, name), identifier=index)])
    await env.read_back(lines)
    await env.read_back(lines, identifier=9)
    for name in ORDER:
        count = sum(encoding_name(env.model.line(line)) == name for line in lines)
        if count != 2:
            env.error(f"{count} lines use {name}, expected 2")
    await expect_segments(env, lines, "after one line of each encoding")
    await finish(env)


# GROWING AND SHRINKING
@cocotb.test()
async def test_partial_grow_and_shrink(dut):
    env, rng = await start(dut)
    line = address(0x40, 60, 2)
    neighbours = [address(0x41 + index, 60, index % 4) for index in range(6)]
    start_data = encoding_example(rng, "REP8")
    env.preload(line, start_data)
    for neighbour in neighbours:
        env.preload(neighbour, compressible_line(rng))
    await env.read_back([line] + neighbours)

    # Small changes to one 8-byte element move the line through sizes 2, 3 and 4.
    element = int.from_bytes(start_data[:8], "little")
    steps = [(8, (element + 5) % (1 << 64)), (16, (element + 100000) % (1 << 64)), (24, rng.getrandbits(64))]
    sizes = []
    for offset, value in steps:
        await write_partial_bytes(env, line, offset, value.to_bytes(8, "little"), identifier=1)
        sizes.append(compress(env.model.line(line))[0])
        await env.read_back([line] + neighbours)
        await expect_segments(env, [line] + neighbours, f"after growing to {sizes[-1]} segments")
    for offset, _ in reversed(steps):
        await write_partial_bytes(env, line, offset, start_data[:8], identifier=2)
        sizes.append(compress(env.model.line(line))[0])
        await env.read_back([line] + neighbours)
        await expect_segments(env, [line] + neighbours, f"after shrinking to {sizes[-1]} segments")
    env.log.info("sizes of the line: %s", sizes)
    if sizes != [2, 3, 4, 3, 2, 1]:
        env.error(f"the steps gave sizes {sizes}, expected 2, 3, 4, 3, 2, 1")
    await finish(env)


@cocotb.test()
async def test_grow_in_fragmented_set_dirty_victims(dut):
    env, rng = await start(dut, watchdog=6000)
    set_index = 70
    # Eight super-blocks of dirty lines of 1 to 3 segments fill the set's tags and fragment it.
    lines = [line for tag in range(0x50, 0x58) for line in sblock_lines(tag, set_index)]
    writes = []
    for index, line in enumerate(lines):
        size = (1, 2, 3, 1)[index % 4]
        data = encoding_example(rng, ("REP8", "B8D1", "B8D4", "REP8")[index % 4])
        writes.append(env.write_line(line, data, identifier=index % 4))
        assert compress(data)[0] == size
    await env.wait(writes)

    # Strobed partial writes grow single-segment lines to four.
    for line in lines[::8]:
        await write_partial_bytes(env, line, 8, random_line(rng)[:24], identifier=5)
        await write_partial_bytes(env, line, 40, random_line(rng)[:16], identifier=5)
        if compress(env.model.line(line))[0] != 4:
            env.error(f"line {line:#x} did not grow to four segments in the model")
    env.model.forget_residency()
    await env.read_back(lines)
    await finish(env)


# EVICTION AND REUSE WITH COMPRESSED LINES
@cocotb.test()
async def test_r2_misses_to_growing_set_compressed(dut):
    env, rng = await start(dut)
    set_index = 710
    touched = []
    for count in range(1, 41):
        tag = 0x100 + count
        for line in sblock_lines(tag, set_index):
            env.preload(line, compressible_line(rng))
        touched += sblock_lines(tag, set_index)
        requests = [issue_random(env, rng, touched, list(range(4)), write_share=0.5, full_share=0.5)
                    for _ in range(6)]
        requests.append(env.read(touched[-4 + count % 4], identifier=count % 4))
        await env.wait(requests)
    await env.read_back(touched)
    await finish(env)


@cocotb.test()
async def test_evict_dirty_sblock_sibling_hit_compressed(dut):
    env, rng = await start(dut)
    touched = []
    for gap in range(-4, 5):
        set_index = 960 + gap
        victim, *others = [0x200 + 8 * (gap + 4) + index for index in range(8)]
        for tag in [victim] + others:
            lines = sblock_lines(tag, set_index)
            await env.wait([env.write_line(line, compressible_line(rng), identifier=1) for line in lines])
            touched += lines
        await env.read_back([line for tag in others for line in sblock_lines(tag, set_index)])

        # Eight super-blocks fill the tags, so the miss evicts the oldest one.
        newcomer = address(0x300 + gap + 4, set_index, 0)
        env.preload(newcomer, compressible_line(rng))
        sibling = address(victim, set_index, 1 + (gap + 4) % 3)
        miss = env.read(newcomer, identifier=1, delay=max(0, -gap))
        hit = env.read(sibling, identifier=2, delay=max(0, gap))
        await env.wait([miss, hit])
        touched.append(newcomer)
        env.model.forget_residency()
        await env.read_back(touched)
    await finish(env)
