# =============================================================================
# test_accuracy.py : self-tests of the accuracy measurement
# =============================================================================

import numpy as np

import measure_accuracy
from ormoc import frame


def test_fit_recovers_exact_target():
    rng = np.random.default_rng(5)
    count = 4000
    taps = np.array([1.0, 0.5, -0.2])
    symbols = (frame.LEVELS[rng.integers(0, 4, size=(2, count))]
               + 1j * frame.LEVELS[rng.integers(0, 4, size=(2, count))])
    output = sum(taps[k] * np.pad(symbols, ((0, 0), (k, 0)))[:, :count] for k in range(3))

    # even samples carry the target output, odd ones unrelated noise
    samples = np.zeros((2, 2 * count), dtype=np.complex128)
    samples[:, 0::2] = output
    samples[:, 1::2] = rng.normal(size=(2, count)) + 1j * rng.normal(size=(2, count))
    fitted, noise_var = measure_accuracy.fit_target(samples, symbols)
    assert np.allclose(fitted, taps, atol=1e-9), fitted
    assert noise_var < 1e-12, noise_var


def test_targets_are_least_squares():
    for tau, taps in measure_accuracy.TARGETS.items():
        fixed, _, _ = measure_accuracy.least_squares_target(tau)
        assert fixed == taps, f"tau {tau}: fit {fixed}, table {taps}"


class _Levels:
    """Stand-in for the channel's truth: the levels of each dimension."""

    def __init__(self, levels):
        self.rows = levels

    def levels(self, dim):
        return self.rows[dim]


def test_detector_column_on_clean_input():
    rng = np.random.default_rng(9)
    case = measure_accuracy.point_case(0.85, 20.0, True, 1.0)
    taps = np.array(measure_accuracy.TARGETS[0.85]) / 128.0
    packets = 6
    levels = frame.LEVELS[rng.integers(0, 4, size=(4, 3 + packets * frame.SEG_SYM))]
    starts = 2 + frame.SEG_SYM * np.arange(packets)
    summary = [(k, 1, int(m)) for k, m in enumerate(starts)]
    window = starts[:, None] + np.arange(frame.SEG_SYM)
    output = np.stack([sum(taps[k] * levels[dim][window - k] for k in range(3))
                       for dim in range(4)], axis=1)
    samples = np.rint(output * 64).astype(np.int64)
    truth = _Levels(levels)
    sent = np.concatenate([frame.level_bits(levels[dim][window[:, :frame.DATA_SYM]])
                           for dim in range(4)], axis=-1)

    llrs = measure_accuracy.detector_llrs(case, samples, summary, truth)
    assert np.array_equal((llrs < 0).astype(np.uint8), sent)

    # one symbol late, the same samples must give many errors
    late = [(k, 1, m + 1) for k, _, m in summary]
    llrs = measure_accuracy.detector_llrs(case, samples, late, truth)
    shifted = np.concatenate([frame.level_bits(levels[dim][window[:, :frame.DATA_SYM] + 1])
                              for dim in range(4)], axis=-1)
    assert np.count_nonzero((llrs < 0) != shifted) > 0.2 * shifted.size
