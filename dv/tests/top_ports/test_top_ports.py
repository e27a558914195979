"""Behaviour at the output ports: R under back-pressure, hit timing, READY, write-back W, APB and compaction."""

import itertools
import random

import cocotb
from cocotb.triggers import RisingEdge

import cover_points
from coo_model.axi import FIXED, INCR, WRAP, supported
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
REQUEST_LIMIT = 64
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


# SLAVE READY
def acceptance(watch):
    return {name: channel.snapshot() for name, channel in watch.requests.items()}


def acceptance_since(watch, before):
    now = acceptance(watch)
    return {name: tuple(a - b for a, b in zip(now[name], before[name])) for name in now}


@cocotb.test()
async def test_slave_ready_full_rate(dut):
    """AR, AW and W offered at full rate, with the slice free, then full, then held full.

    Every accepted request must get exactly one response with the model's data, whatever READY did.
    """
    env, watch, rng = await start(dut)
    lines = [address(0x300, set_index, line) for set_index in range(400, 416) for line in range(4)]
    await warm(env, lines, [mixed_line(rng) for _ in lines])

    # One request per cycle with hits
    before = acceptance(watch)
    requests = []
    first = env.cycle + 4
    for index in range(900):
        line = rng.choice(lines)
        identifier = rng.randrange(16)
        delay = first - env.cycle + index
        if index % 3 == 2:
            requests.append(env.write_line(line, mixed_line(rng), identifier, delay=delay))
        else:
            requests.append(env.read(line + 32 * rng.randrange(2), identifier, length=0, delay=delay))
    await env.wait(requests)
    handshakes = sorted(request.handshake_cycle for request in requests)
    rate = len(requests) / (handshakes[-1] - handshakes[0] + 1)
    env.result("accepted_requests_per_cycle", f"{rate:.3f}", "requests/cycle")
    if rate < ACCEPT_SHARE:
        env.error(f"{rate:.3f} requests accepted per cycle with hits, expected one")
    for name, (offered, taken, refused) in acceptance_since(watch, before).items():
        env.log.info("free slice, %s: %d cycles offered, %d taken, %d refused", name, offered, taken, refused)
    await env.cycles(30)

    # Both request channels every cycle, with misses and R and B back-pressure, so the slice fills
    fresh = [address(0x310 + index // 64, 400 + index % 16, index // 16 % 4) for index in range(128)]
    for line in fresh:
        env.preload(line, mixed_line(rng))
    env.set_upstream_pauses(0.6, 6, channels=("r", "b"))
    before = acceptance(watch)
    requests = []
    for index in range(400):
        requests.append(issue_read(env, rng, rng.choice(lines + fresh), rng.randrange(8), delay=index))
        requests.append(issue_write(env, rng, rng.choice(lines + fresh), rng.randrange(8), delay=index))
    await env.wait(requests)
    env.set_upstream_pauses(0.0, channels=("r", "b"))
    saturated = acceptance_since(watch, before)
    for name, (offered, taken, refused) in saturated.items():
        env.result(f"refused_cycles_saturated_{name}", refused, "cycles")
    if not saturated["ar"][2] or not saturated["aw"][2]:
        env.error(f"the slice never refused a request while it was driven full: {saturated}")
    await env.cycles(30)

    # RREADY and BREADY held low while requests keep coming, then released
    for hold in (300, 120):
        env.upstream.pause["r"] = held_then_free(hold)
        env.upstream.pause["b"] = held_then_free(hold)
        before = acceptance(watch)
        start_cycle = env.cycle
        requests = []
        for index in range(120):
            requests.append(issue_read(env, rng, rng.choice(lines + fresh), rng.randrange(64), delay=index))
            requests.append(issue_write(env, rng, rng.choice(lines), rng.randrange(64), delay=index))
        await env.cycles(hold - 5)
        held = acceptance_since(watch, before)
        # An unsupported read is answered without a table entry, so only supported requests count.
        taken = sum(request.handshake_cycle is not None and supported(request.request) for request in requests)
        env.result(f"supported_requests_taken_with_responses_held_{hold}", taken, "requests")
        if taken != REQUEST_LIMIT:
            env.error(f"with R and B held the slice took {taken} supported requests, expected {REQUEST_LIMIT}")
        env.result(f"accepted_with_responses_held_{hold}",
                   f"ar {held['ar'][1]} aw {held['aw'][1]} w {held['w'][1]}", "handshakes")
        if not held["ar"][2] or not held["aw"][2]:
            env.error(f"with R and B held for {hold} cycles from cycle {start_cycle} the slice kept accepting"
                      f" requests: {held}")
        await env.wait(requests)
        env.upstream.pause["r"] = NEVER
        env.upstream.pause["b"] = NEVER
        await env.cycles(30)

    await env.read_back(lines + fresh)
    await finish(env, watch)


# WRITE-BACK W CHANNEL
def throttle_writebacks(env, name):
    channel = env.ram.write_if.w_channel
    if name == "held":
        env.hold_downstream(["w"])
    elif name == "toggle":
        channel.set_pause_generator(itertools.cycle((True, False)))
    elif name == "toggle_inverse":
        channel.set_pause_generator(itertools.cycle((False, True)))
    else:
        env.set_downstream_pauses(0.6, 5, channels=("w",))


async def release_after(env, cycles):
    await env.cycles(cycles)
    env.hold_downstream(["w"], held=False)


@cocotb.test()
async def test_writeback_w_throttled(dut):
    """Dirty super-blocks are evicted and flushed while WREADY is held low, toggles or pauses at random.

    The W watcher checks that WVALID, WDATA, WSTRB and WLAST hold until WREADY, and every write-back's
    two beats must equal the model's line, which no test write touches again once it is written.
    """
    env, watch, rng = await start(dut, watchdog=6000)
    sets = [500, 501, 564, 628]
    written = []
    stalls = {}
    for round_, name in enumerate(("held", "toggle", "toggle_inverse", "random")):
        before = watch.master_w.stalls
        throttle_writebacks(env, name)
        if name == "held":
            cocotb.start_soon(release_after(env, 600))
        requests = []
        for index in range(96):
            sblock, set_index = divmod(index, len(sets))
            line = address(0x400 + 12 * round_ + sblock // 2, sets[set_index], sblock % 2 * 2 + round_ % 2)
            data = rng.choice((random_line, compressible_line, mixed_line))(rng)
            written.append(line)
            watch.writebacks.checked.add(line)
            requests.append(env.write_line(line, data, identifier=rng.randrange(8), delay=index))
            if index % 4 == 3:
                requests.append(env.read(rng.choice(written), identifier=8 + rng.randrange(4), delay=index))
        await env.wait(requests)
        if name == "held":
            while env.downstream.w_pending or env.downstream.writebacks:
                await env.cycles(1)
        env.set_downstream_pauses(0.0, channels=("w",))
        stalls[name] = watch.master_w.stalls - before
        await env.cycles(30)

    env.set_downstream_pauses(0.5, 3, channels=("w",))
    for set_index in sets:
        await env.maint_set(set_index, flush=True)
    await env.drain()
    env.set_downstream_pauses(0.0, channels=("w",))
    await env.cycles(30)
    stalls["flush"] = watch.master_w.stalls - sum(stalls.values())

    for name, count in stalls.items():
        env.result(f"writeback_w_stalled_cycles_{name}", count, "cycles")
        if count == 0:
            env.error(f"WREADY pattern {name} never stalled a write-back beat")
    env.result("writebacks_compared", watch.writebacks.compared, "write-backs")
    for line in written:
        if env.memory_line(line) != env.model.line(line):
            env.error(f"memory holds {env.memory_line(line).hex()} for {line:#x} after its set was flushed,"
                      f" expected {env.model.line(line).hex()}")
    if watch.writebacks.compared < len(set(written)):
        env.error(f"{watch.writebacks.compared} write-backs for {len(set(written))} written lines")
    env.model.forget_residency(written)
    await env.read_back(written)
    await finish(env, watch)
