"""Unit tests of the decompressor: model payloads, crafted payloads and RTL round trips."""

import collections
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from coo_model import compression as model
import line_cases

LATENCY = 2
DST_R, DST_MERGE, DST_WB = 1, 2, 3
DESTINATIONS = (DST_R, DST_MERGE, DST_WB)
TAG_IDS = 64
SEGMENT_BITS = 128


def crafted_payload(rng, size):
    """A legal payload of the size with random fields, including masks the compressor never makes."""
    if size == 0:
        return 0
    if size == 1:
        return rng.getrandbits(64)
    if size == 4:
        return rng.getrandbits(4 * SEGMENT_BITS)
    names = [name for name, fields in model.BASE_DELTA.items() if fields[0] == size]
    name = rng.choice(names)
    _, header, k, d = model.BASE_DELTA[name]
    n = model.LINE_BYTES // k
    mask_low, base_low, code_low, _ = model.field_layout(name)
    style = rng.randrange(4)
    mask = rng.getrandbits(n) if style else rng.choice([0, (1 << n) - 1])
    base = rng.getrandbits(8 * k)
    if style == 1:
        # Base low bits at the carry and borrow edges
        base = (base >> (8 * d) << (8 * d)) | rng.choice([0, (1 << (8 * d)) - 1, 1 << (8 * d - 1)])
    if style == 2:
        base = rng.choice([0, (1 << (8 * k)) - 1, 1 << (8 * k - 1), (1 << (8 * k - 1)) - 1])
    codes = 0
    for i in range(n):
        code = rng.getrandbits(8 * d) if rng.random() < 0.6 else rng.choice(
            [0, 1, (1 << (8 * d)) - 1, 1 << (8 * d - 1), (1 << (8 * d - 1)) - 1]
        )
        codes |= code << (8 * d * i)
    return header | (mask << mask_low) | (base << base_low) | (codes << code_low)


