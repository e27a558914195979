"""Register block of the compression controller against the register map of its interface specification."""

import random
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge
from cocotbext.apb import ApbBus, ApbMaster

import check_regs_header

ROOT = Path(__file__).resolve().parents[3]
DOC = ROOT / "doc" / "mcc" / "interface.rst"
HEADER = ROOT / "include" / "coo_mcc_regs.h"
PREFIX = "COO_MCC_"
CLASSES = 4
COUNTS = {"c": CLASSES}
UNITS = ("meta", "data", "repack", "pool")
WORD = (1 << 32) - 1
ADDR_MASK = (1 << 40) - 1
BLOCK_LIMIT = 1 << 31
FL_CACHE_ENTRIES = 16
SETUP_ONLY = ("MD_BASE_LO", "MD_BASE_HI", "PAGE_COUNT", "FL_BASE_LO", "FL_BASE_HI", "FL_CAP", "FL_COUNT")

# Error codes of ERR_INFO.CODE, as the register map gives them
TABLE = check_regs_header.read_register_map(DOC, COUNTS)
BY_NAME = {register.name: register for register in TABLE}
CODES = next(item for item in BY_NAME["ERR_INFO"].fields if item.name == "CODE").values


def offset(name, index=None):
    register = BY_NAME[name]
    return register.offset + (index or 0) * register.stride


def field(register, name):
    item = next(item for item in BY_NAME[register].fields if item.name == name)
    return item.lsb, item.mask


def place(register, name, value):
    lsb, mask = field(register, name)
    return (value << lsb) & mask


def take(register, name, value):
    lsb, mask = field(register, name)
    return (value & mask) >> lsb


def instances():
    """(register, name, offset) of every register of the map, per-class ones once per class."""
    for register in TABLE:
        for name, address in register.instances():
            yield register, name, address


def mapped_offsets():
    return {address for _, _, address in instances()}


def sample(signal):
    try:
        return int(signal.value)
    except ValueError:
        return None


