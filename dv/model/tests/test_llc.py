import pytest

from coo_model import (DECERR, FIXED, INCR, OKAY, RESERVED, SLVERR, WRAP, Burst, FailingWritebackLine, LlcModel,
                       Scoreboard, Transaction, supported)
from coo_model.axi import lane_strobes
from coo_model.llc import NotModeled, full_line_write

LINE = 0x12_3456_7800
FULL = (1 << 32) - 1


def pattern(seed):
    return bytes((seed * 7 + i) & 0xFF for i in range(64))


def half(data, index):
    return int.from_bytes(data[32 * index:32 * index + 32], "little")


# BURST RULES
@pytest.mark.parametrize("request_, expected", [
    (Burst(LINE, 1, 5, INCR), True),
    (Burst(LINE + 0x08, 1, 5, INCR), True),
    (Burst(LINE + 0x20, 1, 5, INCR), False),  # crosses the line
    (Burst(LINE + 0x20, 1, 5, WRAP), True),
    (Burst(LINE + 0x10, 1, 5, WRAP), False),
    (Burst(LINE + 0x28, 0, 5, INCR), True),
    (Burst(LINE, 0, 5, FIXED), False),
    (Burst(LINE, 1, 5, RESERVED), False),
    (Burst(LINE, 3, 5, INCR), False),
    (Burst(LINE, 255, 5, INCR), False),
    (Burst(LINE + 0x33, 0, 0, INCR), True),
    (Burst(LINE + 0x34, 0, 2, WRAP), True),
    (Burst(LINE + 0x34, 0, 2, FIXED), False),
    (Burst(LINE + 0x34, 1, 2, INCR), False),
])
def test_supported(request_, expected):
    assert supported(request_) == expected


def test_lane_strobes():
    assert lane_strobes(Burst(LINE + 0x08, 1, 5, INCR), 0) == FULL & ~0xFF
    assert lane_strobes(Burst(LINE + 0x08, 1, 5, INCR), 1) == FULL
    assert lane_strobes(Burst(LINE + 0x36, 0, 2, INCR), 0) == 0x3 << 22
    assert lane_strobes(Burst(LINE + 0x21, 0, 0, INCR), 0) == 0x2


# READS
def test_read_halves_and_wrap_order():
    model = LlcModel()
    data = pattern(3)
    model.preload(LINE, data)
    assert model.read(Burst(LINE, 1)) == [(half(data, 0), OKAY), (half(data, 1), OKAY)]
    assert model.read(Burst(LINE + 0x20, 1, 5, WRAP)) == [(half(data, 1), OKAY), (half(data, 0), OKAY)]
    assert model.read(Burst(LINE + 0x3C, 0, 2, INCR)) == [(half(data, 1), OKAY)]


def test_unsupported_read_is_zero_slverr():
    model = LlcModel()
    model.preload(LINE, pattern(1))
    assert model.read(Burst(LINE, 3, 5, INCR)) == [(0, SLVERR)] * 4


# WRITES
def test_partial_write_merges():
    model = LlcModel()
    data = pattern(5)
    model.preload(LINE, data)
    new = int.from_bytes(bytes([0xAA] * 32), "little")
    assert model.write(Burst(LINE + 0x24, 0, 2, INCR), [(new, 0xF0)]) == OKAY
    expected = bytearray(data)
    expected[0x24:0x28] = b"\xaa" * 4
    assert model.line(LINE) == bytes(expected)


def test_unsupported_write_discarded():
    model = LlcModel()
    model.preload(LINE, pattern(5))
    assert model.write(Burst(LINE, 0, 5, FIXED), [(0, FULL)]) == SLVERR
    assert model.line(LINE) == pattern(5)


def test_full_line_write_detection():
    assert full_line_write(Burst(LINE, 1), [FULL, FULL])
    assert full_line_write(Burst(LINE + 0x20, 1, 5, WRAP), [FULL, FULL])
    assert not full_line_write(Burst(LINE, 1), [FULL, FULL >> 1])
    assert not full_line_write(Burst(LINE, 0), [FULL])


def test_read_after_write_sees_write_before_data():
    model = LlcModel()
    model.write(Burst(LINE, 1), [(1, FULL), (2, FULL)])
    assert model.read(Burst(LINE, 1)) == [(1, OKAY), (2, OKAY)]


def test_fill_error_lines():
    model = LlcModel(fill_fails=lambda line: line >= 1 << 30)
    far = 1 << 31
    assert model.read(Burst(far, 1)) == [(None, SLVERR)] * 2
    assert model.write(Burst(far, 0), [(5, 1)]) == SLVERR
    assert model.line(far) == bytes(64)
    with pytest.raises(NotModeled):
        model.write(Burst(far, 1), [(0, FULL), (0, FULL)])


