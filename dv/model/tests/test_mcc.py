import random


from coo_model.axi import DECERR, FIXED, INCR, OKAY, SLVERR, WRAP, Burst
from coo_model.compression import compress
from coo_model.mcc import (CMD_FORMAT, COMP_EN, ENABLE, ERR_OVERFLOW, ERR_VALID, IRQ_ERROR, IRQ_POOL_EMPTY,
                           OFFSET, Entry, MccModel, check_image, class_bytes, class_register, layout_problems,
                           low_water_bit, needed_class)

MD_BASE = 0x1000_0000
FL_BASE = [0x2000_0000 + 0x1_0000 * cls for cls in range(4)]
BLOCK_BASE = [(0x4000_0000 + 0x100_0000 * cls) // 512 for cls in range(4)]
FULL = (1 << 32) - 1


class ByteMemory:
    def __init__(self):
        self.data = {}

    def write(self, addr, data):
        for index, value in enumerate(data):
            self.data[addr + index] = value

    def read(self, addr, length):
        return bytes(self.data.get(addr + index, 0) for index in range(length))


def blocks(cls, count):
    return [BLOCK_BASE[cls] + (index << cls) for index in range(count)]


def model_with(pages=16, counts=(8, 8, 8, 8), compression=True):
    model = MccModel()
    free = [blocks(cls, count) for cls, count in enumerate(counts)]
    model.configure(MD_BASE, pages, FL_BASE, [64] * 4, free)
    model.register_write(OFFSET["CTRL"], ENABLE | (COMP_EN if compression else 0))
    return model


def universe(counts=(8, 8, 8, 8)):
    return {(block, cls) for cls, count in enumerate(counts) for block in blocks(cls, count)}


def image_of(model):
    memory = ByteMemory()
    model.write_image(memory.write)
    counts = [model.free_count(cls) for cls in range(4)]
    return memory, counts


def small_integer_line(rng):
    return b"".join((rng.randint(-100, 100) & 0xFFFFFFFF).to_bytes(4, "little") for _ in range(16))


def rep8(value):
    return value.to_bytes(8, "little") * 8


def random_line(rng):
    return bytes(rng.getrandbits(8) for _ in range(64))


def line_addr(page, line):
    return page << 12 | line << 6


# METADATA ENTRY
def test_entry_field_positions():
    # Bit positions from the field table of the specification.
    entry = Entry(True, 2, 0x12345, [0] * 64, [0] * 64)
    entry.stored[63] = 4
    entry.slot[1] = 3
    entry.inflation[7] = 0x2A
    value = entry.encode()
    assert value & 1 == 1
    assert value >> 1 & 3 == 2
    assert value >> 3 & ((1 << 31) - 1) == 0x12345
    assert value >> 223 & 7 == 4
    assert value >> 229 & 7 == 3
    assert value >> 467 & 0x3F == 0x2A
    assert value >> 473 & 1 == 1
    assert value >> 474 == 0
    decoded, reserved = Entry.decode(entry.to_bytes())
    assert decoded == entry and reserved == 0


def test_unmapped_entry_is_zero():
    entry = Entry(False, 3, 99, [4] * 64, [4] * 64)
    assert entry.encode() == 0


def test_line_location():
    entry = Entry(True, 1, 6, [2] * 64, [2] * 64)
    assert entry.address(0) == 6 * 512
    assert entry.address(5) == 6 * 512 + 16 * 10
    entry.inflation[0] = 5
    entry.inflation[1] = 9
    assert entry.address(5) == 6 * 512 + 1024 - 64
    assert entry.address(9) == 6 * 512 + 1024 - 128


def test_needed_class_boundaries():
    assert needed_class(0) == 0
    assert needed_class(32) == 0
    assert needed_class(33) == 1
    assert needed_class(64) == 1
    assert needed_class(128) == 2
    assert needed_class(129) == 3
    assert needed_class(256) == 3


# UPSTREAM RULES
def test_disabled_and_unsupported_and_decerr():
    model = model_with(pages=4)
    model.register_write(OFFSET["CTRL"], 0)
    assert model.read(Burst(0, 1)) == [(0, SLVERR)] * 2
    assert model.write_line(0, bytes(range(64))) == SLVERR
    model.register_write(OFFSET["CTRL"], ENABLE | COMP_EN)
    assert model.read(Burst(0, 0, 5, FIXED)) == [(0, SLVERR)]
    assert model.read(Burst(32, 1, 5, INCR)) == [(0, SLVERR)] * 2
    assert model.read(Burst(0, 3, 5, INCR)) == [(0, SLVERR)] * 4
    assert model.read(Burst(4 << 12, 1)) == [(0, DECERR)] * 2
    assert model.write(Burst(4 << 12, 1), [(1, FULL), (2, FULL)]) == DECERR
    assert model.read(Burst(0, 1, 5, WRAP)) == [(0, OKAY)] * 2


def test_zero_write_to_unmapped_page_changes_nothing():
    model = model_with()
    assert model.write_line(line_addr(3, 4), bytes(64)) == OKAY
    assert model.outcomes[-1][1] == "zero_unmapped"
    assert not model.entry(3).mapped
    assert model.cnt_repacks == 0


def test_zero_write_with_compression_off_maps_page():
    model = model_with(compression=False)
    assert model.write_line(line_addr(3, 4), bytes(64)) == OKAY
    entry = model.entry(3)
    assert entry.mapped and entry.cls == 0 and entry.stored[4] == 4


# PLACEMENT
def test_first_write_repacks_into_class_zero():
    model = model_with()
    data = rep8(0x1111)
    assert model.write_line(line_addr(1, 7), data) == OKAY
    entry = model.entry(1)
    assert entry.mapped and entry.cls == 0 and entry.stored[7] == 1 and entry.slot[7] == 1
    assert model.cnt_mapped == [1, 0, 0, 0] and model.cnt_repacks == 1
    assert model.free_count(0) == 7
    assert model.read(Burst(line_addr(1, 7) + 32, 0)) == [(int.from_bytes(data[32:], "little"), OKAY)]


def test_inflation_until_the_block_is_full():
    model = model_with()
    model.write_line(line_addr(0, 0), rep8(5))
    for line in range(1, 8):
        model.write_line(line_addr(0, line), rep8(line + 1))
        assert model.outcomes[-1][1] == "inflation"
    # The packed area holds line 0 alone, so class 0 has room for seven slots above it
    assert model.entry(0).packed_bytes == 16 and model.entry(0).inflations == 7
    assert model.write_line(line_addr(0, 8), rep8(9)) == OKAY
    entry = model.entry(0)
    assert model.outcomes[-1][1] == "repack"
    assert entry.inflations == 0 and entry.cls == 0 and entry.slot[:9] == [1] * 9
    assert model.cnt_inflations == 7 and model.cnt_repacks == 2 and model.free_count(0) == 7

    # Growing an inflated line stays in its slot
    model.write_line(line_addr(0, 9), rep8(1))
    assert model.outcomes[-1][1] == "inflation"
    rng = random.Random(1)
    model.write_line(line_addr(0, 9), random_line(rng))
    assert model.outcomes[-1][1] == "in_place"
    model.write_line(line_addr(0, 1), bytes(64))
    assert model.outcomes[-1][1] == "in_place" and model.entry(0).stored[1] == 0


def test_eight_inflation_slots_at_most():
    model = model_with()
    rng = random.Random(11)
    lines = [rep8(line + 1) for line in range(48)] + [small_integer_line(rng) for _ in range(16)]
    model.preload_page(0, lines, block=model.free[2].pop())
    assert model.entry(0).cls == 2 and model.entry(0).packed_bytes == 1280
    for line in range(8):
        model.write_line(line_addr(0, line), small_integer_line(rng))
        assert model.outcomes[-1][1] == "inflation"
    assert model.entry(0).inflations == 8
    model.write_line(line_addr(0, 8), small_integer_line(rng))
    assert model.outcomes[-1][1] == "repack" and model.entry(0).inflations == 0


def test_inflation_needs_room_above_packed_area():
    model = model_with()
    rng = random.Random(2)
    # 7 raw lines and one REP8 pack to 29 segments in a 512-byte block, leaving 48 bytes
    model.write_line(line_addr(0, 0), random_line(rng))
    for line in range(1, 7):
        model.write_line(line_addr(0, line), random_line(rng))
    entry = model.entry(0)
    assert entry.cls == 0
    assert entry.packed_bytes + 64 * (entry.inflations + 1) > 512 or entry.inflations


def test_small_integer_page_packs_to_2k_and_overflows_to_4k():
    model = model_with()
    rng = random.Random(3)
    for line in range(64):
        model.write_line(line_addr(2, line), small_integer_line(rng))
    entry = model.entry(2)
    assert sum(entry.stored) == 128
    assert entry.cls == 2 and entry.packed_bytes == 2048 and entry.inflations == 0
    model.write_line(line_addr(2, 10), random_line(rng))
    entry = model.entry(2)
    assert entry.cls == 3 and entry.slot == [4] * 64
    assert model.cnt_mapped == [0, 0, 0, 1]
    # Class 3 always takes the in-place case
    model.write_line(line_addr(2, 11), random_line(rng))
    assert model.outcomes[-1][1] == "in_place"


def test_repack_falls_back_to_larger_class():
    model = model_with(counts=(0, 0, 2, 0))
    assert model.write_line(line_addr(0, 0), rep8(1)) == OKAY
    assert model.entry(0).cls == 2
    assert model.entry(0).slot[0] == 1
    assert model.cnt_mapped == [0, 0, 1, 0]


def test_pool_empty_refuses_and_logs():
    model = model_with(counts=(1, 0, 0, 0))
    model.write_line(line_addr(0, 0), rep8(1))
    assert model.free_count(0) == 0
    address = line_addr(1, 3) + 0x10
    request = Burst(address & ~31, 0)
    beats = [(1 << 128, FULL)]
    assert model.write(request, beats) == SLVERR
    assert model.outcomes[-1][1] == "pool_empty"
    assert not model.entry(1).mapped
    assert model.line(line_addr(1, 3)) == bytes(64)
    assert model.irq_status & (IRQ_ERROR | IRQ_POOL_EMPTY) == IRQ_ERROR | IRQ_POOL_EMPTY
    assert model.cnt_pool_empty == 1
    line = request.addr & ~63
    assert model.errors[0].kind == "POOL_EMPTY" and model.errors[0].addresses == (line, line + 1)
    model.push(0, blocks(0, 2)[1])
    assert model.write(request, beats) == OKAY
    assert model.entry(1).mapped


def test_partial_write_merges_old_line():
    model = model_with()
    rng = random.Random(4)
    data = random_line(rng)
    model.write_line(line_addr(0, 1), data)
    model.write(Burst(line_addr(0, 1) + 33, 0, 0), [(0xAB << 8, 1 << 1)])
    expected = bytearray(data)
    expected[33] = 0xAB
    assert model.line(line_addr(0, 1)) == bytes(expected)


# FAULTS
def test_repack_read_error_keeps_page():
    model = model_with()
    model.write_line(line_addr(0, 0), rep8(7))
    rng = random.Random(5)
    for line in range(1, 8):
        model.write_line(line_addr(0, line), rep8(line))
    before = model.entry(0).copy()
    model.faults.add(("repack_read", 0, None))
    assert model.write_line(line_addr(0, 20), random_line(rng)) == SLVERR
    assert model.errors[0].kind == "REPACK_READ"
    assert model.entry(0) == before
    assert model.line(line_addr(0, 20)) == bytes(64)
    assert model.free_count(0) == 7


def test_data_write_error_leaves_line_undefined():
    model = model_with()
    model.write_line(line_addr(0, 0), rep8(7))
    model.faults.add(("data_write", 0, 0))
    assert model.write_line(line_addr(0, 0), rep8(8)) == SLVERR
    assert model.read(Burst(line_addr(0, 0), 1)) == [(None, OKAY)] * 2
    assert model.write_line(line_addr(0, 0), rep8(9)) == OKAY
    assert model.read(Burst(line_addr(0, 0), 0))[0][0] == int.from_bytes(rep8(9)[:32], "little")


def test_merge_read_error_not_applied():
    model = model_with()
    model.write_line(line_addr(0, 0), rep8(7))
    model.faults.add(("data_read", 0, 0))
    assert model.write(Burst(line_addr(0, 0), 0, 0), [(0xFF, 1)]) == SLVERR
    assert model.line(line_addr(0, 0)) == rep8(7)
    address = model.entry(0).address(0)
    assert model.errors[0].kind == "DATA_READ" and model.errors[0].addresses == (address, address + 1)
    assert model.register_read(OFFSET["ERR_INFO"]).matches(ERR_VALID | 1)


def test_md_fill_error_on_read():
    model = model_with()
    model.faults.add(("md_fill", 5))
    assert model.read(Burst(line_addr(5, 0), 1)) == [(None, SLVERR)] * 2
    assert model.errors[0].addresses == (MD_BASE + 5 * 64, MD_BASE + 5 * 64 + 1)
    assert model.read(Burst(line_addr(5, 0), 1)) == [(0, OKAY)] * 2


# REGISTERS
def test_access_rules():
    model = model_with()
    assert model.register_write(OFFSET["PAGE_COUNT"], 5)
    assert model.page_count == 16
    assert model.register_write(0x11C, 0)
    assert model.register_write(0x001, 0)
    assert not model.register_write(OFFSET["IRQ_ENABLE"], 0xFF)
    assert model.irq_enable == 0x3F
    model.register_write(OFFSET["CTRL"], 0)
    assert not model.register_write(OFFSET["PAGE_COUNT"], 5)
    assert not model.register_write(OFFSET["CMD"], CMD_FORMAT)
    assert model.register_write(OFFSET["CMD"], CMD_FORMAT)
    assert model.register_write(OFFSET["PAGE_COUNT"], 6)
    assert model.register_read(OFFSET["PAGE_COUNT"]).value == 5


def test_push_refused():
    model = model_with(counts=(0, 2, 0, 0))
    model.fl_cap[1] = 3
    assert model.push(1, 1 << 31)
    assert model.push(1, 3)
    assert not model.push(1, 4)
    assert model.push(1, 6)
    assert [error.kind for error in model.errors] == ["PUSH_REFUSED"] * 3
    info = model.register_read(OFFSET["ERR_INFO"])
    assert info.matches(ERR_VALID | ERR_OVERFLOW | 8)
    model.register_write(OFFSET["ERR_INFO"], ERR_VALID)
    assert model.register_read(OFFSET["ERR_INFO"]).matches(0)


def test_old_block_dropped_on_full_list():
    model = model_with(counts=(2, 2, 0, 0))
    model.fl_cap[0] = 2
    for page in (0, 1):
        model.write_line(line_addr(page, 0), rep8(page + 1))
    model.push(0, blocks(0, 4)[2])
    model.push(0, blocks(0, 4)[3])
    old = model.entry(0).block
    for line in range(1, 10):
        model.write_line(line_addr(0, line), bytes(range(64)))
    assert model.entry(0).cls == 1
    assert model.free_count(0) == 2 and old not in model.free[0]
    assert model.dropped == [(0, old)]
    assert model.errors[0].kind == "PUSH_REFUSED" and model.errors[0].addresses == (old, old + 1)


def test_lost_numbers_taken_back_from_a_page():
    model = model_with(counts=(6, 0, 0, 0))
    model.write_line(line_addr(0, 0), rep8(1))
    given = model.entry(0).block
    lost = [given] + model.free[0][-2:]
    model.lose_numbers(0, lost)
    assert model.free_count(0) == 2
    assert model.entry(0).block not in lost and model.entry(0).block not in model.free[0]
    assert model.errors[0].kind == "FREE_LIST"


def test_low_water_is_set_below_mark():
    model = model_with(counts=(20, 0, 0, 0))
    model.register_write(class_register("FL_LOW_WATER", 0), 20)
    assert not model.irq_status & low_water_bit(0)
    assert model.irq_may & low_water_bit(0)
    model.write_line(line_addr(0, 0), rep8(1))
    assert model.irq_status & low_water_bit(0)
    model.register_write(OFFSET["IRQ_STATUS"], low_water_bit(0))
    assert model.irq_status & low_water_bit(0)
    model.push(0, blocks(0, 21)[20])
    model.register_write(OFFSET["IRQ_STATUS"], low_water_bit(0))
    assert not model.irq_status & low_water_bit(0)


def test_format_unmaps_and_keeps_free_lists():
    model = model_with()
    model.write_line(line_addr(0, 0), rep8(1))
    model.register_write(OFFSET["CTRL"], 0)
    model.register_write(OFFSET["CMD"], CMD_FORMAT)
    assert not model.entry(0).mapped and model.cnt_mapped == [0] * 4
    assert model.free_count(0) == 7
    assert model.line(line_addr(0, 0)) == bytes(64)


# IMAGE CHECKER
def random_traffic(model, rng, writes, pages):
    for _ in range(writes):
        page = rng.randrange(pages)
        line = rng.randrange(64)
        kind = rng.randrange(5)
        data = [bytes(64), rep8(rng.getrandbits(64)), small_integer_line(rng), random_line(rng),
                rep8(rng.getrandbits(8))][kind]
        model.write_line(line_addr(page, line), data)


def test_image_of_random_traffic_checks_clean():
    model = model_with(pages=8, counts=(16, 16, 16, 16))
    rng = random.Random(6)
    random_traffic(model, rng, 1500, 8)
    memory, counts = image_of(model)
    assert check_image(model, memory.read, counts, [0] * 4, universe((16, 16, 16, 16))) == []
    assert model.cnt_repacks > 8 and model.cnt_inflations > 8
    for entry in model.pages.values():
        assert layout_problems(entry, "page") == []


def test_image_checker_accepts_other_block_choice():
    model = model_with(pages=4)
    rng = random.Random(7)
    random_traffic(model, rng, 200, 4)
    memory, counts = image_of(model)
    # Swap the block of one page with a free block of its class, as another choice would leave it
    page, entry = next((page, entry.copy()) for page, entry in model.pages.items() if entry.mapped)
    spare = model.free[entry.cls][0]
    other = model.pages[page].copy()
    other.block = spare
    memory.write(MD_BASE + 64 * page, other.to_bytes())
    for line in range(64):
        if other.stored[line]:
            memory.write(other.address(line), memory.read(entry.address(line), 16 * other.stored[line]))
    memory.write(FL_BASE[entry.cls], entry.block.to_bytes(4, "little"))
    assert check_image(model, memory.read, counts, [0] * 4, universe()) == []
    model.bind_blocks(memory.read, counts)
    assert model.entry(page).block == spare and model.free[entry.cls][0] == entry.block


def test_image_checker_finds_faults():
    model = model_with(pages=4)
    rng = random.Random(8)
    for line in range(20):
        model.write_line(line_addr(0, line), small_integer_line(rng))
    model.write_line(line_addr(1, 0), rep8(3))
    entry = model.entry(0)

    memory, counts = image_of(model)
    memory.write(entry.address(5) + 3, bytes([memory.read(entry.address(5) + 3, 1)[0] ^ 1]))
    assert any("line 5" in problem for problem in check_image(model, memory.read, counts, [0] * 4))

    memory, counts = image_of(model)
    memory.write(FL_BASE[entry.cls], entry.block.to_bytes(4, "little"))
    assert any("also held" in problem for problem in check_image(model, memory.read, counts, [0] * 4))

    memory, counts = image_of(model)
    assert any("FL_CACHED" in problem for problem in check_image(model, memory.read, counts, [1, 0, 0, 0]))

    memory, counts = image_of(model)
    bad = entry.copy()
    bad.stored[2] = 1
    memory.write(MD_BASE, bad.to_bytes())
    assert any("page 0" in problem for problem in check_image(model, memory.read, counts, [0] * 4))

    memory, counts = image_of(model)
    memory.write(MD_BASE + 64 * 3 + 63, b"\x80")
    assert any("page 3" in problem for problem in check_image(model, memory.read, counts, [0] * 4))

    memory, counts = image_of(model)
    assert any("never given" in problem for problem in check_image(model, memory.read, counts, [0] * 4, set()))


def test_layout_problems_find_overlap():
    entry = Entry(True, 0, 0, [4] * 7 + [0] * 57, [4] * 7 + [0] * 57)
    entry.inflation[0] = 10
    assert layout_problems(entry, "page") == []
    entry.inflation[1] = 11
    assert any("overlaps" in problem for problem in layout_problems(entry, "page"))
    entry = Entry(True, 0, 0, [0] * 64, [0] * 64)
    entry.inflation[1] = 3
    assert any("order" in problem for problem in layout_problems(entry, "page"))


def test_load_image_round_trip():
    model = model_with(pages=8)
    rng = random.Random(9)
    random_traffic(model, rng, 400, 8)
    memory, counts = image_of(model)
    other = MccModel()
    other.configure(MD_BASE, 8, FL_BASE, [64] * 4, [[] for _ in range(4)])
    other.load_image(memory.read, counts)
    for page in range(8):
        for line in range(64):
            assert other.line(line_addr(page, line)) == model.line(line_addr(page, line))
        assert other.entry(page).layout() == model.entry(page).layout()
    assert [other.free_count(cls) for cls in range(4)] == counts


def test_payload_matches_compression_module():
    model = model_with()
    rng = random.Random(10)
    data = small_integer_line(rng)
    model.write_line(line_addr(0, 0), data)
    assert model.payloads[line_addr(0, 0)] == compress(data)
    assert class_bytes(3) == 4096


def test_free_placement_order_is_accepted():
    rng = random.Random(12)
    writes = [(line_addr(0, line), random_line(rng) if line % 3 else small_integer_line(rng)) for line in range(24)]
    ours = model_with(pages=2)
    for addr, data in writes:
        ours.write_line(addr, data)
    theirs = model_with(pages=2)
    shuffled = list(writes)
    rng.shuffle(shuffled)
    for addr, data in shuffled:
        theirs.write_line(addr, data)
    memory, counts = image_of(theirs)
    assert check_image(ours, memory.read, counts, [0] * 4, universe()) != [] or \
        ours.entry(0).layout() == theirs.entry(0).layout()
    ours.mark_loose(0)
    assert check_image(ours, memory.read, counts, [0] * 4, universe()) == []
    ours.bind_blocks(memory.read, counts)
    assert ours.entry(0) == theirs.entry(0) and not ours.loose_pages
    assert ours.cnt_mapped == theirs.cnt_mapped

    # Sizes stay exact under a free order
    bad = theirs.entry(0).copy()
    bad.stored[1] ^= 1
    memory.write(MD_BASE, bad.to_bytes())
    ours.mark_loose(0)
    assert any("page 0" in problem for problem in check_image(ours, memory.read, counts, [0] * 4, universe()))
