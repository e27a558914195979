"""Replacement: the victim super-block of a set against an RRIP model of the set."""

import random

import cocotb

import cover_points
from llc_env import LlcEnv
from traffic import address

WAYS = 8
INSERT_VALUE = 2
DISTANT = 3


class RripSet:
    """Super-block tags of one set with their 2-bit re-reference values, as the specification gives them."""

    def __init__(self):
        self.tags = [None] * WAYS
        self.values = [0] * WAYS

    def way_of(self, tag):
        return self.tags.index(tag)

    def touch(self, tag):
        """A hit or a line fill into the resident super-block."""
        self.values[self.way_of(tag)] = 0

    def insert(self, tag):
        """Insert a new super-block. Returns (way, evicted tag or None)."""
        if None in self.tags:
            way = self.tags.index(None)
            evicted = None
        else:
            oldest = max(self.values)
            self.values = [value + DISTANT - oldest for value in self.values]
            way = self.values.index(DISTANT)
            evicted = self.tags[way]
        self.tags[way] = tag
        self.values[way] = INSERT_VALUE
        return way, evicted

    def remove(self, way):
        self.tags[way] = None


def repeated_line(rng):
    """One segment under every setting of the set, so that no line is evicted for space."""
    return rng.getrandbits(64).to_bytes(8, "little") * 8


async def start(dut, **options):
    env = await LlcEnv.create(dut, **options)
    return env, random.Random(env.rng.random())


