"""Tag pipeline smoke tests against the set-state model."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from tag_model import DST, EVICT_MODE, OP, RES, RSN, SRC, TagModel, addr_set, make_addr

SETS = 1024
SOURCES = 5
WB_SLOTS = 16
ENGINE_PORT, COMMIT_PORT, MSHR_PORT, MAINT_PORT, FRONT_PORT = range(SOURCES)

OP_FIELDS = [("kind", 4), ("src", 3), ("tag_id", 6), ("rslot", 4), ("axi_id", 8), ("addr", 34),
             ("size", 3), ("data", 512), ("strb", 64), ("dirty", 1), ("flush", 1), ("way", 3),
             ("evict_mode", 2), ("orig_kind", 4)]
RES_FIELDS = [("valid", 1), ("src", 3), ("kind", 4), ("tag_id", 6), ("res", 3), ("reason", 4),
              ("mshr_idx", 5), ("size", 3), ("addr", 34)]
FG_FIELDS = [("write", 1), ("set", 10), ("start", 6), ("size", 3), ("data", 512), ("dst", 2),
             ("dst_idx", 6)]
OP_W = sum(width for _, width in OP_FIELDS)


def pack(fields, values):
    word = 0
    for name, width in fields:
        word = (word << width) | (values.get(name, 0) & ((1 << width) - 1))
    return word


def unpack(fields, word):
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


def random_payload(rng, size):
    return rng.getrandbits(128 * size) if size else 0


class Bench:
    def __init__(self, dut, seed_offset=0):
        self.dut = dut
        self.rng = random.Random(cocotb.RANDOM_SEED + seed_offset)
        self.cycle = 0
        self.queues = [deque() for _ in range(SOURCES)]
        self.in_flight = deque()   # (op, accept cycle) in grant order
        self.resolutions = []      # (op, res, tags, free, accesses, wb allocations, cycle)
        self.accesses = []         # foreground accesses taken since the last resolution
        self.wb_allocs = []
        self.mshr_allocs = []
        self.ready_cycles = []
        self.stall_rate = 0.0
        self.engine_idle = 0
        self.pool_avail = 16
        self.lock = None           # set locked by the engine, driven from the next cycle
        self.in_reset = False
        # Write-back entries as the buffer stub holds them, each freed by a B response 1 to
        # b_latency cycles after its allocation, one B per cycle.
        self.b_rng = random.Random(cocotb.RANDOM_SEED + seed_offset + 100)
        self.b_latency = 5
        self.wb_due = {}           # busy entry: cycle its B may come
        self.wb_entry_errors = []
        self.wb_moved_in_stall = 0
        self.held_wb = None        # write-back access stalled in the last cycle

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns").start())
        self.drive_idle()
        self.dut.rst_n.value = 0
        for _ in range(3):
            await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    def drive_idle(self):
        dut = self.dut
        dut.src_valid.value = 0
        dut.src_op.value = 0
        dut.engine_idle.value = 0
        dut.fg_stall.value = 0
        dut.pool_avail.value = self.pool_avail
        dut.lock_valid.value = 0
        dut.lock_set.value = 0
        dut.resv_valid.value = 0
        dut.resv_set.value = 0
        dut.mshr_release.value = 0
        dut.mshr_release_idx.value = 0
        dut.wb_b_valid.value = 0
        dut.wb_b_idx.value = 0

    async def wait_init(self, limit=1100):
        for _ in range(limit):
            await self.step()
            if int(self.dut.init_done.value):
                return
        raise AssertionError("initialization walk did not finish")

    # ONE CYCLE
    async def step(self, release=None):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1

        valid = 0
        ops = 0
        for port, queue in enumerate(self.queues):
            if queue:
                valid |= 1 << port
                ops |= pack(OP_FIELDS, queue[0]) << (OP_W * port)
        dut.src_valid.value = valid
        dut.src_op.value = ops
        dut.fg_stall.value = int(self.rng.random() < self.stall_rate)
        dut.engine_idle.value = self.engine_idle
        dut.pool_avail.value = self.pool_avail
        dut.lock_valid.value = int(self.lock is not None)
        dut.lock_set.value = self.lock or 0
        if self.in_reset:
            dut.rst_n.value = 0
        dut.mshr_release.value = int(release is not None)
        dut.mshr_release_idx.value = release or 0
        due = sorted(entry for entry, cycle in self.wb_due.items() if cycle <= self.cycle)
        b_entry = self.b_rng.choice(due) if due and not self.in_reset else None
        dut.wb_b_valid.value = int(b_entry is not None)
        dut.wb_b_idx.value = b_entry or 0

        await ReadOnly()
        ready = int(dut.src_ready.value)
        if ready:
            self.ready_cycles.append(self.cycle)
        for port in range(SOURCES):
            if ready >> port & 1:
                assert valid >> port & 1, f"port {port} ready without valid"
                self.in_flight.append((self.queues[port].popleft(), self.cycle))

        # A write-back access must name the entry that the buffer allocates in the cycle it
        # completes, the lowest free one, even when a B response moved that entry while it stalled.
        free = [entry for entry in range(WB_SLOTS) if entry not in self.wb_due]
        access = None
        if int(dut.fg_valid.value):
            access = unpack(FG_FIELDS, int(dut.fg_req.value))
        held, self.held_wb = self.held_wb, None
        if access and access["dst"] == DST["WB"]:
            if held is not None and access["dst_idx"] != held:
                self.wb_moved_in_stall += 1
            if int(dut.fg_stall.value):
                self.held_wb = access["dst_idx"]
            elif not free or access["dst_idx"] != free[0] or not int(dut.wb_alloc_valid.value):
                self.wb_entry_errors.append((self.cycle, access["dst_idx"], free[:1]))
        if access and not int(dut.fg_stall.value):
            self.accesses.append(access)
        if int(dut.wb_alloc_valid.value):
            self.wb_allocs.append((int(dut.wb_alloc_addr.value), int(dut.wb_alloc_use_resv.value)))
        if b_entry is not None:
            del self.wb_due[b_entry]
        if int(dut.wb_alloc_valid.value) and free:
            self.wb_due[free[0]] = self.cycle + self.b_rng.randint(1, self.b_latency)
        if self.in_reset:
            self.wb_due.clear()
        if int(dut.mshr_alloc_valid.value):
            self.mshr_allocs.append((int(dut.mshr_alloc_new.value), int(dut.mshr_alloc_idx.value)))

        # Fields of an idle resolution bus may be unknown, so only a valid one is converted.
        if str(dut.res.value)[0] == "1":
            res = unpack(RES_FIELDS, int(dut.res.value))
            assert self.in_flight, "resolution without an accepted op"
            op, accepted = self.in_flight.popleft()
            self.resolutions.append(dict(
                op=op, res=res, tags=int(dut.res_tags.value), free=int(dut.res_free.value),
                accesses=self.accesses, wb_allocs=self.wb_allocs, mshr_allocs=self.mshr_allocs,
                resv_return=int(dut.wb_resv_return.value), handoff=int(dut.handoff_valid.value),
                latency=self.cycle - accepted))
            self.accesses, self.wb_allocs, self.mshr_allocs = [], [], []

    async def drain(self, limit=200):
        for _ in range(limit):
            if not any(self.queues) and not self.in_flight:
                return
            await self.step()
        raise AssertionError("pipeline did not drain")


def check(model, record):
    """Compare one resolution with the model's outcome for the same op."""
    op, res = record["op"], record["res"]
    want = model.apply(op)
    name = f"op kind {op['kind']} addr {op['addr']:#x}"
    assert res["kind"] == op["kind"] and res["tag_id"] == op["tag_id"], f"{name}: wrong op resolved"
    assert res["src"] == op["src"], f"{name}: source {res['src']}"
    assert res["res"] == want.res, f"{name}: resolution {res['res']}, model {want.res}"
    assert res["reason"] == want.reason, f"{name}: reason {res['reason']}, model {want.reason}"
    if want.res == RES["HIT"]:
        assert res["size"] == want.size, f"{name}: size {res['size']}, model {want.size}"
    if want.mshr_idx is not None:
        assert res["mshr_idx"] == want.mshr_idx, f"{name}: MSHR {res['mshr_idx']}, model {want.mshr_idx}"

    tags, free = model.packed_state(addr_set(op["addr"]))
    assert record["free"] == free, f"{name}: free map {record['free']:#x}, model {free:#x}"
    assert record["tags"] == tags, f"{name}: set tags differ from the model"

    victims = [(addr, int(use)) for addr, _, _, use in want.victims]
    assert record["wb_allocs"] == victims, f"{name}: write-backs {record['wb_allocs']}, model {victims}"
    expect = [dict(write=0, start=start, size=size, dst=DST["WB"]) for _, start, size, _ in want.victims]
    if want.access:
        expect.append(want.access)
    got = record["accesses"]
    assert len(got) == len(expect), f"{name}: {len(got)} data accesses, model {len(expect)}"
    for access, wanted in zip(got, expect):
        assert access["set"] == addr_set(op["addr"]), f"{name}: data access to the wrong set"
        for key, value in wanted.items():
            assert access[key] == value, f"{name}: data access {key} {access[key]}, model {value}"
    assert record["resv_return"] == int(want.resv_return), f"{name}: reservation return"
    assert record["handoff"] == int(want.handoff), f"{name}: engine hand-off"


