"""Unit tests of the shared compressor and its arbiter against the reference model."""

import collections
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from coo_model import compression as model
import line_cases

LATENCY = 2
PORTS = ("merge", "write", "fill")
DST_CODE = {"write": 0, "merge": 1, "fill": 2}  # CDST_WRITE, CDST_COMMIT, CDST_FILL
TAG_IDS = 64


class Bench:
    """Drives the three requesters and checks every result against the model."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.expected = {}  # cycle -> (size, payload, dst, dst_idx, label)
        self.checked = 0
        self.encodings = collections.Counter()
        self.last_shared = None  # write or fill, whichever the arbiter served last

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start())
        self.dut.rst_n.value = 0
        self.dut.comp_en.value = 1
        for port in PORTS:
            getattr(self.dut, f"{port}_valid").value = 0
            getattr(self.dut, f"{port}_data").value = 0
            getattr(self.dut, f"{port}_dst").value = 0
            getattr(self.dut, f"{port}_dst_idx").value = 0
        for _ in range(4):
            await RisingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    def check_output(self):
        dut = self.dut
        due = self.expected.pop(self.cycle, None)
        valid = int(dut.out_valid.value)
        if due is None:
            assert valid == 0, f"cycle {self.cycle}: output valid with no input {LATENCY} cycles earlier"
            return
        size, payload, dst, dst_idx, label = due
        assert valid == 1, f"cycle {self.cycle}: no output {LATENCY} cycles after the input ({label})"
        got_size = dut.out_size.value.to_unsigned()
        got_payload = dut.out_payload.value.to_unsigned()
        assert got_size == size, f"cycle {self.cycle} ({label}): size {got_size}, model {size}"
        assert got_payload == payload, (
            f"cycle {self.cycle} ({label}): payload {got_payload:#x}, model {payload:#x}"
        )
        assert dut.out_dst.value.to_unsigned() == dst, f"cycle {self.cycle}: dst changed"
        assert dut.out_dst_idx.value.to_unsigned() == dst_idx, f"cycle {self.cycle}: dst_idx changed"
        self.checked += 1

    async def run(self, schedule, comp_en_of=None, cycles_after=LATENCY + 2, noise=None):
        """Play a schedule: one dict per cycle of port -> (line, dst_idx, label).

        A write or fill item stays offered until the arbiter takes it, and the
        rest of that port's queue waits behind it. Merge items never wait.
        With a noise generator, an idle port drives random data and fields.
        """
        dut = self.dut
        queues = {port: collections.deque() for port in PORTS}
        offered = {port: None for port in PORTS}
        step = 0
        while step < len(schedule) or any(offered.values()) or any(queues.values()) or self.expected:
            await FallingEdge(dut.clk)
            self.check_output()

            if step < len(schedule):
                for port, item in schedule[step].items():
                    queues[port].append(item)
            step += 1

            for port in PORTS:
                if offered[port] is None and queues[port]:
                    offered[port] = queues[port].popleft()
            comp_en = 1 if comp_en_of is None else comp_en_of(self.cycle)
            dut.comp_en.value = comp_en
            for port in PORTS:
                item = offered[port]
                getattr(dut, f"{port}_valid").value = int(item is not None)
                if item is not None:
                    getattr(dut, f"{port}_data").value = int.from_bytes(item[0], "little")
                    getattr(dut, f"{port}_dst").value = DST_CODE[port]
                    getattr(dut, f"{port}_dst_idx").value = item[1]
                elif noise is not None:
                    getattr(dut, f"{port}_data").value = noise.getrandbits(512)
                    getattr(dut, f"{port}_dst").value = noise.randrange(4)
                    getattr(dut, f"{port}_dst_idx").value = noise.randrange(TAG_IDS)

            await ReadOnly()
            ready = {port: int(getattr(dut, f"{port}_ready").value) for port in PORTS}
            self.check_arbiter(offered, ready)
            granted = [port for port in PORTS if offered[port] is not None and ready[port]]
            if granted:
                port = granted[0]
                line, dst_idx, label = offered[port]
                size, payload = model.compress(line, enabled=bool(comp_en))
                self.encodings[model.encoding_name(line, bool(comp_en))] += 1
                self.expected[self.cycle + LATENCY] = (size, payload, DST_CODE[port], dst_idx, label)
                offered[port] = None
            self.cycle += 1
        for _ in range(cycles_after):
            await FallingEdge(dut.clk)
            self.check_output()
            self.cycle += 1

    def check_arbiter(self, offered, ready):
        valid = {port: offered[port] is not None for port in PORTS}
        assert ready["merge"] == 1, f"cycle {self.cycle}: merge not ready"
        grants = [port for port in PORTS if valid[port] and ready[port]]
        assert len(grants) == int(any(valid.values())), (
            f"cycle {self.cycle}: valid {valid}, ready {ready}, expected exactly one grant"
        )
        if valid["merge"]:
            assert grants == ["merge"], f"cycle {self.cycle}: merge must win, granted {grants}"
            return
        if valid["write"] and valid["fill"] and self.last_shared is not None:
            assert grants[0] != self.last_shared, (
                f"cycle {self.cycle}: {grants[0]} served twice in a row while the other waited"
            )
        if grants:
            self.last_shared = grants[0]

    def report(self):
        self.dut._log.info("checked %d results, encodings %s", self.checked, dict(self.encodings))


def merge_schedule(cases, rng):
    return [{"merge": (line, rng.randrange(TAG_IDS), label)} for label, line in cases]


@cocotb.test()
async def every_class_back_to_back(dut):
    """Directed lines of every class on consecutive cycles."""
    rng = random.Random(11)
    bench = Bench(dut)
    await bench.start()
    cases = line_cases.directed_cases(rng)
    await bench.run(merge_schedule(cases, rng))
    bench.report()
    missing = set(model.ORDER) - set(bench.encodings)
    assert not missing, f"encodings never chosen: {sorted(missing)}"
    assert bench.checked == len(cases)


@cocotb.test()
async def compression_disabled(dut):
    """With comp_en low every line is stored raw, zero lines included."""
    rng = random.Random(12)
    bench = Bench(dut)
    await bench.start()
    cases = line_cases.directed_cases(rng)
    await bench.run(merge_schedule(cases, rng), comp_en_of=lambda cycle: 0)
    bench.report()
    assert set(bench.encodings) == {"RAW"}
    assert bench.checked == len(cases)


@cocotb.test()
async def comp_en_per_line(dut):
    """comp_en is taken with the line it arrives with."""
    rng = random.Random(13)
    bench = Bench(dut)
    await bench.start()
    cases = [(f"random {i}", line_cases.random_line(rng)) for i in range(300)]
    toggles = [rng.random() < 0.5 for _ in range(2000)]
    await bench.run(merge_schedule(cases, rng), comp_en_of=lambda cycle: int(toggles[cycle % len(toggles)]))
    bench.report()
    assert bench.checked == len(cases)


@cocotb.test()
async def random_three_requesters(dut):
    """Random lines from all three requesters, with gaps, clashes and rotation."""
    rng = random.Random(14)
    bench = Bench(dut)
    await bench.start()
    schedule = []
    total = 0
    for step in range(1500):
        entry = {}
        for port, chance in (("merge", 0.3), ("write", 0.45), ("fill", 0.45)):
            if rng.random() < chance:
                entry[port] = (line_cases.random_line(rng), rng.randrange(TAG_IDS), f"{port} {step}")
                total += 1
        schedule.append(entry)
    await bench.run(schedule)
    bench.report()
    assert bench.checked == total
    missing = set(model.ORDER) - set(bench.encodings)
    assert not missing, f"encodings never chosen: {sorted(missing)}"


@cocotb.test()
async def request_taken_at_grant(dut):
    """The compressor registers the granted request, so a requester may change its lines after the grant."""
    rng = random.Random(16)
    noise = random.Random(17)
    bench = Bench(dut)
    await bench.start()
    schedule = []
    total = 0
    for step in range(800):
        entry = {}
        for port, chance in (("merge", 0.25), ("write", 0.35), ("fill", 0.35)):
            if rng.random() < chance:
                entry[port] = (line_cases.random_line(rng), rng.randrange(TAG_IDS), f"{port} {step}")
                total += 1
        schedule.append(entry)
    toggles = [rng.random() < 0.5 for _ in range(1000)]
    await bench.run(schedule, comp_en_of=lambda cycle: int(toggles[cycle % len(toggles)]), noise=noise)
    bench.report()
    assert bench.checked == total


@cocotb.test()
async def reset_drops_lines_in_flight(dut):
    """A reset in the middle of the pipeline leaves no stale valid behind."""
    rng = random.Random(15)
    bench = Bench(dut)
    await bench.start()
    for _ in range(2):
        await FallingEdge(dut.clk)
        dut.merge_valid.value = 1
        dut.merge_data.value = int.from_bytes(line_cases.random_line(rng), "little")
    await FallingEdge(dut.clk)
    dut.merge_valid.value = 0
    dut.rst_n.value = 0
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    for _ in range(4):
        await FallingEdge(dut.clk)
        assert int(dut.out_valid.value) == 0, "output valid after reset"
