"""Compaction engine on the data array controller, against the layout model."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from compact_model import (
    ENTRIES,
    SB_LINES,
    WAYS,
    Line,
    Way,
    check_invariant,
    entries_of,
    first_fit,
    layout,
    pack_tags,
    popcount,
    run_mask,
)

SETS = 1024
SEGS = 64
SEG_BITS = 128
SEG_MASK = (1 << SEG_BITS) - 1
TAG_BITS = 22
SMALL_SEGS = 8
LOCK_LIMIT = 48
LOCK_BOUND = 40  # worst case of the row steering, from the sum in the microarchitecture
RELEASE_AFTER_COMMIT = 12  # quiet set rewritten whole, from the lock timing in the microarchitecture
HIT_LOSS_LIMIT = 2

OP_EVICT, OP_PLACE, OP_CCOMMIT, OP_COMMIT, OP_INSTALL, OP_MAINT = 1, 2, 4, 5, 6, 8
OP_READ, OP_WRITE = 9, 10
SRC_ENGINE, SRC_COMMIT, SRC_MSHR, SRC_MAINT, SRC_FRONT = 1, 2, 3, 4, 5
RES_DONE, RES_REPLAY = 0, 5
RSN_SET_LOCKED = 5
EVICT_LINE, EVICT_SBLOCK = 0, 1
SOURCE_OF = {OP_WRITE: SRC_FRONT, OP_COMMIT: SRC_COMMIT, OP_INSTALL: SRC_MSHR}


def line_address(tag, set_index, line):
    return (tag << 12) | (set_index << 2) | line


def segments_of(value, count):
    return [(value >> (SEG_BITS * k)) & SEG_MASK for k in range(count)]


def join_segments(segments):
    value = 0
    for k, segment in enumerate(segments):
        value |= segment << (SEG_BITS * k)
    return value


class Case:
    """A set in which the held operation finds enough free segments but no run."""

    def __init__(self, rng, size, scenario, full=False, segs=SEGS):
        self.full = full
        while not self.build(rng, size, scenario, segs):
            pass

    def build(self, rng, size, scenario, segs):
        runs = []
        position = 0
        while position < segs:
            gap = 2 if scenario == "fit" else size - 1
            if self.full and rng.random() < 0.85:
                gap = 0
            position += min(rng.randint(0, gap), segs - position)
            if position >= segs:
                break
            length = min(rng.choice([0, 1, 2, 2, 3, 4, 4]), segs - position)
            runs.append((position, length))
            position += length
        rng.shuffle(runs)

        tags = rng.sample(range(1 << TAG_BITS), WAYS + 1)
        self.ways = [Way(tags[way], rng.randint(0, 3)) for way in range(WAYS)]
        held_way = rng.randrange(WAYS)
        self.held_line = rng.randrange(SB_LINES)
        slots = [(way, line) for way in range(WAYS) for line in range(SB_LINES)]
        if scenario == "new_way":
            slots = [slot for slot in slots if slot[0] != held_way]
        elif scenario in ("new_line", "fit"):
            slots = [slot for slot in slots if slot != (held_way, self.held_line)]
        if len(runs) > len(slots):
            return False
        rng.shuffle(slots)
        if scenario in ("new_line", "fit"):
            # The held way must stay resident, so it takes the first run.
            own = [slot for slot in slots if slot[0] == held_way]
            slots.remove(own[0])
            slots.insert(0, own[0])
        for (start, length), (way, line) in zip(runs, slots):
            self.ways[way].lines[line] = Line(True, rng.random() < 0.5, start, length)

        self.free = (1 << segs) - 1
        for start, length in runs:
            self.free &= ~run_mask(start, length)

        self.kind = rng.choice([OP_WRITE, OP_COMMIT] + ([OP_INSTALL] if scenario != "grow" else []))
        self.size = size
        old = self.ways[held_way].lines[self.held_line]
        if scenario == "grow":
            if not old.valid or old.size >= size:
                return False
        if scenario == "new_way":
            self.tag = tags[WAYS]
            self.way = min(way for way in range(WAYS) if not self.ways[way].resident())
        else:
            self.tag = self.ways[held_way].tag
            self.way = held_way
        self.new_way = scenario == "new_way"
        self.grow = scenario == "grow"
        usable = self.free | (run_mask(old.start, old.size) if self.grow else 0)
        self.fits = first_fit(usable, size, segs) is not None
        self.enough = popcount(usable) >= size
        check_invariant(self.ways, self.free, segs)
        if self.full and popcount(usable) != size:
            return False
        return scenario == "fit" or (not self.fits and self.enough)

    @property
    def held(self):
        return SB_LINES * self.way + self.held_line


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.rng = random.Random(cocotb.RANDOM_SEED)
        self.cycle = 0
        self.shadow = {}
        self.fg_queue = deque()
        self.fg_current = None
        self.fg_following = None  # access of the next cycle, shown to the engine a cycle ahead
        self.fg_expect = deque()
        self.traffic_sets = []
        self.traffic_rate = 0.0
        self.aim = None
        self.worst_set = None
        self.stall_cycles = 0
        self.max_access_stalls = 0
        self.res_plan = {}
        self.ops = []
        self.grant_delay = 0
        self.set_busy = 0
        self.pending_grant = None
        self.lock_history = []
        self.stall_history = []
        self.done_cycles = []
        self.release = None  # first cycle of lock_ending

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns").start())
        self.idle_inputs()
        self.dut.rst_n.value = 0
        for _ in range(4):
            await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    def idle_inputs(self):
        dut = self.dut
        for name in ("compact_en", "set_busy", "handoff_valid", "handoff_kind", "handoff_src", "handoff_tag_id",
                     "handoff_addr", "handoff_size", "handoff_data", "handoff_dirty", "handoff_tags",
                     "handoff_free", "op_ready", "res_valid", "res_src", "res_kind", "res_res",
                     "res_reason", "res_addr", "res_tags", "res_free", "res_tag_id", "fg_valid", "fg_write",
                     "fg_set", "fg_start", "fg_size", "fg_data", "fg_next_valid", "fg_next_write", "fg_next_set",
                     "fg_next_start", "fg_next_size", "fg_next_data", "small_calc", "small_valid", "small_start",
                     "small_size", "small_held", "small_held_size"):
            getattr(dut, name).value = 0
        dut.compact_en.value = 1

    # CYCLE
    async def step(self, handoff=None):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1

        dut.set_busy.value = self.set_busy
        dut.handoff_valid.value = 0
        if handoff is not None:
            dut.handoff_valid.value = 1
            dut.handoff_kind.value = handoff["kind"]
            dut.handoff_src.value = handoff["src"]
            dut.handoff_tag_id.value = handoff["tag_id"]
            dut.handoff_addr.value = handoff["addr"]
            dut.handoff_size.value = handoff["size"]
            dut.handoff_data.value = handoff["data"]
            dut.handoff_dirty.value = handoff["dirty"]
            dut.handoff_tags.value = handoff["tags"]
            dut.handoff_free.value = handoff["free"]

        # Engine port of the stubbed arbiter
        dut.op_ready.value = 0
        if int(dut.op_valid.value):
            if self.pending_grant is None:
                self.pending_grant = self.cycle + self.grant_delay
            if self.cycle >= self.pending_grant:
                dut.op_ready.value = 1
                self.pending_grant = None
                self.ops.append((self.cycle, self.read_op()))

        dut.res_valid.value = 0
        plan = self.res_plan.pop(self.cycle, None)
        if plan is not None:
            dut.res_valid.value = 1
            dut.res_src.value = plan["src"]
            dut.res_kind.value = plan["kind"]
            dut.res_res.value = plan["res"]
            dut.res_reason.value = plan.get("reason", 0)
            dut.res_tag_id.value = plan.get("tag_id", 0)
            dut.res_addr.value = plan["addr"]
            dut.res_tags.value = plan.get("tags", 0)
            dut.res_free.value = plan.get("free", 0)

        self.drive_foreground()

        await ReadOnly()
        self.sample_foreground()
        self.lock_history.append((self.cycle, int(dut.lock_valid.value)))
        if self.release is None and int(dut.lock_ending.value):
            self.release = self.cycle
        self.stall_history.append((self.cycle, int(dut.compaction_stall.value)))
        if int(dut.compaction_done.value):
            self.done_cycles.append(self.cycle)

    def read_op(self):
        dut = self.dut
        return {
            "kind": int(dut.op_kind.value),
            "src": int(dut.op_src.value),
            "tag_id": int(dut.op_tag_id.value),
            "addr": int(dut.op_addr.value),
            "size": int(dut.op_size.value),
            "data": int(dut.op_data.value),
            "dirty": int(dut.op_dirty.value),
            "orig_kind": int(dut.op_orig_kind.value),
            "evict_mode": int(dut.op_evict_mode.value),
        }

    # FOREGROUND PORT
    # Like T3 and T4 of the tag pipeline, the port announces the access of the next cycle, which
    # is the current one again while that is stalled.
    def drive_foreground(self):
        dut = self.dut
        if self.fg_following is None:
            if self.fg_queue:
                self.fg_following = self.fg_queue.popleft()
            elif self.traffic_sets and self.rng.random() < self.traffic_rate:
                self.fg_following = self.random_access()
        access = self.fg_current
        dut.fg_valid.value = int(access is not None)
        if access is not None:
            dut.fg_write.value = int(access["write"])
            dut.fg_set.value = access["set"]
            dut.fg_start.value = access["start"]
            dut.fg_size.value = access["size"]
            dut.fg_data.value = join_segments(access["data"]) if access["write"] else 0
        # The stall is registered, so it is known here and a stalled access is announced again.
        stalled = access is not None and int(dut.fg_stall.value)
        following = access if stalled else self.fg_following
        dut.fg_next_valid.value = int(following is not None)
        if following is not None:
            dut.fg_next_write.value = int(following["write"])
            dut.fg_next_set.value = following["set"]
            dut.fg_next_start.value = following["start"]
            dut.fg_next_size.value = following["size"]
            dut.fg_next_data.value = join_segments(following["data"]) if following["write"] else 0

    def advance_foreground(self):
        self.fg_current = self.fg_following
        self.fg_following = None

    def sample_foreground(self):
        dut = self.dut
        if int(dut.ret_valid.value):
            assert self.fg_expect, f"cycle {self.cycle}: read return without a read"
            due, access = self.fg_expect.popleft()
            assert due == self.cycle, f"cycle {self.cycle}: read return due in cycle {due}"
            data = segments_of(int(dut.ret_data.value), access["size"])
            expected = access["expect"]
            for k, (seen, wanted) in enumerate(zip(data, expected)):
                assert seen == wanted, (
                    f"set {access['set']} segment {access['start'] + k}: read {seen:#x}, "
                    f"expected {wanted:#x} ({access.get('what', 'traffic')})"
                )
        access = self.fg_current
        if access is None:
            self.advance_foreground()
            return
        if int(dut.fg_stall.value):
            self.stall_cycles += 1
            access["stalls"] = access.get("stalls", 0) + 1
            return
        self.max_access_stalls = max(self.max_access_stalls, access.get("stalls", 0))
        if access["write"]:
            for k, segment in enumerate(access["data"]):
                self.shadow[(access["set"], access["start"] + k)] = segment
        else:
            access["expect"] = [self.shadow[(access["set"], access["start"] + k)] for k in range(access["size"])]
            self.fg_expect.append((self.cycle + 2, access))
        self.advance_foreground()

    def worst_row(self):
        """The row the engine most needs next: a bank's only packed row, else a bank's last row."""
        port = self.dut.u_dut.u_port
        pending = int(port.pending.value)
        rows = SEGS // 4
        writing = int(self.dut.u_dut.writing_q.value)
        eligible = int(self.dut.u_dut.packed_rows.value) if writing else (1 << rows) - 1
        banks = [(pending >> (rows * bank)) & ((1 << rows) - 1) for bank in range(4)]
        for mask in banks:
            if popcount(mask & eligible) == 1:
                return (mask & eligible).bit_length() - 1
        for mask in banks:
            if popcount(mask) == 1:
                return mask.bit_length() - 1
        choices = [row for row in range(rows) if any((mask >> row) & 1 for mask in banks)]
        return self.rng.choice(choices) if choices else self.rng.randrange(rows)

    def random_access(self):
        set_index = self.rng.choice(self.traffic_sets)
        size = self.rng.randint(1, 4)
        start = self.rng.randint(0, SEGS - size)
        if self.worst_set is not None:
            self.aim = (self.worst_set, self.worst_row())
        if self.aim is not None:
            # Every bank of a 4-segment run in row (row - offset) of set (set + offset) uses the
            # sub-array that holds the aimed row of the compacted set.
            target_set, target_row = self.aim
            offset = (set_index - target_set) % SETS
            offset = offset if offset < 16 else offset - SETS
            if 0 <= target_row - offset < SEGS // 4:
                size = 4
                start = 4 * (target_row - offset)
        known = all((set_index, start + k) in self.shadow for k in range(size))
        if known and self.rng.random() < 0.6:
            return {"write": False, "set": set_index, "start": start, "size": size}
        data = [self.rng.getrandbits(SEG_BITS) for _ in range(size)]
        return {"write": True, "set": set_index, "start": start, "size": size, "data": data}

    def write_run(self, set_index, start, segments):
        self.fg_queue.append({"write": True, "set": set_index, "start": start, "size": len(segments),
                              "data": list(segments)})

    def read_run(self, set_index, start, size, what):
        self.fg_queue.append({"write": False, "set": set_index, "start": start, "size": size, "what": what})

    async def drain(self):
        while self.fg_queue or self.fg_current is not None or self.fg_expect:
            await self.step()

    # SET CONTENTS
    async def preload(self, set_index, case):
        """Writes every segment of the set, lines with their own data and free segments with junk."""
        contents = {}
        for way in range(WAYS):
            for line_index, line in enumerate(case.ways[way].lines):
                if line.valid and line.size:
                    segments = [self.rng.getrandbits(SEG_BITS) for _ in range(line.size)]
                    contents[(way, line_index)] = segments
                    self.write_run(set_index, line.start, segments)
        for seg in range(SEGS):
            if (case.free >> seg) & 1:
                self.write_run(set_index, seg, [self.rng.getrandbits(SEG_BITS)])
        await self.drain()
        return contents


def traffic_around(set_index):
    """Sets whose rows share sub-arrays with the compacted set."""
    return [(set_index + offset) % SETS for offset in range(-15, 16) if offset != 0]


async def compact_once(bench, case, set_index, traffic, aimed=False, stall_replay=True, worst=False):
    """Hands one operation to the engine and checks the whole compaction."""
    dut = bench.dut
    rng = bench.rng
    contents = await bench.preload(set_index, case)
    payload = [rng.getrandbits(SEG_BITS) for _ in range(case.size)]
    held_addr = line_address(case.tag, set_index, case.held_line)
    handoff = {
        "kind": case.kind, "src": SOURCE_OF[case.kind], "tag_id": rng.randrange(64), "addr": held_addr,
        "size": case.size, "data": join_segments(payload), "dirty": rng.randint(0, 1),
        "tags": pack_tags(case.ways), "free": case.free,
    }

    if traffic:
        bench.traffic_sets = traffic_around(set_index)
        for other in bench.traffic_sets:
            if (other, 0) in bench.shadow:
                continue
            for start in range(0, SEGS, 4):
                bench.write_run(other, start, [rng.getrandbits(SEG_BITS) for _ in range(4)])
        await bench.drain()
        bench.traffic_rate = 1.0 if aimed or worst else 0.9
        if aimed:
            bench.aim = (set_index, rng.randrange(SEGS // 4))
        if worst:
            bench.worst_set = set_index
    bench.stall_cycles = 0
    bench.max_access_stalls = 0
    bench.ops.clear()
    bench.lock_history.clear()
    bench.stall_history.clear()
    bench.done_cycles.clear()
    bench.release = None
    bench.grant_delay = rng.randint(0, 2)

    await bench.step(handoff)
    ways = [way.copy() for way in case.ways]
    lock_start = None
    commit = None
    replay_cycle = None
    for _ in range(200):
        await bench.step()
        if lock_start is None and int(dut.lock_valid.value):
            lock_start = bench.cycle
            if stall_replay:
                replay_cycle = lock_start + rng.randint(5, 16)
                bench.res_plan[replay_cycle] = {
                    "src": SRC_FRONT, "kind": OP_READ, "res": RES_REPLAY, "reason": RSN_SET_LOCKED,
                    "addr": line_address(rng.getrandbits(TAG_BITS), set_index, 0)}
        while bench.ops:
            cycle, op = bench.ops.pop(0)
            resolution = cycle + 4
            if op["kind"] == OP_CCOMMIT:
                assert commit is None, "second CCOMMIT in one compaction"
                commit = (cycle, op)
                ways, free = apply_commit(ways, op, case)
                while resolution in bench.res_plan:
                    resolution += 1
                bench.res_plan[resolution] = {"src": op["src"], "kind": OP_CCOMMIT, "res": RES_DONE,
                                              "addr": held_addr, "tags": pack_tags(ways), "free": free}
                resolved = resolution
            else:
                raise AssertionError(f"unexpected engine operation {op}")
        if bench.done_cycles:
            break
    assert lock_start is not None, "the engine never locked the set"
    assert commit is not None, "the engine never sent CCOMMIT"
    assert bench.done_cycles, "compaction did not finish within 200 cycles"
    done = bench.done_cycles[0]
    for _ in range(8):
        await bench.step()
    assert int(dut.idle.value) == 1, "engine not idle after the compaction"
    assert not bench.res_plan, f"resolutions left unsent: {sorted(bench.res_plan)}"
    bench.traffic_rate = 0.0
    bench.aim = None
    bench.worst_set = None

    check_commit(case, commit[1], held_addr, handoff)
    # Without lock_ending the held requests are released as the lock falls.
    release = bench.release if bench.release is not None else done
    check_lock(bench, lock_start, done, replay_cycle)
    assert release > resolved, (
        f"held requests released in cycle {release}, CCOMMIT resolved in cycle {resolved}")
    free = commit_free(commit[1])
    check_invariant(ways, free, SEGS)

    # Read every line back from the layout the CCOMMIT claimed.
    for way in range(WAYS):
        for line_index, line in enumerate(ways[way].lines):
            if not line.valid or line.size == 0:
                continue
            if (way, line_index) == (case.way, case.held_line):
                expected = payload
            else:
                expected = contents[(way, line_index)]
            bench.shadow.update({(set_index, line.start + k): expected[k] for k in range(line.size)})
            bench.read_run(set_index, line.start, line.size, f"way {way} line {line_index}")
    await bench.drain()
    bench.traffic_sets = []
    return done - lock_start, release - lock_start, release - resolved


def commit_free(op):
    return (op["data"] >> (ENTRIES * 6)) & ((1 << SEGS) - 1)


def apply_commit(ways, op, case):
    """Applies a CCOMMIT the way the tag pipeline does, from the operation alone."""
    data = op["data"]
    way_index = (data >> (ENTRIES * 6 + SEGS)) & 0x7
    new_way = (data >> (ENTRIES * 6 + SEGS + 3)) & 1
    result = [way.copy() for way in ways]
    for way in range(WAYS):
        for line_index in range(SB_LINES):
            entry = SB_LINES * way + line_index
            if result[way].lines[line_index].valid:
                result[way].lines[line_index].start = (data >> (6 * entry)) & 0x3F
    line_index = (op["addr"]) & 0x3
    entry = SB_LINES * way_index + line_index
    target = result[way_index]
    if new_way:
        target.lines = [Line() for _ in range(SB_LINES)]
    target.tag = op["addr"] >> 12
    target.rrpv = 2 if new_way else 0
    target.lines[line_index] = Line(True, bool(op["dirty"]), (data >> (6 * entry)) & 0x3F, op["size"])
    return result, commit_free(op)


def check_commit(case, op, held_addr, handoff):
    assert op["kind"] == OP_CCOMMIT
    assert op["src"] == handoff["src"], f"CCOMMIT src {op['src']}, held {handoff['src']}"
    assert op["tag_id"] == handoff["tag_id"], f"CCOMMIT tag_id {op['tag_id']}"
    assert op["orig_kind"] == case.kind, f"CCOMMIT orig_kind {op['orig_kind']}, held {case.kind}"
    assert op["addr"] == held_addr and op["size"] == case.size, "CCOMMIT address or size"
    dirty = handoff["dirty"] if case.kind == OP_INSTALL else 1
    assert op["dirty"] == dirty, f"CCOMMIT dirty {op['dirty']}, expected {dirty}"

    new_start, used, free_map, _ = layout(entries_of(case.ways), case.held, case.size, SEGS)
    data = op["data"]
    for entry in range(ENTRIES):
        seen = (data >> (6 * entry)) & 0x3F
        assert seen == new_start[entry], f"entry {entry}: new start {seen}, model {new_start[entry]}"
    assert commit_free(op) == free_map, f"free map {commit_free(op):#x}, model {free_map:#x}"
    way = (data >> (ENTRIES * 6 + SEGS)) & 0x7
    new_way = (data >> (ENTRIES * 6 + SEGS + 3)) & 1
    assert way == case.way, f"held way {way}, model {case.way}"
    assert new_way == int(case.new_way), f"new way bit {new_way}, model {int(case.new_way)}"
    assert data >> (ENTRIES * 6 + SEGS + 4) == 0, "CCOMMIT data above the layout fields"
    assert used + case.size <= SEGS


def check_lock(bench, start, done, replay_cycle):
    for cycle, lock in bench.lock_history:
        expected = int(start <= cycle < done)
        assert lock == expected, f"cycle {cycle}: lock {lock}, expected {expected} (start {start}, done {done})"
    for cycle, stall in bench.stall_history:
        expected = int(replay_cycle is not None and replay_cycle < cycle < done)
        assert stall == expected, f"cycle {cycle}: compaction stall {stall}, expected {expected}"
    interval = done - start
    assert interval <= LOCK_LIMIT, f"lock held {interval} cycles, limit {LOCK_LIMIT}"
    assert bench.max_access_stalls <= HIT_LOSS_LIMIT, (
        f"a foreground access waited {bench.max_access_stalls} cycles, limit {HIT_LOSS_LIMIT}")
    assert bench.stall_cycles <= HIT_LOSS_LIMIT, (
        f"foreground held {bench.stall_cycles} cycles during one compaction, limit {HIT_LOSS_LIMIT}")


async def run_cases(dut, count, traffic, aimed=False, full=False, worst_traffic=False, release_bound=None):
    bench = Bench(dut)
    await bench.start()
    worst = 0
    latest = 0
    scenarios = ["grow", "new_line", "new_way"]
    for index in range(count):
        size = bench.rng.choice([2, 3, 4])
        case = Case(bench.rng, size, scenarios[index % 3], full)
        set_index = bench.rng.randrange(SETS)
        # Every fourth lock sees no replay, so its stall event must stay low.
        interval, release, after_commit = await compact_once(bench, case, set_index, traffic, aimed,
                                                             stall_replay=index % 4 != 3, worst=worst_traffic)
        worst = max(worst, interval)
        latest = max(latest, release)
        dut._log.info(f"case {index}: {scenarios[index % 3]} size {size} set {set_index}, "
                      f"lock {interval} cycles, release in cycle {release}, {after_commit} after the CCOMMIT, "
                      f"{bench.stall_cycles} foreground stall cycles")
        if release_bound is not None:
            assert after_commit <= release_bound, (
                f"case {index}: held requests released {after_commit} cycles after the CCOMMIT resolved, "
                f"bound {release_bound}")
    dut._log.info(f"longest lock {worst} cycles, latest release in cycle {latest}")
    return worst


@cocotb.test()
async def test_compact_quiet(dut):
    """Random sets compacted with no foreground traffic."""
    await run_cases(dut, 24, traffic=False)


@cocotb.test()
async def test_compact_traffic(dut):
    """Random sets compacted while the foreground port serves sets sharing their sub-arrays."""
    await run_cases(dut, 24, traffic=True)


@cocotb.test()
async def test_compact_full(dut):
    """Sets that are full after compaction, so every row up to the last one is rewritten."""
    await run_cases(dut, 12, traffic=False, full=True, release_bound=RELEASE_AFTER_COMMIT)


@cocotb.test()
async def test_compact_aimed(dut):
    """Every foreground access uses the sub-array of one row of the compacted set, so its last reads and writes are forced."""
    await run_cases(dut, 12, traffic=True, aimed=True)


@cocotb.test()
async def test_compact_worst_traffic(dut):
    """Full sets compacted while every foreground access takes the sub-array of the row the engine needs most."""
    worst = await run_cases(dut, 12, traffic=True, full=True, worst_traffic=True)
    assert worst <= LOCK_BOUND, f"lock held {worst} cycles, bound {LOCK_BOUND}"


@cocotb.test()
async def test_place_when_run_fits(dut):
    """A held operation that finds a run after all is placed without a lock."""
    bench = Bench(dut)
    await bench.start()
    for index in range(6):
        case = Case(bench.rng, 1, "fit")
        if not case.fits:
            continue
        set_index = bench.rng.randrange(SETS)
        addr = line_address(case.tag, set_index, case.held_line)
        handoff = {"kind": case.kind, "src": SOURCE_OF[case.kind], "tag_id": index, "addr": addr,
                   "size": 1, "data": 0, "dirty": 0, "tags": pack_tags(case.ways), "free": case.free}
        bench.ops.clear()
        await bench.step(handoff)
        for _ in range(20):
            await bench.step()
            if bench.ops:
                break
        assert bench.ops, "no engine operation"
        cycle, op = bench.ops.pop(0)
        assert op["kind"] == OP_PLACE and op["orig_kind"] == case.kind and op["addr"] == addr, f"{op}"
        assert int(dut.lock_valid.value) == 0
        bench.res_plan[cycle + 4] = {"src": op["src"], "kind": OP_PLACE, "res": RES_DONE, "addr": addr}
        for _ in range(8):
            await bench.step()
        assert int(dut.idle.value) == 1, "engine not idle after PLACE"


async def hand_off(bench, case, set_index):
    """Hands the case's operation to the engine and returns its address."""
    addr = line_address(case.tag, set_index, case.held_line)
    handoff = {"kind": case.kind, "src": SOURCE_OF[case.kind], "tag_id": 1, "addr": addr,
               "size": case.size, "data": 0, "dirty": 0, "tags": pack_tags(case.ways), "free": case.free}
    bench.ops.clear()
    await bench.step(handoff)
    return addr


