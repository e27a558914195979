"""Segment layouts of one set as first-fit placement builds them, and the traffic that builds them."""

from coo_model.compression import RAW_SIZE, compress
from traffic import address, random_line

SEGMENTS = 64


def sized_line(rng, size):
    """Random contents that the compressor stores in exactly the given number of segments."""
    while True:
        if size == 0:
            return bytes(64)
        if size == 1:
            data = (rng.getrandbits(63) | 1).to_bytes(8, "little") * 8
        elif size == 2:
            base = rng.getrandbits(62) | 1 << 61
            data = b"".join((base + rng.randint(-100, 100)).to_bytes(8, "little") for _ in range(8))
        elif size == 3:
            base = rng.getrandbits(62) | 1 << 61
            data = b"".join((base + rng.randint(-(1 << 30), 1 << 30)).to_bytes(8, "little") for _ in range(8))
        else:
            data = random_line(rng)
        if compress(data)[0] == size:
            return data


class SetLayout:
    """Runs of one set, placed lowest first.

    A line that finds no run but enough free segments makes the set compact. The other runs slide
    down in address order and the line takes the run above them. A line that finds neither would
    evict, which this class does not follow, so it reports it and leaves the layout alone.
    """

    def __init__(self):
        self.runs = {}  # line -> (start, size)

    def used(self, ignore=None):
        used = [False] * SEGMENTS
        for line, (start, size) in self.runs.items():
            if line != ignore:
                for segment in range(start, start + size):
                    if used[segment]:
                        raise AssertionError(f"segment {segment} belongs to two lines")
                    used[segment] = True
        return used

    def free_runs(self, ignore=None):
        """(start, length) of every free run, with the runs of line ignore counted as free."""
        runs = []
        start = None
        for segment, used in enumerate(self.used(ignore) + [True]):
            if not used and start is None:
                start = segment
            elif used and start is not None:
                runs.append((start, segment - start))
                start = None
        return runs

    def free_count(self, ignore=None):
        return sum(length for _, length in self.free_runs(ignore))

    def longest_run(self, ignore=None):
        return max((length for _, length in self.free_runs(ignore)), default=0)

    def _choice(self, line, size, own_free):
        ignore = line if own_free else None
        if size == 0:
            return "fit", 0
        start = next((start for start, length in self.free_runs(ignore) if length >= size), None)
        if start is not None:
            return "fit", start
        own = 0 if own_free else self.runs.get(line, (0, 0))[1]
        if self.free_count(ignore=line) - own >= size:
            return "compact", None
        return "evict", None

    def outcome(self, line, size):
        """('fit', start), ('compact', None) or ('evict', None) for storing the line with a new size now.

        Only layouts where the line's own old run cannot change the outcome are used, so the
        layout does not depend on whether the slice counts that run as free.
        """
        choice = self._choice(line, size, own_free=True)
        if choice != self._choice(line, size, own_free=False):
            raise AssertionError(f"storing line {line:#x} with {size} segments depends on its own old run")
        return choice

    def store(self, line, size, own_free=None):
        """Place the line with its new size. With own_free given, a case whose outcome depends on
        the line's own old run is read that way instead of refused."""
        if own_free is None:
            result, start = self.outcome(line, size)
        else:
            result, start = self._choice(line, size, own_free)
        if result == "fit":
            self.runs[line] = (start, size)
        elif result == "compact":
            top = 0
            for other, (_, other_size) in sorted(self.runs.items(), key=lambda item: item[1][0]):
                if other != line and other_size:
                    self.runs[other] = (top, other_size)
                    top += other_size
            self.runs[line] = (top, size)
        return result


class FragmentedSet:
    """One set written line by line and then given holes, with its predicted layout."""

    def __init__(self, set_index, plan, holes=()):
        self.set_index = set_index
        self.plan = list(plan)  # (line, size) in write order
        self.holes = list(holes)
        self.lines = [line for line, _ in self.plan]
        self.layout = SetLayout()

    async def build(self, env, rng, identifier=1):
        """Write every line whole and wait for each, then zero the holes."""
        for line, size in self.plan:
            await env.wait([env.write_line(line, sized_line(rng, size), identifier=identifier)])
            if self.layout.store(line, size) != "fit":
                raise AssertionError(f"line {line:#x} does not fit while the set is built")
        for line in self.holes:
            await env.wait([env.write_line(line, bytes(64), identifier=identifier)])
            self.layout.store(line, 0)
        await env.cycles(20)


