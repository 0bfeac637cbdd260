# =============================================================================
# test_cpr.py : self-tests of the carrier phase model
# =============================================================================

import numpy as np

from ormoc import cpr
from ormoc import frame

QUARTER = cpr.QUARTER
DEGREE = cpr.TURN / 360.0


# -----------------------------------------------------------------------------
# Track and slip window
# -----------------------------------------------------------------------------

def boundary(smoothed, phase=None):
    b = cpr.Boundary(settings=cpr.Settings())
    b.smoothed = int(smoothed) % cpr.TURN
    b.phase = int(smoothed if phase is None else phase) % cpr.TURN
    b.raw = True
    return b


def segment(good=1):
    tag = cpr.Tag(0, 1, 0, 0, 5, 0, 1, good, 1, ((0, 0, 0), (0, 0, 0)), ((0, 0), (0, 0)))
    return cpr.Unit(pre=0, seg=5, epoch=0, tag=tag, boundary=1)


def step_of(step_degrees, next_degrees, good=1, drift=0):
    """G, F and the new drift of a segment whose boundaries step by the
    given angles, the next boundary's raw phase counted from boundary k - 1."""
    start = 1000
    boundaries = [boundary(start), boundary(start + step_degrees * DEGREE),
                  boundary(start, start + next_degrees * DEGREE)]
    unit = segment(good)
    new_drift = cpr.interpolate(unit, boundaries, drift)
    return unit.quadrant, unit.fine, new_drift


