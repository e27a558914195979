"""Repack engine against the specification's repack, with stand-ins for the pipeline, data path and pool."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from repack_model import (
    CLASS_FIXED,
    ERR_REPACK_READ,
    ERR_REPACK_WRITE,
    LINES,
    OKAY,
    SEG_BYTES,
    SLVERR,
    Entry,
    Memory,
    class_bytes,
    needed_class,
    new_stored,
    random_entry,
    repacked_entry,
)

CYCLE_LIMIT = 3000
RPOP_INSTALL = 0
RPOP_UNLOCK = 1


def masked(payload, size):
    return payload & ((1 << (128 * size)) - 1)


class Bench:
    """Every stand-in, driven at the falling edge and checked once the outputs settle."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.memory = Memory()
        self.cycle = 0
        self.cmd_ready_rate = 0.7
        self.op_ready_rate = 0.6
        self.push_ready_rate = 0.6
        self.response_delay = (1, 12)
        self.trigger = None
        self.drain_until = 0
        self.pop_at = None
        self.pop_answer = None
        self.gather_error = set()
        self.write_error = set()
        self.reset_run()

    def reset_run(self):
        self.responses = []
        self.ops = []
        self.op_done_at = None
        self.pushes = []
        self.dones = []
        self.errors = []
        self.counts = []
        self.gathers = []
        self.write_outs = []
        self.pop_cycle = None
        self.pop_seen = None
        self.first_cmd = None
        self.wdone_cycles = []

    def drive(self):
        dut = self.dut
        if self.trigger is not None:
            tag, page, line, size, payload, entry, need = self.trigger
            dut.trigger_valid.value = 1
            dut.trigger_tag.value = tag
            dut.trigger_page.value = page
            dut.trigger_line.value = line
            dut.trigger_size.value = size
            dut.trigger_payload.value = payload
            dut.trigger_entry.value = entry.pack()
            dut.trigger_need_class.value = need
        else:
            dut.trigger_valid.value = 0
        dut.drain_busy.value = int(self.cycle < self.drain_until)
        dut.cmd_ready.value = int(self.rng.random() < self.cmd_ready_rate)
        dut.op_ready.value = int(self.rng.random() < self.op_ready_rate)
        dut.op_done.value = int(self.op_done_at is not None and self.op_done_at <= self.cycle)
        dut.push_ready.value = int(self.rng.random() < self.push_ready_rate)
        if self.pop_at is not None and self.pop_at <= self.cycle:
            dut.pop_ack.value = 1
            dut.pop_block.value = self.pop_answer[0]
            dut.pop_got_class.value = self.pop_answer[1]
        else:
            dut.pop_ack.value = 0
        gathers = [item for item in self.responses if item[0] <= self.cycle and item[1] == "gather"]
        writes = [item for item in self.responses if item[0] <= self.cycle and item[1] == "write"]
        self.gather_driven = gathers[0] if gathers else None
        self.write_driven = writes[0] if writes else None
        dut.gather_valid.value = int(self.gather_driven is not None)
        if self.gather_driven is not None:
            _, _, line, payload, resp = self.gather_driven
            dut.gather_line.value = line
            dut.gather_payload.value = payload
            dut.gather_resp.value = resp
        dut.wdone_valid.value = int(self.write_driven is not None)
        if self.write_driven is not None:
            _, _, line, resp, _ = self.write_driven
            dut.wdone_line.value = line
            dut.wdone_resp.value = resp

    def observe(self):
        dut = self.dut
        if self.trigger is not None:
            self.trigger = None
        if int(dut.pop_valid.value):
            if self.pop_seen is None:
                self.pop_seen = (self.cycle, int(dut.pop_class.value))
            if int(dut.pop_ack.value):
                self.pop_cycle = self.cycle
                self.pop_at = None
        if self.op_done_at is not None and int(dut.op_done.value):
            self.op_done_at = None
        if int(dut.op_valid.value) and int(dut.op_ready.value):
            self.ops.append((self.cycle, int(dut.op_kind.value), int(dut.op_page.value), int(dut.op_entry.value)))
            self.op_done_at = self.cycle + self.rng.choice([0, 0, 1, 3])
            if self.op_done_at == self.cycle:
                assert int(dut.op_done.value) == 0
                self.op_done_at = self.cycle + 1
        if int(dut.push_valid.value) and int(dut.push_ready.value):
            self.pushes.append((self.cycle, int(dut.push_block.value), int(dut.push_class.value)))
        if int(dut.done_valid.value):
            self.dones.append((self.cycle, int(dut.done_tag.value), int(dut.done_resp.value)))
        if int(dut.err_valid.value):
            self.errors.append((int(dut.err_code.value), int(dut.err_addr.value)))
        if int(dut.count_repack.value) or int(dut.count_map_valid.value) or int(dut.count_unmap_valid.value):
            self.counts.append(
                (
                    int(dut.count_repack.value),
                    int(dut.count_map_valid.value),
                    int(dut.count_map_class.value),
                    int(dut.count_unmap_valid.value),
                    int(dut.count_unmap_class.value),
                )
            )

        # Responses driven this cycle are taken at the coming edge.
        if self.gather_driven is not None:
            self.responses.remove(self.gather_driven)
        if self.write_driven is not None:
            self.responses.remove(self.write_driven)
            _, _, line, resp, (addr, size, payload) = self.write_driven
            self.wdone_cycles.append(self.cycle)
            if resp == OKAY:
                self.memory.write(addr, size, payload)

        if int(dut.cmd_valid.value) and int(dut.cmd_ready.value):
            write = int(dut.cmd_write.value)
            line = int(dut.cmd_line.value)
            addr = int(dut.cmd_addr.value)
            size = int(dut.cmd_size.value)
            assert addr % SEG_BYTES == 0 and 1 <= size <= 4, f"command at {addr:#x} of size {size}"
            assert self.cycle >= self.drain_until, "data path access before the page drained"
            assert self.pop_cycle is not None, "data path access before the block was taken"
            if self.first_cmd is None:
                self.first_cmd = self.cycle
            delay = self.rng.randint(*self.response_delay)
            if write:
                payload = int(dut.cmd_payload.value)
                self.write_outs.append((line, addr, size, payload))
                resp = SLVERR if line in self.write_error else OKAY
                self.responses.append((self.cycle + delay, "write", line, resp, (addr, size, payload)))
            else:
                self.gathers.append((line, addr, size))
                resp = SLVERR if line in self.gather_error else OKAY
                payload = self.memory.read(addr, size)
                self.responses.append((self.cycle + delay, "gather", line, payload, resp))
            self.responses.sort(key=lambda item: item[0])

    async def step(self):
        await FallingEdge(self.dut.clk)
        self.drive()
        await ReadOnly()
        self.observe()
        self.cycle += 1


