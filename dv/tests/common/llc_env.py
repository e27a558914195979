"""Top-level environment of coo_llc: upstream agent, downstream memory, APB, watchdog."""

import itertools
import logging
import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import Event, RisingEdge
from cocotbext.apb import ApbBus, ApbMaster
from cocotbext.axi import AxiBus, AxiRam

from coo_model import DECERR, INCR, OKAY, SLVERR, LlcModel, Scoreboard, Transaction
from coo_model.axi import BEAT_BYTES, LINE_BYTES, Burst, beat_halves, lane_strobes
from coo_model.registers import MAINT_BUSY, OFFSET, access_error, maint_command

import cover_points
from traffic import SETS

CLOCK_PS = 1876
INIT_CYCLES = SETS  # the initialization walk takes one cycle per set
ERROR_BASE = 1 << 39  # fills and write-backs from here up get SLVERR
WRITEBACK_ERROR_BASE = 1 << 38  # write-backs from here up get SLVERR, fills below ERROR_BASE do not
DECERR_FLAG = 1 << 37  # a failing fill or write-back with this address bit set gets DECERR instead
FULL_STROBES = (1 << BEAT_BYTES) - 1
UPSTREAM_CHANNELS = ("aw", "w", "ar", "r", "b")
DOWNSTREAM_CHANNELS = ("aw", "w", "b", "ar", "r")
LISTED_ERRORS = 200  # errors named in a failure message


def sample(signal):
    """Integer value of a signal, or None when it holds X or Z."""
    try:
        return int(signal.value)
    except ValueError:
        return None


def pauses(rng, probability, longest=1):
    """Endless pause pattern: runs of 1 to longest paused cycles with the given share."""
    if probability <= 0:
        return itertools.repeat(False)

    def generate():
        while True:
            if rng.random() < probability:
                for _ in range(rng.randint(1, longest)):
                    yield True
            else:
                yield False

    return generate()


def failing_above(access, limit):
    """Wrap a memory access so that addresses from limit up answer SLVERR."""

    async def checked(address, *args):
        if address >= limit:
            raise ValueError(f"{address:#x} lies in the failing range")
        return await access(address, *args)

    return checked


def decode_errors(channel, field, marked):
    """Turn the next SLVERR sent on the channel into DECERR after a failing access marked it."""
    send = channel.send

    async def send_marked(transaction):
        if marked and getattr(transaction, field) == SLVERR:
            setattr(transaction, field, DECERR)
        marked.clear()
        await send(transaction)

    channel.send = send_marked


def marking(access, marked):
    """Wrap a failing memory access so that an address with DECERR_FLAG marks its response."""

    async def checked(address, *args):
        try:
            return await access(address, *args)
        except ValueError:
            if address & DECERR_FLAG:
                marked.append(address)
            raise

    return checked


def failing_once(access, faults, marked):
    """Wrap a memory read so that the next fill of a line in faults fails on both beats with its listed
    response. Fills are aligned two-beat INCR bursts, so the upper half is the last beat."""

    async def checked(address, *args):
        line = address & ~(LINE_BYTES - 1)
        resp = faults.get(line)
        if resp is None:
            return await access(address, *args)
        if address & BEAT_BYTES:
            del faults[line]
        if resp == DECERR:
            marked.append(address)
        raise ValueError(f"fill of {line:#x} fails once with {resp}")

    return checked


class TestFailure(AssertionError):
    pass


