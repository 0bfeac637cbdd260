# =============================================================================
# test_tap.py : self-tests of the tap adaptation and tracking target models
# =============================================================================

import numpy as np

from ormoc import tap
from ormoc import tgt


def test_monic_against_exact():
    rng = np.random.default_rng(5)
    for h0 in range(tgt.MONIC_MIN, 512):
        rest = rng.integers(-512, 512, size=2)
        c = tgt.monic((h0, *rest))
        assert c[0] == tgt.MONIC_ONE
        for value, exact in zip(c[1:], rest * 128.0 / h0):
            clipped = min(max(exact, -512.0), 511.0)
            assert abs(value - clipped) <= 1.0, (h0, rest, c)


def test_monic_keeps_weak_leading_tap():
    for row in ((31, 7, -9), (0, 100, 100), (-128, 64, 32), (-512, 0, 0)):
        assert tgt.monic(row) == row


def test_step_in_real_units():
    # the normalized steps are 2^-n G / p, with p the mean power of a capture
    # sample in real units (DROT integers carry one fraction bit)
    rng = np.random.default_rng(7)
    for power in (1 << 18, 2_000_000, 9_437_184, (1 << 28) - 1):
        mant, exponent, _ = tap.common_ref.recip(tap.RECIP_CFG, power)
        p_real = power / 4.0 / 256.0
        for shift in (0, 3, 8, 15):
            grad = rng.integers(-(1 << 31), 1 << 31, size=64)
            exact = 2.0 ** -shift * (grad / 256.0) / p_real

            # acquisition: taps with 14 fraction bits
            step = tap.normalized_step(grad, mant, shift + exponent - 1) / 2.0 ** 14
            assert np.all(np.abs(step - exact) <= np.abs(exact) * 2e-4 + 2.0 ** -14)

            # tracking: accumulators with 31 fraction bits
            t = shift + exponent - tap.TRK_SHIFT
            step = tap.normalized_step(grad, mant, t) / 2.0 ** 31
            assert np.all(np.abs(step - exact) <= np.abs(exact) * 2e-4 + 2.0 ** -31)


def test_capture_power_floor():
    silent = np.zeros((128, 2), dtype=np.int64)
    power, mant, exponent = tap.capture_power(silent, silent)
    assert power == 0 and exponent == 18 and mant == tap.common_ref.recip(tap.RECIP_CFG,
                                                                          1 << 18)[0]


def test_acquisition_level_independent():
    # captures at two levels four times apart in power, both above the floor,
    # converge alike: the step follows the power, so neither runs away
    rng = np.random.default_rng(3)
    symbols = tap.preamble_levels()
    channel = np.array([0.1, 0.8, 0.3, -0.1])
    captures = []
    for pol in range(2):
        upsampled = np.zeros(128, dtype=np.complex128)
        upsampled[::2] = symbols[pol, :, 0] + 1j * symbols[pol, :, 1]
        signal = np.convolve(upsampled, channel)[1:129] * 10.0
        signal += rng.normal(size=128) + 1j * rng.normal(size=128)
        captures.append(signal)
    cfg = dict(tap.DEFAULT_CFG)
    results = []
    for level in (3.0, 6.0):
        pols = [np.rint(np.stack([c.real, c.imag], axis=-1) * level).astype(np.int64)
                for c in captures]
        passes = tap.acquisition(pols[0], pols[1], 0, cfg, 8)
        assert [p.good for p in passes] == [0] * (len(passes) - 1) + [1]
        assert len(passes) == cfg["acq_max_pass"]
        results.append(passes[-1])
    small, large = results
    assert large.exponent - small.exponent == 2
    for passes in (small, large):
        assert passes.mse < 40, (small.mse, large.mse)


def test_acquisition_slots():
    cfg = dict(tap.DEFAULT_CFG, acq_max_pass=0)
    capture = np.ones((128, 2), dtype=np.int64) * 40
    passes = tap.acquisition(capture, capture, 0, cfg, 2)
    assert len(passes) == 1 and passes[0].good == 1 and passes[0].slot == tap.ACQ_FIRST_SLOT[2]
    cfg = dict(tap.DEFAULT_CFG, acq_max_pass=15)
    passes = tap.acquisition(capture, capture, 0, cfg, 8)
    assert [p.slot for p in passes] == [12 + 8 * n for n in range(15)]
    assert passes[-1].slot == 124
    passes = tap.acquisition(capture, capture, 0, cfg, 2)
    assert passes[0].slot == 4 and passes[-1].slot == 32


