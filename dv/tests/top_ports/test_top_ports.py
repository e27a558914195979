"""Behaviour at the output ports: R under back-pressure, hit timing, READY, write-back W, APB and compaction."""

import itertools
import random

import cocotb
from cocotb.triggers import RisingEdge

import cover_points
from coo_model.axi import DECERR, FIXED, INCR, RESP_NAMES, SLVERR, WRAP, supported
from coo_model.compression import RAW_SIZE
from coo_model.registers import COMPACT_EN, MAINT_BUSY, OFFSET, REGISTERS, maint_command
from llc_env import LlcEnv, pauses, sample
from port_watch import watch_ports
from set_layout import FragmentedSet, fragmented_plan, grow_write, sized_line
from traffic import (DECERR_FLAG, ERROR_BASE, FULL_STROBES, address, compressible_line, mixed_line, random_line,
                     random_read_shape, random_write_beats)

# The hit figures the slice reaches today, one cycle inside the specification's limits of 10 and 12.
# Tests check them exactly, so that an extra stage on the R path fails here.
RAW_HIT_CYCLES = 9
COMPRESSED_HIT_CYCLES = 11
RAW_HIT_LIMIT = 10
COMPRESSED_HIT_LIMIT = 12
ACCEPT_SHARE = 0.98
REQUEST_LIMIT = 64
NEVER = itertools.repeat(False)
ALWAYS = itertools.repeat(True)
GROW_DELAY = 12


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


def issue_read(env, rng, line, identifier, delay=0, shape=read_shape):
    addr, length, size, burst = shape(rng, line)
    return env.read(addr, identifier, length=length, size=size, burst=burst, delay=delay)


def issue_write(env, rng, line, identifier, delay=0, kind=None):
    """Full-line write in either beat order, or a strobed write of one half; drawn when kind is None."""
    if kind is None:
        kind = ("full", "full_wrap", "half")[rng.randrange(3)]
    if kind == "full":
        return env.write_line(line, mixed_line(rng), identifier, delay=delay)
    if kind == "full_wrap":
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
    ("bursts", lambda rng: itertools.cycle((True,) * 7 + (False,) * 2)),
)


