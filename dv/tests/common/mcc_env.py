import copy
import logging
import os
import random
import sys
from collections import defaultdict, deque
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import Event, RisingEdge, Timer
from cocotbext.apb import ApbBus, ApbMaster
from cocotbext.axi import AxiBus, AxiRam

from coo_model import Scoreboard
from coo_model import mcc
from coo_model.axi import BEAT_BYTES, INCR, LINE_BYTES, OKAY, Burst, lane_strobes
from coo_model.llc import full_line_write
from coo_model.mcc import (CLASSES, CMD_FLUSH, CMD_FORMAT, COMP_EN, ENABLE, ENTRY_BYTES, ERR_VALID,
                           OFFSET, STATUS_BUSY, MccModel, class_register)

import mcc_cover
from llc_env import EnvBase, TestFailure, UpstreamAgent, pauses, sample

READY_LIMIT = 256  # cycles after reset with AXI READY low
FULL_STROBES = (1 << BEAT_BYTES) - 1
DOWNSTREAM_CHANNELS = ("aw", "w", "b", "ar", "r")

# DOWNSTREAM MEMORY MAP
# Every region has an upper address byte, so both halves of each base register are exercised.
MD_BASE = 0x80_1000_0000
FL_BASE = [0x40_2000_0000 + 0x10_0000 * cls for cls in range(CLASSES)]
BLOCK_BASE = [0x00_4000_0000 + 0x1000_0000 * cls for cls in range(CLASSES)]


def class_blocks(cls, count, first=0, base=None):
    """Block numbers of count blocks of the class, aligned to its size."""
    base = BLOCK_BASE if base is None else base
    return [(base[cls] >> 9) + ((first + index) << cls) for index in range(count)]



# ERROR INJECTION
@dataclass(eq=False)
class Fault:
    """Downstream beats in [low, high) of one direction answer SLVERR while armed."""
    direction: str  # "read" or "write"
    low: int
    high: int
    remaining: int = None  # failing beats left, None while armed without limit
    hits: list = field(default_factory=list)

    def matches(self, direction, addr):
        return direction == self.direction and self.low <= addr < self.high and self.remaining != 0


def failing(access, env, direction):
    async def checked(address, *args):
        for fault in env.faults:
            if fault.matches(direction, address):
                fault.hits.append((env.cycle, address))
                if fault.remaining is not None:
                    fault.remaining -= 1
                raise ValueError(f"injected {direction} error at {address:#x}")
        return await access(address, *args)

    return checked


# UPSTREAM AGENT
class McAgent(UpstreamAgent):
    def _finish(self, transaction, cycle):
        self.env.trace(cycle, transaction.request.line, f"done {transaction.describe()} resp {transaction.resp}")
        self.pending.discard(transaction)
        self.env.completed.append(transaction)
        mcc_cover.sample_transaction(transaction, getattr(transaction, "full", None))
        cause = getattr(transaction, "cause", None)
        if cause is not None and transaction.resp and transaction.resp[-1] != OKAY:
            mcc_cover.sample_error_response(transaction.kind, cause)
        if transaction.on_done is not None:
            transaction.on_done.set()


# DOWNSTREAM MONITOR
@dataclass(eq=False)
class DownBurst:
    kind: str  # "read" or "write"
    id: int
    addr: int
    beats: int
    region: tuple
    start: int  # handshake cycle
    strobes: list = field(default_factory=list)
    last: int = None  # cycle of the last R beat or of the B
    resp: list = field(default_factory=list)

    @property
    def end(self):
        return self.addr + BEAT_BYTES * self.beats

    def written(self):
        """Byte ranges the write strobes cover, beat by beat."""
        ranges = []
        for beat, strobe in enumerate(self.strobes):
            if strobe:
                ranges.append((self.addr + BEAT_BYTES * beat, strobe))
        return ranges


