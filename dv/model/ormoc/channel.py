# =============================================================================
# channel.py : faster-than-Nyquist dual-polarization channel generator
# =============================================================================
"""Input beats of the block from a modelled optical subcarrier.

Symbols leave every tau * T0 through a root-raised-cosine pulse designed for
T0 (rolloff 0.1), pass a frequency offset, Wiener phase noise and a
polarization rotation, gain white noise, and reach a matched root-raised-
cosine filter sampled twice per symbol period tau * T0.  The samples are
scaled by a fixed gain, rounded half up and saturated to 8-bit I and Q.

Beat file format (write_beats, read_beats).  One line per beat, decimal
integers separated by single spaces: the valid bit, then for polarization X
and then Y, sample 0 to 2 * SYM_PER_CLK - 1, the real part then the
imaginary part.  A line therefore holds 1 + 8 * SYM_PER_CLK values.  Samples
2m and 2m + 1 belong to symbol m of the beat.  A beat with valid 0 carries
no samples and is written with zeros.
"""

from dataclasses import dataclass, field

import numpy as np

from . import fixed
from . import frame

# =============================================================================
# Constants
# =============================================================================

SYMBOL_RATE     = 3.2e9
ROLLOFF         = 0.1
SYMBOL_ENERGY   = 10.0  # mean energy of the 16QAM constellation
RX_W            = 8
DEFAULT_GAIN    = 10.0
PULSE_SPAN      = 64  # symbol periods kept on either side of a pulse
SPECTRUM_POINTS = 4096

BEAT_FIELDS = ("x", "y")


# =============================================================================
# Pulses
# =============================================================================

def rrc_spectrum(freq, rolloff=ROLLOFF):
    """Root-raised-cosine amplitude spectrum, frequency in units of 1/T0.

    Normalized so that the raised cosine peaks at 1 at t = 0.
    """
    freq = np.abs(np.asarray(freq, dtype=np.float64))
    inner = (1.0 - rolloff) / 2.0
    outer = (1.0 + rolloff) / 2.0
    roll = np.cos(np.pi / (2.0 * rolloff) * (freq - inner))
    return np.where(freq <= inner, 1.0, np.where(freq < outer, roll, 0.0))


def _spectrum_grid(rolloff):
    edge = (1.0 + rolloff) / 2.0
    step = 2.0 * edge / SPECTRUM_POINTS
    return -edge + step * (np.arange(SPECTRUM_POINTS) + 0.5), step


def pulse(times, rolloff=ROLLOFF, shift=0.0):
    """End-to-end pulse of the transmit and matched filters at times (units
    of T0) when the carrier is offset by shift (units of 1/T0) between them.

    The spectrum is P(f) P(f + shift), so shift = 0 gives the raised cosine.
    The result is complex for a nonzero shift.
    """
    freq, step = _spectrum_grid(rolloff)
    weight = rrc_spectrum(freq, rolloff) * rrc_spectrum(freq + shift, rolloff) * step
    times = np.asarray(times, dtype=np.float64)
    return np.exp(2j * np.pi * np.multiply.outer(times, freq)) @ weight


def rrc(times, rolloff=ROLLOFF):
    """Root-raised-cosine impulse response at times (units of T0)."""
    freq, step = _spectrum_grid(rolloff)
    weight = rrc_spectrum(freq, rolloff) * step
    times = np.asarray(times, dtype=np.float64)
    return (np.exp(2j * np.pi * np.multiply.outer(times, freq)) @ weight).real


def raised_cosine(times, rolloff=ROLLOFF):
    """Closed form of the raised cosine, undefined at |t| = 1 / (2 rolloff)."""
    times = np.asarray(times, dtype=np.float64)
    return np.sinc(times) * np.cos(np.pi * rolloff * times) / (1.0 - (2.0 * rolloff * times) ** 2)


# Taps by their arguments. A generator that draws many short channels asks
# for the same taps each time, and each set takes a large transform.
_taps_cache = {}


def _cached_taps(key, build):
    if key not in _taps_cache:
        _taps_cache[key] = build()
    return _taps_cache[key].copy()