class Units:
    """Stand-ins for the front end, repack engine, metadata pipeline and allocator."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.mem_count = [0] * CLASSES
        self.cached = [0] * CLASSES
        self.cap = [0] * CLASSES
        self.pushes = []  # (class, value, accepted)
        self.push_delay = 0  # cycles push_ready stays low
        self.push_wait = 0
        self.starts = []  # (cycle, "format" | "flush" | "fl_flush")
        self.md_cycles = 5  # md_busy length of the next command
        self.fl_cycles = 8
        self.md_left = 0
        self.fl_left = 0
        self.count_writes = []
        self.setup_writes = []  # (cycle, class) of every setup_wr pulse
        self.xfer_busy = [0] * CLASSES
        self.on_setup = None  # (class, level) the class's transfer takes in the setup phase of a write to it
        self.cycle = 0
        self.errors = []
        dut.fe_idle.value = 1
        dut.rp_idle.value = 1
        dut.md_busy.value = 0
        dut.fl_busy.value = 0
        dut.push_ready.value = 0
        dut.push_ok.value = 0
        self.drive_counts()
        dut.cached_count.value = 0
        dut.below_low.value = 0
        self.drive_busy()

    def drive_counts(self):
        self.dut.mem_count.value = sum(count << (32 * cls) for cls, count in enumerate(self.mem_count))

    def drive_cached(self):
        self.dut.cached_count.value = sum(count << (5 * cls) for cls, count in enumerate(self.cached))

    def drive_busy(self):
        self.dut.xfer_busy.value = sum(busy << cls for cls, busy in enumerate(self.xfer_busy))

    def refuse(self, cls, value):
        return value >= BLOCK_LIMIT or value % (1 << cls) or self.mem_count[cls] + self.cached[cls] >= self.cap[cls]

    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if sample(dut.rst_n) != 1:
                dut.push_ready.value = 0
                continue

            # Free-list set-up writes
            setup_wr = sample(dut.setup_wr) or 0
            for cls in range(CLASSES):
                if setup_wr >> cls & 1:
                    self.setup_writes.append((self.cycle, cls))
            if self.on_setup is not None and sample(dut.s_apb_psel) and not sample(dut.s_apb_penable) \
                    and sample(dut.s_apb_pwrite) and (sample(dut.s_apb_paddr) or 0) >> 5 == 8 + self.on_setup[0]:
                cls, level = self.on_setup
                self.xfer_busy[cls] = level
                self.on_setup = None
                self.drive_busy()

            # Memory count written by software
            if sample(dut.count_wr_valid):
                cls = sample(dut.count_wr_class)
                self.mem_count[cls] = sample(dut.count_wr_value)
                self.count_writes.append((cls, self.mem_count[cls]))
                self.drive_counts()

            # Software push, accepted or refused after push_delay cycles
            dut.push_ready.value = 0
            if sample(dut.push_valid):
                if self.push_wait < self.push_delay:
                    self.push_wait += 1
                else:
                    self.push_wait = 0
                    cls = sample(dut.push_class)
                    value = sample(dut.push_value)
                    accepted = not self.refuse(cls, value)
                    self.pushes.append((cls, value, accepted))
                    dut.push_ready.value = 1
                    dut.push_ok.value = int(accepted)

            # Command starts, busy from the next cycle on
            format_start = sample(dut.md_format)
            flush_start = sample(dut.md_flush)
            spill_start = sample(dut.fl_flush)
            if format_start or flush_start or spill_start:
                if not sample(dut.hold):
                    self.errors.append(f"cycle {self.cycle}: command started without hold")
                if not (sample(dut.fe_idle) and sample(dut.rp_idle)):
                    self.errors.append(f"cycle {self.cycle}: command started before the units were idle")
            if format_start:
                self.starts.append((self.cycle, "format"))
            if flush_start:
                self.starts.append((self.cycle, "flush"))
            if spill_start:
                self.starts.append((self.cycle, "fl_flush"))
            self.md_left = max(self.md_left - 1, 0)
            self.fl_left = max(self.fl_left - 1, 0)
            if format_start or flush_start:
                self.md_left = self.md_cycles
            if spill_start:
                self.fl_left = self.fl_cycles
            dut.md_busy.value = int(self.md_left > 0)
            dut.fl_busy.value = int(self.fl_left > 0)


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.rng = random.Random(cocotb.RANDOM_SEED)
        self.idle_events()
        dut.rst_n.value = 0
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        self.apb = ApbMaster(ApbBus.from_prefix(dut, "s_apb"), dut.clk)
        self.units = Units(dut, self.rng)
        cocotb.start_soon(self.units.run())

    def idle_events(self):
        dut = self.dut
        for name in ("err_valid", "err_code", "err_addr", "md_hit", "md_miss", "inflation", "repack",
                     "pool_empty", "map_valid", "map_class", "unmap_valid", "unmap_class"):
            getattr(dut, name).value = 0

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    async def reset(self, cycles=4):
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        await self.cycles(cycles)
        self.dut.rst_n.value = 1
        await FallingEdge(self.dut.clk)

    async def read(self, address, error=False):
        data = await self.apb.read(address, error_expected=error)
        return int.from_bytes(data, "little")

    async def write(self, address, value, strb=-1, error=False):
        await self.apb.write(address, value & WORD, strb=strb, error_expected=error)

    async def wait_idle(self, limit=200):
        for _ in range(limit):
            if not take("STATUS", "BUSY", await self.read(offset("STATUS"))):
                return
        raise AssertionError("BUSY stayed set")

    async def events(self, **signals):
        """Drive event inputs for one cycle."""
        await FallingEdge(self.dut.clk)
        for name, value in signals.items():
            getattr(self.dut, name).value = value
        await FallingEdge(self.dut.clk)
        self.idle_events()

    def check(self):
        assert not self.units.errors, self.units.errors[0]


async def start(dut):
    bench = Bench(dut)
    await bench.reset()
    return bench


def field_patterns(item):
    ones = (1 << item.width) - 1
    patterns = [ones, 0]
    if item.width > 1:
        patterns += [0x5555_5555 & ones, 0xAAAA_AAAA & ones]
    return patterns


@cocotb.test()
async def test_reset_values(dut):
    """Every register of the map reads its reset value from the table, and the outputs start idle."""
    bench = await start(dut)
    failures = []
    for register, name, address in instances():
        value = await bench.read(address)
        if value != register.reset:
            failures.append(f"{name} reads {value:#010x}, the table gives {register.reset:#010x}")
    assert not failures, f"{len(failures)} reset values differ, first: {failures[0]}"
    assert int(dut.cfg_enable.value) == 0 and int(dut.cfg_comp_en.value) == 0
    assert int(dut.hold.value) == 0 and int(dut.irq.value) == 0 and int(dut.push_valid.value) == 0
    bench.check()


@cocotb.test()
async def test_register_table(dut):
    """Every writable field of the table is written with ones, zeros and both alternating patterns and read back."""
    bench = await start(dut)
    units = bench.units
    units.cap = [64] * CLASSES
    failures = []

    async def expect(address, name, expected, when):
        value = await bench.read(address)
        if value != expected:
            failures.append(f"{name} reads {value:#010x} {when}, expected {expected:#010x}")
        return value

    for register, name, address in instances():
        current = await bench.read(address)
        writable = register.writable_fields()
        if not writable:
            # A read-only register takes a write without an error and keeps its value.
            await bench.write(address, WORD)
            await expect(address, name, current, "after a write of ones")
            continue

        if register.access == "WO":
            if register.name == "CMD":
                for command in ("FORMAT", "FLUSH"):
                    await bench.write(address, place("CMD", command, 1))
                    await bench.wait_idle()
            else:
                cls = int(name[-2])
                value = 8 << cls
                await bench.write(address, value)
                assert units.pushes[-1] == (cls, value, True), f"{name}: push seen as {units.pushes[-1]}"
            await expect(address, name, 0, "after a write")
            continue

        kept = sum(item.mask for item in register.fields if item.access == "RW")
        for item in writable:
            patterns = field_patterns(item) if item.access == "RW" else [(1 << item.width) - 1]
            for pattern in patterns:
                value = pattern << item.lsb
                data = current & kept & ~item.mask | value
                await bench.write(address, data)
                when = f"after writing {data:#010x} to {item.name or 'the register'}"
                if item.access == "RW":
                    current = await expect(address, name, current & ~item.mask | value, when)
                else:
                    current = await expect(address, name, current & ~value, when)

        if kept:
            await bench.write(address, WORD)
            await expect(address, name, current | kept, "after writing ones")
            await bench.write(address, register.reset)
            await expect(address, name, register.reset, "after writing its reset value back")

    assert not failures, f"{len(failures)} mismatches with the register table, first: {failures[0]}"
    bench.check()


@cocotb.test()
async def test_unmapped(dut):
    """Offsets outside the map, gaps in the per-class blocks and unaligned offsets answer PSLVERR."""
    bench = await start(dut)
    rng = bench.rng
    mapped = mapped_offsets()
    chosen = [0x034, 0x0FC, 0x11C, 0x13C, 0x15C, 0x17C, 0x180, 0x1FC, 0x224, 0xFFC, 0x001, 0x002, 0x116, 0x203]
    chosen += [rng.randrange(0x1000) for _ in range(60)]
    snapshot = {name: await bench.read(address) for _, name, address in instances()}
    for address in chosen:
        if address in mapped:
            continue
        assert await bench.read(address, error=True) == 0, f"unmapped {address:#05x} reads nonzero"
        await bench.write(address, WORD, error=True)
    for _, name, address in instances():
        assert await bench.read(address) == snapshot[name], f"{name} changed by an unmapped access"
    assert int(dut.hold.value) == 0 and int(dut.push_valid.value) == 0
    bench.check()


@cocotb.test()
async def test_setup_rules(dut):
    """Set-up registers refuse writes with PSLVERR while ENABLE is 1 or BUSY is 1, and change nothing."""
    bench = await start(dut)
    units = bench.units
    setup = [(name, address) for register, name, address in instances() if register.name in SETUP_ONLY]

    # Disabled and idle, so every write lands
    values = {}
    for name, address in setup:
        register = BY_NAME[name.split("[")[0]]
        values[name] = bench.rng.getrandbits(32) & register.mask
        await bench.write(address, values[name])
        assert await bench.read(address) == values[name], f"{name} not written while disabled"

    assert int(dut.cfg_md_base.value) == values["MD_BASE_LO"] | values["MD_BASE_HI"] << 32
    assert int(dut.cfg_page_count.value) == values["PAGE_COUNT"]
    for cls in range(CLASSES):
        base = int(dut.fl_base.value) >> (40 * cls) & ADDR_MASK
        assert base == values[f"FL_BASE_LO[{cls}]"] | values[f"FL_BASE_HI[{cls}]"] << 32, f"class {cls} base"
        assert int(dut.fl_cap.value) >> (32 * cls) & WORD == values[f"FL_CAP[{cls}]"]
    assert units.mem_count == [values[f"FL_COUNT[{cls}]"] for cls in range(CLASSES)]

    # Enabled: refused
    await bench.write(offset("CTRL"), place("CTRL", "ENABLE", 1))
    for name, address in setup:
        await bench.write(address, ~values[name], error=True)
        assert await bench.read(address) == values[name], f"{name} changed while enabled"
    writes = len(units.count_writes)

    # Busy: refused, and a second command too
    await bench.write(offset("CTRL"), 0)
    dut.fe_idle.value = 0
    await bench.write(offset("CMD"), place("CMD", "FLUSH", 1))
    for name, address in setup:
        await bench.write(address, ~values[name], error=True)
        assert await bench.read(address) == values[name], f"{name} changed while busy"
    await bench.write(offset("CMD"), place("CMD", "FORMAT", 1), error=True)
    dut.fe_idle.value = 1
    await bench.wait_idle()
    assert len(units.count_writes) == writes, "FL_COUNT passed on while refused"
    assert [kind for _, kind in units.starts] == ["flush", "fl_flush"], units.starts

    # Writes land again once idle and disabled
    await bench.write(offset("PAGE_COUNT"), 0x1234)
    assert await bench.read(offset("PAGE_COUNT")) == 0x1234
    bench.check()


@cocotb.test()
async def test_setup_refused_during_transfer(dut):
    """A list's set-up writes are refused while its transfer is in flight, STATUS.FL_BUSY shows any list's."""
    bench = await start(dut)
    units = bench.units
    status = offset("STATUS")
    fl_busy = place("STATUS", "FL_BUSY", 1)
    names = ("FL_BASE_LO", "FL_BASE_HI", "FL_CAP", "FL_COUNT")
    values = {}
    for cls in range(CLASSES):
        for name in names:
            values[name, cls] = bench.rng.getrandbits(32) & BY_NAME[name].mask
            await bench.write(offset(name, cls), values[name, cls])
    assert await bench.read(status) & fl_busy == 0

    for busy in range(CLASSES):
        units.xfer_busy = [int(cls == busy) for cls in range(CLASSES)]
        units.drive_busy()
        await bench.cycles(1)
        assert await bench.read(status) & fl_busy, f"FL_BUSY clear with class {busy} in flight"
        writes = len(units.count_writes)
        setups = len(units.setup_writes)
        for cls in range(CLASSES):
            for name in names:
                value = bench.rng.getrandbits(32) & BY_NAME[name].mask
                await bench.write(offset(name, cls), value, error=cls == busy)
                if cls != busy:
                    values[name, cls] = value
        for cls in range(CLASSES):
            for name in names:
                read = await bench.read(offset(name, cls))
                assert read == values[name, cls], f"{name}[{cls}] reads {read:#x} with class {busy} in flight"
        assert len(units.count_writes) == writes + CLASSES - 1, "FL_COUNT passed on while refused"
        taken = [cls for cls in range(CLASSES) if cls != busy for _ in names]
        assert [cls for _, cls in units.setup_writes[setups:]] == taken, "set-up writes passed on to the lists"

    # A transfer that starts in the setup phase refuses the write, and one that ends there lets it land.
    units.xfer_busy = [0] * CLASSES
    units.drive_busy()
    for name in names:
        units.on_setup = (2, 1)
        await bench.write(offset(name, 2), ~values[name, 2], error=True)
        assert await bench.read(offset(name, 2)) == values[name, 2], f"{name}[2] written as its transfer started"
        units.on_setup = (2, 0)
        values[name, 2] = ~values[name, 2] & BY_NAME[name].mask
        await bench.write(offset(name, 2), values[name, 2])
        assert await bench.read(offset(name, 2)) == values[name, 2], f"{name}[2] refused after its transfer ended"
    assert units.mem_count[2] == values["FL_COUNT", 2]

    # FL_LOW_WATER and FL_PUSH are not set-up registers
    units.xfer_busy = [1] * CLASSES
    units.drive_busy()
    units.cap = [64] * CLASSES
    await bench.write(offset("FL_LOW_WATER", 1), 7)
    assert await bench.read(offset("FL_LOW_WATER", 1)) == 7
    refused = bool(units.refuse(1, 2))
    await bench.write(offset("FL_PUSH", 1), 2, error=refused)
    assert units.pushes[-1] == (1, 2, not refused), f"push seen as {units.pushes[-1]}"
    units.xfer_busy = [0] * CLASSES
    units.drive_busy()
    await bench.cycles(1)
    assert await bench.read(status) & fl_busy == 0
    bench.check()


@cocotb.test()
async def test_strobes(dut):
    """Writes change only the strobed byte lanes, and a write with no strobe changes nothing."""
    bench = await start(dut)
    units = bench.units
    for name, address in (("FL_CAP", offset("FL_CAP", 2)), ("FL_LOW_WATER", offset("FL_LOW_WATER", 1)),
                          ("FL_COUNT", offset("FL_COUNT", 3)), ("PAGE_COUNT", offset("PAGE_COUNT"))):
        mask = BY_NAME[name].mask
        current = await bench.read(address)
        for _ in range(8):
            data = bench.rng.getrandbits(32)
            strb = bench.rng.getrandbits(4)
            lanes = sum(0xFF << (8 * lane) for lane in range(4) if strb >> lane & 1)
            await bench.write(address, data, strb=strb)
            current = (current & ~lanes | data & lanes) & mask
            assert await bench.read(address) == current, f"{name} after {data:#010x} with strobes {strb:#x}"
    assert units.mem_count[3] == await bench.read(offset("FL_COUNT", 3))

    # CTRL and CMD live in lane 0
    await bench.write(offset("CTRL"), 0x3, strb=0b1110)
    assert await bench.read(offset("CTRL")) == 0
    await bench.write(offset("CMD"), 0x3, strb=0b1110)
    await bench.cycles(3)
    assert not units.starts and await bench.read(offset("STATUS")) == 0
    bench.check()


@cocotb.test()
async def test_commands(dut):
    """FORMAT and FLUSH hold the upstream port, wait for the units to empty, start once and end with the units."""
    bench = await start(dut)
    units = bench.units
    status = offset("STATUS")
    busy = place("STATUS", "BUSY", 1)

    for command, expected in (("FORMAT", ["format"]), ("FLUSH", ["flush", "fl_flush"])):
        units.starts.clear()
        dut.fe_idle.value = 0
        dut.rp_idle.value = 0
        await bench.write(offset("CMD"), place("CMD", command, 1))
        assert await bench.read(status) & busy
        assert int(dut.hold.value) == 1

        # Nothing starts while the front end or the repack engine holds work
        await bench.cycles(10)
        dut.fe_idle.value = 1
        await bench.cycles(10)
        assert not units.starts, f"{command} started before the repack engine was idle"
        assert await bench.read(status) == busy | place("STATUS", "REPACK", 1)
        units.md_cycles = 30
        units.fl_cycles = 40 if command == "FLUSH" else 0
        dut.rp_idle.value = 1
        await bench.cycles(3)
        assert [kind for _, kind in units.starts] == expected, units.starts
        assert len({cycle for cycle, _ in units.starts}) == 1, "start pulses in different cycles"

        # BUSY stays until the last unit is done
        await bench.cycles(20)
        assert await bench.read(status) == busy and int(dut.hold.value) == 1
        while units.md_left or units.fl_left:
            await FallingEdge(dut.clk)
        await bench.cycles(2)
        assert await bench.read(status) == 0 and int(dut.hold.value) == 0
        assert [kind for _, kind in units.starts] == expected, "a command started twice"

    # Both bits format the table and spill the free lists
    units.starts.clear()
    units.md_cycles, units.fl_cycles = 4, 12
    await bench.write(offset("CMD"), place("CMD", "FORMAT", 1) | place("CMD", "FLUSH", 1))
    await bench.wait_idle()
    assert sorted(kind for _, kind in units.starts) == ["fl_flush", "format"], units.starts

    # A command with neither bit does nothing
    units.starts.clear()
    await bench.write(offset("CMD"), 0)
    await bench.cycles(4)
    assert not units.starts and await bench.read(status) == 0

    # Commands run with ENABLE 1 as well
    await bench.write(offset("CTRL"), place("CTRL", "ENABLE", 1))
    await bench.write(offset("CMD"), place("CMD", "FLUSH", 1))
    await bench.wait_idle()
    assert [kind for _, kind in units.starts] == ["flush", "fl_flush"]
    bench.check()


@cocotb.test()
async def test_push(dut):
    """FL_PUSH waits for the allocator, passes the value and class on, and ends with PSLVERR when refused."""
    bench = await start(dut)
    units = bench.units
    units.cap = [4, 4, 4, 4]
    units.mem_count = [0, 0, 1, 4]
    units.drive_counts()

    cases = [
        (0, 0x0000_0100, True),
        (1, 0x0000_0102, True),
        (1, 0x0000_0103, False),  # odd number for class 1
        (2, 0x0000_0101, False),  # not a multiple of 4
        (2, 0x0000_0104, True),
        (3, 0x8000_0000, False),  # past the block field
        (3, 0x0000_0108, False),  # list full
        (0, 0x7FFF_FFF8, True),
    ]
    for delay in (0, 1, 5, 40):
        units.push_delay = delay
        for cls, value, accepted in cases:
            before = len(units.pushes)
            start_cycle = units.cycle
            await bench.write(offset("FL_PUSH", cls), value, error=not accepted)
            assert units.pushes[before:] == [(cls, value, accepted)], units.pushes[before:]
            assert units.cycle - start_cycle >= delay + 2, f"push with delay {delay} ended early"
            assert await bench.read(offset("FL_PUSH", cls)) == 0

    # Lanes without a strobe push as zero, and no strobe pushes nothing
    units.push_delay = 0
    units.cap = [64] * CLASSES
    await bench.write(offset("FL_PUSH", 2), 0x1234_5679, strb=0b0001, error=True)
    assert units.pushes[-1] == (2, 0x79, False)
    await bench.write(offset("FL_PUSH", 2), 0x1234_5670, strb=0b0011)
    assert units.pushes[-1] == (2, 0x5670, True)
    pushes = len(units.pushes)
    await bench.write(offset("FL_PUSH", 1), 0x10, strb=0)
    await bench.cycles(3)
    assert len(units.pushes) == pushes

    # Pushes work while enabled and while a command runs
    await bench.write(offset("CTRL"), place("CTRL", "ENABLE", 1))
    units.md_cycles = 50
    await bench.write(offset("CMD"), place("CMD", "FLUSH", 1))
    await bench.write(offset("FL_PUSH", 0), 0x40)
    assert units.pushes[-1] == (0, 0x40, True)
    await bench.wait_idle()
    bench.check()


@cocotb.test()
async def test_free_list_levels(dut):
    """FL_COUNT and FL_CACHED read the allocator's counts of each class."""
    bench = await start(dut)
    units = bench.units
    for _ in range(6):
        units.mem_count = [bench.rng.getrandbits(32) for _ in range(CLASSES)]
        units.cached = [bench.rng.randrange(FL_CACHE_ENTRIES + 1) for _ in range(CLASSES)]
        units.drive_counts()
        units.drive_cached()
        for cls in range(CLASSES):
            assert await bench.read(offset("FL_COUNT", cls)) == units.mem_count[cls]
            assert await bench.read(offset("FL_CACHED", cls)) == units.cached[cls]

    # A count written by software reaches the allocator with the class
    for cls in range(CLASSES):
        await bench.write(offset("FL_COUNT", cls), 100 + cls)
    assert units.count_writes[-CLASSES:] == [(cls, 100 + cls) for cls in range(CLASSES)]
    for cls in range(CLASSES):
        assert await bench.read(offset("FL_COUNT", cls)) == 100 + cls

    # Low-water levels are passed on
    for cls in range(CLASSES):
        await bench.write(offset("FL_LOW_WATER", cls), 7 * (cls + 1))
    await bench.cycles(1)
    assert [int(dut.fl_low_water.value) >> (32 * cls) & WORD for cls in range(CLASSES)] == [7, 14, 21, 28]
    bench.check()