async def first_op_after_handoff(bench, case, set_index, compact_en):
    bench.dut.compact_en.value = compact_en
    addr = await hand_off(bench, case, set_index)
    for _ in range(20):
        await bench.step()
        if bench.ops:
            return addr, bench.ops.pop(0)
    raise AssertionError("no engine operation after the hand-off")


@cocotb.test()
async def test_evict_when_disabled(dut):
    """With compaction disabled the engine evicts a line instead of locking."""
    bench = Bench(dut)
    await bench.start()
    case = Case(bench.rng, 3, "new_line")
    addr, (_, op) = await first_op_after_handoff(bench, case, bench.rng.randrange(SETS), 0)
    assert op["kind"] == OP_EVICT and op["evict_mode"] == EVICT_LINE and op["addr"] == addr, f"{op}"
    assert int(dut.lock_valid.value) == 0


@cocotb.test()
async def test_lock_check_fails(dut):
    """A write that passed T2 before the lock and takes every free segment but one makes the engine
    drop the lock and go back to eviction. No row is read while the tag pipeline shows such an
    operation in flight."""
    bench = Bench(dut)
    await bench.start()
    case = Case(bench.rng, 4, "new_line")
    set_index = bench.rng.randrange(SETS)
    addr = await hand_off(bench, case, set_index)
    for _ in range(20):
        await bench.step()
        if int(dut.lock_valid.value):
            break
    assert int(dut.lock_valid.value), "the engine never locked the set"
    assert not bench.ops, f"engine operation before the lock: {bench.ops}"

    keep = next(seg for seg in range(SEGS) if (case.free >> seg) & 1)
    other = line_address(case.tag ^ 1, set_index, 0)
    bench.set_busy = 1
    bench.res_plan[bench.cycle + 6] = {"src": SRC_FRONT, "kind": OP_WRITE, "res": RES_DONE, "addr": other,
                                       "tags": pack_tags(case.ways), "free": 1 << keep}
    for _ in range(6):
        await bench.step()
        assert int(dut.bg_valid.value) == 0, "row read while an operation of the set was in flight"
    bench.set_busy = 0
    for _ in range(20):
        await bench.step()
        assert int(dut.bg_valid.value) == 0, "row read after the set lost its free segments"
        if bench.ops:
            break
    assert bench.ops, "no operation after the failed check"
    _, op = bench.ops.pop(0)
    assert op["kind"] == OP_EVICT and op["addr"] == addr, f"{op}"
    assert int(dut.lock_valid.value) == 0, "lock still held after the failed check"


