# =============================================================================
# test_frame.py : self-tests of the frame layout, pilots and preamble
# =============================================================================

import re
from pathlib import Path

import numpy as np

from ormoc import frame

REPO = Path(__file__).resolve().parents[3]
PREAMBLE_TABLE = REPO / "rtl" / "pkg" / "orm_preamble.svh"


def _msb_first(value, length):
    return [(value >> bit) & 1 for bit in range(length - 1, -1, -1)]


def test_geometry():
    assert frame.SF_SYM == 12352
    kind, segment, index = frame.layout()
    assert np.count_nonzero(kind == frame.KIND_PREAMBLE) == 64
    assert np.count_nonzero(kind == frame.KIND_DATA) == 128 * 93
    assert np.count_nonzero(kind == frame.KIND_PILOT) == 128 * 3
    assert np.all(segment[:64] == -1) and segment[-1] == 127
    pilot_index = index[kind == frame.KIND_PILOT]
    assert set(pilot_index.tolist()) == {93, 94, 95}
    assert kind[64 + 96 * 5 + 92] == frame.KIND_DATA
    assert kind[64 + 96 * 5 + 93] == frame.KIND_PILOT


def test_lfsr_starts_with_seed():
    bits = frame.lfsr_bits(15, 0x6000, 0x2A5B, 15)
    assert bits.tolist() == _msb_first(0x2A5B, 15)


def test_lfsr_default_is_maximal():
    period = (1 << 15) - 1
    bits = frame.lfsr_bits(15, 0x6000, 1, 3 * period).astype(np.int64)
    assert np.array_equal(bits[:period], bits[period:2 * period])
    for divisor in (7, 31, 151):
        short = period // divisor
        assert not np.array_equal(bits[:period], bits[short:short + period])


def test_lfsr_feedback():
    # L = 4, taps x^4 + x^3 + 1 from seed 0b1000, stepped by hand
    assert frame.lfsr_bits(4, 0b1100, 0b1000, 8).tolist() == [1, 0, 0, 0, 1, 0, 0, 1]


def test_pilots_by_hand():
    # seed bits MSB first, two per pilot, 0 -> +3, 1 -> -3
    pilots_x = frame.pilots(15, 0x6000, 0x2A5B)
    assert pilots_x.shape == (128, 3)
    assert np.array_equal(pilots_x[0], [3 - 3j, 3 - 3j, 3 - 3j])
    assert np.array_equal(pilots_x[1], [3 + 3j, -3 + 3j, -3 - 3j])
    pilots_y = frame.pilots(15, 0x6000, 0x1C3D)
    assert np.array_equal(pilots_y[0], [3 + 3j, -3 - 3j, -3 + 3j])
    assert np.array_equal(pilots_y[1], [3 + 3j, 3 - 3j, -3 - 3j])


def test_pilots_restart_every_superframe():
    rng = np.random.default_rng(5)
    stream = frame.stream_symbols(rng, -100, 2 * frame.SF_SYM + 200)
    pilot = stream.kind == frame.KIND_PILOT
    for pol in (stream.x, stream.y):
        first = pol[pilot & (stream.superframe == 0)]
        second = pol[pilot & (stream.superframe == 1)]
        assert len(first) == 384 and np.array_equal(first, second)
    assert stream.superframe[0] == -1 and stream.position[0] == frame.SF_SYM - 100


def _svh_value(text, name):
    match = re.search(rf"{name}\s*=\s*(?:\d+)?'h([0-9a-fA-F_]+)", text)
    assert match, f"{name} not found in the preamble table"
    return int(match.group(1).replace("_", ""), 16)


def _table_bits(symbols):
    bits = 0
    for number, symbol in enumerate(symbols):
        bits |= int(symbol.real < 0) << (2 * number)
        bits |= int(symbol.imag < 0) << (2 * number + 1)
    return bits


def test_preamble_matches_table():
    text = PREAMBLE_TABLE.read_text(encoding="ascii")
    assert _svh_value(text, "PRE_SEED_X") == frame.PRE_SEED_X
    assert _svh_value(text, "PRE_SEED_Y") == frame.PRE_SEED_Y
    preamble_x = frame.preamble(frame.PRE_SEED_X)
    preamble_y = frame.preamble(frame.PRE_SEED_Y)
    assert _table_bits(preamble_x) == _svh_value(text, "PRE_TABLE_X")
    assert _table_bits(preamble_y) == _svh_value(text, "PRE_TABLE_Y")
    assert not np.array_equal(preamble_x, preamble_y)
    for symbols in (preamble_x, preamble_y):
        assert len(symbols) == 64
        assert np.all(np.abs(symbols.real) == 3) and np.all(np.abs(symbols.imag) == 3)


def test_gray_bits():
    assert frame.level_bits([-3, -1, 1, 3]).tolist() == [[0, 0], [0, 1], [1, 1], [1, 0]]
    assert frame.bits_level([0, 0, 1, 1], [0, 1, 1, 0]).tolist() == [-3, -1, 1, 3]
    bits = frame.symbol_bits(np.array([-3 + 1j]), np.array([3 - 1j]))
    assert bits.tolist() == [[0, 0, 1, 1, 1, 0, 0, 1]]


def test_stream_content():
    rng = np.random.default_rng(6)
    stream = frame.stream_symbols(rng, 3000, 4000, data_levels=[-3, 3])
    data = stream.kind == frame.KIND_DATA
    for part in (stream.x.real, stream.x.imag, stream.y.real, stream.y.imag):
        assert set(np.unique(part[data]).tolist()) == {-3.0, 3.0}
    known_x, known_y = frame.FrameConfig().known()
    assert np.array_equal(stream.x[~data], known_x[stream.position[~data]])
    assert np.array_equal(stream.y[~data], known_y[stream.position[~data]])

    other = frame.FrameConfig(prbs_len=9, prbs_taps=0x110, prbs_seed_x=3, prbs_seed_y=5)
    stream = frame.stream_symbols(rng, 0, 200, other)
    first_pilots = stream.x[64 + 93:64 + 96]
    assert np.array_equal(first_pilots, frame.pilots(9, 0x110, 3)[0])
