# =============================================================================
# test_channel.py : self-tests of the channel generator
# =============================================================================

import tempfile
from pathlib import Path

import numpy as np

from ormoc import channel, fixed, frame

SAMPLE_PERIOD = 1.0 / (2.0 * channel.SYMBOL_RATE)


def _direct(symbols, tau, timing_offset=0.0):
    """Matched-filter samples by the closed-form raised cosine."""
    count = len(symbols)
    times = (np.arange(2 * count)[:, None] / 2.0 + timing_offset - np.arange(count)) * tau
    return channel.raised_cosine(times) @ symbols


def _pair(truth):
    return np.array([truth.samples_x, truth.samples_y])


def test_pulse_is_raised_cosine():
    times = np.linspace(-30.0, 30.0, 3001)
    times = times[np.abs(np.abs(times) - 5.0) > 0.05]
    error = np.abs(channel.pulse(times) - channel.raised_cosine(times))
    assert error.max() < 1e-6
    assert abs(channel.pulse([0.0])[0] - 1.0) < 1e-9
    assert np.abs(channel.pulse(np.arange(1, 20))).max() < 1e-6


def test_noise_taps_autocorrelation():
    for tau in (0.85, 0.9):
        taps = channel.noise_taps(tau)
        for lag in range(6):
            measured = np.dot(taps[:len(taps) - lag], taps[lag:])
            assert abs(measured - channel.raised_cosine(lag * tau / 2.0)) < 2e-3


