"""Metadata pipeline tests against the entry model, with a memory responder on the metadata port."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from meta_model import (DPD, ERR, INFL_SLOTS, MOP, MRES, MRSN, PAGE_LINES, Entry, check_layout,
                        layout, location, need_class, place, repack_stored)

MD_BASE = 0x40_0000_0000 >> 2
PAGE_COUNT = 1 << 12
TAGS = 32
MSHRS = 8

LOOKUP_FIELDS = [("kind", 2), ("tag", 5), ("page", 28), ("line", 6), ("size", 3), ("payload", 512)]
RESULT_FIELDS = [("tag", 5), ("res", 3), ("reason", 3), ("mshr", 3), ("resp", 2)]
RETRY_FIELDS = [("mshr_busy", 8), ("mshr_err", 8), ("mshr_full", 1), ("lock_valid", 1),
                ("lock_page", 28), ("repack_busy", 1), ("pool_refilling", 1)]
DP_FIELDS = [("dst", 2), ("tag", 5), ("page", 28), ("addr", 40), ("size", 3), ("payload", 512)]
TRIGGER_FIELDS = [("tag", 5), ("page", 28), ("line", 6), ("size", 3), ("payload", 512),
                  ("entry", 474), ("need_class", 2)]
RP_FIELDS = [("kind", 1), ("page", 28), ("entry", 474)]
ERR_FIELDS = [("valid", 1), ("code", 4), ("addr", 40)]
COUNT_FIELDS = [("md_hit", 1), ("md_miss", 1), ("inflation", 1), ("repack", 1), ("pool_empty", 1),
                ("map_valid", 1), ("map_class", 2), ("unmap_valid", 1), ("unmap_class", 2)]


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


def bits(signal):
    """Value of a bus whose unused fields may be unknown, those read as zero."""
    text = str(signal.value).lower().replace("x", "0").replace("z", "0")
    return int(text, 2)


def page_of(set_index, tag):
    return tag * 128 + set_index


class Memory:
    """Downstream memory of the metadata client: fills, write-backs and FORMAT writes."""

    def __init__(self, bench):
        self.bench = bench
        self.rng = bench.rng
        self.words = {}              # page -> 512-bit image
        self.reads = []              # [ready cycle, id, page, beats sent]
        self.aw_queue = deque()      # (id, page)
        self.w_beats = []
        self.bresps = []             # [ready cycle, id, resp]
        self.fill_errors = set()     # pages whose next fill fails
        self.wb_errors = set()       # pages whose next write-back fails
        self.read_pages = []
        self.written_pages = []
        self.ar_ready = 1
        self.aw_ready = 1
        self.w_ready = 1
        self.latency = (4, 30)
        self.b_latency = (4, 30)
        self.aw_hold = False

    def page(self, addr):
        offset = addr - MD_BASE
        assert offset >= 0 and offset % 64 == 0, f"metadata access at {addr:#x}"
        return offset // 64

    def drive(self, dut):
        self.ar_ready = int(self.rng.random() < 0.8)
        self.aw_ready = int(self.rng.random() < 0.8 and not self.aw_hold)
        self.w_ready = int(self.rng.random() < 0.8)
        dut.ar_ready.value = self.ar_ready
        dut.aw_ready.value = self.aw_ready
        dut.w_ready.value = self.w_ready

        dut.r_valid.value = 0
        dut.r_last.value = 0
        now = self.bench.cycle
        heads = {}
        for burst in self.reads:
            heads.setdefault(burst[1], burst)
        ready = [burst for burst in heads.values() if burst[0] <= now]
        self.r_sent = None
        if ready:
            burst = self.rng.choice(ready)
            _, ident, page, beat = burst
            error = page in self.fill_errors
            image = self.words.get(page, 0)
            dut.r_valid.value = 1
            dut.r_id.value = ident
            dut.r_data.value = (image >> (256 * beat)) & ((1 << 256) - 1)
            dut.r_resp.value = 2 if error else 0
            dut.r_last.value = int(beat == 1)
            burst[3] += 1
            if burst[3] == 2:
                self.reads.remove(burst)
                self.fill_errors.discard(page)

        dut.b_valid.value = 0
        ready = [entry for entry in self.bresps if entry[0] <= now]
        if ready:
            entry = ready[0]
            self.bresps.remove(entry)
            dut.b_valid.value = 1
            dut.b_id.value = entry[1]
            dut.b_resp.value = entry[2]

    def sample(self, dut):
        now = self.bench.cycle
        if int(dut.ar_valid.value) and self.ar_ready:
            page = self.page(bits(dut.ar_addr))
            assert int(dut.ar_len.value) == 1, "fill is not 2 beats"
            self.reads.append([now + self.rng.randint(*self.latency), bits(dut.ar_id), page, 0])
            self.read_pages.append(page)
        if int(dut.aw_valid.value) and self.aw_ready:
            assert int(dut.aw_len.value) == 1, "metadata write is not 2 beats"
            self.aw_queue.append((bits(dut.aw_id), self.page(bits(dut.aw_addr))))
        if int(dut.w_valid.value) and self.w_ready:
            assert self.aw_queue, "W beat before its AW"
            assert int(dut.w_strb.value) == (1 << 32) - 1, "metadata write without every strobe"
            self.w_beats.append(bits(dut.w_data))
            assert int(dut.w_last.value) == int(len(self.w_beats) == 2), "w_last misplaced"
            if len(self.w_beats) == 2:
                ident, page = self.aw_queue.popleft()
                image = self.w_beats[0] | (self.w_beats[1] << 256)
                self.w_beats = []
                resp = 0
                if page in self.wb_errors:
                    self.wb_errors.discard(page)
                    resp = 2
                    self.bench.entries[page] = Entry.unpack(self.words.get(page, 0))
                else:
                    self.words[page] = image
                self.written_pages.append(page)
                self.bresps.append([now + self.rng.randint(*self.b_latency), ident, resp])

    def idle(self):
        return not self.reads and not self.aw_queue and not self.bresps


class Bench:
    def __init__(self, dut, seed_offset=0):
        self.dut = dut
        self.rng = random.Random(cocotb.RANDOM_SEED + seed_offset)
        self.cycle = 0
        self.mem = Memory(self)
        self.entries = {}            # page -> Entry, the truth
        self.requests = deque()      # requests not yet answered, oldest first
        self.presented = None
        self.in_flight = deque()     # accepted requests, in acceptance order
        self.free_tags = list(range(TAGS))
        self.lock = None
        self.repack = None           # [page, ready cycle, new entry or None]
        self.trigger_busy = 0
        self.rp_drive = None
        self.pool_avail = 0xF
        self.pool_empty = 0
        self.pool_refilling = 0
        self.dp_space_rate = 1.0
        self.unlock_rate = 0.1
        self.next_block = 0x1000
        self.retry = {}
        self.last_candidate = None   # (cycle, page) of a write that may have locked its page
        self.check_lock_page = False
        self.stats = dict(ISSUED=0, ZERO=0, DONE=0, REPACK=0, REPLAY=0, ERROR=0, INFL=0, SLVERR=0)
        self.reasons = {name: 0 for name in MRSN}
        self.errors = []
        self.counts = dict(inflation=0, pool_empty=0, md_miss=0, md_hit=0)
        self.pulse_format = 0
        self.pulse_flush = 0

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns").start())
        dut = self.dut
        dut.rst_n.value = 0
        dut.md_base.value = MD_BASE
        dut.page_count.value = PAGE_COUNT
        for name in ("lookup_valid", "lookup_op", "trigger_busy", "rp_valid", "rp_op", "pool_refilling",
                     "md_format", "md_flush", "r_valid", "r_id", "r_data", "r_resp", "r_last",
                     "b_valid", "b_id", "b_resp"):
            getattr(dut, name).value = 0
        dut.dp_space.value = 1
        dut.pool_avail.value = 0xF
        dut.pool_empty.value = 0
        dut.ar_ready.value = 1
        dut.aw_ready.value = 1
        dut.w_ready.value = 1
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    # MEMORY IMAGE
    def preload(self, page, entry):
        check_layout(entry)
        self.entries[page] = entry
        self.mem.words[page] = entry.pack()

    def random_entry(self, mapped=True):
        if not mapped:
            return Entry()
        stored = [self.rng.choice([0, 1, 1, 2, 2, 3, 4]) if self.rng.random() < 0.7 else 0
                  for _ in range(PAGE_LINES)]
        cls = need_class(sum(stored))
        block = self.fresh_block(cls)
        entry = layout(stored, cls, block)
        return entry

    def fresh_block(self, cls):
        step = 1 << cls
        self.next_block = (self.next_block + step - 1) // step * step
        block = self.next_block
        self.next_block += step
        return block

    # FRONT END
    def request(self, kind, page, line, size=0):
        payload = self.rng.getrandbits(128 * size) if size else 0
        self.requests.append(dict(kind=MOP[kind], page=page, line=line, size=size, payload=payload,
                                  tag=None, wait=None, sent=False))

    def can_send(self, req):
        if req["sent"] or req["tag"] is None and not self.free_tags:
            return False
        if req["wait"] is not None and not self.wait_over(req):
            return False
        for older in self.requests:
            if older is req:
                return True
            same_line = older["page"] == req["page"] and older["line"] == req["line"]
            if same_line and not (older["kind"] != MOP["WRITE"] and req["kind"] != MOP["WRITE"]):
                return False
        return True

    def wait_over(self, req):
        reason, mshr = req["wait"]
        retry = self.retry
        if reason == MRSN["MD_MISS"]:
            return not (retry["mshr_busy"] >> mshr & 1)
        if reason == MRSN["MSHR_FULL"]:
            return not retry["mshr_full"]
        if reason == MRSN["LOCKED"]:
            return not (retry["lock_valid"] and retry["lock_page"] == req["page"])
        if reason == MRSN["REPACK_BUSY"]:
            return not retry["repack_busy"]
        if reason == MRSN["POOL_WAIT"]:
            return not retry["pool_refilling"]
        raise AssertionError(f"unknown replay reason {reason}")

    def choose(self):
        if self.presented is not None:
            return self.presented
        for req in self.requests:
            if req["wait"] is not None and req["wait"][0] == MRSN["MD_MISS"] and self.wait_over(req):
                # A fill that failed answers every request that waited on it.
                if self.retry["mshr_err"] >> req["wait"][1] & 1:
                    req["slverr"] = True
            if self.can_send(req):
                if req.get("slverr"):
                    continue
                self.presented = req
                return req
        return None

    def finish_slverr(self):
        for req in list(self.requests):
            if req.get("slverr") and not req["sent"]:
                self.requests.remove(req)
                if req["tag"] is not None:
                    self.free_tags.append(req["tag"])
                self.stats["SLVERR"] += 1

    # ONE CYCLE
    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1
        if self.retry:
            self.finish_slverr()

        req = self.choose() if self.retry else None
        dut.lookup_valid.value = int(req is not None)
        if req is not None:
            if req["tag"] is None:
                req["tag"] = self.free_tags.pop(self.rng.randrange(len(self.free_tags)))
            dut.lookup_op.value = pack(LOOKUP_FIELDS, req)
        self.space = int(self.rng.random() < self.dp_space_rate)
        dut.dp_space.value = self.space
        dut.trigger_busy.value = self.trigger_busy
        dut.pool_avail.value = self.pool_avail
        dut.pool_empty.value = self.pool_empty
        dut.pool_refilling.value = self.pool_refilling
        dut.md_format.value = self.pulse_format
        dut.md_flush.value = self.pulse_flush
        self.pulse_format = self.pulse_flush = 0

        rp = None
        if self.repack is not None and self.repack[1] is not None and self.repack[1] <= self.cycle \
                and self.rp_drive is None:
            page, _, new = self.repack
            rp = dict(kind=0 if new is not None else 1, page=page, entry=new.pack() if new else 0)
            self.rp_drive = rp
        dut.rp_valid.value = int(self.rp_drive is not None)
        dut.rp_op.value = pack(RP_FIELDS, self.rp_drive) if self.rp_drive else 0
        self.mem.drive(dut)

        await ReadOnly()
        self.retry = unpack(RETRY_FIELDS, bits(dut.retry))
        if req is not None and int(dut.lookup_ready.value):
            assert self.space, "lookup taken while the data path had no space"
            req["sent"] = True
            req["wait"] = None
            self.in_flight.append((req, self.cycle))
            self.presented = None
        if self.rp_drive is not None and int(dut.rp_ready.value):
            self.rp_drive = None
            self.repack[1] = None

        if int(dut.result_valid.value):
            self.resolve(unpack(RESULT_FIELDS, bits(dut.result)))
        else:
            assert not int(dut.dp_valid.value), "data path command without a result"
            assert not int(dut.trigger_valid.value), "trigger without a result"
        if int(dut.rp_done.value):
            self.repack_done()
        self.mem.sample(dut)

        err = unpack(ERR_FIELDS, bits(dut.err))
        if err["valid"]:
            self.errors.append((err["code"], err["addr"]))
        count = unpack(COUNT_FIELDS, bits(dut.count))
        for name in self.counts:
            self.counts[name] += count[name]

    # RESOLUTION
    def resolve(self, res):
        dut = self.dut
        assert self.in_flight, "result without a lookup"
        req, accepted = self.in_flight.popleft()
        name = f"tag {req['tag']} kind {req['kind']} page {req['page']:#x} line {req['line']}"
        assert res["tag"] == req["tag"], f"{name}: result for tag {res['tag']}"
        assert self.cycle - accepted == 4, f"{name}: result after {self.cycle - accepted} cycles"
        entry = self.entries.setdefault(req["page"], Entry())
        locked = self.lock == req["page"]
        kind = res["res"]
        dp = unpack(DP_FIELDS, int(dut.dp_valid.value) and bits(dut.dp_cmd))
        dp_valid = int(dut.dp_valid.value)
        self.stats[[k for k, v in MRES.items() if v == kind][0]] += 1

        candidate = False
        if req["kind"] == MOP["WRITE"] and not locked:
            case, new, addr = place(entry, req["line"], req["size"])
            candidate = case == "REPACK"

        if kind == MRES["REPLAY"]:
            reason = res["reason"]
            self.reasons[[k for k, v in MRSN.items() if v == reason][0]] += 1
            assert not dp_valid, f"{name}: replay with a data path command"
            if reason == MRSN["LOCKED"]:
                ahead = self.last_candidate == (self.cycle - 1, req["page"])
                assert locked or ahead, f"{name}: replayed as locked, lock {self.lock}"
                # The front end holds a locked request only while the retry lock names its page.
                if self.check_lock_page and locked and not ahead:
                    assert self.retry["lock_valid"] and self.retry["lock_page"] == req["page"], \
                        f"{name}: replayed as locked, retry lock {self.retry['lock_valid']} page {self.retry['lock_page']:#x}"
            else:
                assert not locked, f"{name}: locked page answered with reason {reason}"
            if reason == MRSN["REPACK_BUSY"]:
                assert candidate and self.trigger_busy, f"{name}: repack busy without a repack"
            if reason == MRSN["POOL_WAIT"]:
                assert candidate and not self.trigger_busy, f"{name}: pool wait"
                ok = [cls for cls in range(4) if cls >= need_class(sum(repack_stored(entry, req['line'], req['size'])))]
                assert not self.pool_usable(ok)
                assert not all(self.pool_empty >> cls & 1 for cls in ok)
            if candidate:
                self.last_candidate = (self.cycle, req["page"])
            req["sent"] = False
            req["wait"] = (reason, res["mshr"])
            return

        assert not locked, f"{name}: locked page answered {kind}"
        self.requests.remove(req)
        self.free_tags.append(req["tag"])

        if req["kind"] != MOP["WRITE"]:
            zero = not entry.mapped or entry.stored[req["line"]] == 0
            if zero:
                assert kind == MRES["ZERO"] and not dp_valid, f"{name}: result {kind}, model ZERO"
                return
            dst = DPD["READ"] if req["kind"] == MOP["READ"] else DPD["MERGE"]
            assert kind == MRES["ISSUED"] and dp_valid, f"{name}: result {kind}, model ISSUED"
            self.check_dp(name, dp, req, dst, location(entry, req["line"]), entry.stored[req["line"]])
            return

        case, new, addr = place(entry, req["line"], req["size"])
        if case in ("NONE", "INPLACE", "INFL"):
            self.entries[req["page"]] = new
            check_layout(new)
            if case == "INFL":
                self.stats["INFL"] += 1
            if case == "NONE" or req["size"] == 0:
                assert kind == MRES["DONE"] and not dp_valid, f"{name}: result {kind}, model DONE ({case})"
                return
            assert kind == MRES["ISSUED"] and dp_valid, f"{name}: result {kind}, model ISSUED ({case})"
            self.check_dp(name, dp, req, DPD["WRITE"], addr, req["size"])
            return

        stored = repack_stored(entry, req["line"], req["size"])
        need = need_class(sum(stored))
        ok = [cls for cls in range(4) if cls >= need]
        self.last_candidate = (self.cycle, req["page"])
        assert not dp_valid, f"{name}: repack case with a data path command"
        if kind == MRES["REPACK"]:
            assert not self.trigger_busy, f"{name}: triggered while the engine was busy"
            assert self.pool_usable(ok), f"{name}: triggered without a usable block"
            assert int(dut.trigger_valid.value), f"{name}: no trigger"
            trig = unpack(TRIGGER_FIELDS, bits(dut.trigger))
            for key in ("tag", "page", "line", "size", "payload"):
                assert trig[key] == req[key], f"{name}: trigger {key} {trig[key]:#x}"
            assert Entry.unpack(trig["entry"]).pack() == entry.pack(), f"{name}: trigger entry differs"
            assert trig["need_class"] == need, f"{name}: need class {trig['need_class']}, model {need}"
            self.lock = req["page"]
            self.trigger_busy = 1
            new = None
            if self.rng.random() >= self.unlock_rate:
                cls = self.rng.choice(ok)
                new = layout(stored, cls, self.fresh_block(cls))
            self.repack = [req["page"], self.cycle + self.rng.randint(3, 30), new]
            return
        assert not int(dut.trigger_valid.value), f"{name}: trigger without a repack result"
        assert kind == MRES["ERROR"], f"{name}: result {kind}, model a repack outcome"
        assert res["resp"] == 2, f"{name}: pool empty answered {res['resp']}"
        assert all(self.pool_empty >> cls & 1 for cls in ok), f"{name}: pool error with blocks left"
        self.expect_pool_error = (req["page"] << 12) | (req["line"] << 6)

    def pool_usable(self, ok):
        """A list of a larger class serves only when every list from the needed class up to it has no block."""
        for cls in ok:
            if self.pool_avail >> cls & 1:
                return True
            if not self.pool_empty >> cls & 1:
                return False
        return False

    def check_dp(self, name, dp, req, dst, addr, size):
        assert dp["dst"] == dst, f"{name}: command destination {dp['dst']}, model {dst}"
        assert dp["tag"] == req["tag"] and dp["page"] == req["page"], f"{name}: command tag or page"
        assert dp["addr"] == addr, f"{name}: command address {dp['addr']:#x}, model {addr:#x}"
        assert dp["size"] == size, f"{name}: command size {dp['size']}, model {size}"
        if dst == DPD["WRITE"]:
            assert dp["payload"] == req["payload"], f"{name}: command payload differs"

    def repack_done(self):
        page, _, new = self.repack
        if new is not None:
            self.entries[page] = new
        self.lock = None
        self.repack = None
        self.trigger_busy = 0

    # DRIVING
    async def run_until_idle(self, limit=20000):
        for _ in range(limit):
            await self.step()
            if not self.requests and not self.in_flight and self.repack is None:
                return
        pending = [(r["tag"], r["page"], r["line"], r["wait"]) for r in self.requests]
        raise AssertionError(f"requests still open after {limit} cycles: {pending[:8]}")

    async def flush(self, limit=20000):
        self.pulse_flush = 1
        await self.step()
        for _ in range(limit):
            await self.step()
            if not int(self.dut.md_busy.value) and self.mem.idle():
                return
        raise AssertionError("flush did not finish")

    def check_image(self, pages):
        for page in pages:
            want = self.entries.get(page, Entry()).pack()
            got = self.mem.words.get(page, 0)
            assert got == want, f"page {page:#x}: memory entry differs from the model after FLUSH"


def mixed_pages(bench, sets, tags):
    pages = []
    for set_index in sets:
        for tag in range(tags):
            page = page_of(set_index, tag)
            bench.preload(page, bench.random_entry(mapped=bench.rng.random() < 0.8))
            pages.append(page)
    return pages


def random_request(bench, pages):
    page = bench.rng.choice(pages)
    line = bench.rng.randrange(PAGE_LINES)
    roll = bench.rng.random()
    if roll < 0.4:
        bench.request("READ", page, line)
    elif roll < 0.5:
        bench.request("MREAD", page, line)
    else:
        bench.request("WRITE", page, line, bench.rng.choice([0, 1, 2, 2, 3, 4, 4]))


@cocotb.test()
async def test_read_hits_and_misses(dut):
    """Reads of preloaded pages resolve with the model's locations, a hit a cycle."""
    bench = Bench(dut)
    await bench.start()
    pages = mixed_pages(bench, [3], 3)
    for page in pages:
        for line in range(0, PAGE_LINES, 5):
            bench.request("READ", page, line)
    await bench.run_until_idle()
    assert len(set(bench.mem.read_pages)) == len(pages), "each page filled once"

    start = bench.cycle
    for _ in range(40):
        bench.request("READ", pages[0], bench.rng.randrange(PAGE_LINES))
    await bench.run_until_idle()
    assert bench.cycle - start <= 40 + 8, f"40 read hits took {bench.cycle - start} cycles"
    assert bench.counts["md_hit"] > 0 and bench.counts["md_miss"] == len(pages)