async def start(dut, seed):
    bench = Bench(dut, seed)
    dut.rst_n.value = 0
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    for cycle in range(4):
        await FallingEdge(dut.clk)
        dut.rst_n.value = int(cycle == 3)
        bench.drive()
        await ReadOnly()
    return bench


def fill_page(bench, entry, rng):
    """Random contents for every stored line at its location; returns the line payloads."""
    lines = {}
    if not entry.mapped:
        return lines
    for line in range(LINES):
        size = entry.stored[line]
        if size:
            payload = rng.getrandbits(128 * size)
            bench.memory.write(entry.location(line), size, payload)
            lines[line] = payload
    bench.memory.writes.clear()
    return lines


async def repack(
    bench, entry, line, size, block, got_class, page=0x123, tag=5, drain=0, pop_delay=None, lines=None, settle=3
):
    """Runs one repack to its answer and the engine's return to idle; checks it against the specification."""
    rng = bench.rng
    if lines is None:
        lines = fill_page(bench, entry, rng)
    payload = rng.getrandbits(512)
    stored = new_stored(entry, line, size)
    need = needed_class(stored)
    assert got_class >= need
    bench.reset_run()
    bench.trigger = (tag, page, line, size, payload, entry, need)
    bench.drain_until = bench.cycle + 1 + drain
    bench.pop_at = bench.cycle + 1 + (pop_delay if pop_delay is not None else rng.randint(0, 6))
    bench.pop_answer = (block, got_class)
    start = bench.cycle
    await bench.step()
    for _ in range(CYCLE_LIMIT):
        await bench.step()
        if bench.dones and not int(bench.dut.busy.value):
            break
    else:
        raise AssertionError("repack did not finish")
    for _ in range(settle):
        await bench.step()
    assert int(bench.dut.rp_idle.value), "engine not idle after its answer"
    assert bench.pop_seen is not None and bench.pop_seen[1] == need, f"pop {bench.pop_seen}, needed class {need}"
    assert len(bench.dones) == 1 and bench.dones[0][1] == tag, f"answers {bench.dones}"

    old_base = entry.base()
    old_end = old_base + class_bytes(entry.cls)
    new = repacked_entry(entry, line, size, block, got_class)
    new_base = new.base()
    new_end = new_base + class_bytes(got_class)
    expected_gathers = sorted(
        (j, entry.location(j), entry.stored[j]) for j in range(LINES) if entry.mapped and j != line and entry.stored[j]
    )
    failed = bool(bench.gather_error & {j for j, _, _ in expected_gathers}) or bool(
        bench.write_error & {j for j in range(LINES) if stored[j]}
    )
    for j, addr, length in bench.gathers:
        assert (j, addr, length) in expected_gathers, f"gather of line {j} at {addr:#x} size {length}"
        assert old_base <= addr and addr + SEG_BYTES * length <= old_end
    for j, addr, length, _ in bench.write_outs:
        assert new_base <= addr and addr + SEG_BYTES * length <= new_end, f"write-out at {addr:#x}"
    assert len(set(g[0] for g in bench.gathers)) == len(bench.gathers), "a line gathered twice"

    if not failed:
        assert sorted(bench.gathers) == expected_gathers, "gathered lines differ from the stored lines"
        assert [op[1] for op in bench.ops] == [RPOP_INSTALL], f"operations {[op[1] for op in bench.ops]}"
        op_cycle, _, op_page, op_entry = bench.ops[0]
        assert op_page == page
        installed = Entry.unpack(op_entry)
        assert installed == new, f"installed {installed}, expected {new}"
        assert op_cycle > max(bench.wdone_cycles), "install before the last write-out completed"
        for j in range(LINES):
            if stored[j]:
                want = masked(payload, size) if j == line else lines[j]
                got = bench.memory.read(new.location(j), stored[j])
                assert got == want, f"line {j} differs in the new block"
        assert sorted(j for j, _, _, _ in bench.write_outs) == [j for j in range(LINES) if stored[j]]
        assert bench.dones[0][2] == OKAY
        assert not bench.errors, f"errors {bench.errors}"
        unmap = (1, entry.cls) if entry.mapped else (0,)
        assert len(bench.counts) == 1, f"counts {bench.counts}"
        count = bench.counts[0]
        assert count[0] == 1 and count[1] == 1 and count[2] == got_class, f"counts {count}"
        assert (count[3], count[4]) == unmap if entry.mapped else count[3] == 0, f"counts {count}"
        if entry.mapped:
            assert [(p[1], p[2]) for p in bench.pushes] == [(entry.block, entry.cls)], f"pushes {bench.pushes}"
            assert bench.pushes[0][0] > op_cycle, "old block pushed before the install"
        else:
            assert not bench.pushes, f"pushes {bench.pushes}"
    else:
        assert [op[1] for op in bench.ops] == [RPOP_UNLOCK], f"operations {[op[1] for op in bench.ops]}"
        assert bench.ops[0][2] == page
        assert [(p[1], p[2]) for p in bench.pushes] == [(block, got_class)], f"pushes {bench.pushes}"
        assert bench.pushes[0][0] < bench.ops[0][0], "new block pushed back after the unlock"
        assert bench.dones[0][2] == SLVERR
        assert not bench.counts, f"counts {bench.counts}"
        assert len(bench.errors) == 1, f"errors {bench.errors}"
        code, addr = bench.errors[0]
        gather_bad = {new_addr: j for j, new_addr, _ in bench.gathers if j in bench.gather_error}
        write_bad = {new_addr: j for j, new_addr, _, _ in bench.write_outs if j in bench.write_error}
        if code == ERR_REPACK_READ:
            assert addr in gather_bad, f"REPACK_READ at {addr:#x}, failing gathers {gather_bad}"
        else:
            assert code == ERR_REPACK_WRITE, f"error code {code}"
            assert addr in write_bad, f"REPACK_WRITE at {addr:#x}, failing write-outs {write_bad}"
        for addr, length in bench.memory.writes:
            assert new_base <= addr < new_end, "abandoned repack wrote outside its new block"
    for addr, length in bench.memory.writes:
        assert not (old_base <= addr < old_end) or not entry.mapped, "repack wrote into the old block"
    bench.memory.writes.clear()
    return new if not failed else entry, failed, bench.cycle - start