def signal_taps(tau, rolloff=ROLLOFF, shift=0.0, timing_offset=0.0):
    """Taps g[m], m = -2 * PULSE_SPAN .. 2 * PULSE_SPAN, of the sampled pulse at
    (m / 2 + timing_offset) symbol periods."""
    def build():
        half_periods = np.arange(-2 * PULSE_SPAN, 2 * PULSE_SPAN + 1)
        return pulse((half_periods / 2.0 + timing_offset) * tau, rolloff, shift)
    return _cached_taps(("signal", float(tau), float(rolloff), float(shift),
                         float(timing_offset)), build)


def noise_taps(tau, rolloff=ROLLOFF):
    """Filter that gives white noise the autocorrelation of the matched
    filter output at the sample spacing, scaled to unit power."""
    def build():
        half_periods = np.arange(-2 * PULSE_SPAN, 2 * PULSE_SPAN + 1)
        taps = rrc(half_periods * tau / 2.0, rolloff)
        return taps / np.sqrt(np.sum(taps ** 2))
    return _cached_taps(("noise", float(tau), float(rolloff)), build)


# =============================================================================
# Polarization
# =============================================================================

def rotation_matrix(theta, phi=0.0):
    """Unitary Jones matrix of rotation angle theta and retardance phi."""
    c = np.cos(theta)
    s = np.sin(theta)
    return np.array([[c, -s * np.exp(-1j * phi)],
                     [s * np.exp(1j * phi), c]], dtype=np.complex128)


def retarded_rotation(retardance, theta, phi=0.0):
    """diag(exp(j d/2), exp(-j d/2)) times rotation_matrix(theta, phi), with
    the retardance d in radians."""
    half = retardance / 2.0
    delay = np.diag([np.exp(1j * half), np.exp(-1j * half)])
    return delay @ rotation_matrix(theta, phi)


def random_unitary(rng):
    """Haar-distributed 2x2 unitary matrix."""
    gauss = rng.normal(size=(2, 2)) + 1j * rng.normal(size=(2, 2))
    q, r = np.linalg.qr(gauss)
    return q * (np.diag(r) / np.abs(np.diag(r)))


def _jones(rotation, rng):
    if rotation is None:
        return np.eye(2, dtype=np.complex128)
    if isinstance(rotation, str):
        if rotation != "random":
            raise ValueError(f"unknown rotation {rotation!r}")
        return random_unitary(rng)
    rotation = np.asarray(rotation)
    if rotation.shape == (2, 2):
        return rotation.astype(np.complex128)
    return rotation_matrix(*rotation)


def drift_angles(drifts, count, sample_period):
    """Angle and retardance of the drifting rotation at every sample."""
    theta = np.zeros(2 * count)
    phi = np.zeros(2 * count)
    elapsed = np.arange(2 * count) * sample_period
    for drift in drifts:
        stop = count if drift.stop is None else min(drift.stop, count)
        begin = 2 * min(max(drift.start, 0), count) * sample_period
        end = 2 * max(stop, 0) * sample_period
        span = np.clip(elapsed, begin, max(begin, end)) - begin
        theta += drift.rate * span
        phi += drift.phi_rate * span
    return theta, phi


def apply_drift(signal, theta, phi):
    """Rotate the (2, samples) signal by rotation_matrix(theta, phi) per sample."""
    c = np.cos(theta)
    s = np.sin(theta)
    x, y = signal
    return np.stack([c * x - s * np.exp(-1j * phi) * y, s * np.exp(1j * phi) * x + c * y])


# =============================================================================
# Events
# =============================================================================

@dataclass
class Blank:
    """Symbols start .. start + length - 1 carry no signal (and no noise when
    noise is False)."""

    start: int
    length: int
    noise: bool = True


@dataclass
class PhaseStep:
    """Carrier phase steps by step radians from this symbol on."""

    symbol: int
    step: float = np.pi / 2


@dataclass
class NoiseBurst:
    """Extra white noise of the given Es/N0 on the listed symbols."""

    symbols: np.ndarray
    es_n0_db: float


@dataclass
class Change:
    """New polarization rotation and/or frequency offset from this symbol on.

    rotation takes the same forms as in generate().  The carrier phase stays
    continuous across a change.
    """

    symbol: int
    rotation: object = None
    freq_offset: float | None = None


