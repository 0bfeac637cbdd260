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
    centres = np.asarray(centres)

    # Centres clear of both ends read the samples in place, so that a few
    # windows of a long stream don't copy the whole stream.
    if (samples.ndim == 2 and samples.shape[1] == 2 and centres.ndim == 1 and len(centres)
            and centres.dtype.kind in "iu" and centres.min() >= FIR_CENTRE
            and centres.max() < len(samples) - FIR_CENTRE):
        offsets = FIR_CENTRE - np.arange(FIR_TAPS)
        return samples[centres[:, None] + offsets[None, :]]

    padded = np.zeros((len(samples) + 2 * FIR_CENTRE, 2), dtype=np.int64)
    padded[FIR_CENTRE:FIR_CENTRE + len(samples)] = samples
    offsets = 2 * FIR_CENTRE - np.arange(FIR_TAPS)
    return padded[centres[:, None] + offsets[None, :]]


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
    """orm_meq from reset.  The state between two beats is held on the
    object, so a run can stop after any beat and go on later."""

    def __init__(self, geometry, streams, swaps=()):
        self.g = geometry
        self.streams = streams
        self.out = MeqResult()
        self.sets = [initial_taps()]
        self.active = 0
        self.standby = 0
        self.quality = 0
        self.request = None
        self.number = -1
        self.rows = {}
        self.set_swaps(swaps)

    def set_swaps(self, swaps, start=0):
        self.queue = sorted(swaps, key=lambda s: (s.stream, s.beat))[start:]

    # -------------------------------------------------------------------------
    # Stream and beat steps
    # -------------------------------------------------------------------------

    def start_stream(self, number):
        beats = self.streams[number]
        count = len(beats)
        self.number = number
        self.rows[number] = (beats.tags.copy(), np.zeros(count, dtype=np.int64),
                             np.zeros(count, dtype=np.int64), beats.ids())
        self.clear = False

    def step(self, b):
        number = self.number
        tags, set_of_beat, quality_of_beat, ids = self.rows[number]
        queue = self.queue
        while queue and (queue[0].stream, queue[0].beat) <= (number, b):
            if self.request is not None:
                raise ValueError("swap written while a request is pending")
            self.load(queue.pop(0))
        pre, first = tags[b, 0], tags[b, 1]
        if first and not pre:
            request = self.request
            if request is not None:
                on_time = request.seg_id == ids[b]
                late = cfo.id_before(request.seg_id, ids[b])
                if on_time or late:
                    self.active = self.standby
                    self.quality = request.good
                    self.out.acks.append((number, b, late))
                    self.request = None
            self.clear = self.quality == 0
        # a beat run again starts from its own good flag
        good = cfo.TAG_FIELDS.index(GOOD_FIELD)
        tags[b, good] = 0 if not pre and self.clear else self.streams[number].tags[b, good]
        set_of_beat[b] = self.active
        quality_of_beat[b] = self.quality

    def load(self, request):
        self.request = request
        if request.taps is not None:
            self.sets.append(np.asarray(request.taps, dtype=np.int64))
            self.standby = len(self.sets) - 1

    def end_stream(self):
        self.quality = 0

    # -------------------------------------------------------------------------
    # Saved state
    # -------------------------------------------------------------------------

    def save(self):
        return {"scalars": (self.active, self.standby, self.quality, self.number,
                            getattr(self, "clear", False)),
                "sets": len(self.sets), "acks": len(self.out.acks)}

    def restore(self, state, swaps, position):
        """Go on before beat position (stream, beat) with the swap list
        swaps.  The swaps already carried out are those of the saved run, and
        a swap written before the position but not yet carried out is taken
        from the new list, which may have changed its taps."""
        self.active, self.standby, self.quality, self.number, self.clear = state["scalars"]
        del self.sets[state["sets"]:]
        del self.out.acks[state["acks"]:]
        ordered = sorted(swaps, key=lambda s: (s.stream, s.beat))
        written = sum(1 for s in ordered if (s.stream, s.beat) < tuple(position))
        done = state["acks"]
        self.request = None
        if written > done + 1:
            raise ValueError("more than one swap request is pending")
        if written == done + 1:
            self.load(ordered[done])
        elif written < done:
            raise ValueError("a carried out swap left the list")
        self.queue = ordered[written:]

    def run(self):
        for number, beats in enumerate(self.streams):
            self.start_stream(number)
            for b in range(len(beats)):
                self.step(b)
            tags, set_of_beat, quality_of_beat, _ = self.rows[number]
            x, y = self.filter(beats, set_of_beat, 0, len(beats))
            self.out.streams.append(cfo.Beats(tags, beats.pilots.copy(), beats.hist.copy(),
                                              x, y))
            self.out.active_index.append(set_of_beat)
            self.out.quality.append(quality_of_beat)
            self.end_stream()
        if self.request is not None or self.queue:
            raise ValueError("a swap request was never carried out")
        self.out.tap_sets = self.sets
        return self.out

    def filter(self, beats, set_of_beat, start, stop):
        """Symbols (stop - start, SYM_PER_CLK, 2) of both polarizations for
        beats start to stop - 1, which read the samples of the beats around
        them."""
        g = self.g
        count = stop - start
        low = max(0, start * g.samples - FIR_CENTRE)
        high = min(len(beats) * g.samples, stop * g.samples + FIR_CENTRE)
        flat_x = np.asarray(beats.x[low // g.samples:-(-high // g.samples)],
                            dtype=np.int64).reshape(-1, 2)
        flat_y = np.asarray(beats.y[low // g.samples:-(-high // g.samples)],
                            dtype=np.int64).reshape(-1, 2)
        base = (low // g.samples) * g.samples
        flat_x = flat_x[low - base:high - base]
        flat_y = flat_y[low - base:high - base]
        # zero outside the slice is zero outside the stream
        centres = (g.samples * np.arange(start, stop)[:, None]
                   + 2 * np.arange(g.sym_per_clk)[None, :]).ravel() - low
        window_x = windows(flat_x, centres)
        window_y = windows(flat_y, centres)
        symbol_set = np.repeat(set_of_beat[start:stop], g.sym_per_clk)
        result = np.zeros((2, len(centres), 2), dtype=np.int64)
        # one filter call per run of beats under the same set
        edges = np.flatnonzero(np.diff(symbol_set)) + 1
        starts = [0, *edges.tolist()]
        ends = [*edges.tolist(), len(symbol_set)]
        for first, end in zip(starts, ends):
            if end > first:
                pick = slice(first, end)
                result[:, pick] = fir_output(self.sets[symbol_set[first]], window_x[pick],
                                             window_y[pick])
        return (result[0].reshape(count, g.sym_per_clk, 2),
                result[1].reshape(count, g.sym_per_clk, 2))


def run(geometry, streams, swaps=()):
    return Meq(geometry, streams, swaps).run()