@cocotb.test()
async def test_write_placement(dut):
    """Writes grow lines in place, take inflation slots and then trigger repacks."""
    bench = Bench(dut, 1)
    await bench.start()
    page = page_of(9, 1)
    stored = [1] * PAGE_LINES
    bench.preload(page, layout(stored, 1, bench.fresh_block(1)))
    for line in range(16):
        bench.request("WRITE", page, line, 4)
    await bench.run_until_idle()
    assert bench.stats["REPACK"] >= 1, "no repack"
    for line in range(PAGE_LINES):
        bench.request("READ", page, line)
    await bench.run_until_idle()

    unmapped = page_of(9, 2)
    bench.request("WRITE", unmapped, 5, 0)
    bench.request("WRITE", unmapped, 5, 3)
    bench.request("READ", unmapped, 5)
    await bench.run_until_idle()
    await bench.flush()
    bench.check_image([page, unmapped])
    assert bench.counts["inflation"] == bench.stats["INFL"]


@cocotb.test()
async def test_back_to_back_same_page(dut):
    """Writes to one page on every cycle see each older write's update."""
    bench = Bench(dut, 2)
    await bench.start()
    page = page_of(20, 0)
    bench.preload(page, layout([2] * 32 + [0] * 32, 1, bench.fresh_block(1)))
    bench.request("READ", page, 0)
    await bench.run_until_idle()
    for line in range(PAGE_LINES):
        bench.request("WRITE", page, line, bench.rng.choice([1, 2, 3, 4]))
        bench.request("READ", page, (line + 7) % PAGE_LINES)
    await bench.run_until_idle()
    await bench.flush()
    bench.check_image([page])


