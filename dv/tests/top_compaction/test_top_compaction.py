"""Compaction seen at the ports: growing lines in fragmented sets, its waits, and its counters."""

import random

import cocotb

import cover_points
from coo_model.compression import RAW_SIZE
from coo_model.registers import ALLOC_EN, COMP_EN, COMPACT_EN
from llc_env import LlcEnv
from set_layout import FragmentedSet, fragmented_plan, grow_write, interleaved_plan, sized_line
from traffic import SET_SHIFT, SETS, TAG_SHIFT, address, compressible_line, random_line

OWN_SET_WAIT_LIMIT = 48
OTHER_SET_ADDED_LIMIT = 2
STREAM_INTERVAL = 4  # two-beat hits this far apart never meet on the R channel
COUNTER_SETTLE = 60
SET_MASK = SETS - 1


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


def offered_latency(read):
    """Cycles from the first cycle the AR was offered to the first R beat, so ARREADY waits count."""
    return read.first_beat_cycle - read.start_cycle


async def unloaded_latency(env, line, identifier=0, length=1):
    read = env.read(line, identifier, length=length)
    await env.wait([read])
    await env.cycles(20)
    return offered_latency(read)


async def flush_and_check(env, sets, lines, patience=2000):
    """Flush every way of the sets, check that memory holds every line, then read them from memory.

    Memory is compared as soon as BUSY clears after each set. A line that arrives later is reported
    with its delay, and one that never arrives within the patience is lost.
    """
    late = {}
    for set_index in sets:
        await env.maint_set(set_index, flush=True)
        own = [line for line in lines if line >> SET_SHIFT & SET_MASK == set_index]
        waiting = [line for line in own if env.memory_line(line) != env.model.line(line)]
        cleared = env.cycle
        while waiting and env.cycle - cleared < patience:
            await env.cycles(1)
            for line in [line for line in waiting if env.memory_line(line) == env.model.line(line)]:
                late[line] = env.cycle - cleared
                waiting.remove(line)
        for line in waiting[:8]:
            env.error(f"memory does not hold the data of {line:#x} {patience} cycles after its set was flushed")
    env.result("flush_memory_late_lines", len(late), "lines")
    if late:
        env.result("flush_memory_lag", max(late.values()), "cycles")
        env.error(f"{len(late)} dirty lines reached memory only after BUSY of their flush cleared, the first"
                  f" {min(late):#x} {late[min(late)]} cycles after")
    await env.drain()
    env.model.forget_residency(lines)
    await env.read_back(lines)


def writebacks_since(env, before, lines):
    return [line for line in lines if env.downstream.writeback_count.get(line, 0) > before.get(line, 0)]


def live_lines(fragmented, grow):
    return [line for line in fragmented.lines if line != grow and line not in fragmented.holes]


async def unloaded_single_beats(env, lines):
    return {line: await unloaded_latency(env, line, identifier=7, length=0) for line in lines}


async def grow_with_followers(env, rng, grow, first_hit, gap, followers, interval=3, identifier=1):
    """Grow the line to four segments, offer a two-beat hit gap cycles behind it, then single-beat
    hits to the followers every interval cycles. Waits for the hits only, and returns the write, the
    hit and the follower reads."""
    write = grow_write(env, rng, grow, RAW_SIZE, identifier=identifier, delay=2)
    hit = env.read(first_hit, identifier=2, delay=2 + gap)
    reads = [env.read(line, identifier=8 + index % 8, length=0, delay=2 + gap + interval * (index + 1))
             for index, line in enumerate(followers)]
    await env.wait([hit] + reads)
    return write, hit, reads


