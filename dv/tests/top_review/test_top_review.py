"""Directed cases from the design review: write-back races, flushes, full MSHRs, compaction, no-allocate."""

import random

import cocotb
from cocotb.triggers import RisingEdge

import cover_points
from coo_model.compression import RAW_SIZE, compress
from coo_model.registers import ALLOC_EN, COMP_EN, COMPACT_EN, MAINT_BUSY, maint_command
from llc_env import LlcEnv
from traffic import ERROR_BASE, address, random_line, sblock_lines


async def start(dut, **options):
    env = await LlcEnv.create(dut, **options)
    return env, random.Random(env.rng.random())


async def finish(env):
    await env.drain()
    env.check()
    cover_points.export()


async def until(env, condition, limit, what):
    start = env.cycle
    while not condition():
        if env.cycle - start > limit:
            env.error(f"{what} did not happen within {limit} cycles")
            env.check()
        await env.cycles(1)


def sized_line(rng, size):
    """Random contents that compress to exactly the given number of segments."""
    while True:
        if size == 1:
            data = rng.getrandbits(64).to_bytes(8, "little") * 8
        elif size == 2:
            base = rng.getrandbits(63) | 1 << 40
            data = b"".join((base + rng.randint(-100, 100)).to_bytes(8, "little") for _ in range(8))
        elif size == 3:
            data = b"".join((rng.randint(-(1 << 31), (1 << 31) - 1) & (1 << 64) - 1).to_bytes(8, "little")
                            for _ in range(8))
        else:
            data = random_line(rng)
        if compress(data)[0] == size:
            return data


# CASE 1: FILL WAITS FOR THE B OF ITS OWN WRITE-BACK
@cocotb.test()
async def test_review_fill_waits_for_writeback_b(dut):
    env, rng = await start(dut, watchdog=6000)
    set_index = 210
    victim = address(0x10, set_index)
    await env.wait([env.write_line(victim, random_line(rng), identifier=5)])

    env.hold_downstream(["b"])
    touched = [victim]
    touched += await env.evict_until(rng, set_index, 0x20, lambda: victim in env.downstream.w_done)
    second = len(env.downstream.w_done)
    touched += await env.evict_until(rng, set_index, 0x40, lambda: len(env.downstream.w_done) > second)
    env.log.info("write-backs with W done and B held: %s", [hex(line) for line in env.downstream.w_done])

    # The monitor fails a fill of the victim issued before its B, and the scoreboard checks the data.
    env.model.forget_residency([victim])
    read = env.read(victim, identifier=6)
    await env.cycles(300)
    env.hold_downstream(["b"], held=False)
    await env.wait([read])
    await env.read_back(touched)
    await finish(env)


# CASE 2: FLUSH WAITS FOR A WRITE-BACK STILL IN THE BUFFER
@cocotb.test()
async def test_review_flush_with_writeback_in_buffer(dut):
    env, rng = await start(dut, watchdog=6000)
    set_index = 220
    victim = address(0x10, set_index)
    await env.wait([env.write_line(victim, random_line(rng), identifier=1)])

    env.hold_downstream(["aw"])
    touched = [victim]
    touched += await env.evict_until(rng, set_index, 0x20, lambda: victim in env.downstream.aw_offered)
    await env.reg_write("MAINT_CMD", maint_command(set_index, 0, True))
    await env.cycles(200)
    if not await env.reg_read("MAINT_STATUS") & MAINT_BUSY:
        env.error("BUSY cleared while a write-back of the set had not been accepted downstream")
    env.hold_downstream(["aw"], held=False)
    await env.wait_maint()
    if env.memory_line(victim) != env.model.line(victim):
        env.error(f"memory does not hold {victim:#x} when BUSY of the flush clears")
    for way in range(1, 8):
        await env.maint(set_index, way, True)
        if env.memory_line(victim) != env.model.line(victim):
            env.error(f"memory does not hold {victim:#x} after flushing way {way}")
    # Writes of the eviction stream that were still open at the first flush can land in any way
    # afterwards, so every way is flushed once more after they have their B responses.
    await env.drain()
    for way in range(8):
        await env.maint(set_index, way, True)
    for line in touched:
        if env.memory_line(line) != env.model.line(line):
            env.error(f"memory does not hold {line:#x} after flushing every way of its set")
    env.model.forget_residency(touched)
    await env.read_back(touched)
    await finish(env)


