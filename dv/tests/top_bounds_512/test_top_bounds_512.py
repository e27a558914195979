"""Tests of the slice built at 512 sets."""

from types import SimpleNamespace

import cocotb

from coo_model.compression import RAW_SIZE, compress
from set_layout import sized_line
from test_top_bounds import (HOLED_LINES, PORT_COMPACTING_RUN, PORT_FITTING_RUN, PORT_HOLES, compare_listed_stream,
                             finish, holed_set, judge_listed_stream, longest_busy, request_table, run_offered_stream,
                             start, watch_r_beats)
from test_top_bounds import test_lock_woken_port_stream  # noqa: F401

# AW HELD DURING THE LOCK
HELD_AW_SET = 85
HELD_AW_TAG = 0x240
HELD_AW_WRITES = (  # (offered cycle, kind, ID, run, first strobed byte, size before, size after)
    (8, "partial write", 4, 16, 16, 2, 4), (9, "full-line write", 6, 4, None, 2, 2),
    (10, "full-line write", 8, 8, None, 2, 2), (11, "full-line write", 6, 12, None, 2, 2),
    (12, "partial write", 5, 20, 32, 2, 4), (13, "partial write", 8, 24, 48, 2, 4),
    (14, "full-line write", 4, 8, None, 2, 2), (15, "full-line write", 6, 28, None, 2, 2),
    (16, "partial write", 9, 24, 16, 4, 4), (17, "partial write", 5, 20, 16, 4, 4),
    (18, "partial write", 4, 24, 0, 4, 4), (19, "partial write", 4, 28, 0, 2, 4),
    (20, "full-line write", 8, 16, None, 4, 2), (21, "partial write", 5, 20, 32, 4, 2),
    (22, "full-line write", 3, 12, None, 2, 2), (23, "full-line write", 6, 12, None, 2, 2),
    (24, "full-line write", 4, 24, None, 4, 2), (25, "full-line write", 4, 12, None, 2, 2),
    (26, "full-line write", 9, 28, None, 4, 2), (28, "full-line write", 4, 20, None, 2, 2),
    (29, "partial write", 7, 16, 48, 2, 4), (31, "full-line write", 8, 8, None, 2, 2),
)
HELD_AW_FIRST_READ = 8
HELD_AW_READS = (  # ID/run of the AR in each cycle from HELD_AW_FIRST_READ, b for two beats, +n for a byte offset
    "4/12b 9/28b 2/8+63 7/4b 6/4b 6/20+8 3/24+54 6/24+32 9/20b 7/12b 3/16b 5/8+19 9/8b 3/8+63 6/8+57 6/28b"
    " 9/8b 7/8+3 2/24b 5/8+24 4/28b 3/8b 2/28+28 5/8+27 6/16+12 7/24+29 3/20+13 2/8b 4/16+60 9/28+26"
)
QUARTER_BYTES = 16
QUARTER_TRIES = 64