def runs_around(free_segs):
    """Runs of at most 4 segments that fill every segment except the given ones."""
    runs = []
    position = 0
    for boundary in sorted(free_segs) + [SEGS]:
        while position < boundary:
            length = min(4, boundary - position)
            runs.append((position, length))
            position += length
        position = boundary + 1
    return runs


@cocotb.test()
async def test_lock_on_stale_analysis(dut):
    """Another INSTALL of the set resolves during ANALYZE, so the engine locks on a verdict of 4 free
    segments when 3 are left. The analysis under the lock fails its size check while a flush of the
    set is in T3 or T4. The engine must drop the lock at once, read no row and evict."""
    bench = Bench(dut)
    await bench.start()
    rng = bench.rng

    # The engine's operation register has no reset, and while its kind is unknown a four-state
    # simulation cannot tell the set's resolutions from the engine's own. A PLACE loads it first.
    case = Case(rng, 1, "fit")
    while not case.fits:
        case = Case(rng, 1, "fit")
    addr, (cycle, op) = await first_op_after_handoff(bench, case, rng.randrange(SETS), 1)
    assert op["kind"] == OP_PLACE, f"{op}"
    bench.res_plan[cycle + 4] = {"src": op["src"], "kind": OP_PLACE, "res": RES_DONE, "addr": addr}
    for _ in range(8):
        await bench.step()
    assert int(dut.idle.value), "engine not idle after PLACE"

    set_index = rng.randrange(SETS)
    tags = rng.sample(range(1 << TAG_BITS), WAYS)
    ways = [Way(tags[way], rng.randint(0, 3)) for way in range(WAYS)]

    # Four single free segments
    gaps = [10, 20, 30, 40]
    held_slot = (0, 3)
    slots = [(way, line) for way in range(WAYS) for line in range(SB_LINES) if (way, line) != held_slot]
    runs = runs_around(gaps)
    for (start, length), (way, line) in zip(runs, slots):
        ways[way].lines[line] = Line(True, rng.random() < 0.5, start, length)
    free = sum(1 << seg for seg in gaps)
    check_invariant(ways, free, SEGS)

    # The other INSTALL takes segment 40
    install_way, install_line = slots[len(runs)]
    installed = [way.copy() for way in ways]
    installed[install_way].lines[install_line] = Line(True, False, 40, 1)
    installed_free = free & ~(1 << 40)
    check_invariant(installed, installed_free, SEGS)

    # The flush empties that way
    flushed = [way.copy() for way in installed]
    flushed[install_way].lines = [Line() for _ in range(SB_LINES)]
    flushed_free = installed_free
    for line in installed[install_way].lines:
        if line.valid:
            flushed_free |= run_mask(line.start, line.size)
    check_invariant(flushed, flushed_free, SEGS)

    held_addr = line_address(tags[held_slot[0]], set_index, held_slot[1])
    handoff = {"kind": OP_INSTALL, "src": SRC_MSHR, "tag_id": 5, "addr": held_addr, "size": 4, "data": 0,
               "dirty": 0, "tags": pack_tags(ways), "free": free}
    bench.ops.clear()
    await bench.step(handoff)
    handoff_cycle = bench.cycle
    flush_cycle = handoff_cycle + 9
    bench.res_plan[handoff_cycle + 1] = {
        "src": SRC_MSHR, "kind": OP_INSTALL, "res": RES_DONE, "tag_id": 9,
        "addr": line_address(tags[install_way], set_index, install_line),
        "tags": pack_tags(installed), "free": installed_free}
    bench.res_plan[flush_cycle] = {
        "src": SRC_MAINT, "kind": OP_MAINT, "res": RES_DONE,
        "addr": line_address(tags[install_way], set_index, 0),
        "tags": pack_tags(flushed), "free": flushed_free}

    # The lock covers the second analysis only
    lock_start = handoff_cycle + 4
    lock_end = lock_start + 3
    state, state_free = flushed, flushed_free
    lock_cycles = 0
    evict_cycle = None
    place = None
    for _ in range(40):
        bench.set_busy = int(handoff_cycle + 3 <= bench.cycle + 1 <= flush_cycle)
        await bench.step()
        lock = int(dut.lock_valid.value)
        lock_cycles += lock
        expected = int(lock_start <= bench.cycle < lock_end)
        assert lock == expected, (
            f"cycle {bench.cycle - handoff_cycle} after the hand-off: lock {lock}, expected {expected}, "
            f"set_busy {bench.set_busy}")
        assert int(dut.bg_valid.value) == 0, f"cycle {bench.cycle}: row request outside a compaction"
        assert not int(dut.compaction_stall.value), f"cycle {bench.cycle}: compaction stall without a replay"
        assert not bench.done_cycles, f"cycle {bench.cycle}: compaction done without a compaction"
        while bench.ops:
            cycle, op = bench.ops.pop(0)
            if evict_cycle is None:
                evict_cycle = cycle
                assert op["kind"] == OP_EVICT and op["evict_mode"] == EVICT_LINE and op["addr"] == held_addr, (
                    f"cycle {cycle}: {op} in place of a line eviction")
                state = [way.copy() for way in state]
                victim_way, victim_line = next(
                    (way, line) for way in range(WAYS) for line in range(SB_LINES)
                    if state[way].lines[line].valid and state[way].lines[line].start == 39)
                state[victim_way].lines[victim_line] = Line()
                state_free |= 1 << 39
                check_invariant(state, state_free, SEGS)
                bench.res_plan[cycle + 4] = {"src": SRC_ENGINE, "kind": OP_EVICT, "res": RES_DONE,
                                             "addr": held_addr, "tags": pack_tags(state), "free": state_free}
            else:
                assert place is None, f"cycle {cycle}: {op} after the PLACE"
                place = op
                assert op["kind"] == OP_PLACE and op["orig_kind"] == OP_INSTALL and op["addr"] == held_addr, (
                    f"cycle {cycle}: {op} in place of the PLACE")
                bench.res_plan[cycle + 4] = {"src": SRC_MSHR, "kind": OP_PLACE, "res": RES_DONE,
                                             "addr": held_addr}
        if place is not None and int(dut.idle.value):
            break

    assert evict_cycle is not None, "no eviction after the failed check"
    assert place is not None and int(dut.idle.value), "the INSTALL was not placed after the eviction"
    assert not bench.res_plan, f"resolutions left unsent: {sorted(bench.res_plan)}"
    dut._log.info(f"lock held {lock_cycles} cycles on the stale analysis, EVICT sent "
                  f"{evict_cycle - handoff_cycle} cycles after the hand-off")