class Blocks:
    """Distinct blocks of each class, aligned to their size."""

    def __init__(self):
        self.next = 0x100

    def take(self, cls):
        self.next += 8
        return self.next


@cocotb.test()
async def test_class_changes(dut):
    """Every old placement (unmapped and classes 0 to 3) into every new class at or above the needed one."""
    bench = await start(dut, 1)
    rng = bench.rng
    blocks = Blocks()
    done = set()
    for old in [None, 0, 1, 2, 3]:
        for new_class in range(4):
            for attempt in range(200):
                if old is None:
                    entry = Entry()
                else:
                    entry = random_entry(rng, old, blocks.take(old), infl_count=rng.choice([0, 2, 8]))
                    for j in range(LINES):
                        if rng.random() < attempt / 100:
                            entry.stored[j] = 0
                    if old == CLASS_FIXED and new_class < CLASS_FIXED:
                        target = rng.randint(0, 32 << new_class)
                        entry.stored = [0] * LINES
                        for _ in range(target // 4):
                            entry.stored[rng.randrange(LINES)] = 4
                line = rng.randrange(LINES)
                size = rng.randint(1, 4)
                if needed_class(new_stored(entry, line, size)) <= new_class:
                    break
            else:
                raise AssertionError(f"no entry of class {old} fits class {new_class}")
            _, failed, cycles = await repack(bench, entry, line, size, blocks.take(new_class), new_class)
            assert not failed
            done.add((old, new_class))
            dut._log.info("class %s to %d: %d cycles", old, new_class, cycles)
    assert len(done) == 20


@cocotb.test()
async def test_full_page(dut):
    """A 4 KiB page with every line raw, repacked into a fresh 4 KiB block, and a page that packs to 2 KiB."""
    bench = await start(dut, 2)
    blocks = Blocks()
    entry = Entry(True, 3, blocks.take(3), [4] * LINES, [4] * LINES, [])
    await repack(bench, entry, 17, 4, blocks.take(3), 3)
    entry = Entry(True, 2, blocks.take(2), [2] * LINES, [2] * LINES, [])
    entry.stored[5] = 1
    await repack(bench, entry, 5, 2, blocks.take(2), 2)


@cocotb.test()
async def test_inflated_lines(dut):
    """Lines in inflation slots are gathered from the top of the old block."""
    bench = await start(dut, 3)
    rng = bench.rng
    blocks = Blocks()
    for cls in range(3):
        for count in (1, 3, 8):
            entry = random_entry(rng, cls, blocks.take(cls), infl_count=count)
            line = rng.randrange(LINES)
            stored = new_stored(entry, line, 4)
            await repack(bench, entry, line, 4, blocks.take(3), max(needed_class(stored), 2))


@cocotb.test()
async def test_abandon_on_gather_error(dut):
    """A failed gather read abandons: the new block goes back, the page is unlocked, the write gets SLVERR."""
    bench = await start(dut, 4)
    rng = bench.rng
    blocks = Blocks()
    for round_index in range(12):
        cls = round_index % 4
        entry = random_entry(rng, cls, blocks.take(cls), infl_count=rng.choice([0, 3]))
        line = rng.randrange(LINES)
        stored = new_stored(entry, line, 4)
        candidates = [j for j in range(LINES) if j != line and entry.stored[j]]
        bench.gather_error = set(rng.sample(candidates, rng.choice([1, 1, 3])))
        new_class = max(needed_class(stored), cls)
        result, failed, _ = await repack(bench, entry, line, 4, blocks.take(new_class), new_class)
        assert failed and result is entry
    bench.gather_error = set()


@cocotb.test()
async def test_abandon_on_write_error(dut):
    """A failed write-out, also of the triggering line, abandons the repack."""
    bench = await start(dut, 5)
    rng = bench.rng
    blocks = Blocks()
    for round_index in range(12):
        cls = round_index % 4
        mapped = round_index % 3 != 0
        entry = random_entry(rng, cls, blocks.take(cls)) if mapped else Entry()
        line = rng.randrange(LINES)
        stored = new_stored(entry, line, 3)
        targets = [j for j in range(LINES) if stored[j]]
        bench.write_error = {line} if round_index % 2 else set(rng.sample(targets, 1))
        new_class = needed_class(stored)
        _, failed, _ = await repack(bench, entry, line, 3, blocks.take(new_class), new_class)
        assert failed
    bench.write_error = set()


@cocotb.test()
async def test_drain_and_pop_order(dut):
    """Nothing is read before the block is taken and the page's accesses have drained, with either last."""
    bench = await start(dut, 6)
    rng = bench.rng
    blocks = Blocks()
    for drain, pop_delay in [(0, 0), (40, 0), (0, 40), (25, 30), (60, 10)]:
        entry = random_entry(rng, 1, blocks.take(1))
        line = rng.randrange(LINES)
        stored = new_stored(entry, line, 2)
        new_class = max(needed_class(stored), 1)
        await repack(bench, entry, line, 2, blocks.take(new_class), new_class, drain=drain, pop_delay=pop_delay)
        assert bench.first_cmd is not None
        assert bench.first_cmd >= bench.drain_until and bench.first_cmd > bench.pop_cycle


class Pipeline:
    """The pipeline's decision for an overflowing write: trigger only with a block cached at or above the
    needed class, answer SLVERR itself when every such list is empty."""

    def __init__(self, supply):
        self.supply = supply
        self.refused = 0

    def take(self, need):
        for cls in range(need, 4):
            if self.supply[cls]:
                return cls, self.supply[cls].pop()
        self.refused += 1
        return None


@cocotb.test()
async def test_pool_empty_never_reaches_engine(dut):
    """Overflowing writes while the lists run dry: the engine only sees writes with a block ready, and
    every one of them completes with a pop answered while the page is locked."""
    bench = await start(dut, 7)
    rng = bench.rng
    blocks = Blocks()
    pipeline = Pipeline({0: [blocks.take(0)], 1: [blocks.take(1)], 2: [blocks.take(2)], 3: []})
    page_entry = Entry()
    lines = {}
    for _ in range(70):
        line = rng.randrange(LINES)
        size = rng.choice([3, 4])
        stored = new_stored(page_entry, line, size)
        choice = pipeline.take(needed_class(stored))
        if choice is None:
            for _ in range(20):
                await bench.step()
                assert not int(bench.dut.busy.value) and not int(bench.dut.pop_valid.value)
                assert not int(bench.dut.cmd_valid.value) and not int(bench.dut.op_valid.value)
            continue
        cls, block = choice
        if page_entry.mapped:
            lines = {j: bench.memory.line(page_entry, j) for j in range(LINES) if page_entry.stored[j]}
        result, failed, _ = await repack(bench, page_entry, line, size, block, cls, lines=lines, pop_delay=2)
        assert not failed
        if page_entry.mapped:
            pipeline.supply[page_entry.cls].append(page_entry.block)
        page_entry = result
    assert pipeline.refused > 0, "the lists never ran dry"


@cocotb.test()
async def test_random(dut):
    """Back-to-back repacks of a few pages with in-place writes between them, backpressure and rare errors."""
    bench = await start(dut, 8)
    rng = bench.rng
    blocks = Blocks()
    pages = {page: Entry() for page in range(4)}
    contents = {page: {} for page in range(4)}
    abandoned = 0
    for round_index in range(60):
        page = rng.randrange(4)
        entry = pages[page]
        bench.cmd_ready_rate = rng.choice([0.3, 0.7, 1.0])
        bench.op_ready_rate = rng.choice([0.3, 1.0])
        bench.response_delay = rng.choice([(1, 3), (1, 20)])

        # In-place writes since the last repack.
        if entry.mapped:
            for _ in range(rng.randint(0, 6)):
                j = rng.randrange(LINES)
                limit = 4 if j in entry.infl else entry.slot[j]
                size = rng.randint(0, limit)
                entry.stored[j] = size
                if size:
                    data = rng.getrandbits(128 * size)
                    bench.memory.write(entry.location(j), size, data)
                    contents[page][j] = data
                else:
                    contents[page].pop(j, None)
            bench.memory.writes.clear()
        line = rng.randrange(LINES)
        size = rng.randint(1, 4)
        stored = new_stored(entry, line, size)
        new_class = rng.randint(needed_class(stored), 3)
        bench.gather_error = set()
        bench.write_error = set()
        if rng.random() < 0.1:
            bench.write_error = {rng.choice([j for j in range(LINES) if stored[j]])}
        elif rng.random() < 0.1 and entry.mapped and any(entry.stored[j] for j in range(LINES) if j != line):
            bench.gather_error = {rng.choice([j for j in range(LINES) if j != line and entry.stored[j]])}
        lines = {j: value for j, value in contents[page].items() if entry.mapped and entry.stored[j]}
        result, failed, _ = await repack(
            bench, entry, line, size, blocks.take(new_class), new_class, page=page, tag=round_index % 32,
            lines=lines, drain=rng.choice([0, 0, 5]),
        )
        if failed:
            abandoned += 1
            continue
        pages[page] = result
        contents[page] = {j: value for j, value in lines.items() if j != line}
        contents[page][line] = bench.memory.line(result, line)
    bench.gather_error = set()
    bench.write_error = set()
    dut._log.info("60 repacks, %d abandoned", abandoned)
    assert 0 < abandoned < 20


@cocotb.test()
async def test_back_to_back(dut):
    """Each trigger follows the previous answer at once, mixing completed and abandoned repacks."""
    bench = await start(dut, 9)
    rng = bench.rng
    blocks = Blocks()
    outcomes = []
    for round_index in range(16):
        cls = rng.randrange(4)
        entry = random_entry(rng, cls, blocks.take(cls)) if round_index % 4 else Entry()
        line = rng.randrange(LINES)
        stored = new_stored(entry, line, 4)
        bench.gather_error = set()
        bench.write_error = set()
        if round_index % 3 == 1:
            bench.write_error = {line}
        elif round_index % 3 == 2 and entry.mapped and any(entry.stored[j] for j in range(LINES) if j != line):
            bench.gather_error = {rng.choice([j for j in range(LINES) if j != line and entry.stored[j]])}
        new_class = rng.randint(needed_class(stored), 3)
        _, failed, _ = await repack(
            bench, entry, line, 4, blocks.take(new_class), new_class, tag=round_index, pop_delay=0, settle=0
        )
        outcomes.append(failed)
    bench.gather_error = set()
    bench.write_error = set()
    assert any(outcomes) and not all(outcomes)