@cocotb.test()
async def test_r_channel_rready_patterns(dut):
    """Reads of every form complete under six RREADY patterns, each with hits, misses and failing fills.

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
        for index, line in enumerate(fresh):
            env.preload(line, mixed_line(rng) if index % 2 else random_line(rng))
        writable = resident + fresh
        before = watch.r.stalls
        env.upstream.pause["r"] = pattern(rng)
        requests = []
        for index in range(140):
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

    await env.read_back(lines + fresh)
    await finish(env, watch)



def held_mix(env, rng, mix, lines, index):
    """Requests of one cycle of the held-response test."""
    identifier = rng.randrange(64)
    if mix == "reads":
        return [issue_read(env, rng, rng.choice(lines), identifier, delay=index)]
    if mix == "two_beat_reads":
        return [env.read(rng.choice(lines), identifier, delay=index)]
    if mix == "full_writes":
        return [env.write_line(rng.choice(lines), mixed_line(rng), identifier, delay=index)]
    if mix == "partial_writes":
        addr = rng.choice(lines) + 32 * rng.randrange(2)
        return [env.write(addr, random_write_beats(rng, (addr, 0, 5, INCR)), identifier, length=0, delay=index)]
    return [issue_read(env, rng, rng.choice(lines), identifier, delay=index),
            issue_write(env, rng, rng.choice(lines), rng.randrange(64), delay=index)]


@cocotb.test()
async def test_request_limit_with_responses_held(dut):
    """RREADY and BREADY are held low while requests are offered every cycle, then released.

    The slice must stop accepting, hold at most 64 supported requests unanswered, and answer every
    request once the responses are released. Counts above 64 are collected and fail the test at the
    end, so that every mix still runs its checks of lost and repeated responses.
    """
    env, watch, rng = await start(dut)
    lines = [address(0x340, set_index, line) for set_index in range(420, 436) for line in range(4)]
    await warm(env, lines, [mixed_line(rng) for _ in lines])

    over_limit = []
    mixes = ("mixed", "reads", "two_beat_reads", "full_writes", "partial_writes", "mixed")
    for round_, mix in enumerate(mixes):
        hold = 300 if round_ == 0 else 160
        env.upstream.pause["r"] = held_then_free(hold)
        env.upstream.pause["b"] = held_then_free(hold)
        before = acceptance(watch)
        requests = []
        for index in range(120):
            requests += held_mix(env, rng, mix, lines, index)
        await env.cycles(hold - 5)
        held = acceptance_since(watch, before)

        # An unsupported read takes no table entry, so only supported requests count.
        taken = sum(request.handshake_cycle is not None and supported(request.request) for request in requests)
        env.result(f"requests_held_unanswered_{mix}_{round_}", taken, "requests")
        if taken > REQUEST_LIMIT:
            over_limit.append(f"{mix}: {taken}")
        if not held["ar"][2] and not held["aw"][2]:
            env.error(f"with R and B held for {hold} cycles the slice accepted every {mix} request: {held}")
        await env.wait(requests)
        env.upstream.pause["r"] = NEVER
        env.upstream.pause["b"] = NEVER
        await env.cycles(30)

    await env.read_back(lines)
    await env.drain()
    if over_limit:
        env.error(f"with R and B held the slice took more than {REQUEST_LIMIT} supported requests"
                  f" ({', '.join(over_limit)})")
    await finish(env, watch)


# READS WITH B HELD
HELD_B_READ_LIMIT = 200
HELD_B_FIRST_WRITES = ("full", "full_wrap", "half", "narrow", "half", "narrow", "full", "half")
HELD_B_SECOND_WRITES = ("narrow", "half", "full")
HELD_B_WRITE_IDS = (1, 2, 2, 3, 5, 5, 5, 7)


def held_b_write(env, rng, line, kind, identifier, delay):
    if kind != "narrow":
        return issue_write(env, rng, line, identifier, delay, kind=kind)
    size = rng.randrange(5)
    addr = line + rng.randrange(64) // (1 << size) * (1 << size)
    return env.write_partial(addr, rng.getrandbits(256), identifier, size=size, burst=rng.choice((INCR, WRAP)),
                             delay=delay)


@cocotb.test()
async def test_read_of_written_line_with_b_held(dut):
    """Lines are written and read again with RREADY high while BREADY is held low.

    A write orders the reads of its line only until it is stored, so every read must end with the
    newest data within 200 cycles of its AR handshake, before BREADY rises. Every B must then arrive.
    """
    env, watch, rng = await start(dut)
    resident = [address(0x360 + index, 440 + index % 4, index % 4) for index in range(8)]
    await warm(env, resident, [mixed_line(rng) for _ in resident])
    absent = address(0x370, 444, 2)
    env.preload(absent, random_line(rng))

    # Each channel offers its queue in order, so the plan is issued sorted by cycle. Its twelve writes
    # stay within the 16 whose data the slice holds, so no AW has to wait for a B.
    plan = []  # (delay, line, write kind or None for a read, identifier)
    for index, line in enumerate(resident):
        delay = 4 + 8 * index
        plan.append((delay, line, HELD_B_FIRST_WRITES[index], HELD_B_WRITE_IDS[index]))
        if index % 2 == 0:
            plan.append((delay + 1, line, None, 8 + index % 3))
        plan.append((delay + 30 + rng.randrange(20), line, None, rng.randrange(8, 16)))
    for index, (line, kind) in enumerate(zip(resident, HELD_B_SECOND_WRITES)):
        delay = 80 + 6 * index
        plan.append((delay, line, kind, HELD_B_WRITE_IDS[index]))
        plan.append((delay + 1, line, None, 12 + index))
    plan.append((100, absent, "half", 2))
    plan.append((101, absent, None, 9))
    plan.append((130, absent, None, 14))
    plan.sort(key=lambda step: step[0])

    # Requests with B held
    env.upstream.pause["b"] = ALWAYS
    writes = []
    reads = []
    newest = {}  # line -> latest write issued
    for delay, line, kind, identifier in plan:
        if kind is None:
            reads.append((issue_read(env, rng, line, identifier, delay, shape=random_read_shape), newest[line]))
        else:
            newest[line] = held_b_write(env, rng, line, kind, identifier, delay)
            writes.append(newest[line])

    late = set()
    while not all(read.done or position in late for position, (read, _) in enumerate(reads)):
        for position, (read, _) in enumerate(reads):
            if read.done or position in late:
                continue
            if read.handshake_cycle is not None and env.cycle - read.handshake_cycle > HELD_B_READ_LIMIT:
                late.add(position)
                env.error(f"{read.describe()} accepted in cycle {read.handshake_cycle} was not answered within"
                          f" {HELD_B_READ_LIMIT} cycles with BREADY low")
            elif read.handshake_cycle is None and env.cycle - read.not_before > HELD_B_READ_LIMIT:
                late.add(position)
                env.error(f"{read.describe()} due in cycle {read.not_before} was not accepted within"
                          f" {HELD_B_READ_LIMIT} cycles with BREADY low")
        await env.cycles(1)

    # Checks before BREADY rises
    for read, write in reads:
        if write.handshake_cycle is None:
            env.error(f"the AW of {write.describe()} was not accepted before {read.describe()}")
            continue
        if read.done:
            env.log.info("%s accepted %d cycles after the AW of %s, answered in %d cycles", read.describe(),
                         read.handshake_cycle - write.handshake_cycle, write.describe(),
                         read.done_cycle - read.handshake_cycle)
        if read.handshake_cycle is not None and read.handshake_cycle <= write.handshake_cycle:
            env.error(f"{read.describe()} was accepted in cycle {read.handshake_cycle}, not after the AW of"
                      f" {write.describe()} in cycle {write.handshake_cycle}")
    if not watch.b.stalls:
        env.error("no B response was valid while BREADY was low")
    worst = max((read.done_cycle - read.handshake_cycle for read, _ in reads if read.done), default=None)
    env.result("read_after_write_b_held_worst_cycles", worst, "cycles")

    env.upstream.pause["b"] = NEVER
    await env.wait(writes)
    await env.read_back(resident + [absent])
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


# APB
UNMAPPED = (0x008, 0x00C, 0x014, 0x028, 0x038, 0x04C, 0x060, 0x100, 0x7FC, 0xFFC, 0x001, 0x012, 0x043, 0x05E)
PSTRB_REGISTERS = ("CTRL", "IRQ_ENABLE")


async def apb_transfers(env, rng, transfers):
    """Transfers back to back with PSEL held between them: (prdata, pslverr, access cycles, cycle) each."""
    dut = env.dut
    if env._apb_master is not None:
        await env._apb_master.wait()
        await env.cycles(2)
    results = []
    for write, offset, data, strobes in transfers:
        dut.s_apb_psel.value = 1
        dut.s_apb_penable.value = 0
        dut.s_apb_pwrite.value = int(write)
        dut.s_apb_paddr.value = offset
        dut.s_apb_pwdata.value = data if write else rng.getrandbits(32)
        dut.s_apb_pstrb.value = strobes if write else 0
        dut.s_apb_pprot.value = rng.randrange(8)
        await RisingEdge(dut.clk)
        dut.s_apb_penable.value = 1
        for waited in range(1, 17):
            await RisingEdge(dut.clk)
            if sample(dut.s_apb_pready):
                results.append((sample(dut.s_apb_prdata), sample(dut.s_apb_pslverr), waited, env.cycle))
                cover_points.sample_apb(write, int(bool(results[-1][1])))
                break
        else:
            env.error(f"APB {'write' if write else 'read'} of {offset:#05x} got no PREADY in 16 access cycles")
            results.append((None, None, 16, env.cycle))
    env.apb_idle()
    return results


class RegisterFile:
    """Register values the model and the test's own writes predict, for the registers traffic leaves alone."""

    def __init__(self):
        self.value = {register.name: register.reset for register in REGISTERS}
        self.value["MAINT_CMD"] = 0

    def read(self, offset):
        register = next((register for register in REGISTERS if register.offset == offset), None)
        if register is None:
            return (0, True)
        return (self.value[register.name], False)


