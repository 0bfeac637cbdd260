# =============================================================================
# test_detect_float.py : self-tests of the floating-point detectors
# =============================================================================

import itertools
import math

import numpy as np

from ormoc import channel, detect_float, frame

TARGET = np.array([1.0, 0.5, 0.25])


def _enumerate(y, h, noise_var, start, known):
    """Bit LLRs by listing every symbol sequence."""
    memory = len(h) - 1
    length = len(y)
    history = list(start) if start is not None else None
    metrics = []
    labels = []
    starts = [history] if history is not None else [
        list(s) for s in itertools.product(frame.LEVELS, repeat=memory)]
    for first in starts:
        for sequence in itertools.product(frame.LEVELS, repeat=length):
            if any(k != 0 and k != s for k, s in zip(known, sequence)):
                continue
            full = list(first[::-1]) + list(sequence)
            metric = 0.0
            for step in range(length):
                expected = sum(h[tap] * full[memory + step - tap] for tap in range(memory + 1))
                metric -= (y[step] - expected) ** 2 / (2.0 * noise_var)
            metrics.append(metric)
            labels.append(frame.level_bits(sequence))
    metrics = np.array(metrics)
    labels = np.array(labels)
    exact = np.zeros((length, 2))
    maximum = np.zeros((length, 2))
    for step in range(length):
        for bit in range(2):
            zero = metrics[labels[:, step, bit] == 0]
            one = metrics[labels[:, step, bit] == 1]
            if len(zero) == 0 or len(one) == 0:
                exact[step, bit] = maximum[step, bit] = np.inf
                continue
            exact[step, bit] = np.logaddexp.reduce(zero) - np.logaddexp.reduce(one)
            maximum[step, bit] = zero.max() - one.max()
    return exact, maximum


def test_matches_enumeration():
    rng = np.random.default_rng(31)
    cases = ((TARGET, (3, -1), [0, 0, 0, 0, -3, 3]),
             (TARGET, None, [0, 0, 1, 0, 0, 0]),
             (np.array([1.0, 0.7]), (1,), [0, 0, 0, 0, 0, -1]))
    for h, start, known in cases:
        levels = frame.LEVELS[rng.integers(0, 4, size=6)]
        levels = np.where(np.array(known) != 0, known, levels)
        history = start if start is not None else (1, 1)
        y = detect_float.pr_channel(rng, levels, h, 0.8, start=history)
        exact, maximum = _enumerate(y, h, 0.8, start, known)
        free = np.array(known) == 0
        log_map = detect_float.log_map(y, h, 0.8, start=start, known=known)
        max_log = detect_float.max_log_map(y, h, 0.8, start=start, known=known)
        assert np.abs(log_map[free] - exact[free]).max() < 1e-9
        assert np.abs(max_log[free] - maximum[free]).max() < 1e-9
        assert np.all(np.isinf(log_map[~free]))


def test_high_snr_agree_without_errors():
    rng = np.random.default_rng(32)
    levels = frame.LEVELS[rng.integers(0, 4, size=(4, 3000))]
    y = detect_float.pr_channel(rng, levels, TARGET, 0.01)
    bits = frame.level_bits(levels)
    log_map = detect_float.log_map(y, TARGET, 0.01)
    max_log = detect_float.max_log_map(y, TARGET, 0.01)
    assert detect_float.bit_errors(log_map, bits) == 0
    assert detect_float.bit_errors(max_log, bits) == 0
    assert np.array_equal(np.sign(log_map), np.sign(max_log))


def test_outer_levels_noise_free():
    # the case where a clipped metric would tie +3 and +1
    rng = np.random.default_rng(33)
    levels = rng.choice([-3, 3], size=(8, frame.SEG_SYM))
    levels[0, :4] = 3
    y = detect_float.pr_channel(rng, levels, TARGET, 0.0, start=(3, 3))
    bits = frame.level_bits(levels)
    known = np.zeros_like(levels)
    known[:, frame.DATA_SYM:] = levels[:, frame.DATA_SYM:]
    start = np.full((8, 2), 3)
    for exact in (True, False):
        llr = detect_float.bcjr(y, TARGET, 0.05, start=start, known=known, exact=exact)
        assert detect_float.bit_errors(llr, bits) == 0
        assert np.all(np.abs(llr) > 1.0)


