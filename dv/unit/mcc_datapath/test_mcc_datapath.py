"""Data path and downstream AXI master against an AXI memory model."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly
from cocotbext.axi import AxiBus
from cocotbext.axi.axi_ram import AxiRamRead, AxiRamWrite
from cocotbext.axi.memory import Memory

SEG_BYTES = 16
BEAT_BYTES = 32
LINE_BYTES = 64
PAGE_BYTES = 4096
MEM_BYTES = 1 << 20
TAGS = 32
DPD_READ, DPD_MERGE, DPD_WRITE = 0, 1, 2
DST_R, DST_MERGE = 1, 2
OKAY, SLVERR = 0, 2
ERR_DATA_READ, ERR_DATA_WRITE = 1, 2
PIPELINE_DEPTH = 3  # cycles from admission to the command, so four commands in flight
RESERVE = 4
MEMORY_LATENCY = 53  # cycles, about 100 ns
CLIENT_META, CLIENT_POOL = 1, 2

# Fixed latencies of the data path and the master together, in cycles.
AR_AFTER_CMD = 1
RET_AFTER_LAST_BEAT = 2
ADDED_LIMIT = 14  # the specification's limit on the whole controller

# Cycle watchdog of every test, about 14 times the longest passing run. A command that never
# completes holds its tag, and the tag wait would otherwise spin until the wall-clock limit.
WATCHDOG_US = 100


def line_beats(addr, size):
    first = addr // BEAT_BYTES
    last = (addr + SEG_BYTES * size - 1) // BEAT_BYTES
    return last - first + 1


def expected_line(image, addr, size):
    data = bytes(image[addr : addr + SEG_BYTES * size])
    return int.from_bytes(data + bytes(LINE_BYTES - len(data)), "little")


def random_payload(rng, size):
    return rng.getrandbits(8 * SEG_BYTES * size)


def packed_layout(rng, base, count):
    """Lines packed back to back from base, as in a page's packed area, none across a page."""
    lines = []
    addr = base
    for _ in range(count):
        size = rng.randint(1, 4)
        if addr // PAGE_BYTES != (addr + SEG_BYTES * size - 1) // PAGE_BYTES:
            addr = (addr // PAGE_BYTES + 1) * PAGE_BYTES
        lines.append((addr, size))
        addr += SEG_BYTES * size
    return lines, addr


class FaultRamWrite(AxiRamWrite):
    def __init__(self, faults, *args, **kwargs):
        self.faults = faults
        super().__init__(*args, **kwargs)

    async def _write(self, address, data):
        if address // BEAT_BYTES in self.faults:
            raise ValueError("write fault")
        await super()._write(address, data)


class FaultRamRead(AxiRamRead):
    def __init__(self, faults, *args, **kwargs):
        self.faults = faults
        super().__init__(*args, **kwargs)

    async def _read(self, address, length):
        if address // BEAT_BYTES in self.faults:
            raise ValueError("read fault")
        return await super()._read(address, length)


class FaultRam(Memory):
    """AXI memory whose beats in faults answer SLVERR."""

    def __init__(self, dut):
        super().__init__(MEM_BYTES)
        self.faults = set()
        bus = AxiBus.from_prefix(dut, "m_axi")
        self.write_if = FaultRamWrite(
            self.faults, bus.write, dut.clk, dut.rst_n, reset_active_level=False, mem=self.mem
        )
        self.read_if = FaultRamRead(
            self.faults, bus.read, dut.clk, dut.rst_n, reset_active_level=False, mem=self.mem
        )

    def channels(self):
        return [
            self.read_if.ar_channel,
            self.read_if.r_channel,
            self.write_if.aw_channel,
            self.write_if.w_channel,
            self.write_if.b_channel,
        ]

    def set_backpressure(self, rng, busy):
        for channel in self.channels():
            if busy:
                seed = rng.getrandbits(32)
                channel.set_pause_generator(self._pauses(random.Random(seed), busy))
            else:
                channel.clear_pause_generator()
                channel.pause = False

    @staticmethod
    def _pauses(rng, busy):
        while True:
            yield rng.random() < busy


class ReorderMemory:
    """AXI memory that answers IDs out of order and interleaves the beats of read bursts."""

    def __init__(self, dut, rng, latency=0, in_order=False):
        self.dut = dut
        self.rng = rng
        self.latency = latency  # cycles from AR to the first beat
        self.in_order = in_order  # answer the oldest read first
        self.cycle = 0
        self.sequence = 0
        self.mem = bytearray(MEM_BYTES)
        self.faults = set()
        self.busy = 0.0
        self.reads = {}  # ID -> open bursts in order
        self.aws = deque()  # AW bursts waiting for their W beats
        self.w_bursts = deque()  # complete W bursts waiting for their AW
        self.w_current = []
        self.responses = {}  # ID -> B responses in order
        self.r_beat = None
        self.b_beat = None
        self.hold = False  # present no response
        self.together = False  # present a read beat only with a write response

    def read(self, address, length):
        return bytes(self.mem[address : address + length])

    def write(self, address, data):
        self.mem[address : address + len(data)] = data

    def set_backpressure(self, rng, busy):
        self.busy = busy

    def ready(self):
        return int(self.rng.random() >= self.busy)

    def drive(self):
        dut = self.dut
        dut.m_axi_arready.value = self.ready()
        dut.m_axi_awready.value = self.ready()
        dut.m_axi_wready.value = self.ready()
        self.cycle += 1
        reads = [
            ident for ident, bursts in self.reads.items()
            if bursts and (bursts[0]["next"] or bursts[0]["due"] <= self.cycle)
        ]
        if self.in_order and reads:
            reads = [min(reads, key=lambda ident: self.reads[ident][0]["order"])]
        writes = [ident for ident, queue in self.responses.items() if queue]
        self.r_beat = None
        self.b_beat = None
        if self.together:
            if reads and writes:
                self.r_beat = self.rng.choice(reads)
                self.b_beat = self.rng.choice(writes)
                self.together = False
        elif not self.hold:
            if reads and self.ready():
                self.r_beat = self.rng.choice(reads)
            if writes and self.ready():
                self.b_beat = self.rng.choice(writes)
        dut.m_axi_rvalid.value = int(self.r_beat is not None)
        if self.r_beat is not None:
            burst = self.reads[self.r_beat][0]
            addr = burst["addr"] + BEAT_BYTES * burst["next"]
            fault = addr // BEAT_BYTES in self.faults
            data = 0 if fault else int.from_bytes(self.mem[addr : addr + BEAT_BYTES], "little")
            dut.m_axi_rid.value = self.r_beat
            dut.m_axi_rdata.value = data
            dut.m_axi_rresp.value = SLVERR if fault else OKAY
            dut.m_axi_rlast.value = int(burst["next"] == burst["beats"] - 1)
        dut.m_axi_bvalid.value = int(self.b_beat is not None)
        if self.b_beat is not None:
            dut.m_axi_bid.value = self.b_beat
            dut.m_axi_bresp.value = self.responses[self.b_beat][0]

    def sample(self):
        dut = self.dut
        if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value):
            assert int(dut.m_axi_arsize.value) == 5 and int(dut.m_axi_arburst.value) == 1
            ident = int(dut.m_axi_arid.value)
            burst = {
                "addr": int(dut.m_axi_araddr.value), "beats": int(dut.m_axi_arlen.value) + 1, "next": 0,
                "due": self.cycle + self.latency, "order": self.sequence,
            }
            self.sequence += 1
            self.reads.setdefault(ident, deque()).append(burst)
        if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value):
            assert int(dut.m_axi_awsize.value) == 5 and int(dut.m_axi_awburst.value) == 1
            self.aws.append((int(dut.m_axi_awid.value), int(dut.m_axi_awaddr.value), int(dut.m_axi_awlen.value) + 1))
        if int(dut.m_axi_wvalid.value) and int(dut.m_axi_wready.value):
            self.w_current.append((int(dut.m_axi_wdata.value), int(dut.m_axi_wstrb.value)))
            if int(dut.m_axi_wlast.value):
                self.w_bursts.append(self.w_current)
                self.w_current = []
        while self.aws and self.w_bursts:
            ident, addr, beats = self.aws.popleft()
            data = self.w_bursts.popleft()
            assert len(data) == beats, f"{len(data)} W beats for an AW of {beats}"
            resp = OKAY
            for index, (word, strb) in enumerate(data):
                beat_addr = addr + BEAT_BYTES * index
                if beat_addr // BEAT_BYTES in self.faults:
                    resp = SLVERR
                    continue
                for i in range(BEAT_BYTES):
                    if strb >> i & 1:
                        self.mem[beat_addr + i] = word >> (8 * i) & 0xFF
            self.responses.setdefault(ident, deque()).append(resp)
        if self.r_beat is not None:
            burst = self.reads[self.r_beat][0]
            burst["next"] += 1
            if burst["next"] == burst["beats"]:
                self.reads[self.r_beat].popleft()
        if self.b_beat is not None:
            self.responses[self.b_beat].popleft()