def front_op(bench, kind, addr, size=0, tag_id=0, axi_id=0):
    return dict(kind=OP[kind], src=SRC["FRONT"], addr=addr, size=size, tag_id=tag_id,
                rslot=tag_id % 16, axi_id=axi_id, data=random_payload(bench.rng, size))


@cocotb.test()
async def test_init_walk(dut):
    """No source is taken during the walk, which leaves every set empty and free."""
    bench = Bench(dut)
    await bench.start()
    bench.queues[FRONT_PORT].append(front_op(bench, "READ", make_addr(5, 1023, 2), tag_id=1, axi_id=1))
    bench.queues[ENGINE_PORT].append(dict(kind=OP["LOCK"], src=SRC["ENGINE"], addr=make_addr(1, 3, 0)))
    cycles = 0
    while True:
        await bench.step()
        cycles += 1
        if int(dut.init_done.value):
            break
        assert not bench.ready_cycles, f"source taken in walk cycle {cycles}"
        assert cycles <= 1100, "walk did not finish"
    assert 1024 <= cycles <= 1026, f"walk took {cycles} cycles"

    for number, set_index in enumerate((0, 1, 511, 1022)):
        bench.queues[FRONT_PORT].append(front_op(bench, "READ", make_addr(7, set_index, 0),
                                                 tag_id=2 + number, axi_id=2 + number))
    await bench.drain()
    model = TagModel()
    for record in bench.resolutions:
        if record["op"]["kind"] == OP["LOCK"]:
            assert record["res"]["res"] == RES["DONE"]
            continue
        check(model, record)