@cocotb.test()
async def test_layout_small(dut):
    """The layout at 8 segments against the model."""
    rng = random.Random(cocotb.RANDOM_SEED)
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    Bench(dut).idle_inputs()
    dut.rst_n.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    checked = 0
    for _ in range(400):
        entries = [(False, 0, 0)] * ENTRIES
        slots = rng.sample(range(ENTRIES), ENTRIES)
        position = 0
        for slot in slots:
            position += rng.randint(0, 2)
            if position >= SMALL_SEGS or rng.random() < 0.2:
                break
            size = min(rng.randint(0, 4), SMALL_SEGS - position)
            entries[slot] = (True, position, size)
            position += size
        held = rng.randrange(ENTRIES)
        live = sum(size for index, (valid, _, size) in enumerate(entries) if valid and index != held)
        if live == SMALL_SEGS:
            continue
        held_size = rng.randint(1, min(4, SMALL_SEGS - live))
        new_start, used, free_map, moved = layout(entries, held, held_size, SMALL_SEGS)

        dut.small_valid.value = sum(int(valid) << index for index, (valid, _, _) in enumerate(entries))
        dut.small_start.value = sum(start << (3 * index) for index, (_, start, _) in enumerate(entries))
        dut.small_size.value = sum(size << (3 * index) for index, (_, _, size) in enumerate(entries))
        dut.small_held.value = 1 << held
        dut.small_held_size.value = held_size
        dut.small_calc.value = 1
        await FallingEdge(dut.clk)
        dut.small_calc.value = 0
        while True:
            await ReadOnly()
            if int(dut.small_ready.value):
                break
            await FallingEdge(dut.clk)
        seen = int(dut.small_new_start.value)
        for index in range(ENTRIES):
            assert (seen >> (3 * index)) & 7 == new_start[index], (
                f"entries {entries} held {held}: entry {index} start {(seen >> (3 * index)) & 7}, "
                f"model {new_start[index]}")
        assert int(dut.small_used.value) == used, f"used {int(dut.small_used.value)}, model {used}"
        assert int(dut.small_free.value) == free_map, f"free {int(dut.small_free.value):#x}, model {free_map:#x}"
        assert int(dut.small_moved.value) == moved, f"moved {int(dut.small_moved.value):#x}, model {moved:#x}"
        await FallingEdge(dut.clk)
        checked += 1
    dut._log.info(f"{checked} layouts at {SMALL_SEGS} segments")


