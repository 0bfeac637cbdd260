# =============================================================================
# tap.py : orm_tap acquisition, tracking and retrain
# =============================================================================
"""Transaction-level model of orm_tap acquisition, tracking and retrain.

The unit's swap requests are carried out by orm_meq at the first beat of the
named segment on link C.  The model takes that as given and reports the swaps
that a stream reaches, with the standby set and quality of each.  Segment
reports of orm_cpr and CTRL.retrain pulses arrive on clocks of the stream's
own clock count, which is the count of the link C beats.
"""

import bisect
from dataclasses import dataclass, field, replace

import numpy as np

from . import cfo
from . import common_ref
from . import cpr
from . import csr
from . import fixed
from . import frame
from . import meq

# =============================================================================
# Constants
# =============================================================================

ACQ_FIRST_SLOT = {8: 12, 2: 4}
ACQ_SLOT_STEP  = {8: 8, 2: 2}
ACQ_LEAK       = 6
ACQ_CHECK      = 8
SYM_FIRST      = 3
SYM_LAST       = 61
MSE_SHIFT      = 13
MSE_W          = 16
OUTER          = 3
POWER_MIN      = 1 << 18
STEP_W         = 48
CORR_W         = 31
ANGLE_IN_W     = 12
ANGLE_W        = 10

ANGLE_CORDIC = common_ref.CordicConfig(rotate=False, in_w=ANGLE_IN_W, phase_w=ANGLE_W,
                                       iterations=10, guard=2, gain_comp=False)

RECIP_CFG = common_ref.RecipConfig(in_w=28, mant_w=16, table_bits=8, iterations=1)

STATE_WAIT    = "wait"
STATE_RUN     = "run"
STATE_TRACK   = "track"
STATE_RETRAIN = "retrain"

OUT_ACQUIRED = "acquired"
OUT_CONTINUE = "continue"
OUT_UPDATE   = "update"
OUT_RETRAIN  = "retrain"
OUT_TOUCHED  = "touched"
OUT_TARGET   = "target"

# Tracking
D_DD            = {8: 28, 2: 13}    # every outcome of segment k applies at k + D_DD
TRK_D           = D_DD
RPT_QUEUE       = 16
SET_QUEUE       = {8: 32, 2: 16}
RGR_SLOTS       = {8: 32, 2: 16}
DD_M            = 11
DD_POS          = (4, 12, 21, 29, 38, 46, 55, 63, 71, 80, 88)
POS_MAX         = 12                # pilot and data positions of one update
VSTEP_W         = 35
TRK_FAST        = 256
TRK_BOOST       = 2
TRK_SHIFT       = 18
COUNT_MAX       = 511
RPT_CLOCKS      = {8: 162, 2: 402}  # first beat into orm_meq to its report
RGR_FIRST       = 183               # regressor window, samples of the segment
RGR_COUNT       = 13
ACC_EXTRA       = 17                # accumulator fraction bits above the tap
ACC_W           = 33
ERR_W           = 16
ROT_ERR_SHIFT   = 11
PHASE_IDX_SHIFT = 6
R_MAX           = 255

NUM_DIM  = 4
TGT_TAPS = 3
TGT_H    = tuple(f"tgt_h{d}{k}" for d in range(NUM_DIM) for k in range(TGT_TAPS))

CFG_FIELDS = ("mu_acq_log2", "acq_max_pass", "acq_mse_thr", "train_three_tap",
              "train_h0", "train_h1", "train_h2", "mu_trk_log2", "leak_log2",
              "div_mse_thr", "div_run", "tgt_ls_mode", "tgt_three_tap") + TGT_H + (
              "dd_en", "mu_dd_log2")

# Fields whose change between epochs changes the target, the training target
# only in least-squares mode
TARGET_FIELDS = ("tgt_ls_mode", "tgt_three_tap")
TRAIN_FIELDS  = ("train_h0", "train_h1", "train_h2", "train_three_tap")

RESET_H = (128, 72, -40)

DEFAULT_CFG = {"mu_acq_log2": 8, "acq_max_pass": 15, "acq_mse_thr": 0x0C00,
               "train_three_tap": 1, "train_h0": RESET_H[0], "train_h1": RESET_H[1],
               "train_h2": RESET_H[2], "mu_trk_log2": 9, "leak_log2": 15,
               "div_mse_thr": 0x0800, "div_run": 32, "tgt_ls_mode": 1, "tgt_three_tap": 1,
               **{name: RESET_H[int(name[-1])] for name in TGT_H},
               "dd_en": csr.reset_config()["dd_en"],
               "mu_dd_log2": csr.reset_config()["mu_dd_log2"]}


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


