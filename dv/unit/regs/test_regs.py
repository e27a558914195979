"""Register block against a cycle model of the register map."""

import random
import re
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly
from cocotbext.apb import ApbBus, ApbMaster

import check_regs_header
from regs_model import (
    ID_VALUE,
    READ_ONLY,
    REGISTERS,
    RESET_VALUES,
    RegsModel,
)

OP_MAINT = 8
SRC_ENGINE = 1
SRC_MAINT = 4
SRC_MSHR = 3
RES_DONE = 0
RES_REPLAY = 5
RSN_MSHR_FULL = 1
RSN_WB_POOL = 3
RSN_ENGINE_BUSY = 4
RSN_SET_LOCKED = 5
WB_POOL = 4
SB_LINE_W = 2
LINES_DELTA_W = 7
SEGS_DELTA_W = 8
MAX_LINES = 32768
MAX_SEGS = 65536
UNMAPPED = [0x008, 0x00C, 0x014, 0x01C, 0x028, 0x02C, 0x038, 0x03C, 0x04C, 0x060, 0x100, 0xFFC]
UNALIGNED = [0x001, 0x002, 0x013, 0x05E]
ROOT = Path(__file__).resolve().parents[3]
WORD = (1 << 32) - 1


def sample(signal):
    """Integer value of a signal, or None when it holds X or Z."""
    try:
        return int(signal.value)
    except ValueError:
        return None


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.rng = random.Random(cocotb.RANDOM_SEED)
        self.model = RegsModel()
        self.errors = []
        self.cycle = 0
        self.idle_inputs()
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        self.apb = ApbMaster(ApbBus.from_prefix(dut, "s_apb"), dut.clk)
        cocotb.start_soon(self._monitor())

    # INPUTS
    def idle_inputs(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.maint_ready.value = 0
        self.idle_result()
        dut.init_done.value = 1
        dut.pool_avail.value = WB_POOL
        dut.engine_busy.value = 0
        dut.pool_turn_valid.value = 1
        dut.pool_turn_src.value = SRC_MAINT
        dut.lock_valid.value = 0
        dut.lock_set.value = 0
        dut.resv_valid.value = 0
        dut.resv_set.value = 0
        self.idle_events()

    def idle_result(self):
        dut = self.dut
        dut.res_valid.value = 0
        dut.res_src.value = 0
        dut.res_kind.value = 0
        dut.res_res.value = 0
        dut.res_reason.value = 0

    def idle_events(self):
        dut = self.dut
        dut.fill_err_valid.value = 0
        dut.fill_err_addr.value = 0
        dut.wb_err_valid.value = 0
        dut.wb_err_addr.value = 0
        dut.delta_valid.value = 0
        dut.lines_delta.value = 0
        dut.segs_delta.value = 0
        dut.compaction_done.value = 0
        dut.compaction_stall.value = 0

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    async def reset(self, cycles=4):
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        await self.cycles(cycles)
        self.dut.rst_n.value = 1
        await FallingEdge(self.dut.clk)

    # CYCLE MONITOR
    # Inputs are sampled at the falling edge, where they already hold what the next rising
    # edge will see, and the model steps with them.
    async def _monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            self.cycle += 1
            if sample(dut.rst_n) != 1:
                if self.model.in_reset and sample(dut.s_apb_pready) != 0:
                    self.error("PREADY high during reset")
                self.model.reset()
                continue
            self._check_outputs()
            self.model.step(self._inputs())

    def _inputs(self):
        dut = self.dut
        names = (
            "s_apb_psel", "s_apb_penable", "s_apb_pready", "s_apb_pwrite", "s_apb_paddr",
            "s_apb_pwdata", "s_apb_pstrb", "res_valid", "res_src", "res_res",
            "fill_err_valid", "fill_err_addr", "wb_err_valid", "wb_err_addr", "delta_valid",
            "lines_delta", "segs_delta", "compaction_done", "compaction_stall",
        )
        values = {name: sample(getattr(dut, name)) for name in names}
        values["lines_delta"] = signed(values["lines_delta"], LINES_DELTA_W)
        values["segs_delta"] = signed(values["segs_delta"], SEGS_DELTA_W)
        return values

    def _check_outputs(self):
        dut = self.dut
        model = self.model
        if model.ready != sample(dut.s_apb_pready):
            self.error(f"PREADY {sample(dut.s_apb_pready)}, expected {model.ready}")
        if model.irq != sample(dut.irq):
            self.error(f"irq {sample(dut.irq)}, expected {model.irq}")
        cfg = (sample(dut.cfg_compact_en) << 2) | (sample(dut.cfg_comp_en) << 1) | sample(dut.cfg_alloc_en)
        if cfg != model.cfg:
            self.error(f"cfg {cfg:#x}, expected {model.cfg:#x}")
        if sample(dut.maint_valid):
            fields = model.maint_fields
            expected = (fields & 0x3FF) << SB_LINE_W, fields >> 16 & 0x7, fields >> 24 & 1
            got = sample(dut.maint_addr), sample(dut.maint_way), sample(dut.maint_flush)
            if got != expected or not model.maint_busy:
                self.error(f"maintenance operation (addr, way, flush) {got}, expected {expected}")
        if not (sample(dut.s_apb_psel) and sample(dut.s_apb_penable) and model.ready):
            return
        addr = sample(dut.s_apb_paddr)
        write = sample(dut.s_apb_pwrite)
        expect_error = model.response_error
        if sample(dut.s_apb_pslverr) != int(expect_error):
            self.error(f"{'write' if write else 'read'} {addr:#05x}: PSLVERR {sample(dut.s_apb_pslverr)}, "
                       f"expected {int(expect_error)}")
        if not write:
            expected = model.response_data
            got = sample(dut.s_apb_prdata)
            if got != expected:
                self.error(f"read {addr:#05x}: {got}, expected {expected:#x}")

    def error(self, message):
        self.errors.append(f"cycle {self.cycle}: {message}")
        if len(self.errors) <= 20:
            self.dut._log.error(self.errors[-1])

    def check(self):
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"

    # APB ACCESS
    async def read(self, addr, error=False):
        data = await self.apb.read(addr, error_expected=error)
        return int.from_bytes(data, "little")

    async def write(self, addr, value, strb=-1, error=False):
        await self.apb.write(addr, value, strb=strb, error_expected=error)

    # EVENTS
    async def pulse(self, **signals):
        """Drive inputs for one cycle, from one falling edge to the next."""
        await FallingEdge(self.dut.clk)
        for name, value in signals.items():
            getattr(self.dut, name).value = value
        await FallingEdge(self.dut.clk)
        self.idle_events()


def signed(value, width):
    if value is None:
        return None
    return value - (1 << width) if value >> (width - 1) else value


async def start(dut):
    bench = Bench(dut)
    await bench.reset()
    return bench


@cocotb.test()
async def test_reset_values(dut):
    """Every register reads its reset value, and MAINT_CMD reads zero."""
    bench = await start(dut)
    for name, offset in REGISTERS.items():
        value = await bench.read(offset)
        assert value == RESET_VALUES[name], f"{name} reads {value:#x}, expected {RESET_VALUES[name]:#x}"
    assert await bench.read(REGISTERS["ID"]) == ID_VALUE
    assert int(dut.cfg_alloc_en.value) == 1 and int(dut.cfg_comp_en.value) == 1
    assert int(dut.cfg_compact_en.value) == 1
    assert int(dut.irq.value) == 0 and int(dut.maint_valid.value) == 0
    bench.check()


@cocotb.test()
async def test_access_types(dut):
    """RW registers keep written bits under PSTRB, RO writes fail and change nothing."""
    bench = await start(dut)

    # Read-write registers
    await bench.write(REGISTERS["CTRL"], 0xFFFF_FFFA)
    assert await bench.read(REGISTERS["CTRL"]) == 0x2
    assert int(dut.cfg_alloc_en.value) == 0 and int(dut.cfg_comp_en.value) == 1
    await bench.write(REGISTERS["CTRL"], 0x5, strb=0b1110)
    assert await bench.read(REGISTERS["CTRL"]) == 0x2
    await bench.write(REGISTERS["CTRL"], 0x5, strb=0b0001)
    assert await bench.read(REGISTERS["CTRL"]) == 0x5
    await bench.write(REGISTERS["IRQ_ENABLE"], 0xFFFF_FFFF)
    assert await bench.read(REGISTERS["IRQ_ENABLE"]) == 0x3
    await bench.write(REGISTERS["IRQ_ENABLE"], 0x0, strb=0b0010)
    assert await bench.read(REGISTERS["IRQ_ENABLE"]) == 0x3
    await bench.write(REGISTERS["IRQ_ENABLE"], 0x0)

    # Read-only registers
    for name in READ_ONLY:
        before = await bench.read(REGISTERS[name])
        await bench.write(REGISTERS[name], 0xFFFF_FFFF, error=True)
        assert await bench.read(REGISTERS[name]) == before, f"{name} changed by a failed write"

    # Write-only command reads zero
    assert await bench.read(REGISTERS["MAINT_CMD"]) == 0

    # PPROT is ignored
    for prot in range(8):
        data = await bench.apb.read(REGISTERS["ID"], prot=prot)
        assert int.from_bytes(data, "little") == ID_VALUE
    bench.check()


@cocotb.test()
async def test_unmapped(dut):
    """Unmapped and unaligned offsets answer PSLVERR with zero data and change nothing."""
    bench = await start(dut)
    snapshot = {name: await bench.read(offset) for name, offset in REGISTERS.items()}
    for addr in UNMAPPED + UNALIGNED:
        assert await bench.read(addr, error=True) == 0
        await bench.write(addr, 0xFFFF_FFFF, error=True)
    for _ in range(40):
        addr = bench.rng.randrange(0x060, 0x1000)
        assert await bench.read(addr, error=True) == 0
        await bench.write(addr, bench.rng.getrandbits(32), error=True)
    for name, offset in REGISTERS.items():
        assert await bench.read(offset) == snapshot[name], f"{name} changed by an unmapped access"
    assert int(dut.maint_valid.value) == 0
    bench.check()


@cocotb.test()
async def test_interrupt(dut):
    """IRQ_STATUS is write-1-to-clear, and irq is the registered OR of enabled status bits."""
    bench = await start(dut)
    await bench.write(REGISTERS["IRQ_ENABLE"], 0x1)

    # Disabled source
    await bench.pulse(wb_err_valid=1, wb_err_addr=0x123)
    await bench.cycles(3)
    assert await bench.read(REGISTERS["IRQ_STATUS"]) == 0x2
    assert int(dut.irq.value) == 0

    # Enabled source, two cycles from event to irq
    await bench.pulse(fill_err_valid=1, fill_err_addr=0x456)
    assert int(dut.irq.value) == 0
    await FallingEdge(dut.clk)
    assert int(dut.irq.value) == 1
    assert await bench.read(REGISTERS["IRQ_STATUS"]) == 0x3

    # Write 1 to clear, bits written 0 stay
    await bench.write(REGISTERS["IRQ_STATUS"], 0x2)
    assert await bench.read(REGISTERS["IRQ_STATUS"]) == 0x1
    assert int(dut.irq.value) == 1
    await bench.write(REGISTERS["IRQ_STATUS"], 0x1, strb=0b1110)
    assert await bench.read(REGISTERS["IRQ_STATUS"]) == 0x1
    await bench.write(REGISTERS["IRQ_STATUS"], 0x1)
    await bench.cycles(2)
    assert int(dut.irq.value) == 0

    # Enable after the event
    await bench.pulse(wb_err_valid=1, wb_err_addr=0x789)
    await bench.cycles(3)
    assert int(dut.irq.value) == 0
    await bench.write(REGISTERS["IRQ_ENABLE"], 0x2)
    await bench.cycles(2)
    assert int(dut.irq.value) == 1
    await bench.write(REGISTERS["IRQ_ENABLE"], 0x0)
    await bench.cycles(2)
    assert int(dut.irq.value) == 0
    bench.check()


@cocotb.test()
async def test_error_log(dut):
    """The first error is logged, simultaneous events log the fill first, and COUNT saturates."""
    bench = await start(dut)
    fill_addr = 0x3_1234_5678
    wb_addr = 0x2_8765_4321

    # Both events in one cycle
    await bench.pulse(fill_err_valid=1, fill_err_addr=fill_addr, wb_err_valid=1, wb_err_addr=wb_addr)
    await bench.cycles(1)
    assert await bench.read(REGISTERS["ERR_INFO"]) == (2 << 8) | 0x1
    byte_addr = fill_addr << 6
    assert await bench.read(REGISTERS["ERR_ADDR_LO"]) == byte_addr & 0xFFFF_FFFF
    assert await bench.read(REGISTERS["ERR_ADDR_HI"]) == byte_addr >> 32
    assert await bench.read(REGISTERS["IRQ_STATUS"]) == 0x3

    # Later errors count only
    await bench.pulse(wb_err_valid=1, wb_err_addr=wb_addr)
    assert await bench.read(REGISTERS["ERR_INFO"]) == (3 << 8) | 0x1
    assert await bench.read(REGISTERS["ERR_ADDR_LO"]) == byte_addr & 0xFFFF_FFFF

    # Writes other than bit 0 leave the log
    await bench.write(REGISTERS["ERR_INFO"], 0xFFFF_FFFE)
    await bench.write(REGISTERS["ERR_INFO"], 0x1, strb=0b1110)
    assert await bench.read(REGISTERS["ERR_INFO"]) == (3 << 8) | 0x1

    # Clear, then a write-back error alone
    await bench.write(REGISTERS["ERR_INFO"], 0x1)
    assert await bench.read(REGISTERS["ERR_INFO"]) == 0
    assert await bench.read(REGISTERS["ERR_ADDR_LO"]) == 0
    await bench.pulse(wb_err_valid=1, wb_err_addr=wb_addr)
    assert await bench.read(REGISTERS["ERR_INFO"]) == (1 << 8) | 0x3
    assert await bench.read(REGISTERS["ERR_ADDR_LO"]) == (wb_addr << 6) & 0xFFFF_FFFF
    assert await bench.read(REGISTERS["ERR_ADDR_HI"]) == (wb_addr << 6) >> 32

    # Saturation at 255
    await FallingEdge(dut.clk)
    for index in range(200):
        dut.fill_err_valid.value = 1
        dut.fill_err_addr.value = index
        dut.wb_err_valid.value = index & 1
        dut.wb_err_addr.value = index
        await FallingEdge(dut.clk)
    bench.idle_events()
    assert await bench.read(REGISTERS["ERR_INFO"]) == (255 << 8) | 0x3
    assert await bench.read(REGISTERS["ERR_ADDR_LO"]) == (wb_addr << 6) & 0xFFFF_FFFF
    bench.check()


@cocotb.test()
async def test_counters(dut):
    """Occupancy counters follow random signed deltas to both ends of their range."""
    bench = await start(dut)
    rng = bench.rng
    lines = 0
    segs = 0
    compactions = 0
    stalls = 0

    async def drive(cycles, lines_bias, segs_bias):
        nonlocal lines, segs, compactions, stalls
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            valid = rng.random() < 0.8
            line_step = max(-lines, min(MAX_LINES - lines, rng.randint(-32, 32) + lines_bias))
            seg_step = max(-segs, min(MAX_SEGS - segs, rng.randint(-64, 64) + segs_bias))
            dut.delta_valid.value = int(valid)
            dut.lines_delta.value = line_step & ((1 << LINES_DELTA_W) - 1)
            dut.segs_delta.value = seg_step & ((1 << SEGS_DELTA_W) - 1)
            if valid:
                lines += line_step
                segs += seg_step
            done = rng.random() < 0.1
            stall = rng.random() < 0.3
            dut.compaction_done.value = int(done)
            dut.compaction_stall.value = int(stall)
            compactions += done
            stalls += stall
        await FallingEdge(dut.clk)
        bench.idle_events()

    async def reads(stop):
        while not stop():
            name = rng.choice(["CNT_LINES", "CNT_SEGS", "CNT_COMPACTIONS", "CNT_COMPACT_STALL"])
            await bench.read(REGISTERS[name])

    # Up to both maxima, then down to zero, with reads throughout
    finished = False
    reader = cocotb.start_soon(reads(lambda: finished))
    while lines < MAX_LINES or segs < MAX_SEGS:
        await drive(50, 24, 48)
    await drive(20, 32, 64)
    assert (lines, segs) == (MAX_LINES, MAX_SEGS)
    assert await bench.read(REGISTERS["CNT_LINES"]) == MAX_LINES
    assert await bench.read(REGISTERS["CNT_SEGS"]) == MAX_SEGS
    while lines > 0 or segs > 0:
        await drive(50, -24, -48)
    await drive(500, 0, 0)
    finished = True
    await reader
    assert await bench.read(REGISTERS["CNT_LINES"]) == lines
    assert await bench.read(REGISTERS["CNT_SEGS"]) == segs
    assert await bench.read(REGISTERS["CNT_COMPACTIONS"]) == compactions
    assert await bench.read(REGISTERS["CNT_COMPACT_STALL"]) == stalls

    # Occupancy is not clearable, event counters clear on any write
    await bench.write(REGISTERS["CNT_LINES"], 0, error=True)
    await bench.write(REGISTERS["CNT_COMPACTIONS"], 0x1234_5678)
    await bench.write(REGISTERS["CNT_COMPACT_STALL"], 0x0, strb=0b0100)
    assert await bench.read(REGISTERS["CNT_COMPACTIONS"]) == 0
    assert await bench.read(REGISTERS["CNT_COMPACT_STALL"]) == 0
    await bench.write(REGISTERS["CNT_COMPACTIONS"], 0x0, strb=0)
    bench.check()


@cocotb.test()
async def test_counter_wrap(dut):
    """Event counters wrap from 2^32-1 to zero."""
    bench = await start(dut)
    top = (1 << 32) - 1
    dut.u_dut.compactions_q.value = top - 2
    dut.u_dut.compact_stall_q.value = top - 2
    bench.model.compactions = top - 2
    bench.model.compact_stall = top - 2
    await FallingEdge(dut.clk)
    dut.compaction_done.value = 1
    dut.compaction_stall.value = 1
    await bench.cycles(4)
    bench.idle_events()
    assert await bench.read(REGISTERS["CNT_COMPACTIONS"]) == 1
    assert await bench.read(REGISTERS["CNT_COMPACT_STALL"]) == 1
    bench.check()


@cocotb.test()
async def test_random_mix(dut):
    """Random APB traffic against random events, every access checked by the cycle model."""
    bench = await start(dut)
    rng = bench.rng
    finished = False

    async def events():
        while not finished:
            await FallingEdge(dut.clk)
            dut.fill_err_valid.value = int(rng.random() < 0.05)
            dut.fill_err_addr.value = rng.getrandbits(34)
            dut.wb_err_valid.value = int(rng.random() < 0.05)
            dut.wb_err_addr.value = rng.getrandbits(34)
            dut.delta_valid.value = int(rng.random() < 0.5)
            dut.lines_delta.value = rng.randint(0, 8)
            dut.segs_delta.value = rng.randint(0, 32)
            dut.compaction_done.value = int(rng.random() < 0.2)
            dut.compaction_stall.value = int(rng.random() < 0.2)
        bench.idle_events()

    driver = cocotb.start_soon(events())
    writable = ["CTRL", "IRQ_STATUS", "IRQ_ENABLE", "ERR_INFO", "CNT_COMPACTIONS", "CNT_COMPACT_STALL"]
    for _ in range(600):
        if rng.random() < 0.5:
            name = rng.choice(list(REGISTERS))
            await bench.apb.read(REGISTERS[name], error_expected=False)
        else:
            name = rng.choice(writable)
            await bench.write(REGISTERS[name], rng.getrandbits(32), strb=rng.getrandbits(4))
    finished = True
    await driver
    bench.check()


class Responder:
    """Scripted tag pipeline seen from the register block."""

    def __init__(self, bench):
        self.bench = bench
        self.dut = bench.dut

    def check_op(self, set_index, way, flush):
        dut = self.dut
        assert int(dut.maint_kind.value) == OP_MAINT
        assert int(dut.maint_src.value) == SRC_MAINT
        assert int(dut.maint_addr.value) == set_index << SB_LINE_W
        assert int(dut.maint_way.value) == way
        assert int(dut.maint_flush.value) == flush
        assert int(dut.maint_rest_zero.value) == 1

    async def accept(self, set_index, way, flush, delay=0, within=4):
        """Wait for valid, hold ready low for delay cycles, then take the operation."""
        dut = self.dut
        for _ in range(within):
            if int(dut.maint_valid.value):
                break
            await FallingEdge(dut.clk)
        assert int(dut.maint_valid.value) == 1, "maintenance operation not issued"
        for _ in range(delay):
            self.check_op(set_index, way, flush)
            await FallingEdge(dut.clk)
            assert int(dut.maint_valid.value) == 1, "valid dropped before ready"
        self.check_op(set_index, way, flush)
        dut.maint_ready.value = 1
        await FallingEdge(dut.clk)
        dut.maint_ready.value = 0
        assert int(dut.maint_valid.value) == 0, "valid held after the handshake"

    async def resolve(self, res, reason=0, src=SRC_MAINT):
        dut = self.dut
        dut.res_valid.value = 1
        dut.res_src.value = src
        dut.res_kind.value = OP_MAINT
        dut.res_res.value = res
        dut.res_reason.value = reason
        await FallingEdge(dut.clk)
        self.bench.idle_result()

    async def quiet(self, cycles):
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
            assert int(self.dut.maint_valid.value) == 0, "replayed operation retried too early"


@cocotb.test()
async def test_maint(dut):
    """A command issues one OP_MAINT, retries after replays when its condition holds, and ends on DONE."""
    bench = await start(dut)
    pipe = Responder(bench)
    status = REGISTERS["MAINT_STATUS"]
    command = REGISTERS["MAINT_CMD"]
    set_index, way = 0x2A5, 5

    # Flush issue with a slow ready
    await bench.write(command, (1 << 24) | (way << 16) | set_index)
    assert await bench.read(status) == 1
    await pipe.accept(set_index, way, 1, delay=3)

    # A second command while BUSY fails and leaves the first
    await bench.write(command, (0 << 24) | (2 << 16) | 0x011, error=True)
    assert await bench.read(status) == 1

    # Resolutions of other sources are ignored
    await pipe.resolve(RES_DONE, src=SRC_MSHR)
    await pipe.quiet(2)
    assert await bench.read(status) == 1

    # Set locked, then reserved, then free
    dut.lock_valid.value = 1
    dut.lock_set.value = set_index
    await pipe.resolve(RES_REPLAY, RSN_SET_LOCKED)
    await pipe.quiet(10)
    dut.lock_set.value = set_index ^ 1
    dut.resv_valid.value = 1
    dut.resv_set.value = set_index
    await pipe.quiet(10)
    dut.resv_set.value = set_index ^ 0x200
    await pipe.accept(set_index, way, 1)

    # Pool short, then the turn held by the engine, then no turn, then its own turn
    dut.pool_avail.value = WB_POOL - 1
    await pipe.resolve(RES_REPLAY, RSN_WB_POOL)
    await pipe.quiet(10)
    dut.pool_avail.value = WB_POOL
    dut.pool_turn_src.value = SRC_ENGINE
    await pipe.quiet(10)
    dut.pool_turn_valid.value = 0
    dut.pool_turn_src.value = SRC_MAINT
    await pipe.quiet(10)
    dut.pool_turn_valid.value = 1
    await pipe.accept(set_index, way, 1)
    assert await bench.read(status) == 1

    # Engine busy, then a reason with no condition
    dut.engine_busy.value = 1
    await pipe.resolve(RES_REPLAY, RSN_ENGINE_BUSY)
    await pipe.quiet(6)
    dut.engine_busy.value = 0
    await pipe.accept(set_index, way, 1)
    await pipe.resolve(RES_REPLAY, RSN_MSHR_FULL)
    await pipe.accept(set_index, way, 1, within=2)

    # Done clears BUSY
    await pipe.resolve(RES_DONE)
    assert await bench.read(status) == 0

    # Clean with partial strobes keeps the other fields
    await bench.write(command, 0x0000_0133, strb=0b0011)
    await pipe.accept(0x133, way, 1)
    await pipe.resolve(RES_DONE)
    await bench.write(command, 0x0003_0000, strb=0b1100)
    await pipe.accept(0x133, 3, 0)
    await pipe.resolve(RES_DONE)
    assert await bench.read(status) == 0
    await pipe.quiet(5)
    bench.check()


@cocotb.test()
async def test_access_after_reset(dut):
    """An access set up in the first cycle after reset completes with no wait state."""
    bench = await start(dut)
    await bench.write(REGISTERS["CTRL"], 0x0)
    await bench.write(REGISTERS["IRQ_ENABLE"], 0x3)

    # Queue the write in the last reset cycle so that its setup phase is the first cycle out
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await bench.cycles(3)
    bench.apb.write_nowait(REGISTERS["CTRL"], 0x3)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    assert int(dut.s_apb_psel.value) == 1 and int(dut.s_apb_penable.value) == 0
    await FallingEdge(dut.clk)
    assert int(dut.s_apb_penable.value) == 1 and int(dut.s_apb_pready.value) == 1
    await bench.apb.wait()
    assert await bench.read(REGISTERS["CTRL"]) == 0x3
    assert await bench.read(REGISTERS["IRQ_ENABLE"]) == 0

    # A transfer started during reset waits for PREADY
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await bench.cycles(2)
    bench.apb.read_nowait(REGISTERS["ID"])
    await bench.cycles(3)
    assert int(dut.s_apb_penable.value) == 1 and int(dut.s_apb_pready.value) == 0
    dut.rst_n.value = 1
    await bench.apb.wait()
    assert await bench.read(REGISTERS["CTRL"]) == 0x7
    bench.check()


@cocotb.test()
async def test_header(dut):
    """The C header gives the same offsets and field positions as the register table."""
    header = ROOT / "include" / "coo_llc_regs.h"
    defines = {}
    for line in header.read_text().splitlines():
        match = re.match(r"#define\s+COO_LLC_(\w+)\s+(0x[0-9A-Fa-f]+|\d+)u\b", line)
        if match:
            defines[match.group(1)] = int(match.group(2), 0)
    for name, offset in REGISTERS.items():
        assert defines.get(name) == offset, f"header offset of {name}: {defines.get(name)}"
    assert defines["ID_VALUE"] == ID_VALUE
    assert defines["CTRL_RESET"] == RESET_VALUES["CTRL"]
    fields = {
        "CTRL_ALLOC_EN": (0, 1), "CTRL_COMP_EN": (1, 1), "CTRL_COMPACT_EN": (2, 1),
        "MAINT_CMD_SET": (0, 10), "MAINT_CMD_WAY": (16, 3), "MAINT_CMD_FLUSH": (24, 1),
        "MAINT_STATUS_BUSY": (0, 1), "IRQ_FILL_ERR": (0, 1), "IRQ_WB_ERR": (1, 1),
        "ERR_INFO_VALID": (0, 1), "ERR_INFO_TYPE": (1, 1), "ERR_INFO_COUNT": (8, 8),
        "VERSION_MINOR": (0, 16), "VERSION_MAJOR": (16, 16), "ERR_ADDR_HI": (0, 8),
    }
    for field, (shift, width) in fields.items():
        assert defines[f"{field}_SHIFT"] == shift, f"{field} shift"
        assert defines[f"{field}_MASK"] == ((1 << width) - 1) << shift, f"{field} mask"


def field_patterns(field):
    """Ones, zeros and both alternating patterns that fit the field."""
    ones = (1 << field.width) - 1
    patterns = [ones, 0]
    if field.width > 1:
        patterns += [0x5555_5555 & ones, 0xAAAA_AAAA & ones]
    return patterns


@cocotb.test()
async def test_register_table(dut):
    """Reset values and write-back of every writable field as the interface document's register table gives them."""
    table = check_regs_header.read_register_map(ROOT / "doc" / "interface.rst")
    bench = await start(dut)
    pipe = Responder(bench)
    failures = []

    async def expect(register, expected, when):
        value = await bench.read(register.offset)
        if value != expected:
            failures.append(f"{register.name} reads {value:#010x} {when}, expected {expected:#010x}")
        return value

    # Reset values
    for register in table:
        await expect(register, register.reset, "after reset")

    for register in table:
        current = await bench.read(register.offset)
        writable = register.writable_fields()
        if not writable:
            await bench.write(register.offset, WORD, error=True)
            await expect(register, current, "after a refused write of ones")
            continue

        kept = sum(item.mask for item in register.fields if item.access == "RW")
        for field in writable:
            for pattern in field_patterns(field) if field.access in ("RW", "WO") else [(1 << field.width) - 1]:
                value = pattern << field.lsb
                data = current & kept & ~field.mask | value
                await bench.write(register.offset, data)
                when = f"after writing {data:#010x} to {field.name or 'the register'}"
                if field.access == "RW":
                    current = await expect(register, current & ~field.mask | value, when)
                elif field.access == "RW1C":
                    current = await expect(register, current & ~value, when)
                elif field.access == "WC":
                    current = await expect(register, 0, when)
                else:
                    # A write-only field reads zero and is seen in the operation it starts.
                    command = {item.name: (data & item.mask) >> item.lsb for item in register.fields}
                    await pipe.accept(command["SET"], command["WAY"], command["FLUSH"])
                    await pipe.resolve(RES_DONE)
                    current = await expect(register, 0, when)

        # Ones to the whole register set only its RW fields
        if kept:
            await bench.write(register.offset, WORD)
            await expect(register, current | kept, "after writing ones")
            await bench.write(register.offset, register.reset)
            await expect(register, register.reset, "after writing its reset value back")

    assert not failures, f"{len(failures)} mismatches with the register table, first: {failures[0]}"
    bench.check()
