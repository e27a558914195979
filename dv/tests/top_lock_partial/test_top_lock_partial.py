"""Partial writes to a set while it is locked for compaction, checked against the reference model."""

import random

import cocotb
from cocotb.triggers import RisingEdge

import cover_points
from coo_model.axi import BEAT_BYTES, LINE_BYTES
from coo_model.compression import RAW_SIZE, compress
from llc_env import LlcEnv, sample
from set_layout import FragmentedSet, fragmented_plan, grow_write, holed_choices, sized_line
from traffic import SET_SHIFT, SETS, address, random_line

SET_MASK = SETS - 1
ELEMENT_BYTES = 8
FLUSH_PATIENCE = 2000
MEMORY_LATENCY = (20, 60)
T2_DELAY = 4  # cycles from an address handshake to T2 of its first pass


async def start(dut, **options):
    env = await LlcEnv.create(dut, **options)
    return env, random.Random(env.rng.random()), LockWatch(env)


async def finish(env):
    await env.drain()
    env.check()
    cover_points.export()


def set_of(line):
    return line >> SET_SHIFT & SET_MASK


# LOCK WATCH
class LockWatch:
    """Cycles of every compaction lock, read from the status interface inside the slice.

    The lock cannot be seen at the ports. The tests use these cycles to place requests and to report
    which ones met the lock, never to decide an expected value.
    """

    def __init__(self, env):
        self.env = env
        self.locks = []  # {"set", "start", "reads", "end"}
        cocotb.start_soon(self._run())

    async def _run(self):
        status = self.env.dut.status
        edge = RisingEdge(self.env.dut.clk)
        current = None
        while True:
            await edge
            if not sample(status.lock_valid):
                current = None
                continue
            set_index = sample(status.lock_set)
            if current is None or current["set"] != set_index:
                current = {"set": set_index, "start": self.env.cycle, "reads": None, "end": self.env.cycle}
                self.locks.append(current)
            if current["reads"] is None and sample(status.lock_reads):
                current["reads"] = self.env.cycle
            current["end"] = self.env.cycle

    def since(self, cycle, set_index=None):
        return [lock for lock in self.locks
                if lock["start"] >= cycle and (set_index is None or lock["set"] == set_index)]

    def passing(self, request):
        """True when the request's first pass could reach T2 in a lock of its set before lock_reads."""
        if request.handshake_cycle is None:
            return False
        arrival = request.handshake_cycle + T2_DELAY
        return any(lock["set"] == set_of(request.request.line) and lock["reads"] is not None
                   and lock["start"] <= arrival and request.handshake_cycle < lock["reads"]
                   for lock in self.locks)

    async def wait_lock(self, set_index, since, limit=400):
        """The lock of the set that starts from cycle since on, once it is seen."""
        while True:
            locks = self.since(since, set_index)
            if locks:
                return locks[0]
            if self.env.cycle - since > limit:
                self.env.error(f"set {set_index} was not locked within {limit} cycles of cycle {since}")
                self.env.check()
            await self.env.cycles(1)

    def within(self, cycle, set_index):
        return any(lock["set"] == set_index and lock["start"] <= cycle <= lock["end"] for lock in self.locks)