def quarter_write(rng, current, first, size, own_base):
    """Two beats that strobe the 16 bytes from byte first with two elements of another 2-segment line,
    and the merged line, which the compressor stores in the given size.

    The elements lie near the line's own base when that gives the size, so that a later write of the
    line can bring it back to 2 segments, and are taken from an unrelated line otherwise.
    """
    near = [[(own_base + rng.randint(-100, 100)) % (1 << 64) for _ in range(2)] for _ in range(QUARTER_TRIES)]
    unrelated = []
    for _ in range(QUARTER_TRIES):
        other = sized_line(rng, 2)
        unrelated.append([int.from_bytes(other[first + 8 * index:first + 8 * index + 8], "little") for index in (0, 1)])
    for elements in near + unrelated:
        merged = bytearray(current)
        for index, value in enumerate(elements):
            merged[first + 8 * index:first + 8 * index + 8] = value.to_bytes(8, "little")
        if compress(bytes(merged))[0] == size:
            break
    else:
        raise AssertionError(f"no 16 bytes at byte {first} give a line of {size} segments")

    lane = first % 32
    quarter = int.from_bytes(merged[first:first + QUARTER_BYTES], "little") << 8 * lane
    strobes = ((1 << QUARTER_BYTES) - 1) << lane
    beats = [(0, 0), (0, 0)]
    beats[first // 32] = (quarter, strobes)
    return beats, bytes(merged)


def held_aw_stream(rng, contents):
    """Offsets and (kind, key, ID, payload) of the 22 writes and 30 reads, in the order they are offered.

    The data of each write is worked out from the contents its line holds at its AW handshake, and the
    line's size before and after it must be the listed ones.
    """
    contents = dict(contents)
    own_bases = {key: int.from_bytes(data[:8], "little") for key, data in contents.items()}
    entries = []
    for cycle, kind, identifier, key, first, before, after in HELD_AW_WRITES:
        if compress(contents[key])[0] != before:
            raise AssertionError(f"run {key} holds {compress(contents[key])[0]} segments before the write offered"
                                 f" in cycle {cycle}, listed {before}")
        if kind == "full-line write":
            payload = sized_line(rng, after)
            contents[key] = payload
            own_bases[key] = int.from_bytes(payload[:8], "little")
        else:
            payload, contents[key] = quarter_write(rng, contents[key], first, after, own_bases[key])
        entries.append((cycle, 1, (kind, key, identifier, payload)))

    entries += listed_reads(HELD_AW_FIRST_READ, HELD_AW_READS)
    entries.sort(key=lambda entry: entry[:2])
    return [cycle for cycle, _, _ in entries], [entry for _, _, entry in entries]


def listed_reads(first_cycle, listed):
    """Entries of reads offered one per cycle from first_cycle, each written ID/run with b for two beats
    and +n for the byte offset of a single-beat read."""
    entries = []
    for index, text in enumerate(listed.split()):
        identifier, run = text.split("/")
        if run.endswith("b"):
            kind, key, payload = "two-beat read", int(run[:-1]), None
        else:
            key, offset = run.split("+")
            kind, key, payload = "single-beat read", int(key), int(offset)
        entries.append((first_cycle + index, 0, (kind, key, int(identifier), payload)))
    return entries


@cocotb.test()
async def test_lock_woken_held_aw_stream(dut):
    """Writes of a compacting set that AWREADY holds back until after younger reads of their lines.

    Set 85 holds lines 0 to 3 of super-blocks 0 to 7, all but line 3 of super-block 7, written whole in that
    order with 2-segment base-delta data, so that run i = 4b + l lies in segments 2i and 2i+1. Runs 1, 5,
    ..., 29 are then zeroed, which leaves holes of 2 segments. A full-line write of raw data with ID 1 to
    run 19, which has no hole beside it, compacts the set. Its AW handshake is cycle 0.

    From cycle 8, the 22 writes of HELD_AW_WRITES are offered on AW and 30 reads on AR, one per cycle in
    cycles 8 to 37 as HELD_AW_READS lists them, all to line 0 of super-blocks 1 to 7 with IDs 2 to 9.
    Full-line writes carry 2-segment data. Strobed writes are two-beat writes that strobe one aligned
    quarter of the line and bring it to the listed size. Single-beat reads are 32-byte INCR reads at the
    listed byte offset. Every cycle listed is the one in which the request is first offered, and without
    the compaction every request is accepted in it. With the compaction AWREADY can fall during the lock,
    so the writes offered in cycles 25, 26, 28, 29 and 31 may be accepted later. The write of run 28 with
    ID 9, offered in cycle 26, then follows the read of its line with ID 2 offered in cycle 30 and waits
    for it, and that read waits through its ID for a chain of writes to run 24.

    The same stream then runs in the set 64 away, which holds the same contents and maps its rows to
    the same sub-arrays, after a growing write to run 0, which grows into the hole above it.
    CNT_COMPACTIONS must advance in each run by the count that the layout model gives for the growing
    write and the stream's writes in AW handshake order, which is two in the first run and none in the
    second. The first compaction packs rows 14 and 15 and takes the hole above run 28, so the strobed
    write of run 28 in cycle 19 compacts the set again. That count holds only while this write takes
    effect before the one of run 20 in cycle 21, which shrinks run 20 and leaves a free run of 4 segments
    that run 28 would fit in. Each request's cycles from its address handshake to its last R beat or its
    B may exceed those of its counterpart by at most 48 (Latency and throughput, Compaction, own set).
    """
    env, rng = await start(dut, watchdog=4000)
    compared = await compare_listed_stream(env, rng, HELD_AW_SET, HELD_AW_TAG, held_aw_stream)
    env.log.info("address handshakes later than offered: %d with the compaction, %d without", *compared.late)
    if compared.late[1]:
        env.log.warning("without the compaction %d address handshakes fell later than offered, so the stream"
                        " differs from the one listed", compared.late[1])
    env.result("lock_woken_held_aw_added", compared.added[compared.worst], "cycles")

    # The limit is raised after the read-back, which would stop at the first error.
    await env.read_back(compared.lines)
    judge_listed_stream(env, compared)
    await finish(env)


# WOKEN LINE CHAIN
CHAIN_SET = 178
CHAIN_COMPACTING_TAG = 100
CHAIN_FITTING_TAG = 110
CHAIN_WRITES = (  # (offered cycle, kind, ID, run, first strobed byte, size after)
    (8, "full-line write", 7, 12, None, 2), (9, "full-line write", 5, 12, None, 2),
    (10, "partial write", 7, 16, 0, RAW_SIZE), (11, "partial write", 7, 12, 48, RAW_SIZE),
    (12, "partial write", 3, 16, 16, RAW_SIZE), (13, "full-line write", 6, 16, None, 2),
)
CHAIN_FIRST_READ = 8
CHAIN_READS = (  # as HELD_AW_READS, one per cycle from CHAIN_FIRST_READ
    "7/8b 8/12b 7/16b 4/20b 4/4+30 6/16+20 3/16b 7/16+1 2/4+5 4/28b 4/8b 8/4b 4/20b 8/16b 6/4+30 6/4b 4/28b"
    " 3/24+32 6/12b 3/16+46 8/28b 5/24+1 7/12+53 4/24+42 3/20+57 5/24+57 3/28+50 2/24+43 4/20+42 2/16b 6/16+25"
    " 4/28+57 5/8b 3/24b 6/8+30 3/20b 6/8+32 6/12b 5/28+19 6/4b 9/8b 7/8b 2/8+3 7/28+57 7/8b 5/12b"
)


def donor_quarter(rng, current, first):
    """Two beats that strobe the 16 bytes from byte first with the same bytes of another 2-segment line,
    and the merged line."""
    donor = sized_line(rng, 2)
    merged = bytearray(current)
    merged[first:first + QUARTER_BYTES] = donor[first:first + QUARTER_BYTES]
    lane = first % 32
    quarter = int.from_bytes(donor[first:first + QUARTER_BYTES], "little") << 8 * lane
    beats = [(0, 0), (0, 0)]
    beats[first // 32] = (quarter, ((1 << QUARTER_BYTES) - 1) << lane)
    return beats, bytes(merged)


def chain_stream(rng, contents):
    """Offsets and (kind, key, ID, payload) of the 6 writes and 46 reads, in the order they are offered.

    The data of each write is worked out from the contents its line holds at its AW handshake, and the
    line must take the listed size after it.
    """
    contents = dict(contents)
    entries = []
    for cycle, kind, identifier, key, first, after in CHAIN_WRITES:
        if kind == "full-line write":
            payload = sized_line(rng, after)
            contents[key] = payload
        else:
            payload, contents[key] = donor_quarter(rng, contents[key], first)
        if compress(contents[key])[0] != after:
            raise AssertionError(f"run {key} holds {compress(contents[key])[0]} segments after the write offered"
                                 f" in cycle {cycle}, listed {after}")
        entries.append((cycle, 1, (kind, key, identifier, payload)))

    entries += listed_reads(CHAIN_FIRST_READ, CHAIN_READS)
    entries.sort(key=lambda entry: entry[:2])
    return [cycle for cycle, _, _ in entries], [entry for _, _, entry in entries]


async def run_chain(env, rng, beats, lines, grow, stream, offsets):
    """The stream after the growing write. Returns its cycle 0, the requests, the longest R busy stretch
    and the compactions counted."""
    last_response = env.completed[-1].done_cycle
    opened = len(beats)
    write, requests, counted = await run_offered_stream(env, rng, lines, grow, stream, offsets)
    zero = write.handshake_cycle
    busy = longest_busy([cycle - zero for cycle in beats[opened:]])
    env.log.info("growing write to %#x: AW handshake %d cycles after the last response of the build, B in"
                 " cycle %d, %d compactions", grow, zero - last_response, write.done_cycle - zero, counted)
    return SimpleNamespace(zero=zero, requests=requests, counted=counted, busy=busy)


@cocotb.test()
async def test_lock_woken_line_chain_stream(dut):
    """Reads woken by one compaction behind a chain of three writes to each of two lines.

    Set 178 holds lines 0 to 3 of the super-blocks of tags 100 to 107, all but line 3 of the last, written
    whole in that order with 2-segment base-delta data, so that run i = 4b + l lies in segments 2i and
    2i+1. Runs 1, 5, ..., 29 are then zeroed, which leaves holes of 2 segments, and the slice is left idle.
    A full-line write of raw data with ID 1 to run 19 (0xd0b2c0), which has no hole beside it, compacts the
    set. Its AW handshake is cycle 0, RREADY and BREADY stay high and nothing else is in flight.

    From cycle 8, the 6 writes of CHAIN_WRITES are offered on AW in cycles 8 to 13 and 46 reads on AR one
    per cycle in cycles 8 to 53 as CHAIN_READS lists them, all to line 0 of super-blocks 1 to 7 with IDs 2
    to 9. Runs 12 and 16 take three writes each. Full-line writes carry 2-segment data. Strobed writes are
    two-beat INCR writes of size 5 that strobe one aligned 16-byte quarter with the same bytes of another
    2-segment line drawn from the seed. Those bytes make the line raw, so run 16 is raw from cycle 10 until
    its full-line write in cycle 13, and run 12 is raw after its strobed write in cycle 11. Single-beat
    reads are 32-byte INCR reads at the listed byte offset.

    The set is then flushed and built again from empty with the same contents in the super-blocks of tags
    110 to 117, so that the second run uses the same rows and sub-arrays. The same stream runs after a
    growing write to run 0, which grows into the hole above it. Every request is offered in the same cycle
    as in the first run, and without the compaction it is accepted in that cycle. CNT_COMPACTIONS must
    advance by exactly one in the first run and not at all in the second. Each request's cycles from its
    address handshake to its last R beat or its B may exceed those of its counterpart by at most 48
    (Latency and throughput, Compaction, own set). Every line of both runs must read back.
    """
    env, rng = await start(dut, watchdog=4000)
    contents_seed = rng.getrandbits(32)
    beats = watch_r_beats(env)

    # COMPACTING RUN
    compacting = await holed_set(env, contents_seed, CHAIN_SET, CHAIN_COMPACTING_TAG, PORT_HOLES)
    compacting_grow = compacting.lines[PORT_COMPACTING_RUN]
    if compacting.layout.store(compacting_grow, RAW_SIZE) != "compact":
        raise AssertionError(f"growing run {PORT_COMPACTING_RUN} of set {CHAIN_SET} does not compact it")
    contents = {key: env.model.line(compacting.lines[key]) for key in range(HOLED_LINES)}
    offsets, stream = chain_stream(rng, contents)
    loaded = await run_chain(env, rng, beats, compacting.lines, compacting_grow, stream, offsets)
    await env.read_back(compacting.lines)

    # The set is flushed so that the second build takes the same ways and segments as the first.
    await env.maint_set(CHAIN_SET, flush=True)
    await env.drain()
    env.model.forget_residency(compacting.lines)
    await env.cycles(20)

    # RUN WITHOUT THE COMPACTION
    fitting = await holed_set(env, contents_seed, CHAIN_SET, CHAIN_FITTING_TAG, PORT_HOLES)
    fitting_grow = fitting.lines[PORT_FITTING_RUN]
    if fitting.layout.store(fitting_grow, RAW_SIZE, own_free=True) != "fit":
        raise AssertionError(f"growing run {PORT_FITTING_RUN} of set {CHAIN_SET} does not fit in place")
    if any(env.model.line(fitting.lines[key]) != contents[key] for key in range(HOLED_LINES)):
        raise AssertionError("the two builds of the set do not hold the same contents")
    reference = await run_chain(env, rng, beats, fitting.lines, fitting_grow, stream, offsets)
    await env.read_back(fitting.lines)

    # COMPARISON
    added, rows, late = request_table(stream, offsets, loaded.zero, loaded.requests, reference.zero,
                                      reference.requests)
    env.log.info("requests with tags from %d against tags from %d, cycles from the growing write's AW"
                 " handshake:\n%s", CHAIN_COMPACTING_TAG, CHAIN_FITTING_TAG, "\n".join(rows))
    env.log.info("longest run of R beats in consecutive cycles: %d to %d with the compaction, %d to %d without",
                 *loaded.busy, *reference.busy)
    env.log.info("address handshakes later than offered: %d with the compaction, %d without", *late)
    if late[1]:
        env.log.warning("without the compaction %d address handshakes fell later than offered, so the stream"
                        " differs from the one listed", late[1])
    worst = max(range(len(stream)), key=lambda index: added[index])
    env.result("lock_woken_line_chain_added", added[worst], "cycles")
    if loaded.counted != 1 or reference.counted != 0:
        env.error(f"CNT_COMPACTIONS advanced by {loaded.counted} with the growing write to tag"
                  f" {CHAIN_COMPACTING_TAG} and by {reference.counted} with the one to tag"
                  f" {CHAIN_FITTING_TAG}, expected 1 and 0")
    judge_listed_stream(env, SimpleNamespace(stream=stream, offsets=offsets, added=added, worst=worst))
    await finish(env)