# OWN SET
@cocotb.test()
async def test_grow_one_to_four_fragmented(dut):
    """A strobed partial write grows a line from one segment to four in a full, fragmented set.

    Every set holds eight super-blocks of lines of 1, 2, 3 and 2 segments, all dirty, and holes of
    1, 2 and 3 segments, so seven segments are free but no run of four is. A two-beat read hit to
    another line of the set is offered in the same cycle as the growing write or one cycle after
    it, and single-beat hits to the other live lines of the set follow every 3 cycles for about 80
    cycles, so that some of them meet the locked set. Latency runs from the first cycle a read is offered,
    so a wait for ARREADY counts. The limit for each read is the same line's unloaded latency for
    the same burst, measured just before, plus the specification's 48 cycles for a request to a
    compacting set.
    """
    env, rng = await start(dut)
    sets = []
    touched = []
    for index in range(4):
        set_index = 300 + 37 * index
        plan, holes, grow = fragmented_plan(set_index, 0x40 + 8 * index)
        fragmented = FragmentedSet(set_index, plan, holes)
        await fragmented.build(env, rng)
        sets.append((index % 2, fragmented, grow))
        touched += fragmented.lines

    compactions = await env.reg_read("CNT_COMPACTIONS")
    first_waits = []
    waits = []
    responses = []
    for gap, fragmented, grow in sets:
        if fragmented.layout.store(grow, RAW_SIZE) != "compact":
            raise AssertionError("the layout does not force a compaction")
        live = live_lines(fragmented, grow)
        first_hit, followers = live[0], live[1:]
        unloaded = await unloaded_latency(env, first_hit, identifier=2)
        single = await unloaded_single_beats(env, followers)
        write, hit, reads = await grow_with_followers(env, rng, grow, first_hit, gap, followers)
        await env.wait([write])
        first_waits.append(offered_latency(hit) - unloaded)
        waits.append(first_waits[-1])
        responses.append(write.done_cycle - write.handshake_cycle)
        if first_waits[-1] > OWN_SET_WAIT_LIMIT:
            env.error(f"a hit to set {fragmented.set_index} offered {gap} cycles after the growing write took"
                      f" {offered_latency(hit)} cycles, {first_waits[-1]} beyond its unloaded {unloaded}")
        for read in reads:
            wait = offered_latency(read) - single[read.request.line]
            waits.append(wait)
            if wait > OWN_SET_WAIT_LIMIT:
                env.error(f"a hit to {read.request.line:#x} offered {read.start_cycle - write.start_cycle} cycles"
                          f" after the growing write waited {wait} cycles beyond its unloaded latency")
        env.log.info("set %d: the hit %d cycles behind the growing write waited %d cycles, followers %s",
                     fragmented.set_index, gap, first_waits[-1],
                     [offered_latency(read) - single[read.request.line] for read in reads])
        await env.cycles(100)

    env.result("compaction_first_hit_wait", max(first_waits), "cycles")
    env.result("compaction_own_set_wait", max(waits), "cycles")
    env.result("compaction_grow_write_response", max(responses), "cycles")
    env.result("compaction_own_set_compactions", await env.reg_read("CNT_COMPACTIONS") - compactions, "compactions")
    await env.read_back(touched)
    await flush_and_check(env, [fragmented.set_index for _, fragmented, _ in sets], touched)
    await finish(env)


# OTHER SETS
@cocotb.test()
async def test_compaction_under_hit_stream(dut):
    """Hits to other sets stream past three compactions, one two-beat read every four cycles.

    The specification does not say which sets share data hardware, so the stream visits 48 sets:
    the sets 64, 128, 256 and 512 apart from a compacting set, its neighbours and sets drawn at random,
    with lines of both latency classes. Each hit is compared with the same line's unloaded latency,
    and may add at most 2 cycles to it. The same stream without a compaction is reported as well.
    """
    env, rng = await start(dut, watchdog=6000)
    compacting = [400, 601, 850]
    fragmented_sets = []
    touched = []
    for index, set_index in enumerate(compacting):
        plan, holes, grow = fragmented_plan(set_index, 0x40 + 8 * index)
        fragmented = FragmentedSet(set_index, plan, holes)
        await fragmented.build(env, rng)
        fragmented_sets.append((fragmented, grow))
        touched += fragmented.lines

    others = []
    for set_index in compacting:
        others += [(set_index + step) % 1024 for step in (64, 128, 256, 512, -64, 1, -1)]
    while len(set(others)) < 48:
        others.append(rng.randrange(1024))
    others = sorted(set(others) - set(compacting))
    stream_lines = []
    for index, set_index in enumerate(others):
        line = address(0x200 + index % 5, set_index, index % 4)
        env.preload(line, random_line(rng) if index % 2 else compressible_line(rng))
        stream_lines.append(line)
    await env.read_back(stream_lines)
    await env.cycles(50)
    unloaded = {}
    for line in stream_lines:
        unloaded[line] = await unloaded_latency(env, line, identifier=3)
    classes = {env.model.hit_class(line) for line in stream_lines}
    if classes != {"raw", "compressed"}:
        env.error(f"the stream covers only the {classes} latency classes")

    async def stream(grow_at=None, grow=None):
        first = env.cycle + 4
        reads = []
        for index in range(64):
            line = rng.choice(stream_lines)
            reads.append(env.read(line, identifier=8 + index % 8, delay=first - env.cycle + STREAM_INTERVAL * index))
        write = None
        if grow_at is not None:
            write = grow_write(env, rng, grow, RAW_SIZE, identifier=1, delay=first - env.cycle + grow_at)
        await env.wait(reads + ([write] if write else []))
        return [offered_latency(read) - unloaded[read.request.line] for read in reads]

    added = await stream()
    env.result("hit_stream_idle_added", max(added), "cycles")
    await env.cycles(50)

    compactions = await env.reg_read("CNT_COMPACTIONS")
    worst = []
    for fragmented, grow in fragmented_sets:
        if fragmented.layout.store(grow, RAW_SIZE) != "compact":
            raise AssertionError("the layout does not force a compaction")
        added = await stream(grow_at=41, grow=grow)
        worst.append(max(added))
        late = [value for value in added if value > OTHER_SET_ADDED_LIMIT]
        if late:
            env.error(f"while set {fragmented.set_index} compacted, {len(late)} hits to other sets took up to"
                      f" {max(added)} cycles beyond their unloaded latency")
        await env.cycles(100)
    env.result("compaction_other_set_added", max(worst), "cycles")
    env.result("hit_stream_compactions", await env.reg_read("CNT_COMPACTIONS") - compactions, "compactions")

    await env.read_back(touched + stream_lines)
    await flush_and_check(env, compacting, touched)
    await finish(env)


