# =============================================================================
# test_tap_dd.py : self-tests of the decision-directed tracking terms
# =============================================================================

import numpy as np

from ormoc import cfo
from ormoc import fixed
from ormoc import frame
from ormoc import meq
from ormoc import tap


def random_target(rng, three_tap):
    rows = []
    for _ in range(tap.NUM_DIM):
        row = [128, int(rng.integers(-100, 100)), int(rng.integers(-60, 60))]
        if not three_tap:
            row[2] = 0
        rows.append(tuple(row))
    return tap.TrackTarget(int(three_tap), tuple(rows))


def test_data_errors_against_complex_arithmetic():
    rng = np.random.default_rng(21)
    for three_tap in (1, 0):
        target = random_target(rng, three_tap)
        decided = rng.integers(0, 4, (tap.NUM_DIM, frame.SEG_SYM))
        positions = tap.data_positions(target)
        rotated = rng.integers(-800, 800, (2, len(positions), 2))
        phases = rng.integers(0, 1 << 16, len(positions))
        samples = rng.integers(-400, 400, (2 * frame.SEG_SYM, 2))
        windows = tap.data_windows(samples, 0, positions)
        grad, errors = tap.data_gradient(target, decided, rotated, phases, windows, windows)

        values = frame.LEVELS[decided]
        assert len(positions) == tap.POS_MAX - (1 if three_tap else 2)
        for index, m in enumerate(positions):
            for p in range(2):
                wanted = sum(target.c[2 * p][j] * values[2 * p, m - j]
                             + 1j * target.c[2 * p + 1][j] * values[2 * p + 1, m - j]
                             for j in range(3))
                raw = wanted - 2 * complex(*rotated[p, index])
                exact = raw * np.exp(2j * np.pi * phases[index] / 65536.0)
                seen = complex(*errors[p, index])
                # 1024 phase steps a turn and a sine table of 11 fraction bits
                limit = abs(raw) * (np.pi / 1024 + 2.0 ** -10) + 1.5
                assert abs(seen - exact) <= limit, (m, p, seen, exact)

        # the gradient is exact
        x = samples[:, 0] + 1j * samples[:, 1]
        e = errors[..., 0] + 1j * errors[..., 1]
        for p in range(2):
            for k in range(meq.FIR_TAPS):
                total = sum(e[p, index] * np.conj(x[2 * m + meq.FIR_CENTRE - k])
                            for index, m in enumerate(positions))
                assert grad[p, 0, k, 0] == total.real and grad[p, 0, k, 1] == total.imag


def test_right_decisions_give_no_error():
    # target (1, 0.5, 0.25) and +3 everywhere: y = 5.25 and the error is 0
    target = tap.TrackTarget(1, ((128, 64, 32),) * tap.NUM_DIM)
    decided = np.full((tap.NUM_DIM, frame.SEG_SYM), 3)
    rotated = np.full((2, tap.DD_M, 2), fixed.quantize(5.25, 6, 12))
    windows = np.ones((tap.DD_M, meq.FIR_TAPS, 2), dtype=np.int64)
    for phase in (0, 12345, 40000):
        phases = np.full(tap.DD_M, phase)
        grad, errors = tap.data_gradient(target, decided, rotated, phases, windows, windows)
        assert not np.any(errors) and not np.any(grad)

    # the largest metric's pick, -3, gives an error of 2 x 5.25 per component
    wrong = np.zeros_like(decided)
    _, errors = tap.data_gradient(target, wrong, rotated, np.zeros(tap.DD_M, np.int64),
                                  windows, windows)
    assert np.all(errors == -2 * 672)


def test_data_step_in_real_units():
    # VD is 2^-mu_dd_log2 GD / p, with p the mean capture power per sample
    rng = np.random.default_rng(3)
    cfg = dict(tap.DEFAULT_CFG, leak_log2=0)
    acc = np.zeros((2, 2, meq.FIR_TAPS, 2), dtype=np.int64)
    for power in (1 << 18, 3_000_000, (1 << 28) - 1):
        mant, exponent, _ = tap.common_ref.recip(tap.RECIP_CFG, power)
        p_real = power / 4.0 / 256.0
        for mu in (6, 9, 12):
            cfg["mu_dd_log2"] = mu
            grad = rng.integers(-(1 << 28), 1 << 28, acc.shape)
            zero = np.zeros_like(grad)
            new, _ = tap.leaky_update(acc, zero, cfg, 9, mant, exponent, grad)
            exact = 2.0 ** -mu * (grad / 256.0) / p_real
            step = new / 2.0 ** (tap.ACC_EXTRA + 14)
            limit = 2.0 ** (tap.ACC_W - 1 - tap.ACC_EXTRA - 14)
            inside = np.abs(exact) < limit
            assert np.all(np.abs(step - exact)[inside]
                          <= np.abs(exact[inside]) * 2e-4 + 2.0 ** -31)


def test_outcomes_wait_for_decisions_in_segment_order():
    # decisions that end out of step are refused by the queue's order: an
    # update forms only when its own or a later segment's decisions end
    g = cfo.Geometry(2)
    model = tap.Tap(g, [], [{}])
    model.begin()
    model.number = 0
    model.pending = []
    model.plan = []
    model.first_beat = {10: 480, 11: 528}
    model.seg_order = {10: 0, 11: 1}
    model.out = tap.TapResult()
    model.queue(tap.Pending(10, 480, tap.OUT_UPDATE, 100))
    model.queue(tap.Pending(11, 528, tap.OUT_RETRAIN, 150))
    assert len(model.pending) == 2 and not model.plan
    model.form(tap.Decisions(0, 9, 160))
    assert len(model.pending) == 2
