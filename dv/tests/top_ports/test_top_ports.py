"""Behaviour at the output ports: R under back-pressure, hit timing, READY, write-back W, APB and compaction."""

import itertools
import random

import cocotb
from cocotb.triggers import RisingEdge

import cover_points
from coo_model.axi import FIXED, INCR, WRAP
from coo_model.compression import RAW_SIZE, compress
from coo_model.registers import COMPACT_EN, MAINT_BUSY, OFFSET, REGISTERS, maint_command
from llc_env import LlcEnv, pauses, sample
from port_watch import watch_ports
from set_layout import FragmentedSet, fragmented_plan, sized_line
from traffic import (DECERR_FLAG, ERROR_BASE, FULL_STROBES, address, compressible_line, mixed_line, random_line,
                     random_write_beats)

# The hit figures the slice reaches today, one cycle inside the specification's limits of 10 and 12.
# Tests check them exactly, so that an extra stage on the R path fails here.
RAW_HIT_CYCLES = 9
COMPRESSED_HIT_CYCLES = 11
RAW_HIT_LIMIT = 10
COMPRESSED_HIT_LIMIT = 12
ACCEPT_SHARE = 0.98
NEVER = itertools.repeat(False)


async def start(dut, **options):
    env = await LlcEnv.create(dut, **options)
    watch = watch_ports(env)
    return env, watch, random.Random(env.rng.random())


async def finish(env, watch):
    await env.drain()
    await env.cycles(20)
    watch.check_counts()
    env.check()
    cover_points.export()


def held_then_free(cycles):
    return itertools.chain(itertools.repeat(True, cycles), NEVER)


def expected_hit(env, line):
    return RAW_HIT_CYCLES if env.model.hit_class(line) == "raw" else COMPRESSED_HIT_CYCLES


def line_beats(data):
    return [(int.from_bytes(data[:32], "little"), FULL_STROBES), (int.from_bytes(data[32:], "little"), FULL_STROBES)]


async def warm(env, lines, contents):
    for line, data in zip(lines, contents):
        env.preload(line, data)
    await env.read_back(lines)
    await env.cycles(30)


def read_shape(rng, line):
    """(addr, len, size, burst) of a supported read, or an unsupported one now and then."""
    choice = rng.randrange(7)
    if choice == 0:
        return line, 1, 5, INCR
    if choice == 1:
        return line + 32, 1, 5, WRAP
    if choice == 2:
        return line, 1, 5, WRAP
    if choice == 3:
        return line + 32 * rng.randrange(2), 0, 5, INCR
    if choice == 4:
        size = rng.randrange(5)
        return line + rng.randrange(64) // (1 << size) * (1 << size), 0, size, rng.choice((INCR, WRAP))
    if choice == 5:
        return line + rng.randrange(32), 1, 5, INCR
    return line, 1, 5, FIXED


def issue_read(env, rng, line, identifier, delay=0):
    addr, length, size, burst = read_shape(rng, line)
    return env.read(addr, identifier, length=length, size=size, burst=burst, delay=delay)


def issue_write(env, rng, line, identifier, delay=0):
    """Full-line write in either beat order, or a strobed partial write."""
    choice = rng.randrange(3)
    if choice == 0:
        return env.write_line(line, mixed_line(rng), identifier, delay=delay)
    if choice == 1:
        data = mixed_line(rng)
        beats = list(reversed(line_beats(data)))
        return env.write(line + 32, beats, identifier, burst=WRAP, delay=delay)
    shape = (line + 32 * rng.randrange(2), 0, 5, INCR)
    return env.write(shape[0], random_write_beats(rng, shape), identifier, length=0, delay=delay)


# R CHANNEL
R_PATTERNS = (
    ("held", lambda rng: held_then_free(400)),
    ("toggle", lambda rng: itertools.cycle((True, False))),
    ("toggle_inverse", lambda rng: itertools.cycle((False, True))),
    ("random", lambda rng: pauses(rng, 0.5, 3)),
    ("random_long", lambda rng: pauses(rng, 0.25, 40)),
)


@cocotb.test()
async def test_r_channel_rready_patterns(dut):
    """Reads of every form complete under five RREADY patterns, each with hits, misses and failing fills.

    The R watcher checks that RVALID, RID, RDATA, RRESP and RLAST hold from RVALID until RREADY, and the
    scoreboard checks every beat's data, response, RLAST and the per-ID order.
    """
    env, watch, rng = await start(dut)
    resident = [address(0x20 + index, 10 + 3 * index, index % 4) for index in range(16)]
    contents = [bytes(64), bytes(64), random_line(rng), random_line(rng)]
    contents += [mixed_line(rng) for _ in resident[len(contents):]]
    await warm(env, resident, contents)
    failing = [ERROR_BASE | address(0x30 + index, 90 + index) for index in range(3)]
    failing += [ERROR_BASE | DECERR_FLAG | address(0x38 + index, 95 + index) for index in range(3)]

    stalls = {}
    for round_, (name, pattern) in enumerate(R_PATTERNS):
        fresh = [address(0x100 + 8 * round_ + index % 4, 120 + 5 * index + round_, index % 4) for index in range(8)]
        for line in fresh:
            env.preload(line, mixed_line(rng) if line % 3 else random_line(rng))
        writable = resident + fresh
        before = watch.r.stalls
        env.upstream.pause["r"] = pattern(rng)
        requests = []
        for index in range(60):
            identifier = rng.randrange(4)
            if index % 7 == 6:
                requests.append(issue_write(env, rng, rng.choice(writable), identifier, delay=index))
                continue
            pick = rng.random()
            line = rng.choice(failing) if pick < 0.1 else rng.choice(fresh) if pick < 0.35 else rng.choice(resident)
            requests.append(issue_read(env, rng, line, identifier, delay=index))
        await env.wait(requests)
        env.upstream.pause["r"] = NEVER
        stalls[name] = watch.r.stalls - before
        env.log.info("RREADY %s: %d cycles with RVALID waiting", name, stalls[name])
        await env.cycles(30)

    for name, count in stalls.items():
        env.result(f"r_stalled_cycles_{name}", count, "cycles")
        if count == 0:
            env.error(f"RREADY pattern {name} never stalled a valid R beat")
    if stalls["held"] < 300:
        env.error(f"RREADY held low for 400 cycles stalled a valid beat for only {stalls['held']} cycles")
    await env.read_back(resident)
    await finish(env, watch)