# PARTIAL WRITE DATA
def partial_beats(rng, current, size=None, tries=4000):
    """(beats, merged) of a write that strobes one to three 8-byte elements of the line.

    With a size, the merged line compresses to exactly that many segments. Beats are one (data,
    strobes) pair per 32-byte half, with no strobe in a half that is not written.
    """
    base = int.from_bytes(current[:ELEMENT_BYTES], "little")
    for _ in range(tries):
        elements = rng.sample(range(LINE_BYTES // ELEMENT_BYTES), rng.randint(1, 3))
        reach = rng.choice((0, 100, 1 << 30, None))
        merged = bytearray(current)
        for element in elements:
            if reach is None:
                value = rng.getrandbits(64)
            else:
                value = (base + rng.randint(-reach, reach)) % (1 << 64)
            merged[ELEMENT_BYTES * element:ELEMENT_BYTES * (element + 1)] = value.to_bytes(ELEMENT_BYTES, "little")
        if size is not None and compress(bytes(merged))[0] != size:
            continue
        beats = []
        for half in (0, 1):
            strobes = 0
            for element in elements:
                lane = ELEMENT_BYTES * element - BEAT_BYTES * half
                if 0 <= lane < BEAT_BYTES:
                    strobes |= (1 << ELEMENT_BYTES) - 1 << lane
            beats.append((int.from_bytes(merged[BEAT_BYTES * half:BEAT_BYTES * (half + 1)], "little"), strobes))
        return beats, bytes(merged)
    return None, None


def partial_write(env, rng, line, size=None, identifier=0, delay=0):
    """A partial write drawn from the line as the model holds it now. A write whose strobes fall in one
    half goes as a single beat to that half."""
    beats, _ = partial_beats(rng, env.model.line(line), size)
    if beats is None:
        beats, _ = partial_beats(rng, env.model.line(line))
    used = [half for half in (0, 1) if beats[half][1]]
    if len(used) == 1:
        data, strobes = beats[used[0]]
        return env.write_partial(line + BEAT_BYTES * used[0], data, identifier, strobes=strobes, delay=delay)
    return env.write(line, beats, identifier, delay=delay)


def reachable_size(env, line, grow=False):
    """A size that a partial write can give the line: its own, or one more where it can grow."""
    size = compress(env.model.line(line))[0]
    if grow:
        return min(size + 1, RAW_SIZE)
    return size


# CHECKS
async def flush_and_check(env, sets, lines):
    """Flush every way of the sets and compare memory with the model, then read every line back.

    Memory answers at once here, because the read-back of one ID waits for each miss in turn.
    """
    env.set_memory_latency()
    for set_index in sets:
        await env.maint_set(set_index, flush=True)
        waiting = [line for line in lines
                   if set_of(line) == set_index and env.memory_line(line) != env.model.line(line)]
        cleared = env.cycle
        while waiting and env.cycle - cleared < FLUSH_PATIENCE:
            await env.cycles(1)
            waiting = [line for line in waiting if env.memory_line(line) != env.model.line(line)]
        for line in waiting[:8]:
            env.error(f"memory does not hold the data of {line:#x} {FLUSH_PATIENCE} cycles after set {set_index}"
                      f" was flushed")
    await env.drain()
    env.model.forget_residency(lines)
    await env.read_back(lines)


def require_passing(env, watch, writes, what):
    passed = [write for write in writes if watch.passing(write)]
    env.result(f"{what}_partial_writes_in_lock", len(passed), "writes")
    if not passed:
        env.error(f"{what}: no partial write to a locked set was accepted before its lock_reads, so the lock rule"
                  f" for partial writes was not exercised (locks {watch.locks[-4:]})")
    return passed


async def compacting_set(env, rng, set_index, plan, holes, grow):
    fragmented = FragmentedSet(set_index, plan, holes)
    await fragmented.build(env, rng)
    if fragmented.layout.outcome(grow, RAW_SIZE)[0] != "compact":
        raise AssertionError(f"growing {grow:#x} does not compact set {set_index}")
    return fragmented


# GROWING WRITES
def grow_line(env, rng, grow_kind, line, identifier=1, delay=0):
    if grow_kind == "partial":
        return grow_write(env, rng, line, RAW_SIZE, identifier=identifier, delay=delay)
    return env.write_line(line, sized_line(rng, RAW_SIZE), identifier=identifier, delay=delay)


# EVERY CASE IN ONE LOCK
def case_groups(lines):
    """Requests of each case as (kind, line) in the order they are offered."""
    return [
        [("full", lines["held"]), ("partial", lines["held"]), ("read", lines["held"])],
        [("partial", lines["kept"])],
        [("partial", lines["absent"]), ("read", lines["absent"]), ("partial", lines["absent"])],
        [("partial", lines["grow"]), ("read", lines["grow"])],
        [("partial", lines["doubled"]), ("partial", lines["doubled"]), ("read", lines["doubled"])],
        [("growing partial", lines["growing"])],
        [("partial", lines["followed"]), ("full", lines["followed"]), ("read", lines["followed"])],
        [("partial", lines["second absent"])],
        [("partial", lines["newcomer"])],
    ]


def offer_cases(env, rng, groups):
    """Offer the writes one per cycle from the next cycle, each read one cycle after the write before it.
    Returns every request and the partial writes."""
    requests = []
    partials = []
    slot = 0
    for group in groups:
        for kind, line in group:
            if kind == "read":
                requests.append(env.read(line, identifier=8 + len(requests) % 4, delay=slot + 1))
                continue
            if kind == "full":
                write = env.write_line(line, sized_line(rng, rng.choice((1, 2, 3))), identifier=2, delay=slot)
            else:
                size = reachable_size(env, line, grow=kind == "growing partial")
                write = partial_write(env, rng, line, size, identifier=3 + len(partials) % 4, delay=slot)
                partials.append(write)
            requests.append(write)
            slot += 1
    return requests, partials


@cocotb.test()
async def test_lock_partial_cases(dut):
    """Partial writes of every case to a fragmented set from the first cycle of its compaction lock.

    The set is the fragmented one of the compaction suite with two lines left out, so that they miss.
    A growing write (a strobed partial write or a full-line write) compacts it. As soon as the lock is
    seen, these are offered one per cycle: a full-line write, held since the hand-off, with a partial
    write to its line behind it, a partial write that keeps its line's size, a miss that allocates an
    MSHR under the lock with a read and a second partial write of that line behind it, a partial write
    to the growing line itself, two partial writes to one line back to back, a partial write that
    grows its line, a partial write followed by a full-line write of its line, a miss to the second
    absent line and a miss to a new super-block. A read of the line follows several of them. Each
    trial starts the list at another case, so that each meets the lock before lock_reads in some
    trial. Every read is checked against the model, and every line is read back and flushed.
    """
    env, rng, watch = await start(dut, watchdog=4000)
    env.set_memory_latency(read=MEMORY_LATENCY, write=MEMORY_LATENCY)
    touched = []
    sets = []
    writes = []
    miss_fills_in_lock = 0
    for kind_index, grow_kind in enumerate(("partial", "full")):
        for trial, rotation in enumerate((0, 3, 6)):
            set_index = 200 + 64 * trial + 16 * kind_index
            first_tag = 0x40 + 8 * trial
            absent = address(first_tag + 7, set_index, 3)
            second_absent = address(first_tag + 7, set_index, 0)
            newcomer = address(first_tag + 8, set_index, 1)
            plan, holes, grow = fragmented_plan(set_index, first_tag, skip={absent, second_absent})
            fragmented = await compacting_set(env, rng, set_index, plan, holes, grow)
            for line in (absent, second_absent, newcomer):
                env.preload(line, sized_line(rng, 2))
            live = [line for line in fragmented.lines if line != grow and line not in holes]
            lines = dict(zip(("kept", "held", "doubled", "growing", "followed"), rng.sample(live, 5)))
            lines.update({"absent": absent, "second absent": second_absent, "newcomer": newcomer, "grow": grow})
            touched += fragmented.lines + [absent, second_absent, newcomer]
            sets.append(set_index)

            first = env.cycle + 4
            grower = grow_line(env, rng, grow_kind, grow, delay=first - env.cycle)
            lock = await watch.wait_lock(set_index, first)
            groups = case_groups(lines)
            requests, partials = offer_cases(env, rng, groups[rotation:] + groups[:rotation])
            await env.wait([grower] + requests)

            passed = [write for write in partials if watch.passing(write)]
            fills = [history[0] for line in (absent, second_absent, newcomer)
                     for history in env.downstream.fill_history.get(line, [])
                     if history[0] >= first and watch.within(history[0], set_index)]
            miss_fills_in_lock += len(fills)
            env.log.info("%s growth, rotation %d, set %d: lock %d cycles after the growing write, %d of %d partial"
                         " writes reached T2 inside it before lock_reads (%s), %d fills of absent lines sent under"
                         " it", grow_kind, rotation, set_index, lock["start"] - first, len(passed), len(partials),
                         [hex(write.request.addr) for write in passed], len(fills))
            writes += partials
            await env.read_back(fragmented.lines + [absent, second_absent, newcomer])

    require_passing(env, watch, writes, "cases")
    env.result("cases_miss_fills_in_lock", miss_fills_in_lock, "fills")
    if not miss_fills_in_lock:
        env.error("no partial write miss to a locked set sent its fill while the lock lasted")
    await flush_and_check(env, sets, touched)
    await finish(env)


# FILLS IN FLIGHT
@cocotb.test()
async def test_lock_partial_fill_in_flight(dut):
    """Partial writes to lines of a compacting set whose fills are in flight.

    A read miss to an absent line of a fragmented set has its fill held in memory. A growing write
    then compacts the set, and before lock_reads a partial write to that line (which must wait for the
    MSHR), a partial write miss to a second absent line (whose fill is held too) and a partial write
    hit are offered. The fills are released 0, 15, 30 and 90 cycles after the growing write's AW, so
    the fills and INSTALLs fall before, during and after the lock. Every read is checked against the
    model, each line is filled once per trial, and every line is read back and flushed.
    """
    env, rng, watch = await start(dut, watchdog=4000)
    touched = []
    sets = []
    writes = []

    async def release(cycle):
        while env.cycle < cycle:
            await env.cycles(1)
        env.hold_downstream(["r"], held=False)

    for trial, release_after in enumerate((0, 15, 30, 90)):
        set_index = 300 + 40 * trial
        first_tag = 0x40 + 8 * trial
        absent = address(first_tag + 7, set_index, 3)
        second_absent = address(first_tag + 7, set_index, 0)
        plan, holes, grow = fragmented_plan(set_index, first_tag, skip={absent, second_absent})
        fragmented = await compacting_set(env, rng, set_index, plan, holes, grow)
        for line in (absent, second_absent):
            env.preload(line, sized_line(rng, 2))
        live = [line for line in fragmented.lines if line != grow and line not in holes]
        hit = rng.choice(live)
        touched += fragmented.lines + [absent, second_absent]
        sets.append(set_index)

        env.hold_downstream(["r"])
        miss = env.read(absent, identifier=3)
        start_wait = env.cycle
        while absent not in env.downstream.fills.values():
            if env.cycle - start_wait > 200:
                env.error(f"no fill of {absent:#x} within 200 cycles of its read")
                env.check()
            await env.cycles(1)

        first = env.cycle + 4
        grower = grow_line(env, rng, "partial", grow, delay=first - env.cycle)
        releaser = cocotb.start_soon(release(first + release_after))
        await watch.wait_lock(set_index, first)
        partials = [
            partial_write(env, rng, absent, identifier=4),
            partial_write(env, rng, second_absent, identifier=5, delay=1),
            partial_write(env, rng, hit, compress(env.model.line(hit))[0], identifier=6, delay=2),
        ]
        after = [env.read(absent + BEAT_BYTES, identifier=7, length=0, delay=2),
                 env.read(second_absent, identifier=8, delay=3)]
        await releaser
        await env.wait([miss, grower] + partials + after)
        for line in (absent, second_absent):
            count = sum(1 for history in env.downstream.fill_history.get(line, []) if history[0] >= start_wait)
            if count != 1:
                env.error(f"release {release_after}: {line:#x} was filled {count} times, expected once")
        env.log.info("release %d cycles after the growing write, set %d: %d of 3 partial writes reached T2 inside"
                     " the lock before lock_reads, locks %s", release_after, set_index,
                     sum(1 for write in partials if watch.passing(write)), watch.since(first, set_index))
        writes += partials
        await env.read_back(fragmented.lines + [absent, second_absent])

    require_passing(env, watch, writes, "fill_in_flight")
    await flush_and_check(env, sets, touched)
    await finish(env)


# COMMIT QUEUE KEPT FULL BY OTHER SETS
CQ_SLOTS = 90
CQ_OWN_CYCLES = 45
@cocotb.test()
async def test_lock_partial_commit_queue_full(dut):
    """Partial writes to other sets keep the commit queue full while a set is locked.

    A growing write compacts a fragmented set, and growing writes to two more fragmented sets follow,
    whose commits need the engine while it compacts. Partial writes then go out one per cycle to lines
    of four other sets, as hits and as misses whose fills take 20 to 60 cycles, each as soon as AW takes
    the one before. For 45 cycles from the first cycle of the lock, every third write goes to the locked
    set instead, and in the first trial the three writes that open the lock do too. The run is bounded by
    the watchdog, every read is checked against the model, and every line is read back and flushed.
    """
    env, rng, watch = await start(dut, watchdog=2500)
    env.set_memory_latency(read=MEMORY_LATENCY, write=MEMORY_LATENCY)
    touched = []
    sets = []
    writes = []
    for trial in range(2):
        set_index = 400 + 100 * trial
        plan, holes, grow = fragmented_plan(set_index, 0x40)
        locked = FragmentedSet(set_index, plan, holes)
        await locked.build(env, rng)
        busy_sets = []
        busy_grows = []
        for index in range(2):
            other_set = set_index + 20 + 3 * index
            other_plan, other_holes, other_grow = fragmented_plan(other_set, 0x48 + 8 * index)
            other = FragmentedSet(other_set, other_plan, other_holes)
            await other.build(env, rng)
            busy_sets.append(other)
            busy_grows.append(other_grow)
        resident = []
        absent = []
        for index in range(4):
            other_set = set_index + 40 + 2 * index
            for line_index in range(3):
                line = address(0x300 + index, other_set, line_index)
                env.write_line(line, random_line(rng) if line_index else sized_line(rng, 2), identifier=1)
                resident.append(line)
            line = address(0x300 + index, other_set, 3)
            env.preload(line, random_line(rng))
            absent.append(line)
        await env.drain()
        own = [line for line in locked.lines if line != grow and line not in holes]
        touched += locked.lines + resident + absent + [line for other in busy_sets for line in other.lines]
        sets += [set_index] + [other.set_index for other in busy_sets] + sorted({set_of(line) for line in resident})

        first = env.cycle + 4
        requests = [grow_line(env, rng, "partial", grow, delay=first - env.cycle)]
        for index, other_grow in enumerate(busy_grows):
            requests.append(grow_line(env, rng, "partial", other_grow, identifier=2 + index,
                                      delay=first + 3 + 4 * index - env.cycle))
        await env.cycles(first + 8 - env.cycle)

        # One write whenever AW is free. In the lock, trial 0 sends three to the locked set first and
        # then every third, trial 1 only every third.
        own_writes = []
        locked_from = None
        sent_in_lock = 0
        for slot in range(CQ_SLOTS):
            while env.upstream.aw_queue or env.upstream.active["aw"] is not None:
                await env.cycles(1)
            if locked_from is None and watch.since(first, set_index):
                locked_from = env.cycle
            in_lock = locked_from is not None and env.cycle - locked_from < CQ_OWN_CYCLES
            if in_lock and (sent_in_lock < 3 * (1 - trial) or sent_in_lock % 3 == 2):
                line = rng.choice(own)
                size = rng.choice((None, compress(env.model.line(line))[0]))
                own_writes.append(partial_write(env, rng, line, size, identifier=8 + slot % 4))
                requests.append(own_writes[-1])
            else:
                line = rng.choice(absent if slot % 5 == 0 else resident)
                requests.append(partial_write(env, rng, line, identifier=16 + slot % 8))
            sent_in_lock += in_lock
            if slot % 4 == 0:
                requests.append(env.read(rng.choice(own + resident), identifier=32 + slot % 4, delay=1))
            await env.cycles(1)
        if locked_from is None:
            env.error(f"set {set_index} was not locked within {CQ_SLOTS} cycles of its growing write")
        await env.wait(requests)
        env.log.info("trial %d, set %d: %d of %d partial writes to the locked set reached T2 inside the lock before"
                     " lock_reads, locks %s", trial, set_index, sum(1 for write in own_writes if watch.passing(write)),
                     len(own_writes), watch.since(first))
        writes += own_writes
        env.result(f"commit_queue_full_trial{trial}_cycles", env.cycle - first, "cycles")
        env.model.forget_residency()
        await env.read_back(locked.lines + resident + absent)

    require_passing(env, watch, writes, "commit_queue_full")
    await flush_and_check(env, sorted(set(sets)), touched)
    await finish(env)


# RANDOM MIXES
MIX_TRIALS = 4
MIX_REQUESTS = 64
HOLED_LINES = 31
HOLES = 8


def holed_layout(rng):
    """Runs of 2 segments to zero, none touching another or the free top, and a run with none beside it."""
    holes, _, enclosed = holed_choices(rng, HOLED_LINES, HOLES)
    return holes, rng.choice(enclosed)


@cocotb.test()
async def test_lock_partial_random_mix(dut):
    """Random reads, full-line and partial writes to a compacting set and its neighbours.

    The set holds 23 lines of 2 segments and 8 zero lines, so that a line grown to 4 segments with no
    hole beside it compacts the set. From the growing write on, 64 requests follow about one per cycle,
    two thirds to the set (its lines, its absent last line and a new super-block) and the rest to the
    sets beside it. Partial writes keep, grow or change their line's size at random, and memory answers
    in 20 to 60 cycles. Every read is checked against the model, and every line is read back and
    flushed to memory at the end.
    """
    env, rng, watch = await start(dut, watchdog=4000)
    env.set_memory_latency(read=MEMORY_LATENCY, write=MEMORY_LATENCY)
    touched = []
    sets = []
    writes = []
    compactions = await env.reg_read("CNT_COMPACTIONS")
    for trial in range(MIX_TRIALS):
        set_index = 600 + 50 * trial
        first_tag = 0x80 + 16 * trial
        holes, grow_run = holed_layout(rng)
        own = [address(first_tag + run // 4, set_index, run % 4) for run in range(HOLED_LINES)]
        built = FragmentedSet(set_index, [(line, 2) for line in own], [own[run] for run in holes])
        await built.build(env, rng)
        if built.layout.store(own[grow_run], RAW_SIZE) != "compact":
            raise AssertionError(f"growing run {grow_run} of set {set_index} does not compact it")
        absent = [address(first_tag + 7, set_index, 3), address(first_tag + 8, set_index, 0),
                  address(first_tag + 8, set_index, 2)]
        neighbours = []
        for offset in (-1, 1):
            neighbour = set_index + offset
            for line_index in range(4):
                line = address(0x400 + trial, neighbour, line_index)
                if line_index == 3:
                    env.preload(line, random_line(rng))
                else:
                    env.write_line(line, sized_line(rng, rng.randint(1, RAW_SIZE)), identifier=1)
                neighbours.append(line)
        for line in absent:
            env.preload(line, sized_line(rng, rng.randint(0, RAW_SIZE)))
        await env.drain()
        candidates = [line for run, line in enumerate(own) if run != grow_run] + absent
        touched += own + absent + neighbours
        sets += [set_index, set_index - 1, set_index + 1]

        first = env.cycle + 4
        requests = [env.write_line(own[grow_run], sized_line(rng, RAW_SIZE), identifier=1, delay=4)]
        partials = []
        cycle = first + 1
        for _ in range(MIX_REQUESTS):
            cycle += rng.choice((0, 1, 1, 1, 2))
            line = rng.choice(candidates if rng.random() < 2 / 3 else neighbours)
            identifier = rng.randrange(8)
            draw = rng.random()
            delay = cycle - env.cycle
            if draw < 0.3:
                requests.append(env.read(line + BEAT_BYTES * rng.randrange(2), identifier, length=rng.randrange(2),
                                         delay=delay))
            elif draw < 0.45:
                requests.append(env.write_line(line, sized_line(rng, rng.randint(0, RAW_SIZE)), identifier,
                                               delay=delay))
            else:
                size = rng.choice((None, reachable_size(env, line), reachable_size(env, line, grow=True)))
                write = partial_write(env, rng, line, size, identifier=identifier, delay=delay)
                requests.append(write)
                partials.append(write)
        await env.wait(requests)
        passed = [write for write in partials if watch.passing(write)]
        env.log.info("trial %d, set %d: %d of %d partial writes reached T2 inside a lock before lock_reads, locks %s",
                     trial, set_index, len(passed), len(partials), watch.since(first))
        writes += partials
        await env.read_back(own + absent + neighbours)

    env.result("random_mix_compactions", await env.reg_read("CNT_COMPACTIONS") - compactions, "compactions")
    require_passing(env, watch, writes, "random_mix")
    await flush_and_check(env, sorted(set(sets)), touched)
    await finish(env)
