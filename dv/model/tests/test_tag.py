# =============================================================================
# test_tag.py : self-tests of the tag word layout
# =============================================================================

from ormoc import tag

ZERO_FIELDS = [0] * 9
ZERO_PILOTS = [[0, 0, 0], [0, 0, 0]]
ZERO_HIST   = [[0, 0], [0, 0]]


def test_width_matches_the_packed_struct():
    # pre first last, beat, seg 7, epoch 2, matched good emit, 10 corners of 2
    assert tag.width(8) == 3 + 4 + 7 + 2 + 3 + 20
    assert tag.width(2) == 3 + 6 + 7 + 2 + 3 + 20


def test_field_positions():
    for sym_per_clk in (2, 8):
        top = tag.width(sym_per_clk) - 1
        assert tag.pack(sym_per_clk, [1] + [0] * 8, ZERO_PILOTS, ZERO_HIST) == 1 << top
        assert tag.pack(sym_per_clk, [0] * 8 + [1], ZERO_PILOTS, ZERO_HIST) == 1 << 20
        assert tag.pack(sym_per_clk, ZERO_FIELDS, ZERO_PILOTS, [[1, 0], [0, 0]]) == 1
        assert tag.pack(sym_per_clk, ZERO_FIELDS, ZERO_PILOTS, [[0, 0], [0, 2]]) == 2 << 6
        assert tag.pack(sym_per_clk, ZERO_FIELDS, [[3, 0, 0], [0, 0, 0]], ZERO_HIST) == 3 << 8
        assert tag.pack(sym_per_clk, ZERO_FIELDS, [[0, 0, 0], [0, 0, 1]], ZERO_HIST) == 1 << 18


def test_flat_corners_and_word():
    fields = [0, 1, 0, 3, 100, 2, 1, 0, 1]
    pilots = [[1, 2, 3], [0, 1, 2]]
    hist = [[3, 1], [2, 0]]
    nested = tag.pack(8, fields, pilots, hist)
    assert tag.pack(8, fields, [1, 2, 3, 0, 1, 2], [3, 1, 2, 0]) == nested
    assert tag.word(8, fields, pilots, hist) == f"{nested:x}"


def refused(sym_per_clk, fields, pilots, hist):
    try:
        tag.pack(sym_per_clk, fields, pilots, hist)
    except ValueError:
        return True
    return False


def test_out_of_range_field_is_refused():
    assert refused(8, [0, 0, 0, 16, 0, 0, 0, 0, 0], ZERO_PILOTS, ZERO_HIST)
    assert refused(2, [0, 0, 0, 0, 128, 0, 0, 0, 0], ZERO_PILOTS, ZERO_HIST)
    assert refused(2, ZERO_FIELDS, [[4, 0, 0], [0, 0, 0]], ZERO_HIST)
    assert not refused(2, [0, 0, 0, 47, 127, 3, 0, 0, 0], ZERO_PILOTS, ZERO_HIST)
