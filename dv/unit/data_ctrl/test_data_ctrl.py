"""Data array controller against a Python model of segment storage."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

SETS = 1024
SEGS = 64
SEG_BITS = 128
SEG_MASK = (1 << SEG_BITS) - 1
BANKS = 4
SUBARRAYS = 64
ROWS_PER_SET = SEGS // BANKS
READ_LATENCY = 2
DST_R, DST_MERGE, DST_WB = 1, 2, 3


def bank_use(set_index, start, size):
    """Sub-array per bank for a foreground run, from the organization table."""
    use = {}
    for k in range(size):
        segment = start + k
        bank = segment % BANKS
        assert bank not in use
        use[bank] = (set_index + segment // BANKS) % SUBARRAYS
    return use


def bg_sub(set_index, row):
    return (set_index + row) % SUBARRAYS


def random_run(rng):
    size = rng.randint(1, 4)
    return rng.randint(0, SEGS - size), size


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.rng = random.Random(cocotb.RANDOM_SEED)
        self.storage = {}
        self.cycle = 0
        self.pending_fg = deque()
        self.pending_bg = [deque() for _ in range(BANKS)]
        self.fg_reads = 0
        self.bg_reads = 0
        self.stalls = 0

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns").start())
        self.idle_inputs()
        await self.reset()

    def idle_inputs(self):
        dut = self.dut
        dut.fg_valid.value = 0
        dut.fg_write.value = 0
        dut.fg_set.value = 0
        dut.fg_start.value = 0
        dut.fg_size.value = 0
        dut.fg_data.value = 0
        dut.fg_dst.value = 0
        dut.fg_dst_idx.value = 0
        dut.bg_valid.value = 0
        dut.bg_write.value = 0
        dut.bg_force_grant.value = 0
        dut.bg_set.value = 0
        dut.bg_row.value = 0
        self.drive_next(None, {})

    async def reset(self, cycles=3):
        self.dut.rst_n.value = 0
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
            self.idle_inputs()
            self.dut.rst_n.value = 0
        self.pending_fg.clear()
        for queue in self.pending_bg:
            queue.clear()
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    # MODEL
    def read_segments(self, set_index, start, size):
        value = 0
        for k in range(size):
            value |= self.storage[(set_index, start + k)] << (k * SEG_BITS)
        return value

    def write_segments(self, set_index, start, size, data):
        for k in range(size):
            self.storage[(set_index, start + k)] = (data >> (k * SEG_BITS)) & SEG_MASK

    # ONE CYCLE
    def drive_next(self, fg, bg):
        """Announce the requests of the next cycle, which the controller decodes a cycle ahead."""
        dut = self.dut
        dut.fg_next_valid.value = int(fg is not None)
        dut.fg_next_write.value = int(fg["write"]) if fg is not None else 0
        dut.fg_next_set.value = fg["set"] if fg is not None else 0
        dut.fg_next_start.value = fg["start"] if fg is not None else 0
        dut.fg_next_size.value = fg["size"] if fg is not None else 0
        dut.fg_next_data.value = fg.get("data", 0) if fg is not None else 0
        valid = write = force = row = wdata = 0
        for bank, request in bg.items():
            valid |= 1 << bank
            write |= int(request["write"]) << bank
            force |= int(request.get("force", False)) << bank
            row |= request["row"] << (4 * bank)
            wdata |= request.get("data", 0) << (SEG_BITS * bank)
        dut.bg_next_valid.value = valid
        dut.bg_next_write.value = write
        dut.bg_next_force_grant.value = force
        dut.bg_next_row.value = row
        dut.bg_next_wdata.value = wdata
        if bg:
            dut.bg_set.value = next(iter(bg.values()))["set"]

    async def step(self, fg=None, bg=None, withdrawn=False):
        """Drive one cycle. fg is a dict or None, bg a dict of bank -> request. Returns stall.

        A withdrawn fg is announced and then not presented, like a victim read that finds no
        write-back entry free. It still takes its sub-arrays and may stall, but returns nothing.
        """
        dut = self.dut
        assert not withdrawn or (fg is not None and not fg["write"])
        bg = bg or {}
        bg_set = next(iter(bg.values()))["set"] if bg else 0
        for request in bg.values():
            assert request["set"] == bg_set

        # The requests are announced in the second half of the cycle before their own.
        await FallingEdge(dut.clk)
        self.drive_next(fg, bg)
        await RisingEdge(dut.clk)
        self.cycle += 1

        dut.fg_valid.value = int(fg is not None and not withdrawn)
        if fg is not None:
            dut.fg_write.value = int(fg["write"])
            dut.fg_set.value = fg["set"]
            dut.fg_start.value = fg["start"]
            dut.fg_size.value = fg["size"]
            dut.fg_data.value = fg.get("data", 0)
            dut.fg_dst.value = fg.get("dst", DST_R)
            dut.fg_dst_idx.value = fg.get("dst_idx", 0)

        valid = write = force = row = 0
        for bank, request in bg.items():
            valid |= 1 << bank
            write |= int(request["write"]) << bank
            force |= int(request.get("force", False)) << bank
            row |= request["row"] << (4 * bank)
        dut.bg_valid.value = valid
        dut.bg_write.value = write
        dut.bg_force_grant.value = force
        dut.bg_row.value = row

        await ReadOnly()

        # EXPECTED ARBITRATION
        use = bank_use(fg["set"], fg["start"], fg["size"]) if fg is not None else {}
        conflict = {b for b, r in bg.items() if b in use and use[b] == bg_sub(bg_set, r["row"])}
        forced = {b for b in conflict if bg[b].get("force", False)}
        expect_stall = bool(forced)
        expect_grant = {b for b in bg if b not in conflict or b in forced}
        stall = int(dut.fg_stall.value)
        grant = int(dut.bg_grant.value)
        assert stall == int(expect_stall), f"cycle {self.cycle}: stall {stall}, expected {expect_stall}"
        got_grant = {b for b in range(BANKS) if (grant >> b) & 1}
        assert got_grant == expect_grant, f"cycle {self.cycle}: grant {got_grant}, expected {expect_grant}"

        self.check_returns()

        # READS SEE THE STATE BEFORE THIS CYCLE'S WRITES
        if fg is not None and not expect_stall and not fg["write"] and not withdrawn:
            expected = self.read_segments(fg["set"], fg["start"], fg["size"])
            self.pending_fg.append((self.cycle + READ_LATENCY, expected, fg))
            self.fg_reads += 1
        for bank in expect_grant:
            request = bg[bank]
            segment = request["row"] * BANKS + bank
            if not request["write"]:
                expected = self.storage[(bg_set, segment)]
                self.pending_bg[bank].append((self.cycle + READ_LATENCY, expected))
                self.bg_reads += 1
        if fg is not None and not expect_stall and fg["write"]:
            self.write_segments(fg["set"], fg["start"], fg["size"], fg["data"])
        for bank in expect_grant:
            request = bg[bank]
            if request["write"]:
                self.storage[(bg_set, request["row"] * BANKS + bank)] = request["data"]
        self.stalls += int(expect_stall)
        return bool(expect_stall)

    def check_returns(self):
        dut = self.dut
        ret_valid = int(dut.ret_valid.value)
        due = self.pending_fg and self.pending_fg[0][0] == self.cycle
        if due:
            assert ret_valid, f"cycle {self.cycle}: read return missing"
            _, expected, request = self.pending_fg.popleft()
            data = int(dut.ret_data.value)
            assert data == expected, (
                f"cycle {self.cycle}: set {request['set']} start {request['start']} size {request['size']}"
                f" returned {data:#x}, expected {expected:#x}"
            )
            assert int(dut.ret_size.value) == request["size"]
            assert int(dut.ret_dst.value) == request.get("dst", DST_R)
            assert int(dut.ret_dst_idx.value) == request.get("dst_idx", 0)
        else:
            assert not ret_valid, f"cycle {self.cycle}: read return without a read two cycles earlier"

        rvalid = int(dut.bg_rvalid.value)
        rdata = int(dut.bg_rdata.value) if rvalid else 0
        for bank in range(BANKS):
            queue = self.pending_bg[bank]
            bank_due = queue and queue[0][0] == self.cycle
            bank_valid = (rvalid >> bank) & 1
            assert bank_valid == int(bool(bank_due)), f"cycle {self.cycle}: bank {bank} rvalid {bank_valid}"
            if bank_due:
                _, expected = queue.popleft()
                got = (rdata >> (bank * SEG_BITS)) & SEG_MASK
                assert got == expected, f"cycle {self.cycle}: bank {bank} background data {got:#x}, expected {expected:#x}"

    async def drain(self):
        for _ in range(READ_LATENCY + 1):
            await self.step()
        assert not self.pending_fg and not any(self.pending_bg)

    # COMMON SEQUENCES
    def fg_write(self, set_index, start, size, data=None):
        if data is None:
            data = self.rng.getrandbits(SEG_BITS * size) if size else 0
        return {"write": True, "set": set_index, "start": start, "size": size, "data": data}

    def fg_read(self, set_index, start, size):
        return {
            "write": False,
            "set": set_index,
            "start": start,
            "size": size,
            "dst": self.rng.choice((DST_R, DST_MERGE, DST_WB)),
            "dst_idx": self.rng.getrandbits(6),
            "data": self.rng.getrandbits(512),
        }

    async def fill_set(self, set_index):
        for start in range(0, SEGS, 4):
            await self.step(fg=self.fg_write(set_index, start, 4))

    async def issue(self, fg, bg=None):
        """Issue a foreground access, repeating it while stalled as the tag pipeline does."""
        while await self.step(fg=fg, bg=bg):
            bg = None


@cocotb.test()
async def test_every_start_and_size(dut):
    """Write and read back every run of every start and size in sets at both ends and two random ones."""
    bench = Bench(dut)
    await bench.start()
    sets = [0, SETS - 1, 63, 64] + [bench.rng.randrange(SETS) for _ in range(2)]
    for set_index in sets:
        await bench.fill_set(set_index)
        for size in range(1, 5):
            for start in range(SEGS - size + 1):
                await bench.step(fg=bench.fg_write(set_index, start, size))
                await bench.step(fg=bench.fg_read(set_index, start, size))
    await bench.drain()
    dut._log.info("%d reads checked", bench.fg_reads)


@cocotb.test()
async def test_size_zero(dut):
    """A size-0 read returns a zero line with the normal latency, and a size-0 write changes nothing."""
    bench = Bench(dut)
    await bench.start()
    await bench.fill_set(5)
    for start in range(SEGS):
        await bench.step(fg=bench.fg_write(5, start, 0))
        await bench.step(fg=bench.fg_read(5, start, 0))
        await bench.step(fg=bench.fg_read(5, start, 1))
    await bench.drain()


@cocotb.test()
async def test_back_to_back(dut):
    """Random reads and writes every cycle over sets that share sub-arrays."""
    bench = Bench(dut)
    await bench.start()
    sets = [100, 101, 102, 164]
    for set_index in sets:
        await bench.fill_set(set_index)
    for _ in range(3000):
        if bench.rng.random() < 0.1:
            await bench.step()
            continue
        set_index = bench.rng.choice(sets)
        start, size = random_run(bench.rng)
        if bench.rng.random() < 0.05:
            size = 0
        if bench.rng.random() < 0.5:
            await bench.step(fg=bench.fg_write(set_index, start, size))
        else:
            await bench.step(fg=bench.fg_read(set_index, start, size))
    await bench.drain()
    dut._log.info("%d reads checked", bench.fg_reads)


@cocotb.test()
async def test_forced_grant_stall(dut):
    """A forced background access to the foreground's sub-array stalls the foreground for one cycle."""
    bench = Bench(dut)
    await bench.start()
    await bench.fill_set(7)
    for start in range(SEGS - 3):
        use = bank_use(7, start, 4)
        bank = bench.rng.randrange(BANKS)
        row = (start + ((bank - start) % BANKS)) // BANKS
        assert use[bank] == bg_sub(7, row)
        write = bench.rng.random() < 0.5
        bg = {bank: {"set": 7, "row": row, "write": write, "force": True, "data": bench.rng.getrandbits(SEG_BITS)}}
        if bench.rng.random() < 0.5:
            fg = bench.fg_write(7, start, 4)
        else:
            fg = bench.fg_read(7, start, 4)
        stalled = await bench.step(fg=fg, bg=bg)
        assert stalled
        assert not await bench.step(fg=fg)
        await bench.step(fg=bench.fg_read(7, start, 4))
    # Unforced conflicts are refused and the foreground proceeds.
    for start in range(SEGS - 3):
        bank = bench.rng.randrange(BANKS)
        row = (start + ((bank - start) % BANKS)) // BANKS
        bg = {bank: {"set": 7, "row": row, "write": True, "data": bench.rng.getrandbits(SEG_BITS)}}
        assert not await bench.step(fg=bench.fg_read(7, start, 4), bg=bg)
    await bench.drain()
    assert bench.stalls == SEGS - 3