RSN_WB_POOL, RSN_ENGINE_BUSY, RSN_MSHR_BUSY = 3, 4, 2
TURN_HOLD = 32
SOURCES = 8


class TurnModel:
    """Hand-off order as the microarchitecture gives it, advanced once per cycle."""

    KEEP = (RSN_ENGINE_BUSY, RSN_WB_POOL, RSN_SET_LOCKED)

    def __init__(self):
        self.claims = {}
        self.pool = set()  # sources whose claimed operation waits for the eviction pool
        self.start = 0
        self.waited = 0

    def turn(self):
        for step in range(SOURCES):
            source = (self.start + step) % SOURCES
            if source in self.claims:
                return source
        return None

    def clock(self, idle, result, handoff):
        turn = self.turn()
        accept = idle and handoff is not None
        if result is not None:
            source = result["src"]
            replay = result["res"] == RES_REPLAY
            if source not in self.claims:
                if replay and result.get("reason") == RSN_ENGINE_BUSY:
                    self.claims[source] = result.get("tag_id", 0)
                    self.pool.discard(source)
            elif self.claims[source] == result.get("tag_id", 0):
                if replay and result.get("reason") == RSN_WB_POOL:
                    self.pool.add(source)
                else:
                    self.pool.discard(source)
                if not (replay and result.get("reason") in self.KEEP):
                    del self.claims[source]
        passed = idle and turn is not None and not accept and self.waited == TURN_HOLD - 1
        if accept:
            self.claims.pop(handoff["src"], None)
            self.start = (handoff["src"] + 1) % SOURCES
        elif passed:
            self.start = (turn + 1) % SOURCES
        if not idle or turn is None or accept or passed:
            self.waited = 0
        elif turn not in self.pool:
            self.waited += 1