def check_apb(env, transfers, results, expected, when):
    """expected per transfer: (value or None when any value is right, PSLVERR)."""
    for (write, offset, data, strobes), (prdata, pslverr, waited, cycle), (value, error) in zip(
            transfers, results, expected):
        kind = "write" if write else "read"
        if waited != 1:
            env.error(f"cycle {cycle}: APB {kind} of {offset:#05x} {when} took {waited} access cycles, expected one")
        if pslverr != int(error):
            env.error(f"cycle {cycle}: APB {kind} of {offset:#05x} {when} answered PSLVERR {pslverr},"
                      f" expected {int(error)}")
        if not write and value is not None and prdata != value:
            env.error(f"cycle {cycle}: APB read of {offset:#05x} {when} returned"
                      f" {'X' if prdata is None else f'{prdata:#010x}'}, expected {value:#010x}")


def mixed_transfers(rng, registers, count):
    """Reads of every register and unmapped offset in random order, with writes that traffic leaves alone."""
    transfers = []
    for _ in range(count):
        pick = rng.random()
        if pick < 0.12:
            transfers.append((False, rng.choice(UNMAPPED), 0, 0))
        elif pick < 0.22:
            name = rng.choice(PSTRB_REGISTERS)
            value = rng.getrandbits(32)
            if name == "CTRL":
                # COMPACT_EN alone changes, which no request of these tests depends on.
                value = registers.value["CTRL"] ^ COMPACT_EN if rng.random() < 0.5 else registers.value["CTRL"]
            transfers.append((True, OFFSET[name], value, rng.randrange(16)))
            transfers.append((False, OFFSET[name], 0, 0))
        elif pick < 0.27:
            name = rng.choice(("ID", "VERSION", "CNT_LINES", "ERR_ADDR_LO", "MAINT_STATUS"))
            transfers.append((True, OFFSET[name], rng.getrandbits(32), 0xF))
            transfers.append((False, OFFSET[name], 0, 0))
        elif pick < 0.30:
            transfers.append((True, rng.choice(UNMAPPED), rng.getrandbits(32), rng.randrange(16)))
        else:
            transfers.append((False, rng.choice(REGISTERS).offset, 0, 0))
    return transfers


def predict(registers, transfers):
    """Expected (value, PSLVERR) per transfer, and registers updated by the writes."""
    expected = []
    for write, offset, data, strobes in transfers:
        value, error = registers.read(offset)
        register = next((register for register in REGISTERS if register.offset == offset), None)
        if write:
            error = register is None or register.access == "RO"
            if not error and register.name in PSTRB_REGISTERS:
                lanes = sum(0xFF << 8 * lane for lane in range(4) if strobes >> lane & 1)
                registers.value[register.name] = (value & ~lanes | data & lanes) & register.mask
            expected.append((None, error))
        else:
            expected.append((value, error))
    return expected


