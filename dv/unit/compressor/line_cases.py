"""Line stimulus for the compressor and decompressor testbenches.

The generators only shape lines towards an encoding class. Which encoding a
line takes, and its payload, always comes from the reference model.
"""

import random

LINE_BYTES = 64
WORD_BYTES = 8

# name: (base bytes k, code bytes d), in priority order
BASE_DELTA = {
    "B8D1": (8, 1),
    "B8D2": (8, 2),
    "B4D1": (4, 1),
    "B8D4": (8, 4),
    "B4D2": (4, 2),
    "B2D1": (2, 1),
}


# ELEMENT HELPERS
def from_elements(elements, width):
    bits = 8 * width
    value = 0
    for i, element in enumerate(elements):
        value |= (element & ((1 << bits) - 1)) << (bits * i)
    return value.to_bytes(LINE_BYTES, "little")


def to_elements(line, width):
    value = int.from_bytes(line, "little")
    bits = 8 * width
    return [(value >> (bits * i)) & ((1 << bits) - 1) for i in range(LINE_BYTES // width)]


def code_limits(code_bytes):
    bits = 8 * code_bytes
    return -(1 << (bits - 1)), (1 << (bits - 1)) - 1


def wide_base(rng, width, code_bytes):
    """A base that never fits as an immediate, so its neighbours take deltas."""
    bits = 8 * width
    low, high = code_limits(code_bytes)
    while True:
        value = rng.getrandbits(bits)
        signed = value - (1 << bits) if value >> (bits - 1) else value
        if signed < 2 * low or signed > 2 * high:
            return value


# BASE-DELTA EDGES
def immediate_edges(rng, width, code_bytes):
    """Immediates at and one step inside both limits, among random ones."""
    low, high = code_limits(code_bytes)
    edges = [low, high, low + 1, high - 1, 0, -1]
    count = LINE_BYTES // width
    return from_elements([rng.choice(edges) if rng.random() < 0.5 else rng.randint(low, high) for _ in range(count)], width)


def immediate_outside(rng, width, code_bytes, above):
    """One immediate just outside a limit, with a base too far away to save it."""
    low, high = code_limits(code_bytes)
    count = LINE_BYTES // width
    elements = [rng.randint(low, high) for _ in range(count)]
    elements[0] = wide_base(rng, width, code_bytes)
    elements[1 + rng.randrange(count - 1)] = high + 1 if above else low - 1
    return from_elements(elements, width)


def delta_edges(rng, width, code_bytes, base=None):
    """Deltas at and one step inside both limits from a wide base."""
    low, high = code_limits(code_bytes)
    base = wide_base(rng, width, code_bytes) if base is None else base
    pool = [low, high, low + 1, high - 1, 0, 1, -1]
    count = LINE_BYTES // width
    deltas = [0] + [pool[rng.randrange(len(pool))] for _ in range(count - 1)]
    return from_elements([base + delta for delta in deltas], width)


def delta_outside(rng, width, code_bytes, above):
    """One delta just outside a limit."""
    low, high = code_limits(code_bytes)
    base = wide_base(rng, width, code_bytes)
    count = LINE_BYTES // width
    deltas = [0] + [rng.randint(low, high) for _ in range(count - 1)]
    deltas[1 + rng.randrange(count - 1)] = high + 1 if above else low - 1
    return from_elements([base + delta for delta in deltas], width)


def mixed_mask(rng, width, code_bytes, mask):
    """Element i is an immediate where mask bit i is 0 and a delta where it is 1."""
    low, high = code_limits(code_bytes)
    base = wide_base(rng, width, code_bytes)
    count = LINE_BYTES // width
    elements = [base]
    for i in range(1, count):
        if mask >> i & 1:
            elements.append(base + rng.randint(low, high))
        else:
            elements.append(rng.randint(low, high))
    return from_elements(elements, width)


def special_bases(width, code_bytes):
    """Bases where deltas wrap or carry across the code boundary."""
    bits = 8 * width
    code_bits = 8 * code_bytes
    top = 1 << bits
    return [
        (1 << (bits - 1)) - 1,  # largest positive, positive deltas wrap
        1 << (bits - 1),  # most negative, negative deltas wrap
        top - (1 << code_bits),  # low code bits zero, negative deltas borrow
        (1 << code_bits) - 1 + (1 << (bits - 2)),  # low code bits ones, positive deltas carry
        (1 << (code_bits - 1)) + (1 << (bits - 2)),  # code sign set
        top - (1 << (code_bits - 1)) - 1 - (1 << (bits - 2)),
    ]


def base_delta_cases(rng):
    """Directed lines for every base-delta encoding and their edges."""
    cases = []
    for name, (width, code_bytes) in BASE_DELTA.items():
        count = LINE_BYTES // width
        for _ in range(4):
            cases.append((f"{name} immediates", immediate_edges(rng, width, code_bytes)))
            cases.append((f"{name} deltas", delta_edges(rng, width, code_bytes)))
        for above in (False, True):
            for _ in range(3):
                cases.append((f"{name} immediate outside", immediate_outside(rng, width, code_bytes, above)))
                cases.append((f"{name} delta outside", delta_outside(rng, width, code_bytes, above)))
        for base in special_bases(width, code_bytes):
            for _ in range(2):
                cases.append((f"{name} wrapping base", delta_edges(rng, width, code_bytes, base)))
        masks = [0, (1 << count) - 2, 0x5555_5555 & ((1 << count) - 1), 0xAAAA_AAAA & ((1 << count) - 1)]
        masks += [1 << (count - 1), rng.getrandbits(count), rng.getrandbits(count)]
        for mask in masks:
            cases.append((f"{name} mask {mask:#x}", mixed_mask(rng, width, code_bytes, mask)))
    return cases


# TIES AND NEAR MISSES
def tie_cases(rng):
    """Lines that more than one encoding of the same size could take."""
    cases = []
    for _ in range(4):
        # 8-byte elements near 2^32 with deltas over one byte: B8D2 and B4D1 both apply.
        low_words = [200] + [rng.randint(0, 72) for _ in range(7)]
        elements = []
        for word in low_words:
            elements += [word, 1]
        cases.append(("tie B8D2 B4D1", from_elements(elements, 4)))
        # Small 2-byte values: B8D1 applies where B4D1 and B2D1 also would.
        cases.append(("tie B8D1 B4D1", from_elements([rng.randint(-100, 100) for _ in range(8)], 8)))
        # Equal wide high halves over small low halves: B8D4 and B4D2 both apply, B8D2 does not.
        base = 0x1234_5678 + rng.getrandbits(8)
        high = base + rng.randint(-100, 100)
        elements = [base, high]
        for _ in range(7):
            elements += [rng.randint(128, 32767), high]
        cases.append(("tie B8D4 B4D2", from_elements(elements, 4)))
        elements = [rng.randint(-128, 127) for _ in range(32)]
        elements[0] = 0x7F00 + rng.getrandbits(4)
        cases.append(("B2D1 wide base", from_elements(elements, 2)))
    return cases


def near_miss(rng, line):
    """The line with one random bit flipped."""
    value = int.from_bytes(line, "little") ^ (1 << rng.randrange(8 * LINE_BYTES))
    return value.to_bytes(LINE_BYTES, "little")


def simple_cases(rng):
    cases = [("zero", bytes(LINE_BYTES))]
    cases.append(("zero but one bit", (1 << 511).to_bytes(LINE_BYTES, "little")))
    cases.append(("zero but low bit", (1).to_bytes(LINE_BYTES, "little")))
    cases.append(("all ones", bytes([0xFF]) * LINE_BYTES))
    for _ in range(6):
        word = rng.getrandbits(64) | 1 << 63
        cases.append(("rep8", from_elements([word] * 8, 8)))
        odd = [word] * 8
        odd[rng.randrange(8)] ^= 1 << rng.randrange(64)
        cases.append(("rep8 miss", from_elements(odd, 8)))
    cases.append(("rep8 small", from_elements([5] * 8, 8)))
    cases.append(("raw", rng.randbytes(LINE_BYTES)))
    return cases


# RANDOM LINES
def small_ints(rng):
    width = rng.choice([2, 4, 8])
    bits = rng.choice([4, 7, 8, 9, 15, 16, 17, 31, 32, 33])
    bits = min(bits, 8 * width)
    return from_elements([rng.randint(-(1 << (bits - 1)), (1 << (bits - 1)) - 1) for _ in range(LINE_BYTES // width)], width)


def pointers(rng):
    base = 0x7F00_0000_0000 + (rng.getrandbits(32) << 4)
    stride = rng.choice([8, 16, 64, 4096, 1 << 16, 1 << 24])
    elements = [base + stride * rng.randrange(-4, 12) for _ in range(8)]
    if rng.random() < 0.3:
        elements[rng.randrange(8)] = 0
    return from_elements(elements, 8)


def sparse(rng):
    value = 0
    for _ in range(rng.randrange(1, 5)):
        value |= rng.getrandbits(8) << (8 * rng.randrange(LINE_BYTES))
    return value.to_bytes(LINE_BYTES, "little")


def random_line(rng):
    kind = rng.randrange(9)
    if kind == 0:
        return rng.randbytes(LINE_BYTES)
    if kind == 1:
        return bytes(LINE_BYTES)
    if kind == 2:
        return from_elements([rng.getrandbits(64)] * 8, 8)
    if kind == 3:
        return pointers(rng)
    if kind == 4:
        return sparse(rng)
    if kind == 5:
        name = rng.choice(list(BASE_DELTA))
        width, code_bytes = BASE_DELTA[name]
        return mixed_mask(rng, width, code_bytes, rng.getrandbits(LINE_BYTES // width))
    if kind == 6:
        return near_miss(rng, small_ints(rng))
    return small_ints(rng)


def directed_cases(rng):
    cases = simple_cases(rng) + base_delta_cases(rng) + tie_cases(rng)
    cases += [("near miss", near_miss(rng, line)) for _, line in list(cases) if rng.random() < 0.3]
    return cases
