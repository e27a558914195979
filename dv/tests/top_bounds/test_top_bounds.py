"""Limits that need the slice driven to an edge: the write-back limit, the engine-busy wait and the compaction lock."""

import itertools
import random
from types import SimpleNamespace

import cocotb

import cover_points
from coo_model.compression import RAW_SIZE, compress
from llc_env import LlcEnv
from set_layout import FragmentedSet, fragmented_plan, grow_write, holed_choices, sized_line
from traffic import SETS, address

WRITEBACK_LIMIT = 16
OWN_SET_WAIT_LIMIT = 48
OTHER_SET_ADDED_LIMIT = 2
ROWS = 16
SET_MASK = SETS - 1
OWN_HIT_CYCLES = (18, 21, 24, 27)


async def start(dut, **options):
    env = await LlcEnv.create(dut, **options)
    return env, random.Random(env.rng.random())


async def finish(env):
    await env.drain()
    env.check()
    cover_points.export()


def offered_latency(request):
    """Cycles from the first cycle the AR or AW was offered to the first R beat or the B, so READY
    waits count."""
    if request.kind == "read":
        return request.first_beat_cycle - request.start_cycle
    return request.done_cycle - request.start_cycle


async def unloaded_write_latencies(env, written, identifier=7):
    """Latency of each full-line write alone, written with the contents it gets in the stream."""
    latencies = {}
    for line, data in written.items():
        write = env.write_line(line, data, identifier)
        await env.wait([write])
        await env.cycles(12)
        latencies[line] = offered_latency(write)
    return latencies


async def unloaded_latencies(env, lines, identifier=7):
    latencies = {}
    for line in lines:
        read = env.read(line, identifier, length=0)
        await env.wait([read])
        await env.cycles(12)
        latencies[line] = offered_latency(read)
    return latencies


async def fragmented_set(env, rng, set_index, first_tag):
    """A full set with holes of 1, 2 and 3 segments, where the grow line needs a compaction."""
    plan, holes, grow = fragmented_plan(set_index, first_tag)
    fragmented = FragmentedSet(set_index, plan, holes)
    await fragmented.build(env, rng)
    if fragmented.layout.store(grow, RAW_SIZE) != "compact":
        raise AssertionError(f"the layout of set {set_index} does not force a compaction")
    live = [line for line in fragmented.lines if line != grow and line not in fragmented.holes]
    return fragmented, grow, live