@cocotb.test()
async def test_background_mixed(dut):
    """Random background rows beside random foreground traffic, with and without force."""
    bench = Bench(dut)
    await bench.start()
    sets = [300, 301, 315, 364]
    for set_index in sets:
        await bench.fill_set(set_index)
    bg_set = bench.rng.choice(sets)
    for cycle in range(3000):
        # The background set holds through a pass, and a pass ends before the next starts.
        if cycle % 16 == 0:
            bg_set = bench.rng.choice(sets)
            await bench.step()
        fg = None
        if bench.rng.random() < 0.8:
            set_index = bench.rng.choice(sets)
            start, size = random_run(bench.rng)
            if bench.rng.random() < 0.5:
                fg = bench.fg_write(set_index, start, size)
            else:
                fg = bench.fg_read(set_index, start, size)
        bg = {}
        for bank in range(BANKS):
            if bench.rng.random() < 0.5:
                bg[bank] = {
                    "set": bg_set,
                    "row": bench.rng.randrange(ROWS_PER_SET),
                    "write": bench.rng.random() < 0.5,
                    "force": bench.rng.random() < 0.2,
                    "data": bench.rng.getrandbits(SEG_BITS),
                }
        if fg is None:
            await bench.step(bg=bg)
        else:
            await bench.issue(fg, bg)
    await bench.drain()
    dut._log.info("%d foreground and %d background reads, %d stalls", bench.fg_reads, bench.bg_reads, bench.stalls)
    assert bench.stalls > 0 and bench.bg_reads > 0