# NEW SUPER-BLOCK
@cocotb.test()
async def test_new_tag_no_run(dut):
    """A line of a new super-block arrives in a set whose eight tags are valid and whose free
    segments suffice but hold no run of four.

    The set is full of dirty lines of 1 to 3 segments written one line of each super-block in turn,
    then given three holes. Evicting any one super-block still leaves no run of four, so after its
    tag is taken the raw newcomer needs a compaction whichever super-block leaves. The newcomer is a
    full-line write in one set and a read miss in another. Exactly one super-block must be written
    back, all four of its lines, and memory must hold them.
    """
    env, rng = await start(dut, watchdog=6000)
    touched = []
    sets = []
    compactions = await env.reg_read("CNT_COMPACTIONS")
    for index, kind in enumerate(("write", "read")):
        set_index = 500 + 11 * index
        first_tag = 0x80 + 16 * index
        fragmented = interleaved_plan(rng, set_index, first_tag)
        await fragmented.build(env, rng)
        touched += fragmented.lines
        sets.append(set_index)
        before = dict(env.downstream.writeback_count)

        newcomer = address(first_tag + 8, set_index, 2)
        data = sized_line(rng, RAW_SIZE)
        if kind == "write":
            request = env.write_line(newcomer, data, identifier=4)
        else:
            env.preload(newcomer, data)
            request = env.read(newcomer, identifier=4)
        await env.wait([request])
        await env.drain()
        await env.cycles(200)
        touched.append(newcomer)

        written_back = writebacks_since(env, before, fragmented.lines)
        sblocks = {line >> TAG_SHIFT for line in written_back}
        env.log.info("%s newcomer in set %d: write-backs of %s", kind, set_index,
                     [hex(line) for line in written_back])
        if len(sblocks) != 1 or len(written_back) != 4:
            env.error(f"the {kind} newcomer in set {set_index} wrote back {len(written_back)} lines of"
                      f" {len(sblocks)} super-blocks, expected the four lines of one")
        for line in written_back:
            if env.memory_line(line) != env.model.line(line):
                env.error(f"memory does not hold the data of {line:#x} after it was evicted")
        env.model.forget_residency(written_back)
        await env.read_back(fragmented.lines + [newcomer])

    env.result("new_tag_compactions", await env.reg_read("CNT_COMPACTIONS") - compactions, "compactions")
    await flush_and_check(env, sets, touched)
    await finish(env)


