"""Constrained-random traffic on both ports with errors, enable changes, maintenance and resets."""

import os
import random
from collections import Counter

import cocotb
from cocotb.triggers import Event

import cover_points
from coo_model import FailingWritebackLine
from coo_model.axi import FIXED, FULL_BEAT_SIZE, INCR, RESERVED, WRAP, Burst, beat_halves, lane_strobes, supported
from coo_model.llc import full_line_write
from coo_model.registers import (ALLOC_EN, COMP_EN, COMPACT_EN, ERR_COUNT_MAX, ERR_COUNT_SHIFT, ERR_TYPE_WRITEBACK,
                                 ERR_VALID, FILL_ERR, OFFSET, WB_ERR)
from llc_env import LlcEnv
from traffic import (DECERR_FLAG, ERROR_BASE, WRITEBACK_ERROR_BASE, address, compressible_line, mixed_line,
                     random_line, random_read_shape)

# Seeds and request counts of a run. CI uses the defaults of suite.mk.
SEEDS = [int(text, 0) for text in os.environ.get("COO_RANDOM_SEEDS", "1").split()]
REQUESTS = int(os.environ.get("COO_RANDOM_REQUESTS", "3000"))
PHASES = 3


# FOOTPRINTS
class Footprint:
    """Lines a seed works on: normal lines, lines whose fills fail and lines whose write-backs fail."""

    def __init__(self, rng, wide):
        self.wide = wide
        if wide:
            # Many sets and tags force super-block evictions, line evictions and compaction.
            self.sets = rng.sample(range(1024), 10)
            self.sets += [(self.sets[0] + 64) % 1024, (self.sets[1] + rng.randrange(1, 16)) % 1024]
            tags = rng.sample(range(1, 1 << 12), 20)
            self.identifiers = rng.sample(range(256), 48)
            self.normal = [address(tag, set_index, line) for set_index in self.sets for tag in tags
                           for line in range(4)]
        else:
            # Three sets that share sub-arrays, ten super-blocks for eight ways, and few IDs.
            base = rng.randrange(1024)
            self.sets = [base, (base + rng.randrange(1, 16)) % 1024, (base + 64) % 1024]
            tags = rng.sample(range(1, 1 << 12), 10)
            self.identifiers = rng.sample(range(256), rng.choice((1, 2, 3)))
            self.normal = [address(tag, set_index, line) for set_index in self.sets for tag in tags
                           for line in range(4) if rng.random() < 0.75]
        error_tags = rng.sample(range(1, 1 << 12), 4)
        self.fill_fail = [ERROR_BASE | (DECERR_FLAG if index % 2 else 0) | address(tag, set_index, line)
                          for index, tag in enumerate(error_tags[:2]) for set_index in self.sets[:3]
                          for line in (0, 3)]
        self.writeback_fail = [WRITEBACK_ERROR_BASE | (DECERR_FLAG if index % 2 else 0)
                               | address(tag, set_index, line)
                               for index, tag in enumerate(error_tags[2:]) for set_index in self.sets[:3]
                               for line in (1, 2)]
        self.hot = self.normal

    def shift_hot(self, rng):
        """Move the wide footprint's working set, so that misses and hits stay mixed."""
        if self.wide:
            self.hot = rng.sample(self.normal, 160)


# REQUEST SHAPES
def unsupported_shape(rng, line):
    """(addr, len, size, burst) of a request the slice must answer with SLVERR."""
    choice = rng.randrange(6)
    if choice == 0:
        return line + 32 * rng.randrange(2), rng.randrange(2), FULL_BEAT_SIZE, FIXED
    if choice == 1:
        return line, rng.randrange(2), FULL_BEAT_SIZE, RESERVED
    if choice == 2:
        # Long bursts start on a 512-byte boundary, so that none crosses 4 KiB.
        burst = rng.choice((INCR, WRAP))
        length = rng.choice((3, 7, 15)) if burst == WRAP else rng.randrange(2, 16)
        return line & ~0x1FF, length, FULL_BEAT_SIZE, burst
    if choice == 3:
        return line + 32 + rng.randrange(32), 1, FULL_BEAT_SIZE, INCR
    if choice == 4:
        return line + rng.choice([offset for offset in range(64) if offset % 32]), 1, FULL_BEAT_SIZE, WRAP
    size = rng.randrange(FULL_BEAT_SIZE)
    return line + rng.randrange(64) // (1 << size) * (1 << size), rng.choice((1, 3)), size, rng.choice((INCR, WRAP))


def beat_strobes(rng, request, beat, density):
    legal = lane_strobes(request, beat)
    if density >= 1:
        return legal
    return sum(1 << lane for lane in range(32) if legal >> lane & 1 and rng.random() < density)