# CASE 3: PARTIAL MISS THEN FULL-LINE HIT PER ID WITH EVERY MSHR BUSY
@cocotb.test()
async def test_review_full_mshrs_partial_then_full_write(dut):
    env, rng = await start(dut, watchdog=8000)
    hits = [address(0x30, 230 + index) for index in range(8)]
    for line in hits:
        env.preload(line, random_line(rng))
    await env.read_back(hits)

    env.hold_downstream(["r"])
    misses = []
    for index in range(32):
        line = address(0x40 + index, 240 + index % 16, index % 4)
        env.preload(line, random_line(rng))
        misses.append(env.read(line, identifier=0x20 + index % 8))
    await env.cycles(100)
    # Odd IDs write to lines whose fill fails, so their B order shows in BRESP.
    writes = []
    for identifier in range(8):
        line = address(0x80 + identifier, 250 + identifier, 1) | (ERROR_BASE if identifier % 2 else 0)
        env.preload(line, random_line(rng))
        writes.append(env.write_partial(line + 8, rng.getrandbits(256), identifier=identifier, size=3))
        writes.append(env.write_line(hits[identifier], random_line(rng), identifier=identifier))
    await env.cycles(300)
    env.hold_downstream(["r"], held=False)
    await env.wait(misses + writes)
    await env.read_back(hits + [t.request.line for t in writes + misses if t.request.line < ERROR_BASE])
    await finish(env)