@cocotb.test()
async def test_pool_outcomes(dut):
    """A repack waits for the engine and the pool, or is refused when every list is empty."""
    bench = Bench(dut, 3)
    await bench.start()
    page = page_of(40, 0)
    bench.preload(page, layout([4] * 8 + [0] * 56, 0, bench.fresh_block(0)))
    bench.pool_avail = 0
    bench.pool_empty = 0xF
    bench.request("WRITE", page, 20, 4)
    await bench.run_until_idle()
    assert bench.stats["ERROR"] == 1
    for _ in range(4):
        await bench.step()
    assert (ERR["POOL_EMPTY"], (page << 12) | (20 << 6)) in bench.errors
    assert bench.counts["pool_empty"] == 1

    bench.pool_empty = 0
    bench.pool_refilling = 1
    bench.request("WRITE", page, 21, 4)
    for _ in range(30):
        await bench.step()
    assert bench.stats["REPLAY"] >= 1
    bench.pool_refilling = 0
    bench.pool_avail = 0xF
    await bench.run_until_idle()
    assert bench.stats["REPACK"] == 1


@cocotb.test()
async def test_fill_error_and_writeback(dut):
    """A failed fill answers its waiters with SLVERR, and dirty victims are written back."""
    bench = Bench(dut, 4)
    await bench.start()
    pages = mixed_pages(bench, [7], 6)
    bench.mem.fill_errors.add(pages[0])
    bench.request("READ", pages[0], 1)
    bench.request("READ", pages[0], 2)
    await bench.run_until_idle()
    assert bench.stats["SLVERR"] == 2, f"{bench.stats['SLVERR']} SLVERR answers"
    for _ in range(4):
        await bench.step()
    assert (ERR["MD_FILL"], MD_BASE + 64 * pages[0]) in bench.errors

    for page in pages:
        bench.request("WRITE", page, 3, 1)
    await bench.run_until_idle()
    for page in pages:
        bench.request("READ", page, 3)
    await bench.run_until_idle()
    assert bench.mem.written_pages, "no write-back of a dirty victim"
    await bench.flush()
    bench.check_image(pages)