def preamble_capture(channel, phase, scale, rng):
    """Both polarizations' captures (128, 2) of the preamble through a
    T/2-spaced channel, turned by the carrier phase in radians, one for both
    polarizations or one each."""
    phases = np.broadcast_to(phase, 2)
    symbols = tap.preamble_levels()
    captures = []
    for pol in range(2):
        upsampled = np.zeros(128, dtype=np.complex128)
        upsampled[::2] = symbols[pol, :, 0] + 1j * symbols[pol, :, 1]
        signal = np.convolve(upsampled, channel)[:128] * scale * np.exp(1j * phases[pol])
        signal += rng.normal(size=128) + 1j * rng.normal(size=128)
        captures.append(np.rint(np.stack([signal.real, signal.imag], axis=-1)).astype(np.int64))
    return captures


def angle_error(angle, degrees):
    """A + phi in units of 2^-10 turn, wrapped to half a turn."""
    return (angle + degrees / 360.0 * 1024.0 + 512.0) % 1024.0 - 512.0


def test_correlation_is_zero_tap_gradient():
    # c_p is G[p][p][5] of a pass from all-zero taps, formed here in complex
    # floating point
    rng = np.random.default_rng(11)
    cfg = dict(tap.DEFAULT_CFG)
    target = tap.training_target(cfg)
    for _ in range(20):
        x = rng.integers(-512, 512, size=(128, 2))
        y = rng.integers(-512, 512, size=(128, 2))
        wanted = []
        for p, capture in enumerate((x, y)):
            d = target[p, :, 0] + 1j * target[p, :, 1]
            samples = capture[:, 0] + 1j * capture[:, 1]
            total = np.sum(d * np.conj(samples[2 * np.arange(3, 62)]))
            wanted.append((int(total.real), int(total.imag)))
        assert tap.centre_correlation(x, y, target) == tuple(wanted)


def test_correlation_of_one_polarization_only():
    # the other polarization's capture does not enter c_p
    rng = np.random.default_rng(23)
    target = tap.training_target(dict(tap.DEFAULT_CFG))
    x = rng.integers(-512, 512, size=(128, 2))
    y = rng.integers(-512, 512, size=(128, 2))
    silent = np.zeros((128, 2), dtype=np.int64)
    both = tap.centre_correlation(x, y, target)
    assert tap.centre_correlation(x, silent, target) == (both[0], (0, 0))
    assert tap.centre_correlation(silent, y, target) == ((0, 0), both[1])


def test_correlation_fits_its_width():
    # largest training values against a capture at the DROT limits
    cfg = dict(tap.DEFAULT_CFG, train_h0=511, train_h1=-512, train_h2=511)
    target = tap.training_target(cfg)
    for p in range(2):
        assert np.abs(target[p]).max() == 3 * (511 + 512 + 511)
    captures = np.zeros((2, 128, 2), dtype=np.int64)
    captures[:, 2 * np.arange(3, 62)] = -512 * np.sign(target)
    for p, (c_re, c_im) in enumerate(tap.centre_correlation(captures[0], captures[1], target)):
        assert c_re == -512 * int(np.abs(target[p]).sum()) and abs(c_im) < 1 << 30
        assert -(1 << 30) <= c_re


def test_correlation_angle_scaling():
    # A against the exact angle of c, over every scale of c
    rng = np.random.default_rng(13)
    for bits in range(1, 31):
        for _ in range(40):
            angle = rng.uniform(0.0, 2.0 * np.pi)
            radius = rng.uniform(0.5, 1.0) * 2.0 ** (bits - 1)
            c_re = int(np.floor(radius * np.cos(angle)))
            c_im = int(np.floor(radius * np.sin(angle)))
            if c_re == 0 and c_im == 0:
                continue
            exact = np.angle(c_re + 1j * c_im) / (2.0 * np.pi) * 1024.0
            got = tap.correlation_angle(c_re, c_im)
            assert 0 <= got < 1024
            error = (got - exact + 512.0) % 1024.0 - 512.0
            limit = 3.0 if bits > 8 else 1024.0 / (2.0 * np.pi) * 2.0 ** (1 - bits) + 3.0
            assert abs(error) <= limit, (c_re, c_im, got, exact)