def test_noiseless_samples_and_rounding():
    for tau, sym_per_clk, offset, timing in ((0.85, 8, 12345, 0.0), (0.9, 2, 7, 0.1)):
        beats, truth = channel.generate(21, 900, sym_per_clk=sym_per_clk, tau=tau,
                                        frame_offset=offset, timing_offset=timing)
        assert truth.position[0] == offset
        reference = _direct(truth.x, tau, timing)
        middle = slice(300, 2 * len(truth.x) - 300)
        assert np.abs(truth.samples_x[middle] - reference[middle]).max() < 5e-3
        expected = fixed.saturate(fixed.round_float(truth.gain * truth.samples_x.real), 8)
        received = channel.beat_samples(beats, "x")
        assert np.array_equal(received.real, expected)
        assert beats["x"].shape == (len(truth.x) // sym_per_clk, 2 * sym_per_clk, 2)


def test_noise_level_and_colour():
    _, clean = channel.generate(4, 20000, tau=0.85)
    _, noisy = channel.generate(4, 20000, tau=0.85, es_n0_db=10.0)
    assert np.array_equal(clean.x, noisy.x)
    noise = noisy.samples_x - clean.samples_x
    assert abs(np.mean(np.abs(noise) ** 2) / 1.0 - 1.0) < 0.03
    assert abs(noisy.noise_var - 1.0) < 1e-12
    lag_one = np.mean(noise[1:] * np.conj(noise[:-1])).real
    assert abs(lag_one - channel.raised_cosine(0.85 / 2.0)) < 0.03

    _, by_snr = channel.generate(4, 20000, tau=0.85, snr_db=12.0)
    noise = by_snr.samples_x - clean.samples_x
    ratio = np.mean(np.abs(clean.samples_x) ** 2) / np.mean(np.abs(noise) ** 2)
    assert abs(10.0 * np.log10(ratio) - 12.0) < 0.3


def test_frequency_offset_after_filter():
    _, reference = channel.generate(8, 3000, phase=0.4)
    _, shifted = channel.generate(8, 3000, phase=0.4, freq_offset=-400e6)
    derotated = shifted.samples_x * np.exp(-1j * shifted.sample_phase)
    assert np.abs(derotated - reference.samples_x * np.exp(-0.4j)).max() < 1e-9
    step = np.diff(shifted.phase)
    assert np.allclose(step, 2.0 * np.pi * -400e6 / channel.SYMBOL_RATE)
    assert abs(shifted.phase[0] - 0.4) < 1e-12


def test_frequency_offset_before_filter():
    _, reference = channel.generate(8, 3000)
    _, shifted = channel.generate(8, 3000, freq_offset=400e6, offset_before_filter=True)
    derotated = shifted.samples_x * np.exp(-1j * shifted.sample_phase)
    correlation = np.vdot(reference.samples_x, derotated) / (
        np.linalg.norm(reference.samples_x) * np.linalg.norm(derotated))
    assert 0.9 < abs(correlation) < 0.999
    assert abs(np.angle(correlation)) < 0.05


def test_phase_noise_variance():
    linewidth = 50e6
    _, truth = channel.generate(9, 30000, linewidth=linewidth)
    increments = np.diff(truth.sample_phase)
    expected = 2.0 * np.pi * linewidth * SAMPLE_PERIOD
    assert abs(np.var(increments) / expected - 1.0) < 0.05


def test_rotation():
    _, plain = channel.generate(10, 2000)
    _, rotated = channel.generate(10, 2000, rotation=(0.7, 1.1))
    jones = channel.rotation_matrix(0.7, 1.1)
    assert np.allclose(jones @ jones.conj().T, np.eye(2))
    assert np.abs(_pair(rotated) - jones @ _pair(plain)).max() < 1e-9
    _, haar = channel.generate(10, 200, rotation="random")
    assert np.allclose(haar.jones[0] @ haar.jones[0].conj().T, np.eye(2))
    assert not np.allclose(haar.jones[0], np.eye(2))


def test_change_of_rotation_and_offset():
    at = 1000
    event = channel.Change(at, rotation=(0.3, 0.0), freq_offset=100e6)
    _, plain = channel.generate(12, 2000)
    _, changed = channel.generate(12, 2000, events=[event])
    jones = channel.rotation_matrix(0.3, 0.0)
    derotated = _pair(changed) * np.exp(-1j * changed.sample_phase)
    assert np.abs(derotated[:, 2 * at:] - jones @ _pair(plain)[:, 2 * at:]).max() < 1e-9
    assert np.abs(derotated[:, :2 * at] - _pair(plain)[:, :2 * at]).max() < 1e-9
    assert changed.freq_offset[at - 1] == 0.0 and changed.freq_offset[at] == 100e6
    assert np.allclose(changed.jones[at], jones)
    assert np.allclose(np.diff(changed.phase[:at]), 0.0)


def test_phase_step_and_blanking():
    step = channel.PhaseStep(500)
    blank = channel.Blank(800, 40, noise=False)
    _, plain = channel.generate(13, 1500)
    _, hit = channel.generate(13, 1500, events=[step, blank])
    assert abs(hit.phase[500] - hit.phase[499] - np.pi / 2) < 1e-12
    assert np.abs(hit.samples_x[1000:1600] - 1j * plain.samples_x[1000:1600]).max() < 1e-9
    assert np.abs(hit.samples_x[:1000] - plain.samples_x[:1000]).max() < 1e-9
    assert np.all(hit.samples_x[1600:1680] == 0) and np.all(hit.samples_y[1600:1680] == 0)
    assert hit.samples_x[1680] != 0 and hit.samples_x[1599] != 0
    assert np.abs(hit.samples_x[1680:] - 1j * plain.samples_x[1680:]).max() < 1e-9
    assert np.flatnonzero(hit.blanked).tolist() == list(range(800, 840))

    _, noisy_blank = channel.generate(13, 1500, es_n0_db=15.0, events=[channel.Blank(800, 400)])
    power = np.mean(np.abs(noisy_blank.samples_x[1600:2400]) ** 2)
    assert abs(power / noisy_blank.noise_var - 1.0) < 0.2


def test_noise_burst():
    _, truth = channel.generate(14, 3000, frame_offset=frame.SF_SYM - 500)
    start = int(truth.preamble_starts()[0])
    assert start == 500 and truth.kind[start] == frame.KIND_PREAMBLE
    burst = channel.NoiseBurst(np.arange(start + 10, start + 34), es_n0_db=0.0)
    _, hit = channel.generate(14, 3000, frame_offset=frame.SF_SYM - 500, events=[burst])
    extra = hit.samples_x - truth.samples_x
    inside = extra[2 * (start + 10):2 * (start + 34)]
    assert abs(np.mean(np.abs(inside) ** 2) / channel.SYMBOL_ENERGY - 1.0) < 0.35
    assert np.all(extra[:2 * (start + 10)] == 0) and np.all(extra[2 * (start + 34):] == 0)


def test_gaps_and_beat_index():
    gaps = [(0, 2), (5, 1), (12, 3)]
    beats, truth = channel.generate(15, 12 * 8, sym_per_clk=8, gaps=gaps)
    assert len(beats) == 12 + 6
    assert np.flatnonzero(~beats["valid"]).tolist() == [0, 1, 7, 15, 16, 17]
    assert np.all(beats["x"][~beats["valid"]] == 0)
    assert truth.beat[0] == 2 and truth.beat[5 * 8] == 8 and truth.lane[5 * 8 + 3] == 3
    assert np.all(beats["valid"][truth.beat])

    rng = np.random.default_rng(3)
    random = channel.random_gaps(rng, 1000, 0.1, max_length=3)
    assert 50 < len(random) < 150 and all(1 <= count <= 3 for _, count in random)


def test_beat_file_round_trip():
    for sym_per_clk in (2, 8):
        beats, _ = channel.generate(16, 40 * sym_per_clk, sym_per_clk=sym_per_clk,
                                    es_n0_db=5.0, gaps=[(3, 2)], gain=40.0)
        with tempfile.TemporaryDirectory() as folder:
            path = Path(folder) / "beats.txt"
            channel.write_beats(path, beats)
            lines = path.read_text(encoding="ascii").splitlines()
            assert len(lines) == len(beats)
            assert all(len(line.split()) == 1 + 8 * sym_per_clk for line in lines)
            assert lines[3].split() == ["0"] * (1 + 8 * sym_per_clk)
            first = [int(value) for value in lines[0].split()]
            assert first[1:3] == beats["x"][0][0].tolist()
            assert first[1 + 4 * sym_per_clk:3 + 4 * sym_per_clk] == beats["y"][0][0].tolist()
            assert np.array_equal(channel.read_beats(path, sym_per_clk), beats)
        assert beats["x"].min() == -128 and beats["x"].max() == 127


def test_seeds():
    first, _ = channel.generate(17, 400, es_n0_db=10.0, linewidth=1e6, rotation="random")
    again, _ = channel.generate(17, 400, es_n0_db=10.0, linewidth=1e6, rotation="random")
    other, _ = channel.generate(18, 400, es_n0_db=10.0, linewidth=1e6, rotation="random")
    assert np.array_equal(first, again)
    assert not np.array_equal(first["x"], other["x"])


def test_default_gain_headroom():
    beats, _ = channel.generate(19, 20000, es_n0_db=15.0, rotation="random",
                                freq_offset=300e6)
    samples = np.concatenate([beats["x"].ravel(), beats["y"].ravel()])
    assert np.mean((samples == 127) | (samples == -128)) < 1e-4
    assert 15.0 < np.std(samples.astype(float)) < 40.0


def test_truth_labels():
    _, truth = channel.generate(20, 13000, frame_offset=frame.SF_SYM - 37, sym_per_clk=8)
    start = truth.preamble_starts()
    assert start.tolist() == [37, 37 + frame.SF_SYM]
    assert truth.lane[37] == 37 % 8 and truth.superframe[37] == 1
    assert np.array_equal(truth.bits, frame.symbol_bits(truth.x, truth.y))
    assert np.array_equal(truth.levels(3), truth.y.imag.astype(int))