def pack(values, width):
    return sum(value << (width * index) for index, value in enumerate(values))


@cocotb.test()
async def test_counters(dut):
    """Counters add the events of every unit in each cycle, CNT_MAPPED follows map and unmap, FORMAT clears it."""
    bench = await start(dut)
    rng = bench.rng
    names = ("md_hit", "md_miss", "inflation", "repack", "pool_empty")
    registers = ("CNT_MD_HITS", "CNT_MD_MISSES", "CNT_INFLATIONS", "CNT_REPACKS", "CNT_POOL_EMPTY")
    totals = dict.fromkeys(names, 0)
    mapped = [0] * CLASSES

    async def drive(cycles):
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            for name in names:
                bits = [int(rng.random() < 0.3) for _ in UNITS]
                getattr(dut, name).value = pack(bits, 1)
                totals[name] += sum(bits)
            map_valid = [int(rng.random() < 0.3) for _ in UNITS]
            map_class = [rng.randrange(CLASSES) for _ in UNITS]
            unmap_valid = [int(rng.random() < 0.2) for _ in UNITS]
            unmap_class = [rng.randrange(CLASSES) for _ in UNITS]
            dut.map_valid.value = pack(map_valid, 1)
            dut.map_class.value = pack(map_class, 2)
            dut.unmap_valid.value = pack(unmap_valid, 1)
            dut.unmap_class.value = pack(unmap_class, 2)
            for unit in range(len(UNITS)):
                mapped[map_class[unit]] += map_valid[unit]
                mapped[unmap_class[unit]] -= unmap_valid[unit]
        await FallingEdge(dut.clk)
        bench.idle_events()

    async def check(when):
        for name, register in zip(names, registers):
            assert await bench.read(offset(register)) == totals[name] & WORD, f"{register} {when}"
        for cls in range(CLASSES):
            assert await bench.read(offset("CNT_MAPPED", cls)) == mapped[cls] & WORD, f"CNT_MAPPED[{cls}] {when}"

    await drive(400)
    await check("after random events")

    # FORMAT clears CNT_MAPPED only
    await bench.write(offset("CMD"), place("CMD", "FORMAT", 1))
    await bench.wait_idle()
    mapped = [0] * CLASSES
    await check("after FORMAT")
    await drive(100)
    await check("after events that followed FORMAT")

    # FLUSH clears nothing
    await bench.write(offset("CMD"), place("CMD", "FLUSH", 1))
    await bench.wait_idle()
    await check("after FLUSH")

    # Wrap at 2^32, and CNT_MAPPED below zero wraps too
    dut.u_dut.md_hits_q.value = WORD - 1
    totals["md_hit"] = WORD - 1
    await FallingEdge(dut.clk)
    dut.md_hit.value = 0b1111
    await FallingEdge(dut.clk)
    bench.idle_events()
    totals["md_hit"] += 4
    await bench.write(offset("CMD"), place("CMD", "FORMAT", 1))
    await bench.wait_idle()
    mapped = [0] * CLASSES
    await FallingEdge(dut.clk)
    dut.unmap_valid.value = 0b0011
    dut.unmap_class.value = pack([2, 2, 0, 0], 2)
    await FallingEdge(dut.clk)
    bench.idle_events()
    mapped[2] -= 2
    await check("after wrapping")
    assert await bench.read(offset("CNT_MD_HITS")) == 2
    bench.check()