# CASE 4: GROWING LINE WITH ENOUGH FREE SEGMENTS BUT NO RUN
@cocotb.test()
async def test_review_grow_without_run(dut):
    env, rng = await start(dut)
    set_index = 260
    # 21 lines of 3 segments fill 63 of the 64 segments, in six super-blocks.
    lines = [address(0x50 + index // 4, set_index, index % 4) for index in range(21)]
    writes = [env.write_line(line, sized_line(rng, 3), identifier=1) for line in lines]
    await env.wait(writes)
    # Free a run of 3 away from the line that grows, then grow it from 3 to 4 segments.
    await env.wait([env.write_line(lines[5], bytes(64), identifier=2)])
    await env.cycles(20)
    compactions = await env.reg_read("CNT_COMPACTIONS")
    grow = env.write_line(lines[0], sized_line(rng, 4), identifier=3)
    placed = env.write_line(lines[5], sized_line(rng, 2), identifier=4, delay=1)
    behind = env.write_line(lines[1], sized_line(rng, 1), identifier=5, delay=2)
    await env.wait([grow, placed, behind])
    await env.cycles(100)
    env.result("review_grow_compactions", await env.reg_read("CNT_COMPACTIONS") - compactions, "compactions")
    await env.read_back(lines)
    await finish(env)


# CASE 5: NO-ALLOCATE READS OF ONE ABSENT LINE
@cocotb.test()
async def test_review_no_allocate_double_read(dut):
    env, rng = await start(dut)
    await env.set_ctrl(COMP_EN | COMPACT_EN)
    good = address(0x60, 270)
    bad = ERROR_BASE | address(0x61, 271)
    env.preload(good, random_line(rng))
    for line in (good, bad):
        for gap in (1, 2):
            reads = [env.read(line, identifier=1, delay=2), env.read(line + 32, identifier=2, length=0, delay=2 + gap)]
            await env.wait(reads)
            apart = reads[1].handshake_cycle - reads[0].handshake_cycle
            env.log.info("reads of %#x accepted %d cycles apart, %d fills", line, apart,
                         env.downstream.fill_count.get(line, 0))
    await env.set_ctrl(ALLOC_EN | COMP_EN | COMPACT_EN)
    await env.read_back([good])
    await finish(env)


# CASE 5 UNDER LOAD: READS OF A NO-ALLOCATE LINE AROUND THE MOMENT IT IS LET GO
KEEP_IDLE = 15  # cycles without a merged read after which a no-allocate line is let go
KEEP_LIMIT = 255  # cycles after the fill's last beat
# The specification gives no time for letting go to take effect. A merge reaches the MSHR two
# stages after it is decided in T2, and the RELEASE is issued a cycle after the bound and needs two
# more to reach T2, so we allow 5 cycles either side of the idle bound. The 255-cycle bound gets 10,
# because the fill's last beat also has a way to go before the MSHR counts from it.
IDLE_MARGIN = 5
LIMIT_MARGIN = 10


class FillLog:
    """Fill ARs and last fill beats of one line, as the downstream port shows them."""

    def __init__(self, env, line):
        self.env = env
        self.line = line
        self.issued = []  # cycle each fill AR of the line was seen, at most one late
        self.ended = []  # cycle of the last R beat of each fill
        self.task = cocotb.start_soon(self._watch())

    async def _watch(self):
        env = self.env
        downstream = env.downstream
        count = downstream.fill_count.get(self.line, 0)
        end = downstream.fill_done.get(self.line)
        reported = False
        while True:
            await RisingEdge(env.dut.clk)
            now = downstream.fill_count.get(self.line, 0)
            self.issued += [env.cycle] * (now - count)
            count = now
            if downstream.fill_done.get(self.line) != end:
                end = downstream.fill_done[self.line]
                self.ended.append(end)
            if not reported and list(downstream.fills.values()).count(self.line) > 1:
                env.error(f"cycle {env.cycle}: two fills of {self.line:#x} are outstanding at once")
                reported = True

    def issued_between(self, first, last):
        return [cycle for cycle in self.issued if first < cycle <= last]


def answered(read, cycle):
    return read.done and read.done_cycle <= cycle


async def held_fill_stream(env, rng, line, others, held_for, log):
    """Reads of the line every cycle while its fill data are held, then the release. Returns the
    reads of the line and the cycle of the fill's last beat, after which fill data are held again."""
    ended = len(log.ended)
    issued = len(log.issued)
    env.hold_downstream(["r"])
    first = env.cycle + 2
    reads = []
    for index in range(held_for):
        delay = first - env.cycle + index
        if index % 7 == 3:
            env.read(rng.choice(others), identifier=0x40 + index % 3, delay=delay)
        elif index % 3:
            reads.append(env.read(line + 32 * rng.randrange(2), identifier=index % 16, length=0, delay=delay))
        else:
            reads.append(env.read(line, identifier=index % 16, delay=delay))
    await env.cycles(held_for + 8)
    if len(log.issued) - issued != 1:
        env.error(f"{len(log.issued) - issued} fills of {line:#x} while its fill data were held, expected 1")
    env.hold_downstream(["r"], held=False)
    await until(env, lambda: len(log.ended) > ended, 400, f"the last beat of the fill of {line:#x}")
    env.hold_downstream(["r"])
    return reads, log.ended[ended]


def load_read(env, rng, others, cycle, index):
    return env.read(rng.choice(others), identifier=0x40 + index % 3, delay=cycle - env.cycle)


async def settle(env, reads, quiet=24, limit=600):
    """Wait until no read of the list has finished for quiet cycles. Returns that cycle."""
    start = env.cycle
    while True:
        done = sum(read.done for read in reads)
        await env.cycles(quiet)
        if sum(read.done for read in reads) == done or env.cycle - start > limit:
            return env.cycle


class Probe:
    """A read of a no-allocate line after a gap, and the read of the line ahead of it."""

    def __init__(self, line, previous, probe, flags, merged):
        self.line = line
        self.previous = previous
        self.probe = probe
        self.kept = flags[0]
        self.followers_kept = all(flags)
        self.merged = merged  # reads ahead of the probe answered from the kept fill, after the backlog

    def idle(self, quickest):
        """Least and most cycles from the read ahead being taken on to the probe's AR handshake.

        The read ahead is taken on after its own handshake, and at the latest its quickest latency
        before its first R beat. The probe counts from its handshake, where a request takes effect.
        """
        latest = max(self.previous.handshake_cycle, self.previous.first_beat_cycle - quickest)
        return self.probe.handshake_cycle - latest, self.probe.handshake_cycle - self.previous.handshake_cycle


async def probe_episode(env, rng, line, others, held_for, gap, log, failing):
    """After the fill, reads of the line every 8 cycles until the held reads are answered, then one
    read gap cycles after the last of them and two more 3 and 6 cycles later, with fill data held.
    Returns a Probe for a line whose fill succeeds."""
    held, fill_end = await held_fill_stream(env, rng, line, others, held_for, log)
    before = []
    index = 0
    # Reads held on a failed fill may wait for a new one, so that case only counts four reads.
    while len(before) < 4 or not failing and (not all(read.done for read in held)
                                              or env.cycle < max(read.done_cycle for read in held) + 32):
        before.append(env.read(line + 32 * (index % 2), identifier=0x20 + index % 16, length=0))
        await env.cycles(4)
        load_read(env, rng, others, env.cycle + 1, index)
        await env.cycles(4)
        index += 1
        if env.cycle - fill_end > KEEP_LIMIT - 90:
            env.error(f"the reads of {line:#x} held on its fill were not answered {KEEP_LIMIT - 90} cycles after it")
            env.check()
    previous = before[-1]
    await until(env, lambda: previous.handshake_cycle is not None, 64, "the AR of the last read before the probe")
    probe_at = previous.handshake_cycle + gap
    for cycle in range(previous.handshake_cycle + 8, probe_at - 1, 4):
        load_read(env, rng, others, cycle, cycle)
    probe = env.read(line, identifier=0x30, delay=probe_at - env.cycle)
    after = [env.read(line + 32, identifier=0x31, length=0, delay=probe_at + 3 - env.cycle),
             env.read(line, identifier=0x32, delay=probe_at + 6 - env.cycle)]
    await env.cycles(probe_at + 8 - env.cycle)
    seen = await settle(env, held + before + [probe] + after)
    gap = probe.handshake_cycle - previous.handshake_cycle
    kept = answered(probe, seen)
    opened = log.issued_between(fill_end, seen)
    opened_before = log.issued_between(fill_end, probe.handshake_cycle)
    env.hold_downstream(["r"], held=False)
    await env.wait(held + before + [probe] + after)
    await env.drain()
    await env.cycles(60)

    if probe.handshake_cycle - fill_end > KEEP_LIMIT - 2 * LIMIT_MARGIN:
        env.error(f"the probe of {line:#x} came {probe.handshake_cycle - fill_end} cycles after the fill")
    if failing:
        # The specification does not say whether a failed fill is kept, so only the responses count.
        env.log.info("line %#x: probe %d cycles after the previous read, %s", line, gap, "kept" if kept else "let go")
        return None
    if opened_before or any(not answered(read, seen) for read in held + before):
        env.error(f"reads of {line:#x} at most 8 cycles apart after its fill did not all share it")
    # Once a read starts a new fill, the reads behind it share that fill.
    flags = [answered(read, seen) for read in [probe] + after]
    if flags != sorted(flags, reverse=True) or len(opened) != (0 if all(flags) else 1):
        env.error(f"{len(opened)} fills of {line:#x} after the probe, and the probe and the two reads behind it"
                  f" were answered from the kept fill as {flags}")
    settled = max(read.done_cycle for read in held)
    return Probe(line, previous, probe, flags, [read for read in before if read.handshake_cycle > settled])


def judge_probes(env, probes):
    """The idle bound, judged on every probe with the latencies of the merged reads of its line."""
    near = []
    for line in {probe.line for probe in probes}:
        own = [probe for probe in probes if probe.line == line]
        quickest = min(read.latency for probe in own for read in probe.merged)
        for probe in own:
            least, most = probe.idle(quickest)
            env.log.info("line %#x: probe %d to %d cycles after the previous read was taken on, %s%s", line,
                         least, most,
                         "kept" if probe.kept else "let go",
                         ", the reads behind it not" if probe.kept and not probe.followers_kept else "")
            if probe.kept and least >= KEEP_IDLE + 1 + IDLE_MARGIN:
                env.error(f"a read of {line:#x} was answered from a fill kept for {least} cycles without a read")
            if not probe.kept and most <= KEEP_IDLE - IDLE_MARGIN:
                env.error(f"a read of {line:#x} started a new fill {most} cycles after the last read was taken on")
            if probe.kept and most <= KEEP_IDLE - IDLE_MARGIN and not probe.followers_kept:
                env.error(f"a read of {line:#x} 3 or 6 cycles behind a merged read started a new fill")
            if least <= KEEP_IDLE + 2 and most >= KEEP_IDLE - 2:
                near.append(probe)
    return near


async def limit_episode(env, rng, line, others, held_for, log):
    """After the fill, reads of the line every 5 to 9 cycles until 300 cycles after its last beat,
    one of them offered 255 cycles after it, with fill data held. Returns how long the fill was kept."""
    held, fill_end = await held_fill_stream(env, rng, line, others, held_for, log)
    offsets = []
    offset = env.cycle - fill_end + 2
    while offset < 300:
        offsets.append(offset)
        step = rng.randint(5, 9)
        if offset < KEEP_LIMIT < offset + step:
            step = KEEP_LIMIT - offset
        offset += step
    reads = []
    for index, offset in enumerate(offsets):
        reads.append(env.read(line + 32 * (index % 2), identifier=0x20 + index % 16, length=0,
                              delay=fill_end + offset - env.cycle))
        if index + 1 == len(offsets) or offsets[index + 1] > offset + 2:
            load_read(env, rng, others, fill_end + offset + 2, index)
    await env.cycles(fill_end + 300 - env.cycle)
    seen = await settle(env, held + reads)
    opened = log.issued_between(fill_end, seen)
    kept = [read for read in reads if answered(read, seen)]
    env.hold_downstream(["r"], held=False)
    await env.wait(held + reads)
    await env.drain()
    await env.cycles(60)

    at_limit = [read for read in reads if abs(read.start_cycle - fill_end - KEEP_LIMIT) <= 2]
    if not at_limit or not opened:
        env.error(f"the stream of {line:#x} offered {len(at_limit)} reads within 2 cycles of the 255-cycle bound"
                  f" and saw {len(opened)} fills after it")
    if any(not answered(read, seen) for read in held):
        env.error(f"reads of {line:#x} taken while its fill was held were not all answered from it")
    flags = [answered(read, seen) for read in reads]
    if flags != sorted(flags, reverse=True) or len(opened) != 1:
        env.error(f"{len(opened)} fills of {line:#x} after the kept one, and the reads answered from it are not"
                  " the earliest ones")

    # Reads count from their handshake, as the probes do.
    for read in reads:
        since = read.handshake_cycle - fill_end
        if read in kept and since >= KEEP_LIMIT + LIMIT_MARGIN:
            env.error(f"a read of {line:#x} {since} cycles after its fill was answered from it")
        if read not in kept and since <= KEEP_LIMIT - LIMIT_MARGIN:
            env.error(f"a read of {line:#x} {since} cycles after its fill, in a stream with gaps of at most 9"
                      " cycles, started a new fill")
    kept_for = max((read.handshake_cycle - fill_end for read in kept), default=0)
    env.log.info("line %#x: kept for reads up to %d cycles after its fill", line, kept_for)
    return kept_for


@cocotb.test()
async def test_review_release_under_read_stream(dut):
    """With ALLOC_EN 0 a stream of reads of one absent line meets the moment the slice lets the line go.

    Every episode offers reads of the line every cycle while its fill data are held, releases them
    and holds fill data again from the fill's last beat, so a read that starts a new fill stays
    unanswered until nothing else finishes. Probe episodes then read the line every 8 cycles, leave a
    gap of 6 to 28 cycles and read it again. Limit episodes keep reading it every 5 to 9 cycles until
    300 cycles after the fill, one read landing on the 255th. Hits to other lines run between them.
    """
    env, rng = await start(dut)
    good = [address(0x90 + index, 280 + index) for index in range(3)]
    failing = [ERROR_BASE | address(0x98 + index, 290 + index) for index in range(2)]
    others = [address(0xA0 + index, 300 + index, index % 4) for index in range(12)]
    for line in good + others:
        env.preload(line, random_line(rng))
    await env.read_back(others)
    await env.set_ctrl(COMP_EN | COMPACT_EN)
    logs = {line: FillLog(env, line) for line in good + failing}

    held_for = [8, 12, 16]
    probes = []
    for index, gap in enumerate((6, 12, 14, 15, 16, 17, 18, 19, 20, 22, 24, 28)):
        line = good[index % len(good)]
        probes.append(await probe_episode(env, rng, line, others, held_for[index % 3], gap, logs[line], False))
    kept_for = [await limit_episode(env, rng, good[index], others, held_for[index + 1], logs[good[index]])
                for index in range(2)]
    for index, gap in enumerate((8, 20)):
        for line in failing:
            await probe_episode(env, rng, line, others, held_for[index], gap, logs[line], True)

    # Stimulus: probes within 2 cycles of the idle bound, and probes on both sides of it.
    near = judge_probes(env, probes)
    if not near or {probe.kept for probe in probes} != {True, False}:
        env.error(f"{len(near)} probes came within 2 cycles of the idle bound, and the probes were"
                  f" {sorted({probe.kept for probe in probes})} kept")
    gaps = [probe.probe.handshake_cycle - probe.previous.handshake_cycle for probe in probes]
    env.result("review_release_near_bound_probes", len(near), "reads")
    env.result("review_release_longest_kept_gap",
               max((gap for gap, probe in zip(gaps, probes) if probe.kept), default=0), "cycles")
    env.result("review_release_shortest_released_gap",
               min((gap for gap, probe in zip(gaps, probes) if not probe.kept), default=0), "cycles")
    env.result("review_release_kept_after_fill", min(kept_for), "cycles")
    for log in logs.values():
        log.task.cancel()

    await env.set_ctrl(ALLOC_EN | COMP_EN | COMPACT_EN)
    await env.read_back(good + others)
    await finish(env)


# CASE 7: A FULL-LINE WRITE WAITS FOR THE ENGINE BEHIND A BURST OF FILLS THAT NEED IT
@cocotb.test()
async def test_review_engine_turn_under_install_stream(dut):
    """Eight fills and a full-line write each need a compaction. The write arrives while the first fill
    is being placed, and the specification lets it wait for that set and one set of each other kind."""
    env, rng = await start(dut)
    write_set = 300
    fill_sets = [320 + 37 * index for index in range(8)]
    targets = {}
    lines = []
    for set_index in [write_set] + fill_sets:
        # 21 lines of 3 segments, then one of them zeroed: 4 free segments in runs of 3 and 1.
        own = [address(0x50 + index // 4, set_index, index % 4) for index in range(21)]
        await env.wait([env.write_line(line, sized_line(rng, 3), identifier=1) for line in own])
        await env.wait([env.write_line(own[5], bytes(64), identifier=2)])
        targets[set_index] = address(0x55, set_index, 1)  # absent line of a resident super-block
        lines += own + [targets[set_index]]
    await env.cycles(20)

    # Raw lines arrive together from memory, so their INSTALLs reach the engine one behind the other.
    for set_index in fill_sets:
        env.preload(targets[set_index], random_line(rng))
    env.hold_downstream(["r"])
    reads = [env.read(targets[set_index], identifier=3 + index) for index, set_index in enumerate(fill_sets)]
    await env.cycles(150)
    before = await env.reg_read("CNT_COMPACTIONS")
    env.hold_downstream(["r"], held=False)
    await env.cycles(12)
    write = env.write_line(targets[write_set], random_line(rng), identifier=12)
    await env.wait([write])
    ahead = await env.reg_read("CNT_COMPACTIONS") - before
    await env.wait(reads)
    total = ahead
    for _ in range(100):
        total = await env.reg_read("CNT_COMPACTIONS") - before
        if total >= len(fill_sets) + 1:
            break
        await env.cycles(20)

    env.result("review_engine_turn_compactions_ahead_of_write", ahead, "compactions")
    env.result("review_engine_turn_compactions", total, "compactions")
    if total != len(fill_sets) + 1:
        env.error(f"{total} compactions for {len(fill_sets)} fills and one write, each of which needs one")
    if ahead > 2:
        env.error(f"the write's B came after {ahead} finished compactions, but it may wait only for the set in"
                  " progress and one set of the fills")
    await env.read_back(lines)
    await finish(env)


# CASE 8: A READ REPLAYED ON A COMPACTION LOCK BEHIND THE COMMITS THE UNLOCK WAKES
OWN_SET_WAIT_LIMIT = 48
SEGMENTS = 64


class SegmentMap:
    """Runs of one set placed lowest first, and compacted by sliding the live runs down."""

    def __init__(self):
        self.runs = {}  # line -> (start, size)

    def free_runs(self, ignore=None):
        used = [False] * SEGMENTS
        for line, (first, size) in self.runs.items():
            if line != ignore:
                for segment in range(first, first + size):
                    used[segment] = True
        runs = []
        first = None
        for segment, busy in enumerate(used + [True]):
            if not busy and first is None:
                first = segment
            elif busy and first is not None:
                runs.append((first, segment - first))
                first = None
        return runs

    def _choice(self, line, size, own_free):
        runs = self.free_runs(line if own_free else None)
        first = next((first for first, length in runs if length >= size), None)
        if first is not None:
            return "fit", first
        own = 0 if own_free else self.runs.get(line, (0, 0))[1]
        if sum(length for _, length in self.free_runs(line)) - own >= size:
            return "compact", None
        return "evict", None

    def store(self, line, size):
        """Place the line with its new size. The outcome must not depend on whether its own old run
        counts as free, so the prediction holds for either reading."""
        if size == 0:
            self.runs[line] = (0, 0)
            return "fit"
        choice = self._choice(line, size, own_free=True)
        if choice != self._choice(line, size, own_free=False):
            raise AssertionError(f"storing {line:#x} with {size} segments depends on its own old run")
        result, first = choice
        if result == "fit":
            self.runs[line] = (first, size)
        elif result == "compact":
            top = 0
            for other, (_, other_size) in sorted(self.runs.items(), key=lambda item: item[1][0]):
                if other != line and other_size:
                    self.runs[other] = (top, other_size)
                    top += other_size
            self.runs[line] = (top, size)
        return result


def raw_grow_write(env, rng, line, identifier, delay):
    """Strobed single-beat write of bytes 8 to 31 that leaves the line raw."""
    current = env.model.line(line)
    while True:
        chunk = random_line(rng)[:24]
        if compress(current[:8] + chunk + current[32:])[0] == RAW_SIZE:
            data = int.from_bytes(bytes(8) + chunk, "little")
            return env.write_partial(line, data, identifier, strobes=((1 << 24) - 1) << 8, delay=delay)


async def build_spread_set(env, rng, set_index, first_tag):
    """Eight super-blocks of lines of 1, 2, 3 and 2 segments, the last one 1, 2, 4 and 1, then the
    3-segment line of the first seven zeroed. That leaves 21 free segments in runs of 3."""
    layout = SegmentMap()
    lines = {}
    for sblock in range(8):
        for index, size in enumerate((1, 2, 4, 1) if sblock == 7 else (1, 2, 3, 2)):
            line = address(first_tag + sblock, set_index, index)
            lines[sblock, index] = line
            await env.wait([env.write_line(line, sized_line(rng, size), identifier=1)])
            if layout.store(line, size) != "fit":
                raise AssertionError(f"{line:#x} does not fit while set {set_index} is built")
    for sblock in range(7):
        await env.wait([env.write_line(lines[sblock, 2], bytes(64), identifier=1)])
        layout.store(lines[sblock, 2], 0)
    await env.cycles(20)
    return layout, lines


@cocotb.test()
async def test_review_lock_wait_with_commits_behind(dut):
    """A read replayed on a compaction lock waits behind the four COMMITs that the unlock wakes too.

    A partial write grows a line from 1 segment to 4 in a set with 21 free segments and no run of 4,
    so the set compacts, and four more partial writes that each grow a line of the set to 4 segments
    follow it. Their second passes find no run until the compaction has gathered the free segments
    above the packed lines, so they wait behind the lock. A read of another line of the set lands on
    the lock. Its wait is its first R beat less its AR handshake and less the same read's unloaded
    latency, and the specification allows 48 cycles. The writes and the read are placed at several
    offsets from the first write, and four trials leave out the four writes for comparison.
    """
    env, rng = await start(dut, watchdog=6000)
    # (write offsets, read offset, line of the read) from the AW of the first growing write
    trials = [((1, 2, 3, 4), 8, (7, 2)), ((1, 2, 3, 4), 14, (4, 1)), ((1, 2, 3, 4), 18, (7, 2)),
              ((1, 2, 3, 4), 20, (7, 2)), ((1, 2, 3, 4), 22, (4, 1)), ((1, 2, 3, 4), 26, (7, 2)),
              ((1, 2, 3, 4), 32, (4, 1)), ((2, 4, 6, 8), 20, (7, 2)), ((2, 4, 6, 8), 24, (4, 1)),
              ((), 18, (7, 2)), ((), 20, (7, 2)), ((), 22, (4, 1)), ((), 24, (7, 2))]
    touched = []
    waits = {True: [], False: []}  # by whether the growing writes ran behind the first
    # Limit misses are raised at the end, so every trial runs.
    problems = []
    for trial, (write_offsets, read_offset, read_key) in enumerate(trials):
        set_index = 560 + 37 * trial
        layout, lines = await build_spread_set(env, rng, set_index, 0x40 + 8 * trial)
        touched += lines.values()
        grow = lines[3, 0]
        growing = [lines[1, 0], lines[5, 0], lines[6, 3], lines[7, 0]][:len(write_offsets)]
        if layout.store(grow, RAW_SIZE) != "compact":
            raise AssertionError("the layout does not force a compaction")
        for line in growing:
            if layout.store(line, RAW_SIZE) != "fit":
                raise AssertionError(f"{line:#x} finds no run after the compaction")
        target = lines[read_key]
        probe = env.read(target, identifier=9)
        await env.wait([probe])
        await env.cycles(20)
        unloaded = probe.latency
        compactions = await env.reg_read("CNT_COMPACTIONS")
        stall = await env.reg_read("CNT_COMPACT_STALL")

        first = env.cycle + 4
        writes = [raw_grow_write(env, rng, grow, 1, first - env.cycle)]
        writes += [raw_grow_write(env, rng, line, 2 + index, first + offset - env.cycle)
                   for index, (line, offset) in enumerate(zip(growing, write_offsets))]
        read = env.read(target, identifier=9, delay=first + read_offset - env.cycle)
        await env.wait(writes + [read])
        await env.cycles(60)
        wait = read.latency - unloaded
        waits[bool(write_offsets)].append(wait)
        compacted = await env.reg_read("CNT_COMPACTIONS") - compactions
        stalled = await env.reg_read("CNT_COMPACT_STALL") - stall
        env.log.info("set %d: writes at +%s, read of %s at +%d (AR %d cycles after the first AW) waited %d cycles"
                     " beyond its unloaded %d, B of the writes %s cycles after the first AW, %d compactions,"
                     " %d stall cycles", set_index, list(write_offsets), read_key, read_offset,
                     read.handshake_cycle - writes[0].handshake_cycle, wait, unloaded,
                     [write.done_cycle - writes[0].handshake_cycle for write in writes], compacted, stalled)
        if compacted != 1:
            problems.append(f"set {set_index} compacted {compacted} times, but the case needs exactly one compaction")
        if wait > OWN_SET_WAIT_LIMIT:
            problems.append(f"a read of {target:#x} {read_offset} cycles after the growing write, with growing"
                            f" writes behind it at +{list(write_offsets)}, waited {wait} cycles beyond its unloaded"
                            f" {unloaded}")
        await env.read_back(lines.values())

    env.result("review_lock_wait", max(waits[True]), "cycles")
    env.result("review_lock_wait_without_commits", max(waits[False]), "cycles")
    await env.read_back(touched)
    for problem in problems:
        env.error(problem)
    await finish(env)


async def build_packed_set(env, rng, set_index, first_tag):
    """The lines of build_spread_set with the same sizes, but with the 3-segment lines of the first
    seven super-blocks zero from the start, so that the 21 free segments form one run at the top."""
    layout = SegmentMap()
    lines = {}
    for sblock in range(8):
        for index, size in enumerate((1, 2, 4, 1) if sblock == 7 else (1, 2, 0, 2)):
            line = address(first_tag + sblock, set_index, index)
            lines[sblock, index] = line
            await env.wait([env.write_line(line, sized_line(rng, size) if size else bytes(64), identifier=1)])
            if layout.store(line, size) != "fit":
                raise AssertionError(f"{line:#x} does not fit while set {set_index} is built")
    await env.cycles(20)
    return layout, lines


# (super-block, line) of the requests of test_review_lock_wait_woken_requests
WOKEN_GROW = (3, 0)
WOKEN_GROWING = [(1, 0), (5, 0), (6, 3), (7, 0)]
WOKEN_WRITTEN = [(sblock, 1) for sblock in range(7)]
WOKEN_GROWN = [(0, 0)]  # a full-line write from 1 segment to 2, which takes a new run
WOKEN_READ_OFFSETS = range(10, 50)
WOKEN_WRITE_OFFSETS = range(12, 44, 4)


@cocotb.test()
async def test_review_lock_wait_woken_requests(dut):
    """As many requests to a compacting set as can arrive while it is locked, and their waits.

    A partial write grows a line of a set with 21 free segments in runs of 3, so the set compacts,
    and four partial writes that grow other lines of the set follow it. One of them finds the commit
    queue full. Single-beat reads of the other lines of the set are then offered every cycle for 40
    cycles and full-line writes that keep their size every 4 cycles, so that the lock wakes the most
    requests the channels can bring in its time, each kind of request among them. The same stream
    runs first on a set with the same lines packed, where every write finds a run. Each request's
    latency (from the first cycle it is offered to its first R beat or its B) less its latency in that
    stream must be at most 48 cycles. The growing write itself is only reported.
    """
    env, rng = await start(dut, watchdog=6000)
    packed_layout, packed = await build_packed_set(env, rng, 420, 0x80)
    layout, spread = await build_spread_set(env, rng, 421, 0x90)
    if layout.store(spread[WOKEN_GROW], RAW_SIZE) != "compact":
        raise AssertionError("the layout does not force a compaction")
    if packed_layout.store(packed[WOKEN_GROW], RAW_SIZE) != "fit":
        raise AssertionError("the packed set does not place the growing write")
    for key in WOKEN_GROWING:
        for lines, one in ((spread, layout), (packed, packed_layout)):
            if one.store(lines[key], RAW_SIZE) != "fit":
                raise AssertionError(f"{lines[key]:#x} finds no run after the first write")
    for key in WOKEN_GROWN:
        for lines, one in ((spread, layout), (packed, packed_layout)):
            if one.store(lines[key], 2) != "fit":
                raise AssertionError(f"{lines[key]:#x} finds no run of 2 after the growing writes")
    busy = {WOKEN_GROW, *WOKEN_GROWING, *WOKEN_WRITTEN, *WOKEN_GROWN}
    readable = [key for key in sorted(spread) if key not in busy]

    async def stream(lines):
        first = env.cycle + 4
        requests = [("grow write", raw_grow_write(env, rng, lines[WOKEN_GROW], 1, first - env.cycle))]
        for index, key in enumerate(WOKEN_GROWING):
            requests.append(("growing write", raw_grow_write(env, rng, lines[key], 2 + index,
                                                             first + 1 + index - env.cycle)))
        written = [(key, 2) for key in WOKEN_WRITTEN[:4] + WOKEN_GROWN + WOKEN_WRITTEN[4:]]
        for index, ((key, size), offset) in enumerate(zip(written, WOKEN_WRITE_OFFSETS)):
            requests.append(("full-line write", env.write_line(lines[key], sized_line(rng, size),
                                                                identifier=8 + index, delay=first + offset - env.cycle)))
        for index, offset in enumerate(WOKEN_READ_OFFSETS):
            requests.append(("read", env.read(lines[readable[index % len(readable)]], identifier=16 + index % 32,
                                              length=0, delay=first + offset - env.cycle)))
        await env.wait([request for _, request in requests])
        await env.cycles(60)
        return [(kind, (request.first_beat_cycle if kind == "read" else request.done_cycle) - request.start_cycle)
                for kind, request in requests]

    compactions = await env.reg_read("CNT_COMPACTIONS")
    reference = await stream(packed)
    if await env.reg_read("CNT_COMPACTIONS") != compactions:
        env.error("the stream on the packed set compacted it, so it is no reference")
    compactions = await env.reg_read("CNT_COMPACTIONS")
    loaded = await stream(spread)
    compacted = await env.reg_read("CNT_COMPACTIONS") - compactions
    if compacted != 1:
        env.error(f"the spread set compacted {compacted} times, but the case needs exactly one compaction")

    added = {}
    for (kind, with_lock), (_, without) in zip(loaded, reference):
        added.setdefault(kind, []).append(with_lock - without)
    for kind, values in added.items():
        env.log.info("%s: added by the compaction %s", kind, values)
        env.result(f"review_woken_{kind.replace(' ', '_').replace('-', '_')}_added", max(values), "cycles")
    waits = [value for kind, values in added.items() if kind != "grow write" for value in values]
    env.result("review_woken_requests", len(waits), "requests")
    late = [value for value in waits if value > OWN_SET_WAIT_LIMIT]
    if late:
        env.error(f"{len(late)} of {len(waits)} requests to the compacting set waited more than"
                  f" {OWN_SET_WAIT_LIMIT} cycles beyond the same stream without the compaction, up to {max(late)}")
    await env.read_back(list(packed.values()) + list(spread.values()))
    await finish(env)
