# =============================================================================
# meq.py : orm_meq butterfly FIR, tap swaps and quality state
# =============================================================================
"""Transaction-level model of orm_meq.

Tap sets are integer arrays (2, 2, 11, 2): output polarization p, input
polarization q, tap k, then real and imaginary part, in the TAP format.
"""

from dataclasses import dataclass, field

import numpy as np

from . import cfo
from . import fixed

# =============================================================================
# Constants
# =============================================================================

FIR_TAPS   = 11
FIR_CENTRE = 5
TAP_W      = 16
TAP_FRAC   = 14
SYM_W      = 12
FIR_SHIFT  = 9
INIT_TAP   = 1 << (TAP_FRAC - 3)
GOOD_FIELD = "good"


def initial_taps():
    taps = np.zeros((2, 2, FIR_TAPS, 2), dtype=np.int64)
    for pol in range(2):
        taps[pol, pol, FIR_CENTRE, 0] = INIT_TAP
    return taps


# =============================================================================
# Filter
# =============================================================================

def windows(samples, centres):
    """x[c + 5 - k] for every centre c and tap k, zero outside the samples,
    as (len(centres), 11, 2)."""
    samples = np.asarray(samples, dtype=np.int64)
    padded = np.zeros((len(samples) + 2 * FIR_CENTRE, 2), dtype=np.int64)
    padded[FIR_CENTRE:FIR_CENTRE + len(samples)] = samples
    offsets = 2 * FIR_CENTRE - np.arange(FIR_TAPS)
    return padded[np.asarray(centres)[:, None] + offsets[None, :]]


def fir_sums(taps, window_x, window_y):
    """Exact Y of both output polarizations, (2, n, 2) as re, im, from tap
    set (2, 2, 11, 2) and windows (n, 11, 2) of X and Y."""
    taps = np.asarray(taps, dtype=np.int64)
    h_re = taps[..., 0].transpose(1, 2, 0)
    h_im = taps[..., 1].transpose(1, 2, 0)

    # one integer product, rows (q, k, re or im), columns (p, re or im)
    matrix = np.stack([np.stack([h_re, h_im], axis=-1),
                       np.stack([-h_im, h_re], axis=-1)], axis=2)
    windows_xy = np.stack([np.asarray(window_x, dtype=np.int64),
                           np.asarray(window_y, dtype=np.int64)], axis=1)
    matrix = matrix.reshape(-1, 4)
    sums = windows_xy.reshape(-1, len(matrix)) @ matrix
    return sums.reshape(len(window_x), 2, 2).transpose(1, 0, 2)


def fir_output(taps, window_x, window_y):
    return fixed.round_sat(fir_sums(taps, window_x, window_y), FIR_SHIFT, SYM_W)


# =============================================================================
# Model
# =============================================================================

@dataclass
class Swap:
    """Standby write and swap request: taps (None keeps the standby set),
    segment ID, quality value, and the stream and beat before which the
    request is made."""

    stream: int
    beat: int
    seg_id: int
    good: int
    taps: np.ndarray | None = None


@dataclass
class MeqResult:
    streams: list = field(default_factory=list)     # Beats of link D, symbols in x and y
    acks: list = field(default_factory=list)        # (stream, beat, late) of each swap
    active_index: list = field(default_factory=list)  # tap set number of every beat
    quality: list = field(default_factory=list)       # quality state after every beat
    tap_sets: list = field(default_factory=list)      # every set that was active or standby


class Meq:
    def __init__(self, geometry, streams, swaps=()):
        self.g = geometry
        self.streams = streams
        self.swaps = sorted(swaps, key=lambda s: (s.stream, s.beat))

    def run(self):
        g = self.g
        out = MeqResult()
        sets = [initial_taps()]
        active = 0
        standby = 0
        quality = 0
        queue = list(self.swaps)
        request = None
        for number, beats in enumerate(self.streams):
            count = len(beats)
            tags = beats.tags.copy()
            set_of_beat = np.zeros(count, dtype=np.int64)
            quality_of_beat = np.zeros(count, dtype=np.int64)
            ids = beats.ids()
            clear = False
            for b in range(count):
                while queue and (queue[0].stream, queue[0].beat) <= (number, b):
                    if request is not None:
                        raise ValueError("swap written while a request is pending")
                    request = queue.pop(0)
                    if request.taps is not None:
                        sets.append(np.asarray(request.taps, dtype=np.int64))
                        standby = len(sets) - 1
                pre, first = tags[b, 0], tags[b, 1]
                if first and not pre:
                    if request is not None:
                        on_time = request.seg_id == ids[b]
                        late = cfo.id_before(request.seg_id, ids[b])
                        if on_time or late:
                            active = standby
                            quality = request.good
                            out.acks.append((number, b, late))
                            request = None
                    clear = quality == 0
                if not pre and clear:
                    tags[b, cfo.TAG_FIELDS.index(GOOD_FIELD)] = 0
                set_of_beat[b] = active
                quality_of_beat[b] = quality
            out.streams.append(self.filter_stream(beats, tags, sets, set_of_beat))
            out.active_index.append(set_of_beat)
            out.quality.append(quality_of_beat)
            quality = 0
        if request is not None or queue:
            raise ValueError("a swap request was never carried out")
        out.tap_sets = sets
        return out

    def filter_stream(self, beats, tags, sets, set_of_beat):
        g = self.g
        count = len(beats)
        flat_x = np.asarray(beats.x, dtype=np.int64).reshape(-1, 2)
        flat_y = np.asarray(beats.y, dtype=np.int64).reshape(-1, 2)
        centres = (g.samples * np.arange(count)[:, None]
                   + 2 * np.arange(g.sym_per_clk)[None, :]).ravel()
        window_x = windows(flat_x, centres)
        window_y = windows(flat_y, centres)
        symbol_set = np.repeat(set_of_beat, g.sym_per_clk)
        result = np.zeros((2, len(centres), 2), dtype=np.int64)
        # one filter call per run of beats under the same set
        edges = np.flatnonzero(np.diff(symbol_set)) + 1
        starts = [0, *edges.tolist()]
        ends = [*edges.tolist(), len(symbol_set)]
        for start, end in zip(starts, ends):
            if end > start:
                pick = slice(start, end)
                result[:, pick] = fir_output(sets[symbol_set[start]], window_x[pick],
                                             window_y[pick])
        sym_x = result[0].reshape(count, g.sym_per_clk, 2)
        sym_y = result[1].reshape(count, g.sym_per_clk, 2)
        return cfo.Beats(tags, beats.pilots.copy(), beats.hist.copy(), sym_x, sym_y)


def run(geometry, streams, swaps=()):
    return Meq(geometry, streams, swaps).run()