@cocotb.test()
async def test_random(dut):
    """Random reads and writes over pages that share sets, with repacks, backpressure and a flush."""
    bench = Bench(dut, 5)
    await bench.start()
    pages = mixed_pages(bench, [0, 1, 64], 7)
    bench.dp_space_rate = 0.9
    for round_index in range(6):
        for _ in range(300):
            random_request(bench, pages)
        for _ in range(200):
            await bench.step()
            if bench.rng.random() < 0.02:
                bench.pool_avail = bench.rng.choice([0xF, 0xF, 0x8, 0x0])
                bench.pool_refilling = int(bench.pool_avail != 0xF and bench.rng.random() < 0.7)
                bench.pool_empty = 0 if bench.pool_refilling else (0xF & ~bench.pool_avail)
        bench.pool_avail, bench.pool_refilling, bench.pool_empty = 0xF, 0, 0
        await bench.run_until_idle(40000)
    await bench.flush()
    bench.check_image(pages)
    for page in pages:
        check_layout(bench.entries[page])
    dut._log.info(f"outcomes {bench.stats}, replays {bench.reasons}, fills {len(bench.mem.read_pages)}, "
                  f"write-backs {len(bench.mem.written_pages)}")
    assert bench.stats["INFL"] > 0 and bench.stats["REPACK"] > 0
    assert bench.counts["inflation"] == bench.stats["INFL"]


