"""Front end tests against a stand-in of the metadata pipeline, the data path and the codec side."""

import cocotb

from fe_env import (FIXED, FULL_STRB, INCR, MOP_MREAD, MOP_READ, MOP_WRITE, MRES_ERROR, MRES_REPLAY,
                    MRSN_LOCKED, MRSN_MD_MISS, MRSN_MSHR_FULL, MRSN_POOL_WAIT, MRSN_REPACK_BUSY, SLVERR,
                    WRAP, Bench)

LATENCY_ZERO = 10  # AR handshake to first R beat, zero line
LATENCY_STORED = 14  # added cycles for a stored line, memory latency left out


def pattern(rng, kind):
    """One 64-byte line as an integer, in a shape that the compressor can take."""
    if kind == "zero":
        return 0
    if kind == "rep8":
        word = rng.getrandbits(64)
        return sum(word << (64 * w) for w in range(8))
    if kind == "small":
        base = rng.getrandbits(32)
        return sum(((base + rng.randint(0, 100)) & 0xFFFFFFFF) << (32 * w) for w in range(16))
    return rng.getrandbits(512)


def full_beats(line, upper_first=False):
    low, high = line & ((1 << 256) - 1), line >> 256
    return [(high, FULL_STRB), (low, FULL_STRB)] if upper_first else [(low, FULL_STRB), (high, FULL_STRB)]


async def settle(bench, cycles=20):
    for _ in range(cycles):
        await bench.step()


@cocotb.test()
async def test_zero_read_latency(dut):
    """A read of a zero line is answered within the specification's limit."""
    bench = Bench(dut, cocotb.RANDOM_SEED)
    await bench.start()
    await settle(bench, 4)
    request = bench.read(1, 0x1000)
    await bench.run_until_idle()
    first_lookup = bench.lookups[0][0]
    latency = request.first_r_cycle - request.accept_cycle
    dut._log.info("zero line: AR to lookup %d cycles, AR to first R %d cycles with a %d-cycle pipeline",
                  first_lookup - request.accept_cycle, latency, 4)
    assert latency <= LATENCY_ZERO, f"zero line took {latency} cycles"


@cocotb.test()
async def test_stored_read_latency(dut):
    """A stored line goes to R in the cycle after the decompressor presents it."""
    bench = Bench(dut, cocotb.RANDOM_SEED)
    bench.repack_rate = 0.0
    bench.data_delay = (0, 0)
    await bench.start()
    await settle(bench, 4)
    raw = pattern(bench.rng, "random")
    small = pattern(bench.rng, "small")
    bench.write(0, 0x2000, full_beats(raw))
    bench.write(0, 0x2040, full_beats(small))
    await bench.run_until_idle()
    for addr in (0x2000, 0x2040):
        start = bench.cycle
        request = bench.read(2, addr)
        await bench.run_until_idle()
        lookup = [entry for entry in bench.lookups if entry[0] > start][0]
        data_cycle = lookup[0] + 4 + 1
        size = bench.store[addr >> 6][0]
        added = request.first_r_cycle - request.accept_cycle
        dut._log.info("line of size %d: AR to lookup %d, AR to first R %d cycles (pipeline 4, line on "
                      "the return a cycle after its result, decompressor %d)", size,
                      lookup[0] - request.accept_cycle, added, 0 if size == 4 else 2)
        assert request.first_r_cycle - data_cycle <= (1 if size == 4 else 3)
        assert added <= LATENCY_STORED


@cocotb.test()
async def test_write_read_data(dut):
    """Full, partial, narrow and wrapping writes, each read back whole and in halves."""
    bench = Bench(dut, cocotb.RANDOM_SEED)
    bench.r_ready_rate = 0.7
    bench.b_ready_rate = 0.7
    await bench.start()
    rng = bench.rng
    base = 0x10000
    for index, kind in enumerate(("zero", "rep8", "small", "random")):
        bench.write(index, base + 64 * index, full_beats(pattern(rng, kind)))
    bench.write(4, base + 0x100, full_beats(pattern(rng, "random"), upper_first=True), burst=WRAP)
    bench.write(4, base + 0x120, full_beats(pattern(rng, "random"), upper_first=True)[:1], burst=WRAP)
    bench.write(5, base + 0x40, [(rng.getrandbits(256), 0x0000FF00)])
    bench.write(5, base + 0x64, [(rng.getrandbits(256), 0x000000F0)], size=2)
    bench.write(6, base + 0x140, [(rng.getrandbits(256), 0xFFFF0000), (rng.getrandbits(256), 0x0000FFFF)])
    await bench.run_until_idle()
    for index in range(6):
        bench.read(7, base + 64 * index, length=1)
        bench.read(7, base + 64 * index + 0x20)
        bench.read(8, base + 64 * index + 0x20, length=1, burst=WRAP)
        bench.read(8, base + 64 * index + 0x08, size=3)
    await bench.run_until_idle()
    assert len(bench.completed) == 9 + 24


