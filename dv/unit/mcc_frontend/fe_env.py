"""Upstream AXI agents, the pipeline stand-in and the scoreboard of the front end bench."""

import random
from collections import deque

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

# Package values
MOP_READ, MOP_MREAD, MOP_WRITE = 0, 1, 2
MRES_ISSUED, MRES_ZERO, MRES_DONE, MRES_REPACK, MRES_REPLAY, MRES_ERROR = range(6)
MRSN_NONE, MRSN_MD_MISS, MRSN_MSHR_FULL, MRSN_LOCKED, MRSN_REPACK_BUSY, MRSN_POOL_WAIT = range(6)
DST_R, DST_MERGE = 1, 2
OKAY, EXOKAY, SLVERR, DECERR = 0, 1, 2, 3
INCR, WRAP, FIXED = 1, 2, 0
MSHRS = 8
ENTRIES = 32
RESULT_DEPTH = 4  # pipeline cycles from an accepted lookup to its result
LINE_BYTES = 64
HALF_BYTES = 32
FULL_STRB = (1 << 32) - 1


def line_of(addr):
    return addr >> 6


def page_of(addr):
    return addr >> 12


def burst_supported(addr, length, size, burst):
    if burst not in (INCR, WRAP):
        return False
    if size == 5:
        if length == 0:
            return True
        if length == 1:
            return (addr & 0x20) == 0 if burst == INCR else (addr & 0x1F) == 0
        return False
    return size < 5 and length == 0


class Request:
    def __init__(self, write, rid, addr, length=0, size=5, burst=INCR, beats=None):
        self.write = write
        self.id = rid
        self.addr = addr
        self.len = length
        self.size = size
        self.burst = burst
        self.beats = beats or []  # writes: (data as int, strobes as int)
        self.seq = None
        self.accept_cycle = None
        self.first_r_cycle = None
        self.done = False
        self.expect_resp = OKAY
        self.applied = False
        self.fail = False  # the pipeline side answers this request with SLVERR