# UPSTREAM AGENT
class UpstreamAgent:
    """Cycle-exact AXI4 master on s_axi_*, with the scoreboard in its loop.

    Every channel is handled in one coroutine so that an AR and an AW accepted in the same cycle
    reach the model read first, as the ordering rules require.
    """

    def __init__(self, env):
        self.env = env
        dut = env.dut
        self.signal = {name[6:]: getattr(dut, name) for name in dir(dut) if name.startswith("s_axi_")}
        self.ar_queue = deque()
        self.aw_queue = deque()
        self.w_queue = deque()  # (transaction, beat)
        self.active = {"ar": None, "aw": None, "w": None}
        self.pause = {channel: itertools.repeat(False) for channel in UPSTREAM_CHANNELS}
        self.pending = set()
        self.r_valid_since = None
        self.r_previous_valid = False
        self.idle_low()

    def idle_low(self):
        for name in ("arvalid", "awvalid", "wvalid"):
            self.signal[name].value = 0
        self.signal["rready"].value = 0
        self.signal["bready"].value = 0

    def submit(self, transaction):
        self.pending.add(transaction)
        if transaction.kind == "read":
            self.ar_queue.append(transaction)
        else:
            self.aw_queue.append(transaction)
            for beat in range(len(transaction.beats)):
                self.w_queue.append((transaction, beat))

    def drop_all(self):
        """Forget every request, as a reset of the slice does."""
        for transaction in self.pending:
            transaction.dropped = True
            if transaction.on_done is not None:
                transaction.on_done.set()
        self.pending.clear()
        self.ar_queue.clear()
        self.aw_queue.clear()
        self.w_queue.clear()
        self.active = {"ar": None, "aw": None, "w": None}
        self.r_valid_since = None
        self.r_previous_valid = False
        self.idle_low()

    def _finish(self, transaction, cycle):
        self.env.trace(cycle, transaction.request.line, f"done {transaction.describe()} resp {transaction.resp}"
                       f" data {[f'{value:064x}' for value in transaction.data]}")
        self.pending.discard(transaction)
        self.env.completed.append(transaction)
        cover_points.sample_transaction(transaction)
        if transaction.on_done is not None:
            transaction.on_done.set()

    def _drive_ar(self, transaction):
        s = self.signal
        request = transaction.request
        s["arid"].value = transaction.id
        s["araddr"].value = request.addr
        s["arlen"].value = request.len
        s["arsize"].value = request.size
        s["arburst"].value = request.burst
        s["arlock"].value = transaction.lock
        s["arcache"].value = transaction.cache
        s["arprot"].value = transaction.prot
        s["arvalid"].value = 1

    def _drive_aw(self, transaction):
        s = self.signal
        request = transaction.request
        s["awid"].value = transaction.id
        s["awaddr"].value = request.addr
        s["awlen"].value = request.len
        s["awsize"].value = request.size
        s["awburst"].value = request.burst
        s["awlock"].value = transaction.lock
        s["awcache"].value = transaction.cache
        s["awprot"].value = transaction.prot
        s["awvalid"].value = 1

    def _drive_w(self, transaction, beat):
        s = self.signal
        data, strobes = transaction.beats[beat]
        s["wdata"].value = data
        s["wstrb"].value = strobes
        s["wlast"].value = int(beat == len(transaction.beats) - 1)
        s["wvalid"].value = 1

    def _next(self, queue, cycle, paused):
        if paused or not queue:
            return None
        head = queue[0]
        transaction = head[0] if isinstance(head, tuple) else head
        if transaction.not_before > cycle:
            return None
        return queue.popleft()

    def step(self, cycle):
        s = self.signal
        env = self.env
        board = env.scoreboard

        # HANDSHAKES OF THIS EDGE
        ar = self.active["ar"]
        if ar is not None and sample(s["arready"]):
            ar.handshake_cycle = cycle
            ar.expected = env.model.read(ar.request)
            if env.on_handshake is not None:
                env.on_handshake(ar)
            env.trace(cycle, ar.request.line, f"AR {ar.describe()} expects {ar.expected}")
            board.expect_read(ar)
            ar.same_id_depth = len(board.reads[ar.id])
            self.active["ar"] = None

        aw = self.active["aw"]
        if aw is not None and sample(s["awready"]):
            aw.handshake_cycle = cycle
            aw.expected_resp = env.model.write(aw.request, aw.beats)
            if env.on_handshake is not None:
                env.on_handshake(aw)
            env.trace(cycle, aw.request.line, f"AW {aw.describe()} beats {aw.beats}, line now"
                      f" {env.model.line(aw.request.line).hex()}")
            board.expect_write(aw)
            aw.same_id_depth = len(board.writes[aw.id])
            self.active["aw"] = None

        w = self.active["w"]
        if w is not None and sample(s["wready"]):
            transaction, beat = w
            if beat == len(transaction.beats) - 1:
                transaction.last_w_cycle = cycle
            self.active["w"] = None

        rvalid = sample(s["rvalid"])
        if rvalid is None:
            env.error(f"cycle {cycle}: RVALID is X")
        if rvalid and self.r_valid_since is None:
            self.r_valid_since = cycle
        if rvalid and self.r_ready_driven:
            rdata = sample(s["rdata"])
            done = board.read_beat(sample(s["rid"]), rdata if rdata is not None else -1,
                                   sample(s["rresp"]), sample(s["rlast"]), cycle, self.r_valid_since)
            self.r_valid_since = None
            if done is not None:
                self._finish(done, cycle)

        bvalid = sample(s["bvalid"])
        if bvalid is None:
            env.error(f"cycle {cycle}: BVALID is X")
        if bvalid and self.b_ready_driven:
            done = board.write_response(sample(s["bid"]), sample(s["bresp"]), cycle)
            if done is not None:
                self._finish(done, cycle)

        # DRIVE THE NEXT VALUES
        if self.active["ar"] is None:
            transaction = self._next(self.ar_queue, cycle + 1, next(self.pause["ar"]))
            if transaction is None:
                s["arvalid"].value = 0
            else:
                transaction.start_cycle = cycle + 1
                self._drive_ar(transaction)
                self.active["ar"] = transaction

        if self.active["aw"] is None:
            transaction = self._next(self.aw_queue, cycle + 1, next(self.pause["aw"]))
            if transaction is None:
                s["awvalid"].value = 0
            else:
                transaction.start_cycle = cycle + 1
                self._drive_aw(transaction)
                self.active["aw"] = transaction

        if self.active["w"] is None:
            entry = self._next(self.w_queue, cycle + 1, next(self.pause["w"]))
            if entry is None:
                s["wvalid"].value = 0
            else:
                self._drive_w(*entry)
                self.active["w"] = entry

        self.r_ready_driven = not next(self.pause["r"])
        self.b_ready_driven = not next(self.pause["b"])
        s["rready"].value = int(self.r_ready_driven)
        s["bready"].value = int(self.b_ready_driven)

    r_ready_driven = False
    b_ready_driven = False