@cocotb.test()
async def test_handshake_errors(dut):
    """Disabled port, pages out of range and unsupported bursts are answered at the handshake."""
    bench = Bench(dut, cocotb.RANDOM_SEED)
    bench.page_count = 4
    await bench.start()
    rng = bench.rng
    bench.read(1, 0x4000)  # page 4: DECERR
    bench.write(1, 0x4040, full_beats(pattern(rng, "random")))
    bench.read(2, 0x0, length=3)  # too long: SLVERR, 4 beats
    bench.write(2, 0x0, [(rng.getrandbits(256), FULL_STRB)] * 4, length=3)
    bench.read(3, 0x20, length=1)  # INCR in the upper half
    bench.read(3, 0x10, length=1, burst=WRAP)
    bench.read(3, 0x40, burst=FIXED)
    bench.read(3, 0x40, size=2, length=1)
    bench.write(3, 0x60, [(1, 1), (2, 1)], length=1)
    bench.read(4, 0x0, length=1)  # a good one in between
    await bench.run_until_idle()
    bench.enable = 0
    await settle(bench, 2)
    bench.read(5, 0x80)
    bench.write(5, 0x80, full_beats(pattern(rng, "random")))
    await bench.run_until_idle()
    bench.enable = 1
    await settle(bench, 2)
    bench.read(6, 0x80, length=1)
    await bench.run_until_idle()
    assert all(entry[3] < 4 for entry in bench.lookups), "a refused request reached the pipeline"
    assert len(bench.completed) == 13


async def fail_case(bench, request_fn, outcome):
    bench.force_next.append(outcome)
    request = request_fn()
    request.fail = True
    await bench.run_until_idle()
    return request


@cocotb.test()
async def test_pipeline_errors(dut):
    """SLVERR from a failed metadata fill, a failed data read, a refused write and failed writes."""
    bench = Bench(dut, cocotb.RANDOM_SEED)
    bench.repack_rate = 0.0
    await bench.start()
    rng = bench.rng
    line = pattern(rng, "random")
    bench.write(0, 0x3000, full_beats(line))
    await bench.run_until_idle()
    fill_fail = {"res": MRES_REPLAY, "reason": MRSN_MD_MISS, "mshr": 2, "fail": True, "hold": 6}
    await fail_case(bench, lambda: bench.read(1, 0x3000, length=1), dict(fill_fail))
    bench.mshr_err[2] = 0
    await fail_case(bench, lambda: bench.write(1, 0x3000, [(5, 0xF)]), dict(fill_fail))
    bench.mshr_err[2] = 0
    await fail_case(bench, lambda: bench.write(1, 0x3040, full_beats(pattern(rng, "small"))), dict(fill_fail))
    bench.mshr_err[2] = 0
    await fail_case(bench, lambda: bench.read(2, 0x3000), {"res": None, "rd_err": True})
    await fail_case(bench, lambda: bench.write(2, 0x3000, [(7, 0xF0)]), {"res": None, "rd_err": True})
    await fail_case(bench, lambda: bench.write(3, 0x3080, full_beats(pattern(rng, "random"))),
                    {"res": MRES_ERROR, "resp": SLVERR})
    bench.read(4, 0x3000, length=1)
    await bench.run_until_idle()
    assert len(bench.completed) == 8


@cocotb.test()
async def test_downstream_write_errors(dut):
    """A write whose data write or repack meets a downstream error gets BRESP SLVERR, and others go on."""
    bench = Bench(dut, cocotb.RANDOM_SEED)
    bench.repack_rate = 0.0
    await bench.start()
    rng = bench.rng
    bench.write(0, 0x3800, full_beats(pattern(rng, "random")))
    await bench.run_until_idle()

    # Data write to a mapped page, then repacks of an unmapped and of a mapped page
    await fail_case(bench, lambda: bench.write(1, 0x3840, full_beats(pattern(rng, "random"))),
                    {"res": None, "resp": SLVERR})
    await fail_case(bench, lambda: bench.write(2, 0x4800, full_beats(pattern(rng, "small"))),
                    {"res": None, "resp": SLVERR})
    await fail_case(bench, lambda: bench.write(3, 0x3880, full_beats(pattern(rng, "random"))),
                    {"res": None, "resp": SLVERR, "repack": True})

    bench.write(4, 0x38C0, full_beats(pattern(rng, "small")))
    bench.read(4, 0x3800, length=1)
    await bench.run_until_idle()
    assert len(bench.completed) == 6