@cocotb.test()
async def test_format(dut):
    """FORMAT writes zero entries and drops cached ones, so every line then reads zero."""
    bench = Bench(dut, 6)
    await bench.start()
    dut.page_count.value = 64
    pages = mixed_pages(bench, [5], 2) + [3, 60]
    for page in pages:
        bench.preload(page, bench.random_entry())
        bench.request("READ", page, 0)
    await bench.run_until_idle()
    bench.pulse_format = 1
    await bench.step()
    for _ in range(5000):
        await bench.step()
        if not int(dut.md_busy.value) and bench.mem.idle():
            break
    assert not int(dut.md_busy.value), "FORMAT did not finish"
    for page in range(64):
        assert bench.mem.words.get(page, 0) == 0, f"page {page} not zero after FORMAT"
    assert len(set(bench.mem.written_pages)) >= 64
    for page in pages:
        bench.entries[page] = Entry() if page < 64 else bench.entries[page]
        bench.request("READ", page, 0)
    await bench.run_until_idle()


class SetModel:
    """RRIP state of one cache set: insert 2, hit 0, victim the first way at 3 after aging."""

    def __init__(self):
        self.pages = [None] * 4
        self.rrpv = [0] * 4

    def access(self, page):
        """Install of a missing page, then the hit of its retry. Returns the page evicted."""
        evicted = None
        if page not in self.pages:
            if None in self.pages:
                way = self.pages.index(None)
            else:
                top = max(self.rrpv)
                self.rrpv = [value + 3 - top for value in self.rrpv]
                way = self.rrpv.index(3)
                evicted = self.pages[way]
            self.pages[way] = page
            self.rrpv[way] = 2
        self.rrpv[self.pages.index(page)] = 0
        return evicted