def test_correlation_shift_per_polarization():
    # a strong polarization does not coarsen the scaling of a weak one
    rng = np.random.default_rng(37)
    cfg = dict(tap.DEFAULT_CFG, acq_max_pass=1)
    channel = np.array([1.0, 0.0, 0.5625, 0.0, -0.3125])
    for degrees in ((30, 250), (140, 320), (275, 95)):
        x, _ = preamble_capture(channel, np.deg2rad(degrees[0]), 400.0, rng)
        _, y = preamble_capture(channel, np.deg2rad(degrees[1]), 3.0, rng)
        strong, weak = tap.centre_correlation(x, y, tap.training_target(cfg))
        assert max(map(abs, strong)) >= 1 << 25 and max(map(abs, weak)) < 1 << 20
        angles = tap.acquisition(x, y, 0, cfg, 8)[0].angles
        for angle, phase in zip(angles, degrees):
            assert abs(angle_error(angle, phase)) <= 6.0, (degrees, angles)


def test_zero_correlation_keeps_initial_set():
    silent = np.zeros((128, 2), dtype=np.int64)
    assert tap.correlation_angle(0, 0) == 0
    assert np.array_equal(tap.turned_taps((0, 0)), tap.meq.initial_taps())
    cfg = dict(tap.DEFAULT_CFG, acq_max_pass=1)
    passes = tap.acquisition(silent, silent, 0, cfg, 2)
    assert passes[0].angles == (0, 0)
    # a silent capture only leaks the centre taps, by 2048 / 64
    leaked = tap.meq.initial_taps()
    leaked[leaked != 0] -= 32
    assert np.array_equal(passes[0].standby, leaked)


def test_zero_correlation_of_one_polarization():
    # a silent polarization keeps the initial centre tap, and the other one
    # is still turned by its own phase
    rng = np.random.default_rng(29)
    cfg = dict(tap.DEFAULT_CFG, acq_max_pass=1)
    silent = np.zeros((128, 2), dtype=np.int64)
    channel = np.array([1.0, 0.0, 0.5625, 0.0, -0.3125])
    for degrees in (60, 200):
        x, y = preamble_capture(channel, np.deg2rad(degrees), 10.0, rng)
        for live, captures in ((0, (x, silent)), (1, (silent, y))):
            angles = tap.acquisition(*captures, 0, cfg, 8)[0].angles
            assert angles[1 - live] == 0, (degrees, live, angles)
            assert abs(angle_error(angles[live], degrees)) <= 6.0, (degrees, live, angles)
            centre = tap.turned_taps(angles)[:, :, tap.meq.FIR_CENTRE]
            initial = tap.meq.initial_taps()[:, :, tap.meq.FIR_CENTRE]
            assert np.array_equal(centre[1 - live, 1 - live], initial[1 - live, 1 - live])


def test_turned_set_magnitude():
    for angle in range(1024):
        other = (angle * 37 + 301) % 1024
        taps = tap.turned_taps((angle, other))
        centre = taps[:, :, tap.meq.FIR_CENTRE]
        assert np.count_nonzero(taps) == np.count_nonzero(centre[[0, 1], [0, 1]])
        for p, value in enumerate((angle, other)):
            assert abs(np.hypot(*centre[p, p]) - 2048.0) <= 1.5
            assert np.array_equal(centre[p, p], tap.turned_taps((value, value))[0, 0, 5])
        assert np.array_equal(centre[0, 1], [0, 0]) and np.array_equal(centre[1, 0], [0, 0])


def test_turned_set_two_angles():
    # each polarization's centre tap follows its own angle alone
    assert tap.meq.FIR_CENTRE == 5
    taps = tap.turned_taps((0, 512))
    assert taps[0, 0, 5].tolist() == [2048, 0]
    assert taps[1, 1, 5].tolist() == [-2048, 0]
    taps = tap.turned_taps((256, 768))
    assert taps[0, 0, 5].tolist() == [0, 2048]
    assert taps[1, 1, 5].tolist() == [0, -2048]