# HIT TIMING
def check_hit(env, read, line, when):
    expected = expected_hit(env, line)
    if read.latency != expected:
        env.error(f"{env.model.hit_class(line)} hit {read.describe()} {when} took {read.latency} cycles,"
                  f" expected {expected}")
    if read.request.len == 1 and read.done_cycle - read.first_beat_cycle != 1:
        env.error(f"{read.describe()} {when} sent its beats {read.done_cycle - read.first_beat_cycle} cycles apart")
    return read.latency


@cocotb.test()
async def test_hit_latency_exact(dut):
    """Hits with RREADY high take exactly the measured figures, alone, after an R stall and back to back."""
    env, watch, rng = await start(dut)
    raw = [address(0x200 + index, 200 + 9 * index, index % 4) for index in range(10)]
    compressed = [address(0x280 + index, 205 + 9 * index, (index + 1) % 4) for index in range(10)]
    await warm(env, raw + compressed, [random_line(rng) for _ in raw]
               + [bytes(64), bytes(64)] + [compressible_line(rng) for _ in compressed[2:]])
    for line in raw:
        if env.model.hit_class(line) != "raw":
            raise AssertionError(f"{line:#x} is not a raw line")
    for line in compressed:
        if env.model.hit_class(line) != "compressed":
            raise AssertionError(f"{line:#x} is not a compressed line")

    # Alone
    latencies = {"raw": set(), "compressed": set()}
    shapes = ((0, 1, 5, INCR), (32, 1, 5, WRAP), (0, 1, 5, WRAP), (32, 0, 5, INCR), (13, 0, 0, INCR), (40, 0, 3, WRAP))
    for index, line in enumerate(raw + compressed):
        for offset, length, size, burst in rng.sample(shapes, 3):
            read = env.read(line + offset, identifier=(index * 11 + offset) % 256, length=length, size=size,
                            burst=burst)
            await env.wait([read])
            latencies[env.model.hit_class(line)].add(check_hit(env, read, line, "alone"))
            await env.cycles(14)

    # After an R stall
    for hold in (1, 2, 5, 40):
        stalled = [env.read(line, identifier=3) for line in rng.sample(raw + compressed, 3)]
        env.upstream.pause["r"] = held_then_free(hold + 12)
        await env.wait(stalled)
        env.upstream.pause["r"] = NEVER
        for gap in (0, 1, 3):
            await env.cycles(gap)
            line = rng.choice(raw + compressed)
            read = env.read(line, identifier=4, length=rng.randrange(2))
            await env.wait([read])
            latencies[env.model.hit_class(line)].add(check_hit(env, read, line, f"after an R stall of {hold}"))
        await env.cycles(14)

    # One two-beat hit every two cycles, one class at a time
    for name, lines in (("raw", raw), ("compressed", compressed)):
        reads = [env.read(rng.choice(lines), identifier=rng.randrange(16), delay=2 + 2 * index) for index in range(80)]
        await env.wait(reads)
        for read in reads:
            if read.handshake_cycle != read.start_cycle:
                env.error(f"{read.describe()} waited {read.handshake_cycle - read.start_cycle} cycles for ARREADY")
            latencies[name].add(check_hit(env, read, read.request.line, "in a stream every two cycles"))
        starts = sorted(read.first_beat_cycle for read in reads)
        gaps = {later - earlier for earlier, later in zip(starts, starts[1:])}
        if gaps != {2}:
            env.error(f"{name} lines of the two-cycle stream started {sorted(gaps)} cycles apart, expected 2")
        await env.cycles(30)

    # Every line as fast as offered, both classes and many IDs
    reads = [env.read(rng.choice(raw + compressed), identifier=rng.randrange(16)) for _ in range(300)]
    await env.wait(reads)
    for read in reads:
        if read.done_cycle - read.first_beat_cycle != 1:
            env.error(f"{read.describe()} in the full-rate stream sent its beats"
                      f" {read.done_cycle - read.first_beat_cycle} cycles apart")
    span = max(read.done_cycle for read in reads) - min(read.first_beat_cycle for read in reads) + 1
    rate = len(reads) / (span / 2)
    env.result("hit_lines_per_two_cycles", f"{rate:.3f}", "lines")
    if rate < ACCEPT_SHARE:
        env.error(f"{rate:.3f} hit lines per two cycles, expected one")

    for name, limit in (("raw", RAW_HIT_LIMIT), ("compressed", COMPRESSED_HIT_LIMIT)):
        env.result(f"{name}_hit_cycles", ",".join(str(value) for value in sorted(latencies[name])), "cycles")
        if max(latencies[name]) > limit:
            env.error(f"{name} hits took up to {max(latencies[name])} cycles, above the limit of {limit}")
    await finish(env, watch)