async def settle(bench):
    await bench.run_until_idle()
    for _ in range(2000):
        await bench.step()
        if bench.mem.idle() and not bench.mem.reads:
            return
    raise AssertionError("memory did not settle")


@cocotb.test()
async def test_rrip_victims(dut):
    """Serial writes to pages of one set evict the victims that RRIP names."""
    bench = Bench(dut, 7)
    await bench.start()
    pages = [page_of(11, tag) for tag in range(7)]
    for page in pages:
        bench.preload(page, bench.random_entry())
    model = SetModel()
    for step in range(60):
        page = bench.rng.choice(pages)
        written = len(bench.mem.written_pages)
        bench.request("WRITE", page, 0, 0)
        await settle(bench)
        evicted = model.access(page)
        got = bench.mem.written_pages[written:]
        want = [evicted] if evicted is not None else []
        assert got == want, f"step {step}: access to {page:#x} wrote back {got}, model {want}"
    await bench.flush()
    bench.check_image(pages)


@cocotb.test()
async def test_writeback_take_back(dut):
    """A page evicted while its write-back waits behind a held AW is taken back, changed and evicted again."""
    bench = Bench(dut, 8)
    await bench.start()
    pages = [page_of(30, tag) for tag in range(6)]
    for page in pages:
        bench.preload(page, bench.random_entry())
    bench.mem.aw_hold = True
    model = SetModel()
    evicted = []
    # The first write-back takes the write channel and holds it, so later ones stay queued.
    for page in pages + [pages[1], pages[2], pages[3]]:
        bench.request("WRITE", page, 1, 0)
        await bench.run_until_idle()
        evicted.append(model.access(page))
    assert evicted[4:6] == [pages[0], pages[1]], f"victims {evicted}"
    assert not bench.mem.written_pages, "a write-back went out while AW was held"
    for page in pages[1:4]:
        assert bench.mem.read_pages.count(page) == 1, f"page {page:#x} read again, not taken back"
    bench.mem.aw_hold = False
    await bench.flush()
    bench.check_image(pages)

    bench.mem.b_latency = (200, 200)
    written = len(bench.mem.written_pages)
    for page in pages:
        bench.request("WRITE", page, 2, 0)
        await bench.run_until_idle()
    assert len(bench.mem.written_pages) > written
    await bench.flush()
    bench.check_image(pages)