# DOWNSTREAM MONITOR
class DownstreamMonitor:
    """Checks the fill and write-back forms and the downstream ordering rules."""

    def __init__(self, env):
        self.env = env
        dut = env.dut
        self.signal = {name[6:]: getattr(dut, name) for name in dir(dut) if name.startswith("m_axi_")}
        self.reset()

    def reset(self):
        self.fills = {}  # arid -> line
        self.writebacks = {}  # awid -> line
        self.w_beats = 0
        self.fill_count = {}
        self.fill_done = {}  # line -> cycle of its last fill's final R beat
        self.writeback_count = {}
        self.max_fills = 0
        self.max_writebacks = 0
        self.aw_offered = set()  # write-back lines seen with AWVALID, accepted or not
        self.w_pending = deque()  # accepted write-backs still owing W beats, in AW order
        self.w_done = {}  # line -> cycle of the last W beat of its latest write-back
        self.b_done = {}  # line -> cycle of the B of its latest write-back
        self.fill_errors = []  # (first beat cycle, last beat cycle, line) of fills answered with an error
        self.writeback_errors = []  # (cycle, line) of write-backs answered with an error
        self.fill_error_first = {}  # arid -> first error beat cycle
        self.fill_overlaps = []  # (cycle, line) of fills issued while another fill of the line was open
        self.fill_history = {}  # line -> [AR cycle, cycle of the last R beat or None] of every fill
        self.fill_open = {}  # arid -> that fill's history entry

    def _check_form(self, cycle, kind, addr, length, size, burst, extra):
        if addr is None or addr % LINE_BYTES or length != 1 or size != 5 or burst != INCR or any(extra):
            self.env.error(f"cycle {cycle}: {kind} with address {addr}, len {length}, size {size},"
                           f" burst {burst}, lock/cache/prot {extra}")

    def step(self, cycle):
        s = self.signal
        env = self.env

        if not sample(s["rready"]) or not sample(s["bready"]):
            env.error(f"cycle {cycle}: downstream RREADY or BREADY is low")

        # FILLS
        if sample(s["arvalid"]) and sample(s["arready"]):
            arid = sample(s["arid"])
            addr = sample(s["araddr"])
            self._check_form(cycle, "fill", addr, sample(s["arlen"]), sample(s["arsize"]), sample(s["arburst"]),
                             (sample(s["arlock"]), sample(s["arcache"]), sample(s["arprot"])))
            if arid in self.fills:
                env.error(f"cycle {cycle}: fill ARID {arid} reused while outstanding")
            if addr in self.writebacks.values():
                env.error(f"cycle {cycle}: fill of {addr:#x} while its write-back awaits B")
            if addr in self.fills.values():
                self.fill_overlaps.append((cycle, addr))
            self.fills[arid] = addr
            self.fill_open[arid] = [cycle, None]
            self.fill_history.setdefault(addr, []).append(self.fill_open[arid])
            env.trace(cycle, addr, f"fill ARID {arid}")
            self.fill_count[addr] = self.fill_count.get(addr, 0) + 1
            self.max_fills = max(self.max_fills, len(self.fills))
            cover_points.sample_downstream("fills", len(self.fills))

        if sample(s["rvalid"]) and sample(s["rready"]):
            rid = sample(s["rid"])
            if sample(s["rresp"]) != OKAY:
                self.fill_error_first.setdefault(rid, cycle)
            if sample(s["rlast"]):
                line = self.fills.pop(rid, None)
                if line is None:
                    env.error(f"cycle {cycle}: downstream R with ID {rid} and no fill outstanding")
                else:
                    self.fill_done[line] = cycle
                    self.fill_open.pop(rid)[1] = cycle
                first_error = self.fill_error_first.pop(rid, None)
                if first_error is not None and line is not None:
                    self.fill_errors.append((first_error, cycle, line))

        # WRITE-BACKS
        if sample(s["awvalid"]):
            self.aw_offered.add(sample(s["awaddr"]))
        if sample(s["awvalid"]) and sample(s["awready"]):
            awid = sample(s["awid"])
            addr = sample(s["awaddr"])
            self._check_form(cycle, "write-back", addr, sample(s["awlen"]), sample(s["awsize"]), sample(s["awburst"]),
                             (sample(s["awlock"]), sample(s["awcache"]), sample(s["awprot"])))
            if awid is None or awid >= 16 or awid in self.writebacks:
                env.error(f"cycle {cycle}: write-back AWID {awid} out of range or reused while outstanding")
            if addr in self.writebacks.values():
                env.error(f"cycle {cycle}: second write-back of {addr:#x} before the first one's B")
            self.writebacks[awid] = addr
            env.trace(cycle, addr, f"write-back AWID {awid}, memory holds {bytes(env.ram.read(addr, 64)).hex()}")
            self.writeback_count[addr] = self.writeback_count.get(addr, 0) + 1
            self.w_pending.append(addr)
            self.max_writebacks = max(self.max_writebacks, len(self.writebacks))
            cover_points.sample_downstream("writebacks", len(self.writebacks))

        if sample(s["wvalid"]) and sample(s["wready"]):
            last = sample(s["wlast"])
            if sample(s["wstrb"]) != FULL_STROBES or last != (self.w_beats == 1):
                env.error(f"cycle {cycle}: write-back W beat {self.w_beats} with WSTRB {sample(s['wstrb'])}"
                          f" and WLAST {last}")
            self.w_beats = 0 if last else self.w_beats + 1
            if last and self.w_pending:
                self.w_done[self.w_pending.popleft()] = cycle

        if sample(s["bvalid"]) and sample(s["bready"]):
            bid = sample(s["bid"])
            line = self.writebacks.pop(bid, None)
            if line is None:
                env.error(f"cycle {cycle}: downstream B with ID {bid} and no write-back outstanding")
            else:
                self.b_done[line] = cycle
                if sample(s["bresp"]) != OKAY:
                    self.writeback_errors.append((cycle, line))

        if len(self.fills) > env.max_fills or len(self.writebacks) > env.max_writebacks:
            env.error(f"cycle {cycle}: {len(self.fills)} fills and {len(self.writebacks)} write-backs outstanding")


