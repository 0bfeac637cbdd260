# =============================================================================
# cfo.py : orm_cfo NCO, coarse estimate and fine frequency loop
# =============================================================================
"""Transaction-level model of orm_cfo, and the beat containers of links B to D.

The model walks the valid beats of link B in order.  Clocks do not appear:
a stream end, a coarse request and a drift are placed between beats, and
their clocks only have to respect the delivery rules of the specification.
"""

from dataclasses import dataclass, field
import math

import numpy as np

from . import common_ref
from . import fixed
from . import frame
from . import tag

# =============================================================================
# Constants
# =============================================================================

SEG_PER_SF     = frame.SEG_PER_SF
SEG_ID_MOD     = 512
NCO_W          = 32
FREQ_W         = 32
IDX_SHIFT      = 22
IDX_MOD        = 1024
QUARTER        = 256
SIN_SCALE      = 2048
DROT_W         = 10
RX_SHIFT       = 10
DROT_SHIFT     = 11
LAGS           = (1, 8)
ANGLE_IN_W     = 16
ANGLE_W        = 16
OMEGA_SHIFT    = 12
CFO_APPLY_SEG  = 4
FINE_KI_SHIFT  = 4
FINE_KP_SHIFT  = 2
FINE_D         = {8: 14, 2: 10}

SYNC_HUNT      = 0
SYNC_VERIFY    = 1
SYNC_LOCK      = 2
SYNC_FLYWHEEL  = 3

TAG_FIELDS = tag.FIELDS

ANGLE_CORDIC = common_ref.CordicConfig(rotate=False, in_w=ANGLE_IN_W, phase_w=ANGLE_W,
                                       iterations=16, guard=4)


# =============================================================================
# Geometry and tags
# =============================================================================

@dataclass(frozen=True)
class Geometry:
    sym_per_clk: int

    @property
    def samples(self):
        return 2 * self.sym_per_clk

    @property
    def pre_beats(self):
        return frame.PRE_SYM // self.sym_per_clk

    @property
    def seg_beats(self):
        return frame.SEG_SYM // self.sym_per_clk

    @property
    def sf_beats(self):
        return self.pre_beats + SEG_PER_SF * self.seg_beats

    @property
    def beat_w(self):
        return max(1, math.ceil(math.log2(self.seg_beats)))

    @property
    def fine_d(self):
        return FINE_D[self.sym_per_clk]


def segment_id(epoch, seg):
    return (SEG_PER_SF * int(epoch) + int(seg)) % SEG_ID_MOD


def id_before(a, b):
    """Segment a lies before segment b."""
    return 1 <= (b - a) % SEG_ID_MOD <= 255


@dataclass
class Beats:
    """Valid beats of one stream: tags (n, 9) in TAG_FIELDS order, pilots
    (n, 2, 3), hist (n, 2, 2), samples x and y (n, samples, 2) as re, im."""

    tags: np.ndarray
    pilots: np.ndarray
    hist: np.ndarray
    x: np.ndarray
    y: np.ndarray

    def __len__(self):
        return len(self.tags)

    def field(self, name):
        return self.tags[:, TAG_FIELDS.index(name)]

    def ids(self):
        return (SEG_PER_SF * self.field("epoch") + self.field("seg")) % SEG_ID_MOD

    def words(self, geometry):
        return [tag.word(geometry.sym_per_clk, self.tags[n], self.pilots[n], self.hist[n])
                for n in range(len(self))]

    def with_samples(self, x, y):
        return Beats(self.tags.copy(), self.pilots.copy(), self.hist.copy(), x, y)


def stream_tags(geometry, rng, superframes, first_epoch, matched, end_segments=None,
                good_probability=0.9, emit=1):
    """Tags of a stream that starts with a preamble and holds whole
    superframes, the last one cut after end_segments segments.  matched[i]
    is the flag of the preamble of superframe i.  Pilots and hist are random
    because every unit of the tests passes them unchanged."""
    g = geometry
    rows = []
    for index in range(superframes):
        epoch = (first_epoch + index) % 4
        segments = SEG_PER_SF
        if index == superframes - 1 and end_segments is not None:
            segments = end_segments
        for beat in range(g.pre_beats):
            rows.append((1, int(beat == 0), int(beat == g.pre_beats - 1), beat, 0, epoch,
                         int(matched[index]), 1, emit))
        for seg in range(segments):
            good = int(rng.random() < good_probability)
            for beat in range(g.seg_beats):
                rows.append((0, int(beat == 0), int(beat == g.seg_beats - 1), beat, seg,
                             epoch, int(matched[index]), good, emit))
    tags = np.array(rows, dtype=np.int64)
    count = len(tags)
    pilots = rng.integers(0, 4, size=(count, 2, 3))
    hist = rng.integers(0, 4, size=(count, 2, 2))
    return tags, pilots, hist