class DownstreamMonitor:
    """Forms, regions and the ordering rules of the downstream port."""

    def __init__(self, env):
        self.env = env
        dut = env.dut
        self.signal = {name[6:]: getattr(dut, name) for name in dir(dut) if name.startswith("m_axi_")}
        self.reset()

    def reset(self):
        self.reads = defaultdict(deque)  # arid -> bursts awaiting R
        self.writes = defaultdict(deque)  # awid -> bursts awaiting B
        self.w_order = deque()  # writes awaiting W beats, in AW order
        self.early_w = deque()  # (cycle, strobes, last) of W beats not yet matched to an AW
        self.history = []  # every completed burst
        self.md_fills = 0
        self.md_writebacks = 0
        self.spills = [0] * CLASSES
        self.refills = [0] * CLASSES
        self.block_overlaps = []
        self.busy_cycles = 0  # cycles with an R beat

    def region(self, addr):
        model = self.env.model
        if model.md_base <= addr < model.md_base + ENTRY_BYTES * model.page_count:
            return ("md", (addr - model.md_base) // ENTRY_BYTES)
        for cls in range(CLASSES):
            base = model.fl_base[cls]
            if base <= addr < base + mcc.WORD_BYTES * max(model.fl_cap[cls], 1):
                return ("fl", cls)
        unit = addr >> 9
        for cls in range(CLASSES):
            block = unit >> cls << cls
            if (block, cls) in self.env.universe:
                return ("block", block)
        return ("outside", None)

    def _open(self):
        return [burst for queue in (*self.reads.values(), *self.writes.values()) for burst in queue]

    def _check_form(self, cycle, kind, addr, length, size, burst, extra, region):
        env = self.env
        if addr is None or addr % BEAT_BYTES or size != 5 or burst != INCR or any(extra):
            env.error(f"cycle {cycle}: downstream {kind} at {addr}, size {size}, burst {burst},"
                      f" lock/cache/prot {extra}")
        beats = None if length is None else length + 1
        name = region[0]
        if name == "outside":
            env.error(f"cycle {cycle}: downstream {kind} at {addr:#x} lies outside the metadata table,"
                      f" the free lists and the blocks")
        elif name == "md" and (addr % ENTRY_BYTES or beats != 2):
            env.error(f"cycle {cycle}: metadata {kind} at {addr:#x} with {beats} beats")
        elif name == "fl" and beats != 1:
            env.error(f"cycle {cycle}: free-list {kind} at {addr:#x} with {beats} beats")
        elif name == "block" and not 1 <= (beats or 0) <= 3:
            env.error(f"cycle {cycle}: line {kind} at {addr:#x} with {beats} beats")

    def _overlap(self, cycle, new):
        env = self.env
        for other in self._open():
            if other.kind == new.kind and new.kind == "read":
                continue
            if other.addr >= new.end or new.addr >= other.end:
                continue
            if new.region[0] == "block" and other.region[0] == "block":
                self.block_overlaps.append((cycle, new.kind, new.addr, other.kind, other.addr))
                continue
            if new.kind == other.kind and new.region[0] != "md":
                continue
            what = "write-backs" if new.kind == other.kind else "a read and a write"
            env.error(f"cycle {cycle}: {what} of {new.addr:#x} ({new.region}) in flight together with"
                      f" {other.kind} of {other.addr:#x} from cycle {other.start}")
        if new.region[0] == "fl":
            for other in self._open():
                if other.region == new.region:
                    env.error(f"cycle {cycle}: a second transfer of free list {new.region[1]} while the"
                              f" {other.kind} from cycle {other.start} is in flight")
                    break

    def step(self, cycle):
        s = self.signal
        env = self.env

        if sample(s["rready"]) != 1 or sample(s["bready"]) != 1:
            env.error(f"cycle {cycle}: downstream RREADY or BREADY is not 1")

        # READ ADDRESS
        if sample(s["arvalid"]) and sample(s["arready"]):
            addr = sample(s["araddr"])
            region = self.region(addr or 0)
            length = sample(s["arlen"])
            self._check_form(cycle, "read", addr, length, sample(s["arsize"]), sample(s["arburst"]),
                             (sample(s["arlock"]), sample(s["arcache"]), sample(s["arprot"])), region)
            burst = DownBurst("read", sample(s["arid"]), addr or 0, (length or 0) + 1, region, cycle)
            self._overlap(cycle, burst)
            self.reads[burst.id].append(burst)
            if region[0] == "md":
                self.md_fills += 1
            elif region[0] == "fl":
                self.refills[region[1]] += 1
                mcc_cover.sample_free_list("refill", region[1])

        # WRITE ADDRESS
        if sample(s["awvalid"]) and sample(s["awready"]):
            addr = sample(s["awaddr"])
            region = self.region(addr or 0)
            length = sample(s["awlen"])
            self._check_form(cycle, "write", addr, length, sample(s["awsize"]), sample(s["awburst"]),
                             (sample(s["awlock"]), sample(s["awcache"]), sample(s["awprot"])), region)
            burst = DownBurst("write", sample(s["awid"]), addr or 0, (length or 0) + 1, region, cycle)
            self._overlap(cycle, burst)
            self.writes[burst.id].append(burst)
            self.w_order.append(burst)
            if region[0] == "md":
                self.md_writebacks += 1
            elif region[0] == "fl":
                self.spills[region[1]] += 1
                mcc_cover.sample_free_list("spill", region[1])

        # WRITE DATA
        # AXI lets W beats come ahead of their AW, so beats wait here until the burst they belong to is known.
        if sample(s["wvalid"]) and sample(s["wready"]):
            self.early_w.append((cycle, sample(s["wstrb"]), sample(s["wlast"])))
        while self.early_w and self.w_order:
            beat_cycle, strobe, last = self.early_w.popleft()
            burst = self.w_order[0]
            burst.strobes.append(strobe)
            final = len(burst.strobes) == burst.beats
            if bool(last) != final:
                env.error(f"cycle {beat_cycle}: downstream WLAST {last} on beat {len(burst.strobes) - 1} of"
                          f" {burst.beats} to {burst.addr:#x}")
            if burst.region[0] == "md" and strobe != FULL_STROBES:
                env.error(f"cycle {beat_cycle}: metadata write to {burst.addr:#x} with WSTRB {strobe:#x}")
            if burst.region[0] == "block" and any((strobe >> (16 * half) & 0xFFFF) not in (0, 0xFFFF)
                                                  for half in (0, 1)):
                env.error(f"cycle {beat_cycle}: line write to {burst.addr:#x} with WSTRB {strobe:#x},"
                          f" not whole segments")
            if final:
                self.w_order.popleft()

        # RESPONSES
        if sample(s["rvalid"]) and sample(s["rready"]):
            self.busy_cycles += 1
            rid = sample(s["rid"])
            if not self.reads[rid]:
                env.error(f"cycle {cycle}: downstream R with ID {rid} and no read outstanding")
            else:
                burst = self.reads[rid][0]
                burst.resp.append(sample(s["rresp"]))
                if sample(s["rlast"]):
                    burst.last = cycle
                    self.history.append(self.reads[rid].popleft())

        if sample(s["bvalid"]) and sample(s["bready"]):
            bid = sample(s["bid"])
            if not self.writes[bid]:
                env.error(f"cycle {cycle}: downstream B with ID {bid} and no write outstanding")
            else:
                burst = self.writes[bid].popleft()
                burst.resp.append(sample(s["bresp"]))
                burst.last = cycle
                self.history.append(burst)

    def outstanding(self):
        return len(self._open())


# ENVIRONMENT
class MccEnv(EnvBase):
    # A netlist has no hierarchy to probe, so its environment sets this to False.
    probes_internal = True

    def __init__(self, dut, seed=None, watchdog=6000):
        self.dut = dut
        self.log = logging.getLogger("cocotb.tb")
        self.seed = cocotb.RANDOM_SEED if seed is None else seed
        self.rng = random.Random(self.seed)
        self.watchdog = watchdog
        self.cycle = 0
        self.reset_edges = 0
        self.ready_cycle = None
        self.reset_release_cycle = None
        self.errors = []
        self.watchdog_fired = False
        self.completed = []
        self.universe = set()
        self.faults = []
        self.pending_writes = deque()  # (offset, value) of CMD and CTRL writes still on their way
        self.flushed = None  # free lists as memory held them at the last image check
        self.config = None
        self.md_base = MD_BASE  # downstream regions that setup programs, which a test may move
        self.fl_base = list(FL_BASE)
        self.block_base = list(BLOCK_BASE)
        self.checked_pages = None  # pages the image check walks besides those the model holds, None for all
        self.traced = {int(text, 0) & ~(LINE_BYTES - 1) for text in os.environ.get("COO_TRACE_LINES", "").split(",")
                       if text}

        self.model = MccModel()
        self.on_handshake = self._handshake
        self.extra_handshake = None  # a test's own hook, called after the model
        self.scoreboard = Scoreboard(self.log)
        self.scoreboard.error = self.error

        dut.rst_n.value = 0
        self.upstream = McAgent(self)
        self.ram = AxiRam(AxiBus.from_prefix(dut, "m_axi"), dut.clk, dut.rst_n, reset_active_level=False,
                          size=1 << 40)
        self.ram.read_if.ar_channel.queue_occupancy_limit = 64
        self.ram.write_if.aw_channel.queue_occupancy_limit = 64
        self.ram.write_if.w_channel.queue_occupancy_limit = 128
        self.ram.read_if.log.setLevel(logging.WARNING)
        self.ram.write_if.log.setLevel(logging.WARNING)
        self.ram.read_if._read = failing(self.ram.read_if._read, self, "read")
        self.ram.write_if._write = failing(self.ram.write_if._write, self, "write")
        self.downstream = DownstreamMonitor(self)
        self.queue_probe = mcc_cover.QueueProbe(dut, sample) if self.probes_internal else None
        self.apb_bus = ApbBus.from_prefix(dut, "s_apb")
        self._apb_master = None
        self.apb_idle()
        self.ready_event = Event()

    # REPORTING
    def reproduce(self, test_name, seed=None):
        """Command line that runs the test again with the same stimulus."""
        # cocotb derives each test's seed from the run's seed and the test name, so the run's seed is printed.
        suite = os.path.basename(os.getcwd())
        seed = os.environ.get("COCOTB_RANDOM_SEED", self.seed) if seed is None else seed
        return f"make VENV=<venv> test-{suite} SEED={seed} TEST_FILTER={test_name}"

    # HANDSHAKES
    def _handshake(self, transaction):
        request = transaction.request
        if transaction.kind == "write":
            self._watch_page_order(transaction)
            case = self.model.outcomes[-1][1] if self.model.outcomes else None
            transaction.case = case
            transaction.full = full_line_write(request, [strobe for _, strobe in transaction.beats]) \
                if len(transaction.beats) == request.beats else None
            mcc_cover.sample_write_case(case)
            mcc_cover.sample_placement(mcc_cover.placement(self.model, request, case))
            if case in ("repack_first", "repack", "repack_class_change"):
                mcc_cover.sample_repack(*self.model.last_repack)
            if case == "pool_empty":
                mcc_cover.sample_queue("pool_empty")
        elif self.model.enabled and self.model.in_range(request.addr):
            page, line = mcc.split(request.addr)
            entry = self.model.entry(page)
            mcc_cover.sample_read_stored(entry.stored[line] if entry.mapped else "unmapped")
        transaction.cause = mcc_cover.error_cause(self.model, transaction)
        if sum(other.handshake_cycle is not None for other in self.upstream.pending) >= mcc_cover.REQUEST_ENTRIES:
            mcc_cover.sample_queue("request_table")
        if self.extra_handshake is not None:
            self.extra_handshake(transaction)

    def _watch_page_order(self, transaction):
        request = transaction.request
        if not (self.model.enabled and mcc.supported(request) and self.model.in_range(request.addr)):
            return
        page = request.addr >> mcc.PAGE_SHIFT
        for other in self.upstream.pending:
            if other is transaction or other.kind != "write" or other.handshake_cycle is None:
                continue
            if other.request.addr >> mcc.PAGE_SHIFT == page and other.request.line != request.line:
                self.model.mark_loose(page)
                return

    # CLOCK LOOP
    async def _run(self):
        edge = RisingEdge(self.dut.clk)
        while True:
            await edge
            self.cycle += 1
            cycle = self.cycle
            if not sample(self.dut.rst_n):
                if self.reset_edges:
                    self._check_reset_outputs(cycle, "during reset")
                self.reset_edges += 1
                continue
            self.reset_edges = 0
            if self.reset_release_cycle is None:
                self.reset_release_cycle = cycle
            if self.ready_cycle is None:
                self._wait_ready(cycle)
            self.upstream.step(cycle)
            if self.pending_writes:
                self._apply_write(cycle)
            self.downstream.step(cycle)
            if self.queue_probe is not None:
                self.queue_probe.step()
            self._watch(cycle)

    def _apply_write(self, cycle):
        dut = self.dut
        offset, value = self.pending_writes[0]
        if sample(dut.s_apb_psel) and sample(dut.s_apb_penable) and sample(dut.s_apb_pready) \
                and sample(dut.s_apb_pwrite) and sample(dut.s_apb_paddr) == offset:
            self.model.register_write(offset, value)
            self.pending_writes.popleft()

    def _check_reset_outputs(self, cycle, when):
        s = self.upstream.signal
        for name in ("arready", "awready", "wready"):
            if sample(s[name]) != 0:
                self.error(f"cycle {cycle}: s_axi_{name} is not low {when}")
        if sample(self.dut.s_apb_pready) != 0:
            self.error(f"cycle {cycle}: s_apb_pready is not low {when}")

    def _wait_ready(self, cycle):
        # AXI lets READY wait for VALID, so READY still low after the limit is not an error by itself.
        # The limit is checked on requests offered in the first cycle after reset.
        s = self.upstream.signal
        since = cycle - self.reset_release_cycle
        if sample(s["arready"]) and sample(s["awready"]):
            self.ready_cycle = cycle
            self.result("ready_after_reset", since, "cycles")
            self.ready_event.set()
        elif since > READY_LIMIT:
            self.ready_cycle = cycle
            self.ready_event.set()

    def _watch(self, cycle):
        if cycle % 16:
            return
        for transaction in self.upstream.pending:
            if transaction.start_cycle is None:
                continue
            if transaction.watch_from is None:
                transaction.watch_from = transaction.start_cycle
            if cycle - transaction.watch_from > self.watchdog:
                self.error(f"cycle {cycle}: watchdog, {transaction.describe()} presented in cycle"
                           f" {transaction.start_cycle} and not answered")
                transaction.watch_from = cycle
                self.watchdog_fired = True

    # RESET
    async def reset(self, cycles=8, wait_ready=True):
        mcc_cover.sample_reset(len(self.upstream.pending), self.downstream.outstanding())
        self.dut.rst_n.value = 0
        self.upstream.drop_all()
        self.pending_writes.clear()
        self.apb_idle()
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        self.scoreboard.clear()
        self.downstream.reset()
        self.model.reset()
        self.ready_cycle = None
        self.reset_release_cycle = None
        self.ready_event.clear()
        self.dut.rst_n.value = 1
        if wait_ready:
            await self.wait_ready()

    # BACK-PRESSURE
    def _sources(self):
        return {
            "aw": self.ram.write_if.aw_channel, "w": self.ram.write_if.w_channel,
            "b": self.ram.write_if.b_channel, "ar": self.ram.read_if.ar_channel,
            "r": self.ram.read_if.r_channel,
        }

    def set_downstream_pauses(self, probability=0.0, longest=1, channels=DOWNSTREAM_CHANNELS):
        sources = self._sources()
        for channel in channels:
            if probability <= 0:
                sources[channel].clear_pause_generator()
                sources[channel].pause = False
            else:
                sources[channel].set_pause_generator(pauses(self.rng, probability, longest))

    def hold_downstream(self, channels, held=True):
        sources = self._sources()
        for channel in channels:
            sources[channel].clear_pause_generator()
            sources[channel].pause = held

    # ERROR INJECTION
    def inject(self, direction, low, high=None, count=None):
        fault = Fault(direction, low, low + BEAT_BYTES if high is None else high, count)
        self.faults.append(fault)
        return fault

    def clear_faults(self):
        unused = [fault for fault in self.faults if not fault.hits]
        self.faults.clear()
        return unused

    def require_hits(self, *faults):
        for fault in faults:
            if not fault.hits:
                self.error(f"the injected {fault.direction} error at {fault.low:#x}..{fault.high:#x} was never met,"
                           f" so the case it stands for did not run")

    # UPSTREAM REQUESTS
    def write(self, addr, beats, identifier=0, length=None, size=5, burst=INCR, lock=0, delay=0):
        length = len(beats) - 1 if length is None else length
        transaction = self._transaction("write", addr, identifier, length, size, burst, lock, delay)
        transaction.beats = list(beats)
        self.upstream.submit(transaction)
        return transaction

    def write_line(self, addr, data, identifier=0, delay=0):
        addr &= ~(LINE_BYTES - 1)
        beats = [(int.from_bytes(data[32 * half:32 * half + 32], "little"), FULL_STROBES) for half in (0, 1)]
        return self.write(addr, beats, identifier, delay=delay)

    def write_partial(self, addr, data, identifier=0, size=5, strobes=None, delay=0):
        request = Burst(addr, 0, size, INCR)
        legal = lane_strobes(request, 0)
        strobes = legal if strobes is None else strobes & legal
        return self.write(addr, [(data, strobes)], identifier, length=0, size=size, delay=delay)

    async def wait(self, transactions, limit=None):
        # The watchdog catches a single request that hangs, so the bound on the whole list only grows with it.
        limit = limit or max(self.watchdog * 4 + 1000, 200 * len(transactions))
        start = self.cycle
        for transaction in transactions:
            while not transaction.on_done.is_set():
                await RisingEdge(self.dut.clk)
                self._stop_on_watchdog()
                if self.cycle - start > limit:
                    self.error(f"{transaction.describe()} not done after {limit} cycles")
                    self.check()
        self.check()

    async def settle(self, limit=20000):
        """Wait until every upstream request is answered and the downstream port is quiet."""
        await self.drain()
        start = self.cycle
        while self.downstream.outstanding():
            await self.cycles(1)
            if self.cycle - start > limit:
                self.error(f"{self.downstream.outstanding()} downstream bursts still open {limit} cycles after"
                           f" the last upstream response")
                self.check()
        await self.cycles(16)

    def _stop_on_watchdog(self):
        if self.watchdog_fired:
            self.check()

    async def read_back(self, addresses, identifier=0):
        transactions = [self.read(addr & ~(LINE_BYTES - 1), identifier) for addr in sorted(set(addresses))]
        await self.wait(transactions)
        return transactions

    async def read_pages(self, pages, identifiers=(0, 1, 2, 3), in_flight=24):
        """Read every line of the pages and compare with the model."""
        issued = []
        for index, page in enumerate(pages):
            for line in range(mcc.LINES):
                while len(self.upstream.pending) >= in_flight:
                    await self.cycles(1)
                issued.append(self.read(page << 12 | line << 6, identifiers[(index + line) % len(identifiers)]))
        await self.wait(issued)
        return issued

    # APB
    def apb_idle(self):
        for name in ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot"):
            getattr(self.dut, f"s_apb_{name}").value = 0

    @property
    def apb(self):
        if self._apb_master is None:
            self._apb_master = ApbMaster(self.apb_bus, self.dut.clk)
        return self._apb_master

    async def apb_access(self, write, addr, data=0, limit=512, start_now=False):
        """Cycle-exact APB access: (prdata, pslverr, access cycles)."""
        dut = self.dut
        if self._apb_master is not None:
            await self._apb_master.wait()
            await self.cycles(2)
        dut.s_apb_psel.value = 1
        dut.s_apb_penable.value = 0
        dut.s_apb_pwrite.value = int(write)
        dut.s_apb_paddr.value = addr
        dut.s_apb_pwdata.value = data & 0xFFFFFFFF
        dut.s_apb_pstrb.value = 0xF if write else 0
        await RisingEdge(dut.clk)
        dut.s_apb_penable.value = 1
        for waited in range(1, limit + 1):
            await RisingEdge(dut.clk)
            if sample(dut.s_apb_pready):
                result = (sample(dut.s_apb_prdata), sample(dut.s_apb_pslverr), waited)
                self.apb_idle()
                mcc_cover.sample_apb(write, result[1])
                if result[1] and addr not in mcc.BY_OFFSET:
                    mcc_cover.sample_apb_error(mcc_cover.apb_error_cause(self.model, addr, write))
                return result
        self.apb_idle()
        self.error(f"APB access to {addr:#x} got no PREADY in {limit} cycles")
        self.check()

    def _offset(self, name_or_offset):
        return OFFSET[name_or_offset] if isinstance(name_or_offset, str) else name_or_offset

    async def reg_read(self, name_or_offset, check=True):
        """Register read, checked against the bits the model fixes."""
        offset = self._offset(name_or_offset)
        data, error, _ = await self.apb_access(False, offset)
        expected_error = self.model.access_error(offset, False)
        if error != int(expected_error):
            self.error(f"APB read of {offset:#x} PSLVERR {error}, expected {int(expected_error)}")
        if check and not expected_error:
            expected = self.model.register_read(offset)
            if not expected.matches(data):
                self.error(f"{mcc.BY_OFFSET[offset].name} reads {data}, expected {expected.value:#x} under mask"
                           f" {expected.mask:#x}")
        return data

    async def reg_write(self, name_or_offset, value, apply=True):
        """Register write, with PSLVERR as the model predicts. apply=False leaves the model alone."""
        offset = self._offset(name_or_offset)
        expected_error = self.model.access_error(offset, True)
        cause = mcc_cover.apb_error_cause(self.model, offset, True)
        if offset in (OFFSET["CMD"], OFFSET["CTRL"]) and not expected_error:
            # A command or new enables take effect in the model at the edge that completes the write, after
            # the upstream handshakes of that edge, in the clock loop.
            self.pending_writes.append((offset, value))
        elif apply:
            expected_error = self.model.register_write(offset, value)
        _, error, cycles = await self.apb_access(True, offset, value)
        if self.pending_writes:
            # The clock loop takes the write at the edge that completed it, which may run after this
            # coroutine, so wait a moment within the cycle before the model is read again.
            await Timer(1, unit="ps")
        if error != int(expected_error):
            self.error(f"APB write of {value:#x} to {offset:#x} PSLVERR {error}, expected {int(expected_error)}")
        if error and offset in mcc.BY_OFFSET:
            mcc_cover.sample_apb_error(cause)
        return error, cycles

    async def wait_idle(self, limit=200000):
        """Poll STATUS until BUSY falls. Returns the cycles waited."""
        start = self.cycle
        while True:
            data, _, _ = await self.apb_access(False, OFFSET["STATUS"])
            if data is not None and not data & STATUS_BUSY:
                break
            if self.cycle - start > limit:
                self.error(f"STATUS.BUSY still set {limit} cycles after the command")
                self.check()
            await self.cycles(8)
        self.model.busy = False
        return self.cycle - start

    async def command(self, bits, traffic=False):
        await self.reg_write("CMD", bits)
        for name, bit in (("FORMAT", CMD_FORMAT), ("FLUSH", CMD_FLUSH)):
            if bits & bit:
                mcc_cover.sample_command(name, traffic)
        return await self.wait_idle()

    # SETUP
    async def setup(self, pages, blocks=(16, 16, 16, 16), compression=True, enable=True, format=True,
                    low_water=(0, 0, 0, 0), spare=16, push=False):
        """Program the table, the free lists and the enables as software does after reset."""
        free = [class_blocks(cls, count, base=self.block_base) for cls, count in enumerate(blocks)]
        self.universe = {(block, cls) for cls in range(CLASSES) for block in free[cls]}
        if self.model.enabled:
            await self.reg_write("CTRL", 0)
        await self.reg_write("MD_BASE_LO", self.md_base & 0xFFFFFFFF)
        await self.reg_write("MD_BASE_HI", self.md_base >> 32)
        await self.reg_write("PAGE_COUNT", pages)
        for cls in range(CLASSES):
            await self.reg_write(class_register("FL_BASE_LO", cls), self.fl_base[cls] & 0xFFFFFFFF)
            await self.reg_write(class_register("FL_BASE_HI", cls), self.fl_base[cls] >> 32)
            await self.reg_write(class_register("FL_CAP", cls), len(free[cls]) + spare)
            await self.reg_write(class_register("FL_LOW_WATER", cls), low_water[cls])
            if not push:
                words = b"".join(block.to_bytes(4, "little") for block in free[cls])
                if words:
                    self.ram.write(self.fl_base[cls], words)
                await self.reg_write(class_register("FL_COUNT", cls), len(free[cls]), apply=False)
            else:
                await self.reg_write(class_register("FL_COUNT", cls), 0, apply=False)
        self.model.configure(self.md_base, pages, self.fl_base, self.model.fl_cap,
                             [[] for _ in range(CLASSES)] if push else free, low_water)
        self.config = (list(self.model.fl_cap), list(low_water), pages)
        if push:
            for cls in range(CLASSES):
                for block in free[cls]:
                    await self.reg_write(class_register("FL_PUSH", cls), block)
        if format:
            await self.command(CMD_FORMAT)
        if enable:
            await self.reg_write("CTRL", ENABLE | (COMP_EN if compression else 0))

    async def give_blocks(self, cls, count, first):
        """Push count more blocks of the class, numbered from first in the class's region."""
        blocks = class_blocks(cls, count, first, base=self.block_base)
        for block in blocks:
            self.universe.add((block, cls))
            await self.reg_write(class_register("FL_PUSH", cls), block)
        return blocks

    # CHECKS AT REST
    def _ram_read(self, addr, length):
        return bytes(self.ram.read(addr, length))

    async def free_counts(self):
        counts, cached = [], []
        for cls in range(CLASSES):
            counts.append(await self.reg_read(class_register("FL_COUNT", cls), check=False))
            cached.append(await self.reg_read(class_register("FL_CACHED", cls), check=False))
        return counts, cached

    async def check_registers(self):
        """Counters, log, interrupt and free counts against the model, with the controller at rest."""
        for name in ("CTRL", "STATUS", "PAGE_COUNT", "MD_BASE_LO", "MD_BASE_HI", "IRQ_ENABLE", "IRQ_STATUS",
                     "CNT_INFLATIONS", "CNT_REPACKS", "CNT_POOL_EMPTY", "ID", "VERSION"):
            await self.reg_read(name)
        for cls in range(CLASSES):
            await self.reg_read(class_register("CNT_MAPPED", cls))
        # A miss can take its entry back from the write-back buffer without a fill, so misses bound fills.
        misses = await self.reg_read("CNT_MD_MISSES")
        if misses is None or misses < self.downstream.md_fills & 0xFFFFFFFF:
            self.error(f"CNT_MD_MISSES reads {misses}, {self.downstream.md_fills} metadata fills were issued")
        counts, cached = await self.free_counts()
        if self.model.loose_pages:
            if sum(counts) + sum(cached) != self.model.total_free():
                self.error(f"FL_COUNT {counts} + FL_CACHED {cached}, the model expects {self.model.total_free()} free"
                           f" blocks in all")
        else:
            for cls in range(CLASSES):
                if counts[cls] + cached[cls] != self.model.free_count(cls):
                    self.error(f"free list {cls}: FL_COUNT {counts[cls]} + FL_CACHED {cached[cls]}, the model"
                               f" expects {self.model.free_count(cls)} free blocks")
        await self.check_error_log()
        self.check_irq()

    async def check_error_log(self):
        info = await self.reg_read("ERR_INFO")
        _, first = self.model.error_info()
        if first is None or info is None or not info & ERR_VALID:
            return
        mcc_cover.sample_error(first.kind)
        low = await self.reg_read("ERR_ADDR_LO", check=False)
        high = await self.reg_read("ERR_ADDR_HI", check=False)
        addr = (high or 0) << 32 | (low or 0)
        if first.addresses is not None and not first.addresses[0] <= addr < first.addresses[1]:
            self.error(f"ERR_ADDR {addr:#x} for {first.kind}, expected {first.addresses[0]:#x}"
                       + (f" to {first.addresses[1] - 1:#x}" if first.addresses[1] - first.addresses[0] > 1 else ""))

    async def clear_error_log(self):
        await self.reg_write("ERR_INFO", ERR_VALID)
        await self.reg_write("IRQ_STATUS", 0x3F)

    def check_irq(self):
        must, may = self.model.irq_expected()
        irq = sample(self.dut.irq)
        if irq is None or (must and not irq) or (irq and not may):
            self.error(f"irq is {irq}, expected {'1' if must else '0' if not may else '0 or 1'}")

    async def flush_and_check(self, traffic=False):
        """FLUSH with ENABLE cleared, then walk the memory image through the table and assert the invariants.

        ENABLE is cleared first because an enabled controller may refill its free-list caches at once after
        FLUSH, and then memory alone no longer holds the state. CTRL is restored afterwards."""
        ctrl = self.model.ctrl
        if ctrl & ENABLE:
            await self.reg_write("CTRL", ctrl & ~ENABLE)
        await self.command(CMD_FLUSH, traffic)
        counts, cached = await self.free_counts()
        problems = mcc.check_image(self.model, self._ram_read, counts, cached, self.universe, self.checked_pages)
        for problem in problems[:40]:
            self.error(f"memory image: {problem}")
        if not problems:
            self.model.bind_blocks(self._ram_read, counts)
            self.flushed = [list(blocks) for blocks in self.model.free]
            if self.model.loose_counters:
                self.model.rebase_counters(await self.reg_read("CNT_INFLATIONS", check=False),
                                           await self.reg_read("CNT_REPACKS", check=False))
        if ctrl & ENABLE:
            await self.reg_write("CTRL", ctrl)
        self.check()
        return counts

    async def setup_again(self, compression=True, enable=True):
        """After a reset of a flushed controller, program the table and the free lists that memory holds."""
        if self.flushed is None:
            raise RuntimeError("setup_again needs a FLUSH and image check before the reset")
        caps, low_water, pages = self.config
        await self.reg_write("MD_BASE_LO", self.md_base & 0xFFFFFFFF)
        await self.reg_write("MD_BASE_HI", self.md_base >> 32)
        await self.reg_write("PAGE_COUNT", pages)
        for cls in range(CLASSES):
            await self.reg_write(class_register("FL_BASE_LO", cls), self.fl_base[cls] & 0xFFFFFFFF)
            await self.reg_write(class_register("FL_BASE_HI", cls), self.fl_base[cls] >> 32)
            await self.reg_write(class_register("FL_CAP", cls), caps[cls])
            await self.reg_write(class_register("FL_LOW_WATER", cls), low_water[cls])
            await self.reg_write(class_register("FL_COUNT", cls), len(self.flushed[cls]), apply=False)
        self.model.configure(self.md_base, pages, self.fl_base, caps, self.flushed, low_water)
        self.flushed = None
        if enable:
            await self.reg_write("CTRL", ENABLE | (COMP_EN if compression else 0))

    def predict(self, addr, data):
        """Case and resulting entry of a full-line write, from a copy of the model."""
        model = copy.deepcopy(self.model)
        model.faults.clear()
        model.write_line(addr, data)
        return model.outcomes[-1][1], model.entry(addr >> 12)

    def page_entry(self, page):
        """The entry that memory holds, meaningful after FLUSH."""
        return mcc.Entry.decode(self._ram_read(self.model.md_base + ENTRY_BYTES * page, ENTRY_BYTES))[0]

    def line_range(self, page, line):
        """Downstream bytes of a stored line, from the entry in memory after FLUSH."""
        entry = self.page_entry(page)
        return entry.address(line), entry.address(line) + mcc.SEGMENT_BYTES * entry.stored[line]

    def line_burst(self, page, line):
        """Address, beats and strobes of the downstream burst of a stored line, from the model's layout."""
        entry = self.model.entry(page)
        low = entry.address(line)
        high = low + mcc.SEGMENT_BYTES * entry.stored[line]
        start = low & ~(BEAT_BYTES - 1)
        beats = (high - start + BEAT_BYTES - 1) // BEAT_BYTES
        strobes = []
        for beat in range(beats):
            base = start + BEAT_BYTES * beat
            strobes.append(sum(1 << lane for lane in range(BEAT_BYTES) if low <= base + lane < high))
        return start, beats, strobes

    def check_line_burst(self, burst, page, line):
        """The burst covers exactly the line's STORED segments (block number aside)."""
        start, beats, strobes = self.line_burst(page, line)
        offset = start - (self.model.entry(page).block << 9)
        seen = burst.addr & (mcc.class_bytes(self.model.entry(page).cls) - 1)
        if seen != offset or burst.beats != beats or (burst.kind == "write" and burst.strobes != strobes):
            self.error(f"page {page} line {line}: {burst.kind} of {burst.beats} beats at block offset {seen:#x}"
                       f" strobes {[f'{strobe:#x}' for strobe in burst.strobes]}, expected {beats} beats at"
                       f" {offset:#x}" + (f" strobes {[f'{strobe:#x}' for strobe in strobes]}" if burst.kind == "write" else ""))

    def block_range(self, page):
        entry = self.page_entry(page)
        return entry.block << 9, (entry.block << 9) + mcc.class_bytes(entry.cls)

    def free_block_ranges(self, cls):
        """Address ranges of the blocks on the list of the class, after FLUSH and bind."""
        return [(block << 9, (block << 9) + mcc.class_bytes(cls)) for block in self.model.free[cls]]

    def block_traffic(self, since, kind=None):
        """Downstream bursts to blocks that started at or after the cycle."""
        bursts = [burst for burst in self.downstream.history + self.downstream._open()
                  if burst.start >= since and burst.region[0] == "block"]
        return [burst for burst in bursts if kind is None or burst.kind == kind]

    async def finish(self, image=True):
        """Settle, check the registers and, unless told otherwise, the memory image after FLUSH."""
        await self.settle()
        await self.check_registers()
        if image:
            await self.flush_and_check()
        self.final()

    def final(self):
        self.check()
        mcc_cover.export()


def report_failure(env, test_name):
    """Print the command that repeats a failing random run."""
    print(f"REPRODUCE {env.reproduce(test_name)}", file=sys.stderr, flush=True)