def error_inputs(errors):
    """Input values of err_valid, err_code and err_addr for {unit index: (code, address)}."""
    valid = sum(1 << unit for unit in errors)
    code = sum(errors[unit][0] << (4 * unit) for unit in errors)
    address = sum(errors[unit][1] << (40 * unit) for unit in errors)
    return {"err_valid": valid, "err_code": code, "err_addr": address}


@cocotb.test()
async def test_error_log(dut):
    """The log keeps the first error, takes the first unit of a cycle, and counts later errors as OVERFLOW."""
    bench = await start(dut)
    rng = bench.rng
    info = offset("ERR_INFO")
    valid = place("ERR_INFO", "VALID", 1)
    overflow = place("ERR_INFO", "OVERFLOW", 1)

    async def expect(code, address, extra):
        value = await bench.read(info)
        expected = place("ERR_INFO", "CODE", code) | valid | extra
        assert value == expected, f"ERR_INFO {value:#x}, expected {expected:#x}"
        assert await bench.read(offset("ERR_ADDR_LO")) == address & WORD
        assert await bench.read(offset("ERR_ADDR_HI")) == address >> 32

    async def clear():
        await bench.write(info, valid)
        assert await bench.read(info) == 0
        assert await bench.read(offset("ERR_ADDR_LO")) == 0 and await bench.read(offset("ERR_ADDR_HI")) == 0

    # Each unit alone, each code
    for unit in range(len(UNITS)):
        for name, code in CODES.items():
            address = rng.getrandbits(40)
            await bench.events(**error_inputs({unit: (code, address)}))
            await expect(code, address, 0)
            await clear()

    # Several units in one cycle: the first is logged and OVERFLOW is set
    for _ in range(20):
        units = rng.sample(range(len(UNITS)), rng.randint(2, 4))
        errors = {unit: (rng.choice(list(CODES.values())), rng.getrandbits(40)) for unit in units}
        await bench.events(**error_inputs(errors))
        first = min(units)
        await expect(errors[first][0], errors[first][1], overflow)
        await clear()

    # A later error only sets OVERFLOW, which is write-1-to-clear on its own
    await bench.events(**error_inputs({1: (CODES["DATA_WRITE"], 0x12_3456_7890)}))
    await bench.events(**error_inputs({0: (CODES["MD_FILL"], 0x00_0000_0040)}))
    await expect(CODES["DATA_WRITE"], 0x12_3456_7890, overflow)
    await bench.write(info, overflow)
    await expect(CODES["DATA_WRITE"], 0x12_3456_7890, 0)
    await bench.write(info, overflow | place("ERR_INFO", "CODE", 0xF), strb=0b0001)
    await expect(CODES["DATA_WRITE"], 0x12_3456_7890, 0)
    await bench.write(info, valid, strb=0b1101)
    await expect(CODES["DATA_WRITE"], 0x12_3456_7890, 0)

    # An error in the cycle of a clear is logged after it
    await FallingEdge(dut.clk)
    bench.apb.write_nowait(info, valid)
    while not (sample(dut.s_apb_psel) and sample(dut.s_apb_penable)):
        await FallingEdge(dut.clk)
    for name, value in error_inputs({3: (CODES["FREE_LIST"], 0xAB_0000_0020)}).items():
        getattr(dut, name).value = value
    await FallingEdge(dut.clk)
    bench.idle_events()
    await bench.apb.wait()
    await expect(CODES["FREE_LIST"], 0xAB_0000_0020, 0)
    await clear()
    bench.check()