class Client:
    """Metadata or free-list client: one burst at a time with its own IDs."""

    def __init__(self, bench, prefix, region, rng):
        self.bench = bench
        self.prefix = prefix
        self.region = region
        self.rng = rng
        self.enabled = False
        self.state = "idle"
        self.op = None
        self.beats_seen = []
        self.done = 0

    def sig(self, name):
        return getattr(self.bench.dut, f"{self.prefix}_{name}")

    def idle(self):
        for name in ("ar_valid", "aw_valid", "w_valid", "ar_id", "aw_id", "ar_len", "aw_len",
                     "ar_addr", "aw_addr", "w_data", "w_strb", "w_last"):
            self.sig(name).value = 0
        self.state = "idle"

    def new_op(self):
        # Metadata entries are 2-beat lines, free-list transfers single beats.
        beats = self.rng.randint(1, 2)
        step = BEAT_BYTES * beats
        addr = self.rng.randrange(self.region[0] // step, self.region[1] // step) * step
        ident = self.rng.randrange(16)
        if self.rng.random() < 0.5:
            data = [self.rng.getrandbits(256) for _ in range(beats)]
            strb = [self.rng.getrandbits(32) for _ in range(beats)]
            self.op = ("write", addr, beats, ident, data, strb)
            self.state = "aw"
        else:
            self.op = ("read", addr, beats, ident)
            self.beats_seen = []
            self.state = "ar"
        self.w_index = 0

    def drive(self):
        if self.state == "idle" and self.enabled and self.rng.random() < 0.3:
            self.new_op()
        if self.state == "idle":
            for name in ("ar_valid", "aw_valid", "w_valid"):
                self.sig(name).value = 0
            return
        kind, addr, beats, ident = self.op[:4]
        self.sig("ar_valid").value = int(self.state == "ar")
        self.sig("aw_valid").value = int(self.state == "aw")
        self.sig("w_valid").value = int(self.state == "w")
        if self.state == "ar":
            self.sig("ar_id").value = ident
            self.sig("ar_addr").value = addr
            self.sig("ar_len").value = beats - 1
        if self.state == "aw":
            self.sig("aw_id").value = ident
            self.sig("aw_addr").value = addr
            self.sig("aw_len").value = beats - 1
        if self.state == "w":
            self.sig("w_data").value = self.op[4][self.w_index]
            self.sig("w_strb").value = self.op[5][self.w_index]
            self.sig("w_last").value = int(self.w_index == beats - 1)

    def sample(self):
        if self.state == "idle":
            return
        kind, addr, beats, ident = self.op[:4]
        if self.state == "ar" and int(self.sig("ar_ready").value):
            self.state = "r"
        elif self.state == "aw" and int(self.sig("aw_ready").value):
            self.state = "w"
        elif self.state == "w" and int(self.sig("w_ready").value):
            data, strb = self.op[4][self.w_index], self.op[5][self.w_index]
            beat_addr = addr + BEAT_BYTES * self.w_index
            for i in range(BEAT_BYTES):
                if strb >> i & 1:
                    self.bench.image[beat_addr + i] = data >> (8 * i) & 0xFF
            self.w_index += 1
            if self.w_index == beats:
                self.state = "b"
        if int(self.sig("r_valid").value):
            assert self.state == "r", f"{self.prefix}: read data with no read open"
            assert int(self.sig("r_id").value) == ident
            assert int(self.sig("r_resp").value) == OKAY
            beat_addr = addr + BEAT_BYTES * len(self.beats_seen)
            expected = int.from_bytes(bytes(self.bench.image[beat_addr : beat_addr + BEAT_BYTES]), "little")
            assert int(self.sig("r_data").value) == expected, f"{self.prefix}: read data at {beat_addr:#x}"
            self.beats_seen.append(expected)
            last = len(self.beats_seen) == beats
            assert int(self.sig("r_last").value) == int(last)
            if last:
                self.done += 1
                self.state = "idle"
        if int(self.sig("b_valid").value):
            assert self.state == "b", f"{self.prefix}: write response with no write open"
            assert int(self.sig("b_id").value) == ident
            assert int(self.sig("b_resp").value) == OKAY
            self.done += 1
            self.state = "idle"


class Bench:
    def __init__(self, dut, reorder=False, latency=0):
        self.dut = dut
        self.rng = random.Random(cocotb.RANDOM_SEED)
        self.reorder = reorder
        self.drain_page = 0
        if reorder:
            self.ram = ReorderMemory(dut, random.Random(self.rng.getrandbits(32)), latency, in_order=latency > 0)
        else:
            self.ram = FaultRam(dut)
        self.image = bytearray(MEM_BYTES)
        self.cycle = 0
        self.admitted = deque()  # (cycle to send, command)
        self.waiting = deque()  # commands not yet admitted
        self.free_tags = list(range(TAGS))
        self.open = {}  # tag -> commands in order
        self.reuse_tags = False  # tags repeat, and completions come in order per tag
        self.next_tag = 0
        self.rp_waiting = deque()
        self.rp_open = {}  # line -> command
        self.space = 0
        self.events = []
        self.errors = []
        self.ar_log = []  # cycles of downstream AR handshakes
        self.r_last_log = []  # cycles of downstream last read beats
        self.ret_log = []  # cycles of read returns
        self.cmd_log = {}  # tag -> cycle the command was sent
        self.r_beat_cycles = []
        self.completed = 0
        self.failures = []
        self.meta = Client(self, "meta", (0x80000, 0x90000), random.Random(self.rng.getrandbits(32)))
        self.pool = Client(self, "pool", (0x90000, 0xA0000), random.Random(self.rng.getrandbits(32)))

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns").start())
        self.idle_inputs()
        await self.reset()
        cocotb.start_soon(self.loop())

    def idle_inputs(self):
        dut = self.dut
        dut.dp_cmd_valid.value = 0
        dut.dp_cmd_dst.value = 0
        dut.dp_cmd_tag.value = 0
        dut.dp_cmd_page.value = 0
        dut.dp_cmd_addr.value = 0
        dut.dp_cmd_size.value = 1
        dut.dp_cmd_payload.value = 0
        dut.rp_cmd_valid.value = 0
        dut.rp_cmd_write.value = 0
        dut.rp_cmd_line.value = 0
        dut.rp_cmd_addr.value = 0
        dut.rp_cmd_size.value = 1
        dut.rp_cmd_payload.value = 0
        dut.rp_drain_page.value = self.drain_page
        if self.reorder:
            for name in ("arready", "awready", "wready", "rvalid", "bvalid"):
                getattr(dut, f"m_axi_{name}").value = 0
        self.meta.idle()
        self.pool.idle()

    async def reset(self, cycles=4):
        self.dut.rst_n.value = 0
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
            self.idle_inputs()
        self.dut.rst_n.value = 1

    # PER-CYCLE LOOP
    # Inputs change at the falling edge, and the values seen in ReadOnly after it are those the
    # design samples at the next rising edge.
    async def loop(self):
        while True:
            await FallingEdge(self.dut.clk)
            self.cycle += 1
            self.drive()
            await ReadOnly()
            self.sample()

    def drive(self):
        dut = self.dut
        # Pipeline model: a command is admitted when space is high in this cycle and leaves
        # PIPELINE_DEPTH cycles later, so four commands can be in flight.
        self.space = int(dut.dp_cmd_space.value)
        if self.waiting and self.space:
            self.admitted.append((self.cycle + PIPELINE_DEPTH, self.waiting.popleft()))
        if self.admitted and self.admitted[0][0] == self.cycle:
            _, command = self.admitted.popleft()
            dut.dp_cmd_valid.value = 1
            dut.dp_cmd_dst.value = command["dst"]
            dut.dp_cmd_tag.value = command["tag"]
            dut.dp_cmd_page.value = command["page"]
            dut.dp_cmd_addr.value = command["addr"]
            dut.dp_cmd_size.value = command["size"]
            dut.dp_cmd_payload.value = command.get("payload", 0)
            self.cmd_log[command["tag"]] = self.cycle
            if command["dst"] == DPD_WRITE:
                self.apply_write(command["addr"], command["size"], command["payload"])
        else:
            dut.dp_cmd_valid.value = 0
        if self.rp_waiting:
            command = self.rp_waiting[0]
            dut.rp_cmd_valid.value = 1
            dut.rp_cmd_write.value = int(command["write"])
            dut.rp_cmd_line.value = command["line"]
            dut.rp_cmd_addr.value = command["addr"]
            dut.rp_cmd_size.value = command["size"]
            dut.rp_cmd_payload.value = command.get("payload", 0)
        else:
            dut.rp_cmd_valid.value = 0
        dut.rp_drain_page.value = self.drain_page
        self.meta.drive()
        self.pool.drive()
        if self.reorder:
            self.ram.drive()

    def apply_write(self, addr, size, payload):
        if any((addr + SEG_BYTES * k) // BEAT_BYTES in self.ram.faults for k in range(size)):
            return
        self.image[addr : addr + SEG_BYTES * size] = payload.to_bytes(SEG_BYTES * size, "little")

    def sample(self):
        dut = self.dut
        # Outputs seen while reset is driven belong to traffic that the reset drops.
        if not int(dut.rst_n.value):
            return
        if self.rp_waiting and int(dut.rp_cmd_ready.value):
            command = self.rp_waiting.popleft()
            self.rp_open[command["line"]] = command
            if command["write"]:
                self.apply_write(command["addr"], command["size"], command["payload"])
        if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value):
            self.ar_log.append((self.cycle, int(dut.m_axi_arid.value) >> 4))
        if int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value):
            self.r_beat_cycles.append(self.cycle)
            if int(dut.m_axi_rlast.value):
                self.r_last_log.append((self.cycle, int(dut.m_axi_rid.value) >> 4))
        if int(dut.rd_ret_valid.value):
            self.ret_log.append(self.cycle)
            tag = int(dut.rd_ret_dst_idx.value)
            command = self.finish(tag)
            assert command["dst"] != DPD_WRITE, f"read return for write tag {tag}"
            assert not command.get("fault"), f"read return for failing read tag {tag}"
            assert int(dut.rd_ret_size.value) == command["size"]
            assert int(dut.rd_ret_dst.value) == (DST_MERGE if command["dst"] == DPD_MERGE else DST_R)
            got = int(dut.rd_ret_data.value)
            assert got == command["expected"], (
                f"tag {tag} at {command['addr']:#x} size {command['size']}: "
                f"got {got:#x}, expected {command['expected']:#x}"
            )
        if int(dut.rd_err_valid.value):
            tag = int(dut.rd_err_tag.value)
            command = self.finish(tag)
            assert command["dst"] != DPD_WRITE and command.get("fault"), f"unexpected read error, tag {tag}"
            assert int(dut.rd_err_resp.value) == SLVERR
        if int(dut.wr_done_valid.value):
            tag = int(dut.wr_done_tag.value)
            command = self.finish(tag)
            assert command["dst"] == DPD_WRITE, f"write completion for read tag {tag}"
            expected = SLVERR if command.get("fault") else OKAY
            assert int(dut.wr_done_resp.value) == expected
        if int(dut.rp_gather_valid.value):
            line = int(dut.rp_gather_line.value)
            command = self.rp_open.pop(line)
            assert not command["write"]
            if command.get("fault"):
                assert int(dut.rp_gather_resp.value) == SLVERR
            else:
                assert int(dut.rp_gather_resp.value) == OKAY
                assert int(dut.rp_gather_payload.value) == command["expected"], f"gather of line {line}"
            self.completed += 1
        if int(dut.rp_wdone_valid.value):
            line = int(dut.rp_wdone_line.value)
            command = self.rp_open.pop(line)
            assert command["write"]
            assert int(dut.rp_wdone_resp.value) == (SLVERR if command.get("fault") else OKAY)
            self.completed += 1
        if int(dut.err_valid.value):
            self.errors.append((int(dut.err_code.value), int(dut.err_addr.value)))
        assert not int(dut.count_any.value)
        self.meta.sample()
        self.pool.sample()
        if self.reorder:
            self.ram.sample()

    def finish(self, tag):
        assert tag in self.open, f"completion for tag {tag} with nothing open"
        command = self.open[tag].popleft()
        if not self.open[tag]:
            del self.open[tag]
        if not self.reuse_tags:
            self.free_tags.append(tag)
        self.completed += 1
        return command

    # COMMANDS
    def faulty(self, addr, size):
        return any((addr + SEG_BYTES * k) // BEAT_BYTES in self.ram.faults for k in range(size))

    async def get_tag(self):
        if self.reuse_tags:
            self.next_tag = (self.next_tag + 1) % TAGS
            return self.next_tag
        while not self.free_tags:
            await FallingEdge(self.dut.clk)
        return self.free_tags.pop(self.rng.randrange(len(self.free_tags)))

    async def read(self, addr, size, page=0, merge=False):
        tag = await self.get_tag()
        command = {"dst": DPD_MERGE if merge else DPD_READ, "tag": tag, "page": page, "addr": addr,
                   "size": size, "fault": self.faulty(addr, size)}
        command["expected"] = expected_line(self.image, addr, size)
        self.open.setdefault(tag, deque()).append(command)
        self.waiting.append(command)
        return command

    async def write(self, addr, size, payload, page=0):
        tag = await self.get_tag()
        command = {"dst": DPD_WRITE, "tag": tag, "page": page, "addr": addr, "size": size,
                   "payload": payload, "fault": self.faulty(addr, size)}
        self.open.setdefault(tag, deque()).append(command)
        self.waiting.append(command)
        return command

    def gather(self, line, addr, size):
        command = {"write": False, "line": line, "addr": addr, "size": size,
                   "fault": self.faulty(addr, size), "expected": expected_line(self.image, addr, size)}
        self.rp_waiting.append(command)
        return command

    def writeout(self, line, addr, size, payload):
        command = {"write": True, "line": line, "addr": addr, "size": size, "payload": payload,
                   "fault": self.faulty(addr, size)}
        self.rp_waiting.append(command)
        return command

    def is_open(self, command):
        return any(c is command for c in self.open.get(command["tag"], ()))

    def busy(self):
        return bool(self.open or self.rp_open or self.rp_waiting or self.waiting or self.admitted)

    async def drain(self, limit=20000):
        for _ in range(limit):
            if not self.busy():
                break
            await FallingEdge(self.dut.clk)
        assert not self.busy(), f"data path did not finish: {len(self.open)} open, {len(self.rp_open)} repack"
        for _ in range(8):
            await FallingEdge(self.dut.clk)

    async def settle_clients(self, limit=2000):
        self.meta.enabled = False
        self.pool.enabled = False
        for _ in range(limit):
            if self.meta.state == "idle" and self.pool.state == "idle":
                return
            await FallingEdge(self.dut.clk)
        assert False, "metadata or free-list client did not finish"

    def check_image(self, low, high):
        actual = self.ram.read(low, high - low)
        expected = bytes(self.image[low:high])
        if actual != expected:
            first = next(i for i in range(high - low) if actual[i] != expected[i])
            assert False, f"memory differs first at {low + first:#x}"

    def fill(self, low, high):
        data = self.rng.randbytes(high - low)
        self.ram.write(low, data)
        self.image[low:high] = data


async def start_bench(dut, reorder=False, latency=0):
    bench = Bench(dut, reorder, latency)
    await bench.start()
    bench.fill(0, 0xA0000)
    return bench


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_write_then_read(dut):
    """Packed lines are written with strobes on their segments only and read back aligned."""
    bench = await start_bench(dut)
    lines, _ = packed_layout(bench.rng, 0x1000, 120)
    order = list(lines)
    bench.rng.shuffle(order)
    for addr, size in order:
        await bench.write(addr, size, random_payload(bench.rng, size), page=1)
    await bench.drain()
    bench.check_image(0, 0x80000)
    order = list(lines)
    bench.rng.shuffle(order)
    for addr, size in order:
        await bench.read(addr, size, page=1, merge=bench.rng.random() < 0.3)
    await bench.drain()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_random_traffic(dut):
    """Mixed reads, writes, gathers and write-outs under backpressure, with the other clients busy."""
    bench = await start_bench(dut)
    await random_traffic(bench)


async def random_traffic(bench, steps=1500):
    bench.ram.set_backpressure(bench.rng, 0.3)
    bench.meta.enabled = True
    bench.pool.enabled = True
    lines, _ = packed_layout(bench.rng, 0x4000, 200)
    # Repack commands work on a region of their own, one command per line at a time.
    region, _ = packed_layout(bench.rng, 0x40000, 64)
    in_flight = {}
    for _ in range(steps):
        for addr in [a for a, c in in_flight.items() if not bench.is_open(c)]:
            del in_flight[addr]
        addr, size = bench.rng.choice(lines)
        if addr not in in_flight:
            roll = bench.rng.random()
            if roll < 0.45:
                in_flight[addr] = await bench.write(addr, size, random_payload(bench.rng, size))
            elif roll < 0.9:
                in_flight[addr] = await bench.read(addr, size, merge=bench.rng.random() < 0.5)
        line = bench.rng.randrange(len(region))
        queued = {command["line"] for command in bench.rp_waiting}
        if bench.rng.random() < 0.2 and line not in bench.rp_open and line not in queued:
            addr, size = region[line]
            if bench.rng.random() < 0.5:
                bench.writeout(line, addr, size, random_payload(bench.rng, size))
            else:
                bench.gather(line, addr, size)
        if bench.rng.random() < 0.3:
            await FallingEdge(bench.dut.clk)
    await bench.settle_clients()
    await bench.drain()
    bench.ram.set_backpressure(bench.rng, 0)
    bench.check_image(0, 0x80000)
    assert not bench.errors, f"unexpected error events {bench.errors}"
    bench.dut._log.info(
        "%d completions, meta client %d bursts, pool client %d bursts",
        bench.completed, bench.meta.done, bench.pool.done,
    )


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_read_latency(dut):
    """AR leaves a fixed cycle after the command, and the line a fixed two cycles after its last beat."""
    bench = await start_bench(dut)
    figures = {}
    for size in range(1, 5):
        for offset in (0, 1):
            for repeat in range(3):
                addr = 0x2000 + 0x100 * repeat + 0x40 * size + SEG_BYTES * offset
                ar_before = len(bench.ar_log)
                last_before = len(bench.r_last_log)
                ret_before = len(bench.ret_log)
                command = await bench.read(addr, size)
                await bench.drain()
                sent = bench.cmd_log[command["tag"]]
                assert len(bench.ar_log) == ar_before + 1 and len(bench.ret_log) == ret_before + 1
                ar_cycle = bench.ar_log[-1][0]
                last_cycle = bench.r_last_log[-1][0]
                ret_cycle = bench.ret_log[-1]
                assert len(bench.r_last_log) == last_before + 1
                figures.setdefault((size, offset), set()).add((ar_cycle - sent, ret_cycle - last_cycle))
    for (size, offset), seen in sorted(figures.items()):
        dut._log.info("size %d offset %d: AR after command, line after last beat %s", size, offset, seen)
        assert seen == {(AR_AFTER_CMD, RET_AFTER_LAST_BEAT)}, f"size {size} offset {offset}: {seen}"
    assert AR_AFTER_CMD + RET_AFTER_LAST_BEAT < ADDED_LIMIT


async def stream(bench, lines):
    bench.r_beat_cycles.clear()
    bench.ar_log.clear()
    for addr, size in lines:
        await bench.read(addr, size)
    await bench.drain()
    beats = sum(line_beats(a, s) for a, s in lines)
    assert len(bench.r_beat_cycles) == beats
    span = bench.r_beat_cycles[-1] - bench.r_beat_cycles[0] + 1
    return beats, span


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_read_stream(dut):
    """A stream of reads keeps the read data channel busy in every cycle."""
    bench = await start_bench(dut)
    one_beat = [(0x8000 + BEAT_BYTES * i, 2) for i in range(TAGS)]
    beats, span = await stream(bench, one_beat)
    dut._log.info("one-beat lines: %d beats in %d cycles", beats, span)
    assert span == beats, f"{span - beats} beat slots lost"
    ar_cycles = [c for c, _ in bench.ar_log]
    assert ar_cycles == list(range(ar_cycles[0], ar_cycles[0] + len(ar_cycles))), "AR not issued every cycle"
    lines, _ = packed_layout(bench.rng, 0x9000, TAGS)
    beats, span = await stream(bench, lines)
    dut._log.info("packed lines: %d beats in %d cycles", beats, span)
    assert span == beats, f"{span - beats} beat slots lost"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_space_reserve(dut):
    """With AR held off, space falls in time for every command still in the pipeline."""
    bench = await start_bench(dut)
    ar_channel = bench.ram.read_if.ar_channel
    ar_channel.pause = True
    aw_channel = bench.ram.write_if.aw_channel
    aw_channel.pause = True
    for i in range(12):
        await bench.read(0x3000 + LINE_BYTES * i, 4)
        await bench.write(0x5000 + LINE_BYTES * i, 3, random_payload(bench.rng, 3))
    lines, _ = packed_layout(bench.rng, 0x6000, 8)
    for line, (addr, size) in enumerate(lines):
        bench.gather(line, addr, size)
    lowered = None
    for _ in range(100):
        await FallingEdge(dut.clk)
        if not bench.space and lowered is None:
            lowered = bench.cycle
    assert lowered is not None, "space never fell"
    assert bench.waiting, "every command was admitted although AR and AW were held"
    ar_channel.pause = False
    aw_channel.pause = False
    await bench.drain()
    bench.check_image(0, 0x80000)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_drain_check(dut):
    """drain_busy covers queued and outstanding pipeline commands of the page, not repack commands."""
    bench = await start_bench(dut)
    r_channel = bench.ram.read_if.r_channel
    b_channel = bench.ram.write_if.b_channel
    r_channel.pause = True
    b_channel.pause = True
    bench.drain_page = 7
    await bench.read(0x2000, 2, page=7)
    await bench.write(0x2040, 3, random_payload(bench.rng, 3), page=8)
    bench.gather(0, 0x6000, 4)
    for _ in range(20):
        await FallingEdge(dut.clk)
    assert await drain_busy(bench, 7), "read of page 7 in flight but drain_busy low"
    assert await drain_busy(bench, 8), "write of page 8 in flight but drain_busy low"
    assert not await drain_busy(bench, 9), "no command of page 9, but drain_busy high"
    r_channel.pause = False
    for _ in range(20):
        await FallingEdge(dut.clk)
    assert not await drain_busy(bench, 7), "read of page 7 complete, but drain_busy high"
    assert await drain_busy(bench, 8), "write of page 8 waits for its response, but drain_busy low"
    b_channel.pause = False
    await bench.drain()
    assert not await drain_busy(bench, 8)


async def drain_busy(bench, page):
    bench.drain_page = page
    await FallingEdge(bench.dut.clk)
    await FallingEdge(bench.dut.clk)
    await ReadOnly()
    busy = int(bench.dut.rp_drain_busy.value)
    await FallingEdge(bench.dut.clk)
    return busy


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_errors(dut):
    """Failing beats give SLVERR completions, and error events for pipeline commands only."""
    bench = await start_bench(dut)
    lines, _ = packed_layout(bench.rng, 0xC000, 40)
    for addr, size in lines:
        if bench.rng.random() < 0.3:
            bench.ram.faults.add((addr + SEG_BYTES * bench.rng.randrange(size)) // BEAT_BYTES)
    expected_events = []
    for addr, size in lines:
        command = await bench.write(addr, size, random_payload(bench.rng, size))
        if command["fault"]:
            expected_events.append((ERR_DATA_WRITE, addr))
    await bench.drain()
    for addr, size in lines:
        command = await bench.read(addr, size)
        if command["fault"]:
            expected_events.append((ERR_DATA_READ, addr))
    await bench.drain()
    assert sorted(bench.errors) == sorted(expected_events), f"events {bench.errors}"
    bench.errors.clear()
    for line, (addr, size) in enumerate(lines[:32]):
        if line % 2:
            bench.gather(line, addr, size)
        else:
            bench.writeout(line, addr, size, random_payload(bench.rng, size))
    await bench.drain()
    assert not bench.errors, "repack commands raised error events"
    assert any(bench.faulty(a, s) for a, s in lines), "no failing line drawn"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_reset_mid_traffic(dut):
    """A reset in mid-traffic drops everything, and a command in the first cycle after it works."""
    bench = await start_bench(dut)
    bench.ram.set_backpressure(bench.rng, 0.2)
    lines, _ = packed_layout(bench.rng, 0x1000, 48)
    for addr, size in lines:
        await bench.write(addr, size, random_payload(bench.rng, size))
    for _ in range(bench.rng.randint(10, 30)):
        await FallingEdge(dut.clk)
    bench.meta.enabled = True
    for _ in range(10):
        await FallingEdge(dut.clk)
    # Reset, and forget what was in flight: memory keeps whatever was written.
    dut.rst_n.value = 0
    bench.waiting.clear()
    bench.admitted.clear()
    bench.open.clear()
    bench.rp_open.clear()
    bench.free_tags = list(range(TAGS))
    bench.meta.enabled = False
    bench.meta.state = "idle"
    bench.pool.state = "idle"
    for _ in range(4):
        await FallingEdge(dut.clk)
    bench.ram.set_backpressure(bench.rng, 0)
    bench.image[:] = bench.ram.read(0, MEM_BYTES)
    # The first command arrives in the first cycle after reset, ahead of the space flag.
    dut.rst_n.value = 1
    tag = bench.free_tags.pop()
    command = {"dst": DPD_READ, "tag": tag, "page": 0, "addr": lines[0][0], "size": lines[0][1],
               "fault": False, "expected": expected_line(bench.image, lines[0][0], lines[0][1])}
    bench.open[tag] = deque([command])
    bench.admitted.append((bench.cycle + 1, command))
    await bench.drain()
    for addr, size in lines:
        await bench.write(addr, size, random_payload(bench.rng, size))
    await bench.drain()
    for addr, size in lines:
        await bench.read(addr, size)
    await bench.drain()
    bench.check_image(0, 0x80000)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_reordered_memory(dut):
    """Random traffic against a memory that answers IDs out of order and interleaves read bursts."""
    bench = await start_bench(dut, reorder=True)
    await random_traffic(bench, steps=2500)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_errors_same_cycle(dut):
    """A failing read and a failing write completing in one cycle give two error events."""
    bench = await start_bench(dut, reorder=True)
    read_addr, write_addr = 0xD000, 0xD100
    bench.ram.faults.update({read_addr // BEAT_BYTES, write_addr // BEAT_BYTES})
    for _ in range(3):
        bench.ram.hold = True
        await bench.read(read_addr, 2)
        await bench.write(write_addr, 2, random_payload(bench.rng, 2))
        for _ in range(20):
            await FallingEdge(dut.clk)
        bench.ram.together = True
        bench.ram.hold = False
        await bench.drain()
    expected = [(ERR_DATA_READ, read_addr), (ERR_DATA_WRITE, write_addr)] * 3
    assert bench.errors == expected, f"events {bench.errors}"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_stream_memory_latency(dut):
    """With a memory latency of about 100 ns, a read stream at one command per cycle loses no beat slot."""
    bench = await start_bench(dut, reorder=True, latency=MEMORY_LATENCY)
    bench.reuse_tags = True
    one_beat = [(0x8000 + BEAT_BYTES * i, 2) for i in range(4 * MEMORY_LATENCY)]
    beats, span = await stream(bench, one_beat)
    dut._log.info("one-beat lines at %d cycles of latency: %d beats in %d cycles", MEMORY_LATENCY, beats, span)
    assert span == beats, f"{span - beats} beat slots lost"
    lines, _ = packed_layout(bench.rng, 0x10000, 4 * MEMORY_LATENCY)
    beats, span = await stream(bench, lines)
    dut._log.info("packed lines at %d cycles of latency: %d beats in %d cycles", MEMORY_LATENCY, beats, span)
    assert span == beats, f"{span - beats} beat slots lost"