@cocotb.test()
async def test_replays(dut):
    """Every replay reason holds its request until the level clears, in age order."""
    bench = Bench(dut, cocotb.RANDOM_SEED)
    await bench.start()
    rng = bench.rng
    for reason in (MRSN_MD_MISS, MRSN_MSHR_FULL, MRSN_LOCKED, MRSN_REPACK_BUSY, MRSN_POOL_WAIT):
        bench.force_next.append({"res": MRES_REPLAY, "reason": reason, "hold": 12})
        bench.write(reason, 0x5000 + 64 * reason, full_beats(pattern(rng, "small")))
        await bench.run_until_idle()
        start = len(bench.lookups)
        bench.force_next.append({"res": MRES_REPLAY, "reason": reason, "hold": 12})
        bench.read(reason, 0x5000 + 64 * reason, length=1)
        await bench.run_until_idle()
        retries = bench.lookups[start:]
        assert len(retries) == 2 and retries[1][0] - retries[0][0] >= 16, f"reason {reason}: {retries}"


@cocotb.test()
async def test_hazards_and_order(dut):
    """Requests to one line from several IDs, with their order kept per ID and per line."""
    bench = Bench(dut, cocotb.RANDOM_SEED)
    bench.data_delay = (2, 30)
    bench.r_ready_rate = 0.5
    await bench.start()
    rng = bench.rng
    for _ in range(200):
        rid = rng.randrange(3)
        addr = 0x7000 + 64 * rng.randrange(2)
        choice = rng.random()
        if choice < 0.4:
            bench.read(rid, addr, length=rng.randrange(2))
        elif choice < 0.7:
            bench.write(rid, addr, full_beats(pattern(rng, rng.choice(["zero", "small", "random"]))))
        else:
            bench.write(rid, addr + 32 * rng.randrange(2), [(rng.getrandbits(256), rng.getrandbits(32))])
    await bench.run_until_idle(40000)
    assert len(bench.completed) == 200


def random_request(bench, rng, lines, ids):
    rid = rng.choice(ids)
    line = rng.choice(lines)
    addr = line * 64
    choice = rng.random()
    if choice < 0.45:
        shape = rng.random()
        if shape < 0.5:
            bench.read(rid, addr, length=1)
        elif shape < 0.7:
            bench.read(rid, addr + 32 * rng.randrange(2), length=1, burst=WRAP)
        elif shape < 0.9:
            bench.read(rid, addr + 32 * rng.randrange(2))
        else:
            bench.read(rid, addr + rng.randrange(64), size=rng.randrange(5))
    elif choice < 0.75:
        kind = rng.choice(["zero", "rep8", "small", "random"])
        upper = rng.randrange(2)
        bench.write(rid, addr + 32 * upper, full_beats(pattern(rng, kind), upper_first=bool(upper)),
                    burst=WRAP if upper else INCR)
    elif choice < 0.95:
        beats = rng.randrange(1, 3)
        start = 0 if beats == 2 else rng.randrange(2)
        bench.write(rid, addr + 32 * start, [(rng.getrandbits(256), rng.getrandbits(32)) for _ in range(beats)])
    else:
        bench.read(rid, addr, length=rng.randrange(2, 6))  # unsupported


@cocotb.test()
async def test_random_traffic(dut):
    """Random reads and writes with back-pressure on every channel and replays of every reason."""
    bench = Bench(dut, cocotb.RANDOM_SEED)
    bench.replay_rate = 0.15
    bench.lookup_ready_rate = 0.8
    bench.r_ready_rate = 0.6
    bench.b_ready_rate = 0.6
    bench.ar_rate = 0.7
    bench.aw_rate = 0.5
    bench.w_rate = 0.8
    bench.page_count = 7
    await bench.start()
    rng = bench.rng
    lines = [page * 64 + line for page in (1, 2, 6, 7) for line in (0, 1, 5)]
    for _ in range(1500):
        random_request(bench, rng, lines, range(4))
    await bench.run_until_idle(80000)
    assert len(bench.completed) == 1500
    kinds = {entry[1] for entry in bench.lookups}
    assert kinds == {MOP_READ, MOP_MREAD, MOP_WRITE}