# FILL OUTSTANDING
@cocotb.test()
async def test_compaction_with_fill_outstanding(dut):
    """A set compacts while a fill of one of its lines is held in memory.

    The set is the fragmented one of test_grow_one_to_four_fragmented with the last line of its
    last super-block left out, so that line misses and its fill data are held on the downstream R
    channel. The growing write follows with the same hits behind it as in that test, and a second
    read of the missing line. The hits must finish while the fill is still held, each within its
    unloaded latency plus 48 cycles. Then the fill is released.
    """
    env, rng = await start(dut, watchdog=6000)
    set_index = 640
    missing = address(0x47, set_index, 3)
    plan, holes, grow = fragmented_plan(set_index, 0x40, skip={missing})
    fragmented = FragmentedSet(set_index, plan, holes)
    await fragmented.build(env, rng)
    env.preload(missing, sized_line(rng, 2))
    live = live_lines(fragmented, grow)
    first_hit, followers = live[0], live[1:]
    unloaded = await unloaded_latency(env, first_hit, identifier=2)
    single = await unloaded_single_beats(env, followers)
    compactions = await env.reg_read("CNT_COMPACTIONS")

    env.hold_downstream(["r"])
    miss = env.read(missing, identifier=3)
    await env.cycles(40)
    if missing not in env.downstream.fills.values():
        env.error(f"no fill of {missing:#x} is outstanding 40 cycles after its read")
    if fragmented.layout.store(grow, RAW_SIZE) != "compact":
        raise AssertionError("the layout does not force a compaction")
    again = env.read(missing + 32, identifier=6, length=0, delay=4)
    task = cocotb.start_soon(grow_with_followers(env, rng, grow, first_hit, 1, followers, identifier=4))
    await env.cycles(200)
    if not task.done():
        env.error("hits to the compacting set did not finish within 200 cycles while a fill was held")
        env.check()
    write, hit, reads = task.result()
    waits = [offered_latency(hit) - unloaded] + [offered_latency(read) - single[read.request.line] for read in reads]
    env.result("compaction_fill_outstanding_wait", max(waits), "cycles")
    if max(waits) > OWN_SET_WAIT_LIMIT:
        env.error(f"hits to the compacting set waited up to {max(waits)} cycles beyond their unloaded latency")

    await env.cycles(300)
    if miss.done or again.done:
        env.error("a read of the missing line finished while its fill data were held")
    if write.done:
        env.result("compaction_fill_outstanding_grow_response", write.done_cycle - write.handshake_cycle, "cycles")
    else:
        env.log.info("the growing write waited for the held fill")
    env.hold_downstream(["r"], held=False)
    await env.wait([miss, again, write])
    await env.cycles(COUNTER_SETTLE)
    env.result("fill_outstanding_compactions", await env.reg_read("CNT_COMPACTIONS") - compactions, "compactions")
    if env.downstream.fill_count.get(missing, 0) != 1:
        env.error(f"{missing:#x} was filled {env.downstream.fill_count.get(missing, 0)} times, expected once")

    lines = fragmented.lines + [missing]
    await env.read_back(lines)
    await flush_and_check(env, [set_index], lines)
    await finish(env)