@cocotb.test()
async def test_writeback_error_and_mshr_full(dut):
    """A failed write-back loses the entry's changes, and misses past 8 pages wait for an MSHR."""
    bench = Bench(dut, 9)
    await bench.start()
    pages = [page_of(50, tag) for tag in range(5)]
    for page in pages:
        bench.preload(page, bench.random_entry())
    for page in pages[:4]:
        bench.request("WRITE", page, 4, 1)
        await bench.run_until_idle()
    model = SetModel()
    for page in pages[:4]:
        model.access(page)
    victim = model.access(pages[4])
    bench.mem.wb_errors.add(victim)
    bench.request("READ", pages[4], 0)
    await settle(bench)
    for _ in range(4):
        await bench.step()
    assert (ERR["MD_WRITEBACK"], MD_BASE + 64 * victim) in bench.errors
    bench.request("READ", victim, 4)
    await bench.run_until_idle()

    bench.mem.latency = (60, 80)
    many = [page_of(set_index, 3) for set_index in range(90, 106)]
    for page in many:
        bench.preload(page, bench.random_entry())
        bench.request("READ", page, 7)
    await bench.run_until_idle()
    assert bench.reasons["MSHR_FULL"] > 0, "no lookup met full MSHRs"


@cocotb.test()
async def test_lock_names_its_page(dut):
    """While a repack holds its page, the retry lock names that page for every request replayed on it."""
    bench = Bench(dut, 11)
    await bench.start()
    bench.check_lock_page = True
    bench.unlock_rate = 0.0
    page = page_of(90, 3)
    other = page_of(91, 5)
    bench.preload(page, layout([4] * 8 + [0] * 56, 0, bench.fresh_block(0)))
    bench.preload(other, bench.random_entry())
    bench.request("WRITE", page, 20, 4)
    for line in range(12):
        bench.request("READ", page, line)
        bench.request("READ", other, line)
    await bench.run_until_idle()
    assert bench.reasons["LOCKED"] > 0, "no request waited for the lock"
    assert bench.stats["REPACK"] >= 1
    await bench.flush()
    bench.check_image([page, other])