@cocotb.test()
async def test_throughput(dut):
    """A stream of reads of different lines takes one lookup per cycle."""
    bench = Bench(dut, cocotb.RANDOM_SEED)
    await bench.start()
    for index in range(64):
        bench.read(index % 8, 0x20000 + 64 * index)
    await bench.run_until_idle()
    cycles = [entry[0] for entry in bench.lookups]
    span = cycles[-1] - cycles[0] + 1
    dut._log.info("64 reads: %d lookups in %d cycles", len(cycles), span)
    assert span <= 64 + 4, f"lookups spread over {span} cycles"


@cocotb.test()
async def test_hold_and_idle(dut):
    """Hold closes the address channels, and fe_idle follows once every request is answered."""
    bench = Bench(dut, cocotb.RANDOM_SEED)
    bench.data_delay = (10, 20)
    bench.repack_rate = 0.0
    await bench.start()
    rng = bench.rng
    for index in range(8):
        bench.write(index, 0x9000 + 64 * index, full_beats(pattern(rng, "random")))
    for _ in range(6):
        await bench.step()
    bench.hold = 1
    held_from = bench.cycle + 2
    idle_seen = None
    for _ in range(400):
        await bench.step()
        if bench.cycle >= held_from:
            assert not int(dut.s_axi_arready.value) and not int(dut.s_axi_awready.value)
        if int(dut.fe_idle.value):
            idle_seen = bench.cycle
            break
    assert idle_seen is not None, "fe_idle never rose"
    assert not any(bench.writes_by_id.values()), "fe_idle with a request unanswered"
    for _ in range(10):
        await bench.step()
        assert not int(dut.s_axi_arready.value) and not int(dut.s_axi_awready.value)
    bench.hold = 0
    await bench.run_until_idle()
    assert len(bench.completed) == 8


@cocotb.test()
async def test_reset_in_traffic(dut):
    """A reset in the middle of random traffic, and requests from the first cycle after it."""
    bench = Bench(dut, cocotb.RANDOM_SEED)
    bench.replay_rate = 0.1
    bench.r_ready_rate = 0.7
    await bench.start()
    rng = bench.rng
    lines = [page * 64 + line for page in (1, 2) for line in (0, 3)]
    for _ in range(200):
        random_request(bench, rng, lines, range(4))
    for _ in range(150):
        await bench.step()
    assert bench.completed, "no request answered before the reset"
    await bench.reset()
    answered = len(bench.completed)
    assert not int(dut.s_axi_rvalid.value) and not int(dut.s_axi_bvalid.value)
    fresh = [page * 64 + line for page in (3, 4) for line in (0, 3)]
    for _ in range(200):
        random_request(bench, rng, fresh, range(4))
    await bench.run_until_idle(40000)
    assert len(bench.completed) == answered + 200


@cocotb.test()
async def test_full_table(dut):
    """The port takes at most 32 requests, and takes more once responses leave."""
    bench = Bench(dut, cocotb.RANDOM_SEED)
    bench.data_delay = (20, 40)
    await bench.start()
    rng = bench.rng
    for index in range(48):
        bench.read(index % 4, 0x40000 + 64 * index, length=rng.randrange(2))
    for index in range(16):
        bench.write(index % 4, 0x48000 + 64 * index, full_beats(pattern(rng, "small")))
    bench.r_ready_rate = 0.0
    bench.b_ready_rate = 0.0
    most = 0
    for _ in range(300):
        await bench.step()
        held = bench.seq - len(bench.completed)
        most = max(most, held)
        assert held <= 32, f"{held} requests held"
    assert most == 32, f"at most {most} requests held"
    bench.r_ready_rate = 0.5
    bench.b_ready_rate = 0.5
    await bench.run_until_idle()
    assert len(bench.completed) == 64


@cocotb.test()
async def test_read_write_same_cycle(dut):
    """An AR and an AW to one line in one cycle are ordered read first."""
    bench = Bench(dut, cocotb.RANDOM_SEED)
    bench.data_delay = (5, 10)
    await bench.start()
    rng = bench.rng
    bench.write(0, 0x6000, full_beats(pattern(rng, "random")))
    await bench.run_until_idle()
    pairs = []
    for round_index in range(6):
        read = bench.read(1, 0x6000, length=1)
        if round_index % 2:
            write = bench.write(2, 0x6000, full_beats(pattern(rng, "small")))
        else:
            write = bench.write(2, 0x6020, [(rng.getrandbits(256), rng.getrandbits(32))])
        pairs.append((read, write))
        await bench.run_until_idle()
    for read, write in pairs:
        assert read.accept_cycle == write.accept_cycle, "the AR and AW were not taken in one cycle"
        assert read.seq < write.seq