@cocotb.test()
async def test_hit_latency_and_rate(dut):
    """Read hits to one set resolve four cycles after grant, one per cycle."""
    bench = Bench(dut, 1)
    await bench.start()
    await bench.wait_init()
    model = TagModel()
    set_index = 17
    for line in range(4):
        bench.queues[FRONT_PORT].append(front_op(bench, "WRITE", make_addr(3, set_index, line),
                                                 size=line + 1, tag_id=line))
    await bench.drain()
    bench.ready_cycles.clear()
    for number in range(32):
        bench.queues[FRONT_PORT].append(front_op(bench, "READ", make_addr(3, set_index, number % 4),
                                                 tag_id=number % 64, axi_id=number))
    first = bench.cycle + 1
    await bench.drain()
    for record in bench.resolutions:
        check(model, record)
    reads = [record for record in bench.resolutions if record["op"]["kind"] == OP["READ"]]
    assert all(record["res"]["res"] == RES["HIT"] for record in reads)
    assert all(record["latency"] == 4 for record in reads), [record["latency"] for record in reads]
    assert bench.ready_cycles == list(range(first, first + 32)), "read hits were not taken every cycle"


@cocotb.test()
async def test_random_stream(dut):
    """Back-to-back reads, writes and commits over a few sets, with data-array stalls."""
    bench = Bench(dut, 2)
    await bench.start()
    await bench.wait_init()
    bench.stall_rate = 0.2
    model = TagModel()
    rng = bench.rng
    sets = [5, 6, 5 + 64]
    for block in range(6):
        for number in range(80):
            kind = rng.choice(["READ", "READ", "WRITE", "WRITE", "COMMIT"])
            addr = make_addr(rng.randrange(14), rng.choice(sets), rng.randrange(4))
            size = rng.choice([0, 1, 2, 2, 3, 4, 4])
            op = front_op(bench, kind, addr, size=size, tag_id=number % 64, axi_id=number)
            if kind == "COMMIT":
                op["src"] = SRC["COMMIT"]
                bench.queues[COMMIT_PORT].append(op)
            else:
                bench.queues[FRONT_PORT].append(op)
        await bench.drain(2000)
        for record in bench.resolutions:
            check(model, record)
        bench.resolutions.clear()
        for index in sorted(model.mshrs):
            await bench.step(release=index)
            model.release(index)
        await bench.step()
    dut._log.info("random stream passed with %d ops", 6 * 80)


