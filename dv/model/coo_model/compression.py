"""Line compression and decompression, bit-exact to the specification."""

LINE_BYTES = 64
LINE_BITS = 8 * LINE_BYTES
SEGMENT_BITS = 128
RAW_SIZE = 4
ELEMENT_BYTES = 8

# name: (size, header, base bytes k, code bytes d)
BASE_DELTA = {
    "B8D1": (2, 0, 8, 1),
    "B8D2": (2, 1, 8, 2),
    "B4D1": (2, 2, 4, 1),
    "B8D4": (3, 3, 8, 4),
    "B4D2": (3, 4, 4, 2),
    "B2D1": (3, 5, 2, 1),
}

# Selection order, smallest first
ORDER = ("ZERO", "REP8", "B8D1", "B8D2", "B4D1", "B8D4", "B4D2", "B2D1", "RAW")

SIZE = {"ZERO": 0, "REP8": 1, "RAW": RAW_SIZE}
SIZE.update({name: fields[0] for name, fields in BASE_DELTA.items()})

BY_HEADER = {fields[1]: name for name, fields in BASE_DELTA.items()}


# HELPERS
def _mask(bits):
    return (1 << bits) - 1


def _signed(value, bits):
    value &= _mask(bits)
    return value - (1 << bits) if value >> (bits - 1) else value


def _elements(value, width_bytes):
    bits = 8 * width_bytes
    return [(value >> (bits * i)) & _mask(bits) for i in range(LINE_BYTES // width_bytes)]


def _check_line(line):
    if len(line) != LINE_BYTES:
        raise ValueError(f"a line is {LINE_BYTES} bytes, got {len(line)}")
    return int.from_bytes(bytes(line), "little")


def field_layout(name):
    """Bit positions (mask, base, first code, last used bit) of a base-delta payload."""
    _, _, k, d = BASE_DELTA[name]
    n = LINE_BYTES // k
    mask_low = 3
    base_low = mask_low + n
    code_low = base_low + 8 * k
    return mask_low, base_low, code_low, code_low + 8 * d * n - 1


# ENCODERS
def _encode_base_delta(value, name):
    """Payload of one base-delta encoding, or None when it does not apply."""
    _, header, k, d = BASE_DELTA[name]
    element_bits = 8 * k
    code_bits = 8 * d
    low = -(1 << (code_bits - 1))
    high = (1 << (code_bits - 1)) - 1
    elements = _elements(value, k)
    base = elements[0]
    mask_low, base_low, code_low, _ = field_layout(name)

    mask = 0
    codes = 0
    for i, element in enumerate(elements):
        if low <= _signed(element, element_bits) <= high:
            code = element & _mask(code_bits)
        else:
            difference = (element - base) & _mask(element_bits)
            if not low <= _signed(difference, element_bits) <= high:
                return None
            code = difference & _mask(code_bits)
            mask |= 1 << i
        codes |= code << (code_bits * i)

    return header | (mask << mask_low) | (base << base_low) | (codes << code_low)


def encode(line, enabled=True):
    """Chosen encoding of a line as (name, size, payload)."""
    value = _check_line(line)
    if not enabled:
        return "RAW", RAW_SIZE, value
    if value == 0:
        return "ZERO", 0, 0
    words = _elements(value, ELEMENT_BYTES)
    if all(word == words[0] for word in words):
        return "REP8", 1, words[0]
    for name in ORDER[2:-1]:
        payload = _encode_base_delta(value, name)
        if payload is not None:
            return name, SIZE[name], payload
    return "RAW", RAW_SIZE, value


def compress(line: bytes, enabled: bool = True) -> tuple[int, int]:
    """Size in segments and payload (size*128 bits, 0 when the size is 0) of a line."""
    _, size, payload = encode(line, enabled)
    return size, payload


def encoding_name(line, enabled=True):
    return encode(line, enabled)[0]


# DECODER
def decompress(size: int, payload: int) -> bytes:
    """The 64-byte line stored as a payload of the given size."""
    if size not in range(RAW_SIZE + 1):
        raise ValueError(f"size must be 0 to {RAW_SIZE}, got {size}")
    if payload < 0 or payload >> (size * SEGMENT_BITS):
        raise ValueError(f"payload wider than {size} segments")

    if size == 0:
        value = 0
    elif size == 1:
        word = payload & _mask(64)
        value = sum(word << (64 * i) for i in range(LINE_BYTES // ELEMENT_BYTES))
    elif size == RAW_SIZE:
        value = payload
    else:
        header = payload & 0b111
        name = BY_HEADER.get(header)
        if name is None or SIZE[name] != size:
            raise ValueError(f"header {header} is not a size-{size} encoding")
        _, _, k, d = BASE_DELTA[name]
        n = LINE_BYTES // k
        element_bits = 8 * k
        code_bits = 8 * d
        mask_low, base_low, code_low, _ = field_layout(name)
        mask = (payload >> mask_low) & _mask(n)
        base = (payload >> base_low) & _mask(element_bits)
        value = 0
        for i in range(n):
            code = _signed(payload >> (code_low + code_bits * i), code_bits)
            element = code + (base if mask >> i & 1 else 0)
            value |= (element & _mask(element_bits)) << (element_bits * i)

    return value.to_bytes(LINE_BYTES, "little")


def line_class(size):
    """Latency class of a stored line: 'raw' or 'compressed'."""
    if size not in range(RAW_SIZE + 1):
        raise ValueError(f"size must be 0 to {RAW_SIZE}, got {size}")
    return "raw" if size == RAW_SIZE else "compressed"