# =============================================================================
# Sine table and rotation
# =============================================================================

SIN_Q = np.array([math.floor(SIN_SCALE * math.sin(2.0 * math.pi * k / IDX_MOD) + 0.5)
                  for k in range(QUARTER + 1)], dtype=np.int64)


def quarter_wave_sin(index):
    index = np.asarray(index, dtype=np.int64) % IDX_MOD
    quadrant = index >> 8
    r = index & (QUARTER - 1)
    rising = SIN_Q[r]
    falling = SIN_Q[QUARTER - r]
    return np.select([quadrant == 0, quadrant == 1, quadrant == 2],
                     [rising, falling, -rising], -falling)


# whole period unfolded once, so a lookup is one index
SIN_FULL = quarter_wave_sin(np.arange(IDX_MOD))


def table_sin(index):
    return SIN_FULL[np.asarray(index, dtype=np.int64) % IDX_MOD]


def table_cos(index):
    return table_sin((np.asarray(index, dtype=np.int64) + QUARTER) % IDX_MOD)


def phase_index(phase):
    """IDX of a 32-bit phase."""
    phase = np.asarray(phase, dtype=np.int64)
    return ((phase + (1 << (IDX_SHIFT - 1))) >> IDX_SHIFT) % IDX_MOD


def derotate(samples, phase, shift):
    """Samples (..., 2) turned by exp(-j 2 pi phase / 2^32), rounded by shift
    bits and saturated to the DROT format."""
    samples = np.asarray(samples, dtype=np.int64)
    index = phase_index(phase)
    cos = table_cos(index)
    sin = table_sin(index)
    re = samples[..., 0]
    im = samples[..., 1]
    v_re = re * cos + im * sin
    v_im = im * cos - re * sin
    out = np.stack([v_re, v_im], axis=-1)
    return fixed.round_sat(out, shift, DROT_W)


def wrap32(value):
    return int(value) & 0xFFFFFFFF


def signed32(value):
    return fixed.to_signed(int(value), FREQ_W)


# =============================================================================
# Coarse estimate
# =============================================================================

def preamble_corners():
    """(2, 64) complex corners of the preamble with components +1 or -1."""
    bits = np.stack([frame.lfsr_bits(frame.PRE_LFSR_LEN, frame.PRE_LFSR_TAPS, seed,
                                     2 * frame.PRE_SYM).reshape(frame.PRE_SYM, 2)
                     for seed in (frame.PRE_SEED_X, frame.PRE_SEED_Y)]).astype(np.int64)
    return (1 - 2 * bits[..., 0]), (1 - 2 * bits[..., 1])


def lag_weights(lag):
    """W_L[n] for n = lag .. 63 as integer (re, im) arrays."""
    c_re, c_im = preamble_corners()
    now_re, now_im = c_re[:, lag:], c_im[:, lag:]
    old_re, old_im = c_re[:, :-lag], c_im[:, :-lag]
    prod_re = np.sum(now_re * old_re + now_im * old_im, axis=0)
    prod_im = np.sum(now_im * old_re - now_re * old_im, axis=0)
    return prod_re // 2, -prod_im // 2


def lag_correlation(symbols_x, symbols_y, lag):
    """C_L from the centre samples (64, 2) of both polarizations, exact."""
    w_re, w_im = lag_weights(lag)
    z_re = np.zeros(frame.PRE_SYM - lag, dtype=np.int64)
    z_im = np.zeros_like(z_re)
    for r in (symbols_x, symbols_y):
        r = np.asarray(r, dtype=np.int64)
        a_re, a_im = r[lag:, 0], r[lag:, 1]
        b_re, b_im = r[:-lag, 0], r[:-lag, 1]
        z_re += a_re * b_re + a_im * b_im
        z_im += a_im * b_re - a_re * b_im
    c_re = int(np.sum(w_re * z_re - w_im * z_im))
    c_im = int(np.sum(w_re * z_im + w_im * z_re))
    return c_re, c_im