# COUNTERS AND ENABLE
@cocotb.test()
async def test_compaction_counters(dut):
    """CNT_COMPACTIONS, CNT_COMPACT_STALL and COMPACT_EN.

    The expected number of compactions comes from the first-fit layout of a fragmented set, which
    is followed through growing and zeroing writes. Each step is chosen so that the outcome does not
    depend on whether the line's own old run counts as free. CNT_COMPACT_STALL must stay put on hits
    to a set that is not compacting, and must grow while hits wait on a compacting set. With
    COMPACT_EN at 0 the same growth evicts dirty lines instead and is not counted.
    """
    env, rng = await start(dut, watchdog=6000)
    touched = []
    # Counter mismatches are raised at the end, so the data checks behind them still run.
    problems = []

    # COUNTED COMPACTIONS
    set_index = 720
    plan, holes, grow = fragmented_plan(set_index, 0x40)
    counted = FragmentedSet(set_index, plan, holes)
    await counted.build(env, rng)
    touched += counted.lines
    base = await env.reg_read("CNT_COMPACTIONS")
    stall_base = await env.reg_read("CNT_COMPACT_STALL")
    if base or stall_base:
        problems.append(f"CNT_COMPACTIONS reads {base} and CNT_COMPACT_STALL {stall_base} before any compaction")

    def set_line(sblock, index):
        return address(0x40 + sblock, set_index, index)

    steps = [(grow, RAW_SIZE), (set_line(0, 0), 2), (set_line(2, 2), 0), (set_line(4, 1), 0),
             (set_line(7, 0), RAW_SIZE), (set_line(1, 1), 3)]
    expected = 0
    for step_line, size in steps:
        if counted.layout.store(step_line, size) == "compact":
            expected += 1
        if size:
            write = grow_write(env, rng, step_line, size, identifier=1)
        else:
            write = env.write_line(step_line, bytes(64), identifier=1)
        await env.wait([write])
        await env.cycles(COUNTER_SETTLE)
        count = await env.reg_read("CNT_COMPACTIONS") - base
        if count != expected:
            problems.append(f"CNT_COMPACTIONS advanced by {count} after storing {step_line:#x} with {size}"
                            f" segments, expected {expected}")
    env.result("counted_compactions", await env.reg_read("CNT_COMPACTIONS") - base, "compactions")
    env.result("compact_stall_without_followers", await env.reg_read("CNT_COMPACT_STALL") - stall_base, "cycles")
    await env.read_back(counted.lines)

    # NO STALL WITHOUT A LOCK
    stall_base = await env.reg_read("CNT_COMPACT_STALL")
    await env.wait([env.read(line, identifier=2 + index % 4, delay=index) for index, line in enumerate(counted.lines)])
    await env.cycles(COUNTER_SETTLE)
    stall = await env.reg_read("CNT_COMPACT_STALL") - stall_base
    if stall:
        problems.append(f"CNT_COMPACT_STALL advanced by {stall} on hits to a set that was not compacting")

    # STALL CYCLES
    set_index = 730
    plan, holes, grow = fragmented_plan(set_index, 0x50)
    contended = FragmentedSet(set_index, plan, holes)
    await contended.build(env, rng)
    touched += contended.lines
    if contended.layout.store(grow, RAW_SIZE) != "compact":
        raise AssertionError("the layout does not force a compaction")
    live = live_lines(contended, grow)
    single = await unloaded_single_beats(env, live[1:])
    stall_base = await env.reg_read("CNT_COMPACT_STALL")
    compactions = await env.reg_read("CNT_COMPACTIONS")
    first = env.cycle
    write, _, reads = await grow_with_followers(env, rng, grow, live[0], 1, live[1:])
    await env.wait([write])
    await env.cycles(COUNTER_SETTLE)
    stall = await env.reg_read("CNT_COMPACT_STALL") - stall_base
    elapsed = env.cycle - first
    waited = max(offered_latency(read) - single[read.request.line] for read in reads)
    env.result("compact_stall_with_followers", stall, "cycles")
    env.result("compact_stall_longest_follower_wait", waited, "cycles")
    if await env.reg_read("CNT_COMPACTIONS") - compactions != 1:
        problems.append("the growing write in the contended set was not counted as one compaction")
    if not 0 < stall <= elapsed:
        problems.append(f"CNT_COMPACT_STALL advanced by {stall} while {len(reads) + 1} hits followed a compaction"
                        f" of their set and one waited {waited} cycles, expected 1 to {elapsed}")
    await env.read_back(contended.lines)

    # COMPACTION DISABLED
    await env.set_ctrl(ALLOC_EN | COMP_EN)
    set_index = 740
    plan, holes, grow = fragmented_plan(set_index, 0x60)
    disabled = FragmentedSet(set_index, plan, holes)
    await disabled.build(env, rng)
    touched += disabled.lines
    compactions = await env.reg_read("CNT_COMPACTIONS")
    before = dict(env.downstream.writeback_count)
    await env.wait([grow_write(env, rng, grow, RAW_SIZE, identifier=1)])
    await env.drain()
    await env.cycles(200)
    if await env.reg_read("CNT_COMPACTIONS") != compactions:
        problems.append("CNT_COMPACTIONS advanced with COMPACT_EN at 0")
    written_back = writebacks_since(env, before, disabled.lines)
    env.result("compact_disabled_evictions", len(written_back), "lines")
    if not written_back:
        env.error("a line grew in a fragmented set with COMPACT_EN at 0 and no dirty line was written back")
    for evicted in written_back:
        if env.memory_line(evicted) != env.model.line(evicted):
            env.error(f"memory does not hold the data of {evicted:#x} after it was evicted")
    env.model.forget_residency(written_back)
    await env.read_back(disabled.lines)
    await env.set_ctrl(ALLOC_EN | COMP_EN | COMPACT_EN)

    await flush_and_check(env, [720, 730, 740], touched)
    for problem in problems:
        env.error(problem)
    await finish(env)


