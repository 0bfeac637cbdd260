# =============================================================================
# test_accuracy.py : self-tests of the accuracy measurement
# =============================================================================

import numpy as np

import convergence
import dd_study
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
    levels = frame.LEVELS[rng.integers(0, 4, size=(4, 3 + (packets + 1) * frame.SEG_SYM))]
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

    # Taps fitted to a window a few symbols late still follow the samples, so
    # the negative case takes the symbols of half a segment later.
    late = [(k, 1, m + frame.SEG_SYM // 2) for k, _, m in summary]
    llrs = measure_accuracy.detector_llrs(case, samples, late, truth)
    shifted = np.concatenate([frame.level_bits(levels[dim][window[:, :frame.DATA_SYM]
                                                           + frame.SEG_SYM // 2])
                              for dim in range(4)], axis=-1)
    assert np.count_nonzero((llrs < 0) != shifted) > 0.2 * shifted.size


def test_settled_superframe():
    # falls, then stays inside 15 % of the mean of the last four
    mse = [3.0, 2.0, 1.4, 1.08, 1.0, 0.95, 1.02, 0.98, 1.0]
    assert measure_accuracy.settled_at(mse) == 3
    assert measure_accuracy.settled_at([1.0, 1.0, 2.0, 1.0, 1.0, 1.0, 1.0]) == 3
    assert measure_accuracy.settled_at([1.0, 2.0]) is None


def test_refinement_removes_a_phase_ramp():
    rng = np.random.default_rng(3)
    count = 40
    taps = np.tile([1.0, 0.6, -0.27], (4, 1))
    levels = frame.LEVELS[rng.integers(0, 4, size=(count, 4, dd_study.HISTORY + frame.SEG_SYM))]
    clean = sum(taps[0, k] * levels[:, :, dd_study.HISTORY - k:dd_study.HISTORY - k
                                     + frame.SEG_SYM] for k in range(3)).astype(np.float64)
    bits = np.concatenate([frame.level_bits(levels[:, dim, dd_study.HISTORY:dd_study.HISTORY
                                                   + frame.DATA_SYM]) for dim in range(4)],
                          axis=-1)
    noisy = clean + rng.normal(scale=0.15, size=clean.shape)

    # a phase that the pilots miss: zero at both ends, 10 degrees in the middle
    bump = np.deg2rad(10.0) * np.sin(np.pi * np.arange(frame.SEG_SYM) / (frame.SEG_SYM - 1))
    turned = dd_study.rotate(noisy, -np.tile(bump, (count, 1)))
    noise_var = np.full(4, 0.15 ** 2)
    first, refined, _ = dd_study.refine(turned, levels, taps, noise_var, window=17)
    assert dd_study.errors(first, bits) > 20
    assert dd_study.errors(refined, bits) < dd_study.errors(first, bits) // 10


def test_register_overrides():
    changes = convergence.overrides(["mu_trk_log2=10", "tgt_h=128,70,-40", "cfo_kp=0x40"])
    assert changes["mu_trk_log2"] == 10 and changes["cfo_kp"] == 64
    assert changes["tgt_h"] == ((128, 70, -40),) * 4
    for bad in (["no_such_field=1"], ["train_h=1,2"], ["mu_trk_log2="]):
        try:
            convergence.overrides(bad)
        except ValueError:
            continue
        raise AssertionError(f"{bad} was accepted")