def scale_to_16(c_re, c_im):
    def size(v):
        return (v if v >= 0 else ~v).bit_length()
    shift = max(0, max(size(c_re), size(c_im)) - (ANGLE_IN_W - 1))
    return c_re >> shift, c_im >> shift


def lag_angle(c_re, c_im):
    x, y = scale_to_16(c_re, c_im)
    return common_ref.cordic(ANGLE_CORDIC, x, y, 0)[2]


def coarse_frequency(pre_x, pre_y, sym_per_clk):
    """F_new and the intermediate values from the raw preamble beats
    (PRE_BEATS, samples, 2) of both polarizations."""
    centre_x = np.asarray(pre_x, dtype=np.int64)[:, 0::2, :].reshape(-1, 2)
    centre_y = np.asarray(pre_y, dtype=np.int64)[:, 0::2, :].reshape(-1, 2)
    if len(centre_x) != frame.PRE_SYM:
        raise ValueError("a preamble needs 64 symbols")
    corr = {lag: lag_correlation(centre_x, centre_y, lag) for lag in LAGS}
    angle = {lag: lag_angle(*corr[lag]) for lag in LAGS}
    a1 = fixed.to_signed(angle[1], ANGLE_W)
    residual = fixed.to_signed(angle[8] - 8 * angle[1], ANGLE_W)
    omega = 8 * a1 + residual
    return omega << OMEGA_SHIFT, {"corr": corr, "angle": angle, "omega": omega}


# =============================================================================
# Model
# =============================================================================

@dataclass
class Drift:
    """One orm_cpr drift: segment k counted from the stream's first segment
    (0 is segment 0 of its first superframe), value, good flag."""

    stream: int
    segment: int
    delta: int
    good: int


@dataclass
class CfoResult:
    streams: list = field(default_factory=list)       # Beats on link C per stream
    coarse: list = field(default_factory=list)        # (df, epoch, stream, last pre beat)
    applied: list = field(default_factory=list)       # (stream, beat) where an estimate applied
    drifts_applied: list = field(default_factory=list)  # (stream, beat, delta)
    freq_at_end: list = field(default_factory=list)   # F after every stream
    freq_by_beat: list = field(default_factory=list)  # F of every beat, per stream