def test_turned_set_takes_out_carrier_phase():
    # a capture turned by phi gives A_p near -phi on both polarizations
    rng = np.random.default_rng(17)
    cfg = dict(tap.DEFAULT_CFG, acq_max_pass=1)
    for degrees in range(0, 360, 15):
        phase = np.deg2rad(degrees)
        x, y = preamble_capture(np.array([1.0, 0.0, 0.5625, 0.0, -0.3125]), phase, 10.0, rng)
        angles = tap.acquisition(x, y, 0, cfg, 8)[0].angles
        for angle in angles:
            assert abs(angle_error(angle, degrees)) <= 6.0, (degrees, angles)


def test_turned_set_takes_out_each_polarization_phase():
    # polarizations up to half a turn apart, as a retardance leaves them,
    # give A_p near -phi_p each
    rng = np.random.default_rng(31)
    cfg = dict(tap.DEFAULT_CFG, acq_max_pass=1)
    channel = np.array([1.0, 0.0, 0.5625, 0.0, -0.3125])
    for first in range(0, 360, 30):
        for apart in (90, 150, 172, 180, 194):
            degrees = (first, first + apart)
            x, y = preamble_capture(channel, np.deg2rad(degrees), 10.0, rng)
            angles = tap.acquisition(x, y, 0, cfg, 8)[0].angles
            for angle, phase in zip(angles, degrees):
                assert abs(angle_error(angle, phase)) <= 6.0, (degrees, angles)


def test_acquisition_phase_independent():
    # the same capture at eight carrier phases ends at about the same MSE
    cfg = dict(tap.DEFAULT_CFG)
    results = []
    for degrees in range(0, 360, 45):
        rng = np.random.default_rng(19)
        x, y = preamble_capture(np.array([1.0, 0.0, 0.5625, 0.0, -0.3125]),
                                np.deg2rad(degrees), 16.0, rng)
        results.append(tap.acquisition(x, y, 0, cfg, 8)[-1].mse)
    assert max(results) <= 2 * min(results) + 4, results


def test_step_schedule():
    cfg = dict(tap.DEFAULT_CFG, mu_trk_log2=8)
    assert [tap.step_shift(cfg, u) for u in (1, 256, 257, 511)] == [6, 6, 8, 8]
    cfg = dict(cfg, mu_trk_log2=0)
    assert tap.step_shift(cfg, 1) == 0


def test_target_changed():
    base = dict(tap.DEFAULT_CFG)
    assert not tap.target_changed(base, dict(base))
    assert tap.target_changed(base, dict(base, train_h2=-41))
    assert tap.target_changed(base, dict(base, train_three_tap=0))
    assert tap.target_changed(base, dict(base, tgt_three_tap=0))
    assert tap.target_changed(base, dict(base, tgt_ls_mode=0))
    assert not tap.target_changed(base, dict(base, tgt_h21=5, mu_trk_log2=3, div_run=2))
    fixed = dict(base, tgt_ls_mode=0)
    assert tap.target_changed(fixed, dict(fixed, tgt_h21=5))


def test_pilot_target_by_dimension():
    target = tap.TrackTarget(1, ((128, 10, 1), (128, 20, 2), (128, 30, 3), (128, 40, 4)))
    levels = np.zeros((2, 3, 2), dtype=np.int64)
    levels[:, 0] = 1     # pilot 93
    levels[:, 1] = 2     # pilot 94
    levels[:, 2] = 3     # pilot 95
    d = tap.pilot_target(target, levels, 95)
    assert d.tolist() == [[128 * 3 + 10 * 2 + 1, 128 * 3 + 20 * 2 + 2],
                          [128 * 3 + 30 * 2 + 3, 128 * 3 + 40 * 2 + 4]]
    two = tap.TrackTarget(0, ((128, 10, 0),) * 4)
    assert tap.known_positions(two) == (94, 95)
    assert tap.pilot_target(two, levels, 94).tolist() == [[128 * 2 + 10] * 2] * 2


def test_cfg_track_target():
    cfg = dict(tap.DEFAULT_CFG, train_h0=100, train_h1=50, train_h2=-25)
    target = tap.cfg_track_target(cfg)
    assert target.three_tap == 1 and target.c[0] == (128, 64, -32)
    fixed = dict(cfg, tgt_ls_mode=0, tgt_three_tap=0, tgt_h00=64, tgt_h01=32, tgt_h02=99)
    target = tap.cfg_track_target(fixed)
    assert target.three_tap == 0 and target.c[0] == (128, 64, 0)