# ENGINE BUSY WITH ANOTHER SET
@cocotb.test()
async def test_two_sets_need_the_engine(dut):
    """Growing writes to two, then three, fragmented sets are offered back to back, so that a write
    needs the compaction engine while it compacts another set. Every write must be answered within
    the watchdog and every line must read back with its data.
    """
    env, rng = await start(dut, watchdog=6000)
    groups = [(800, 803), (820, 884, 900)]
    touched = []
    sets = []
    compactions = await env.reg_read("CNT_COMPACTIONS")
    expected = 0
    for group_index, group in enumerate(groups):
        built = []
        for index, set_index in enumerate(group):
            plan, holes, grow = fragmented_plan(set_index, 0x40 + 16 * group_index + 8 * index)
            fragmented = FragmentedSet(set_index, plan, holes)
            await fragmented.build(env, rng)
            if fragmented.layout.store(grow, RAW_SIZE) != "compact":
                raise AssertionError("the layout does not force a compaction")
            built.append((fragmented, grow))
            touched += fragmented.lines
            sets.append(set_index)

        writes = [grow_write(env, rng, grow, RAW_SIZE, identifier=1 + index, delay=2 + index)
                  for index, (_, grow) in enumerate(built)]
        await env.wait(writes)
        expected += len(writes)
        env.log.info("growing writes to sets %s answered %s cycles after their AW", list(group),
                     [write.done_cycle - write.handshake_cycle for write in writes])
        await env.read_back([line for fragmented, _ in built for line in fragmented.lines])
        await env.cycles(COUNTER_SETTLE)

    counted = await env.reg_read("CNT_COMPACTIONS") - compactions
    env.result("engine_busy_compactions", counted, "compactions")
    if counted != expected:
        env.error(f"CNT_COMPACTIONS advanced by {counted} over {expected} growing writes that each need a compaction")
    await flush_and_check(env, sets, touched)
    await finish(env)


# FILL RETURNS WHILE ITS SET COMPACTS
@cocotb.test()
async def test_fill_returns_during_compaction(dut):
    """The fill of a miss to a set is released a few cycles after a growing write to the same set
    has been accepted, so the filled line has to wait for the compaction. Reads and writes to the
    set and to other sets follow. Every request is answered within the watchdog with the model's
    data, and the missing line is filled once.
    """
    env, rng = await start(dut, watchdog=6000)
    others = [address(0x300 + index, 960 + index, index % 4) for index in range(8)]
    for line in others:
        env.preload(line, random_line(rng))
    await env.read_back(others)
    touched = list(others)
    sets = []

    for index, release_after in enumerate((1, 3, 6)):
        set_index = 940 + 5 * index
        first_tag = 0x40 + 8 * index
        missing = address(first_tag + 7, set_index, 3)
        plan, holes, grow = fragmented_plan(set_index, first_tag, skip={missing})
        fragmented = FragmentedSet(set_index, plan, holes)
        await fragmented.build(env, rng)
        env.preload(missing, sized_line(rng, 2))
        live = live_lines(fragmented, grow)
        touched += fragmented.lines + [missing]
        sets.append(set_index)

        env.hold_downstream(["r"])
        miss = env.read(missing, identifier=3)
        await until(env, lambda: missing in env.downstream.fills.values(), 200, f"a fill of {missing:#x}")
        if fragmented.layout.store(grow, RAW_SIZE) != "compact":
            raise AssertionError("the layout does not force a compaction")
        write = grow_write(env, rng, grow, RAW_SIZE, identifier=4)
        await until(env, lambda: write.handshake_cycle is not None, 200, "the AW of the growing write")
        await env.cycles(release_after)
        env.hold_downstream(["r"], held=False)

        # Traffic behind the release
        requests = [miss, write, env.read(missing + 32, identifier=5, length=0)]
        for step, line in enumerate(live[:12]):
            requests.append(env.read(line, identifier=8 + step % 4, delay=1 + 2 * step))
        for step, line in enumerate(others):
            requests.append(env.read(line, identifier=12 + step % 2, delay=2 + 3 * step))
        requests.append(env.write_line(live[12], sized_line(rng, 2), identifier=6, delay=5))
        requests.append(env.write_partial(others[0] + 32, rng.getrandbits(256), identifier=7, delay=9))
        await env.wait(requests)
        env.log.info("set %d: fill released %d cycles after the growing AW, miss answered %d cycles after"
                     " its AR handshake, growing write %d cycles after its AW", set_index, release_after,
                     miss.done_cycle - miss.handshake_cycle, write.done_cycle - write.handshake_cycle)
        if env.downstream.fill_count.get(missing, 0) != 1:
            env.error(f"{missing:#x} was filled {env.downstream.fill_count.get(missing, 0)} times, expected once")
        await env.read_back(fragmented.lines + [missing] + others)
        await env.cycles(50)

    await flush_and_check(env, sets, touched)
    await finish(env)