@cocotb.test()
async def test_handoff_rotation(dut):
    """Sources replayed as engine busy are served in rotation, and a turn that is not taken moves on."""
    bench = Bench(dut)
    await bench.start()
    model = TurnModel()
    checked = {"turns": 0, "handoffs": 0, "passed": 0}

    async def cycle(result=None, handoff=None):
        if result is not None:
            bench.res_plan[bench.cycle + 1] = {"kind": OP_WRITE, "addr": 0, **result}
        await bench.step(handoff)
        turn = model.turn()
        seen = (int(dut.turn_src.value) if int(dut.turn_valid.value) else None)
        assert seen == turn, f"cycle {bench.cycle}: turn {seen}, expected {turn}"
        checked["turns"] += turn is not None
        before = model.start
        model.clock(int(dut.idle.value) == 1, result, handoff)
        checked["passed"] += handoff is None and model.start != before

    def busy(source, tag):
        return {"src": source, "tag_id": tag, "res": RES_REPLAY, "reason": RSN_ENGINE_BUSY}

    async def serve(source, tag):
        """Hands off an operation of the source that finds a run, and places it."""
        case = Case(bench.rng, 1, "fit")
        while not case.fits:
            case = Case(bench.rng, 1, "fit")
        addr = line_address(case.tag, bench.rng.randrange(SETS), case.held_line)
        handoff = {"kind": case.kind, "src": source, "tag_id": tag, "addr": addr, "size": 1, "data": 0,
                   "dirty": 0, "tags": pack_tags(case.ways), "free": case.free}
        bench.ops.clear()
        await cycle(handoff=handoff)
        for _ in range(20):
            if bench.ops:
                break
            await cycle()
        assert bench.ops, "no PLACE after the hand-off"
        issued, op = bench.ops.pop(0)
        assert op["kind"] == OP_PLACE and op["src"] == source, f"{op}"
        while bench.cycle < issued + 3:
            await cycle()
        await cycle({"src": source, "tag_id": tag, "kind": OP_PLACE, "res": RES_DONE})
        for _ in range(8):
            if int(dut.idle.value):
                break
            await cycle()
        assert int(dut.idle.value), "engine not idle after PLACE"
        checked["handoffs"] += 1

    # Three sources are refused while the engine is busy, the front end first.
    await serve(SRC_MSHR, 30)
    for source, tag in ((SRC_FRONT, 9), (SRC_COMMIT, 3), (SRC_MSHR, 12)):
        await cycle(busy(source, tag))

    # Replays that never wait on the engine keep a claim, other results of other tags too.
    await cycle({"src": SRC_FRONT, "tag_id": 9, "res": RES_REPLAY, "reason": RSN_WB_POOL})
    await cycle({"src": SRC_COMMIT, "tag_id": 3, "res": RES_REPLAY, "reason": RSN_SET_LOCKED})
    await cycle({"src": SRC_FRONT, "tag_id": 44, "res": RES_DONE})

    # The rotation starts after the MSHR served last, so the front end comes first.
    order = []
    for _ in range(3):
        turn = model.turn()
        order.append(turn)
        await serve(turn, model.claims[turn])
    assert order == [SRC_FRONT, SRC_COMMIT, SRC_MSHR], f"served in order {order}"

    # A claim ends when its own operation resolves another way, here waiting for an MSHR.
    await cycle(busy(SRC_FRONT, 17))
    await cycle(busy(SRC_COMMIT, 5))
    await cycle({"src": SRC_FRONT, "tag_id": 17, "res": RES_REPLAY, "reason": RSN_MSHR_BUSY})

    # Nobody takes the turn, so it moves on after the hold, and comes back to the commit queue.
    await cycle(busy(SRC_MSHR, 2))
    for _ in range(3 * TURN_HOLD):
        await cycle()
    assert checked["passed"] >= 2, f"the turn moved on {checked['passed']} times without a hand-off"

    # A turn whose operation waits for the pool stays until that operation is back.
    turn = model.turn()
    await cycle({"src": turn, "tag_id": model.claims[turn], "res": RES_REPLAY, "reason": RSN_WB_POOL})
    for _ in range(3 * TURN_HOLD):
        await cycle()
    assert model.turn() == turn, "the turn moved on while its operation waited for the pool"
    await serve(turn, model.claims[turn])
    dut._log.info(f"{checked['handoffs']} hand-offs in rotation, {checked['turns']} cycles with a turn, "
                  f"{checked['passed']} turns passed on")