# ENVIRONMENT
class EnvBase:
    @classmethod
    async def create(cls, dut, **options):
        # Reset is driven before the simulator first evaluates the design, because a clock that starts
        # high from a random state can count as a rising edge at time 0.
        dut.rst_n.value = Immediate(0)
        env = cls(dut, **options)
        try:
            clock = Clock(dut.clk, CLOCK_PS, unit="ps")
        except ValueError:
            clock = Clock(dut.clk, 2, unit="ns")  # the simulator resolves no finer than 1 ns
        clock.start()
        cocotb.start_soon(env._run())
        await env.reset()
        return env

    def trace(self, cycle, line, message):
        if line in self.traced:
            self.log.info("cycle %d line %#x: %s", cycle, line, message)

    def error(self, message):
        self.errors.append(message)
        if len(self.errors) <= 20:
            self.log.error(message)

    def result(self, name, value, unit):
        print(f"RESULT {name} {value} {unit}", flush=True)

    def check(self):
        """Fail with a count line and then one error per line, which the results check matches against
        the known issues. A list cut short names fewer errors than the count."""
        if self.errors:
            count = len(self.errors)
            listed = [" ".join(error.splitlines()) for error in self.errors[:LISTED_ERRORS]]
            raise TestFailure("\n".join([f"{count} error{'s' if count > 1 else ''}"] + listed))

    async def wait_ready(self):
        await self.ready_event.wait()
        self.check()

    def set_upstream_pauses(self, probability=0.0, longest=1, channels=UPSTREAM_CHANNELS):
        for channel in channels:
            self.upstream.pause[channel] = pauses(self.rng, probability, longest)

    def _transaction(self, kind, addr, identifier, length, size, burst, lock, delay):
        return Transaction(kind, identifier, Burst(addr, length, size, burst), lock=lock,
                           cache=self.rng.randrange(16), prot=self.rng.randrange(8),
                           not_before=self.cycle + delay, submit_cycle=self.cycle, on_done=Event())

    def read(self, addr, identifier=0, length=1, size=5, burst=INCR, lock=0, delay=0):
        transaction = self._transaction("read", addr, identifier, length, size, burst, lock, delay)
        self.upstream.submit(transaction)
        return transaction

    async def drain(self, limit=None):
        await self.wait(list(self.upstream.pending), limit)

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)
            self._stop_on_watchdog()