@cocotb.test()
async def test_interrupt(dut):
    """IRQ_STATUS sets on errors, refused writes and low water, clears on write 1, and irq follows the enables."""
    bench = await start(dut)
    status = offset("IRQ_STATUS")
    enable = offset("IRQ_ENABLE")
    error = place("IRQ_STATUS", "ERROR", 1)
    pool = place("IRQ_STATUS", "POOL_EMPTY", 1)

    # Errors and pool-empty refusals of any unit
    for unit in range(len(UNITS)):
        await bench.events(**error_inputs({unit: (CODES["DATA_READ"], 0x100)}))
        assert await bench.read(status) == error
        await bench.write(status, error)
        assert await bench.read(status) == 0
        await bench.events(pool_empty=1 << unit)
        assert await bench.read(status) == pool
        await bench.write(status, pool)
        assert await bench.read(status) == 0
    await bench.write(offset("ERR_INFO"), place("ERR_INFO", "VALID", 1))

    # Low water follows the level and cannot be cleared while it holds
    for cls in range(CLASSES):
        bit = place("IRQ_STATUS", "LOW_WATER", 1 << cls)
        dut.below_low.value = 1 << cls
        await bench.cycles(2)
        await bench.write(status, bit)
        assert await bench.read(status) == bit
        dut.below_low.value = 0
        await FallingEdge(dut.clk)
        assert await bench.read(status) == bit
        await bench.write(status, bit)
        assert await bench.read(status) == 0

    # irq is the OR of the enabled status bits, in the same cycle
    async def irq_after(address, value):
        await bench.write(address, value)
        await bench.cycles(1)
        return int(dut.irq.value)

    await bench.events(**error_inputs({2: (CODES["REPACK_READ"], 0x200)}))
    assert int(dut.irq.value) == 0
    assert await irq_after(enable, pool) == 0
    assert await irq_after(enable, error) == 1
    assert await irq_after(status, error) == 0
    dut.below_low.value = 0b1000
    await bench.cycles(2)
    assert int(dut.irq.value) == 0
    assert await irq_after(enable, place("IRQ_STATUS", "LOW_WATER", 0b1000)) == 1
    dut.below_low.value = 0
    await bench.cycles(1)
    assert await irq_after(status, WORD) == 0
    await bench.write(enable, 0)
    bench.check()