@cocotb.test()
async def test_withdrawn_read(dut):
    """An announced read that does not come refuses or yields to background rows as a read would, and returns nothing."""
    bench = Bench(dut)
    await bench.start()
    await bench.fill_set(11)
    for start in range(SEGS - 3):
        bank = bench.rng.randrange(BANKS)
        row = (start + ((bank - start) % BANKS)) // BANKS
        other = (bank + 1) % BANKS
        other_row = (row + 8) % ROWS_PER_SET
        bg = {
            bank: {"set": 11, "row": row, "write": True, "force": bench.rng.random() < 0.5,
                   "data": bench.rng.getrandbits(SEG_BITS)},
            other: {"set": 11, "row": other_row, "write": False},
        }
        await bench.step(fg=bench.fg_read(11, start, 4), bg=bg, withdrawn=True)
        await bench.step(fg=bench.fg_read(11, start, 4))
    await bench.drain()
    dut._log.info("%d reads checked, %d stalls", bench.fg_reads, bench.stalls)
    assert bench.stalls > 0


@cocotb.test()
async def test_reset_drops_returns(dut):
    """Reads in flight at reset return nothing, and the array serves reads in the first cycle after reset."""
    bench = Bench(dut)
    await bench.start()
    await bench.fill_set(9)
    await bench.step(fg=bench.fg_read(9, 0, 4))
    await bench.step(fg=bench.fg_read(9, 4, 4))
    bench.pending_fg.clear()
    await RisingEdge(dut.clk)
    # The reset is synchronous, so the first reset cycle still shows the older read's return.
    for cycle in range(3):
        await FallingEdge(dut.clk)
        bench.idle_inputs()
        dut.rst_n.value = 0
        await ReadOnly()
        if cycle > 0:
            assert not int(dut.ret_valid.value), "read return during reset"
            assert not int(dut.bg_rvalid.value), "background return during reset"
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await bench.step(fg=bench.fg_read(9, 8, 4))
    await bench.drain()