class Bench:
    """Drives read returns and the round-trip compressor, and checks both decompressor outputs."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.full_due = {}  # cycle -> (line, dst, dst_idx, label)
        self.checked = collections.Counter()
        self.both_valid = 0
        self.comp_due = {}  # cycle -> (line, dst, dst_idx) of a line inside the compressor

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        dut.rst_n.value = 0
        dut.ret_valid.value = 0
        dut.ret_data.value = 0
        dut.ret_size.value = 0
        dut.ret_dst.value = 0
        dut.ret_dst_idx.value = 0
        dut.comp_en.value = 1
        dut.comp_valid.value = 0
        dut.comp_data.value = 0
        dut.comp_dst.value = 0
        dut.comp_dst_idx.value = 0
        for _ in range(4):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    def check_full(self):
        dut = self.dut
        due = self.full_due.pop(self.cycle, None)
        valid = int(dut.full_valid.value)
        if due is None:
            assert valid == 0, f"cycle {self.cycle}: full path valid with no return {LATENCY} cycles earlier"
            return False
        line, dst, dst_idx, label = due
        assert valid == 1, f"cycle {self.cycle}: no full-path line {LATENCY} cycles after the return ({label})"
        got = dut.full_data.value.to_unsigned().to_bytes(model.LINE_BYTES, "little")
        assert got == line, f"cycle {self.cycle} ({label}): full path gave {got.hex()}, expected {line.hex()}"
        assert dut.full_dst.value.to_unsigned() == dst, f"cycle {self.cycle}: full-path dst changed"
        assert dut.full_dst_idx.value.to_unsigned() == dst_idx, f"cycle {self.cycle}: full-path dst_idx changed"
        self.checked["full"] += 1
        return True

    def drive_return(self, item):
        dut = self.dut
        dut.ret_valid.value = int(item is not None)
        if item is None:
            return
        size, payload, dst, dst_idx, _, _ = item
        dut.ret_data.value = payload
        dut.ret_size.value = size
        dut.ret_dst.value = dst
        dut.ret_dst_idx.value = dst_idx

    def check_return(self, item):
        """Check the bypass in this cycle and book the full-path result."""
        dut = self.dut
        bypass = item is not None and item[0] == model.RAW_SIZE and item[2] == DST_R
        assert int(dut.byp_valid.value) == int(bypass), f"cycle {self.cycle}: bypass valid {int(dut.byp_valid.value)}"
        if item is None:
            return False
        size, payload, dst, dst_idx, line, label = item
        if bypass:
            got = dut.byp_data.value.to_unsigned().to_bytes(model.LINE_BYTES, "little")
            assert got == line, f"cycle {self.cycle} ({label}): bypass gave {got.hex()}, expected {line.hex()}"
            assert dut.byp_dst.value.to_unsigned() == dst
            assert dut.byp_dst_idx.value.to_unsigned() == dst_idx
            self.checked["bypass"] += 1
        else:
            self.full_due[self.cycle + LATENCY] = (line, dst, dst_idx, label)
        return bypass

    async def play(self, items, tail=LATENCY + 2):
        """One read return per cycle: (size, payload, dst, dst_idx, line, label) or None."""
        for item in items + [None] * tail:
            await FallingEdge(self.dut.clk)
            full = self.check_full()
            self.drive_return(item)
            await ReadOnly()
            bypass = self.check_return(item)
            self.both_valid += int(full and bypass)
            self.cycle += 1
        assert not self.full_due, "full-path lines still due at the end"

    def report(self):
        self.dut._log.info("checked %s, bypass and full path together in %d cycles", dict(self.checked), self.both_valid)


def model_return(rng, line, label, enabled=True, dst=None):
    size, payload = model.compress(line, enabled)
    expected = model.decompress(size, payload)
    assert expected == line, f"model round trip fails on {label}"
    dst = rng.choice(DESTINATIONS) if dst is None else dst
    return size, payload, dst, rng.randrange(TAG_IDS), expected, label


@cocotb.test()
async def model_payloads_back_to_back(dut):
    """Every directed line, compressed by the model, returned on consecutive cycles."""
    rng = random.Random(21)
    bench = Bench(dut)
    await bench.start()
    items = [model_return(rng, line, label) for label, line in line_cases.directed_cases(rng)]
    sizes = collections.Counter(item[0] for item in items)
    await bench.play(items)
    bench.report()
    assert set(sizes) == set(range(model.RAW_SIZE + 1)), f"sizes seen {dict(sizes)}"
    assert bench.both_valid > 0


@cocotb.test()
async def raw_lines_every_destination(dut):
    """Raw lines bypass only towards an R slot and take the full path to merge and write-back."""
    rng = random.Random(22)
    bench = Bench(dut)
    await bench.start()
    items = []
    for i, (label, line) in enumerate(line_cases.directed_cases(rng)):
        items.append(model_return(rng, line, label, enabled=False, dst=DESTINATIONS[i % 3]))
    await bench.play(items)
    bench.report()
    assert bench.checked["bypass"] > 0 and bench.checked["full"] > 0


@cocotb.test()
async def crafted_payloads(dut):
    """Random legal payloads of every size, decoded against the model."""
    rng = random.Random(23)
    bench = Bench(dut)
    await bench.start()
    items = []
    for i in range(3000):
        size = rng.randrange(model.RAW_SIZE + 1)
        payload = crafted_payload(rng, size)
        line = model.decompress(size, payload)
        dst = rng.choice(DESTINATIONS)
        item = (size, payload, dst, rng.randrange(TAG_IDS), line, f"crafted {i} size {size}")
        items.append(item if rng.random() < 0.85 else None)
    await bench.play(items)
    bench.report()


def carry_run_payload(rng, name, run, ones):
    """A payload whose base high part ends in a run of ones or zeros, with codes that add and take one."""
    size, header, k, d = model.BASE_DELTA[name]
    n = model.LINE_BYTES // k
    code_bits = 8 * d
    high_bits = 8 * (k - d)
    mask_low, base_low, code_low, _ = model.field_layout(name)
    # Above the break the bits are random or copy the run, so every window of the carry masks is met.
    above = rng.choice([rng.getrandbits(high_bits), -1 if ones else 0])
    if ones:
        high = (above << run | ((1 << run) - 1)) & ~(1 << run)
    else:
        high = (above << run) | (1 << run)
    high &= (1 << high_bits) - 1
    # A low base of all ones carries on +1 and a low base of zero borrows on -1.
    base_low_value = (1 << code_bits) - 1 if ones else 0
    base = high << code_bits | base_low_value
    codes = 0
    for i in range(n):
        code = rng.choice([1, (1 << code_bits) - 1, 0, rng.getrandbits(code_bits)])
        codes |= code << (code_bits * i)
    mask = (1 << n) - 1 if rng.random() < 0.8 else rng.getrandbits(n)
    return size, header | (mask << mask_low) | (base << base_low) | (codes << code_low)


@cocotb.test()
async def base_carry_runs(dut):
    """Base high parts ending in every run length of ones and of zeros, stepped up and down by one."""
    rng = random.Random(27)
    bench = Bench(dut)
    await bench.start()
    items = []
    for name, (_, _, k, d) in model.BASE_DELTA.items():
        for run in range(8 * (k - d) + 1):
            for ones in (True, False):
                size, payload = carry_run_payload(rng, name, run, ones)
                line = model.decompress(size, payload)
                label = f"{name} run {run} of {'ones' if ones else 'zeros'}"
                items.append((size, payload, rng.choice(DESTINATIONS), rng.randrange(TAG_IDS), line, label))
    await bench.play(items)
    bench.report()
    assert bench.checked["full"] == len(items)


@cocotb.test()
async def bypass_beside_full_path(dut):
    """A compressed return followed two cycles later by a raw read hit, so both outputs fire together."""
    rng = random.Random(24)
    bench = Bench(dut)
    await bench.start()
    items = []
    for _ in range(200):
        line = line_cases.random_line(rng)
        compressed = model_return(rng, line, "compressed")
        if compressed[0] == model.RAW_SIZE:
            compressed = model_return(rng, line, "raw to merge", dst=DST_MERGE)
        raw = model_return(rng, line_cases.random_line(rng), "raw hit", enabled=False, dst=DST_R)
        items += [compressed, None, raw]
    await bench.play(items)
    bench.report()
    assert bench.both_valid == 200


@cocotb.test()
async def rtl_round_trip(dut):
    """Lines through the RTL compressor and straight into the decompressor give the lines back."""
    rng = random.Random(25)
    bench = Bench(dut)
    await bench.start()
    cases = line_cases.directed_cases(rng) + [(f"random {i}", line_cases.random_line(rng)) for i in range(1500)]
    pending = list(cases)
    in_compressor = {}  # cycle the result leaves the compressor -> (line, enabled, dst, dst_idx, label)
    sizes = collections.Counter()
    while pending or in_compressor or bench.full_due:
        await FallingEdge(dut.clk)
        full = bench.check_full()

        # Compressor result of two cycles ago becomes this cycle's read return.
        item = None
        source = in_compressor.pop(bench.cycle, None)
        if source is not None:
            line, enabled, dst, dst_idx, label = source
            assert int(dut.comp_out_valid.value) == 1, f"cycle {bench.cycle}: compressor result missing"
            size = dut.comp_out_size.value.to_unsigned()
            payload = dut.comp_out_payload.value.to_unsigned()
            assert (size, payload) == model.compress(line, enabled), f"{label}: compressor differs from the model"
            sizes[size] += 1
            item = (size, payload, dst, dst_idx, line, label)
        bench.drive_return(item)

        offer = pending and rng.random() < 0.9
        dut.comp_valid.value = int(bool(offer))
        if offer:
            label, line = pending.pop(0)
            enabled = rng.random() < 0.9
            dut.comp_en.value = int(enabled)
            dut.comp_data.value = int.from_bytes(line, "little")
            in_compressor[bench.cycle + LATENCY] = (line, enabled, rng.choice(DESTINATIONS), rng.randrange(TAG_IDS), label)

        await ReadOnly()
        bypass = bench.check_return(item)
        bench.both_valid += int(full and bypass)
        bench.cycle += 1
    bench.report()
    assert bench.checked["bypass"] + bench.checked["full"] == len(cases)
    assert set(sizes) == set(range(model.RAW_SIZE + 1)), f"sizes seen {dict(sizes)}"
    assert bench.both_valid > 0


@cocotb.test()
async def reset_drops_lines_in_flight(dut):
    """A reset in the middle of the full path leaves no stale valid behind."""
    rng = random.Random(26)
    bench = Bench(dut)
    await bench.start()
    for _ in range(2):
        await FallingEdge(dut.clk)
        bench.drive_return(model_return(rng, line_cases.random_line(rng), "before reset", dst=DST_MERGE))
    await FallingEdge(dut.clk)
    dut.ret_valid.value = 0
    dut.rst_n.value = 0
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    for _ in range(4):
        await FallingEdge(dut.clk)
        assert int(dut.full_valid.value) == 0, "full path valid after reset"