@cocotb.test()
async def test_interrupt_clear_per_bit(dut):
    """A write to IRQ_STATUS clears only the bits written as 1, and a byte without its strobe keeps its bits."""
    bench = await start(dut)
    status = offset("IRQ_STATUS")
    error = place("IRQ_STATUS", "ERROR", 1)
    pool = place("IRQ_STATUS", "POOL_EMPTY", 1)

    await bench.events(**error_inputs({0: (CODES["DATA_WRITE"], 0x140)}))
    await bench.events(pool_empty=1)
    assert await bench.read(status) == error | pool

    await bench.write(status, 0)
    assert await bench.read(status) == error | pool
    await bench.write(status, error | pool, strb=0b1110)
    assert await bench.read(status) == error | pool
    await bench.write(status, error)
    assert await bench.read(status) == pool
    await bench.write(status, pool)
    assert await bench.read(status) == 0
    await bench.write(offset("ERR_INFO"), place("ERR_INFO", "VALID", 1))
    bench.check()


@cocotb.test()
async def test_random_traffic(dut):
    """Random APB reads and writes against random events keep every response and value as the map gives it."""
    bench = await start(dut)
    rng = bench.rng
    units = bench.units
    units.cap = [1 << 20] * CLASSES
    finished = False
    seen_errors = 0

    async def events():
        nonlocal seen_errors
        while not finished:
            await FallingEdge(dut.clk)
            errors = {unit: (rng.choice(list(CODES.values())), rng.getrandbits(40))
                      for unit in range(len(UNITS)) if rng.random() < 0.02}
            seen_errors += len(errors)
            for name, value in error_inputs(errors).items():
                getattr(dut, name).value = value
            dut.md_hit.value = rng.getrandbits(4)
            dut.below_low.value = rng.getrandbits(4) if rng.random() < 0.1 else 0
        bench.idle_events()

    driver = cocotb.start_soon(events())
    shadow = {}
    rw = [(register, name, address) for register, name, address in instances()
          if register.access == "RW" and register.name not in SETUP_ONLY + ("CTRL",)]
    for _ in range(400):
        register, name, address = rng.choice(rw)
        if rng.random() < 0.5:
            value = rng.getrandbits(32)
            await bench.write(address, value)
            shadow[name] = value & register.mask
        elif name in shadow:
            assert await bench.read(address) == shadow[name], f"{name} lost its value"
        else:
            await bench.read(rng.choice(sorted(mapped_offsets())))
    finished = True
    await driver
    assert seen_errors > 0
    assert await bench.read(offset("ERR_INFO")) & place("ERR_INFO", "VALID", 1)
    bench.check()


