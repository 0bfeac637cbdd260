# =============================================================================
# test_inp.py : self-tests of the loss of signal and blanking flags
# =============================================================================

import numpy as np

from ormoc import inp

SAMPLES = 4
MAXIMUM = 16


def beats_of(levels):
    """Beats whose every sample has the power of its level (0 or 200)."""
    amplitude = np.where(np.asarray(levels) > 0, 10, 0)
    values = np.repeat(amplitude[:, None, None], SAMPLES, axis=1)
    return np.repeat(values, 2, axis=2).astype(np.int64)


def config(beats, blank_run, window_log2=8, los_thr=0, blank_thr=50):
    return {"pwr_window_log2": np.full(beats, window_log2), "los_thr": np.full(beats, los_thr),
            "los_hyst": np.full(beats, 0), "blank_thr": np.full(beats, blank_thr),
            "blank_run": np.full(beats, blank_run)}


def expected_blank(dark, blank_run):
    """Whole runs whose length reaches min(blank_run, 16), found run by run."""
    need = min(blank_run, MAXIMUM)
    blank = np.zeros(len(dark), dtype=bool)
    if need == 0:
        return blank
    start = None
    for beat, value in enumerate(list(dark) + [False]):
        if value and start is None:
            start = beat
        elif not value and start is not None:
            if beat - start >= need:
                blank[start:beat] = True
            start = None
    return blank


def test_blanking_covers_whole_runs():
    rng = np.random.default_rng(3)
    dark = np.zeros(1200, dtype=bool)
    at = 5
    for length in (1, 2, 3, 15, 16, 17, 30, 100, 255, 300):
        dark[at:at + length] = True
        at += length + int(rng.integers(1, 4))
    dark[at:] = rng.random(1200 - at) < 0.7
    levels = np.where(dark, 0, 200)
    x = beats_of(levels)
    for blank_run in (0, 1, 2, 3, 15, 16, 17, 100, 255):
        result = inp.run(x, x, config(len(x), blank_run))
        want = expected_blank(dark, blank_run)
        assert np.array_equal(result.blank, want), blank_run
        rises = want & ~np.concatenate(([False], want[:-1]))
        assert np.array_equal(result.blank_event, rises), blank_run


def test_one_polarization_dark_is_not_blanked():
    levels = np.r_[np.full(10, 200), np.zeros(40), np.full(10, 200)]
    result = inp.run(beats_of(levels), beats_of(np.full(60, 200)), config(60, 16))
    assert not result.blank.any()


def test_loss_of_signal_marks_the_last_beats_of_the_entry_window():
    # windows of 64 beats, signal lost from beat 150 to beat 300
    levels = np.full(512, 200)
    levels[150:300] = 0
    x = beats_of(levels)
    result = inp.run(x, x, config(512, 0, window_log2=6, los_thr=120))
    want = np.zeros(512, dtype=bool)
    want[191 - 15:383] = True
    assert np.array_equal(result.los, want)
    assert np.flatnonzero(result.los_event).tolist() == [176]


def test_short_windows_mark_only_their_own_beats():
    for window_log2 in (0, 2, 4):
        levels = np.full(96, 200)
        levels[48:] = 0
        x = beats_of(levels)
        result = inp.run(x, x, config(96, 0, window_log2=window_log2, los_thr=120))
        want = np.zeros(96, dtype=bool)
        want[48:] = True
        assert np.array_equal(result.los, want), window_log2