class ReplacementCase:
    def __init__(self, env, rng, set_index):
        self.env = env
        self.rng = rng
        self.set_index = set_index
        self.rrip = RripSet()
        self.valid = {}  # tag -> lines present
        self.dirty = {}  # tag -> lines dirty
        self.next_tag = 0x100
        self.steps = 0
        self.evictions = 0

    def line(self, tag, index):
        return address(tag, self.set_index, index)

    def new_tag(self):
        tag = self.next_tag
        self.next_tag += 1
        for index in range(4):
            self.env.preload(self.line(tag, index), repeated_line(self.rng))
        return tag

    def writebacks(self):
        return dict(self.env.downstream.writeback_count)

    async def settle(self, counts, expected, what):
        """Wait for the expected write-backs after the counts were taken, then return the lines written back."""
        env = self.env
        before = sum(counts.values())
        for _ in range(2000):
            await env.cycles(1)
            if sum(env.downstream.writeback_count.values()) - before >= expected and not env.downstream.writebacks:
                break
        await env.cycles(40)
        written = set()
        for line, count in env.downstream.writeback_count.items():
            if count > counts.get(line, 0):
                written.add(line)
        if sum(env.downstream.writeback_count.values()) - before != expected:
            env.error(f"step {self.steps} ({what}): {sum(env.downstream.writeback_count.values()) - before}"
                      f" write-backs, expected {expected}")
        return written

    async def request(self, transaction, what, fills):
        env = self.env
        line = transaction.request.line
        before = env.downstream.fill_count.get(line, 0)
        await env.wait([transaction])
        if env.downstream.fill_count.get(line, 0) - before != fills:
            env.error(f"step {self.steps} ({what} of {line:#x}): {env.downstream.fill_count.get(line, 0) - before}"
                      f" fills, expected {fills}")

    # STEPS
    async def insert(self, tag, how):
        env, rng = self.env, self.rng
        before = self.writebacks()
        way, evicted = self.rrip.insert(tag)
        expected = sorted(self.dirty.get(evicted, ())) if evicted is not None else []
        line = self.line(tag, rng.randrange(4))
        if how == "write":
            transaction = env.write_line(line, repeated_line(rng), identifier=rng.randrange(4))
            fills = 0
        else:
            # Strobes on a few lanes with memory's own bytes keep the line at one segment.
            half = rng.randrange(2)
            data = env.model.line(line)[32 * half:32 * half + 32]
            transaction = env.write_partial(line + 32 * half, int.from_bytes(data, "little"),
                                            identifier=rng.randrange(4), strobes=rng.getrandbits(32) | 1)
            fills = 1
        await self.request(transaction, f"new super-block by {how}", fills)
        written = await self.settle(before, len(expected), "new super-block")
        self.evictions += evicted is not None
        if written != {self.line(evicted, index) for index in expected} if evicted is not None else written:
            victims = {hex(line) for line in written}
            env.error(f"step {self.steps}: inserting tag {tag:#x} wrote back {sorted(victims)}, the RRIP model"
                      f" evicts tag {evicted if evicted is None else hex(evicted)} from way {way}"
                      f" (values after aging and the insert {self.rrip.values})")
            self.resync(written, tag, way)
        if evicted is not None:
            self.valid.pop(evicted, None)
            self.dirty.pop(evicted, None)
            env.model.forget_residency([self.line(evicted, index) for index in range(4)])
        self.valid[tag] = {line >> 6 & 3}
        self.dirty[tag] = {line >> 6 & 3}

    def resync(self, written, tag, way):
        """After a wrong victim, follow the design's choice so that later steps are judged on their own."""
        tags = {line >> 18 for line in written}
        if len(tags) != 1:
            return
        actual = tags.pop()
        if actual in self.rrip.tags:
            actual_way = self.rrip.way_of(actual)
            self.rrip.tags[way], self.rrip.tags[actual_way] = self.rrip.tags[actual_way], self.rrip.tags[way]
            self.rrip.values[way], self.rrip.values[actual_way] = self.rrip.values[actual_way], self.rrip.values[way]

    async def hit(self, tag, write):
        env, rng = self.env, self.rng
        index = rng.choice(sorted(self.valid[tag]))
        line = self.line(tag, index)
        before = self.writebacks()
        if write:
            transaction = env.write_line(line, repeated_line(rng), identifier=rng.randrange(4))
            self.dirty[tag].add(index)
        else:
            transaction = env.read(line, identifier=rng.randrange(4))
        await self.request(transaction, "write hit" if write else "read hit", 0)
        await self.settle(before, 0, "hit")
        self.rrip.touch(tag)

    async def fill(self, tag):
        env, rng = self.env, self.rng
        index = rng.choice([index for index in range(4) if index not in self.valid[tag]])
        before = self.writebacks()
        await self.request(env.read(self.line(tag, index), identifier=rng.randrange(4)), "line fill", 1)
        await self.settle(before, 0, "line fill")
        self.valid[tag].add(index)
        self.rrip.touch(tag)

    async def flush(self, way):
        env = self.env
        tag = self.rrip.tags[way]
        before = self.writebacks()
        await env.maint(self.set_index, way, True)
        written = await self.settle(before, len(self.dirty[tag]), "flush")
        if written != {self.line(tag, index) for index in self.dirty[tag]}:
            env.error(f"step {self.steps}: flush of way {way} wrote back {sorted(hex(line) for line in written)},"
                      f" expected the dirty lines of tag {tag:#x}")
        self.rrip.remove(way)
        env.model.forget_residency([self.line(tag, index) for index in range(4)])
        self.valid.pop(tag)
        self.dirty.pop(tag)

    # SET-UP
    async def fill_ways(self):
        """Eight dirty super-blocks, then a clean of each way to learn which way holds which tag."""
        env = self.env
        tags = [self.new_tag() for _ in range(WAYS)]
        for tag in tags:
            await env.wait([env.write_line(self.line(tag, 0), repeated_line(self.rng))])
        ways = {}
        for way in range(WAYS):
            before = self.writebacks()
            await env.maint(self.set_index, way, False)
            written = await self.settle(before, 1, f"clean of way {way}")
            if len(written) != 1:
                env.error(f"clean of way {way} wrote back {sorted(hex(line) for line in written)}, expected one line")
                env.check()
            ways[way] = written.pop() >> 18
        if sorted(ways.values()) != sorted(tags):
            env.error(f"the cleans wrote back tags {sorted(ways.values())}, expected {sorted(tags)}")
            env.check()
        # A clean touches no value, so every way still holds the value of a new super-block.
        self.rrip.tags = [ways[way] for way in range(WAYS)]
        self.rrip.values = [INSERT_VALUE] * WAYS
        for tag in tags:
            self.valid[tag] = {0}
            self.dirty[tag] = set()
        env.log.info("ways after the fills: %s", [hex(tag) for tag in self.rrip.tags])

    async def run(self, steps):
        rng = self.rng
        await self.fill_ways()
        # Write hits in random order make every super-block dirty and give each value 0.
        for tag in rng.sample(self.rrip.tags, WAYS):
            await self.hit(tag, write=True)
        for self.steps in range(steps):
            resident = [tag for tag in self.rrip.tags if tag is not None]
            choice = rng.random()
            if choice < 0.3 or None in self.rrip.tags:
                await self.insert(self.new_tag(), rng.choice(("write", "partial")))
            elif choice < 0.6:
                await self.hit(rng.choice(resident), write=rng.random() < 0.5)
            elif choice < 0.85:
                candidates = [tag for tag in resident if len(self.valid[tag]) < 4]
                if candidates:
                    await self.fill(rng.choice(candidates))
            elif choice < 0.92:
                await self.flush(rng.randrange(WAYS))
        lines = [self.line(tag, index) for tag in self.valid for index in self.valid[tag]]
        await self.env.read_back(lines)


@cocotb.test()
async def test_rrip_victim_order(dut):
    env, rng = await start(dut)
    total = 0
    for set_index in (333, 334, 861):
        case = ReplacementCase(env, rng, set_index)
        await case.run(60)
        total += case.evictions
        env.check()
    env.result("rrip_checked_evictions", total, "evictions")
    await env.drain()
    env.check()
    cover_points.export()