class LlcEnv(EnvBase):
    def __init__(self, dut, seed=None, watchdog=4000, error_base=ERROR_BASE,
                 writeback_error_base=WRITEBACK_ERROR_BASE):
        self.dut = dut
        self.log = logging.getLogger("cocotb.tb")
        self.rng = random.Random(cocotb.RANDOM_SEED if seed is None else seed)
        self.watchdog = watchdog
        # The specification allows 32 fills outstanding but only 12 in flight, and we read the
        # second figure as the limit on fill ARs open on the downstream port.
        self.max_fills = 12
        self.max_writebacks = 16
        self.cycle = 0
        self.reset_edges = 0
        self.in_reset = True
        self.ready_cycle = None
        self.ar_ready_cycle = None
        self.aw_ready_cycle = None
        self.reset_release_cycle = None
        self.errors = []
        self.watchdog_fired = False
        self.completed = []
        # Lines to log step by step, for example COO_TRACE_LINES=0x1006c0,0x2000
        self.traced = {int(text, 0) & ~(LINE_BYTES - 1) for text in os.environ.get("COO_TRACE_LINES", "").split(",") if text}

        # CTRL resets to ALLOC_EN, COMP_EN and COMPACT_EN set.
        self.model = LlcModel(compression=True, fill_fails=lambda line: line >= error_base,
                              fill_error_resp=lambda line: DECERR if line & DECERR_FLAG else SLVERR)
        self.on_handshake = None  # called with each request at its address handshake, after the model
        self.scoreboard = Scoreboard(self.log)
        self.scoreboard.error = self.error

        dut.rst_n.value = 0
        self.upstream = UpstreamAgent(self)
        self.ram = AxiRam(AxiBus.from_prefix(dut, "m_axi"), dut.clk, dut.rst_n, reset_active_level=False,
                          size=1 << 40)
        self.ram.read_if._read = failing_above(self.ram.read_if._read, error_base)
        # Deep address queues let fills and write-backs pile up while a data channel is held.
        self.ram.read_if.ar_channel.queue_occupancy_limit = 64
        self.ram.write_if.aw_channel.queue_occupancy_limit = 32
        self.ram.write_if.w_channel.queue_occupancy_limit = 64
        self.ram.read_if.log.setLevel(logging.WARNING)
        self.ram.write_if.log.setLevel(logging.WARNING)
        self.ram.write_if._write = failing_above(self.ram.write_if._write, min(error_base, writeback_error_base))
        # The memory model answers one burst at a time, so a mark set by a beat belongs to the next response.
        read_marks, write_marks = [], []
        self.memory_latency = {"r": None, "b": None}
        self.reads_in_order = False
        self._late = {"r": [], "b": []}
        self._late_send = {}
        self._late_sender = None
        self._late_order = itertools.count()
        self._delay_responses(self.ram.read_if.r_channel, "r")
        self._delay_responses(self.ram.write_if.b_channel, "b")
        self.ram.read_if._read = marking(self.ram.read_if._read, read_marks)
        self.fill_faults = {}  # line -> SLVERR or DECERR for both beats of its next fill
        self.ram.read_if._read = failing_once(self.ram.read_if._read, self.fill_faults, read_marks)
        self.ram.write_if._write = marking(self.ram.write_if._write, write_marks)
        decode_errors(self.ram.read_if.r_channel, "rresp", read_marks)
        decode_errors(self.ram.write_if.b_channel, "bresp", write_marks)
        self.downstream = DownstreamMonitor(self)
        self.apb_bus = ApbBus.from_prefix(dut, "s_apb")
        self._apb_master = None
        self.apb_idle()
        self.ready_event = Event()

    # CLOCK LOOP
    async def _run(self):
        edge = RisingEdge(self.dut.clk)
        while True:
            await edge
            self.cycle += 1
            cycle = self.cycle
            rst_n = sample(self.dut.rst_n)
            if not rst_n:
                # The first edge of a synchronous reset still sees the old outputs.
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
            if self.ready_cycle is not None:
                self.downstream.step(cycle)
                self._watch(cycle)

    def _check_reset_outputs(self, cycle, when):
        s = self.upstream.signal
        for name in ("arready", "awready", "wready"):
            if sample(s[name]) != 0:
                self.error(f"cycle {cycle}: s_axi_{name} is not low {when}")
        if when == "during reset" and sample(self.dut.s_apb_pready) != 0:
            self.error(f"cycle {cycle}: s_apb_pready is not low during reset")

    def _wait_ready(self, cycle):
        s = self.upstream.signal
        since = cycle - self.reset_release_cycle
        if since < INIT_CYCLES:
            self._check_reset_outputs(cycle, f"{since} cycles after reset")
            return
        if self.ar_ready_cycle is None and sample(s["arready"]):
            self.ar_ready_cycle = cycle
        if self.aw_ready_cycle is None and sample(s["awready"]):
            self.aw_ready_cycle = cycle
        if self.ar_ready_cycle is not None and self.aw_ready_cycle is not None:
            self.ready_cycle = max(self.ar_ready_cycle, self.aw_ready_cycle)
            self.result("init_cycles", self.ar_ready_cycle - self.reset_release_cycle, "cycles")
            self.ready_event.set()
        elif since > 4 * INIT_CYCLES:
            self.error(f"cycle {cycle}: ARREADY or AWREADY still low {since} cycles after reset")
            self.ready_cycle = cycle
            self.ready_event.set()

    def _watch(self, cycle):
        if cycle % 16:
            return
        stuck = []
        for transaction in self.upstream.pending:
            if transaction.watch_from is None:
                transaction.watch_from = transaction.start_cycle
            if transaction.watch_from is not None and cycle - transaction.watch_from > self.watchdog:
                stuck.append(transaction)
                transaction.watch_from = cycle
        if stuck:
            # One error per check, so that the test's failure message names the stuck requests and the
            # state of the memory side.
            stuck.sort(key=lambda transaction: transaction.start_cycle)
            listed = "; ".join(f"{transaction.describe()} presented in cycle {transaction.start_cycle}"
                               + (" (address accepted)" if transaction.handshake_cycle is not None else "")
                               for transaction in stuck[:8])
            more = f"; and {len(stuck) - 8} more" if len(stuck) > 8 else ""
            answered = self.completed[-1].done_cycle if self.completed else None
            delayed = sum(len(late) for late in self._late.values())
            self.error(f"cycle {cycle}: watchdog, {len(stuck)} of {len(self.upstream.pending)} pending requests"
                       f" unanswered for more than {self.watchdog} cycles (last response in cycle {answered},"
                       f" {len(self.downstream.fills)} fills and {len(self.downstream.writebacks)} write-backs open"
                       f" downstream, {delayed} memory responses delayed): {listed}{more}")
            self.watchdog_fired = True

    # RESET
    async def reset(self, cycles=8, wait_ready=True):
        cover_points.sample_reset(len(self.upstream.pending), len(self.downstream.writebacks))
        self.in_reset = True
        self.dut.rst_n.value = 0
        self.upstream.drop_all()
        self.apb_idle()
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        self.scoreboard.clear()
        self.downstream.reset()
        self._drop_late_responses()
        self.resync_model()
        self.ready_cycle = None
        self.ar_ready_cycle = None
        self.aw_ready_cycle = None
        self.reset_release_cycle = None
        self.ready_event.clear()
        self.dut.rst_n.value = 1
        self.in_reset = False
        if wait_ready:
            await self.wait_ready()

    def resync_model(self):
        """After a reset the truth is what the downstream memory holds."""
        self.model.reset()
        for block, data in self.ram.mem.segs.items():
            for offset in range(0, len(data), LINE_BYTES):
                line = bytes(data[offset:offset + LINE_BYTES])
                if any(line):
                    self.model.preload(block + offset, line)

    # BACK-PRESSURE
    def set_downstream_pauses(self, probability=0.0, longest=1, channels=DOWNSTREAM_CHANNELS):
        sources = {
            "aw": self.ram.write_if.aw_channel, "w": self.ram.write_if.w_channel,
            "b": self.ram.write_if.b_channel, "ar": self.ram.read_if.ar_channel,
            "r": self.ram.read_if.r_channel,
        }
        for channel in channels:
            if probability <= 0:
                # Clearing the generator leaves its last value, which may be a pause.
                sources[channel].clear_pause_generator()
                sources[channel].pause = False
            else:
                sources[channel].set_pause_generator(pauses(self.rng, probability, longest))

    def set_memory_latency(self, read=None, write=None, reads_in_order=False):
        """Answer each fill 'read' = (first, last) cycles after its AR and each write-back 'write' cycles
        after its last W beat, drawn per burst, so that bursts may complete out of order. None answers
        as soon as the memory model can. With reads_in_order, no fill is answered before an older one."""
        self.memory_latency = {"r": read, "b": write}
        self.reads_in_order = reads_in_order

    def _delay_responses(self, channel, kind):
        # Installed before the DECERR wrapper, so that a response takes its code when the memory model
        # produces it, not when it is sent.
        send = channel.send
        late = self._late[kind]  # [due cycle, order, beats, complete] per burst
        self._late_send[kind] = send

        async def send_late(transaction):
            latency = self.memory_latency[kind]
            if latency is None and not late:
                await send(transaction)
                return
            if kind == "r" and late and not late[-1][3]:
                burst = late[-1]
                burst[2].append(transaction)
            else:
                first, last = latency or (0, 0)
                due = self.cycle + self.rng.randint(first, last)
                if kind == "r" and self.reads_in_order and late:
                    due = max(due, late[-1][0])
                burst = [due, next(self._late_order), [transaction], False]
                late.append(burst)
            burst[3] = kind == "b" or bool(transaction.rlast)
            if self._late_sender is None:
                self._late_sender = cocotb.start_soon(self._send_late())

        channel.send = send_late

    async def _send_late(self):
        edge = RisingEdge(self.dut.clk)
        while True:
            await edge
            for kind, late in self._late.items():
                due = sorted((burst for burst in late if burst[3] and burst[0] <= self.cycle),
                             key=lambda burst: burst[:2])
                for burst in due:
                    late.remove(burst)
                    for transaction in burst[2]:
                        await self._late_send[kind](transaction)

    def _drop_late_responses(self):
        if self._late_sender is not None:
            self._late_sender.cancel()
            self._late_sender = None
        for late in self._late.values():
            late.clear()

    def fail_next_fill(self, addr, resp=SLVERR):
        """Answer the next fill of the line with resp on both beats, and later fills as usual."""
        self.fill_faults[addr & ~(LINE_BYTES - 1)] = resp

    def hold_downstream(self, channels, held=True):
        """Stall downstream channels completely, or release them."""
        sources = {
            "aw": self.ram.write_if.aw_channel, "w": self.ram.write_if.w_channel,
            "b": self.ram.write_if.b_channel, "ar": self.ram.read_if.ar_channel,
            "r": self.ram.read_if.r_channel,
        }
        for channel in channels:
            sources[channel].clear_pause_generator()
            sources[channel].pause = held

    # REQUESTS
    def preload(self, addr, data):
        self.model.preload(addr, data)
        self.ram.write(addr & ~(LINE_BYTES - 1), data)

    def write(self, addr, beats, identifier=0, length=None, size=5, burst=INCR, lock=0, delay=0):
        """Write given as (data, strobes) per beat."""
        length = len(beats) - 1 if length is None else length
        transaction = self._transaction("write", addr, identifier, length, size, burst, lock, delay)
        transaction.beats = list(beats)
        self.upstream.submit(transaction)
        return transaction

    def write_line(self, addr, data, identifier=0, lock=0, delay=0):
        addr &= ~(LINE_BYTES - 1)
        beats = [(int.from_bytes(data[32 * half:32 * half + 32], "little"), FULL_STROBES) for half in (0, 1)]
        return self.write(addr, beats, identifier, lock=lock, delay=delay)

    def write_partial(self, addr, data, identifier=0, size=5, burst=INCR, strobes=None, lock=0, delay=0):
        """Single-beat write of the 32-byte half holding addr, strobes limited to the legal lanes."""
        request = Burst(addr, 0, size, burst)
        legal = lane_strobes(request, 0)
        strobes = legal if strobes is None else strobes & legal
        return self.write(addr, [(data, strobes)], identifier, length=0, size=size, burst=burst, lock=lock,
                          delay=delay)

    async def wait(self, transactions, limit=None):
        """Wait for transactions to complete, bounded by the watchdog."""
        limit = limit or self.watchdog * 4 + 1000
        start = self.cycle
        for transaction in transactions:
            while not transaction.on_done.is_set():
                await RisingEdge(self.dut.clk)
                self._stop_on_watchdog()
                if self.cycle - start > limit:
                    self.error(f"{transaction.describe()} not done after {limit} cycles")
                    self.check()
        self.check()

    def _stop_on_watchdog(self):
        # A request past the watchdog fails the test at once, instead of after the wait limit or the
        # suite's wall-clock limit.
        if self.watchdog_fired:
            self.check()

    # READ-BACK
    async def read_back(self, lines, identifier=0):
        """Read every line again and compare with the model."""
        transactions = [self.read(line, identifier) for line in sorted(set(lines))]
        await self.wait(transactions)
        return transactions

    # APB
    def apb_idle(self):
        dut = self.dut
        for name in ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot"):
            getattr(dut, f"s_apb_{name}").value = 0

    @property
    def apb(self):
        """cocotbext-apb master for ordinary register accesses."""
        if self._apb_master is None:
            self._apb_master = ApbMaster(self.apb_bus, self.dut.clk)
        return self._apb_master

    async def apb_access(self, write, addr, data=0, strobes=0xF, limit=64):
        """Cycle-exact APB access started at the next edge: (prdata, pslverr, access cycles)."""
        dut = self.dut
        if self._apb_master is not None:
            # The master drops PSEL one edge after its last access, which would cut into this one.
            await self._apb_master.wait()
            await self.cycles(2)
        dut.s_apb_psel.value = 1
        dut.s_apb_penable.value = 0
        dut.s_apb_pwrite.value = int(write)
        dut.s_apb_paddr.value = addr
        dut.s_apb_pwdata.value = data
        dut.s_apb_pstrb.value = strobes if write else 0
        await RisingEdge(dut.clk)
        dut.s_apb_penable.value = 1
        for waited in range(1, limit + 1):
            await RisingEdge(dut.clk)
            if sample(dut.s_apb_pready):
                result = (sample(dut.s_apb_prdata), sample(dut.s_apb_pslverr), waited)
                self.apb_idle()
                cover_points.sample_apb(write, result[1])
                return result
        self.apb_idle()
        self.error(f"APB access to {addr:#x} got no PREADY in {limit} cycles")
        return None, None, limit

    def _int(self, value):
        return int.from_bytes(value, "little") if isinstance(value, (bytes, bytearray)) else int(value)

    async def reg_read(self, name_or_offset, busy=False):
        """Register read through the cocotbext-apb master, PSLVERR as the register model predicts."""
        offset = OFFSET.get(name_or_offset, name_or_offset)
        error = access_error(offset, False, busy)
        value = self._int(await self.apb.read(offset, error_expected=error))
        cover_points.sample_apb(False, int(error))
        return value

    async def reg_write(self, name_or_offset, value, strobes=0xF, busy=False):
        offset = OFFSET.get(name_or_offset, name_or_offset)
        error = access_error(offset, True, busy)
        await self.apb.write(offset, value & 0xFFFFFFFF, strb=strobes, error_expected=error)
        cover_points.sample_apb(True, int(error))

    async def set_ctrl(self, value):
        """Write CTRL and let the model follow COMP_EN from the same edge on."""
        await self.reg_write("CTRL", value)
        self.model.compression = bool(value & 0x2)

    async def wait_maint(self, limit=20000):
        """Poll MAINT_STATUS until BUSY clears. Returns the cycles waited."""
        start = self.cycle
        while await self.reg_read("MAINT_STATUS") & MAINT_BUSY:
            if self.cycle - start > limit:
                self.error(f"MAINT_STATUS.BUSY still set {limit} cycles after the command")
                self.check()
        return self.cycle - start

    async def maint(self, set_index, way, flush, limit=20000):
        await self.reg_write("MAINT_CMD", maint_command(set_index, way, flush))
        return await self.wait_maint(limit)

    async def maint_set(self, set_index, flush, limit=20000):
        """Clean or flush every way of a set, one command at a time."""
        for way in range(8):
            await self.maint(set_index, way, flush, limit)

    def memory_line(self, addr):
        return bytes(self.ram.read(addr & ~(LINE_BYTES - 1), LINE_BYTES))

    def occupancy(self, lines):
        """CNT_LINES and CNT_SEGS the model expects when exactly these lines are resident."""
        lines = {line & ~(LINE_BYTES - 1) for line in lines}
        return len(lines), sum(self.model.stored_size(line) for line in lines)

    async def evict_until(self, rng, set_index, first_tag, condition, limit=64, contents=None):
        """Write new lines into the set one at a time until the condition holds. Returns the lines."""
        lines = []
        for index in range(limit):
            line = (first_tag + index // 4) << 18 | set_index << 8 | (index % 4) << 6
            data = contents(rng) if contents else bytes(rng.getrandbits(8) for _ in range(LINE_BYTES))
            lines.append(line)
            self.write_line(line, data, identifier=index % 4)
            await self.cycles(8)
            if condition():
                return lines
        self.error(f"the condition was not met after {limit} writes to set {set_index}")
        self.check()
