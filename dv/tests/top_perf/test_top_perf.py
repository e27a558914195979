"""Latency and throughput targets, measured at the ports with the slice otherwise idle."""

import random

import cocotb

import cover_points
from coo_model.axi import INCR, WRAP
from coo_model.compression import RAW_SIZE, compress
from llc_env import LlcEnv
from set_layout import sized_line
from traffic import FULL_STROBES, address, mixed_line, random_line

RAW_HIT_LIMIT = 10
COMPRESSED_HIT_LIMIT = 12
ACCEPT_SHARE = 0.98  # allowance for filling and draining the pipeline over a long run
STREAM_READS = 1000


async def start(dut, **options):
    env = await LlcEnv.create(dut, **options)
    return env, random.Random(env.rng.random())


async def finish(env):
    await env.drain()
    env.check()
    cover_points.export()


async def warm(env, rng, lines, contents=random_line):
    for line in lines:
        env.preload(line, contents(rng))
    await env.read_back(lines)
    await env.cycles(50)


@cocotb.test()
async def test_raw_hit_latency(dut):
    env, rng = await start(dut)
    lines = [address(0x10 + index, 20 * index + 3, index % 4) for index in range(24)]
    # Both classes must be present, zero lines included.
    contents = [bytes(64), bytes(64), random_line(rng), random_line(rng)]
    contents += [mixed_line(rng) for _ in lines[len(contents):]]
    for line, data in zip(lines, contents):
        env.preload(line, data)
    await env.read_back(lines)
    await env.cycles(50)

    latencies = {"raw": [], "compressed": []}
    shapes = [(0, 1, 5, INCR), (32, 1, 5, WRAP), (0, 1, 5, WRAP), (40, 0, 5, INCR), (13, 0, 0, INCR), (8, 0, 3, WRAP)]
    for round_ in range(3):
        for index, line in enumerate(lines):
            offset, length, size, burst = shapes[(index + round_) % len(shapes)]
            identifier = (index * 37 + round_) % 256 if round_ else 0
            read = env.read(line + offset, identifier=identifier, length=length, size=size, burst=burst)
            await env.wait([read])
            await env.cycles(20)
            latencies[env.model.hit_class(line)].append(read.latency)

    for name, limit in (("raw", RAW_HIT_LIMIT), ("compressed", COMPRESSED_HIT_LIMIT)):
        values = latencies[name]
        if not values:
            env.error(f"no {name} hit was measured")
            continue
        env.result(f"{name}_hit_latency", max(values), "cycles")
        if max(values) > limit or len(set(values)) != 1:
            env.error(f"{name} hit latencies {sorted(set(values))}, expected one value of at most {limit}")

    # A raw hit issued one cycle behind a compressed hit of the same ID returns after it.
    raw = [line for line in lines if env.model.hit_class(line) == "raw"]
    compressed = [line for line in lines if env.model.hit_class(line) == "compressed"]
    for identifier, (older, younger) in enumerate(zip(compressed, raw)):
        first = env.read(older, identifier=identifier, delay=2)
        second = env.read(younger, identifier=identifier, delay=3)
        await env.wait([first, second])
        if second.handshake_cycle - first.handshake_cycle != 1:
            env.error(f"the pair of ID {identifier} was accepted {second.handshake_cycle - first.handshake_cycle}"
                      " cycles apart instead of one")
        if second.first_beat_cycle <= first.done_cycle:
            env.error(f"raw hit of {younger:#x} returned in cycle {second.first_beat_cycle}, ahead of the older"
                      f" compressed hit of {older:#x} with ID {identifier} done in cycle {first.done_cycle}")
        await env.cycles(20)
    await finish(env)


async def offer_every_cycle(env, rng, lines, identifiers, count, distinct=False):
    """Offer one read or full-line write per cycle and measure how fast they are accepted.

    With distinct set, the lines are visited in turn, so no two requests within one pass meet on a line.
    """
    requests = []
    first = env.cycle + 4
    for index in range(count):
        line = lines[index % len(lines)] if distinct else rng.choice(lines)
        identifier = rng.choice(identifiers)
        if index % 3 == 2:
            data = random_line(rng)
            beats = [(int.from_bytes(data[:32], "little"), FULL_STROBES),
                     (int.from_bytes(data[32:], "little"), FULL_STROBES)]
            requests.append(env.write(line, beats, identifier, delay=first - env.cycle + index))
        else:
            requests.append(env.read(line + 32 * rng.randrange(2), identifier, length=0,
                                     delay=first - env.cycle + index))
    await env.wait(requests)
    for kind in ("read", "write"):
        waits = [t.handshake_cycle - t.start_cycle for t in requests if t.kind == kind]
        env.log.info("%s requests waited %d cycles for READY in all, %d at most", kind, sum(waits), max(waits))
    handshakes = [t.handshake_cycle for t in requests]
    return count / (max(handshakes) - min(handshakes) + 1)