@cocotb.test()
async def test_locked_page_traffic(dut):
    """Requests to a page under repack wait for the lock and then see the new layout."""
    bench = Bench(dut, 10)
    await bench.start()
    page = page_of(70, 0)
    other = page_of(71, 0)
    bench.preload(page, layout([4] * 8 + [0] * 56, 0, bench.fresh_block(0)))
    bench.preload(other, bench.random_entry())
    bench.unlock_rate = 0.0
    bench.request("READ", page, 0)
    bench.request("READ", other, 0)
    await bench.run_until_idle()
    bench.request("WRITE", page, 30, 4)
    for line in range(20):
        bench.request("READ" if line % 2 else "WRITE", page, 40 + line, line % 5)
        bench.request("READ", other, line)
    await bench.run_until_idle()
    assert bench.reasons["LOCKED"] > 0, "no request waited for the lock"
    assert bench.stats["REPACK"] >= 1
    bench.unlock_rate = 1.0
    bench.request("WRITE", page, 1, 4)
    bench.request("READ", page, 1)
    await bench.run_until_idle()
    await bench.flush()
    bench.check_image([page, other])


@cocotb.test()
async def test_random_errors(dut):
    """Random traffic with failed fills and write-backs, little data path space and repacks that abandon."""
    bench = Bench(dut, 11)
    await bench.start()
    pages = mixed_pages(bench, [2, 66], 6)
    bench.dp_space_rate = 0.6
    bench.unlock_rate = 0.4
    bench.mem.latency = (2, 12)
    bench.mem.b_latency = (2, 60)
    for round_index in range(4):
        for _ in range(250):
            random_request(bench, pages)
        for _ in range(300):
            await bench.step()
            if bench.rng.random() < 0.01:
                bench.mem.fill_errors.add(bench.rng.choice(pages))
            if bench.rng.random() < 0.01:
                bench.mem.wb_errors.add(bench.rng.choice(pages))
        bench.mem.fill_errors.clear()
        bench.mem.wb_errors.clear()
        await bench.run_until_idle(40000)
    await settle(bench)
    await bench.flush()
    bench.check_image(pages)
    codes = {code for code, _ in bench.errors}
    dut._log.info(f"outcomes {bench.stats}, replays {bench.reasons}, errors {len(bench.errors)}")
    assert ERR["MD_FILL"] in codes and bench.stats["SLVERR"] > 0


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """A reset in mid-traffic loses the cached entries, and memory then describes every page."""
    bench = Bench(dut, 12)
    await bench.start()
    pages = mixed_pages(bench, [4, 68], 6)
    for _ in range(200):
        random_request(bench, pages)
    for _ in range(150):
        await bench.step()

    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.lookup_valid.value = 0
    dut.rp_valid.value = 0
    dut.r_valid.value = 0
    dut.b_valid.value = 0
    await FallingEdge(dut.clk)
    bench.requests.clear()
    bench.in_flight.clear()
    bench.presented = None
    bench.free_tags = list(range(TAGS))
    bench.lock = bench.repack = bench.rp_drive = None
    bench.trigger_busy = 0
    bench.mem.reads.clear()
    bench.mem.aw_queue.clear()
    bench.mem.w_beats = []
    bench.mem.bresps.clear()
    bench.entries = {page: Entry.unpack(bench.mem.words.get(page, 0)) for page in pages}
    dut.rst_n.value = 1

    # A lookup in the first cycle after reset is taken.
    bench.request("READ", pages[0], 0)
    await bench.step()
    assert bench.in_flight or not bench.requests, "first lookup after reset not taken"
    for _ in range(200):
        random_request(bench, pages)
    await bench.run_until_idle(40000)
    await bench.flush()
    bench.check_image(pages)


@cocotb.test()
async def test_install_forwarding(dut):
    """Lookups that reach a page right behind its install take the filled entry from the pipeline."""
    bench = Bench(dut, 13)
    await bench.start()
    pages = [page_of(90, tag) for tag in range(3)]
    for page in pages:
        bench.preload(page, layout([2] * 40 + [1] * 24, 2, bench.fresh_block(2)))
    bench.mem.latency = (20, 20)
    for page in pages:
        hits_before = bench.counts["md_hit"]
        bench.request("READ", page, 0)
        while not (page in bench.mem.read_pages and not bench.mem.reads):
            await bench.step()
        # The stream starts as the fill data arrive, so its first lookups meet the install.
        for line in range(1, PAGE_LINES):
            if line % 3 == 2:
                bench.request("WRITE", page, line, bench.rng.choice([1, 2, 3]))
            else:
                bench.request("READ", page, line)
        await bench.run_until_idle()
        await bench.step()
        assert bench.counts["md_hit"] - hits_before >= PAGE_LINES
    assert bench.counts["md_miss"] == len(pages), f"{bench.counts['md_miss']} fills"
    await bench.flush()
    bench.check_image(pages)