def training_target(cfg, rows=None):
    """d_p[m] for m = 3 .. 61, (2, 59, 2), 7 fraction bits.  rows gives the
    taps g[d] of the four real dimensions; None takes train_h for all."""
    levels = preamble_levels()
    if rows is None:
        taps = [cfg["train_h0"], cfg["train_h1"]]
        if cfg["train_three_tap"]:
            taps.append(cfg["train_h2"])
        rows = [taps] * NUM_DIM
    m = np.arange(SYM_FIRST, SYM_LAST + 1)
    target = np.zeros((2, len(m), 2), dtype=np.int64)
    for d, taps in enumerate(rows):
        for j, g in enumerate(taps):
            target[d // 2, :, d % 2] += int(g) * levels[d // 2, m - j, d % 2]
    return target


def capture_power(x, y):
    """PW of the rotated capture and the reciprocal (W, w) of PC = max(PW, 2^18)."""
    power = int(np.sum(np.asarray(x, dtype=np.int64) ** 2)
                + np.sum(np.asarray(y, dtype=np.int64) ** 2))
    mant, exponent, _ = common_ref.recip(RECIP_CFG, max(power, POWER_MIN))
    return power, mant, exponent


def normalized_step(grad, mant, shift):
    """floor((G * W + 2^(shift - 1)) / 2^shift), G * W exact in 48 bits."""
    product = np.asarray(grad, dtype=np.int64) * int(mant)
    if np.any(np.abs(product) >= 1 << (STEP_W - 1)):
        raise AssertionError("G * W leaves its 48 bits")
    return fixed.round_shift(product, shift)


def lms_pass(taps, x, y, target, mu_log2, mant, exponent):
    """MSE and updated taps of one pass over the rotated capture."""
    centres = 2 * np.arange(SYM_FIRST, SYM_LAST + 1)
    window_x = meq.windows(x, centres)
    window_y = meq.windows(y, centres)
    out = meq.fir_output(taps, window_x, window_y)
    error = target - 2 * out
    power = int(np.sum(error.astype(np.int64) ** 2))
    mse = min((1 << MSE_W) - 1, fixed.round_shift(power, MSE_SHIFT))

    shift = int(mu_log2) + int(exponent) - 1
    taps = np.asarray(taps, dtype=np.int64)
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
            leak = fixed.round_shift(taps[p, q], ACQ_LEAK)
            step = normalized_step(grad, mant, shift)
            new[p, q] = fixed.saturate(taps[p, q] - leak + step, meq.TAP_W)
    return mse, new


@dataclass
class Pass:
    number: int
    slot: int
    mse: int
    outcome: str
    standby: np.ndarray
    good: int
    mant: int = 0
    exponent: int = 0
    angles: tuple = (0, 0)


def centre_correlation(x, y, target):
    """c_p of each polarization, the centre-tap correlation of its rotated
    capture with its training values, 8 fraction bits."""
    centres = 2 * np.arange(SYM_FIRST, SYM_LAST + 1)
    result = []
    for p, capture in enumerate((x, y)):
        x_re = np.asarray(capture, dtype=np.int64)[centres, 0]
        x_im = np.asarray(capture, dtype=np.int64)[centres, 1]
        d_re = target[p, :, 0]
        d_im = target[p, :, 1]
        c_re = int(d_re @ x_re + d_im @ x_im)
        c_im = int(d_im @ x_re - d_re @ x_im)
        for value in (c_re, c_im):
            if not -(1 << (CORR_W - 1)) <= value < 1 << (CORR_W - 1):
                raise AssertionError("the centre-tap correlation leaves its 31 bits")
        result.append((c_re, c_im))
    return tuple(result)


def correlation_angle(c_re, c_im):
    """A_p, the 10-bit angle of c_p after scaling to ANGLE_IN_W bits."""
    if c_re == 0 and c_im == 0:
        return 0
    size = max((v if v >= 0 else ~v).bit_length() for v in (c_re, c_im))
    shift = max(0, size - (ANGLE_IN_W - 1))
    return common_ref.cordic(ANGLE_CORDIC, c_re >> shift, c_im >> shift, 0)[2]


def turned_taps(angles):
    """The initial set with the centre taps of polarization p turned to A_p."""
    taps = np.zeros((2, 2, meq.FIR_TAPS, 2), dtype=np.int64)
    for p, angle in enumerate(angles):
        taps[p, p, meq.FIR_CENTRE, 0] = int(cfo.table_cos(angle))
        taps[p, p, meq.FIR_CENTRE, 1] = int(cfo.table_sin(angle))
    return taps


def acquisition(capture_x, capture_y, df, cfg, sym_per_clk, rows=None):
    """Every pass of one acquisition.  The last one is the acquired swap."""
    x = rotate_capture(capture_x, df)
    y = rotate_capture(capture_y, df)
    _, mant, exponent = capture_power(x, y)
    target = training_target(cfg, rows)
    count = int(cfg["acq_max_pass"]) or 1

    # initial phase
    angles = tuple(correlation_angle(*c) for c in centre_correlation(x, y, target))
    taps = turned_taps(angles)
    passes = []
    for number in range(1, count + 1):
        slot = ACQ_FIRST_SLOT[sym_per_clk] + (number - 1) * ACQ_SLOT_STEP[sym_per_clk]
        mse, taps = lms_pass(taps, x, y, target, cfg["mu_acq_log2"], mant, exponent)
        last = number == count
        passes.append(Pass(number, slot, mse, OUT_ACQUIRED if last else OUT_CONTINUE, taps,
                           int(last), mant, exponent, angles))
    return passes


# =============================================================================
# Tracking arithmetic
# =============================================================================

@dataclass(frozen=True)
class TrackTarget:
    """A tracking target of orm_tgt: state count and taps c[d][j] of the four
    real dimensions (X I, X Q, Y I, Y Q), TGT format."""

    three_tap: int
    c: tuple

    def key(self):
        return (int(self.three_tap),) + tuple(int(v) for row in self.c for v in row)


def known_positions(target):
    return (95,) if target.three_tap else (94, 95)


def pilot_levels(pilots):
    """(2, 3, 2) levels of pilots 93 to 95 from their corner codes (2, 3)."""
    re, im = cpr.code_levels(np.asarray(pilots, dtype=np.int64))
    return np.stack([re, im], axis=-1)


def pilot_target(target, levels, m):
    """d_p[m] for both polarizations, (2, 2), 7 fraction bits: the real part
    of polarization p from dimension 2p, the imaginary part from 2p + 1."""
    result = np.zeros((2, 2), dtype=np.int64)
    for j in range(TGT_TAPS if target.three_tap else TGT_TAPS - 1):
        for p in range(2):
            for part in range(2):
                result[p, part] += int(target.c[2 * p + part][j]) * int(levels[p, m - j - 93, part])
    return result


def regressor_window(samples, first):
    """Samples 183 to 195 of the segment whose first stream sample is first,
    zero past the end of the stream, (13, 2)."""
    samples = np.asarray(samples, dtype=np.int64)
    window = np.zeros((RGR_COUNT, 2), dtype=np.int64)
    low = first + RGR_FIRST
    part = samples[low:low + RGR_COUNT]
    window[:len(part)] = part
    return window


def symbol_regressor(window, m):
    """x_q[2m + 5 - k] for k = 0 .. 10 from a regressor window, (11, 2)."""
    top = 2 * m + meq.FIR_CENTRE - RGR_FIRST
    return window[top - np.arange(meq.FIR_TAPS)]


def rotated_pilots(taps, rgr_x, rgr_y, phases):
    """Link E symbols 94 and 95 of both polarizations, (2 pol, 2 symbols, 2),
    from the active set, the regressor windows and the phases T(94), T(95)."""
    wx = np.stack([symbol_regressor(rgr_x, m) for m in (94, 95)])
    wy = np.stack([symbol_regressor(rgr_y, m) for m in (94, 95)])
    out = meq.fir_output(taps, wx, wy)
    rot = (cpr.TURN - np.asarray(phases, dtype=np.int64)) % cpr.TURN
    re, im = cpr.rotate(out[:, :, 0], out[:, :, 1], np.stack([rot, rot]))
    return np.stack([re, im], axis=-1)


def rotate_error(error, phase):
    """e'(re, im) turned back by exp(+j 2 pi T / 2^16), rounded to e."""
    index = ((int(phase) + (1 << (PHASE_IDX_SHIFT - 1))) >> PHASE_IDX_SHIFT) % cfo.IDX_MOD
    c = int(cfo.table_cos(index))
    s = int(cfo.table_sin(index))
    re, im = int(error[0]), int(error[1])
    v_re = re * c - im * s
    v_im = im * c + re * s
    return np.array([fixed.round_sat(v_re, ROT_ERR_SHIFT, ERR_W),
                     fixed.round_sat(v_im, ROT_ERR_SHIFT, ERR_W)], dtype=np.int64)


def tracking_gradient(target, levels, rotated, phases, rgr_x, rgr_y):
    """G[p][q][k] (2, 2, 11, 2) of one segment, and the rotated errors."""
    grad = np.zeros((2, 2, meq.FIR_TAPS, 2), dtype=np.int64)
    errors = {}
    for m in known_positions(target):
        wanted = pilot_target(target, levels, m)
        windows = (symbol_regressor(rgr_x, m), symbol_regressor(rgr_y, m))
        for p in range(2):
            error = wanted[p] - 2 * rotated[p, m - 94]
            e = rotate_error(error, phases[m - 94])
            errors[(p, m)] = e
            for q, window in enumerate(windows):
                x_re = window[:, 0]
                x_im = window[:, 1]
                grad[p, q, :, 0] += e[0] * x_re + e[1] * x_im
                grad[p, q, :, 1] += e[1] * x_re - e[0] * x_im
    return grad, errors


TRACK_CACHE = cpr.BoundedCache(1 << 15)


def tracking_step(target, taps, rgr_x, rgr_y, phases, pilots):
    """Rotated pilots and gradient of one report.  The chain model runs the
    same reports on every pass of its loops, so the results are kept."""
    taps = np.asarray(taps, dtype=np.int64)
    rgr_x = np.asarray(rgr_x, dtype=np.int64)
    rgr_y = np.asarray(rgr_y, dtype=np.int64)
    pilots = np.asarray(pilots, dtype=np.int64)
    key = (target.key(), taps.tobytes(), rgr_x.tobytes(), rgr_y.tobytes(),
           tuple(int(v) for v in phases), pilots.tobytes())

    def compute():
        rotated = rotated_pilots(taps, rgr_x, rgr_y, phases)
        levels = pilot_levels(pilots)
        grad, _ = tracking_gradient(target, levels, rotated, phases, rgr_x, rgr_y)
        rotated.flags.writeable = False
        grad.flags.writeable = False
        return rotated, grad

    return TRACK_CACHE.get(key, compute)


def step_shift(cfg, count):
    """U of the count-th update of a tracking period."""
    if count <= TRK_FAST:
        return max(0, int(cfg["mu_trk_log2"]) - TRK_BOOST)
    return int(cfg["mu_trk_log2"])


def leaky_update(acc, grad, cfg, shift, mant, exponent, grad_data=None):
    """A' and the tap set written from it, with pilot step shift U and the
    data gradient GD, if any, at step shift mu_dd_log2."""
    leak = int(cfg["leak_log2"])
    keep = fixed.round_shift(acc, leak) if leak > 0 else np.zeros_like(acc)
    step = fixed.saturate(normalized_step(grad, mant, int(shift) + int(exponent) - TRK_SHIFT),
                          VSTEP_W)
    if grad_data is not None:
        data_shift = int(cfg["mu_dd_log2"]) + int(exponent) - TRK_SHIFT
        step = step + fixed.saturate(normalized_step(grad_data, mant, data_shift), VSTEP_W)
    new = fixed.saturate(acc - keep + step, ACC_W)
    return new, fixed.round_sat(new, ACC_EXTRA, meq.TAP_W)


# =============================================================================
# Data errors
# =============================================================================

def data_positions(target):
    """D, the data positions of an update: the first POS_MAX - |P| of DD_POS."""
    return DD_POS[:POS_MAX - len(known_positions(target))]


def data_windows(samples, first, positions=DD_POS):
    """x_q[2m + 5 - k] of the data positions of the segment whose first
    stream sample is first, (positions, 11, 2)."""
    samples = np.asarray(samples, dtype=np.int64)
    centres = first + 2 * np.asarray(positions)
    return meq.windows(samples, centres)


def data_rotated(taps, windows_x, windows_y, phases):
    """Link E symbols Y'_p[m] of the data positions, (2, positions, 2), from
    the active set and the phases T(m) of orm_cpr."""
    out = meq.fir_output(taps, windows_x, windows_y)
    rot = (cpr.TURN - np.asarray(phases, dtype=np.int64)) % cpr.TURN
    re, im = cpr.rotate(out[:, :, 0], out[:, :, 1], np.stack([rot, rot]))
    return np.stack([re, im], axis=-1)


def data_gradient(target, decided, rotated, phases, windows_x, windows_y):
    """GD[p][q][k] (2, 2, 11, 2) of one segment, and the rotated errors
    e_p[m] as (2, positions, 2), over the data positions D of the target."""
    positions = np.asarray(data_positions(target), dtype=np.int64)
    count = len(positions)

    # wanted symbols d_p[m], (positions, 4 dimensions)
    values = frame.LEVELS[np.asarray(decided, dtype=np.int64)]
    taps = TGT_TAPS if target.three_tap else TGT_TAPS - 1
    c = np.array([[int(target.c[d][j]) for j in range(taps)] for d in range(NUM_DIM)],
                 dtype=np.int64)
    wanted = np.zeros((count, NUM_DIM), dtype=np.int64)
    for j in range(taps):
        wanted += c[:, j] * values[:, positions - j].T
    wanted = wanted.reshape(count, 2, 2).transpose(1, 0, 2)

    # errors turned back by the phase of each position
    error = wanted - 2 * np.asarray(rotated, dtype=np.int64)[:, :count]
    phase = np.asarray(phases, dtype=np.int64)[:count]
    index = ((phase + (1 << (PHASE_IDX_SHIFT - 1))) >> PHASE_IDX_SHIFT) % cfo.IDX_MOD
    cos = cfo.table_cos(index)
    sin = cfo.table_sin(index)
    re, im = error[..., 0], error[..., 1]
    errors = np.stack([fixed.round_sat(re * cos - im * sin, ROT_ERR_SHIFT, ERR_W),
                       fixed.round_sat(im * cos + re * sin, ROT_ERR_SHIFT, ERR_W)], axis=-1)

    # sums over the positions, exact in int64
    window = np.stack([np.asarray(windows_x, dtype=np.int64)[:count],
                       np.asarray(windows_y, dtype=np.int64)[:count]])
    e_re, e_im = errors[..., 0], errors[..., 1]
    x_re, x_im = window[..., 0], window[..., 1]
    grad = np.zeros((2, 2, meq.FIR_TAPS, 2), dtype=np.int64)
    grad[..., 0] = (np.einsum("pn,qnk->pqk", e_re, x_re)
                    + np.einsum("pn,qnk->pqk", e_im, x_im))
    grad[..., 1] = (np.einsum("pn,qnk->pqk", e_im, x_re)
                    - np.einsum("pn,qnk->pqk", e_re, x_im))
    return grad, errors


DATA_CACHE = cpr.BoundedCache(1 << 15)


def data_terms(target, decided, taps, windows_x, windows_y, phases):
    """Link E symbols, gradient and errors of the data positions of one
    update.  The chain model forms the same updates on every pass of its
    loops, so the results are kept."""
    taps = np.asarray(taps, dtype=np.int64)
    decided = np.asarray(decided, dtype=np.int64)
    windows_x = np.asarray(windows_x, dtype=np.int64)
    windows_y = np.asarray(windows_y, dtype=np.int64)
    phases = np.asarray(phases, dtype=np.int64)
    key = (target.key(), decided.shape, decided.tobytes(), taps.tobytes(), windows_x.shape,
           windows_x.tobytes(), windows_y.tobytes(), phases.shape, phases.tobytes())

    def compute():
        rotated = data_rotated(taps, windows_x, windows_y, phases)
        grad, errors = data_gradient(target, decided, rotated, phases, windows_x, windows_y)
        for array in (rotated, grad, errors):
            array.flags.writeable = False
        return rotated, grad, errors

    return DATA_CACHE.get(key, compute)


# =============================================================================
# Tracking targets
# =============================================================================

def cfg_target_set(cfg):
    """Taps and state count of the target set that a load of cfg gives,
    before any fit: training taps in least-squares mode, tgt_h in fixed mode."""
    if cfg["tgt_ls_mode"]:
        three = int(cfg["train_three_tap"])
        rows = [[cfg["train_h0"], cfg["train_h1"], cfg["train_h2"]]] * NUM_DIM
    else:
        three = int(cfg["tgt_three_tap"])
        rows = [[cfg[f"tgt_h{d}{k}"] for k in range(TGT_TAPS)] for d in range(NUM_DIM)]
    rows = [tuple(int(row[k]) if (k < TGT_TAPS - 1 or three) else 0 for k in range(TGT_TAPS))
            for row in rows]
    return three, tuple(rows)


def cfg_track_target(cfg):
    """Tracking target of the set that cfg loads (no fit)."""
    from . import tgt
    three, rows = cfg_target_set(cfg)
    return TrackTarget(three, tuple(tgt.monic(row) for row in rows))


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
class Report:
    """Segment report of orm_cpr for segment seg_id, reaching orm_tap on
    clock `clock` of its stream, with pilot MSE and phases T(94), T(95)."""

    stream: int
    seg_id: int
    good: int
    mse: int
    phases: tuple
    clock: int
    rotated: object = None    # link E symbols 94 and 95, filled in by a provider
    slip: int = 0
    data_phases: tuple = None  # T(m) of the data positions, from o_phase of link E


@dataclass
class Decisions:
    """Hard decisions of segment seg_id from orm_bcjr, whose last beat reaches
    orm_tap on clock `clock`: level indices (4, 96), or None when the beats
    were not whole."""

    stream: int
    seg_id: int
    clock: int
    levels: object = None
    first: int = None     # clock of the first beat, which tells that earlier ones are missing


@dataclass
class Pending:
    """An outcome of a report that waits for the decisions of its segment."""

    seg_id: int
    start: int
    outcome: str
    clock: int
    target: object = None
    cfg: dict = None
    rotated: np.ndarray = None
    rgr_x: np.ndarray = None
    rgr_y: np.ndarray = None
    grad: np.ndarray = None
    data_allowed: bool = False
    data_phases: tuple = None


@dataclass
class RetrainRequest:
    """i_retrain_req on clock `clock` of stream `stream`."""

    stream: int
    clock: int


@dataclass
class SwapRecord:
    stream: int
    beat: int       # beat of link C whose first beat carries the swap
    seg_id: int
    good: int
    taps: np.ndarray
    mse: int
    outcome: str
    mant: int = 0
    exponent: int = 0
    formed: int = -1    # clock of the decisions that formed an update
    slack: int = None   # clocks from then to the first beat that carries it


@dataclass
class Update:
    """One tracking report: what it did and with what."""

    stream: int
    seg_id: int
    beat: int             # first beat of the segment
    outcome: str          # OUT_UPDATE or OUT_RETRAIN
    rotated: np.ndarray   # link E symbols 94 and 95 that the update used
    rgr_x: np.ndarray
    rgr_y: np.ndarray
    clock: int
    target: object = None     # TrackTarget of the update
    shift: int = 0            # step shift U
    data: bool = False        # the update took data terms
    data_errors: np.ndarray = None  # e_p[m] of the data positions, (2, positions, 2)
    data_rotated: np.ndarray = None  # link E symbols of the data positions
    formed: int = -1          # clock of the decisions that formed it


@dataclass
class TapResult:
    swaps: list = field(default_factory=list)
    events: list = field(default_factory=list)    # "done", "fail" and "diverge" in order
    target_changes: list = field(default_factory=list)  # (stream, beat) of each retrain
    coarse_req: list = field(default_factory=list)  # (stream, beat) of each request
    retrain: list = field(default_factory=list)   # level after every beat, per stream
    acquisitions: list = field(default_factory=list)  # pass lists
    updates: list = field(default_factory=list)   # Update of every trusted report
    retrain_starts: list = field(default_factory=list)  # (stream, beat) of rising edges
    rgr: list = field(default_factory=list)       # (stream, last beat, seg ID, x, y)
    stray_coarse: list = field(default_factory=list)  # estimates that met no WAIT
    reports: list = field(default_factory=list)   # reports filled in by the provider


class Tap:
    """orm_tap from reset.

    streams   Beats of link C, one per stream, each followed by its end
    cfg       per stream, dict of CFG_FIELDS arrays of the committed set by beat
    coarse    Coarse items
    reports   Report items of orm_cpr
    retrains  RetrainRequest items
    clocks    per stream, the clock of every beat (beat index when None)
    provider  fills in a report whose good flag is None when it arrives:
              provider(tap, report, first beat) sets good, mse and phases
    trk       trk(stream, epoch, clock) gives the TrackTarget that i_trk_bank
              shows for that epoch bit on that clock; None takes the target
              set of the segment's committed set, made monic
    decisions Decisions items of orm_bcjr; a provider may add more with
              add_decisions while the model runs
    """

    def __init__(self, geometry, streams, cfg, coarse=(), reports=(), retrains=(),
                 clocks=None, provider=None, trk=None, decisions=()):
        self.g = geometry
        self.streams = streams
        self.cfg = cfg
        self.coarse = sorted(coarse, key=lambda c: (c.stream, c.beat))
        self.reports = sorted(reports, key=lambda r: (r.stream, r.clock))
        self.retrains = sorted(retrains, key=lambda r: (r.stream, r.clock))
        self.clocks = clocks
        self.provider = provider
        self.trk = trk
        self.decisions = sorted(decisions, key=lambda d: (d.stream, d.clock))

    def cfg_at(self, stream, beat):
        # A caller that gives no target registers runs at their reset values.
        fields = self.cfg[stream]
        return {name: int(fields[name][beat]) if name in fields else DEFAULT_CFG[name]
                for name in CFG_FIELDS}

    # -------------------------------------------------------------------------
    # Stream and beat steps
    # -------------------------------------------------------------------------

    OUT_LISTS = ("swaps", "events", "target_changes", "coarse_req", "retrain", "acquisitions",
                 "updates", "retrain_starts", "rgr", "stray_coarse", "reports")

    def begin(self):
        self.out = TapResult()
        self.level = 0
        self.history = []
        self.last_mse = 0
        self.number = -1
        self.level_rows = {}
        self.set_feedback(self.coarse, self.reports, self.retrains, decisions=self.decisions)

    def set_feedback(self, coarse, reports, retrains, position=(0, 0), decisions=()):
        """Coarse estimates, reports, CTRL.retrain pulses and decisions, of
        which those due before beat position (stream, beat) are taken as
        already seen."""
        self.coarse_items = sorted(coarse, key=lambda c: (c.stream, c.beat))
        self.report_items = sorted(reports, key=lambda r: (r.stream, r.clock))
        self.retrain_items = sorted(retrains, key=lambda r: (r.stream, r.clock))
        self.decision_items = sorted(decisions, key=lambda d: (d.stream, d.clock))
        stream, beat = position
        if beat:
            seen = (stream, int(self.clock_rows(stream)[beat - 1]))
        else:
            seen = (stream, -1)
        self.coarse_next = sum(1 for c in self.coarse_items if (c.stream, c.beat) < (stream, beat))
        self.report_next = sum(1 for r in self.report_items if (r.stream, r.clock) < seen)
        self.retrain_next = sum(1 for r in self.retrain_items if (r.stream, r.clock) < seen)
        self.decision_next = sum(1 for d in self.decision_items if (d.stream, d.clock) < seen)

    def add_decisions(self, item):
        """Decisions that a provider makes while the model runs.  They must
        lie after every item already taken."""
        keys = [(d.stream, d.clock) for d in self.decision_items]
        index = bisect.bisect_right(keys, (item.stream, item.clock))
        if index < self.decision_next:
            raise ValueError("decisions added before the model's clock")
        self.decision_items.insert(index, item)

    def clock_rows(self, number):
        count = len(self.streams[number])
        return (np.arange(count) if self.clocks is None
                else np.asarray(self.clocks[number], dtype=np.int64))

    def start_stream(self, number):
        g = self.g
        beats = self.streams[number]
        count = len(beats)
        self.number = number
        self.beats = beats
        self.clock_row = self.clock_rows(number)
        self.state = STATE_WAIT
        self.banks = [self.cfg_at(number, 0), self.cfg_at(number, 0)]
        self.last_epoch = None
        self.capture = np.zeros((g.pre_beats, 2, g.samples, 2), dtype=np.int64)
        self.capture_epoch = None
        self.capture_next = 0
        self.plan = []
        self.ring = {}
        self.first_beat = {}
        self.held = False
        self.held_clock = None
        self.count_r = 0
        self.count_u = 0
        self.check_count = 0
        self.check_sum = 0
        self.mant = 0
        self.exponent = 0
        self.t0 = None
        self.t0_beat = None
        self.acc = None
        self.pending = []
        self.seg_count = 0
        self.seg_order = {}
        self.level_rows[number] = np.zeros(count, dtype=np.int64)
        self.stream_rows(number)

    def stream_rows(self, number):
        beats = self.streams[number]
        self.level_row = self.level_rows[number]
        self.ids = beats.ids()
        self.flat_x = np.asarray(beats.x, dtype=np.int64).reshape(-1, 2)
        self.flat_y = np.asarray(beats.y, dtype=np.int64).reshape(-1, 2)

    def step(self, b):
        g = self.g
        out = self.out
        number = self.number
        beats = self.beats
        tags = beats.tags
        ids = self.ids
        clock = self.clock_row[b]
        pre, first, last, beat, epoch, good = (tags[b, 0], tags[b, 1], tags[b, 2],
                                               tags[b, 3], tags[b, 5], tags[b, 7])

        # reports and requests of earlier clocks, a report first on a tie
        reports = self.report_items
        retrains = self.retrain_items
        decisions = self.decision_items
        while True:
            report = reports[self.report_next] if self.report_next < len(reports) else None
            request = (retrains[self.retrain_next] if self.retrain_next < len(retrains)
                       else None)
            decided = (decisions[self.decision_next] if self.decision_next < len(decisions)
                       else None)
            due_report = report is not None and (report.stream, report.clock) < (number, clock)
            due_request = request is not None and (request.stream,
                                                   request.clock) < (number, clock)
            due_decided = decided is not None and (decided.stream,
                                                   decided.clock) < (number, clock)
            first_clock = min(item.clock for item, due in ((report, due_report),
                                                           (request, due_request),
                                                           (decided, due_decided)) if due) \
                if (due_report or due_request or due_decided) else None
            if due_report and report.clock == first_clock:
                self.report_next += 1
                if report.stream == number:
                    self.report(report, b)
            elif due_decided and decided.clock == first_clock:
                self.decision_next += 1
                if decided.stream == number:
                    self.decided(decided)
            elif due_request:
                self.retrain_next += 1
                if request.stream == number and self.state == STATE_TRACK:
                    self.held = True
                    self.held_clock = request.clock
            else:
                break

        changed = False
        if epoch != self.last_epoch:
            new_bank = self.cfg_at(number, b)
            if self.last_epoch is not None:
                changed = target_changed(self.banks[self.last_epoch & 1], new_bank)
            self.banks[epoch & 1] = new_bank
            self.last_epoch = epoch

        # a touched unit withdraws every request, its own swap included
        next_id = ids[b] if not pre else cfo.segment_id(epoch, 0)
        if first and not good:
            self.touched(b, next_id, pre)
            self.capture_epoch = None
        elif changed and self.state != STATE_WAIT:
            self.target_change(b, next_id, pre)

        # swap carried out at the first beat of its segment
        if first and not pre:
            self.first_beat[ids[b]] = b
            self.seg_order[ids[b]] = self.seg_count
            self.seg_count += 1
            if self.plan and cfo.id_before(self.plan[0].seg_id, ids[b]):
                raise ValueError("a swap request is late")
            if self.pending:
                due = (self.pending[0].seg_id + D_DD[g.sym_per_clk]) % cfo.SEG_ID_MOD
                if due == ids[b] or cfo.id_before(due, ids[b]):
                    raise AssertionError(f"the outcome of segment {self.pending[0].seg_id} is "
                                         f"late at segment {ids[b]}")
            if self.plan and self.plan[0].seg_id == ids[b]:
                self.carry_out(self.plan.pop(0), b)

        # regressors written at the last beat of a segment
        if last and not pre:
            start = self.first_beat.get(ids[b])
            if start is not None:
                first_sample = start * g.samples
                window_x = regressor_window(self.flat_x, first_sample)
                window_y = regressor_window(self.flat_y, first_sample)
                self.ring[ids[b]] = (window_x, window_y, start)
                out.rgr.append((number, b, int(ids[b]), window_x, window_y))

        # capture
        if self.state == STATE_WAIT and pre:
            if first:
                self.capture_epoch = epoch if good else None
                self.capture_next = 0
            if epoch == self.capture_epoch and beat == self.capture_next:
                self.capture[beat, 0] = beats.x[b]
                self.capture[beat, 1] = beats.y[b]
                self.capture_next += 1
            else:
                self.capture_epoch = None

        # coarse estimate after this beat
        coarse = self.coarse_items
        while (self.coarse_next < len(coarse)
               and (coarse[self.coarse_next].stream, coarse[self.coarse_next].beat) <= (number, b)):
            item = coarse[self.coarse_next]
            self.coarse_next += 1
            if self.state != STATE_WAIT:
                out.stray_coarse.append((number, b))
                continue
            whole = self.capture_epoch == item.epoch and self.capture_next == g.pre_beats
            if not whole:
                out.coarse_req.append((number, b))
                continue
            cfg = self.banks[item.epoch & 1]
            rows = self.acquisition_rows(item.epoch, self.clock_row[b] + 1, cfg)
            passes = acquisition(self.capture[:, 0].reshape(-1, 2),
                                 self.capture[:, 1].reshape(-1, 2), item.df, cfg, g.sym_per_clk,
                                 rows=rows)
            out.acquisitions.append(passes)
            self.state = STATE_RUN
            self.plan = [SwapRecord(number, -1, (cfo.SEG_PER_SF * item.epoch + p.slot)
                                    % cfo.SEG_ID_MOD, p.good, p.standby, p.mse,
                                    p.outcome, p.mant, p.exponent)
                         for p in passes]
        self.level_row[b] = self.level

    def end_stream(self):
        """The reports and requests of the stream left at its end are dropped."""
        number = self.number
        reports = self.report_items
        while self.report_next < len(reports) and reports[self.report_next].stream == number:
            self.report_next += 1
        retrains = self.retrain_items
        while self.retrain_next < len(retrains) and retrains[self.retrain_next].stream == number:
            self.retrain_next += 1
        decisions = self.decision_items
        while (self.decision_next < len(decisions)
               and decisions[self.decision_next].stream == number):
            self.decision_next += 1
        self.pending = []
        self.out.retrain.append(self.level_row)
        self.level = 0

    # -------------------------------------------------------------------------
    # Saved state
    # -------------------------------------------------------------------------

    STREAM_FIELDS = ("state", "last_epoch", "capture_epoch", "capture_next", "held",
                     "held_clock", "count_r", "count_u", "check_count", "check_sum", "mant",
                     "exponent", "t0", "t0_beat", "acc", "seg_count")

    def save(self):
        state = {"level": self.level, "history": len(self.history), "last_mse": self.last_mse,
                 "number": self.number,
                 "lengths": {name: len(getattr(self.out, name)) for name in self.OUT_LISTS}}
        if self.number >= 0:
            state.update({name: getattr(self, name) for name in self.STREAM_FIELDS})
            state.update(banks=list(self.banks), capture=self.capture.copy(),
                         plan=[replace(record) for record in self.plan], ring=dict(self.ring),
                         first_beat=dict(self.first_beat), pending=list(self.pending),
                         seg_order=dict(self.seg_order))
        return state

    def restore(self, state):
        self.level = state["level"]
        del self.history[state["history"]:]
        self.last_mse = state["last_mse"]
        for name, length in state["lengths"].items():
            del getattr(self.out, name)[length:]
        self.number = state["number"]
        if self.number < 0:
            return
        for name in self.STREAM_FIELDS:
            setattr(self, name, state[name])
        self.banks = list(state["banks"])
        self.capture = state["capture"].copy()
        self.plan = [replace(record) for record in state["plan"]]
        self.ring = dict(state["ring"])
        self.first_beat = dict(state["first_beat"])
        self.pending = list(state["pending"])
        self.seg_order = dict(state["seg_order"])
        self.beats = self.streams[self.number]
        self.clock_row = self.clock_rows(self.number)
        self.stream_rows(self.number)

    def run(self):
        self.begin()
        for number, beats in enumerate(self.streams):
            self.start_stream(number)
            for b in range(len(beats)):
                self.step(b)
            self.end_stream()
        return self.out

    # -------------------------------------------------------------------------
    # Events
    # -------------------------------------------------------------------------

    def raise_level(self, b):
        if not self.level:
            self.out.retrain_starts.append((self.number, b))
        self.level = 1

    def carry_out(self, done, b):
        out = self.out
        done.beat = b
        if done.formed >= 0:
            done.slack = int(self.clock_row[b]) - done.formed
        out.swaps.append(done)
        self.history.append((self.number, b, done.taps))
        if done.outcome in (OUT_ACQUIRED, OUT_CONTINUE):
            self.last_mse = done.mse
        if done.outcome == OUT_ACQUIRED:
            self.state = STATE_TRACK
            self.level = 0
            self.t0 = done.seg_id
            self.t0_beat = b
            self.acc = np.asarray(done.taps, dtype=np.int64) << ACC_EXTRA
            self.mant = done.mant
            self.exponent = done.exponent
            self.count_r = 0
            self.count_u = 0
            self.check_count = 0
            self.check_sum = 0
            self.held = False
            out.events.append("done")
        elif done.outcome == OUT_RETRAIN:
            self.state = STATE_WAIT
            out.coarse_req.append((self.number, b))
        elif done.outcome == OUT_TARGET:
            out.coarse_req.append((self.number, b))

    def touched(self, b, next_id, pre):
        """First beat of a unit touched by blanking or loss of signal."""
        if self.state in (STATE_RUN, STATE_TRACK, STATE_RETRAIN):
            self.raise_level(b)
        self.state = STATE_WAIT
        self.ring = {}
        self.pending = []
        self.count_r = 0
        self.held = False
        seg_id = next_id if pre else (next_id + 1) % cfo.SEG_ID_MOD
        self.plan = [SwapRecord(self.number, -1, seg_id, 0, meq.initial_taps(), -1, OUT_TOUCHED)]
        self.out.coarse_req.append((self.number, b))

    def target_change(self, b, next_id, pre):
        """First beat of a new epoch whose target changed, in RUN, TRACK or
        RETRAIN: retrain from the next epoch's preamble."""
        self.raise_level(b)
        self.state = STATE_WAIT
        self.ring = {}
        self.pending = []
        self.count_r = 0
        self.held = False
        seg_id = next_id if pre else (next_id + 1) % cfo.SEG_ID_MOD
        self.plan = [SwapRecord(self.number, -1, seg_id, 0, meq.initial_taps(), self.last_mse,
                                OUT_TARGET)]
        self.out.target_changes.append((self.number, b))

    def track_target(self, epoch, clock, cfg):
        if self.trk is None:
            return cfg_track_target(cfg)
        return self.trk(self.number, epoch, clock)

    def acquisition_rows(self, epoch, clock, cfg):
        """Acquisition target of each real dimension: None takes train_h in
        least-squares mode.  In fixed mode it is the tracking target that
        i_trk_bank shows for the captured epoch, without its third tap when
        tgt_three_tap is clear."""
        if cfg["tgt_ls_mode"]:
            return None
        rows = self.track_target(epoch, clock, cfg).c
        if cfg["tgt_three_tap"]:
            return [list(row) for row in rows]
        return [[row[0], row[1], 0] for row in rows]

    def report(self, item, b):
        """A segment report on a clock before beat b."""
        k = item.seg_id
        if item.good is None:
            if k not in self.first_beat:
                return
            self.provider(self, item, self.first_beat[k])
            self.out.reports.append(item)
        # the segment must have been equalized by the tracked set
        if self.state != STATE_TRACK or k not in self.first_beat:
            return
        start = self.first_beat[k]
        if start < self.t0_beat:
            return
        cfg = self.cfg_at(self.number, start)

        # acquisition check, divergence count and a held request
        retrain = False
        checked = self.check_count >= ACQ_CHECK
        if item.good:
            if self.check_count < ACQ_CHECK:
                self.check_count += 1
                self.check_sum += int(item.mse)
                if (self.check_count == ACQ_CHECK
                        and self.check_sum > ACQ_CHECK * int(cfg["acq_mse_thr"])):
                    self.out.events.append("fail")
                    retrain = True
            if item.mse > cfg["div_mse_thr"]:
                self.count_r = min(R_MAX, self.count_r + 1)
                if cfg["div_run"] and self.count_r >= cfg["div_run"]:
                    self.out.events.append("diverge")
                    retrain = True
            else:
                self.count_r = 0
        if self.held and item.clock > self.held_clock:
            self.held = False
            retrain = True

        if retrain:
            self.raise_level(b)
            self.state = STATE_RETRAIN
            self.queue(Pending(k, start, OUT_RETRAIN, item.clock))
            self.out.updates.append(Update(self.number, k, start, OUT_RETRAIN, None, None,
                                           None, item.clock))
            return
        if not item.good or k not in self.ring:
            return
        rgr_x, rgr_y, _ = self.ring[k]
        wanted = self.track_target(k // cfo.SEG_PER_SF % 4, item.clock, cfg)
        rotated, grad = tracking_step(wanted, self.active_at(k), rgr_x, rgr_y, item.phases,
                                      self.beats.pilots[start])
        allowed = bool(cfg["dd_en"]) and checked and not item.slip
        if allowed and item.data_phases is None:
            raise ValueError("a report that may take data terms has no link E phases")
        self.queue(Pending(k, start, OUT_UPDATE, item.clock, wanted, cfg, rotated, rgr_x, rgr_y,
                           grad, allowed, item.data_phases))

    # -------------------------------------------------------------------------
    # Outcomes in segment order
    # -------------------------------------------------------------------------

    def queue(self, pending):
        """An outcome waits until the decisions of its segment, or of a later
        one, have ended.  A retrain outcome needs none, but keeps its place."""
        self.pending.append(pending)
        if sum(1 for p in self.pending if p.outcome == OUT_UPDATE) > RPT_QUEUE:
            raise AssertionError("more reports wait for decisions than the report queue holds")
        self.form(None)

    def decided(self, item):
        """Decisions of segment item.seg_id have ended."""
        order = self.seg_order.get(item.seg_id)
        if order is None or item.seg_id not in self.first_beat:
            return
        self.form(item)

    def form(self, item):
        """Forms the outcomes at the head of the queue that the decisions of
        item (None: no decisions) release, in segment order."""
        g = self.g
        while self.pending:
            head = self.pending[0]
            if head.outcome == OUT_UPDATE:
                if item is None:
                    return
                later = self.first_beat.get(item.seg_id, -1)
                if head.start > later:
                    return
            self.pending.pop(0)
            target = (head.seg_id + D_DD[g.sym_per_clk]) % cfo.SEG_ID_MOD
            if head.outcome == OUT_RETRAIN:
                self.plan.append(SwapRecord(self.number, -1, target, 0, meq.initial_taps(),
                                            self.last_mse, OUT_RETRAIN))
                continue

            # data terms from the segment's own whole decisions
            own = (item is not None and item.seg_id == head.seg_id
                   and head.start == self.first_beat.get(item.seg_id))
            grad_data = None
            # missing decisions are known from the first beat of a later segment's
            formed = item.clock if own or item.first is None else item.first
            update = Update(self.number, head.seg_id, head.start, OUT_UPDATE, head.rotated,
                            head.rgr_x, head.rgr_y, head.clock, head.target, formed=formed)
            if head.data_allowed and own and item.levels is not None:
                first_sample = head.start * g.samples
                positions = data_positions(head.target)
                phases = head.data_phases[:len(positions)]
                windows_x = data_windows(self.flat_x, first_sample, positions)
                windows_y = data_windows(self.flat_y, first_sample, positions)
                rotated, grad_data, errors = data_terms(head.target, item.levels,
                                                        self.active_at(head.seg_id),
                                                        windows_x, windows_y, phases)
                update.data = True
                update.data_errors = errors
                update.data_rotated = rotated
            self.count_u = min(COUNT_MAX, self.count_u + 1)
            shift = step_shift(head.cfg, self.count_u)
            update.shift = shift
            self.acc, taps = leaky_update(self.acc, head.grad, head.cfg, shift, self.mant,
                                          self.exponent, grad_data)
            self.plan.append(SwapRecord(self.number, -1, target, 1, taps, self.last_mse,
                                        OUT_UPDATE, formed=formed))
            self.out.updates.append(update)
            waiting = sum(1 for swap in self.plan if swap.outcome == OUT_UPDATE)
            if waiting > SET_QUEUE[g.sym_per_clk]:
                raise AssertionError("more sets wait than the set queue holds")
            if self.seg_count - 1 - self.seg_order[head.seg_id] >= RGR_SLOTS[g.sym_per_clk]:
                raise AssertionError(f"the ring slot of segment {head.seg_id} was rewritten "
                                     "before its outcome was formed")

    def quality_at(self, seg_id):
        """Quality state of orm_meq at the first beat of a segment."""
        start = self.first_beat[seg_id]
        quality = 0
        for swap in self.out.swaps:
            if swap.stream == self.number and swap.beat <= start:
                quality = swap.good
        return quality

    def active_at(self, seg_id):
        """Active set of a segment that has entered: the latest swap carried
        out at or before its first beat."""
        start = self.first_beat[seg_id]
        for stream, beat, taps in reversed(self.history):
            if (stream, beat) <= (self.number, start):
                return taps
        return meq.initial_taps()


def target_changed(previous, new):
    """Whether the target of an epoch changed against the previous epoch's bank."""
    if any(int(previous[name]) != int(new[name]) for name in TARGET_FIELDS):
        return True
    fields = TRAIN_FIELDS if new["tgt_ls_mode"] else TGT_H
    return any(int(previous[name]) != int(new[name]) for name in fields)


def run(geometry, streams, cfg, coarse=(), reports=(), retrains=(), clocks=None,
        provider=None, trk=None, decisions=()):
    return Tap(geometry, streams, cfg, coarse, reports, retrains, clocks, provider, trk,
               decisions).run()
