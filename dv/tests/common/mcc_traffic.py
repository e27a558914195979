from coo_model.axi import FULL_BEAT_SIZE, INCR, WRAP, Burst, lane_strobes
from coo_model.compression import compress

from traffic import pointer_line, random_line, small_integer_line

LINES = 64
PAGE_SHIFT = 12


def line_addr(page, line=0, offset=0):
    return page << PAGE_SHIFT | line << 6 | offset


def rep8_line(rng):
    word = rng.getrandbits(64) or 1
    return word.to_bytes(8, "little") * 8


def wide_delta_line(rng):
    base = rng.getrandbits(64)
    return b"".join(((base + rng.randint(-(1 << 30), 1 << 30)) % (1 << 64)).to_bytes(8, "little") for _ in range(8))


GENERATORS = {0: lambda rng: bytes(64), 1: rep8_line, 2: small_integer_line, 3: wide_delta_line, 4: random_line}


def line_of_size(rng, size, compression=True):
    """A line whose stored size is exactly size segments."""
    for _ in range(1000):
        data = GENERATORS[size](rng)
        if compress(data, compression)[0] == size:
            return data
    raise RuntimeError(f"no line of size {size} found")


def any_line(rng):
    """Lines of every size, larger ones less often, so pages grow through every class."""
    choice = rng.random()
    if choice < 0.15:
        return bytes(64)
    if choice < 0.40:
        return rep8_line(rng)
    if choice < 0.65:
        return small_integer_line(rng)
    if choice < 0.75:
        return pointer_line(rng)
    if choice < 0.85:
        return wide_delta_line(rng)
    return random_line(rng)


def read_shape(rng, line):
    """A supported read of the line: (addr, len, size, burst)."""
    choice = rng.randrange(6)
    if choice == 0:
        return line, 1, FULL_BEAT_SIZE, INCR
    if choice == 1:
        return line + 32 * rng.randrange(2), 1, FULL_BEAT_SIZE, WRAP
    if choice == 2:
        return line + rng.randrange(32), 1, FULL_BEAT_SIZE, INCR
    if choice == 3:
        return line + rng.randrange(64), 0, FULL_BEAT_SIZE, rng.choice((INCR, WRAP))
    size = rng.randrange(FULL_BEAT_SIZE)
    return line + rng.randrange(64) // (1 << size) * (1 << size), 0, size, rng.choice((INCR, WRAP))


def write_beats(rng, shape, density):
    addr, length, size, burst = shape
    request = Burst(addr, length, size, burst)
    beats = []
    for beat in range(length + 1):
        legal = lane_strobes(request, beat)
        if density >= 1:
            strobes = legal
        else:
            strobes = sum(1 << lane for lane in range(32) if legal >> lane & 1 and rng.random() < density)
        beats.append((rng.getrandbits(256), strobes))
    return beats


def full_beats(data):
    return [(int.from_bytes(data[32 * half:32 * half + 32], "little"), (1 << 32) - 1) for half in (0, 1)]


UNSUPPORTED = (
    (0, 0, 5, 0),  # FIXED
    (0, 0, 5, 3),  # reserved burst type
    (0, 2, 5, INCR),  # three beats
    (0, 3, 5, WRAP),  # four beats
    (32, 1, 5, INCR),  # crosses the line
    (16, 1, 5, WRAP),  # misaligned WRAP
    (0, 1, 4, INCR),  # narrow with two beats
    (0, 255, 5, INCR),  # 256 beats
)


def issue_random(env, rng, pages, identifiers, write_share=0.5, full_share=0.5, odd_share=0.0, out_of_range=None):
    """One random request: full-line or partial writes of lines of every size, reads of every shape."""
    page = rng.choice(pages)
    line = line_addr(page, rng.randrange(LINES))
    identifier = rng.choice(identifiers)
    if odd_share and rng.random() < odd_share:
        if out_of_range is not None and rng.random() < 0.5:
            line = line_addr(out_of_range + rng.randrange(4), rng.randrange(LINES))
            if rng.random() < 0.5:
                return env.read(line, identifier)
            return env.write_line(line, any_line(rng), identifier)
        offset, length, size, burst = rng.choice(UNSUPPORTED)
        if rng.random() < 0.5:
            return env.read(line + offset, identifier, length=length, size=size, burst=burst)
        beats = [(rng.getrandbits(256), (1 << 32) - 1) for _ in range(length + 1)]
        return env.write(line + offset, beats, identifier, length=length, size=size, burst=burst)
    if rng.random() < write_share:
        if rng.random() < full_share:
            return env.write_line(line, any_line(rng), identifier)
        shape = read_shape(rng, line)
        addr, length, size, burst = shape
        return env.write(addr, write_beats(rng, shape, 0.7), identifier, length=length, size=size, burst=burst)
    addr, length, size, burst = read_shape(rng, line)
    return env.read(addr, identifier, length=length, size=size, burst=burst)


async def run_random(env, rng, count, pages, identifiers, in_flight=24, **options):
    issued = []
    for _ in range(count):
        while len(env.upstream.pending) >= in_flight:
            await env.cycles(1)
        issued.append(issue_random(env, rng, pages, identifiers, **options))
        if rng.random() < 0.3:
            await env.cycles(rng.randrange(4))
    await env.wait(issued)
    return issued