class Bench:
    def __init__(self, dut, seed=0):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        # upstream
        self.ar_queue = deque()
        self.aw_queue = deque()
        self.w_queue = deque()  # (request, beat index)
        self.ar_cur = None
        self.aw_cur = None
        self.w_cur = None
        self.ar_rate = 1.0
        self.aw_rate = 1.0
        self.w_rate = 1.0
        self.r_ready_rate = 1.0
        self.b_ready_rate = 1.0
        self.seq = 0
        self.reads_by_id = {}
        self.writes_by_id = {}
        self.history = {}  # line -> [(seq, request)]
        self.r_burst = None
        self.r_beat = 0
        self.completed = []
        self.enable = 1
        self.page_count = 1 << 20
        self.hold = 0
        # pipeline side
        self.lookup_ready_rate = 1.0
        self.results = deque()  # (due cycle, fields)
        self.rd_ret = {}  # cycle -> fields
        self.rd_err = {}
        self.wr_done = {}
        self.rp_done = {}
        self.store = {}  # line -> (size, payload)
        self.mapped = set()
        self.replay_rate = 0.0
        self.mshr_busy_until = [0] * MSHRS
        self.mshr_err = [0] * MSHRS
        self.mshr_full_until = 0
        self.lock = None  # (page, until)
        self.repack_busy_until = 0
        self.pool_until = 0
        self.data_delay = (2, 12)
        self.repack_rate = 0.2
        self.lookups = []  # (cycle, kind, tag, page, line)
        self.tag_busy = set()
        self.read_flight = {}  # line -> set of tags
        self.write_flight = {}  # line -> set of tags
        self.force_next = deque()  # forced outcomes for the next lookups in order

    # SET-UP
    async def start(self):
        dut = self.dut
        Clock(dut.clk, 2, unit="ns").start()
        dut.rst_n.value = 0
        self.drive_idle()
        for _ in range(4):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    async def reset(self, cycles=3):
        """Reset in the middle of traffic. Every outstanding transfer on both sides is dropped."""
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        self.drive_idle()
        self.ar_queue.clear()
        self.aw_queue.clear()
        self.w_queue.clear()
        self.ar_cur = self.aw_cur = self.w_cur = None
        self.reads_by_id = {}
        self.writes_by_id = {}
        self.r_burst = None
        self.results.clear()
        for table in (self.rd_ret, self.rd_err, self.wr_done, self.rp_done):
            table.clear()
        self.tag_busy = set()
        self.read_flight = {}
        self.write_flight = {}
        self.force_next.clear()
        self.mshr_busy_until = [0] * MSHRS
        self.mshr_err = [0] * MSHRS
        self.mshr_full_until = self.repack_busy_until = self.pool_until = 0
        self.lock = None
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            self.cycle += 1
        dut.rst_n.value = 1
        # Writes still unanswered may or may not have reached the store, so the checks after a reset
        # use lines that were never written.
        self.history = {}

    def drive_idle(self):
        dut = self.dut
        for name in ("s_axi_arvalid", "s_axi_awvalid", "s_axi_wvalid", "result_valid", "rd_ret_valid",
                     "rd_err_valid", "wr_done_valid", "rp_done_valid"):
            getattr(dut, name).value = 0
        for name in ("s_axi_arid", "s_axi_araddr", "s_axi_arlen", "s_axi_arsize", "s_axi_arburst",
                     "s_axi_awid", "s_axi_awaddr", "s_axi_awlen", "s_axi_awsize", "s_axi_awburst",
                     "s_axi_wdata", "s_axi_wstrb", "s_axi_wlast", "result_tag", "result_res",
                     "result_reason", "result_mshr", "result_resp", "retry_mshr_busy", "retry_mshr_err",
                     "retry_mshr_full", "retry_lock_valid", "retry_lock_page", "retry_repack_busy",
                     "retry_pool_refilling", "rd_ret_data", "rd_ret_size", "rd_ret_dst", "rd_ret_idx",
                     "rd_err_tag", "rd_err_resp", "wr_done_tag", "wr_done_resp", "rp_done_tag",
                     "rp_done_resp"):
            getattr(dut, name).value = 0
        dut.s_axi_rready.value = 1
        dut.s_axi_bready.value = 1
        dut.lookup_ready.value = 1
        dut.cfg_enable.value = self.enable
        dut.cfg_comp_en.value = 1
        dut.cfg_page_count.value = self.page_count
        dut.hold.value = 0

    # UPSTREAM REQUESTS
    def read(self, rid, addr, length=0, size=5, burst=INCR):
        request = Request(False, rid, addr, length, size, burst)
        self.ar_queue.append(request)
        return request

    def write(self, rid, addr, beats, length=None, size=5, burst=INCR):
        length = len(beats) - 1 if length is None else length
        request = Request(True, rid, addr, length, size, burst, beats)
        self.aw_queue.append(request)
        for beat in range(length + 1):
            self.w_queue.append((request, beat))
        return request

    def outstanding(self):
        return (self.ar_queue or self.aw_queue or self.w_queue or self.ar_cur or self.aw_cur
                or self.w_cur or any(self.reads_by_id.values()) or any(self.writes_by_id.values()))

    # ONE CYCLE
    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1
        cycle = self.cycle
        rng = self.rng

        # AR, AW and W, held until their handshake
        if self.ar_cur is None and self.ar_queue and rng.random() < self.ar_rate:
            self.ar_cur = self.ar_queue.popleft()
        if self.aw_cur is None and self.aw_queue and rng.random() < self.aw_rate:
            self.aw_cur = self.aw_queue.popleft()
        if self.w_cur is None and self.w_queue and rng.random() < self.w_rate:
            self.w_cur = self.w_queue.popleft()
        self.drive_ar()
        self.drive_aw()
        self.drive_w()
        dut.s_axi_rready.value = int(rng.random() < self.r_ready_rate)
        dut.s_axi_bready.value = int(rng.random() < self.b_ready_rate)
        dut.cfg_enable.value = self.enable
        dut.cfg_page_count.value = self.page_count
        dut.hold.value = self.hold

        # pipeline side
        dut.lookup_ready.value = int(rng.random() < self.lookup_ready_rate)
        if self.results and self.results[0][0] == cycle:
            _, fields = self.results.popleft()
            dut.result_valid.value = 1
            dut.result_tag.value = fields["tag"]
            dut.result_res.value = fields["res"]
            dut.result_reason.value = fields.get("reason", 0)
            dut.result_mshr.value = fields.get("mshr", 0)
            dut.result_resp.value = fields.get("resp", 0)
            self.on_result(fields)
        else:
            dut.result_valid.value = 0
        busy = sum(1 << k for k in range(MSHRS) if self.mshr_busy_until[k] > cycle)
        err = sum(1 << k for k in range(MSHRS) if self.mshr_err[k])
        dut.retry_mshr_busy.value = busy
        dut.retry_mshr_err.value = err
        dut.retry_mshr_full.value = int(self.mshr_full_until > cycle)
        lock = self.lock if self.lock and self.lock[1] > cycle else None
        dut.retry_lock_valid.value = int(lock is not None)
        dut.retry_lock_page.value = lock[0] if lock else 0
        dut.retry_repack_busy.value = int(self.repack_busy_until > cycle)
        dut.retry_pool_refilling.value = int(self.pool_until > cycle)
        ret = self.rd_ret.pop(cycle, None)
        dut.rd_ret_valid.value = int(ret is not None)
        if ret:
            dut.rd_ret_data.value = ret["data"]
            dut.rd_ret_size.value = ret["size"]
            dut.rd_ret_dst.value = ret["dst"]
            dut.rd_ret_idx.value = ret["tag"]
            self.line_back(ret["tag"])
        for name, table in (("rd_err", self.rd_err), ("wr_done", self.wr_done), ("rp_done", self.rp_done)):
            done = table.pop(cycle, None)
            getattr(dut, f"{name}_valid").value = int(done is not None)
            if done:
                getattr(dut, f"{name}_tag").value = done[0]
                getattr(dut, f"{name}_resp").value = done[1]
                if name == "rd_err":
                    self.line_back(done[0])
                self.write_back(done[0])

        await ReadOnly()
        ar_take = int(dut.s_axi_arvalid.value) and int(dut.s_axi_arready.value)
        aw_take = int(dut.s_axi_awvalid.value) and int(dut.s_axi_awready.value)
        if ar_take:
            self.accept(self.ar_cur)
            self.ar_cur = None
        if aw_take:
            self.accept(self.aw_cur)
            self.aw_cur = None
        if int(dut.s_axi_wvalid.value) and int(dut.s_axi_wready.value):
            self.w_cur = None
        if int(dut.s_axi_rvalid.value) and int(dut.s_axi_rready.value):
            self.on_r(int(dut.s_axi_rid.value), int(dut.s_axi_rdata.value), int(dut.s_axi_rresp.value),
                      int(dut.s_axi_rlast.value))
        if int(dut.s_axi_bvalid.value) and int(dut.s_axi_bready.value):
            self.on_b(int(dut.s_axi_bid.value), int(dut.s_axi_bresp.value))
        if int(dut.lookup_valid.value) and int(dut.lookup_ready.value):
            self.on_lookup(int(dut.lookup_kind.value), int(dut.lookup_tag.value), int(dut.lookup_page.value),
                           int(dut.lookup_line.value), int(dut.lookup_size.value),
                           int(dut.lookup_payload.value))

    def drive_ar(self):
        dut = self.dut
        request = self.ar_cur
        dut.s_axi_arvalid.value = int(request is not None)
        if request:
            dut.s_axi_arid.value = request.id
            dut.s_axi_araddr.value = request.addr
            dut.s_axi_arlen.value = request.len
            dut.s_axi_arsize.value = request.size
            dut.s_axi_arburst.value = request.burst

    def drive_aw(self):
        dut = self.dut
        request = self.aw_cur
        dut.s_axi_awvalid.value = int(request is not None)
        if request:
            dut.s_axi_awid.value = request.id
            dut.s_axi_awaddr.value = request.addr
            dut.s_axi_awlen.value = request.len
            dut.s_axi_awsize.value = request.size
            dut.s_axi_awburst.value = request.burst

    def drive_w(self):
        dut = self.dut
        dut.s_axi_wvalid.value = int(self.w_cur is not None)
        if self.w_cur:
            request, beat = self.w_cur
            data, strobes = request.beats[beat] if beat < len(request.beats) else (0, 0)
            dut.s_axi_wdata.value = data
            dut.s_axi_wstrb.value = strobes
            dut.s_axi_wlast.value = int(beat == request.len)

    # SCOREBOARD
    def accept(self, request):
        request.seq = self.seq
        self.seq += 1
        request.accept_cycle = self.cycle
        if not self.enable or not burst_supported(request.addr, request.len, request.size, request.burst):
            request.expect_resp = SLVERR
        elif page_of(request.addr) >= self.page_count:
            request.expect_resp = DECERR
        if request.fail and request.expect_resp == OKAY:
            request.expect_resp = SLVERR
        request.applied = request.write and request.expect_resp == OKAY
        if request.write:
            self.writes_by_id.setdefault(request.id, deque()).append(request)
            if request.expect_resp == OKAY:
                self.history.setdefault(line_of(request.addr), []).append(request)
        else:
            self.reads_by_id.setdefault(request.id, deque()).append(request)

    def expected_line(self, request):
        data = bytearray(LINE_BYTES)
        for write in self.history.get(line_of(request.addr), []):
            if write.seq > request.seq:
                break
            if not write.applied:
                continue
            for beat, (value, strobes) in enumerate(write.beats):
                upper = ((write.addr >> 5) & 1) ^ (beat & 1)
                for byte in range(HALF_BYTES):
                    if strobes >> byte & 1:
                        data[upper * HALF_BYTES + byte] = (value >> (8 * byte)) & 0xFF
        return data

    def on_r(self, rid, data, resp, last):
        queue = self.reads_by_id.get(rid)
        assert queue, f"cycle {self.cycle}: R beat for ID {rid} without a read"
        request = queue[0]
        if self.r_burst is None:
            self.r_burst = request
            self.r_beat = 0
            request.first_r_cycle = self.cycle
        assert self.r_burst is request, f"cycle {self.cycle}: R beats of ID {rid} interleave another burst"
        assert resp == request.expect_resp, \
            f"cycle {self.cycle}: read {request.addr:#x} ID {rid} RRESP {resp}, expected {request.expect_resp}"
        if request.expect_resp == OKAY:
            line = self.expected_line(request)
            upper = ((request.addr >> 5) & 1) ^ (self.r_beat & 1)
            expect = int.from_bytes(line[upper * HALF_BYTES:(upper + 1) * HALF_BYTES], "little")
        else:
            expect = 0
        assert data == expect, (f"cycle {self.cycle}: read {request.addr:#x} seq {request.seq} beat "
                                f"{self.r_beat} data {data:#066x}, expected {expect:#066x}")
        assert last == (self.r_beat == request.len), f"cycle {self.cycle}: RLAST wrong on beat {self.r_beat}"
        self.r_beat += 1
        if last:
            queue.popleft()
            request.done = True
            self.r_burst = None
            self.completed.append(request)

    def on_b(self, bid, resp):
        queue = self.writes_by_id.get(bid)
        assert queue, f"cycle {self.cycle}: B for ID {bid} without a write"
        request = queue.popleft()
        assert resp == request.expect_resp, \
            f"cycle {self.cycle}: write {request.addr:#x} ID {bid} BRESP {resp}, expected {request.expect_resp}"
        request.done = True
        self.completed.append(request)

    # PIPELINE STAND-IN
    def on_lookup(self, kind, tag, page, line, size, payload):
        cycle = self.cycle
        key = (page << 6) | line
        assert tag not in self.tag_busy, f"cycle {cycle}: second lookup for tag {tag}"
        self.tag_busy.add(tag)
        self.lookups.append((cycle, kind, tag, page, line))
        if kind == MOP_READ:
            assert not self.write_flight.get(key), f"cycle {cycle}: read of line {key:#x} under a write"
        else:
            assert not self.read_flight.get(key), f"cycle {cycle}: write of line {key:#x} under a read"
            others = self.write_flight.get(key, set()) - {tag}
            assert not others, f"cycle {cycle}: write of line {key:#x} under another write"
        due = cycle + RESULT_DEPTH
        fields = self.decide(kind, tag, page, key, size, payload)
        fields["tag"] = tag
        fields["kind"] = kind
        fields["key"] = key
        assert not self.results or self.results[-1][0] < due
        self.results.append((due, fields))

    def decide(self, kind, tag, page, key, size, payload):
        cycle = self.cycle
        rng = self.rng
        forced = self.force_next.popleft() if self.force_next else None
        if kind == MOP_READ:
            self.read_flight.setdefault(key, set()).add(tag)
        else:
            self.write_flight.setdefault(key, set()).add(tag)
        if forced is None and rng.random() < self.replay_rate:
            forced = {"res": MRES_REPLAY, "reason": rng.choice(
                [MRSN_MD_MISS, MRSN_MSHR_FULL, MRSN_LOCKED, MRSN_REPACK_BUSY, MRSN_POOL_WAIT])}
        if forced and forced["res"] == MRES_REPLAY:
            reason = forced["reason"]
            hold = RESULT_DEPTH + forced.get("hold", rng.randint(0, 30))
            fields = {"res": MRES_REPLAY, "reason": reason}
            if reason == MRSN_MD_MISS:
                free = [k for k in range(MSHRS) if not self.mshr_err[k]]
                mshr = forced.get("mshr", rng.choice(free))
                self.mshr_busy_until[mshr] = max(self.mshr_busy_until[mshr], cycle + hold)
                if forced.get("fail"):
                    self.mshr_err[mshr] = 1
                    fields["fail"] = True
                fields["mshr"] = mshr
            elif reason == MRSN_MSHR_FULL:
                self.mshr_full_until = max(self.mshr_full_until, cycle + hold)
            elif reason == MRSN_LOCKED:
                if self.lock and self.lock[1] > cycle and self.lock[0] != page:
                    fields["reason"] = MRSN_REPACK_BUSY
                    self.repack_busy_until = max(self.repack_busy_until, cycle + hold)
                else:
                    self.lock = (page, max(cycle + hold, self.lock[1] if self.lock else 0))
            elif reason == MRSN_REPACK_BUSY:
                self.repack_busy_until = max(self.repack_busy_until, cycle + hold)
            else:
                self.pool_until = max(self.pool_until, cycle + hold)
            return fields
        if forced and forced["res"] == MRES_ERROR:
            return {"res": MRES_ERROR, "resp": forced.get("resp", SLVERR)}
        if kind in (MOP_READ, MOP_MREAD):
            stored = self.store.get(key)
            if stored is None or stored[0] == 0:
                return {"res": MRES_ZERO}
            delay = RESULT_DEPTH + 1 + rng.randint(*self.data_delay)
            if forced and forced.get("rd_err"):
                self.schedule(self.rd_err, cycle + delay, (tag, SLVERR))
            else:
                self.schedule(self.rd_ret, cycle + delay, {
                    "data": stored[1], "size": stored[0], "dst": DST_R if kind == MOP_READ else DST_MERGE,
                    "tag": tag})
            return {"res": MRES_ISSUED}
        # full-line write
        self.store[key] = (size, payload)
        delay = RESULT_DEPTH + 1 + rng.randint(*self.data_delay)
        resp = forced.get("resp", OKAY) if forced else OKAY
        if page not in self.mapped and size == 0:
            return {"res": MRES_DONE}
        if page not in self.mapped or (forced and forced.get("repack")) or rng.random() < self.repack_rate:
            self.mapped.add(page)
            self.schedule(self.rp_done, cycle + delay, (tag, resp))
            return {"res": MRES_REPACK}
        if size == 0:
            return {"res": MRES_DONE}
        self.schedule(self.wr_done, cycle + delay, (tag, resp))
        return {"res": MRES_ISSUED}

    def schedule(self, table, cycle, value):
        while cycle in table:
            cycle += 1
        table[cycle] = value

    def on_result(self, fields):
        tag = fields["tag"]
        key = fields["key"]
        self.tag_busy.discard(tag)
        res = fields["res"]
        if fields["kind"] == MOP_READ:
            if res != MRES_ISSUED:
                self.read_flight[key].discard(tag)
        elif res in (MRES_DONE, MRES_ERROR):
            self.write_flight[key].discard(tag)
        if fields.get("fail"):
            self.line_back(tag)
            self.write_back(tag)

    def line_back(self, tag):
        for tags in self.read_flight.values():
            tags.discard(tag)

    def write_back(self, tag):
        for tags in self.write_flight.values():
            tags.discard(tag)

    # RUNNING
    async def run_until_idle(self, limit=20000):
        for _ in range(limit):
            await self.step()
            if not self.outstanding() and not self.results and not self.rd_ret and not self.wr_done \
                    and not self.rp_done and not self.rd_err:
                for _ in range(4):
                    await self.step()
                return
        raise AssertionError(f"not idle after {limit} cycles: {len(self.completed)} requests answered")