@cocotb.test()
async def test_reset_in_traffic(dut):
    """PREADY is low in reset, a reset in a command or a push clears it, and an access right after reset completes."""
    bench = await start(dut)
    units = bench.units
    units.cap = [64] * CLASSES

    # Reset in a command
    units.md_cycles = 1000
    await bench.write(offset("CTRL"), 0x3)
    await bench.write(offset("CMD"), place("CMD", "FORMAT", 1))
    await bench.cycles(5)
    assert int(dut.hold.value) == 1
    dut.rst_n.value = 0
    await bench.cycles(2)
    assert int(dut.s_apb_pready.value) == 0 and int(dut.hold.value) == 0
    units.md_left = 0

    # An access set up in the first cycle after reset completes with no wait state
    bench.apb.write_nowait(offset("PAGE_COUNT"), 0x55)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await bench.apb.wait()
    assert await bench.read(offset("PAGE_COUNT")) == 0x55
    assert await bench.read(offset("CTRL")) == 0
    assert await bench.read(offset("STATUS")) == 0

    # Reset in a push that waits, then a push started while reset was asserted
    units.push_delay = 1000
    bench.apb.write_nowait(offset("FL_PUSH", 1), 0x20)
    await bench.cycles(10)
    assert int(dut.push_valid.value) == 1
    dut.rst_n.value = 0
    await bench.cycles(2)
    assert int(dut.push_valid.value) == 0 and int(dut.s_apb_pready.value) == 0
    units.push_delay = 0
    dut.rst_n.value = 1
    await bench.apb.wait()
    pushes = [push for push in units.pushes if push[1] == 0x20]
    assert pushes == [(1, 0x20, True)], units.pushes
    assert await bench.read(offset("ID")) == BY_NAME["ID"].reset
    bench.check()


@cocotb.test()
async def test_header(dut):
    """The C header gives the offsets, fields and codes of the register map."""
    registers, problems, unparsed = check_regs_header.parse_register_map(DOC, COUNTS)
    defines = check_regs_header.read_header(HEADER, PREFIX)
    problems += check_regs_header.compare(registers, defines, str(HEADER), unparsed, PREFIX)
    assert not problems, problems
    for name, code in CODES.items():
        assert defines[f"ERR_INFO_CODE_{name}"][0] == code