class Cfo:
    """orm_cfo from reset.

    streams   Beats of link B, one per stream, each followed by its end
    cfg       per stream, (n, 2) cfo_kp and cfo_ki of the committed set at
              every beat
    requests  (stream, beat) before which i_coarse_req is pulsed
    drifts    Drift items; a drift reaches the unit after its segment

    The state between two beats is held on the object, so a run can stop
    after any beat, be saved and go on later with other drifts and requests
    for the beats that follow.
    """

    def __init__(self, geometry, streams, cfg, requests=(), drifts=()):
        self.g = geometry
        self.streams = streams
        self.cfg = cfg
        self.out = CfoResult()
        self.theta = 0
        self.freq = 0
        self.integ = 0
        self.request = True
        self.kp = self.ki = 0
        self.number = -1
        self.phase_rows = {}
        self.set_feedback(requests, drifts)

    def set_feedback(self, requests, drifts):
        self.requests = set(requests)
        self.drift_at = {}
        for item in drifts:
            if item.good:
                self.drift_at.setdefault((item.stream, item.segment), item)

    # -------------------------------------------------------------------------
    # Stream and beat steps
    # -------------------------------------------------------------------------

    def start_stream(self, number):
        count = len(self.streams[number])
        self.number = number
        self.phase_rows[number] = (np.zeros(count, dtype=np.int64),
                                   np.zeros(count, dtype=np.int64))
        self.thetas, self.freqs = self.phase_rows[number]
        self.pending = None
        self.applied_segments = []
        self.segment = -1
        self.pre_start = 0
        self.pre_freq = 0

    def step(self, b):
        g = self.g
        number = self.number
        beats = self.streams[number]
        tags = beats.tags
        out = self.out
        if (number, b) in self.requests:
            self.request = True
        pre, first, last = tags[b, 0], tags[b, 1], tags[b, 2]
        epoch, seg = tags[b, 5], tags[b, 4]

        # bank and segment updates at the first beat
        if pre and first:
            self.kp, self.ki = (int(v) for v in self.cfg[number][b])
            self.pre_start = b
            self.pre_freq = self.freq
        if first and not pre:
            self.segment += 1
            segment = self.segment
            pending = self.pending
            if pending is not None and pending[1] == segment_id(epoch, seg):
                self.freq = self.integ = pending[0]
                self.pending = None
                self.applied_segments.append(segment)
                out.applied.append((number, b))
            source = segment - g.fine_d
            item = self.drift_at.get((number, source))
            if item is not None and self.drift_applies(source, segment, self.applied_segments):
                delta = int(item.delta)
                self.integ = fixed.saturate(
                    self.integ + fixed.round_shift(self.ki * delta, FINE_KI_SHIFT), FREQ_W)
                self.freq = fixed.saturate(
                    self.integ + fixed.round_shift(self.kp * delta, FINE_KP_SHIFT), FREQ_W)
                out.drifts_applied.append((number, b, delta))

        # NCO, the sample phases follow the loop
        self.thetas[b] = self.theta
        self.freqs[b] = self.freq
        self.theta = (self.theta + g.samples * self.freq) % (1 << NCO_W)

        # coarse estimate at the last preamble beat, matched and good
        if pre and last and tags[b, 6] and tags[b, 7] and self.request:
            new, _ = coarse_frequency(beats.x[self.pre_start:b + 1],
                                      beats.y[self.pre_start:b + 1], g.sym_per_clk)
            self.request = False
            df = signed32(new - self.pre_freq)
            out.coarse.append((df, int(epoch), number, b))
            self.pending = (new, segment_id(epoch, CFO_APPLY_SEG))

    def rotated(self, start, stop):
        """Link C samples of beats start to stop - 1 of the current stream."""
        g = self.g
        beats = self.streams[self.number]
        thetas = self.thetas[start:stop]
        freqs = self.freqs[start:stop]
        phases = ((thetas[:, None] + np.arange(g.samples, dtype=np.int64)[None, :]
                   * freqs[:, None]) % (1 << NCO_W))
        return (derotate(beats.x[start:stop], phases, RX_SHIFT),
                derotate(beats.y[start:stop], phases, RX_SHIFT))

    def end_stream(self):
        self.out.freq_at_end.append(int(self.freq))
        self.request = True

    # -------------------------------------------------------------------------
    # Saved state
    # -------------------------------------------------------------------------

    def save(self):
        out = self.out
        return {"scalars": (self.theta, self.freq, self.integ, self.request, self.kp, self.ki,
                            self.number, self.pending, self.segment, self.pre_start,
                            self.pre_freq),
                "applied_segments": list(self.applied_segments),
                "lengths": (len(out.coarse), len(out.applied), len(out.drifts_applied),
                            len(out.freq_at_end))}

    def restore(self, state):
        (self.theta, self.freq, self.integ, self.request, self.kp, self.ki, number,
         self.pending, self.segment, self.pre_start, self.pre_freq) = state["scalars"]
        self.number = number
        if number in self.phase_rows:
            self.thetas, self.freqs = self.phase_rows[number]
        self.applied_segments = list(state["applied_segments"])
        out = self.out
        coarse, applied, drifts, ends = state["lengths"]
        del out.coarse[coarse:]
        del out.applied[applied:]
        del out.drifts_applied[drifts:]
        del out.freq_at_end[ends:]

    def run(self):
        for number, beats in enumerate(self.streams):
            self.start_stream(number)
            for b in range(len(beats)):
                self.step(b)
            x, y = self.rotated(0, len(beats))
            self.out.streams.append(beats.with_samples(x, y))
            self.out.freq_by_beat.append(self.freqs)
            self.end_stream()
        return self.out

    @staticmethod
    def drift_applies(source, target, applied_segments):
        """A drift needs an estimate applied at or before its segment and none
        after it up to the segment where it would apply."""
        if not any(s <= source for s in applied_segments):
            return False
        return not any(source < s <= target for s in applied_segments)


def run(geometry, streams, cfg, requests=(), drifts=()):
    return Cfo(geometry, streams, cfg, requests, drifts).run()