@dataclass
class RotationDrift:
    """Polarization rotation that turns from symbol start on, by rate radians
    a second in angle and phi_rate radians a second in retardance, until
    symbol stop (None for the end), on top of the fixed rotation."""

    start: int
    rate: float
    phi_rate: float = 0.0
    stop: int | None = None


# =============================================================================
# Ground truth
# =============================================================================

@dataclass
class Truth:
    """What was sent and how, one entry per stream symbol unless noted."""

    x: np.ndarray            # transmitted complex levels
    y: np.ndarray
    bits: np.ndarray         # (N, 8) in the LLR order of a symbol
    superframe: np.ndarray   # superframe 0 holds stream symbol 0
    position: np.ndarray     # position within the superframe
    kind: np.ndarray         # frame.KIND_*
    segment: np.ndarray      # -1 in the preamble
    index: np.ndarray        # index within the segment or preamble
    phase: np.ndarray        # carrier phase at sample 2m, radians, unwrapped
    sample_phase: np.ndarray  # (2N,) carrier phase of every sample
    freq_offset: np.ndarray  # Hz
    jones: np.ndarray        # (N, 2, 2) polarization rotation
    blanked: np.ndarray      # signal removed
    beat: np.ndarray         # beat index in the output, gaps counted
    lane: np.ndarray         # symbol within the beat
    samples_x: np.ndarray    # (2N,) complex samples before gain and rounding
    samples_y: np.ndarray
    noise_var: float         # complex noise variance per sample, 0 when noiseless
    gain: float
    tau: float
    sym_per_clk: int
    frame_offset: int
    events: list = field(default_factory=list)

    def preamble_starts(self):
        """Stream indices of the first symbol of every whole preamble."""
        starts = np.flatnonzero(self.position == 0)
        return starts[starts + frame.PRE_SYM <= len(self.position)]

    def levels(self, dim):
        """Real levels of dimension dim (0 X I, 1 X Q, 2 Y I, 3 Y Q)."""
        source = self.x if dim < 2 else self.y
        part = source.real if dim % 2 == 0 else source.imag
        return np.rint(part).astype(np.int64)


# =============================================================================
# Convolution
# =============================================================================

def _fast_length(count):
    """Smallest length of at least count whose only prime factors are 2, 3,
    5, 7 and 11."""
    length = count
    while True:
        rest = length
        for prime in (2, 3, 5, 7, 11):
            while rest % prime == 0:
                rest //= prime
        if rest == 1:
            return length
        length += 1


def _spectrum(values, length):
    """Complex FFT of length points along the last axis."""
    if np.iscomplexobj(values):
        return np.fft.fft(values, length, axis=-1)
    half = np.fft.rfft(values, length, axis=-1)
    mirror = np.conj(half[..., 1:length - half.shape[-1] + 1][..., ::-1])
    return np.concatenate([half, mirror], axis=-1)


def _convolve(first, second, valid=False):
    """Full (or valid) linear convolution along the last axis, by FFT.

    A real input takes the real transform completed by its conjugate mirror,
    as SciPy's fftconvolve does, so both give the same bits.
    """
    count = first.shape[-1] + second.shape[-1] - 1
    length = _fast_length(count)
    result = np.fft.ifft(_spectrum(first, length) * _spectrum(second, length), length,
                         axis=-1)[..., :count]
    if valid:
        skip = second.shape[-1] - 1
        result = result[..., skip:first.shape[-1]]
    return result.copy()


# =============================================================================
# Generator
# =============================================================================

def _segments(num_symbols, initial, changes):
    """Symbol ranges with their (jones, freq_offset), in order.

    changes holds (symbol, jones or None, freq_offset or None) tuples.
    """
    bounds = [(0, initial)]
    current = initial
    for symbol, jones, offset in sorted(changes, key=lambda item: item[0]):
        current = (current[0] if jones is None else jones,
                   current[1] if offset is None else float(offset))
        bounds.append((symbol, current))
    ranges = []
    for number, (start, setting) in enumerate(bounds):
        end = bounds[number + 1][0] if number + 1 < len(bounds) else num_symbols
        start = min(max(start, 0), num_symbols)
        end = min(max(end, start), num_symbols)
        ranges.append((start, end, setting))
    return ranges