async def raw_rows(env, rng, set_index, first_tag, rows):
    """Fill an empty set with raw lines written one by one, so line k lies in row k. Returns them."""
    lines = [address(first_tag + row // 4, set_index, row % 4) for row in range(rows)]
    for line in lines:
        await env.wait([env.write_line(line, sized_line(rng, RAW_SIZE), identifier=1)])
    return lines


def shared_row(set_index, row, distance):
    """(set, row) of the set distance away whose row lies in the same sub-array as the given row."""
    other_row = row - distance
    if not 0 <= other_row < ROWS:
        raise AssertionError(f"row {row} of set {set_index} shares no row of the set {distance} away")
    return (set_index + distance) & SET_MASK, other_row


# WRITE-BACK LIMIT
@cocotb.test()
async def test_sixteen_writebacks_slow_b(dut):
    """Dirty victims are evicted while memory holds back every B response.

    Sixteen sets hold eight super-blocks of one dirty line each, and one more set holds eight
    super-blocks of four dirty single-segment lines. With the downstream B channel held, a read miss
    to a new super-block in each of the sixteen sets evicts a super-block with one dirty line, and a
    full-line write of a new super-block in the last set evicts one with four. Each write-back stays
    outstanding until B is released, so the slice reaches its limit of 16 write-backs. Then B is
    released, every request is answered and every line reads back.
    """
    env, rng = await start(dut, watchdog=8000)
    single_sets = [96 + 37 * index for index in range(16)]
    pool_set = 1000
    resident = []
    for set_index in single_sets:
        for sblock in range(8):
            line = address(0x100 + sblock, set_index, sblock % 4)
            env.write_line(line, sized_line(rng, RAW_SIZE), identifier=sblock)
            resident.append(line)
    for sblock in range(8):
        for index in range(4):
            line = address(0x100 + sblock, pool_set, index)
            env.write_line(line, sized_line(rng, 1), identifier=8 + index)
            resident.append(line)
    await env.drain()
    await env.cycles(50)

    newcomers = []
    for set_index in single_sets:
        line = address(0x180, set_index, 2)
        env.preload(line, sized_line(rng, RAW_SIZE))
        newcomers.append(line)
    env.hold_downstream(["b"])
    requests = [env.read(line, identifier=16 + index, delay=2 * index) for index, line in enumerate(newcomers)]
    pool_line = address(0x180, pool_set, 0)
    requests.append(env.write_line(pool_line, sized_line(rng, 1), identifier=40, delay=40))
    newcomers.append(pool_line)

    held = env.cycle
    while env.downstream.max_writebacks < WRITEBACK_LIMIT and env.cycle - held < 2000:
        await env.cycles(16)
    await env.cycles(100)
    env.result("writebacks_outstanding_with_b_held", env.downstream.max_writebacks, "write-backs")
    env.hold_downstream(["b"], held=False)
    await env.wait(requests)
    await env.drain()
    await env.cycles(200)

    evicted = [line for line in resident if env.downstream.writeback_count.get(line, 0)]
    env.result("writeback_limit_evictions", len(evicted), "lines")
    for line in evicted:
        if env.memory_line(line) != env.model.line(line):
            env.error(f"memory does not hold the data of {line:#x} after its write-back")
    env.model.forget_residency(evicted)
    await env.read_back(resident + newcomers)
    await finish(env)


# WAIT FOR THE BUSY ENGINE
@cocotb.test()
async def test_grow_waits_for_busy_engine(dut):
    """A growing write that needs the compaction engine while it compacts another set must wait, and
    must go ahead once the engine is free.

    Each trial builds two fragmented sets. A growing write to the first starts a compaction, and a
    growing write to the second follows 8 to 23 cycles later, so it finds the engine busy and has to
    wait for the end of the first compaction. The offsets cover every phase of the second write's
    retries against the end of the first compaction. Both writes must be answered within the
    watchdog, and every line must read back.
    """
    env, rng = await start(dut, watchdog=1500)
    touched = []
    responses = []
    for trial, offset in enumerate(range(8, 24)):
        first_set = 200 + 24 * trial
        second_set = first_set + 7
        first, first_grow, _ = await fragmented_set(env, rng, first_set, 0x40 + 16 * (trial % 4))
        second, second_grow, _ = await fragmented_set(env, rng, second_set, 0x48 + 16 * (trial % 4))
        touched += first.lines + second.lines
        compactions = await env.reg_read("CNT_COMPACTIONS")

        leader = grow_write(env, rng, first_grow, RAW_SIZE, identifier=1, delay=2)
        follower = grow_write(env, rng, second_grow, RAW_SIZE, identifier=2, delay=2 + offset)
        await env.wait([leader, follower])
        await env.cycles(60)
        counted = await env.reg_read("CNT_COMPACTIONS") - compactions
        responses.append(follower.done_cycle - follower.handshake_cycle)
        env.log.info("offset %d: leader answered %d cycles after its AW, follower %d, %d compactions", offset,
                     leader.done_cycle - leader.handshake_cycle, responses[-1], counted)
        if counted != 2:
            env.error(f"CNT_COMPACTIONS advanced by {counted} over two growing writes that each need a compaction")
        await env.read_back(first.lines + second.lines)

    env.result("engine_busy_follower_response", max(responses), "cycles")
    await env.read_back(touched)
    await finish(env)


# COMPACTION LOCK UNDER TRAFFIC TO SHARED SUB-ARRAYS
async def lock_under_stream(env, rng, set_index, first_tag, stream_lines, order, stream_cycles=96,
                            own_cycles=OWN_HIT_CYCLES, own_write_cycles=()):
    """Grow a line of a fragmented set while single-beat hits to other sets are offered every cycle.

    The stream starts two cycles after the growing write, so that the write is not queued behind it,
    and the hit offered in cycle k of the stream reads stream_lines[order(k)]. Hits to the compacting
    set take the stream's place 18, 21, 24 and 27 cycles after the growing write, where the set is
    locked, or in own_cycles. In own_write_cycles a full-line write that keeps its line's size takes
    the place of a hit to the set. The same stream is run once before with a write that fits in place
    instead, and each request's latency is compared with its counterpart there, so that only the
    compaction's share is counted. Returns the set, the waits of the requests to the set beyond
    unloaded, the stream's latencies over unloaded and the latencies added by the compaction.
    """
    fragmented, grow, live = await fragmented_set(env, rng, set_index, first_tag)
    own_count = len(own_cycles) + len(own_write_cycles)
    own_lines = live[1:1 + own_count]
    quiet_line = live[1 + own_count]
    own_at = dict(zip(sorted(own_cycles) + sorted(own_write_cycles), own_lines))
    written = {own_at[cycle]: sized_line(rng, fragmented.layout.runs[own_at[cycle]][1]) for cycle in own_write_cycles}
    schedule = [(cycle, own_at.get(cycle, stream_lines[order(cycle)])) for cycle in range(2, 2 + stream_cycles)]
    unloaded = await unloaded_latencies(env, sorted(set(line for cycle, line in schedule
                                                        if cycle not in own_write_cycles)))
    unloaded.update(await unloaded_write_latencies(env, written))
    await env.cycles(20)

    async def stream(write_line):
        first = env.cycle + 4
        if write_line == grow:
            write = grow_write(env, rng, grow, RAW_SIZE, identifier=1, delay=first - env.cycle)
        else:
            data = int.from_bytes(env.model.line(write_line)[:32], "little")
            write = env.write_partial(write_line, data, identifier=1, delay=first - env.cycle)
        requests = []
        for cycle, line in schedule:
            identifier = (2 + cycle % 4) if cycle in own_at else 16 + cycle % 32
            if cycle in own_write_cycles:
                requests.append(env.write_line(line, written[line], identifier=0x60 + cycle % 32,
                                               delay=first - env.cycle + cycle))
            else:
                requests.append(env.read(line, identifier=identifier, length=0, delay=first - env.cycle + cycle))
        await env.wait(requests + [write])
        await env.cycles(60)
        return write, [offered_latency(request) - unloaded[request.request.line] for request in requests]

    _, quiet = await stream(quiet_line)
    write, loaded = await stream(grow)
    own_waits = [wait for (cycle, _), wait in zip(schedule, loaded) if cycle in own_at]
    over = [wait for (cycle, _), wait in zip(schedule, loaded) if cycle not in own_at]
    quiet_over = [wait for (cycle, _), wait in zip(schedule, quiet) if cycle not in own_at]
    added = [with_compaction - without for with_compaction, without in zip(over, quiet_over)]
    env.log.info("set %d: own-set waits %s, growing write answered %d cycles after its AW, stream over unloaded"
                 " up to %d without and %d with the compaction, added by it %s", set_index, own_waits,
                 write.done_cycle - write.handshake_cycle, max(quiet_over), max(over), added)
    return fragmented, own_waits, over, added


@cocotb.test()
async def test_lock_with_shared_subarray_held(dut):
    """Hits to other sets keep one sub-array of a compacting set busy in every cycle.

    Row r of set s lies in sub-array (s + r) mod 64, so row r - d of set s + d shares it. Raw lines
    in those rows of four neighbouring sets are read at one request per cycle, always the lower half,
    from just after a growing write until 97 cycles after it. The engine's read of the blocked row is
    refused in every cycle, so it is the last row of its bank and can only be granted by force. This
    is done for rows 15, 0 and 8 of three sets. Hits to the compacting set may wait at most the
    specification's 48 cycles. The latencies of the other hits are reported.
    """
    env, rng = await start(dut, watchdog=4000)
    touched = []
    own = []
    over = []
    added = []
    # Limits are checked at the end, so every trial runs.
    problems = []
    for trial, (set_index, row, distances) in enumerate(((330, 15, (1, 5, 9, 14)), (458, 0, (-1, -4, -10, -15)),
                                                         (586, 8, (-7, -2, 3, 8)))):
        stream_lines = []
        for index, distance in enumerate(distances):
            neighbour, neighbour_row = shared_row(set_index, row, distance)
            lines = await raw_rows(env, rng, neighbour, 0x300 + 4 * index, neighbour_row + 1)
            stream_lines.append(lines[-1])
            touched += lines
        fragmented, own_waits, stream_over, stream_added = await lock_under_stream(
            env, rng, set_index, 0x40 + 8 * trial, stream_lines, lambda cycle: cycle % len(stream_lines))
        touched += fragmented.lines
        own += own_waits
        over += stream_over
        added += stream_added
        if max(own_waits) > OWN_SET_WAIT_LIMIT:
            problems.append(f"with row {row} of set {set_index} held by other hits, hits to the set waited up to"
                            f" {max(own_waits)} cycles beyond their unloaded latency")

    env.result("lock_held_subarray_own_set_wait", max(own), "cycles")
    env.result("lock_held_subarray_other_set_over_unloaded", max(over), "cycles")
    env.result("lock_held_subarray_other_set_added", max(added), "cycles")
    await env.read_back(touched)
    for problem in problems:
        env.error(problem)
    await finish(env)


@cocotb.test()
async def test_lock_shared_subarray_other_sets(dut):
    """The stream of test_lock_with_shared_subarray_held for row 15 of one set, where each hit to
    another set may take at most 2 cycles more than in the same stream with a write that needs no
    compaction.
    """
    env, rng = await start(dut, watchdog=4000)
    set_index = 330
    stream_lines = []
    touched = []
    for index, distance in enumerate((1, 5, 9, 14)):
        neighbour, neighbour_row = shared_row(set_index, ROWS - 1, distance)
        lines = await raw_rows(env, rng, neighbour, 0x300 + 4 * index, neighbour_row + 1)
        stream_lines.append(lines[-1])
        touched += lines
    fragmented, _, _, added = await lock_under_stream(env, rng, set_index, 0x40, stream_lines,
                                                      lambda cycle: cycle % len(stream_lines))
    touched += fragmented.lines
    env.result("lock_held_subarray_one_set_added", max(added), "cycles")
    await env.read_back(touched)
    late = [value for value in added if value > OTHER_SET_ADDED_LIMIT]
    if late:
        env.error(f"limit missed: hits to other sets, {max(added)} cycles added by the compaction of set {set_index}"
                  f" with row 15 held by other hits (limit {OTHER_SET_ADDED_LIMIT}, {len(late)} hits over)")
    await finish(env)


@cocotb.test()
async def test_lock_rows_still_needed(dut):
    """Hits to other sets sweep the sub-arrays of the compacting set's rows at one request per cycle.

    Each of the 16 rows of the set shares its sub-array with a raw line of a neighbour (row r - 1 of
    the next set, and row 1 of the previous set for row 0). The stream reads those lines one per
    cycle in row order, ascending from row 0, ascending from row 8 and descending from row 15, so that in
    one of them it keeps refusing the rows the engine still needs. Hits to the compacting set may
    wait at most 48 cycles, and every other hit may take at most 2 cycles more than in the same stream
    without the compaction. Their latencies over unloaded are reported.
    """
    env, rng = await start(dut, watchdog=4000)
    touched = []
    own = []
    over = []
    added = []
    problems = []
    orders = (lambda cycle: cycle % ROWS, lambda cycle: (cycle + 8) % ROWS, lambda cycle: ROWS - 1 - cycle % ROWS)
    for trial, order in enumerate(orders):
        set_index = 714 + 128 * trial
        above = await raw_rows(env, rng, (set_index + 1) & SET_MASK, 0x300, ROWS - 1)
        below = await raw_rows(env, rng, (set_index - 1) & SET_MASK, 0x310, 2)
        stream_lines = [below[1]] + above
        touched += above + below
        fragmented, own_waits, stream_over, stream_added = await lock_under_stream(
            env, rng, set_index, 0x40 + 8 * trial, stream_lines, order)
        touched += fragmented.lines
        own += own_waits
        over += stream_over
        added += stream_added
        if max(own_waits) > OWN_SET_WAIT_LIMIT:
            problems.append(f"with the rows of set {set_index} swept by other hits (order {trial}), hits to the set"
                            f" waited up to {max(own_waits)} cycles beyond their unloaded latency")
        late = [value for value in stream_added if value > OTHER_SET_ADDED_LIMIT]
        if late:
            problems.append(f"limit missed: hits to other sets, {max(stream_added)} cycles added by the compaction"
                            f" of set {set_index} under the sweep in order {trial} (limit {OTHER_SET_ADDED_LIMIT},"
                            f" {len(late)} hits over)")

    env.result("lock_sweep_own_set_wait", max(own), "cycles")
    env.result("lock_sweep_other_set_over_unloaded", max(over), "cycles")
    env.result("lock_sweep_other_set_added", max(added), "cycles")
    await env.read_back(touched)
    for problem in problems:
        env.error(problem)
    await finish(env)


# Cycles after the growing write in which requests to the compacting set are offered, so that the
# ones offered last are still in flight when the engine decides on the LOCK.
IN_FLIGHT_READ_CYCLES = (8, 10, 12, 14, 16, 18)
IN_FLIGHT_WRITE_CYCLES = (9, 11, 13, 15, 17)


@cocotb.test()
async def test_lock_stream_with_own_set_in_flight(dut):
    """The stream of test_lock_shared_subarray_other_sets, with requests to the compacting set in every
    cycle from 8 to 18 after the growing write, reads and full-line writes that keep their size in
    turn, so that as many of them as the pipeline and the issue register hold are in flight when the
    engine decides on the LOCK. Each hit to another set may take at most 2 cycles more than in the same
    stream with a write that needs no compaction, and each request to the compacting set may wait at
    most 48 cycles more than its unloaded latency.
    """
    env, rng = await start(dut, watchdog=4000)
    set_index = 330
    stream_lines = []
    touched = []
    for index, distance in enumerate((1, 5, 9, 14)):
        neighbour, neighbour_row = shared_row(set_index, ROWS - 1, distance)
        lines = await raw_rows(env, rng, neighbour, 0x300 + 4 * index, neighbour_row + 1)
        stream_lines.append(lines[-1])
        touched += lines
    fragmented, own_waits, _, added = await lock_under_stream(
        env, rng, set_index, 0x40, stream_lines, lambda cycle: cycle % len(stream_lines),
        own_cycles=IN_FLIGHT_READ_CYCLES, own_write_cycles=IN_FLIGHT_WRITE_CYCLES)
    touched += fragmented.lines
    env.result("lock_in_flight_other_set_added", max(added), "cycles")
    env.result("lock_in_flight_own_set_wait", max(own_waits), "cycles")
    await env.read_back(touched)
    late = [value for value in added if value > OTHER_SET_ADDED_LIMIT]
    if late:
        env.error(f"limit missed: hits to other sets, {max(added)} cycles added by the compaction of set {set_index}"
                  f" (limit {OTHER_SET_ADDED_LIMIT}, {len(late)} hits over)")
    if max(own_waits) > OWN_SET_WAIT_LIMIT:
        env.error(f"limit missed: requests to set {set_index} while it compacts, {max(own_waits)} cycles beyond"
                  f" unloaded (limit {OWN_SET_WAIT_LIMIT})")
    await finish(env)


# REQUESTS OF EVERY KIND WOKEN BY ONE LOCK
HOLED_LINES = 31  # 23 lines of 2 segments and 8 zero lines, the last line of super-block 7 absent
HOLES = 8
WOKEN_TRIALS = 16
WOKEN_OFFSET = 8  # cycles from the growing write's AW handshake to the first request of the stream
WOKEN_KINDS = ["single-beat read"] * 21 + ["two-beat read"] * 21 + ["full-line write"] * 5 + ["partial write"] * 5


def holed_runs(rng):
    """Runs of 2 segments to zero after the set is written in order, a run to grow with no free run beside
    it and a run to grow beside a hole.

    Run k lies in segments 2k and 2k+1. No two holes touch, and run 30 is kept so that no hole reaches the
    free run at the top, so every free run has 2 segments.
    """
    holes, free, enclosed = holed_choices(rng, HOLED_LINES, HOLES)
    beside = [run for run in range(HOLED_LINES - 1) if run not in free and {run - 1, run + 1} & set(holes)]
    return holes, rng.choice(enclosed), rng.choice(beside)


async def holed_set(env, contents_seed, set_index, first_tag, holes):
    """The set written in order with contents drawn from the seed, then the holes zeroed."""
    lines = [address(first_tag + run // 4, set_index, run % 4) for run in range(HOLED_LINES)]
    built = FragmentedSet(set_index, [(line, 2) for line in lines], [lines[run] for run in holes])
    await built.build(env, random.Random(contents_seed))
    return built


def two_segment_partial(rng, current):
    """Two beats that strobe one element in each half of the line and keep it at 2 segments."""
    base = int.from_bytes(current[:8], "little")
    while True:
        elements = (rng.randrange(1, 4), rng.randrange(4, 8))
        values = [(base + rng.randint(-100, 100)) % (1 << 64) for _ in elements]
        merged = bytearray(current)
        for element, value in zip(elements, values):
            merged[8 * element:8 * element + 8] = value.to_bytes(8, "little")
        if compress(bytes(merged))[0] == 2:
            break
    beats = []
    for half, element, value in zip((0, 1), elements, values):
        lane = 8 * element - 32 * half
        beats.append((value << 8 * lane, 0xFF << lane))
    return beats, bytes(merged)


def stream_entry(rng, kind, keys, contents):
    """(kind, key, ID, payload) of one request of the given kind, with the data of a write worked out
    from the contents its line will hold at its handshake, which it then updates."""
    key = rng.choice(keys)
    identifier = rng.randint(2, 9)
    if kind == "single-beat read":
        payload = 32 * rng.randrange(2)
    elif kind == "two-beat read":
        payload = None
    elif kind == "full-line write":
        payload = sized_line(rng, 2)
        contents[key] = payload
    else:
        payload, contents[key] = two_segment_partial(rng, contents[key])
    return kind, key, identifier, payload


def woken_stream(rng, keys, contents):
    """(kind, key, ID, payload) of the 52 requests, with the data of every write worked out from the
    contents the line will hold at its handshake."""
    contents = dict(contents)
    kinds = list(WOKEN_KINDS)
    rng.shuffle(kinds)
    stream = []
    for kind in kinds:
        stream.append(stream_entry(rng, kind, keys, contents))
    return stream


async def run_offered_stream(env, rng, lines, grow, stream, offsets, b_pause=None):
    """The growing write, then each request of the stream offered the given number of cycles after its AW
    handshake, reads on AR and writes on AW. A b_pause pattern drives BREADY from the offers to the last
    response, and BREADY stays high after it.

    Returns the growing write, the requests and the compactions counted over the run.
    """
    compactions = await env.reg_read("CNT_COMPACTIONS")
    first = env.cycle + 4
    write = env.write_line(grow, sized_line(rng, RAW_SIZE), identifier=1, delay=first - env.cycle)
    if b_pause is not None:
        env.upstream.pause["b"] = b_pause
    requests = []
    for offset, (kind, key, identifier, payload) in zip(offsets, stream):
        delay = first + offset - env.cycle
        line = lines[key]
        if kind == "single-beat read":
            requests.append(env.read(line + payload, identifier, length=0, delay=delay))
        elif kind == "two-beat read":
            requests.append(env.read(line, identifier, length=1, delay=delay))
        elif kind == "full-line write":
            requests.append(env.write_line(line, payload, identifier, delay=delay))
        else:
            requests.append(env.write(line, payload, identifier, delay=delay))
    await env.wait(requests + [write])
    if b_pause is not None:
        env.upstream.pause["b"] = itertools.repeat(False)
    await env.cycles(60)
    if write.handshake_cycle != first:
        env.error(f"the growing write to {grow:#x} was accepted in cycle {write.handshake_cycle}, offered in {first}")
    counted = await env.reg_read("CNT_COMPACTIONS") - compactions
    return write, requests, counted


async def run_woken_stream(env, rng, lines, grow, stream):
    """The growing write, then the stream one request per cycle from 8 cycles after its AW handshake.

    Returns each request's cycles from its address handshake to its last R beat or its B, and the
    compactions counted over the run.
    """
    offsets = [WOKEN_OFFSET + index for index in range(len(stream))]
    _, requests, counted = await run_offered_stream(env, rng, lines, grow, stream, offsets)
    return [request.done_cycle - request.handshake_cycle for request in requests], counted


@cocotb.test()
async def test_lock_woken_requests_of_every_kind(dut):
    """Requests of every kind to a compacting set, against the same stream where the set does not compact.

    A set holds 23 lines of 2 segments and 8 zero lines whose free segments form runs of 2. A full-line
    write grows a line with no free run beside it to 4 segments, which compacts the set, and 52 requests
    to the other lines follow one per cycle from 8 cycles after its AW handshake: single-beat and
    two-beat reads, full-line writes of 2-segment data and two-beat writes that strobe 16 bytes and
    keep the line at 2 segments, with IDs 2 to 9. A second set with the same contents takes a growing
    write beside a hole, which fits in place, and then the same stream. Each request's cycles from its
    address handshake to its last R beat or its B may exceed those of its counterpart by at most 48.
    Only trials where the first set compacts exactly once and the second never are compared, and each
    trial draws its holes, lines, order and IDs from the seed.
    """
    env, rng = await start(dut, watchdog=4000)
    added = []
    compared = 0
    for trial in range(WOKEN_TRIALS):
        set_index = 2 + 64 * trial
        holes, compacting_run, fitting_run = holed_runs(rng)
        contents_seed = rng.getrandbits(32)
        compacting = await holed_set(env, contents_seed, set_index, 0x200 + 16 * trial, holes)
        fitting = await holed_set(env, contents_seed, set_index + 32, 0x200 + 16 * trial, holes)
        if compacting.layout.store(compacting.lines[compacting_run], RAW_SIZE) != "compact":
            raise AssertionError(f"growing run {compacting_run} of set {set_index} does not compact it")
        if fitting.layout.store(fitting.lines[fitting_run], RAW_SIZE, own_free=True) != "fit":
            raise AssertionError(f"growing run {fitting_run} of set {set_index + 32} does not fit in place")
        keys = range(HOLED_LINES)
        others = [key for key in keys if key not in (compacting_run, fitting_run)]
        contents = {key: env.model.line(compacting.lines[key]) for key in keys}
        if any(env.model.line(fitting.lines[key]) != contents[key] for key in keys):
            raise AssertionError("the two sets of a trial do not hold the same contents")
        stream = woken_stream(rng, others, contents)

        fitting_cycles, fitting_count = await run_woken_stream(env, rng, fitting.lines, fitting.lines[fitting_run],
                                                               stream)
        compacting_cycles, compacting_count = await run_woken_stream(env, rng, compacting.lines,
                                                                     compacting.lines[compacting_run], stream)
        trial_added = [loaded - reference for loaded, reference in zip(compacting_cycles, fitting_cycles)]
        worst = max(range(len(stream)), key=lambda index: trial_added[index])
        kind, key, identifier, _ = stream[worst]
        env.log.info("trial %d, sets %d and %d: %d and %d compactions, holes at runs %s, growing runs %d and %d,"
                     " worst %s of run %d with ID %d, %d cycles against %d, added %d", trial, set_index,
                     set_index + 32, compacting_count, fitting_count, holes, compacting_run, fitting_run, kind, key,
                     identifier, compacting_cycles[worst], fitting_cycles[worst], trial_added[worst])
        if compacting_count == 1 and fitting_count == 0:
            compared += 1
            added += trial_added
        else:
            env.log.warning("trial %d left out: %d compactions with the compacting write, %d without", trial,
                            compacting_count, fitting_count)
        await env.read_back(compacting.lines + fitting.lines)

    if not compared:
        env.error(f"none of {WOKEN_TRIALS} trials compacted exactly once, so no wait was measured")
    env.result("lock_woken_trials_compared", compared, "trials")
    if added:
        env.result("lock_woken_added", max(added), "cycles")
    if added and max(added) > OWN_SET_WAIT_LIMIT:
        env.error(f"limit missed: own-set wait {max(added)} cycles beyond the stream without the"
                  f" compaction, limit {OWN_SET_WAIT_LIMIT}")
    await finish(env)


def judge_worst_wait(env, worst_case, trials, name):
    """Give the worst (added cycles, request) of the compared trials as a result, and a wait beyond the
    limit as an error."""
    if worst_case is None:
        env.error(f"none of {trials} trials compacted exactly once, so no wait was measured")
        return
    env.result(name, worst_case[0], "cycles")
    if worst_case[0] > OWN_SET_WAIT_LIMIT:
        env.error(f"limit missed: own-set wait {worst_case[0]} cycles beyond the stream without the compaction"
                  f" ({worst_case[1]}, limit {OWN_SET_WAIT_LIMIT})")


# WOKEN REQUESTS DRAWN ONE BY ONE
DRAWN_TRIALS = 32
READ_SHARE = 0.8


def drawn_stream(rng, keys, contents, count=52):
    """(kind, key, ID, payload) of requests whose kind, line and ID are each drawn on their own, 80% reads
    and 20% writes, each half of one form and half of the other. The write count thus varies from trial to
    trial, unlike the fixed mix of woken_stream."""
    contents = dict(contents)
    stream = []
    for _ in range(count):
        if rng.random() < READ_SHARE:
            kind = rng.choice(("single-beat read", "two-beat read"))
        else:
            kind = rng.choice(("full-line write", "partial write"))
        stream.append(stream_entry(rng, kind, keys, contents))
    return stream


@cocotb.test()
async def test_lock_woken_drawn_mix(dut):
    """The sets and streams of test_lock_woken_requests_of_every_kind, with each request's kind drawn on
    its own, so that some trials wake more writes ahead of a read than the fixed mix holds.

    Each request's cycles from its address handshake to its last R beat or its B may exceed those of its
    counterpart in the stream without the compaction by at most 48. Only trials where the growing write
    compacts exactly once and the one beside a hole never are compared. Reads are checked against the
    reference model throughout.
    """
    env, rng = await start(dut, watchdog=4000)
    added = []
    worst_case = None
    for trial in range(DRAWN_TRIALS):
        set_index = 3 + 32 * trial
        fitting_set = set_index + 16
        holes, compacting_run, fitting_run = holed_runs(rng)
        contents_seed = rng.getrandbits(32)
        compacting = await holed_set(env, contents_seed, set_index, 0x280 + 16 * (trial % 8), holes)
        fitting = await holed_set(env, contents_seed, fitting_set, 0x280 + 16 * (trial % 8), holes)
        if compacting.layout.store(compacting.lines[compacting_run], RAW_SIZE) != "compact":
            raise AssertionError(f"growing run {compacting_run} of set {set_index} does not compact it")
        if fitting.layout.store(fitting.lines[fitting_run], RAW_SIZE, own_free=True) != "fit":
            raise AssertionError(f"growing run {fitting_run} of set {fitting_set} does not fit in place")
        others = [key for key in range(HOLED_LINES) if key not in (compacting_run, fitting_run)]
        contents = {key: env.model.line(compacting.lines[key]) for key in range(HOLED_LINES)}
        stream = drawn_stream(rng, others, contents)

        fitting_cycles, fitting_count = await run_woken_stream(env, rng, fitting.lines, fitting.lines[fitting_run],
                                                               stream)
        compacting_cycles, compacting_count = await run_woken_stream(env, rng, compacting.lines,
                                                                     compacting.lines[compacting_run], stream)
        trial_added = [loaded - reference for loaded, reference in zip(compacting_cycles, fitting_cycles)]
        worst = max(range(len(stream)), key=lambda index: trial_added[index])
        kind, key, identifier, _ = stream[worst]
        writes_ahead = sum(1 for entry in stream[:worst] if entry[0].endswith("write"))
        env.log.info("trial %d, sets %d and %d: %d and %d compactions, worst %s %d of run %d with ID %d behind %d"
                     " writes, %d cycles against %d, added %d", trial, set_index, fitting_set, compacting_count,
                     fitting_count, kind, worst, key, identifier, writes_ahead, compacting_cycles[worst],
                     fitting_cycles[worst], trial_added[worst])
        if compacting_count == 1 and fitting_count == 0:
            added += trial_added
            if worst_case is None or trial_added[worst] > worst_case[0]:
                worst_case = (trial_added[worst], f"{kind} with ID {identifier} in trial {trial}")
        else:
            env.log.warning("trial %d left out: %d compactions with the compacting write, %d without", trial,
                            compacting_count, fitting_count)
        await env.read_back(compacting.lines + fitting.lines)

    judge_worst_wait(env, worst_case, DRAWN_TRIALS, "lock_woken_drawn_added")
    await finish(env)


# HITS IN OTHER SETS WHILE A HOLED SET COMPACTS
HOLED_STREAM_CYCLES = range(2, 98)
HOLED_STREAM_SIZE = 4  # 16-byte reads
ALIAS_DISTANCE = 64  # sets this far apart map every row to the same sub-array


async def holed_lock_under_stream(env, rng, set_index, first_tag, stream_lines):
    """Hits to stream_lines offered one per cycle in turn after a full-line write that grows a line of a
    holed set, against the same stream after a growing write with a hole above it in a set with the same
    contents and sub-arrays. Returns the stream's latencies with and without the compaction."""
    holes, compacting_run, _ = holed_runs(rng)
    fitting_run = rng.choice([run for run in range(HOLED_LINES - 1) if run not in holes and run + 1 in holes])
    contents_seed = rng.getrandbits(32)
    fitting_set = set_index + ALIAS_DISTANCE
    compacting = await holed_set(env, contents_seed, set_index, first_tag, holes)
    fitting = await holed_set(env, contents_seed, fitting_set, first_tag, holes)
    if compacting.layout.store(compacting.lines[compacting_run], RAW_SIZE) != "compact":
        raise AssertionError(f"growing run {compacting_run} of set {set_index} does not compact it")
    if fitting.layout.store(fitting.lines[fitting_run], RAW_SIZE, own_free=True) != "fit":
        raise AssertionError(f"growing run {fitting_run} of set {fitting_set} does not fit in place")
    live = [run for run in range(HOLED_LINES) if run not in holes and run not in (compacting_run, fitting_run)]
    own_at = dict(zip(OWN_HIT_CYCLES, rng.sample(live, len(OWN_HIT_CYCLES))))

    async def stream(lines, grow):
        compactions = await env.reg_read("CNT_COMPACTIONS")
        first = env.cycle + 4
        write = env.write_line(grow, sized_line(rng, RAW_SIZE), identifier=1, delay=first - env.cycle)
        reads = []
        for cycle in HOLED_STREAM_CYCLES:
            if cycle in own_at:
                line, identifier = lines[own_at[cycle]], 2 + cycle % 4
            else:
                line, identifier = stream_lines[cycle % len(stream_lines)], 16 + cycle % 32
            reads.append(env.read(line, identifier, length=0, size=HOLED_STREAM_SIZE, delay=first + cycle - env.cycle))
        await env.wait(reads + [write])
        await env.cycles(60)
        if write.handshake_cycle != first:
            env.error(f"the growing write to {grow:#x} was accepted in cycle {write.handshake_cycle},"
                      f" offered in {first}")
        counted = await env.reg_read("CNT_COMPACTIONS") - compactions
        hits = [offered_latency(read) for cycle, read in zip(HOLED_STREAM_CYCLES, reads) if cycle not in own_at]
        return hits, counted

    without, fitting_count = await stream(fitting.lines, fitting.lines[fitting_run])
    loaded, compacting_count = await stream(compacting.lines, compacting.lines[compacting_run])
    if compacting_count != 1 or fitting_count != 0:
        env.error(f"CNT_COMPACTIONS advanced by {compacting_count} for the growing write to set {set_index} and by"
                  f" {fitting_count} for the one to set {fitting_set}, expected 1 and 0")
    await env.read_back(compacting.lines + fitting.lines)
    return loaded, without


@cocotb.test()
async def test_lock_holed_set_shared_subarray(dut):
    """Hits to other sets that share one sub-array of a set whose free segments lie in holes of 2.

    The set holds 23 lines of 2 segments and 8 zero lines. For row 15, 0 and 8 of three such sets, four
    empty neighbours that share the row's sub-array take raw lines up to the sharing row, and the last
    of each is read by 16-byte hits offered one per cycle in turn from 2 cycles after a full-line write
    that grows a line with no hole beside it, except in cycles 18, 21, 24 and 27, where a hit to the set
    takes the stream's place. Each hit may take at most 2 cycles more than in the same stream after a
    growing write with a hole above it, in a set 64 away with the same contents, which needs no
    compaction.
    """
    env, rng = await start(dut, watchdog=4000)
    touched = []
    problems = []
    for trial, (set_index, row, distances) in enumerate(((330, 15, (1, 5, 9, 14)), (458, 0, (-1, -4, -10, -15)),
                                                         (586, 8, (-7, -2, 3, 8)))):
        stream_lines = []
        for index, distance in enumerate(distances):
            neighbour, neighbour_row = shared_row(set_index, row, distance)
            lines = await raw_rows(env, rng, neighbour, 0x300 + 4 * index, neighbour_row + 1)
            stream_lines.append(lines[-1])
            touched += lines
        loaded, without = await holed_lock_under_stream(env, rng, set_index, 0x40 + 8 * trial, stream_lines)
        added = [with_compaction - reference for with_compaction, reference in zip(loaded, without)]
        env.log.info("set %d, row %d: longest hit %d cycles with the compaction and %d without, added %s", set_index,
                     row, max(loaded), max(without), added)
        env.result(f"lock_holed_row{row}_other_set_added", max(added), "cycles")
        late = [value for value in added if value > OTHER_SET_ADDED_LIMIT]
        if late:
            problems.append(f"limit missed: hits to other sets, {max(added)} cycles added by the compaction of set"
                            f" {set_index} with holes of 2 and row {row} held by other hits (limit"
                            f" {OTHER_SET_ADDED_LIMIT}, {len(late)} hits over)")

    await env.read_back(touched)
    for problem in problems:
        env.error(problem)
    await finish(env)


# WOKEN REQUESTS ON BOTH ADDRESS CHANNELS
PORT_SET = 297
PORT_COMPACTING_RUN = 19  # line 3 of super-block 4, live runs on both sides
PORT_FITTING_RUN = 0  # a hole above it
PORT_HOLES = tuple(range(1, HOLED_LINES - 1, 4))  # line 1 of every super-block
PORT_WRITES = (  # (cycle of the AW, kind, ID, run)
    (8, "partial write", 4, 8), (9, "partial write", 6, 8), (10, "partial write", 8, 24),
    (11, "partial write", 4, 20), (12, "full-line write", 3, 12), (13, "full-line write", 5, 16),
    (14, "partial write", 6, 16), (15, "full-line write", 3, 20), (16, "partial write", 6, 20),
    (17, "partial write", 9, 28), (18, "partial write", 9, 28),
)
PORT_FIRST_READ = 8
PORT_READS = (  # ID/run of the AR in each cycle from PORT_FIRST_READ, b for two beats
    "4/16b 9/12 4/28 3/8b 4/4 7/12 5/24 2/12 3/12b 2/12 6/12 7/4b 7/24 3/24b 6/28 7/28 3/12b 7/8 7/24b 4/16b"
    " 5/28b 6/16b 2/16 6/4 4/4 6/4 2/12b 9/12b 6/4b 3/12b 6/8 4/4b 7/24 4/28b 7/16b 3/20b 2/12b 4/12b 8/20b"
    " 7/12b 7/8b"
)
PORT_KIND_LABELS = {"single-beat read": "AR 1 beat", "two-beat read": "AR 2 beats", "full-line write": "AW full",
                    "partial write": "AW strobed"}


def port_stream(rng, contents):
    """Offsets and (kind, key, ID, payload) of the 11 writes and 41 reads, in the order they are offered.

    The data of each write is worked out from the contents its line holds at its AW handshake.
    """
    contents = dict(contents)
    entries = []
    for cycle, kind, identifier, key in PORT_WRITES:
        if kind == "full-line write":
            payload = sized_line(rng, 2)
            contents[key] = payload
        else:
            payload, contents[key] = two_segment_partial(rng, contents[key])
        entries.append((cycle, 1, (kind, key, identifier, payload)))

    for index, text in enumerate(PORT_READS.split()):
        identifier, run = text.split("/")
        if run.endswith("b"):
            kind, key, payload = "two-beat read", int(run[:-1]), None
        else:
            kind, key, payload = "single-beat read", int(run), 32 * rng.randrange(2)
        entries.append((PORT_FIRST_READ + index, 0, (kind, key, int(identifier), payload)))

    entries.sort(key=lambda entry: entry[:2])
    return [cycle for cycle, _, _ in entries], [entry for _, _, entry in entries]


def watch_r_beats(env):
    """Cycles of every upstream R beat taken from now on."""
    cycles = []
    read_beat = env.scoreboard.read_beat

    def counted(rid, data, resp, last, cycle, valid_cycle):
        cycles.append(cycle)
        return read_beat(rid, data, resp, last, cycle, valid_cycle)

    env.scoreboard.read_beat = counted
    return cycles


def longest_busy(cycles):
    """(first, last) of the longest run of consecutive cycles."""
    best = None
    start = None
    for previous, cycle in zip([None] + cycles, cycles):
        if previous is None or cycle != previous + 1:
            start = cycle
        if best is None or cycle - start > best[1] - best[0]:
            best = (start, cycle)
    return best


def request_table(stream, offsets, zero, loaded, reference_zero, reference):
    """Added cycles of each request, the rows of the per-request table and the number of address
    handshakes that differ from the offered cycle, with and without the compaction.

    The table counts the cycles of each run from its growing write's AW handshake (zero).
    """
    added = [(with_compaction.done_cycle - with_compaction.handshake_cycle)
             - (without.done_cycle - without.handshake_cycle) for with_compaction, without in zip(loaded, reference)]
    rows = ["  #  kind        ID  run  offered  handshake/done with  handshake/done without  added"]
    late = [0, 0]
    for index, ((kind, key, identifier, _), offset) in enumerate(zip(stream, offsets)):
        with_compaction, without = loaded[index], reference[index]
        shakes = (with_compaction.handshake_cycle - zero, without.handshake_cycle - reference_zero)
        for run, shake in enumerate(shakes):
            late[run] += shake != offset
        rows.append(f"{index:3d}  {PORT_KIND_LABELS[kind]:<10}  {identifier:2d}  {key:3d}  {offset:7d}"
                    f"  {shakes[0]:9d}/{with_compaction.done_cycle - zero:<9d}"
                    f"  {shakes[1]:11d}/{without.done_cycle - reference_zero:<10d}  {added[index]:5d}")
    return added, rows, late


async def compare_listed_stream(env, rng, set_index, first_tag, make_stream):
    """Build the holed set at set_index and a copy of it ALIAS_DISTANCE sets away, which maps its rows to the
    same sub-arrays, and draw the stream from their contents with make_stream(rng, contents). Run it after a
    growing write that compacts the first set and again after one that fits beside a hole in the second.
    CNT_COMPACTIONS must advance by one and then by none. Logs the per-request table and returns the
    stream's offsets, its entries, each request's added cycles, the worst request, the late handshakes of
    each run and the lines of both sets."""
    fitting_set = set_index + ALIAS_DISTANCE
    contents_seed = rng.getrandbits(32)
    compacting = await holed_set(env, contents_seed, set_index, first_tag, PORT_HOLES)
    fitting = await holed_set(env, contents_seed, fitting_set, first_tag, PORT_HOLES)
    if compacting.layout.store(compacting.lines[PORT_COMPACTING_RUN], RAW_SIZE) != "compact":
        raise AssertionError(f"growing run {PORT_COMPACTING_RUN} of set {set_index} does not compact it")
    if fitting.layout.store(fitting.lines[PORT_FITTING_RUN], RAW_SIZE, own_free=True) != "fit":
        raise AssertionError(f"growing run {PORT_FITTING_RUN} of set {fitting_set} does not fit in place")
    contents = {key: env.model.line(compacting.lines[key]) for key in range(HOLED_LINES)}
    offsets, stream = make_stream(rng, contents)
    beats = watch_r_beats(env)

    # BOTH RUNS
    runs = []
    for lines, grow in ((compacting.lines, compacting.lines[PORT_COMPACTING_RUN]),
                        (fitting.lines, fitting.lines[PORT_FITTING_RUN])):
        opened = len(beats)
        write, requests, counted = await run_offered_stream(env, rng, lines, grow, stream, offsets)
        zero = write.handshake_cycle
        busy = longest_busy([cycle - zero for cycle in beats[opened:]])
        runs.append((zero, requests, counted, busy))
    (zero, loaded, compacting_count, busy), (reference_zero, reference, fitting_count, reference_busy) = runs
    if compacting_count != 1 or fitting_count != 0:
        env.error(f"CNT_COMPACTIONS advanced by {compacting_count} with the growing write to set {set_index} and by"
                  f" {fitting_count} with the one to set {fitting_set}, expected 1 and 0")

    # PER-REQUEST TABLE
    added, rows, late = request_table(stream, offsets, zero, loaded, reference_zero, reference)
    env.log.info("requests of set %d against set %d, cycles from the growing write's AW handshake:\n%s", set_index,
                 fitting_set, "\n".join(rows))
    env.log.info("longest run of R beats in consecutive cycles: %d to %d with the compaction, %d to %d without",
                 *busy, *reference_busy)
    worst = max(range(len(stream)), key=lambda index: added[index])
    return SimpleNamespace(offsets=offsets, stream=stream, added=added, worst=worst, late=late,
                           lines=compacting.lines + fitting.lines)


def judge_listed_stream(env, compared):
    """A wait of the worst request of a compared stream beyond the limit, as an error."""
    worst = compared.worst
    kind, key, identifier, _ = compared.stream[worst]
    if compared.added[worst] > OWN_SET_WAIT_LIMIT:
        env.error(f"limit missed: own-set wait {compared.added[worst]} cycles beyond the stream without the"
                  f" compaction ({kind} of run {key} with ID {identifier} offered in cycle {compared.offsets[worst]},"
                  f" limit {OWN_SET_WAIT_LIMIT})")


@cocotb.test()
async def test_lock_woken_port_stream(dut):
    """Requests woken by one compaction, offered on AR and AW in the same cycles.

    Set 297 holds lines 0 to 3 of super-blocks 0 to 7, all but line 3 of super-block 7, each written whole
    with 2-segment data in order, so line i holds segments 2i and 2i+1. Lines 1, 5, ..., 29 are then zeroed. A full-line
    write of raw data to line 19, which has no hole beside it, compacts the set. From 8 cycles after its AW
    handshake, 11 writes are offered on AW in cycles 8 to 18 and 41 reads on AR in cycles 8 to 48, all to line 0
    of super-blocks 1 to 7 with IDs 2 to 9, as listed in PORT_WRITES and PORT_READS. The same stream then runs
    in the set 64 away, which holds the same contents and maps its rows to the same sub-arrays, after a
    growing write to line 0, which grows into the hole above it. CNT_COMPACTIONS must advance by exactly one
    in the first run and not at all in the second. Each request's cycles from its address handshake to its
    last R beat or its B may exceed those of its counterpart by at most 48.
    """
    env, rng = await start(dut, watchdog=4000)
    compared = await compare_listed_stream(env, rng, PORT_SET, 0x200, port_stream)
    late_handshakes = sum(compared.late)
    if late_handshakes:
        env.log.warning("%d address handshakes fell later than offered, so the stream differs from the one listed",
                        late_handshakes)

    env.result("lock_woken_port_added", compared.added[compared.worst], "cycles")
    judge_listed_stream(env, compared)
    await env.read_back(compared.lines)
    await finish(env)


# WOKEN REQUESTS ON BOTH ADDRESS CHANNELS, DRAWN
PORT_DRAWN_TRIALS = 16
PORT_SBLOCK_KEYS = tuple(range(4, HOLED_LINES, 4))  # line 0 of super-blocks 1 to 7
PORT_DRAWN_WRITES = 11
PORT_DRAWN_READS = 41
PORT_PARTIAL_SHARE = 0.7
PORT_TWO_BEAT_SHARE = 0.55


def port_drawn_stream(rng, keys, contents):
    """Offsets and (kind, key, ID, payload) of a burst of writes on AW and a read in every cycle on AR, as in
    port_stream, with the kinds, lines, IDs and the first cycle of the burst drawn from the seed."""
    contents = dict(contents)
    entries = []
    first_write = PORT_FIRST_READ + rng.randrange(4)
    for index in range(PORT_DRAWN_WRITES):
        kind = "partial write" if rng.random() < PORT_PARTIAL_SHARE else "full-line write"
        entries.append((first_write + index, 1, stream_entry(rng, kind, keys, contents)))
    for index in range(PORT_DRAWN_READS):
        kind = "two-beat read" if rng.random() < PORT_TWO_BEAT_SHARE else "single-beat read"
        entries.append((PORT_FIRST_READ + index, 0, stream_entry(rng, kind, keys, contents)))
    entries.sort(key=lambda entry: entry[:2])
    return [cycle for cycle, _, _ in entries], [entry for _, _, entry in entries]


@cocotb.test()
async def test_lock_woken_port_drawn(dut):
    """The stream of test_lock_woken_port_stream with its requests drawn from the seed.

    Each trial builds the holed set of that test and a copy of it in two fresh sets. A burst of 11 writes,
    strobed or full-line, is offered on AW one per cycle from a drawn cycle between 8 and 11 after the growing
    write's AW handshake, and 41 single-beat or two-beat reads on AR in cycles 8 to 48. Each request draws
    its ID from 2 to 9 and its line either from line 0 of super-blocks 1 to 7 or from every line that is
    neither a hole nor grown, as the trial draws. Each request's cycles from its address handshake to its
    last R beat or its B may exceed those of its counterpart in the set that does not compact by at most 48.
    Only trials where the growing write compacts exactly once and the one beside a hole never are compared.
    """
    env, rng = await start(dut, watchdog=4000)
    spread = [key for key in range(HOLED_LINES)
              if key not in PORT_HOLES and key not in (PORT_COMPACTING_RUN, PORT_FITTING_RUN)]
    beats = watch_r_beats(env)
    worst_case = None
    compared = 0
    for trial in range(PORT_DRAWN_TRIALS):
        set_index = 3 + 32 * trial
        fitting_set = set_index + 16
        contents_seed = rng.getrandbits(32)
        compacting = await holed_set(env, contents_seed, set_index, 0x280 + 16 * (trial % 8), PORT_HOLES)
        fitting = await holed_set(env, contents_seed, fitting_set, 0x280 + 16 * (trial % 8), PORT_HOLES)
        if compacting.layout.store(compacting.lines[PORT_COMPACTING_RUN], RAW_SIZE) != "compact":
            raise AssertionError(f"growing run {PORT_COMPACTING_RUN} of set {set_index} does not compact it")
        if fitting.layout.store(fitting.lines[PORT_FITTING_RUN], RAW_SIZE, own_free=True) != "fit":
            raise AssertionError(f"growing run {PORT_FITTING_RUN} of set {fitting_set} does not fit in place")
        keys = PORT_SBLOCK_KEYS if rng.random() < 0.5 else spread
        contents = {key: env.model.line(compacting.lines[key]) for key in range(HOLED_LINES)}
        offsets, stream = port_drawn_stream(rng, keys, contents)

        _, reference, fitting_count = await run_offered_stream(env, rng, fitting.lines,
                                                               fitting.lines[PORT_FITTING_RUN], stream, offsets)
        opened = len(beats)
        write, loaded, compacting_count = await run_offered_stream(env, rng, compacting.lines,
                                                                   compacting.lines[PORT_COMPACTING_RUN], stream,
                                                                   offsets)
        busy = longest_busy([cycle - write.handshake_cycle for cycle in beats[opened:]])
        added = [(with_compaction.done_cycle - with_compaction.handshake_cycle)
                 - (without.done_cycle - without.handshake_cycle)
                 for with_compaction, without in zip(loaded, reference)]
        worst = max(range(len(stream)), key=lambda index: added[index])
        kind, key, identifier, _ = stream[worst]
        line_writes = sum(1 for entry in stream[:worst] if entry[1] == key and entry[0].endswith("write"))
        same_id = sum(1 for entry in stream[:worst]
                      if entry[2] == identifier and entry[0].endswith("write") == kind.endswith("write"))
        cycles = [request.done_cycle - request.handshake_cycle for request in (loaded[worst], reference[worst])]
        env.log.info("trial %d, sets %d and %d, lines %s: %d and %d compactions, worst %s of run %d with ID %d"
                     " offered in cycle %d behind %d writes of its line and %d older requests of its ID on its"
                     " channel, %d cycles against %d, R busy in cycles %d to %d", trial, set_index, fitting_set,
                     "line 0 of B1 to B7" if keys is PORT_SBLOCK_KEYS else "all", compacting_count, fitting_count,
                     kind, key, identifier, offsets[worst], line_writes, same_id, *cycles, *busy)
        if compacting_count == 1 and fitting_count == 0:
            compared += 1
            if worst_case is None or added[worst] > worst_case[0]:
                worst_case = (added[worst], f"{kind} of run {key} with ID {identifier} offered in cycle"
                                            f" {offsets[worst]} of trial {trial}")
        else:
            env.log.warning("trial %d left out: %d compactions with the compacting write, %d without", trial,
                            compacting_count, fitting_count)
        await env.read_back(compacting.lines + fitting.lines)

    if worst_case is not None:
        env.result("lock_woken_port_drawn_trials_compared", compared, "trials")
    judge_worst_wait(env, worst_case, PORT_DRAWN_TRIALS, "lock_woken_port_drawn_added")
    await finish(env)
