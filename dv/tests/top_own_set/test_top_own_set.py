"""Own-set wait of requests to a compacting set, searched over drawn stream shapes."""

import os
import random

import cocotb

import cover_points
from coo_model.compression import RAW_SIZE, compress
from llc_env import LlcEnv, sample
from set_layout import sized_line
from test_top_bounds import (ALIAS_DISTANCE, HOLED_LINES, OWN_SET_WAIT_LIMIT, PORT_COMPACTING_RUN,
                             PORT_FITTING_RUN, PORT_HOLES, PORT_SBLOCK_KEYS, holed_set, longest_busy,
                             run_offered_stream, two_segment_partial, watch_r_beats)
from traffic import SETS

TRIALS = int(os.environ.get("OWN_SET_TRIALS") or 160)
PICKED = [int(text) for text in os.environ.get("OWN_SET_PICK", "").replace(",", " ").split()]
IDENTIFIERS = tuple(range(2, 10))
GROWN_LIMIT = 4  # lines that may turn raw, so that the compacted set's free run at the top is never used up
QUARTER_TRIES = 200
KIND_LABELS = {"single-beat read": "AR 1 beat", "two-beat read": "AR 2 beats", "full-line write": "AW full",
               "partial write": "AW strobed"}


def trial_sets(trial):
    """The compacting set of a trial and its counterpart 64 sets away, which maps its rows to the same
    sub-arrays. Blocks of 128 sets give 64 such pairs."""
    pairs = SETS // 2
    if trial >= pairs:
        raise AssertionError(f"trial {trial} needs a pair of fresh sets, and {SETS} sets give {pairs}")
    set_index = 2 * ALIAS_DISTANCE * (trial // ALIAS_DISTANCE) + trial % ALIAS_DISTANCE
    return set_index, set_index + ALIAS_DISTANCE


# STREAM SHAPES
def draw_shape(rng):
    """Parameters of one trial's stream."""
    shape = {
        "requests": rng.randint(32, 56),
        "write_share": rng.uniform(0.0, 0.6),
        "full_share": rng.choice((0.0, 0.3, 0.5, 0.7, 1.0)),
        "quarter_share": rng.choice((0.0, 0.5, 1.0)),
        "lines": rng.randint(1, 8),
        "line_pool": "B1 to B7 line 0" if rng.random() < 0.5 else "spread",
        "identifiers": rng.randint(1, 8),
        "two_beat_share": rng.choice((0.0, 0.3, 0.55, 0.8, 1.0)),
        "offset": rng.randint(0, 40),
        "aw_lag": rng.randrange(4),
        "aw_burst": rng.random() < 0.5,
        "gap_share": rng.choice((0.0, 0.0, 0.1, 0.25)),
        "gap_longest": rng.randint(1, 6),
        "b_low": None,
    }
    if rng.random() < 0.25:
        shape["b_low"] = (rng.randint(0, 12), rng.randint(8, 60))  # (B responses taken first, cycles held)
    return shape


def describe_shape(shape, writes, reads):
    low = "BREADY high" if shape["b_low"] is None else "BREADY low for %d cycles after %d B responses" % (
        shape["b_low"][1], shape["b_low"][0])
    return (f"{writes} writes and {reads} reads from cycle {shape['offset']}, AW lag {shape['aw_lag']}, "
            f"{'AW burst' if shape['aw_burst'] else 'AW gaps'}, gaps {shape['gap_share']:.2f} up to "
            f"{shape['gap_longest']}, full share {shape['full_share']:.1f}, quarter share {shape['quarter_share']:.1f},"
            f" two-beat share {shape['two_beat_share']:.2f}, {shape['lines']} lines of {shape['line_pool']},"
            f" {shape['identifiers']} IDs, {low}")


def quarter_write(rng, current, may_grow):
    """Two beats that strobe one aligned 16-byte quarter with bytes of another 2-segment line. Returns None
    when no draw keeps the line within 2 segments and it may not grow."""
    for _ in range(QUARTER_TRIES):
        donor = sized_line(rng, 2)
        quarter = rng.randrange(4)
        merged = bytearray(current)
        merged[16 * quarter:16 * quarter + 16] = donor[16 * quarter:16 * quarter + 16]
        size = compress(bytes(merged))[0]
        if may_grow or size <= compress(current)[0] or size <= 2:
            lane = 16 * (quarter % 2)
            strobed = (int.from_bytes(donor[16 * quarter:16 * quarter + 16], "little") << 8 * lane,
                       0xFFFF << lane)
            beats = [strobed, (0, 0)] if quarter < 2 else [(0, 0), strobed]
            return beats, bytes(merged)
    return None


def strobed_write(rng, shape, key, contents, grown):
    """Beats of a two-beat strobed write and the line they leave. A quarter write may turn its line raw only
    where a hole lies above it in the set without the compaction, and for at most GROWN_LIMIT lines."""
    current = contents[key]
    size = compress(current)[0]
    may_grow = key in PORT_SBLOCK_KEYS and (key in grown or len(grown) < GROWN_LIMIT)
    if size == 2 and rng.random() >= shape["quarter_share"]:
        return two_segment_partial(rng, current)
    drawn = quarter_write(rng, current, may_grow)
    if drawn is None:
        return two_segment_partial(rng, current)
    if compress(drawn[1])[0] > 2:
        grown.add(key)
    return drawn


def gap(rng, shape):
    if rng.random() < shape["gap_share"]:
        return rng.randint(1, shape["gap_longest"])
    return 0


def shaped_stream(rng, shape, keys, contents):
    """Offsets and (kind, key, ID, payload) of the stream, sorted by offered cycle with AR ahead of AW in
    one cycle. Writes are worked out in AW order from the contents each line holds at its handshake."""
    contents = dict(contents)
    grown = set()
    lines = rng.sample(list(keys), min(shape["lines"], len(keys)))
    identifiers = rng.sample(IDENTIFIERS, shape["identifiers"])
    writes = round(shape["requests"] * shape["write_share"])
    reads = shape["requests"] - writes
    entries = []

    cycle = shape["offset"] + shape["aw_lag"]
    for _ in range(writes):
        key = rng.choice(lines)
        identifier = rng.choice(identifiers)
        if rng.random() < shape["full_share"]:
            kind = "full-line write"
            payload = sized_line(rng, 2)
            contents[key] = payload
        else:
            kind = "partial write"
            payload, contents[key] = strobed_write(rng, shape, key, contents, grown)
        entries.append((cycle, 1, (kind, key, identifier, payload)))
        cycle += 1 if shape["aw_burst"] else 1 + gap(rng, shape)

    cycle = shape["offset"]
    for _ in range(reads):
        key = rng.choice(lines)
        identifier = rng.choice(identifiers)
        if rng.random() < shape["two_beat_share"]:
            entries.append((cycle, 0, ("two-beat read", key, identifier, None)))
        else:
            entries.append((cycle, 0, ("single-beat read", key, identifier, rng.randrange(64))))
        cycle += 1 + gap(rng, shape)

    entries.sort(key=lambda entry: entry[:2])
    return [cycle for cycle, _, _ in entries], [entry for _, _, entry in entries], writes, reads, sorted(grown)


# ONE RUN
class HeldBready:
    """BREADY pattern that takes the given number of B responses of the run, then holds BREADY low for the
    given cycles, and keeps the cycles in which a valid B was refused."""

    def __init__(self, upstream, taken, length):
        self.upstream = upstream
        self.taken = taken
        self.left = length
        self.count = 0
        self.refused = []

    def __iter__(self):
        return self

    def __next__(self):
        # Called after the handshakes of this edge, while b_ready_driven still holds the value sampled there.
        valid = sample(self.upstream.signal["bvalid"])
        if valid and self.upstream.b_ready_driven:
            self.count += 1
        elif valid:
            self.refused.append(self.upstream.env.cycle)
        if self.count >= self.taken and self.left:
            self.left -= 1
            return True
        return False


def own_wait(request, refused):
    """Cycles from the address handshake to the last R beat or the B, less the cycles in which a valid B was
    refused in between. The held stretch would otherwise count against the slice in full for a write whose
    B the compaction moves behind it, and in the stream without the compaction not at all. It can also hide
    that much of a write's own wait."""
    held = sum(1 for cycle in refused if request.handshake_cycle < cycle < request.done_cycle)
    return request.done_cycle - request.handshake_cycle - (held if request.kind == "write" else 0)


async def run_shaped_stream(env, rng, lines, grow, stream, offsets, shape):
    """The growing write, then each request of the stream offered the given cycles after the growing write's
    AW handshake, with BREADY held as the shape draws. Returns the growing write, the requests, the
    compactions counted over the run and the waits of the requests."""
    held = HeldBready(env.upstream, *(shape["b_low"] or (0, 0)))
    write, requests, counted = await run_offered_stream(env, rng, lines, grow, stream, offsets, b_pause=held)
    return write, requests, counted, [own_wait(request, held.refused) for request in requests]


def request_table(stream, offsets, loaded, reference, zero, reference_zero, added):
    rows = ["  #  kind        ID  run  offered  handshake/done with  handshake/done without  added"]
    for index, ((kind, key, identifier, payload), offset) in enumerate(zip(stream, offsets)):
        with_compaction, without = loaded[index], reference[index]
        label = KIND_LABELS[kind] + (f" +{payload}" if kind == "single-beat read" else "")
        rows.append(f"{index:3d}  {label:<10}  {identifier:2d}  {key:3d}  {offset:7d}"
                    f"  {with_compaction.handshake_cycle - zero:9d}/{with_compaction.done_cycle - zero:<9d}"
                    f"  {without.handshake_cycle - reference_zero:11d}/{without.done_cycle - reference_zero:<10d}"
                    f"  {added[index]:5d}")
    return "\n".join(rows)


# SEARCH
@cocotb.test()
async def test_lock_woken_search(dut):
    """Requests to a compacting set in drawn stream shapes, against the same stream where the set does not
    compact.

    Each trial builds the holed set of top_bounds::test_lock_woken_port_stream in two fresh sets 64 apart.
    A full-line write of raw data to line 19 compacts the first, and one to line 0 grows into the hole above
    it in the second. The trial draws its stream shape: 32 to 56 requests, a share of writes from 0 to 60%,
    full-line or strobed writes (strobed ones keep 2 segments or strobe a 16-byte quarter, which may turn
    up to four lines with a hole above them raw), 1 to 8 lines, 1 to 8 IDs, single-beat and two-beat reads,
    writes on AW in a burst at one per cycle or with gaps, reads on AR at one per cycle with or without gaps,
    a first request 0 to 40 cycles after the growing write's AW handshake, and in a quarter of the trials
    BREADY held low for 8 to 60 cycles once 0 to 12 B responses of the run have been taken. Each request's
    cycles from its address handshake to its last R beat or its B may exceed those of its counterpart by at
    most 48. Only trials where CNT_COMPACTIONS advances by one with
    the compaction and by none without are compared, and the worst request of each failing trial is given
    as an error of its own. Each trial draws from its own generator, seeded from the suite's seed and the
    trial number, so OWN_SET_PICK runs chosen trials alone with the same streams.
    """
    env = await LlcEnv.create(dut, watchdog=4000)
    base = cocotb.RANDOM_SEED
    trials = PICKED or list(range(TRIALS))
    spread = [key for key in range(HOLED_LINES)
              if key not in PORT_HOLES and key not in (PORT_COMPACTING_RUN, PORT_FITTING_RUN)]
    beats = watch_r_beats(env)
    outcomes = []
    failing = []
    left_out = []

    for trial in trials:
        rng = random.Random(f"{base}:{trial}")
        set_index, fitting_set = trial_sets(trial)
        shape = draw_shape(rng)
        contents_seed = rng.getrandbits(32)
        tag = 0x300 + 16 * (trial % 8)
        compacting = await holed_set(env, contents_seed, set_index, tag, PORT_HOLES)
        fitting = await holed_set(env, contents_seed, fitting_set, tag, PORT_HOLES)
        if compacting.layout.store(compacting.lines[PORT_COMPACTING_RUN], RAW_SIZE) != "compact":
            raise AssertionError(f"growing run {PORT_COMPACTING_RUN} of set {set_index} does not compact it")
        if fitting.layout.store(fitting.lines[PORT_FITTING_RUN], RAW_SIZE, own_free=True) != "fit":
            raise AssertionError(f"growing run {PORT_FITTING_RUN} of set {fitting_set} does not fit in place")
        keys = PORT_SBLOCK_KEYS if shape["line_pool"] != "spread" else spread
        contents = {key: env.model.line(compacting.lines[key]) for key in range(HOLED_LINES)}
        offsets, stream, writes, reads, grown = shaped_stream(rng, shape, keys, contents)

        reference_write, reference, fitting_count, reference_waits = await run_shaped_stream(env, rng, fitting.lines,
                                                                            fitting.lines[PORT_FITTING_RUN], stream,
                                                                            offsets, shape)
        reference_zero = reference_write.handshake_cycle
        opened = len(beats)
        write, loaded, compacting_count, loaded_waits = await run_shaped_stream(env, rng, compacting.lines,
                                                                  compacting.lines[PORT_COMPACTING_RUN], stream,
                                                                  offsets, shape)
        zero = write.handshake_cycle
        busy = longest_busy([cycle - zero for cycle in beats[opened:]])
        added = [with_compaction - without for with_compaction, without in zip(loaded_waits, reference_waits)]
        worst = max(range(len(stream)), key=lambda index: added[index]) if stream else None
        described = describe_shape(shape, writes, reads)
        if worst is None:
            env.log.info("trial %d, sets %d and %d: no request drawn (%s)", trial, set_index, fitting_set, described)
        else:
            kind, key, identifier, _ = stream[worst]
            env.log.info("trial %d, sets %d and %d: %s, grown runs %s, %d and %d compactions, worst %s of run %d"
                         " with ID %d offered in cycle %d, added %d, R busy in cycles %s", trial, set_index,
                         fitting_set, described, grown, compacting_count, fitting_count, kind, key, identifier,
                         offsets[worst], added[worst], busy)
        if compacting_count != 1 or fitting_count != 0:
            left_out.append(trial)
            env.log.warning("trial %d left out: %d compactions with the compacting write, %d without", trial,
                            compacting_count, fitting_count)
        elif worst is not None:
            outcomes.append((added[worst], trial, stream[worst], offsets[worst], described))
            if added[worst] > OWN_SET_WAIT_LIMIT:
                failing.append(outcomes[-1])
                env.log.info("trial %d, requests with and without the compaction, cycles from the growing write's"
                             " AW handshake:\n%s", trial,
                             request_table(stream, offsets, loaded, reference, zero, reference_zero, added))
        await env.read_back(compacting.lines + fitting.lines)

    # SUMMARY
    env.result("lock_woken_search_trials", len(trials), "trials")
    env.result("lock_woken_search_compared", len(outcomes), "trials")
    env.result("lock_woken_search_left_out", len(left_out), "trials")
    if left_out:
        env.log.warning("trials left out: %s", left_out)
    if not outcomes:
        env.error(f"none of {len(trials)} trials compacted exactly once, so no wait was measured")
    else:
        ranked = sorted(outcomes, key=lambda outcome: (-outcome[0], outcome[1]))
        env.result("lock_woken_search_added", ranked[0][0], "cycles")
        env.result("lock_woken_search_over_limit", len(failing), "trials")
        histogram = {}
        for outcome in outcomes:
            histogram[outcome[0] // 4 * 4] = histogram.get(outcome[0] // 4 * 4, 0) + 1
        env.log.info("worst added wait per trial, in bins of 4 cycles: %s",
                     ", ".join(f"{low}-{low + 3}: {count}" for low, count in sorted(histogram.items())))
        env.log.info("worst trials of seed %s:\n%s", os.environ.get("COCOTB_RANDOM_SEED", "?"), "\n".join(
            f"  trial {trial}: {added} cycles, {kind} of run {key} with ID {identifier} offered in cycle {offset};"
            f" {described}" for added, trial, (kind, key, identifier, _), offset, described in ranked[:10]))
    for added, trial, (kind, key, identifier, _), offset, _ in sorted(failing, key=lambda outcome: outcome[1]):
        env.error(f"limit missed: own-set wait {added} cycles beyond the stream without the compaction ({kind} of"
                  f" run {key} with ID {identifier} offered in cycle {offset} of trial {trial}, limit"
                  f" {OWN_SET_WAIT_LIMIT})")
    await env.drain()
    env.check()
    cover_points.export()