async def resident_blocks(dut, seed, set_index):
    """Bench and model with lines 0 and 1 of super-blocks 0 to 3 of one set written."""
    bench = Bench(dut, seed)
    await bench.start()
    await bench.wait_init()
    for tag in range(4):
        for line in range(2):
            bench.queues[FRONT_PORT].append(front_op(bench, "WRITE", make_addr(tag, set_index, line), size=1,
                                                     tag_id=2 * tag + line))
    await bench.drain()
    return bench, TagModel()


@cocotb.test()
async def test_reads_pass_placements(dut):
    """Reads of a set pass the placements of other lines ahead of them, unless a placement evicts."""
    set_index = 40
    bench, model = await resident_blocks(dut, 9, set_index)
    rng = bench.rng

    # Every third op places a new line in a resident super-block, so nothing waits in T1.
    bench.ready_cycles.clear()
    for number in range(24):
        if number % 3 == 0:
            placed = number // 3
            op = front_op(bench, "WRITE", make_addr(placed % 4, set_index, 2 + placed // 4), size=2,
                          tag_id=number)
        else:
            op = front_op(bench, "READ", make_addr(rng.randrange(4), set_index, rng.randrange(2)),
                          tag_id=number, axi_id=number)
        bench.queues[FRONT_PORT].append(op)
    first = bench.cycle + 1
    await bench.drain()
    assert bench.ready_cycles == list(range(first, first + 24)), f"ops waited: {bench.ready_cycles}"

    # A new super-block in a full set evicts one, so the reads behind it wait and those of the victim miss.
    set_index = 41
    for tag in range(8):
        bench.queues[FRONT_PORT].append(front_op(bench, "WRITE", make_addr(tag, set_index, 0), size=1,
                                                 tag_id=tag))
    for tag in range(8, 12):
        bench.queues[FRONT_PORT].append(front_op(bench, "WRITE", make_addr(tag, set_index, 1), size=1,
                                                 tag_id=tag))
        for other in range(8):
            bench.queues[FRONT_PORT].append(front_op(bench, "READ", make_addr(other, set_index, 0),
                                                     tag_id=8 * tag + other - 48, axi_id=8 * tag + other))
    await bench.drain(500)
    for record in bench.resolutions:
        check(model, record)
    misses = [record for record in bench.resolutions if record["res"]["res"] == RES["MISS"]]
    assert misses, "no read found its super-block evicted"


@cocotb.test()
async def test_writes_pass_placements(dut):
    """Writes and commits into resident super-blocks pass the placements of other lines ahead of them."""
    set_index = 42
    bench, model = await resident_blocks(dut, 11, set_index)
    rng = bench.rng

    # Each group places a new line, grows an old one to a new run and writes a third in place, so
    # every write follows an allocation directly and nothing waits in T1.
    bench.ready_cycles.clear()
    for group in range(8):
        placed = make_addr(group % 4, set_index, 2 + group // 4)
        grown = make_addr(group % 4, set_index, group // 4)
        kept = make_addr((group + 2) % 4, set_index, group // 4)
        for number, (addr, size) in enumerate(((placed, 2), (grown, 2), (kept, 1))):
            bench.queues[FRONT_PORT].append(front_op(bench, "WRITE", addr, size=size, tag_id=3 * group + number))
    first = bench.cycle + 1
    await bench.drain()
    assert bench.ready_cycles == list(range(first, first + 24)), f"ops waited: {bench.ready_cycles}"
    for record in bench.resolutions:
        check(model, record)
    bench.resolutions.clear()

    # Reads, writes and commits of every size to the same super-blocks, with data-array stalls.
    bench.stall_rate = 0.2
    for number in range(160):
        kind = rng.choice(["READ", "WRITE", "WRITE", "COMMIT"])
        addr = make_addr(rng.randrange(4), set_index, rng.randrange(4))
        op = front_op(bench, kind, addr, size=rng.choice([0, 1, 2, 3]), tag_id=number % 64, axi_id=number)
        if kind == "COMMIT":
            op["src"] = SRC["COMMIT"]
            bench.queues[COMMIT_PORT].append(op)
        else:
            bench.queues[FRONT_PORT].append(op)
    await bench.drain(2000)
    for record in bench.resolutions:
        check(model, record)


@cocotb.test()
async def test_install_victims(dut):
    """INSTALLs that evict dirty super-blocks pay the first victim with their reservation."""
    bench = Bench(dut, 3)
    await bench.start()
    await bench.wait_init()
    model = TagModel()
    set_index = 200
    for tag in range(8):
        for line in range(4):
            bench.queues[FRONT_PORT].append(front_op(bench, "WRITE", make_addr(tag, set_index, line),
                                                     size=2, tag_id=line))
    await bench.drain(500)
    for tag in range(8, 12):
        op = dict(kind=OP["INSTALL"], src=SRC["MSHR"], tag_id=tag, addr=make_addr(tag, set_index, 1),
                  size=4, data=random_payload(bench.rng, 4), dirty=0)
        bench.queues[MSHR_PORT].append(op)
    await bench.drain(500)
    for record in bench.resolutions:
        check(model, record)
    installs = [record for record in bench.resolutions if record["op"]["kind"] == OP["INSTALL"]]
    assert any(record["wb_allocs"] for record in installs), "no INSTALL evicted a dirty line"


@cocotb.test()
async def test_evict_and_maint(dut):
    """Line and super-block EVICTs, cleans and flushes free the runs and write back the dirty lines."""
    bench = Bench(dut, 4)
    await bench.start()
    await bench.wait_init()
    bench.stall_rate = 0.1
    model = TagModel()
    rng = bench.rng
    sets = [300, 301]
    seen = dict(evict_wb=0, maint_wb=0, evict_done=0)
    for block in range(4):
        for set_index in sets:
            for tag in range(10):
                line = rng.randrange(4)
                size = rng.choice([0, 1, 2, 3, 4])
                addr = make_addr(tag, set_index, line)
                if rng.random() < 0.5:
                    bench.queues[FRONT_PORT].append(front_op(bench, "WRITE", addr, size=size, tag_id=tag))
                else:
                    bench.queues[MSHR_PORT].append(dict(
                        kind=OP["INSTALL"], src=SRC["MSHR"], tag_id=tag, addr=addr, size=size,
                        data=random_payload(rng, size), dirty=rng.randrange(2)))
        await bench.drain(1000)
        for number in range(24):
            set_index = rng.choice(sets)
            addr = make_addr(rng.randrange(12), set_index, rng.randrange(4))
            choice = rng.random()
            if choice < 0.4:
                bench.queues[ENGINE_PORT].append(dict(
                    kind=OP["EVICT"], src=SRC["ENGINE"], tag_id=0, addr=addr,
                    evict_mode=rng.choice(list(EVICT_MODE.values()))))
            elif choice < 0.7:
                bench.queues[MAINT_PORT].append(dict(
                    kind=OP["MAINT"], src=SRC["MAINT"], tag_id=0, addr=addr, way=rng.randrange(8),
                    flush=rng.randrange(2)))
            else:
                bench.queues[FRONT_PORT].append(front_op(bench, "WRITE", addr, size=rng.randrange(5),
                                                         tag_id=number))
        await bench.drain(1000)
        for record in bench.resolutions:
            check(model, record)
            kind = record["op"]["kind"]
            if kind == OP["EVICT"]:
                seen["evict_done"] += 1
                seen["evict_wb"] += len(record["wb_allocs"])
            elif kind == OP["MAINT"]:
                seen["maint_wb"] += len(record["wb_allocs"])
        bench.resolutions.clear()
    assert all(seen.values()), f"stimulus too weak: {seen}"
    dut._log.info("evictions and maintenance matched the model: %s", seen)


async def resolve_one(bench, port, op, limit=50):
    """Send one op and return its resolution record."""
    count = len(bench.resolutions)
    bench.queues[port].append(op)
    for _ in range(limit):
        await bench.step()
        if len(bench.resolutions) > count:
            return bench.resolutions[-1]
    raise AssertionError(f"op kind {op['kind']} not resolved")


def turn(dut):
    if not int(dut.pool_turn_valid.value):
        return None
    return int(dut.pool_turn_src.value), int(dut.pool_turn_tag.value)


async def settled_turn(bench, limit=8):
    """The turn a few cycles after a resolution, once the rotation has chosen."""
    for _ in range(limit):
        await bench.step()
    return turn(bench.dut)


async def fragmented_set(bench, set_index):
    """Eight super-blocks of four dirty 2-segment lines, interleaved so that no 4-segment run exists."""
    for line in range(4):
        for tag in range(8):
            bench.queues[FRONT_PORT].append(front_op(bench, "WRITE", make_addr(tag, set_index, line),
                                                     size=2, tag_id=tag))
    await bench.drain(500)
    bench.resolutions.clear()


@cocotb.test()
async def test_pool_turn(dut):
    """The pool is kept for the first op refused, others wait, and the turn moves on in order."""
    bench = Bench(dut, 5)
    await bench.start()
    await bench.wait_init()
    set_index = 410
    await fragmented_set(bench, set_index)

    # An INSTALL with no run goes to the engine side whatever the pool holds.
    bench.pool_avail = 0
    install = dict(kind=OP["INSTALL"], src=SRC["MSHR"], tag_id=7, addr=make_addr(20, set_index, 0),
                   size=4, data=random_payload(bench.rng, 4), dirty=0)
    record = await resolve_one(bench, MSHR_PORT, install)
    assert (record["res"]["res"], record["res"]["reason"]) == (RES["REPLAY"], RSN["ENGINE_BUSY"]), \
        f"INSTALL without a run resolved {record['res']}"
    assert await settled_turn(bench) is None, "an op without a run took the pool turn"

    # A flush of 4 dirty lines is refused with 3 entries and takes the turn.
    bench.pool_avail = 3
    flush = dict(kind=OP["MAINT"], src=SRC["MAINT"], tag_id=0, addr=make_addr(0, set_index, 0),
                 way=2, flush=1)
    record = await resolve_one(bench, MAINT_PORT, flush)
    assert (record["res"]["res"], record["res"]["reason"]) == (RES["REPLAY"], RSN["WB_POOL"])
    assert await settled_turn(bench) == (SRC["MAINT"], 0), f"turn {turn(dut)}"

    # A single-line EVICT fits in the 3 entries but is refused while the flush holds the turn.
    evict = dict(kind=OP["EVICT"], src=SRC["ENGINE"], tag_id=0, addr=make_addr(30, set_index, 0),
                 evict_mode=EVICT_MODE["LINE"])
    record = await resolve_one(bench, ENGINE_PORT, evict)
    assert (record["res"]["res"], record["res"]["reason"]) == (RES["REPLAY"], RSN["WB_POOL"])
    assert not record["wb_allocs"]

    # A read miss to the full set needs no pool entry, so a waiting flush does not hold it.
    record = await resolve_one(bench, FRONT_PORT, front_op(bench, "READ", make_addr(40, set_index, 0),
                                                           tag_id=9, axi_id=9))
    assert record["res"]["res"] == RES["MISS"], f"read miss resolved {record['res']}"

    # The holder keeps its turn through a replay on the compaction lock of its set.
    bench.lock = set_index
    record = await resolve_one(bench, MAINT_PORT, dict(flush))
    assert (record["res"]["res"], record["res"]["reason"]) == (RES["REPLAY"], RSN["SET_LOCKED"])
    bench.lock = None
    assert await settled_turn(bench) == (SRC["MAINT"], 0), f"turn lost on the lock: {turn(dut)}"

    # With the whole pool free the holder passes and the turn goes to the engine.
    bench.pool_avail = 4
    record = await resolve_one(bench, MAINT_PORT, dict(flush))
    assert record["res"]["res"] == RES["DONE"] and len(record["wb_allocs"]) == 4, record
    assert await settled_turn(bench) == (SRC["ENGINE"], 0), f"turn {turn(dut)}"
    record = await resolve_one(bench, ENGINE_PORT, dict(evict))
    assert record["res"]["res"] == RES["DONE"] and len(record["wb_allocs"]) == 1, record
    assert await settled_turn(bench) is None, f"turn {turn(dut)} left with no waiter"


@cocotb.test()
async def test_pool_rotation_and_reset(dut):
    """Waiters are served in rotation after the last holder, and a reset empties the rotation."""
    bench = Bench(dut, 6)
    await bench.start()
    await bench.wait_init()
    set_index = 420
    await fragmented_set(bench, set_index)
    bench.pool_avail = 0

    def flush(way):
        return dict(kind=OP["MAINT"], src=SRC["MAINT"], tag_id=0, addr=make_addr(0, set_index, 0),
                    way=way, flush=0)

    def evict():
        return dict(kind=OP["EVICT"], src=SRC["ENGINE"], tag_id=0,
                    addr=make_addr(30, set_index, 0), evict_mode=EVICT_MODE["LINE"])

    # The engine is refused first, then the maintenance port joins.
    for port, op in ((ENGINE_PORT, evict()), (MAINT_PORT, flush(1))):
        record = await resolve_one(bench, port, op)
        assert record["res"]["reason"] == RSN["WB_POOL"], record["res"]
    assert await settled_turn(bench) == (SRC["ENGINE"], 0), f"turn {turn(dut)}"

    # The engine's grant hands the turn to the next waiter in rotation, the maintenance port.
    bench.pool_avail = 4
    record = await resolve_one(bench, ENGINE_PORT, evict())
    assert record["res"]["res"] == RES["DONE"], record["res"]
    assert await settled_turn(bench) == (SRC["MAINT"], 0), f"turn {turn(dut)}"

    # Reset in the middle leaves no turn and no waiter.
    bench.in_reset = True
    for _ in range(2):
        await bench.step()
    bench.in_reset = False
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    bench.in_flight.clear()
    await bench.step()
    assert turn(dut) is None, f"turn {turn(dut)} kept through reset"


@cocotb.test()
async def test_victim_stall_wb_entry(dut):
    """Victim reads stalled by the data array while B responses free lower write-back entries.

    Every other field of a stalled access must stay, and each victim read must name the entry that
    is allocated in the cycle it completes.
    """
    bench = Bench(dut, 7)
    await bench.start()
    await bench.wait_init()
    bench.stall_rate = 0.5
    model = TagModel()
    rng = bench.rng
    sets = [610, 611]
    for round_ in range(6):
        # INSTALLs of new super-blocks evict dirty ones once the sets are full, and writes to the
        # other lines make the new ones dirty in turn.
        for tag in range(8 * round_, 8 * round_ + 8):
            for set_index in sets:
                size = rng.choice([1, 2, 3, 4])
                bench.queues[MSHR_PORT].append(dict(
                    kind=OP["INSTALL"], src=SRC["MSHR"], tag_id=tag % 32, addr=make_addr(tag, set_index, 0),
                    size=size, data=random_payload(rng, size), dirty=1))
        await bench.drain(3000)
        for tag in range(8 * round_, 8 * round_ + 8):
            for set_index in sets:
                for line in range(1, 4):
                    addr = make_addr(tag, set_index, line)
                    bench.queues[FRONT_PORT].append(front_op(bench, "WRITE", addr, size=rng.choice([1, 2]),
                                                             tag_id=tag))
        await bench.drain(3000)
        for record in bench.resolutions:
            check(model, record)
        bench.resolutions.clear()
    assert not bench.wb_entry_errors, f"write-back accesses to the wrong entry: {bench.wb_entry_errors[:4]}"
    assert bench.wb_moved_in_stall, "no victim read met a B response while it was stalled"
    dut._log.info("%d stalled victim reads moved to a lower entry", bench.wb_moved_in_stall)