def test_near_quarter_edges():
    assert cpr.near_quarter(QUARTER // 4)
    assert cpr.near_quarter(3 * QUARTER // 4 - 1)
    assert not cpr.near_quarter(QUARTER // 4 - 1)
    assert not cpr.near_quarter(3 * QUARTER // 4)
    assert cpr.near_quarter_next(QUARTER // 8)
    assert cpr.near_quarter_next(7 * QUARTER // 8 - 1)
    assert not cpr.near_quarter_next(QUARTER // 8 - 1)
    assert not cpr.near_quarter_next(7 * QUARTER // 8)


def test_quarter_step_confirmed_slips():
    quadrant, fine, _ = step_of(92, 95)
    assert quadrant == 1
    assert abs(fine - 2 * DEGREE) <= 1
    quadrant, _, _ = step_of(-88, -80)
    assert quadrant == 3


def test_excursion_between_windows_is_followed():
    # 50 and 60 degrees lie outside the window of a quarter turn
    for step, following in ((50, 55), (60, 70), (-55, -60)):
        quadrant, fine, _ = step_of(step, following)
        assert quadrant == 0
        assert abs(fine - step * DEGREE) <= 1


def test_slip_needs_confirmation_and_good():
    assert step_of(90, 20)[0] == 0
    assert step_of(90, 180)[0] == 0
    assert step_of(90, 92, good=0)[0] == 0
    # the next boundary may lie up to 33.75 degrees from the quarter turn
    assert step_of(92, 123)[0] == 1
    assert step_of(92, 124)[0] == 0


def test_candidate_leaves_track_alone():
    drift = 500
    for step, following in ((90, 30), (92, 95), (-80, -200)):
        assert step_of(step, following, drift=drift)[2] == drift


def test_track_drift_follows_fine_steps():
    drift = 0
    for _ in range(40):
        _, _, drift = step_of(20, 40, drift=drift)
    assert abs(drift - 20 * DEGREE) <= 4
    # a slip and an invalid segment leave the track alone
    quadrant, _, after = step_of(110, 132, drift=drift)
    assert quadrant == 1 and after == drift
    assert step_of(30, 60, good=0, drift=drift)[2] == drift


def test_symbol_phases_reach_the_boundary():
    start = 50000
    for step in (-30000, -100, 0, 7000, 32000):
        boundaries = [boundary(start), boundary(start + step), boundary(start + 2 * step)]
        unit = segment()
        cpr.interpolate(unit, boundaries, 0)
        assert unit.phases[frame.SEG_SYM - 1] == (start + step) % cpr.TURN


# -----------------------------------------------------------------------------
# Stream end marks
# -----------------------------------------------------------------------------

def idle_line(end=0):
    tag = cpr.Tag(0, 0, 0, 0, 0, 0, 0, 0, 0, ((0, 0, 0), (0, 0, 0)), ((0, 0), (0, 0)))
    zero = np.zeros((8, 2), dtype=np.int64)
    return cpr.Line(valid=0, tag=tag, x=zero, y=zero, settings=cpr.Settings(),
                    targets=(None, None), end=end)


def beat_lines(units):
    lines = []
    zero = np.zeros((8, 2), dtype=np.int64)
    for pre, seg in units:
        count = cpr.pre_beats(8) if pre else cpr.seg_beats(8)
        for beat in range(count):
            tag = cpr.Tag(pre, int(beat == 0), int(beat == count - 1), beat, seg, 0, 1, 1, 1,
                          ((0, 0, 0), (0, 0, 0)), ((0, 0), (0, 0)))
            lines.append(cpr.Line(valid=1, tag=tag, x=zero, y=zero, settings=cpr.Settings(),
                                  targets=(None, None)))
    return lines


def test_mark_splits_a_stream_in_tag_order():
    first = beat_lines([(0, k) for k in range(120, 128)])
    second = beat_lines([(1, 0)] + [(0, k) for k in range(4)])
    tail = [idle_line() for _ in range(cpr.long_gap_min(8) + 4)]
    lines = first + [idle_line(end=1)] + second + tail
    writes, drains, kinds = cpr.write_order(lines, 8)
    streams, _, orphans = cpr.split_streams(writes, kinds)
    assert [len(s) for s in streams] == [len(first), len(second)] and not orphans
    # the beat right after the mark takes the place of the first virtual write
    assert all(w[0] == "R" for w in writes[:len(first) + len(second)])
    assert drains == 1

    joined = first + [idle_line()] + second + tail
    writes, _, kinds = cpr.write_order(joined, 8)
    assert len(cpr.split_streams(writes, kinds)[0]) == 1


def test_mark_starts_a_drain_and_late_mark_does_nothing():
    first = beat_lines([(0, k) for k in range(3)])
    gap = [idle_line() for _ in range(cpr.long_gap_min(8) + 4)]
    gap[2] = idle_line(end=1)
    writes, drains, _ = cpr.write_order(first + gap, 8)
    virtual = [w for w in writes if w[0] == "V"]
    assert drains == 1 and virtual[0][2] == len(first) + 2
    assert len(virtual) == cpr.delay(8)

    late = [idle_line() for _ in range(cpr.long_gap_min(8) + 4)]
    late[cpr.IDLE_END + 20] = idle_line(end=1)
    plain = [idle_line() for _ in range(cpr.long_gap_min(8) + 4)]
    assert cpr.write_order(first + late, 8) == cpr.write_order(first + plain, 8)


def test_beats_resuming_inside_a_unit_are_orphans():
    lines = beat_lines([(0, k) for k in range(3)])
    cut = 2 * cpr.seg_beats(8) + 5
    gap = [idle_line() for _ in range(cpr.long_gap_min(8) + 4)]
    tail = [idle_line() for _ in range(cpr.long_gap_min(8) + 4)]
    stimulus = lines[:cut] + gap + lines[cut:] + beat_lines([(0, 3)]) + tail
    writes, drains, kinds = cpr.write_order(stimulus, 8)
    real = [kind for kind in kinds if kind is not None]
    orphans = cpr.seg_beats(8) - 5
    assert real == (["S"] + ["C"] * (cut - 1) + ["O"] * orphans
                    + ["S"] + ["C"] * (cpr.seg_beats(8) - 1))
    assert drains == 2


def test_mark_on_a_beat_is_refused():
    lines = beat_lines([(0, 0)])
    lines[3].end = 1
    try:
        cpr.write_order(lines, 8)
    except ValueError:
        return
    raise AssertionError("a mark on a beat line was taken")


# -----------------------------------------------------------------------------
# Per-symbol phase of link E
# -----------------------------------------------------------------------------

def noisy_stream(rng, segments, sym_per_clk=2):
    """A preamble and segments of random symbols with a drifting phase."""
    settings = cpr.Settings(span=2)
    targets = cpr.TargetSet(three_tap=1, h=((128, 64, 32),) * 4)
    lines = []
    units = [(1, 0)] + [(0, k) for k in range(segments)]
    for pre, seg in units:
        count = cpr.pre_beats(sym_per_clk) if pre else cpr.seg_beats(sym_per_clk)
        for beat in range(count):
            pilots = ((0, 0, 0), (3, 3, 3))
            tag = cpr.Tag(pre, int(beat == 0), int(beat == count - 1), beat, seg, 1, 1, 1, 1,
                          ((0, 0, 0), (0, 0, 0)) if pre else pilots, ((0, 0), (0, 0)))
            x = rng.integers(-600, 600, (sym_per_clk, 2))
            y = rng.integers(-600, 600, (sym_per_clk, 2))
            lines.append(cpr.Line(valid=1, tag=tag, x=x, y=y, settings=settings,
                                  targets=(targets, targets)))
    zero = np.zeros((sym_per_clk, 2), dtype=np.int64)
    idle = cpr.Line(valid=0, tag=lines[0].tag, x=zero, y=zero, settings=settings,
                    targets=(targets, targets))
    return lines + [idle] * (cpr.long_gap_min(sym_per_clk) + 4)


def test_symbol_phase_is_the_rotation_applied():
    rng = np.random.default_rng(7)
    lines = noisy_stream(rng, 12)
    result = cpr.run(lines, 2)
    phases = cpr.symbol_phases(result)
    real = [line for line in lines if line.valid]
    assert len(result.beats) == len(real) == len(phases)
    for line, (_, _, out_x, out_y), phase in zip(real, result.beats, phases):
        turn = (cpr.TURN - phase) % cpr.TURN
        for symbols, rotated in ((line.x, out_x), (line.y, out_y)):
            want = np.stack(cpr.rotate(symbols[:, 0], symbols[:, 1], turn), axis=-1)
            assert np.array_equal(want, rotated)
    assert len(set(phases.ravel().tolist())) > 10


def test_symbol_phase_meets_the_report_phases():
    rng = np.random.default_rng(8)
    result = cpr.run(noisy_stream(rng, 6), 2)
    phases = cpr.symbol_phases(result)
    ends = [n for n, (_, fields, _, _) in enumerate(result.beats) if fields[2] and not fields[0]]
    assert len(ends) == len(result.reports)
    for end, report in zip(ends, result.reports):
        assert (int(phases[end][0]), int(phases[end][1])) == (report[6], report[7])
    # the preamble takes its own boundary phase on every symbol
    pre = [n for n, (_, fields, _, _) in enumerate(result.beats) if fields[0]]
    assert len({int(v) for n in pre for v in phases[n]}) == 1


# -----------------------------------------------------------------------------
# Phase test and middle pilot
# -----------------------------------------------------------------------------

def track_of(step_degrees, next_degrees, drift=0):
    """Quadrant and track error U of a segment whose boundaries step as in
    step_of(), with the check phase equal to the raw phase."""
    start = 1000
    boundaries = [boundary(start), boundary(start + step_degrees * DEGREE),
                  boundary(start, start + next_degrees * DEGREE)]
    for b in boundaries:
        b.check = b.phase
    unit = segment()
    unit.stream_boundaries = boundaries
    unit.drift_in = drift
    cpr.interpolate(unit, boundaries, drift)
    return unit.quadrant, cpr.track_error(unit)


def test_confirmed_slip_passes_the_phase_test():
    quadrant, track = track_of(92, 95)
    assert quadrant == 1 and abs(track - 2 * DEGREE) <= 1


def test_unconfirmed_quarter_step_fails_the_phase_test():
    quadrant, track = track_of(90, 20)
    assert quadrant == 0 and abs(track - 90 * DEGREE) <= 1
    assert abs(track) > cpr.Settings().phase_thr


def test_track_error_follows_the_drift():
    _, track = track_of(40, 80, drift=int(35 * DEGREE))
    assert abs(track - 5 * DEGREE) <= 1


def test_middle_pilot_moves_the_raw_phase_only_with_a_weight():
    rng = np.random.default_rng(9)
    lines = noisy_stream(rng, 4)
    plain = cpr.run(lines, 2)
    weighted_lines = [cpr.Line(line.valid, line.tag, line.x, line.y,
                               cpr.Settings(span=2, mid_weight=8), line.targets)
                      for line in lines]
    weighted = cpr.run(weighted_lines, 2)
    moved = 0
    for a, b in zip(plain.boundaries[0], weighted.boundaries[0]):
        assert a.check == a.phase and a.check == b.check
        if b.middle and b.raw:
            x = 16 * b.cr + 8 * b.mr
            y = 16 * b.ci + 8 * b.mi
            assert b.phase == cpr.raw_phase(x, y)
            moved += b.phase != b.check
    assert moved > 0
