import random

import pytest

from coo_model.compression import compress, decompress, encoding_name, field_layout, line_class


def words(values, width=8):
    return b"".join((value & ((1 << (8 * width)) - 1)).to_bytes(width, "little") for value in values)


# Field positions copied from the table of the specification, not derived from n, k and d.
FIELDS = {
    "B8D1": (3, 11, 75, 138),
    "B8D2": (3, 11, 75, 202),
    "B4D1": (3, 19, 51, 178),
    "B8D4": (3, 11, 75, 330),
    "B4D2": (3, 19, 51, 306),
    "B2D1": (3, 35, 51, 306),
}


@pytest.mark.parametrize("name", sorted(FIELDS))
def test_field_table(name):
    assert field_layout(name) == FIELDS[name]


# SPECIAL LINES
def test_zero_line():
    assert compress(bytes(64)) == (0, 0)
    assert decompress(0, 0) == bytes(64)


def test_zero_line_disabled_is_raw():
    assert compress(bytes(64), enabled=False) == (4, 0)


def test_rep8():
    line = words([0x0123456789ABCDEF] * 8)
    assert compress(line) == (1, 0x0123456789ABCDEF)
    assert decompress(1, 0x0123456789ABCDEF) == line


def test_raw():
    line = bytes(range(0x80, 0xC0))
    assert encoding_name(line) == "RAW"
    assert compress(line) == (4, int.from_bytes(line, "little"))


def test_disabled_always_raw():
    line = words([1] * 8)
    assert compress(line, enabled=False) == (4, int.from_bytes(line, "little"))


# BASE-DELTA, WORKED BY HAND
def test_b8d1_mixed_mask():
    base = 0x00007F0000001000
    elements = [base, base + 8, 3, -128, base + 0x7F, base - 0x80, 0, 0x7F]
    mask = 0b00110011
    codes = 0x7F00807F80030800  # bytes 00 08 03 80 7f 80 00 7f
    expected = 0 | mask << 3 | base << 11 | codes << 75
    assert compress(words(elements)) == (2, expected)
    assert decompress(2, expected) == words(elements)


def test_immediate_preferred_over_delta():
    # Every element fits as an immediate, and as a delta from 5 too.
    elements = [5, 6, 7, 8, 9, 10, 11, 12]
    size, payload = compress(words(elements))
    assert size == 2
    assert payload & 7 == 0
    assert (payload >> 3) & 0xFF == 0
    assert (payload >> 11) & ((1 << 64) - 1) == 5
    assert (payload >> 75) & ((1 << 64) - 1) == 0x0C0B0A0908070605


def test_delta_wraps_modulo():
    base = 0x7FFFFFFFFFFFFFFF
    elements = [base, 0x8000000000000005, base - 1, base, base, base, base, 0]
    size, payload = compress(words(elements))
    assert (size, payload & 7) == (2, 0)
    codes = (payload >> 75) & ((1 << 64) - 1)
    assert codes.to_bytes(8, "little") == bytes([0x00, 0x06, 0xFF, 0, 0, 0, 0, 0])
    assert (payload >> 3) & 0xFF == 0b01111111
    assert decompress(size, payload) == words(elements)


def test_b8d2():
    base = 0x00007F0000400000
    elements = [base + 200 * i for i in range(8)]
    size, payload = compress(words(elements))
    assert (size, payload & 7) == (2, 1)
    codes = sum((200 * i) << (16 * i) for i in range(8))
    assert payload == 1 | 0xFF << 3 | base << 11 | codes << 75


def test_b4d1():
    values = [0x20001000, 0x20001004, 1, 2] * 4
    values = [v + 0x10 * (i // 4) if v > 0x100 else v for i, v in enumerate(values)]
    line = words(values, 4)
    size, payload = compress(line)
    assert (size, payload & 7) == (2, 2)
    mask = sum(1 << i for i, v in enumerate(values) if v > 0x100)
    codes = sum(((v - values[0]) if v > 0x100 else v) << (8 * i) for i, v in enumerate(values))
    assert payload == 2 | mask << 3 | values[0] << 19 | codes << 51
    assert decompress(size, payload) == line


def test_b8d4():
    elements = [0x100000000 + 0x10000 * i for i in range(8)]
    size, payload = compress(words(elements))
    assert (size, payload & 7) == (3, 3)
    codes = sum((0x10000 * i) << (32 * i) for i in range(8))
    assert payload == 3 | 0xFF << 3 | elements[0] << 11 | codes << 75
    assert payload >> 331 == 0


def test_b4d2():
    values = [0x40000000 + 0x800 * i for i in range(16)]
    size, payload = compress(words(values, 4))
    assert (size, payload & 7) == (3, 4)
    codes = sum((0x800 * i) << (16 * i) for i in range(16))
    assert payload == 4 | 0xFFFF << 3 | values[0] << 19 | codes << 51


def test_b2d1():
    values = [0x5000 + i for i in range(32)]
    size, payload = compress(words(values, 2))
    assert (size, payload & 7) == (3, 5)
    codes = sum(i << (8 * i) for i in range(32))
    assert payload == 5 | 0xFFFFFFFF << 3 | 0x5000 << 35 | codes << 51
    assert decompress(size, payload) == words(values, 2)


# DECODER EDGES
def test_decompress_rejects_bad_input():
    with pytest.raises(ValueError):
        decompress(5, 0)
    with pytest.raises(ValueError):
        decompress(1, 1 << 128)
    with pytest.raises(ValueError):
        decompress(2, 3)  # B8D4 header in a two-segment payload
    with pytest.raises(ValueError):
        decompress(3, 6)


def test_line_class():
    assert line_class(4) == "raw"
    assert [line_class(size) for size in range(4)] == ["compressed"] * 4
    with pytest.raises(ValueError):
        line_class(7)


# RANDOM ROUND TRIP
def random_line(rng):
    kind = rng.randrange(6)
    if kind == 0:
        return bytes(64)
    if kind == 1:
        return words([rng.getrandbits(64)] * 8)
    if kind == 2:
        width = rng.choice([2, 4, 8])
        spread = rng.choice([0x7F, 0x7FFF, 0x7FFFFFFF])
        base = rng.getrandbits(8 * width)
        return words([base + rng.randint(-spread, spread) if rng.random() < 0.7 else rng.randint(-100, 100)
                      for _ in range(64 // width)], width)
    if kind == 3:
        return words([rng.randint(-40000, 40000) for _ in range(8)])
    if kind == 4:
        line = bytearray(64)
        line[rng.randrange(64)] = rng.getrandbits(8)
        return bytes(line)
    return bytes(rng.getrandbits(8) for _ in range(64))


def test_round_trip_random():
    rng = random.Random(11)
    seen = set()
    for _ in range(20000):
        line = random_line(rng)
        name = encoding_name(line)
        seen.add(name)
        size, payload = compress(line)
        assert payload >> (128 * size) == 0
        if name in FIELDS:
            assert payload >> (FIELDS[name][3] + 1) == 0
        assert decompress(size, payload) == line
    assert seen == {"ZERO", "REP8", "B8D1", "B8D2", "B4D1", "B8D4", "B4D2", "B2D1", "RAW"}