def test_log_map_not_worse_than_max_log():
    rng = np.random.default_rng(34)
    levels = frame.LEVELS[rng.integers(0, 4, size=(4, 4000))]
    bits = frame.level_bits(levels)
    clean = detect_float.pr_channel(rng, levels, TARGET, 0.0)
    unit_noise = rng.normal(size=clean.shape)
    errors_exact = 0
    errors_max = 0
    for es_n0_db in (10.0, 12.0, 14.0):
        noise_var = 5.0 / 10.0 ** (es_n0_db / 10.0)
        y = clean + math.sqrt(noise_var) * unit_noise
        errors_exact += detect_float.bit_errors(detect_float.log_map(y, TARGET, noise_var), bits)
        errors_max += detect_float.bit_errors(detect_float.max_log_map(y, TARGET, noise_var),
                                              bits)
    print(f"    errors: log-MAP {errors_exact}, max-log-MAP {errors_max}")
    assert errors_max > 100
    assert errors_exact <= errors_max


def test_segments_match_whole_stream():
    _, truth = channel.generate(35, 700, frame_offset=frame.SF_SYM - 140)
    rng = np.random.default_rng(35)
    for h in (TARGET, np.array([1.0, 0.6])):
        memory = len(h) - 1
        levels = truth.levels(0)
        y = detect_float.pr_channel(rng, levels, h, 0.5)
        known = np.where(truth.kind == frame.KIND_DATA, 0, levels)
        for exact in (True, False):
            index, llr = detect_float.segment_detect(y, levels, truth.position, h, 0.5, exact)
            whole = detect_float.bcjr(y, h, 0.5, known=known, exact=exact)
            assert np.all(truth.kind[index] == frame.KIND_DATA)
            segments = np.flatnonzero((truth.kind == frame.KIND_DATA)
                                      & (truth.index == 0))
            segments = segments[segments >= memory]
            segments = segments[segments + frame.SEG_SYM <= len(levels)]
            assert len(index) == frame.DATA_SYM * len(segments) > 0
            assert np.abs(llr - whole[index]).max() < 1e-8


def test_snr_at_ber():
    def q_function(value):
        return 0.5 * math.erfc(value / math.sqrt(2.0))

    snr = np.arange(0.0, 12.0, 1.0)
    rate = [q_function(math.sqrt(10.0 ** (point / 10.0))) for point in snr]
    found = detect_float.snr_at_ber(snr, rate, 2e-2)
    assert abs(q_function(math.sqrt(10.0 ** (found / 10.0))) - 2e-2) < 1e-3
    assert 6.0 < found < 7.0
    assert detect_float.snr_at_ber([1.0, 2.0], [0.1, 0.0], 0.05) == 1.5
    try:
        detect_float.snr_at_ber(snr, rate, 1e-12)
    except ValueError:
        return
    raise AssertionError("unbracketed target accepted")


def test_hard_bits():
    assert detect_float.hard_bits([2.0, -0.1, 0.0]).tolist() == [0, 1, 0]
    assert detect_float.ber(np.array([[1.0, -1.0]]), np.array([[0, 0]])) == 0.5


def test_genie_chain_decodes():
    target = np.array([1.0, 1.0])
    _, truth = channel.generate(36, 8000, tau=0.9, es_n0_db=30.0, freq_offset=200e6,
                                linewidth=100e3, rotation="random",
                                frame_offset=frame.SF_SYM - 3000)
    samples = np.array([truth.samples_x, truth.samples_y]) * np.exp(-1j * truth.sample_phase)
    equalized, noise_var = detect_float.genie_equalize(samples, np.array([truth.x, truth.y]),
                                                       target)
    assert np.all(noise_var < 0.05)
    detected = 0
    for dim in range(4):
        observed = equalized[dim // 2].real if dim % 2 == 0 else equalized[dim // 2].imag
        index, llr = detect_float.segment_detect(observed, truth.levels(dim), truth.position,
                                                 target, noise_var[dim], exact=False)
        bits = truth.bits[index][:, 2 * dim:2 * dim + 2]
        assert detect_float.bit_errors(llr, bits) == 0
        detected += bits.size
    assert detected > 4 * 2 * 93 * 40


def test_log_map_tiny_noise():
    # metrics far below the exponent range must not underflow to NaN
    rng = np.random.default_rng(37)
    levels = frame.LEVELS[rng.integers(0, 4, size=(2, 500))]
    y = detect_float.pr_channel(rng, levels, TARGET, 1e-4)
    log_map = detect_float.log_map(y, TARGET, 1e-4)
    max_log = detect_float.max_log_map(y, TARGET, 1e-4)
    assert np.all(np.isfinite(log_map))
    assert detect_float.bit_errors(log_map, frame.level_bits(levels)) == 0
    assert np.abs(log_map - max_log).max() < np.log(64.0)