def write_beats(rng, request, contents, density):
    """(data, strobes) per beat. Data come from one line of the given contents, in burst order."""
    if not supported(request):
        return [(rng.getrandbits(256), rng.getrandbits(32)) for _ in range(request.beats)]
    data = contents(rng)
    return [(int.from_bytes(data[32 * half:32 * half + 32], "little"), beat_strobes(rng, request, beat, density))
            for beat, half in enumerate(beat_halves(request))]


# ONE RANDOM RUN
class RandomRun:
    def __init__(self, env, seed, wide, requests):
        self.env = env
        self.rng = random.Random(seed)
        self.seed = seed
        # The environment's own generator draws the pauses and the AXI side fields. It is seeded from
        # the run's seed, so that a seed gives the same stimulus whether it runs alone or after others.
        env.rng.seed(self.rng.getrandbits(64))
        self.requests = requests
        self.footprint = Footprint(self.rng, wide)
        self.failing_writeback = set(self.footprint.writeback_fail)
        self.lossy = {}  # line -> FailingWritebackLine since the last reset
        self.issued = []
        self.checked = 0
        self.stop_control = Event()
        self.stop_traffic = Event()
        self.resets = 0
        env.on_handshake = self.handshake
        for line in self.footprint.normal + self.footprint.writeback_fail:
            env.preload(line, mixed_line(self.rng))

    # LINES WHOSE WRITE-BACKS FAIL
    def handshake(self, transaction):
        line = transaction.request.line
        if line not in self.failing_writeback or not supported(transaction.request):
            return
        record = self.lossy.get(line)
        if record is None:
            record = self.lossy[line] = FailingWritebackLine(line, self.env.memory_line(line))
        if transaction.kind == "read":
            # The line may have lost its dirty data, so the data are checked against every outcome later.
            transaction.expected = [(None, resp) for _, resp in transaction.expected]
            transaction.lossy = (record, len(record.writes))
        else:
            record.write(transaction.request, transaction.beats)

    def check_lossy(self):
        """Check the reads of lines whose write-backs fail, before a reset forgets the losses."""
        losses = self.env.downstream.writeback_errors
        for transaction in self.issued:
            lossy = getattr(transaction, "lossy", None)
            if lossy is None or not transaction.done or transaction.dropped:
                continue
            transaction.lossy = None
            record, count = lossy
            lost = any(line == record.addr and cycle <= transaction.done_cycle for cycle, line in losses)
            if record.read_matches(transaction.request, transaction.data, count, lost) is None:
                self.env.error(f"{transaction.describe()} returned {[f'{value:064x}' for value in transaction.data]},"
                               f" which is not memory's data with a suffix of the {count} writes before it"
                               f" ({'a write-back had failed' if lost else 'no write-back had failed'})")

    def check_fills(self):
        for cycle, line in self.env.downstream.fill_overlaps:
            self.env.error(f"cycle {cycle}: a second fill of {line:#x} was issued while the first was open")

    # REQUESTS
    def request(self):
        env, rng, footprint = self.env, self.rng, self.footprint
        identifier = rng.choice(footprint.identifiers)
        lock = int(rng.random() < 0.1)
        pick = rng.random()
        if pick < 0.05:
            line = rng.choice(footprint.fill_fail)
        elif pick < 0.10:
            line = rng.choice(footprint.writeback_fail)
        else:
            line = rng.choice(footprint.hot)
        write = rng.random() < 0.45

        if rng.random() < 0.04:
            request = Burst(*unsupported_shape(rng, line))
        elif write and rng.random() < 0.4 and line not in footprint.fill_fail:
            request = Burst(line + 32 * rng.randrange(2), 1, FULL_BEAT_SIZE, rng.choice((INCR, WRAP)))
            if request.burst == INCR:
                request = Burst(line, 1, FULL_BEAT_SIZE, INCR)
        else:
            request = Burst(*random_read_shape(rng, line))

        if not write:
            return env.read(request.addr, identifier, length=request.len, size=request.size, burst=request.burst,
                            lock=lock)
        full = request.len == 1 and supported(request) and line not in footprint.fill_fail
        contents = rng.choice((mixed_line, compressible_line, random_line))
        beats = write_beats(rng, request, contents, 1.0 if full else rng.choice((0.2, 0.7, 1.0)))
        if line in footprint.fill_fail and supported(request) and full_line_write(request, [s for _, s in beats]):
            # A full-line write to a line whose fill fails is not modeled, so one lane is left out.
            data, strobes = beats[0]
            beats[0] = (data, strobes & (strobes - 1))
        return env.write(request.addr, beats, identifier, length=request.len, size=request.size,
                         burst=request.burst, lock=lock)

    async def traffic(self, count, window):
        for index in range(count):
            while len(self.env.upstream.pending) >= window and not self.stop_traffic.is_set():
                await self.env.cycles(1)
            if self.stop_traffic.is_set():
                return
            if index % 500 == 0:
                self.footprint.shift_hot(self.rng)
            self.issued.append(self.request())
            if self.rng.random() < 0.02:
                await self.env.cycles(self.rng.randrange(1, 40))

    # BACK-PRESSURE, ENABLES AND MAINTENANCE
    def random_pauses(self):
        rng = self.rng
        self.env.set_upstream_pauses(rng.choice((0.0, 0.1, 0.3, 0.5)), rng.choice((1, 4, 12)))
        self.env.set_downstream_pauses(rng.choice((0.0, 0.1, 0.3, 0.6)), rng.choice((1, 6, 20)))

    async def pause_control(self, count):
        """Wait up to count cycles, less when the control is told to stop. True when it was."""
        for _ in range(count):
            if self.stop_control.is_set():
                return True
            await self.env.cycles(1)
        return self.stop_control.is_set()

    async def control(self):
        env, rng = self.env, self.rng
        while not await self.pause_control(rng.randrange(80, 500)):
            action = rng.random()
            if action < 0.35:
                value = rng.choice((ALLOC_EN | COMP_EN | COMPACT_EN, rng.randrange(8)))
                env.log.info("seed %d: CTRL %#x in cycle %d", self.seed, value, env.cycle)
                await env.set_ctrl(value)
            elif action < 0.65:
                set_index = rng.choice(self.footprint.sets)
                way = rng.randrange(8)
                flush = rng.random() < 0.5
                waited = await env.maint(set_index, way, flush, limit=30000)
                env.log.info("seed %d: %s of set %d way %d took %d cycles", self.seed,
                             "flush" if flush else "clean", set_index, way, waited)
            elif action < 0.85:
                self.random_pauses()
            else:
                # Hold whole downstream channels, so that fills, write-backs and W lines pile up.
                held = rng.sample(["aw", "w", "b", "ar", "r"], rng.randrange(1, 4))
                env.hold_downstream(held)
                await self.pause_control(rng.randrange(100, 900))
                env.hold_downstream(held, held=False)
                self.random_pauses()

    async def phase(self, count, reset=False):
        self.stop_control.clear()
        self.stop_traffic.clear()
        self.random_pauses()
        control = cocotb.start_soon(self.control())
        traffic = cocotb.start_soon(self.traffic(count, self.rng.choice((16, 48, 80))))
        if reset:
            # The reset falls inside the phase's traffic, with requests open on both ports.
            await self.env.cycles(self.rng.randrange(count // 4, count + 1))
            self.stop_control.set()
            await control
            self.stop_traffic.set()
        await traffic
        self.stop_control.set()
        await control
        if reset:
            await self.reset_under_traffic()

    # RESET UNDER TRAFFIC
    async def reset_under_traffic(self):
        env, rng = self.env, self.rng
        env.log.info("seed %d: reset with %d requests and %d write-backs open", self.seed,
                     len(env.upstream.pending), len(env.downstream.writebacks))
        self.check_lossy()
        self.check_fills()
        env.set_upstream_pauses(0.0)
        await env.reset(wait_ready=False)
        self.resets += 1
        self.lossy.clear()
        # A read, a write and an APB access wait for the first cycle they can be accepted.
        read = env.read(rng.choice(self.footprint.normal), rng.choice(self.footprint.identifiers))
        write = env.write_line(rng.choice(self.footprint.normal), mixed_line(rng),
                               rng.choice(self.footprint.identifiers))
        self.issued += [read, write]
        prdata, pslverr, waited = await env.apb_access(False, OFFSET["CTRL"])
        if (prdata, pslverr, waited) != (ALLOC_EN | COMP_EN | COMPACT_EN, 0, 1):
            env.error(f"CTRL read in the first cycle after reset gave {prdata}, PSLVERR {pslverr},"
                      f" {waited} access cycles")
        await env.wait_ready()
        await env.wait([read, write])
        if read.handshake_cycle != env.ar_ready_cycle or write.handshake_cycle != env.aw_ready_cycle:
            env.error(f"requests waiting at reset were accepted in cycles {read.handshake_cycle} and"
                      f" {write.handshake_cycle}, READY rose in {env.ar_ready_cycle} and {env.aw_ready_cycle}")
        await self.enable_irq()

    async def enable_irq(self):
        self.irq_enable = self.rng.randrange(4)
        await self.env.reg_write("IRQ_ENABLE", self.irq_enable)

    # END OF A RUN
    async def check_error_log(self):
        env = self.env
        fills = [(last, 0, line) for _, last, line in env.downstream.fill_errors]
        writebacks = [(cycle, 1, line) for cycle, line in env.downstream.writeback_errors]
        events = sorted(fills + writebacks)
        status = await env.reg_read("IRQ_STATUS")
        info = await env.reg_read("ERR_INFO")
        low = await env.reg_read("ERR_ADDR_LO")
        high = await env.reg_read("ERR_ADDR_HI")
        expected_status = (FILL_ERR if fills else 0) | (WB_ERR if writebacks else 0)
        if status != expected_status:
            env.error(f"IRQ_STATUS {status:#x} after {len(fills)} fill and {len(writebacks)} write-back errors")
        count = info >> ERR_COUNT_SHIFT & 0xFF
        if count != min(len(events), ERR_COUNT_MAX) or bool(info & ERR_VALID) != bool(events):
            env.error(f"ERR_INFO {info:#x} after {len(events)} errors")
        if len(events) > 1 and events[1][0] - events[0][0] > 2 or len(events) == 1:
            _, kind, line = events[0]
            logged = high << 32 | low
            if logged != line or bool(info & ERR_TYPE_WRITEBACK) != bool(kind):
                env.error(f"error log holds {logged:#x} type {int(bool(info & ERR_TYPE_WRITEBACK))}, the first"
                          f" error was {line:#x} type {kind}")
        irq = int(self.env.dut.irq.value)
        if irq != int(bool(status & self.irq_enable)):
            env.error(f"irq {irq} with IRQ_STATUS {status:#x} and IRQ_ENABLE {self.irq_enable:#x}")
        return len(fills), len(writebacks)

    async def finish(self):
        env, footprint = self.env, self.footprint
        env.set_upstream_pauses(0.0)
        env.set_downstream_pauses(0.0)
        await env.drain()
        await env.set_ctrl(ALLOC_EN | COMP_EN | COMPACT_EN)
        lines = footprint.normal + footprint.writeback_fail + footprint.fill_fail[:2]
        transactions = [env.read(line, self.rng.choice(footprint.identifiers)) for line in lines]
        self.issued += transactions
        await env.wait(transactions)

        # Flushing every way writes every dirty line back, so memory must then hold the model's data.
        await env.cycles(300)
        for set_index in footprint.sets:
            await env.maint_set(set_index, True, limit=30000)
        env.model.forget_residency()
        # Only the footprint's sets were used since the last reset, so the slice is then empty. A read is
        # answered from its fill before the line is stored, so a line of the read-back can still be stored
        # after its way was flushed, and a second pass removes it.
        lines_left = await env.reg_read("CNT_LINES")
        if lines_left:
            env.log.info("seed %d: %d lines stored after the first flush of every set", self.seed, lines_left)
            for set_index in footprint.sets:
                await env.maint_set(set_index, True, limit=30000)
            lines_left = await env.reg_read("CNT_LINES")
        segments_left = await env.reg_read("CNT_SEGS")
        if lines_left or segments_left:
            env.error(f"CNT_LINES {lines_left} and CNT_SEGS {segments_left} after flushing every set in use twice")
        stale = [line for line in footprint.normal if env.memory_line(line) != env.model.line(line)]
        for line in stale[:8]:
            env.error(f"after flushing every set, memory holds {env.memory_line(line).hex()} at {line:#x},"
                      f" expected {env.model.line(line).hex()}")
        self.check_lossy()
        self.check_fills()
        fill_errors, writeback_errors = await self.check_error_log()
        env.check()

        answered = [t for t in self.issued if t.done]
        responses = Counter(resp for t in answered for resp in t.resp[-1:])
        env.log.info("seed %d: %d requests answered and checked (%d read-backs), %d dropped by %d resets,"
                     " responses %s, %d fill errors and %d write-back errors since the last reset,"
                     " %d fills and %d write-backs at most outstanding", self.seed, len(answered), len(transactions),
                     sum(t.dropped for t in self.issued), self.resets, dict(sorted(responses.items())), fill_errors,
                     writeback_errors, env.downstream.max_fills, env.downstream.max_writebacks)
        return len(answered)

    async def run(self):
        await self.enable_irq()
        for index in range(PHASES):
            await self.phase(self.requests // PHASES, reset=index == 1)
        return await self.finish()


async def random_seeds(dut, wide):
    env = await LlcEnv.create(dut, watchdog=8000)
    total = 0
    test = "test_random_wide" if wide else "test_random_small"
    for seed in SEEDS:
        await env.reset()
        env.model.forget_residency()
        try:
            total += await RandomRun(env, seed, wide, REQUESTS).run()
        except BaseException:
            env.log.error("seed %d failed, to run it alone: make test-top_random RANDOM_SEEDS=%d RANDOM_REQUESTS=%d"
                          " TEST_FILTER=%s", seed, seed, REQUESTS, test)
            raise
    env.result(f"random_{'wide' if wide else 'small'}_requests", total, "requests")
    cover_points.export()


@cocotb.test()
async def test_random_small(dut):
    await random_seeds(dut, wide=False)


@cocotb.test()
async def test_random_wide(dut):
    await random_seeds(dut, wide=True)