def _colored_noise(rng, count, taps):
    white = (rng.normal(size=count + len(taps) - 1)
             + 1j * rng.normal(size=count + len(taps) - 1)) / np.sqrt(2.0)
    return _convolve(white, taps, valid=True)


def _gap_index(num_beats, gaps):
    """Output index of every valid beat after the gaps are inserted."""
    extra = np.zeros(num_beats + 1, dtype=np.int64)
    for before, count in gaps:
        if not 0 <= before <= num_beats:
            raise ValueError(f"gap before beat {before} outside 0..{num_beats}")
        extra[before] += count
    shift = np.cumsum(extra)
    return np.arange(num_beats) + shift[:num_beats], num_beats + shift[num_beats]


def random_gaps(rng, num_beats, probability, max_length=4):
    """Gap list with a gap of 1..max_length beats before each valid beat with
    the given probability."""
    where = np.flatnonzero(rng.random(num_beats) < probability)
    lengths = rng.integers(1, max_length + 1, size=len(where))
    return [(int(before), int(count)) for before, count in zip(where, lengths)]


def beat_dtype(sym_per_clk):
    samples = 2 * sym_per_clk
    return np.dtype([("valid", np.bool_),
                     ("x", np.int8, (samples, 2)),
                     ("y", np.int8, (samples, 2))])


def _carrier_phase(ranges, pad, count, phase, linewidth, sample_period, events, rng):
    """Carrier phase of every padded sample, anchored at stream sample 0."""
    padded = count + 2 * pad
    first = 2 * pad
    sample_freq = np.full(2 * padded, ranges[-1][2][1])
    sample_freq[:first] = ranges[0][2][1]
    for start, end, (_, offset) in ranges:
        sample_freq[2 * (pad + start):2 * (pad + end)] = offset
    carrier = 2.0 * np.pi * sample_period * np.concatenate(([0.0], np.cumsum(sample_freq[:-1])))

    # initial phase and Wiener walk
    if isinstance(phase, str):
        if phase != "random":
            raise ValueError(f"unknown phase {phase!r}")
        phase = rng.uniform(-np.pi, np.pi)
    carrier += float(phase) - carrier[first]
    if linewidth > 0.0:
        walk = np.cumsum(rng.normal(scale=np.sqrt(2.0 * np.pi * linewidth * sample_period),
                                    size=2 * padded))
        carrier += walk - walk[first]

    for step in (event for event in events if isinstance(event, PhaseStep)):
        carrier[2 * (pad + step.symbol):] += step.step
    return carrier


def _signal(stream, ranges, pad, carrier, tau, rolloff, timing_offset, filter_rate):
    """Filtered, offset and rotated signal of the stream samples, and its mean
    power per complex sample.  filter_rate is the symbol rate when the offset
    acts ahead of the matched filter, else None."""
    padded = len(stream.x)
    count = padded - 2 * pad
    span = 2 * PULSE_SPAN
    upsampled = np.zeros((2, 2 * padded), dtype=np.complex128)
    upsampled[0, 0::2] = stream.x
    upsampled[1, 0::2] = stream.y
    signal = np.zeros((2, 2 * count), dtype=np.complex128)
    mean_power = 0.0
    for start, end, (jones, offset) in ranges:
        if end <= start:
            continue
        shift = 0.0 if filter_rate is None else offset / (tau * filter_rate)
        taps = signal_taps(tau, rolloff, shift, timing_offset)
        window = slice(2 * (pad + start), 2 * (pad + end))
        filtered = _convolve(upsampled, taps[None, :])[:, span:span + 2 * padded]
        rotated = np.exp(1j * carrier[window]) * filtered[:, window]
        signal[:, 2 * start:2 * end] = jones @ rotated
        mean_power += (end - start) * SYMBOL_ENERGY * np.sum(np.abs(taps) ** 2) / 2.0
    return signal, mean_power / count