def sblock_major_plan(set_index, first_tag, sizes, sblocks=8, skip=()):
    """Lines written super-block by super-block with the line sizes repeated in each."""
    plan = []
    for sblock in range(sblocks):
        for index, size in enumerate(sizes):
            line = address(first_tag + sblock, set_index, index)
            if line not in skip:
                plan.append((line, size))
    return plan


def fragmented_plan(set_index, first_tag, skip=()):
    """A full set of sizes 1, 2, 3, 2 per super-block, then three holes of 1, 2 and 3 segments.

    Super-block k holds segments 8k to 8k+7, so the holes at 8, 25-26 and 43-45 are kept apart by
    live runs and no run of four is free. The line of super-block 6 at segment 48 is the one to grow.
    """
    plan = sblock_major_plan(set_index, first_tag, (1, 2, 3, 2), skip=skip)
    holes = [address(first_tag + 1, set_index, 0), address(first_tag + 3, set_index, 1),
             address(first_tag + 5, set_index, 2)]
    grow = address(first_tag + 6, set_index, 0)
    return plan, holes, grow


def interleaved_plan(rng, set_index, first_tag, tries=100000):
    """A full set written one line of each super-block in turn, with three holes.

    Sizes are shuffled until the holes leave at least four free segments in no run of four, and
    evicting any one super-block still leaves no run of four.
    """
    lines = [address(first_tag + sblock, set_index, index) for index in range(4) for sblock in range(8)]
    sizes = [1] * 8 + [2] * 16 + [3] * 8
    for _ in range(tries):
        rng.shuffle(sizes)
        holes = set(rng.sample(range(len(lines)), 3))
        owner = [index for index, size in enumerate(sizes) for _ in range(size)]
        free = [owner[segment] in holes for segment in range(SEGMENTS)]
        if sum(free) < RAW_SIZE or longest(free) >= RAW_SIZE:
            continue
        # Line i belongs to super-block i mod 8.
        if all(longest([free[segment] or owner[segment] % 8 == sblock for segment in range(SEGMENTS)]) < RAW_SIZE
               for sblock in range(8)):
            return FragmentedSet(set_index, zip(lines, sizes), [lines[index] for index in sorted(holes)])
    raise AssertionError("no interleaved layout found")


def holed_choices(rng, runs, count):
    """Runs of 2 segments to zero in a set of the given runs written in order, no two touching and none
    the last run, so that every free run has 2 segments. Returns the holes, the free runs with the top
    one, and the runs with a free run on neither side."""
    while True:
        holes = sorted(rng.sample(range(runs - 1), count))
        if all(second - first > 1 for first, second in zip(holes, holes[1:])):
            break
    free = set(holes) | {runs}
    enclosed = [run for run in range(runs) if not {run - 1, run, run + 1} & free]
    return holes, free, enclosed


def longest(free):
    best = length = 0
    for segment_free in free:
        length = length + 1 if segment_free else 0
        best = max(best, length)
    return best


def grow_write(env, rng, line, size, identifier=0, delay=0):
    """Strobed single-beat write into the lower half that gives the line the new size."""
    current = env.model.line(line)
    length = 24 if size == RAW_SIZE else 8
    for _ in range(1000):
        if size == RAW_SIZE:
            chunk = random_line(rng)[:length]
        else:
            element = int.from_bytes(current[:8], "little")
            reach = 100 if size == 2 else 1 << 30
            chunk = ((element + rng.randint(1, reach)) % (1 << 64)).to_bytes(8, "little")
        merged = current[:8] + chunk + current[8 + length:]
        if compress(merged)[0] == size:
            data = int.from_bytes(bytes(8) + chunk + bytes(24 - length), "little")
            strobes = ((1 << length) - 1) << 8
            return env.write_partial(line, data, identifier, strobes=strobes, delay=delay)
    raise AssertionError(f"no write grows {line:#x} to {size} segments")
