# =============================================================================
# tap.py : orm_tap preamble capture and LMS acquisition
# =============================================================================
"""Transaction-level model of orm_tap acquisition.

The unit's swap requests are carried out by orm_meq at the first beat of the
named segment on link C.  The model takes that as given and reports the swaps
that a stream reaches, with the standby set and quality of each.
"""

from dataclasses import dataclass, field

import numpy as np

from . import cfo
from . import fixed
from . import frame
from . import meq

# =============================================================================
# Constants
# =============================================================================

ACQ_FIRST_SLOT = {8: 11, 2: 3}
ACQ_SLOT_STEP  = {8: 8, 2: 2}
SYM_FIRST      = 3
SYM_LAST       = 61
MU_BASE        = 2
MSE_SHIFT      = 13
MSE_W          = 16
OUTER          = 3

STATE_WAIT  = "wait"
STATE_RUN   = "run"
STATE_TRACK = "track"

OUT_ACQUIRED = "acquired"
OUT_CONTINUE = "continue"
OUT_FAILED   = "failed"

CFG_FIELDS = ("mu_acq_log2", "acq_max_pass", "acq_mse_thr", "train_three_tap",
              "train_h0", "train_h1", "train_h2")

DEFAULT_CFG = {"mu_acq_log2": 10, "acq_max_pass": 8, "acq_mse_thr": 0x0200,
               "train_three_tap": 1, "train_h0": 128, "train_h1": 64, "train_h2": 32}


# =============================================================================
# Passes
# =============================================================================

def preamble_levels():
    """(2, 64, 2) preamble corners at +3 or -3, re and im."""
    c_re, c_im = cfo.preamble_corners()
    return OUTER * np.stack([c_re, c_im], axis=-1)


def rotate_capture(capture, df):
    """Capture samples (128, 2) turned back by DF * i."""
    index = np.arange(len(capture), dtype=np.int64)
    phase = (int(df) % (1 << cfo.NCO_W)) * index % (1 << cfo.NCO_W)
    return cfo.derotate(capture, phase, cfo.DROT_SHIFT)


def training_target(cfg):
    """d_p[m] for m = 3 .. 61, (2, 59, 2), 7 fraction bits."""
    levels = preamble_levels()
    taps = [cfg["train_h0"], cfg["train_h1"]]
    if cfg["train_three_tap"]:
        taps.append(cfg["train_h2"])
    m = np.arange(SYM_FIRST, SYM_LAST + 1)
    target = np.zeros((2, len(m), 2), dtype=np.int64)
    for j, g in enumerate(taps):
        target += int(g) * levels[:, m - j, :]
    return target


def lms_pass(taps, x, y, target, mu_log2):
    """MSE and updated taps of one pass over the rotated capture."""
    centres = 2 * np.arange(SYM_FIRST, SYM_LAST + 1)
    window_x = meq.windows(x, centres)
    window_y = meq.windows(y, centres)
    out = meq.fir_output(taps, window_x, window_y)
    error = target - 2 * out
    power = int(np.sum(error.astype(np.int64) ** 2))
    mse = min((1 << MSE_W) - 1, fixed.round_shift(power, MSE_SHIFT))

    shift = int(mu_log2) + MU_BASE
    new = np.zeros_like(taps)
    for p in range(2):
        e_re = error[p, :, 0]
        e_im = error[p, :, 1]
        for q, window in enumerate((window_x, window_y)):
            x_re = window[..., 0]
            x_im = window[..., 1]
            grad_re = e_re @ x_re + e_im @ x_im
            grad_im = e_im @ x_re - e_re @ x_im
            grad = np.stack([grad_re, grad_im], axis=-1)
            new[p, q] = fixed.saturate(taps[p, q] + fixed.round_shift(grad, shift), meq.TAP_W)
    return mse, new


@dataclass
class Pass:
    number: int
    slot: int
    mse: int
    outcome: str
    standby: np.ndarray
    good: int


def acquisition(capture_x, capture_y, df, cfg, sym_per_clk):
    """Every pass of one acquisition, up to its final outcome."""
    x = rotate_capture(capture_x, df)
    y = rotate_capture(capture_y, df)
    target = training_target(cfg)
    max_pass = int(cfg["acq_max_pass"]) or 1
    taps = meq.initial_taps()
    passes = []
    for number in range(1, max_pass + 1):
        slot = ACQ_FIRST_SLOT[sym_per_clk] + (number - 1) * ACQ_SLOT_STEP[sym_per_clk]
        mse, new = lms_pass(taps, x, y, target, cfg["mu_acq_log2"])
        if mse < int(cfg["acq_mse_thr"]):
            passes.append(Pass(number, slot, mse, OUT_ACQUIRED, taps, 1))
            break
        if number < max_pass:
            passes.append(Pass(number, slot, mse, OUT_CONTINUE, new, 0))
            taps = new
        else:
            passes.append(Pass(number, slot, mse, OUT_FAILED, meq.initial_taps(), 0))
    return passes