@cocotb.test()
async def test_apb_reads(dut):
    """Back-to-back APB transfers after reset, under traffic and around a clean command.

    Every transfer must complete in its first access cycle. Reads return the reset value, the value
    last written, or for the occupancy counters a value within what traffic allows, and unmapped
    offsets and refused writes answer PSLVERR with read data zero.
    """
    env, watch, rng = await start(dut)
    registers = RegisterFile()

    # After reset
    transfers = [(False, register.offset, 0, 0) for register in REGISTERS]
    transfers += [(False, offset, 0, 0) for offset in UNMAPPED]
    rng.shuffle(transfers)
    transfers += mixed_transfers(rng, registers, 60)
    dynamic = ("CNT_LINES", "CNT_SEGS")
    results = await apb_transfers(env, rng, transfers)
    check_apb(env, transfers, results, predict(registers, transfers), "after reset")

    # Under traffic
    lines = [address(0x500 + index // 32, 600 + index % 32, index // 32 % 4) for index in range(64)]
    for line in lines:
        env.preload(line, mixed_line(rng))
    env.set_upstream_pauses(0.2, 4)
    accepted_lines = {}
    requests = []
    for index in range(900):
        line = rng.choice(lines)
        if rng.random() < 0.3:
            requests.append(issue_write(env, rng, line, rng.randrange(16), delay=index))
        else:
            addr, length, size, burst = read_shape(rng, line)
            if burst == FIXED:
                burst = INCR
            requests.append(env.read(addr, rng.randrange(16), length=length, size=size, burst=burst, delay=index))

    def taken_lines(cycle):
        return {request.request.line for request in requests
                if request.handshake_cycle is not None and request.handshake_cycle <= cycle}

    previous_lines = 0
    reads = 0
    while not all(request.on_done.is_set() for request in requests):
        transfers = mixed_transfers(rng, registers, 24)
        expected = predict(registers, transfers)
        results = await apb_transfers(env, rng, transfers)
        for index, ((write, offset, _, _), result) in enumerate(zip(transfers, results)):
            name = next((register.name for register in REGISTERS if register.offset == offset), None)
            if write or name not in dynamic:
                continue
            expected[index] = (None, False)
            value, cycle = result[0], result[3]
            limit = len(taken_lines(cycle + 1)) * (1 if name == "CNT_LINES" else RAW_SIZE)
            if value is None or value > limit:
                env.error(f"cycle {cycle}: {name} reads {value} with {len(taken_lines(cycle + 1))} lines requested")
            if name == "CNT_LINES" and value is not None:
                if value < previous_lines:
                    env.error(f"cycle {cycle}: CNT_LINES fell from {previous_lines} to {value} with nothing evicted")
                previous_lines = value
                reads += 1
        check_apb(env, transfers, results, expected, "under traffic")
        if sample(dut.irq):
            env.error(f"cycle {env.cycle}: irq is high with no error")
        await env.cycles(rng.randrange(3))
    env.set_upstream_pauses(0.0)
    await env.drain()
    env.result("cnt_lines_reads_under_traffic", reads, "reads")
    await env.cycles(30)
    expected_lines, expected_segments = env.occupancy(lines)
    registers.value["CNT_LINES"] = expected_lines
    registers.value["CNT_SEGS"] = expected_segments
    transfers = [(False, register.offset, 0, 0) for register in REGISTERS]
    results = await apb_transfers(env, rng, transfers)
    check_apb(env, transfers, results, predict(registers, transfers), "once idle")

    # Around a flush held busy by a write-back waiting for B
    dirty = [address(0x520 + sblock, 700, sblock % 4) for sblock in range(8)]
    for line in dirty:
        await env.wait([env.write_line(line, random_line(rng), identifier=1)])
    await env.cycles(20)
    env.hold_downstream(["b"])
    command = maint_command(700, rng.randrange(8), flush=True)
    transfers = [(True, OFFSET["MAINT_CMD"], command, 0xF), (False, OFFSET["MAINT_STATUS"], 0, 0),
                 (True, OFFSET["MAINT_CMD"], command, 0xF), (False, OFFSET["MAINT_CMD"], 0, 0),
                 (False, OFFSET["MAINT_STATUS"], 0, 0), (False, OFFSET["ID"], 0, 0)]
    expected = [(None, False), (MAINT_BUSY, False), (None, True), (0, False), (MAINT_BUSY, False),
                (registers.value["ID"], False)]
    results = await apb_transfers(env, rng, transfers)
    check_apb(env, transfers, results, expected, "with a flush waiting for B")
    await env.cycles(200)
    transfers = [(False, OFFSET["MAINT_STATUS"], 0, 0), (False, OFFSET["CNT_LINES"], 0, 0)] * 3
    results = await apb_transfers(env, rng, transfers)
    check_apb(env, transfers, results, [(MAINT_BUSY, False), (None, False)] * 3, "200 cycles into the flush")
    env.hold_downstream(["b"], held=False)
    await env.wait_maint()
    await env.maint_set(700, flush=True)
    env.model.forget_residency(dirty)
    await env.cycles(30)
    transfers = [(False, register.offset, 0, 0) for register in REGISTERS]
    results = await apb_transfers(env, rng, transfers)
    check_apb(env, transfers, results, predict(registers, transfers), "after the flush")
    for line in dirty:
        if env.memory_line(line) != env.model.line(line):
            env.error(f"memory does not hold the flushed line {line:#x}")
    await finish(env, watch)


# DATA ARRAY CONFLICTS
def sharing_sets(set_index):
    """Sets whose rows lie in the same sub-arrays, then two that share some of them."""
    return [(set_index + 64) % 1024, (set_index + 128) % 1024, set_index ^ 512,
            (set_index + 1) % 1024, (set_index - 15) % 1024]


def hammer(env, rng, own, others, start, cycles, grow, grow_delay):
    """One request per cycle: hits and writes to the compacting set and to sets sharing its sub-arrays.

    Writes to the compacting set keep each line's size, so the growing write stays its only compaction.
    Requests are queued in the order they are offered, because each channel offers its queue in order.
    Returns the stream and the growing write.
    """
    requests = []
    growing = None
    for index in range(cycles):
        delay = start + index
        if growing is None and delay >= grow_delay:
            growing = grow(grow_delay)
        identifier = rng.randrange(12)
        pick = rng.random()
        if pick < 0.2:
            requests.append(issue_read(env, rng, rng.choice(own), identifier, delay=delay))
        elif pick < 0.3:
            line = rng.choice(own)
            size = env.model.stored_size(line)
            requests.append(env.write_line(line, sized_line(rng, size), identifier, delay=delay))
        elif pick < 0.7:
            requests.append(issue_read(env, rng, rng.choice(others), identifier, delay=delay))
        else:
            requests.append(issue_write(env, rng, rng.choice(others), identifier, delay=delay))
    return requests, growing


@cocotb.test()
async def test_compaction_array_conflicts(dut):
    """A set compacts while hits and writes hammer it and five sets that share its sub-arrays.

    The stream starts before, with or after the growing write, at one request per cycle. Every read
    during the compaction is checked against the model, and every line is read back, flushed to
    memory and read back again afterwards.
    """
    env, watch, rng = await start(dut, watchdog=6000)
    episodes = ((300, 0x40, -12), (557, 0x60, -6), (814, 0x80, -2), (40, 0xA0, 0), (950, 0xC0, 3), (233, 0xE0, 8))
    touched = []
    used_sets = []
    compactions = []
    overlaps = []
    for set_index, first_tag, lead in episodes:
        if set(used_sets) & {set_index, *sharing_sets(set_index)}:
            raise AssertionError(f"a set of the episode of set {set_index} was used before")
        plan, holes, grow = fragmented_plan(set_index, first_tag)
        fragmented = FragmentedSet(set_index, plan, holes)
        await fragmented.build(env, rng)
        if fragmented.layout.store(grow, RAW_SIZE) != "compact":
            raise AssertionError(f"growing {grow:#x} does not need a compaction")
        own = [line for line in fragmented.lines if line != grow]
        others = []
        for tag_offset, other in enumerate(sharing_sets(set_index)):
            for line in range(8):
                others.append(address(first_tag + 0x10 + tag_offset + line // 4 * 8, other, line % 4))
        writes = [env.write_line(line, mixed_line(rng), identifier=2) for line in others]
        await env.wait(writes)
        await env.cycles(30)

        before = await env.reg_read("CNT_COMPACTIONS")
        requests, growing = hammer(env, rng, own, others, GROW_DELAY + lead, 200,
                                   lambda delay: grow_write(env, rng, grow, RAW_SIZE, identifier=1, delay=delay), GROW_DELAY)
        await env.wait(requests + [growing])
        overlapping = sum(growing.handshake_cycle <= request.handshake_cycle <= growing.done_cycle
                          for request in requests)
        overlaps.append(overlapping)
        if overlapping < 20:
            env.error(f"only {overlapping} requests were accepted while the growing write to set {set_index} was open")
        await env.cycles(50)
        compactions.append(await env.reg_read("CNT_COMPACTIONS") - before)
        if compactions[-1] != 1:
            env.error(f"set {set_index} compacted {compactions[-1]} times under the stream, expected once")
        touched += fragmented.lines + others
        used_sets += [set_index] + sharing_sets(set_index)
        await env.read_back(fragmented.lines + others)

    env.result("compactions_per_episode", ",".join(str(count) for count in compactions), "compactions")
    env.result("requests_during_growing_write", ",".join(str(count) for count in overlaps), "requests")
    for set_index in used_sets:
        await env.maint_set(set_index, flush=True)
    await env.drain()
    await env.cycles(30)
    for line in touched:
        if env.memory_line(line) != env.model.line(line):
            env.error(f"memory holds {env.memory_line(line).hex()} for {line:#x} after its set was flushed,"
                      f" expected {env.model.line(line).hex()}")
    env.model.forget_residency(touched)
    await env.read_back(touched)
    await finish(env, watch)


# READS AFTER A FAILED FILL
FAILED_FILL_SET = 311
FAILED_FILL_TAG = 0x212  # super-blocks 0x212 to 0x219, the last line of 0x219 never written
FAILED_FILL_HOLES = (2, 6, 9, 13, 17, 20, 24, 27)  # runs of 2 segments zeroed after the set is written
FAILED_FILL_GROW = 15  # a run with no free run beside it
FAILED_FILL_LATENCY = 30
GROW_AFTER_MISS = 14
FAILED_FILL_LIMIT = 400


def fail_first_fill(env, line, resp):
    """The line's next fill fails with resp on both beats.

    The model answers reads of the line with resp up to and including the first one accepted, which
    misses and waits for that fill, and answers later reads from the line's data, because nothing was
    stored and they miss again.
    """
    env.fail_next_fill(line, resp)
    fails, error_resp = env.model.fill_fails, env.model.fill_error_resp
    env.model.fill_fails = lambda addr: addr == line or fails(addr)
    env.model.fill_error_resp = lambda addr: resp if addr == line else error_resp(addr)

    def accepted(request):
        if request.kind == "read" and request.request.line == line:
            env.model.fill_fails, env.model.fill_error_resp = fails, error_resp
            env.on_handshake = None

    env.on_handshake = accepted


async def holed_set(env, rng):
    """Set 311 with 23 lines of 2 segments and 8 zero lines, so every free run has 2 segments."""
    lines = [address(FAILED_FILL_TAG + run // 4, FAILED_FILL_SET, run % 4) for run in range(31)]
    built = FragmentedSet(FAILED_FILL_SET, [(line, 2) for line in lines], [lines[run] for run in FAILED_FILL_HOLES])
    await built.build(env, rng)
    return built, address(FAILED_FILL_TAG + 7, FAILED_FILL_SET, 3), lines[FAILED_FILL_GROW]


async def fill_turnaround(env, rng, line):
    """Cycles from a fill's AR to its last R beat, taken from a fill of the line that succeeds."""
    env.preload(line, random_line(rng))
    await env.wait([env.read(line, identifier=5)])
    (issued, last), = env.downstream.fill_history[line]
    return last - issued


async def until(env, condition, what):
    for _ in range(FAILED_FILL_LIMIT):
        if condition():
            return
        await env.cycles(1)
    env.error(f"{what} did not happen within {FAILED_FILL_LIMIT} cycles")
    env.check()


async def read_after_failed_fill(env, rng, line, resp, turnaround, gap, grow=None):
    """A two-beat read of the absent line (ID 1) misses and its fill fails with resp. With grow given, a
    full-line write of raw data to that line is offered 14 cycles after the read. A second read (ID 2) is
    offered gap cycles after the fill's last beat and must miss, send a fill of its own and return the
    line's data with OKAY. Returns the cycles from the last beat to the second read's AR handshake.
    """
    env.preload(line, random_line(rng))
    fail_first_fill(env, line, resp)
    compactions = await env.reg_read("CNT_COMPACTIONS")
    miss = env.read(line, identifier=1, delay=2)
    requests = [miss]
    if grow is not None:
        requests.append(env.write_line(grow, sized_line(rng, RAW_SIZE), identifier=3, delay=2 + GROW_AFTER_MISS))

    # The fill's last beat is known from its AR, so the second read can be placed on any cycle after it.
    await until(env, lambda: line in env.downstream.fill_history, f"the fill of {line:#x}")
    last = env.downstream.fill_history[line][0][0] + turnaround
    second = env.read(line, identifier=2, delay=last + gap - env.cycle)
    requests.append(second)
    await until(env, lambda: all(request.done for request in requests), f"the answers to the reads of {line:#x}")
    await env.cycles(40)

    fills = env.downstream.fill_history[line]
    if fills[0][1] != last or not miss.handshake_cycle < last < second.handshake_cycle:
        env.error(f"the reads of {line:#x} were accepted in cycles {miss.handshake_cycle} and"
                  f" {second.handshake_cycle}, and the failed fill ended in cycle {fills[0][1]}, expected {last}")
    if len(fills) != 2 or fills[1][0] <= last:
        env.error(f"{second.describe()}, accepted in cycle {second.handshake_cycle} after the failed fill's last"
                  f" beat in {last}, caused no fill of its own, fills (AR, last beat) {fills}")
    compacted = await env.reg_read("CNT_COMPACTIONS") - compactions
    if compacted != (grow is not None):
        env.error(f"set {line >> 8 & 1023} compacted {compacted} times around the failed fill of {line:#x},"
                  f" expected {int(grow is not None)}")
    env.log.info("%s fill of %#x: miss accepted in cycle %d, last beat in %d, second read accepted in %d and"
                 " answered %s in %d", RESP_NAMES[resp], line, miss.handshake_cycle, last, second.handshake_cycle,
                 "/".join(RESP_NAMES[code] for code in second.resp), second.done_cycle)
    return second.handshake_cycle - last


async def failed_fill_under_compaction(dut, resp):
    env, watch, rng = await start(dut)
    env.set_memory_latency(read=(FAILED_FILL_LATENCY, FAILED_FILL_LATENCY))
    other = address(0x300, 500)
    turnaround = await fill_turnaround(env, rng, other)
    built, line, grow = await holed_set(env, rng)
    if built.layout.store(grow, RAW_SIZE) != "compact":
        raise AssertionError(f"growing {grow:#x} does not need a compaction")
    gap = await read_after_failed_fill(env, rng, line, resp, turnaround, 12, grow)
    env.result(f"failed_fill_{RESP_NAMES[resp].lower()}_second_read_gap", gap, "cycles")
    await env.read_back(built.lines + [line, other])
    await finish(env, watch)


@cocotb.test()
async def test_read_after_failed_fill_under_compaction(dut):
    """The fill of the absent line of set 311 fails with SLVERR while a raw write compacts the set, and a
    read of the line accepted 12 cycles after the fill's last beat gets a fill of its own and OKAY."""
    await failed_fill_under_compaction(dut, SLVERR)


@cocotb.test()
async def test_read_after_failed_fill_under_compaction_decerr(dut):
    """As test_read_after_failed_fill_under_compaction, with the fill answered DECERR."""
    await failed_fill_under_compaction(dut, DECERR)


@cocotb.test()
async def test_read_after_failed_fill(dut):
    """Without a compaction, reads accepted 1 to 8 cycles after a failed fill's last beat, one line each,
    alternately after SLVERR and DECERR, get fills of their own and OKAY."""
    env, watch, rng = await start(dut)
    env.set_memory_latency(read=(FAILED_FILL_LATENCY, FAILED_FILL_LATENCY))
    other = address(0x300, 500)
    turnaround = await fill_turnaround(env, rng, other)
    lines = []
    gaps = []
    for index, gap in enumerate(range(1, 9)):
        line = address(0x310 + index, 330 + 7 * index, index % 4)
        gaps.append(await read_after_failed_fill(env, rng, line, (SLVERR, DECERR)[index % 2], turnaround, gap))
        lines.append(line)
    env.result("failed_fill_second_read_gaps", ",".join(str(gap) for gap in gaps), "cycles")
    await env.read_back(lines + [other])
    await finish(env, watch)


# REQUEST ROOM AND WRITE DATA
DATA_ROOM = 16  # lines of the W buffer
HELD_WRITES = 24
AW_FREE_BELOW = 63  # AWREADY must be high with fewer requests held, one below the room for a registered count
HELD_SETTLE = 300
ORDER_CASES = (("aw_first", 1), ("aw_first", 6), ("ar_first", 1), ("ar_first", 6), ("same_cycle", 0))
ORDER_OFFER = 4
ORDER_WAIT = 40
ROOM_LINES = 16
W_LEADS = (1, 2, 4, 8, 16, 30)
W_LEAD_HELD = 40


def partial_write(env, rng, line, identifier, two_beats):
    """A strobed write that never covers its whole line, so a miss needs a fill."""
    if two_beats:
        beats = random_write_beats(rng, (line, 1, 5, INCR))
        beats[0] = (beats[0][0], beats[0][1] & ~1)
        return env.write(line, beats, identifier)
    addr = line + 32 * rng.randrange(2)
    return env.write(addr, random_write_beats(rng, (addr, 0, 5, INCR)), identifier, length=0)


def held_at(requests, cycle):
    """Requests accepted before the cycle and not answered before it."""
    return sum(request.handshake_cycle is not None and request.handshake_cycle < cycle
               and (request.done_cycle is None or request.done_cycle >= cycle) for request in requests)


def writes_with_data(writes, beats):
    """How many of the writes, taken in W order, had a beat accepted once beats W beats were accepted."""
    started = 0
    for write in writes:
        if beats <= 0:
            break
        started += 1
        beats -= len(write.beats)
    return started


def read_line_data(read):
    if any(beat is None or beat < 0 for beat in read.data):
        return None
    return b"".join(beat.to_bytes(32, "little") for beat in read.data)


async def stores_held(env, rng, lines, behind_misses):
    """With the fills held, offer one write per absent line back to back. Behind misses, a read of every
    line is accepted first and a full-line write of each then waits for its fill. Otherwise every write
    is a partial write that needs a fill of its own."""
    for line in lines:
        env.preload(line, random_line(rng))
    env.hold_downstream(["r"])
    misses = []
    if behind_misses:
        misses = [env.read(line, identifier=0x20 + index % 8) for index, line in enumerate(lines)]
        await until(env, lambda: all(read.handshake_cycle is not None for read in misses),
                    f"acceptance of {len(misses)} misses with the fills held")
        writes = [env.write_line(line, random_line(rng), index % 8) for index, line in enumerate(lines)]
    else:
        writes = [partial_write(env, rng, line, index % 8, two_beats=index % 3 == 0)
                  for index, line in enumerate(lines)]
    return misses, writes


async def writes_beyond_data_room(dut, behind_misses):
    env, watch, rng = await start(dut)
    tag = 0x620 if behind_misses else 0x630
    lines = [address(tag + index % 4, 640 + index, index % 4) for index in range(HELD_WRITES)]
    aw_watch, w_watch = watch.requests["aw"], watch.requests["w"]
    aw_refused, w_taken = len(aw_watch.refused_cycles), len(w_watch.handshake_cycles)
    misses, writes = await stores_held(env, rng, lines, behind_misses)
    await env.cycles(HELD_SETTLE)

    # AW and W with every store held
    findings = []  # reported after the drain, so that the data checks still run
    w_cycles = w_watch.handshake_cycles[w_taken:]
    held = misses + writes
    refused = [cycle for cycle in aw_watch.refused_cycles[aw_refused:] if held_at(held, cycle) < AW_FREE_BELOW]
    if refused:
        first = refused[0]
        data = writes_with_data(writes, sum(cycle < first for cycle in w_cycles))
        findings.append(f"AWREADY was low in {len(refused)} cycles with AWVALID high and fewer than {AW_FREE_BELOW}"
                        f" requests held, first in cycle {first} with {held_at(held, first)} requests held and the"
                        f" data of {data} writes taken")
    accepted = sum(write.handshake_cycle is not None for write in writes)
    started = writes_with_data(writes, len(w_cycles))
    complete = sum(write.last_w_cycle is not None for write in writes)
    kind = "behind_misses" if behind_misses else "partial_misses"
    env.result(f"held_writes_{kind}_aw_accepted", accepted, "writes")
    env.result(f"held_writes_{kind}_data_taken", started, "writes")
    if accepted < len(writes):
        findings.append(f"{accepted} of {len(writes)} AWs were accepted in {HELD_SETTLE} cycles with every store held")
    if behind_misses and (started != DATA_ROOM or complete != DATA_ROOM):
        findings.append(f"W beats of {started} writes, {complete} of them whole, were taken with every store held,"
                        f" expected the data of {DATA_ROOM} writes")
    if not behind_misses and complete < DATA_ROOM:
        findings.append(f"W beats of {started} writes, {complete} of them whole, were taken with every store held,"
                        f" expected the data of at least {DATA_ROOM} writes")

    # Reads behind every AW
    if accepted < len(writes):
        env.hold_downstream(["r"], held=False)
        await until(env, lambda: all(write.handshake_cycle is not None for write in writes),
                    "the AW handshakes of the held writes")
    reads = [env.read(line, identifier=8 + index % 8) for index, line in enumerate(lines)]
    await env.cycles(40)
    env.hold_downstream(["r"], held=False)
    await env.wait(held + reads)
    for write, read in zip(writes, reads):
        if read.handshake_cycle <= write.handshake_cycle:
            env.error(f"{read.describe()} was accepted in cycle {read.handshake_cycle}, not after the AW of"
                      f" {write.describe()} in cycle {write.handshake_cycle}")
    await env.read_back(lines)
    for finding in findings:
        env.error(finding)
    await finish(env, watch)


@cocotb.test()
async def test_writes_beyond_data_room(dut):
    """24 absent lines miss on reads whose fills are held, and a full-line write of each line is then
    offered back to back, so no write can be stored.

    Every AW must be accepted as offered, because AWREADY waits only for room for the request. The W
    beats of exactly 16 writes are taken and the first beat of the 17th waits. Reads of every line are
    offered after the AWs, and once the fills return every write and read must end with the model's data.
    """
    await writes_beyond_data_room(dut, behind_misses=True)


@cocotb.test()
async def test_partial_write_misses_data_room(dut):
    """As test_writes_beyond_data_room, with partial writes to the 24 absent lines, each of which waits
    for a fill of its own, and no reads ahead of them.

    A partial write that misses gives up its W buffer line once its miss takes the data, which may
    happen before the fill returns, so more than 16 writes may have their data taken. The test requires
    the data of at least 16 writes and reports how many were taken.
    """
    await writes_beyond_data_room(dut, behind_misses=False)


def offer_in_order(write, read):
    """True when the AR and AW handshakes keep the order in which the two were offered."""
    if write.start_cycle < read.start_cycle:
        # An AR accepted in the same cycle as the AW is ordered before it.
        return write.handshake_cycle < read.handshake_cycle
    return read.handshake_cycle <= write.handshake_cycle


@cocotb.test()
async def test_offer_order_with_room_full(dut):
    """64 reads of 16 absent lines fill the request room while their fills are held. A full-line write
    of a resident line and a two-beat read of that line are then offered, the AW first, the AR first or
    both in the same cycle, and the fills are released 40 cycles later.

    Neither may be accepted while the room is full. The one offered first must be accepted first, and an
    AR offered with the AW must not be accepted after it. The read returns the write's data exactly when
    the AW was offered first.
    """
    env, watch, rng = await start(dut)
    targets = [address(0x680 + index, 700 + index, index % 4) for index in range(len(ORDER_CASES))]
    await warm(env, targets, [random_line(rng) for _ in targets])

    fillers = []
    handshake_gaps = []
    findings = []
    for round_, ((case, gap), target) in enumerate(zip(ORDER_CASES, targets)):
        label = f"{case.replace('_', ' ')}, gap {gap}"
        lines = [address(0x6A0 + round_, 720 + index, index % 4) for index in range(ROOM_LINES)]
        for line in lines:
            env.preload(line, random_line(rng))
        fillers += lines

        # Room filled with misses
        env.hold_downstream(["r"])
        room = [env.read(lines[index % ROOM_LINES], identifier=index % 32) for index in range(REQUEST_LIMIT)]
        await until(env, lambda: all(read.handshake_cycle is not None for read in room),
                    f"acceptance of {REQUEST_LIMIT} reads with the fills held ({label})")

        # Write and read of one line
        old = env.model.line(target)
        new = random_line(rng)
        write_delay, read_delay = {"aw_first": (ORDER_OFFER, ORDER_OFFER + gap),
                                   "ar_first": (ORDER_OFFER + gap, ORDER_OFFER),
                                   "same_cycle": (ORDER_OFFER, ORDER_OFFER)}[case]
        write = env.write_line(target, new, identifier=0x40, delay=write_delay)
        read = env.read(target, identifier=0x41, delay=read_delay)
        await env.cycles(ORDER_WAIT)
        for request in (write, read):
            if request.handshake_cycle is not None:
                findings.append(f"offer order {label}: {request.describe()} was accepted in cycle"
                                f" {request.handshake_cycle} with {REQUEST_LIMIT} requests held")
        if read.start_cycle - write.start_cycle != read_delay - write_delay:
            findings.append(f"offer order {label}: AW offered in cycle {write.start_cycle} and AR in"
                            f" {read.start_cycle}, not {read_delay - write_delay} cycles apart")
        env.hold_downstream(["r"], held=False)
        await env.wait(room + [write, read])

        # Order and data
        handshake_gaps.append(read.handshake_cycle - write.handshake_cycle)
        if not offer_in_order(write, read):
            findings.append(f"offer order {label}: AW offered in cycle {write.start_cycle} was accepted in"
                            f" {write.handshake_cycle}, AR offered in {read.start_cycle} in {read.handshake_cycle}")
        data = read_line_data(read)
        wanted, unwanted = (new, old) if write.start_cycle < read.start_cycle else (old, new)
        if data == unwanted:
            findings.append(f"offer order {label}: the read returned the data from"
                            f" {'after' if wanted is old else 'before'} the write")
        await env.cycles(30)

    env.result("offer_order_ar_minus_aw_handshake", ",".join(str(gap) for gap in handshake_gaps), "cycles")
    await env.read_back(targets + fillers)
    for finding in findings:
        env.error(finding)
    await finish(env, watch)


@cocotb.test()
async def test_w_before_aw(dut):
    """W beats are offered 1 to 30 cycles before their AW, with a read of the line offered in between
    and one after the AW. A write takes effect at its AW handshake, so a read accepted before it returns
    the old data whether or not the W beats were taken, and the read after returns the new data.

    The W of a further write is then offered 40 cycles before its AW while 16 full-line writes hold their
    data, each waiting for a held fill of its line. None of its beats may be taken before a held write is
    stored, and every write must end once the fills return.
    """
    env, watch, rng = await start(dut)
    resident = [address(0x6C0 + index, 760 + index, index % 4) for index in range(len(W_LEADS) + 1)]
    await warm(env, resident, [mixed_line(rng) for _ in resident])

    # W ahead of its AW
    findings = []
    taken_early = 0
    for index, lead in enumerate(W_LEADS):
        line = resident[index]
        old = env.model.line(line)
        env.upstream.pause["aw"] = held_then_free(lead)
        write = issue_write(env, rng, line, identifier=1, kind=("full", "full_wrap", "half")[index % 3])
        before = env.read(line, identifier=2)
        after = env.read(line, identifier=3, delay=lead + 6)
        await env.wait([write, before, after])
        env.upstream.pause["aw"] = NEVER
        if write.start_cycle <= before.start_cycle:
            findings.append(f"W ahead by {lead}: the AW was offered in cycle {write.start_cycle}, not after the read"
                            f" offered in {before.start_cycle}")
        if before.handshake_cycle <= write.handshake_cycle and read_line_data(before) != old:
            findings.append(f"W ahead by {lead}: {before.describe()} accepted in cycle {before.handshake_cycle},"
                            f" before the AW in {write.handshake_cycle}, did not return the old data")
        taken_early += write.last_w_cycle < write.handshake_cycle
        await env.cycles(20)
    env.result("w_before_aw_taken_early", taken_early, "writes")

    # W ahead of its AW with the data of 16 writes held
    absent = [address(0x6E0 + index % 4, 780 + index, index % 4) for index in range(DATA_ROOM)]
    misses, held = await stores_held(env, rng, absent, behind_misses=True)
    await until(env, lambda: all(write.last_w_cycle is not None for write in held),
                f"acceptance of the W beats of {DATA_ROOM} writes with the fills held")
    w_taken = watch.requests["w"].handshakes
    env.upstream.pause["aw"] = held_then_free(W_LEAD_HELD)
    late = env.write_line(resident[-1], random_line(rng), identifier=4)
    await env.cycles(2 * W_LEAD_HELD)
    taken = watch.requests["w"].handshakes - w_taken
    if taken:
        findings.append(f"{taken} W beats of a write offered {W_LEAD_HELD} cycles before its AW were taken with the"
                        f" data of {DATA_ROOM} writes held and no store possible")
    env.upstream.pause["aw"] = NEVER
    env.hold_downstream(["r"], held=False)
    await env.wait(misses + held + [late])
    await env.read_back(resident + absent)
    for finding in findings:
        env.error(finding)
    await finish(env, watch)