def test_fill_error_response_per_line():
    model = LlcModel(fill_fails=lambda line: line >= 1 << 30,
                     fill_error_resp=lambda line: DECERR if line & 1 << 29 else SLVERR)
    assert model.read(Burst(1 << 30 | 1 << 29, 0)) == [(None, DECERR)]
    assert model.read(Burst(1 << 30, 1, 5, WRAP)) == [(None, SLVERR)] * 2
    # A partial write waiting for a failing fill always gets SLVERR.
    assert model.write(Burst(1 << 30 | 1 << 29, 0), [(5, 1)]) == SLVERR


def test_failing_writeback_line_suffixes():
    line = FailingWritebackLine(LINE, pattern(1))
    line.write(Burst(LINE, 0), [(0xAA, 0x1)])
    line.write(Burst(LINE + 0x20, 0), [(0xBB, 0x1)])
    line.write(Burst(LINE, 3, 5, INCR), [(0, 0)] * 4)  # unsupported, discarded
    assert len(line.writes) == 2
    kept = pattern(1)[:32] + bytes([0xBB]) + pattern(1)[33:]
    request = Burst(LINE, 1)
    both = [half(bytes([0xAA]) + kept[1:], 0), half(kept, 1)]
    assert line.read_matches(request, both, 2, lost=False) == 0
    # Losing the first write only is possible after a failed write-back, never without one.
    only_second = [half(kept, 0), half(kept, 1)]
    assert line.read_matches(request, only_second, 2, lost=False) is None
    assert line.read_matches(request, only_second, 2, lost=True) == 1
    assert line.read_matches(request, [half(pattern(1), 0), half(pattern(1), 1)], 2, lost=True) == 2
    # The first write without the second is never a suffix.
    first_only = bytes([0xAA]) + pattern(1)[1:]
    assert line.read_matches(request, [half(first_only, 0), half(first_only, 1)], 2, lost=True) is None
    assert line.read_matches(request, [half(pattern(1), 0), half(pattern(1), 1)], 0, lost=False) == 0


def test_hit_class_follows_compression():
    model = LlcModel(compression=False)
    assert model.hit_class(LINE) == "raw"
    model.compression = True
    assert model.hit_class(LINE) == "compressed"


def test_compression_on_after_reset():
    model = LlcModel()
    model.preload(LINE, bytes(64))
    assert model.stored_size(LINE) == 0 and model.hit_class(LINE) == "compressed"


def test_encoding_follows_comp_en_of_last_store():
    model = LlcModel()
    small = (5).to_bytes(8, "little") * 8
    model.preload(LINE, small)
    model.read(Burst(LINE, 1))
    model.compression = False
    assert model.stored_size(LINE) == 1  # stored compressed before the change
    model.write(Burst(LINE, 0), [(7, 0xFF)])
    assert model.stored_size(LINE) == 4
    model.compression = True
    model.read(Burst(LINE, 1))
    assert model.stored_size(LINE) == 4  # a hit does not store the line again
    model.forget_residency([LINE])
    model.read(Burst(LINE, 1))
    assert model.hit_class(LINE) == "compressed"


def test_lost_writeback():
    model = LlcModel()
    model.write(Burst(LINE, 1), [(1, FULL), (2, FULL)])
    model.lose(LINE, pattern(2))
    assert model.line(LINE) == pattern(2)


# SCOREBOARD
def read_transaction(identifier, beats):
    transaction = Transaction("read", identifier, Burst(LINE, len(beats) - 1))
    transaction.expected = beats
    transaction.handshake_cycle = 0
    return transaction


def test_scoreboard_same_id_order():
    board = Scoreboard()
    first = read_transaction(1, [(10, OKAY)])
    second = read_transaction(1, [(20, OKAY)])
    board.expect_read(first)
    board.expect_read(second)
    board.read_beat(1, 20, OKAY, 1, 5, 5)
    assert board.errors  # the second burst's data came first


def test_scoreboard_interleave_and_latency():
    board = Scoreboard()
    board.expect_read(read_transaction(1, [(1, OKAY), (2, OKAY)]))
    other = read_transaction(2, [(3, OKAY)])
    board.expect_read(other)
    board.read_beat(1, 1, OKAY, 0, 4, 3)
    board.read_beat(2, 3, OKAY, 1, 5, 5)
    assert "inside the burst" in board.errors[0]
    board.errors.clear()
    done = board.read_beat(1, 2, OKAY, 1, 6, 6)
    assert done is not None and done.latency == 3 and not board.errors


def test_scoreboard_b_after_last_w():
    board = Scoreboard()
    write = Transaction("write", 4, Burst(LINE, 1), expected_resp=OKAY)
    write.last_w_cycle = 9
    board.expect_write(write)
    board.write_response(4, OKAY, 9)
    assert board.errors


def test_scoreboard_survives_missing_rlast():
    board = Scoreboard()
    board.expect_read(read_transaction(3, [(1, OKAY)]))
    board.read_beat(3, 1, OKAY, 0, 1, 1)
    board.read_beat(3, 1, OKAY, 1, 2, 2)
    assert any("RLAST" in error for error in board.errors)
    assert any("no read outstanding" in error for error in board.errors)