# =============================================================================
# Model
# =============================================================================

@dataclass
class Coarse:
    """i_coarse_valid after beat `beat` of stream `stream`."""

    stream: int
    beat: int
    df: int
    epoch: int


@dataclass
class SwapRecord:
    stream: int
    beat: int       # beat of link C whose first beat carries the swap
    seg_id: int
    good: int
    taps: np.ndarray
    mse: int
    outcome: str


@dataclass
class TapResult:
    swaps: list = field(default_factory=list)
    events: list = field(default_factory=list)    # "done" and "fail" in order
    coarse_req: list = field(default_factory=list)  # (stream, beat) of each request
    retrain: list = field(default_factory=list)   # level after every beat, per stream
    acquisitions: list = field(default_factory=list)  # pass lists


class Tap:
    """orm_tap from reset.

    streams   Beats of link C, one per stream, each followed by its end
    cfg       per stream, dict of CFG_FIELDS arrays of the committed set by beat
    coarse    Coarse items
    """

    def __init__(self, geometry, streams, cfg, coarse=()):
        self.g = geometry
        self.streams = streams
        self.cfg = cfg
        self.coarse = sorted(coarse, key=lambda c: (c.stream, c.beat))

    def cfg_at(self, stream, beat):
        return {name: int(self.cfg[stream][name][beat]) for name in CFG_FIELDS}

    def run(self):
        g = self.g
        out = TapResult()
        retrain = 0
        coarse = list(self.coarse)
        for number, beats in enumerate(self.streams):
            state = STATE_WAIT
            banks = [self.cfg_at(number, 0), self.cfg_at(number, 0)]
            last_epoch = None
            capture = np.zeros((g.pre_beats, 2, g.samples, 2), dtype=np.int64)
            capture_epoch = None
            capture_next = 0
            plan = []
            level = np.zeros(len(beats), dtype=np.int64)
            tags = beats.tags
            ids = beats.ids()
            for b in range(len(beats)):
                pre, first, beat, epoch = tags[b, 0], tags[b, 1], tags[b, 3], tags[b, 5]
                if epoch != last_epoch:
                    banks[epoch & 1] = self.cfg_at(number, b)
                    last_epoch = epoch

                # swap carried out at the first beat of its segment
                if first and not pre and plan and plan[0].seg_id == ids[b]:
                    done = plan.pop(0)
                    done.beat = b
                    out.swaps.append(done)
                    if done.outcome == OUT_ACQUIRED:
                        state = STATE_TRACK
                        retrain = 0
                        out.events.append("done")
                    elif done.outcome == OUT_FAILED:
                        state = STATE_WAIT
                        retrain = 1
                        out.events.append("fail")
                        out.coarse_req.append((number, b))

                # capture
                if state == STATE_WAIT and pre:
                    if first:
                        capture_epoch = epoch
                        capture_next = 0
                    if epoch == capture_epoch and beat == capture_next:
                        capture[beat, 0] = beats.x[b]
                        capture[beat, 1] = beats.y[b]
                        capture_next += 1
                    else:
                        capture_epoch = None

                # coarse estimate after this beat
                while coarse and (coarse[0].stream, coarse[0].beat) <= (number, b):
                    item = coarse.pop(0)
                    if state != STATE_WAIT:
                        raise ValueError("coarse estimate outside WAIT")
                    whole = capture_epoch == item.epoch and capture_next == g.pre_beats
                    if not whole:
                        out.coarse_req.append((number, b))
                        continue
                    cfg = banks[item.epoch & 1]
                    passes = acquisition(capture[:, 0].reshape(-1, 2),
                                         capture[:, 1].reshape(-1, 2), item.df, cfg,
                                         g.sym_per_clk)
                    out.acquisitions.append(passes)
                    state = STATE_RUN
                    plan = [SwapRecord(number, -1, (cfo.SEG_PER_SF * item.epoch + p.slot)
                                       % cfo.SEG_ID_MOD, p.good, p.standby, p.mse, p.outcome)
                            for p in passes]
                level[b] = retrain
            out.retrain.append(level)
            retrain = 0
        return out


def run(geometry, streams, cfg, coarse=()):
    return Tap(geometry, streams, cfg, coarse).run()