@cocotb.test()
async def test_throughput_mixed_one_per_cycle(dut):
    env, rng = await start(dut)
    lines = [address(0x30, set_index, line) for set_index in range(100, 116) for line in range(4)]
    await warm(env, rng, lines)

    shortfalls = []
    runs = (("one_id", [5], False), ("many_ids", list(range(64)), False), ("one_id_distinct_lines", [5], True))
    for name, identifiers, distinct in runs:
        rate = await offer_every_cycle(env, rng, lines, identifiers, 3000, distinct)
        env.result(f"accepted_requests_per_cycle_{name}", f"{rate:.3f}", "requests/cycle")
        if rate < ACCEPT_SHARE:
            shortfalls.append(f"{name}: {rate:.3f} requests accepted per cycle, expected one")
        await env.cycles(50)
    for shortfall in shortfalls:
        env.error(shortfall)
    await env.read_back(lines)
    await finish(env)


@cocotb.test()
async def test_hit_every_two_cycles(dut):
    env, rng = await start(dut)
    lines = [address(0x50, set_index, line) for set_index in range(200, 216) for line in range(4)]
    await warm(env, rng, lines)

    shortfalls = []
    for name, identifiers in (("one_id", [1]), ("many_ids", list(range(16)))):
        reads = [env.read(rng.choice(lines), identifier=rng.choice(identifiers)) for _ in range(1000)]
        await env.wait(reads)
        first = min(t.first_beat_cycle for t in reads)
        last = max(t.done_cycle for t in reads)
        rate = len(reads) / ((last - first + 1) / 2)
        env.result(f"hit_lines_per_two_cycles_{name}", f"{rate:.3f}", "lines")
        if rate < ACCEPT_SHARE:
            shortfalls.append(f"{name}: {rate:.3f} lines per two cycles, expected one")
        await env.cycles(50)
    for shortfall in shortfalls:
        env.error(shortfall)
    await finish(env)


# READ STREAMS WITH ARVALID HELD
async def held_read_stream(env, rng, sizes, length):
    """Cache 16 lines of the given stored sizes and read them in turn with one ID and ARVALID held.

    Returns the reads. Their data are checked by the scoreboard.
    """
    lines = [address(0x70, 300 + 5 * index, index % 4) for index in range(16)]
    for index, line in enumerate(lines):
        size = sizes[index % len(sizes)]
        data = sized_line(rng, size)
        if compress(data)[0] != size:
            raise AssertionError(f"the contents of {line:#x} do not take {size} segments")
        env.preload(line, data)
    await env.read_back(lines)
    await env.cycles(50)
    for line in lines:
        if env.model.stored_size(line) not in sizes:
            raise AssertionError(f"{line:#x} is stored in {env.model.stored_size(line)} segments")

    first = env.cycle + 4
    reads = []
    for index in range(STREAM_READS):
        line = lines[index % len(lines)]
        offset = 32 * (index // len(lines) % 2) if length == 0 else 0
        reads.append(env.read(line + offset, identifier=3, length=length, delay=first - env.cycle))
    await env.wait(reads)
    await env.cycles(20)
    return reads


def acceptance_cycles(reads):
    """Cycles from the first AR handshake to the last, both counted."""
    handshakes = [read.handshake_cycle for read in reads]
    return max(handshakes) - min(handshakes) + 1


async def single_beat_acceptance(dut, sizes, kind):
    """1,000 single-beat hits of 16 lines of the given sizes, read in turn with one ID and ARVALID held,
    must be accepted at one per cycle."""
    env, rng = await start(dut)
    reads = await held_read_stream(env, rng, sizes, length=0)
    cycles = acceptance_cycles(reads)
    env.result(f"single_beat_{kind}_acceptance_cycles", cycles, "cycles")
    if cycles > STREAM_READS:
        env.error(f"limit missed: {STREAM_READS} single-beat {kind} hits accepted in {cycles} cycles,"
                  f" limit {STREAM_READS}")
    await finish(env)


@cocotb.test()
async def test_single_beat_compressed_acceptance(dut):
    """Lines stored in 1 to 3 segments."""
    await single_beat_acceptance(dut, (1, 2, 3), "compressed")


@cocotb.test()
async def test_single_beat_raw_acceptance(dut):
    """Raw lines."""
    await single_beat_acceptance(dut, (RAW_SIZE,), "raw")


@cocotb.test()
async def test_two_beat_compressed_bandwidth(dut):
    """The stream of test_single_beat_compressed_acceptance with full-line reads, which R limits to one
    line every two cycles, so it measures the hit bandwidth of compressed lines."""
    env, rng = await start(dut)
    reads = await held_read_stream(env, rng, (1, 2, 3), length=1)
    accepted = acceptance_cycles(reads)
    cycles = max(read.done_cycle for read in reads) - min(read.first_beat_cycle for read in reads) + 1
    env.log.info("%d full-line compressed hits accepted in %d cycles", STREAM_READS, accepted)
    env.result("two_beat_compressed_bandwidth_cycles", cycles, "cycles")
    if cycles > 2 * STREAM_READS:
        env.error(f"limit missed: {STREAM_READS} full-line compressed hits returned in {cycles} cycles,"
                  f" limit {2 * STREAM_READS}")
    await finish(env)