def generate(seed, num_symbols, sym_per_clk=8, tau=0.85, es_n0_db=None, snr_db=None,
             freq_offset=0.0, linewidth=0.0, rotation=None, phase=0.0,
             gain=DEFAULT_GAIN, timing_offset=0.0, frame_offset=0,
             frame_config=frame.FrameConfig(), data_levels=frame.LEVELS,
             events=(), gaps=(), offset_before_filter=False, rolloff=ROLLOFF,
             symbol_rate=SYMBOL_RATE):
    """Beats and ground truth of num_symbols symbols (rounded up to whole beats).

    seed          integer seed; data, noise, phase noise and rotation draw from
                  separate streams, so a change of Es/N0 keeps the data
    tau           acceleration factor, symbol period tau * T0
    es_n0_db      Es/N0 with Es the 16QAM mean energy (10) and N0 the noise
                  variance of a complex matched-filter sample
    snr_db        alternative to es_n0_db: mean signal power over mean noise
                  power of the samples
    freq_offset   carrier offset in Hz
    linewidth     combined laser linewidth in Hz (Wiener phase noise)
    rotation      None, "random", (theta, phi) or a 2x2 Jones matrix
    phase         initial carrier phase in radians, or "random"
    frame_offset  superframe position of stream symbol 0 (0..12351)
    events        Blank, PhaseStep, NoiseBurst, Change and RotationDrift items
    gaps          (valid beat index, count) pairs: count beats with valid low
                  are inserted before that valid beat
    offset_before_filter
                  apply the offset ahead of the matched filter, which then
                  cuts part of the band, instead of to its output
    """
    if es_n0_db is not None and snr_db is not None:
        raise ValueError("give es_n0_db or snr_db, not both")
    if not 0 <= frame_offset < frame.SF_SYM:
        raise ValueError("frame_offset outside the superframe")

    data_seed, noise_seed, phase_seed, rotation_seed = np.random.SeedSequence(seed).spawn(4)
    data_rng = np.random.default_rng(data_seed)
    noise_rng = np.random.default_rng(noise_seed)
    phase_rng = np.random.default_rng(phase_seed)
    rotation_rng = np.random.default_rng(rotation_seed)

    num_beats = -(-num_symbols // sym_per_clk)
    count = num_beats * sym_per_clk
    pad = PULSE_SPAN + 1
    padded = count + 2 * pad
    sample_period = 1.0 / (2.0 * symbol_rate)

    # symbols, padded on both sides to settle the filters
    stream = frame.stream_symbols(data_rng, frame_offset - pad, padded, frame_config,
                                  data_levels)
    keep = slice(pad, pad + count)
    samples_keep = slice(2 * pad, 2 * (pad + count))

    # polarization and offset per symbol range
    initial = (_jones(rotation, rotation_rng), float(freq_offset))
    changes = [(change.symbol,
                None if change.rotation is None else _jones(change.rotation, rotation_rng),
                change.freq_offset)
               for change in events if isinstance(change, Change)]
    ranges = _segments(count, initial, changes)

    carrier = _carrier_phase(ranges, pad, count, phase, linewidth, sample_period, events,
                             phase_rng)
    signal, mean_power = _signal(stream, ranges, pad, carrier, tau, rolloff, timing_offset,
                                 symbol_rate if offset_before_filter else None)

    # drifting rotation after the fixed one
    drifts = [event for event in events if isinstance(event, RotationDrift)]
    theta, phi = drift_angles(drifts, count, sample_period)
    if drifts:
        signal = apply_drift(signal, theta, phi)

    # white noise through the matched filter
    if es_n0_db is not None:
        noise_var = SYMBOL_ENERGY / 10.0 ** (es_n0_db / 10.0)
    elif snr_db is not None:
        noise_var = mean_power / 10.0 ** (snr_db / 10.0)
    else:
        noise_var = 0.0
    shaping = noise_taps(tau, rolloff)
    noise = np.array([_colored_noise(noise_rng, 2 * count, shaping) for _ in BEAT_FIELDS])
    noise *= np.sqrt(noise_var)

    # blanking and noise bursts
    blanked = np.zeros(count, dtype=bool)
    for blank in (e for e in events if isinstance(e, Blank)):
        low = min(max(blank.start, 0), count)
        high = min(max(blank.start + blank.length, low), count)
        blanked[low:high] = True
        signal[:, 2 * low:2 * high] = 0.0
        if not blank.noise:
            noise[:, 2 * low:2 * high] = 0.0
    for burst in (e for e in events if isinstance(e, NoiseBurst)):
        symbols = np.asarray(burst.symbols, dtype=np.int64)
        symbols = symbols[(symbols >= 0) & (symbols < count)]
        positions = np.concatenate([2 * symbols, 2 * symbols + 1])
        burst_var = SYMBOL_ENERGY / 10.0 ** (burst.es_n0_db / 10.0)
        noise[:, positions] += np.sqrt(burst_var / 2.0) * (
            noise_rng.normal(size=(2, len(positions)))
            + 1j * noise_rng.normal(size=(2, len(positions))))

    received = signal + noise

    # gain, rounding and saturation
    quantized = fixed.saturate(fixed.round_float(gain * np.stack(
        [received.real, received.imag], axis=-1)), RX_W)

    # beats and gaps
    position, total = _gap_index(num_beats, gaps)
    beats = np.zeros(total, dtype=beat_dtype(sym_per_clk))
    beats["valid"][position] = True
    for number, name in enumerate(BEAT_FIELDS):
        beats[name][position] = quantized[number].reshape(num_beats, 2 * sym_per_clk, 2)

    # ground truth
    symbol_jones = np.empty((count, 2, 2), dtype=np.complex128)
    symbol_freq = np.empty(count)
    for start, end, (jones, offset) in ranges:
        symbol_jones[start:end] = jones
        symbol_freq[start:end] = offset
    if drifts:
        for m in range(count):
            symbol_jones[m] = rotation_matrix(theta[2 * m], phi[2 * m]) @ symbol_jones[m]
    symbol_index = np.arange(count)
    truth = Truth(
        x=stream.x[keep], y=stream.y[keep],
        bits=frame.symbol_bits(stream.x[keep], stream.y[keep]),
        superframe=stream.superframe[keep], position=stream.position[keep],
        kind=stream.kind[keep], segment=stream.segment[keep], index=stream.index[keep],
        phase=carrier[samples_keep][0::2], sample_phase=carrier[samples_keep],
        freq_offset=symbol_freq, jones=symbol_jones,
        blanked=blanked, beat=position[symbol_index // sym_per_clk],
        lane=symbol_index % sym_per_clk,
        samples_x=received[0], samples_y=received[1], noise_var=noise_var, gain=gain,
        tau=tau, sym_per_clk=sym_per_clk, frame_offset=frame_offset, events=list(events))
    return beats, truth


# =============================================================================
# Beat files
# =============================================================================

def beat_rows(beats):
    """Integer rows of the beat file format, shape (beats, 1 + 8 * SYM_PER_CLK)."""
    columns = [beats["valid"].astype(np.int64)[:, None]]
    for name in BEAT_FIELDS:
        samples = beats[name].astype(np.int64)
        samples = np.where(beats["valid"][:, None, None], samples, 0)
        columns.append(samples.reshape(len(beats), -1))
    return np.concatenate(columns, axis=1)


def write_beats(path, beats):
    np.savetxt(path, beat_rows(beats), fmt="%d", delimiter=" ")


def read_beats(path, sym_per_clk):
    rows = np.loadtxt(path, dtype=np.int64, ndmin=2)
    samples = 2 * sym_per_clk
    if rows.shape[1] != 1 + 4 * samples:
        raise ValueError(f"{path}: {rows.shape[1]} values a line, "
                         f"expected {1 + 4 * samples}")
    beats = np.zeros(len(rows), dtype=beat_dtype(sym_per_clk))
    beats["valid"] = rows[:, 0] != 0
    beats["x"] = rows[:, 1:1 + 2 * samples].reshape(-1, samples, 2)
    beats["y"] = rows[:, 1 + 2 * samples:].reshape(-1, samples, 2)
    return beats


def beat_samples(beats, name):
    """Complex samples of one polarization of the valid beats, flattened."""
    valid = beats[beats["valid"]][name].astype(np.float64)
    return (valid[..., 0] + 1j * valid[..., 1]).ravel()
