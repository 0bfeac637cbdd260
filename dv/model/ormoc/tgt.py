# =============================================================================
# tgt.py : target sets and branch-metric scales of orm_tgt
# =============================================================================
"""Bit-exact model of orm_tgt: fixed, training and fitted target sets.

The sets follow the beats of link D.  A set is loaded on the first beat of a
preamble and on a beat whose epoch differs from the previous beat's; its
taps and state count show on link F on the clock after that beat and its
scales TGT_LAT clocks after that beat.  The least-squares fit reads the
rotated beats of link E.
"""

from dataclasses import dataclass, field

import numpy as np

from . import common_ref
from . import frame
from .cpr import PRE_CODES, Tag, TargetSet

NUM_DIM   = 4
TGT_TAPS  = 3
SCALE_W   = 16
SCALE_MAX = (1 << SCALE_W) - 1
BM_SHIFT  = 21      # 2^11 from 1 / (2 nvar) with 12 fraction bits, 2^10 for S
TGT_LAT   = 8

RECIP_CFG = common_ref.RecipConfig(in_w=16, mant_w=16, table_bits=8, iterations=1)

# Tracking targets: monic taps of each set, TRK_TGT_LAT clocks behind it
TRK_TGT_LAT = 7
MONIC_MIN   = 32
MONIC_ONE   = 128
TGT_W       = 10
RECIP_H_CFG = common_ref.RecipConfig(in_w=9, mant_w=16, table_bits=8, iterations=1)


@dataclass(frozen=True)
class TgtConfig:
    """The orm_tgt fields of one committed set."""

    ls_mode: int = 0
    three_tap: int = 1
    h: tuple = ((128, 64, 32),) * NUM_DIM
    nvar: tuple = (0x0400,) * NUM_DIM
    bm_gain: int = 16
    train_three_tap: int = 1
    train_h: tuple = (128, 64, 32)


def scale(bm_gain, nvar):
    """S = bm_gain / (2 nvar) through the reciprocal, 10 fraction bits."""
    if nvar == 0:
        return SCALE_MAX
    mant, exponent, _ = common_ref.recip(RECIP_CFG, nvar)
    shift = RECIP_CFG.frac + exponent
    value = (bm_gain * (1 << BM_SHIFT) * mant + (1 << (shift - 1))) >> shift
    return min(SCALE_MAX, value)


def target_set(config):
    """The set that a load of this configuration gives."""
    if config.ls_mode:
        three_tap = config.train_three_tap
        rows = (config.train_h,) * NUM_DIM
    else:
        three_tap = config.three_tap
        rows = config.h
    h = tuple(tuple(int(row[k]) if (k < TGT_TAPS - 1 or three_tap) else 0
                    for k in range(TGT_TAPS)) for row in rows)
    scales = tuple(scale(config.bm_gain, config.nvar[d]) for d in range(NUM_DIM))
    return TargetSet(three_tap=int(three_tap), h=h, scale=scales)


def monic(row):
    """Tracking taps of one dimension's taps H[0..2]: H / H[0] in the target
    format when H[0] >= 0.25, the taps themselves otherwise."""
    row = tuple(int(v) for v in row)
    if row[0] < MONIC_MIN:
        return row
    mant, exponent, _ = common_ref.recip(RECIP_H_CFG, row[0])
    shift = 8 + exponent
    return (MONIC_ONE,) + tuple(
        max(-(1 << (TGT_W - 1)), min((1 << (TGT_W - 1)) - 1,
                                     (v * mant + (1 << (shift - 1))) >> shift))
        for v in row[1:])


def track_target(target):
    """(state count, monic taps of the four dimensions) of a TargetSet."""
    return int(target.three_tap), tuple(monic(row) for row in target.h)


def loads(valid, pre, first, epoch):
    """Lines whose beat loads a set: a preamble's first beat, or a beat whose
    epoch differs from the previous beat's."""
    result = []
    previous = None
    for line, (v, p, f, e) in enumerate(zip(valid, pre, first, epoch)):
        if not v:
            continue
        if (p and f) or (previous is not None and e != previous):
            result.append(line)
        previous = e
    return result


def link_f(configs, reset_config, valid, pre, first, epoch):
    """Per line, the two sets that link F shows on that line: taps and state
    count from the loads on earlier lines, scales from the loads at least
    TGT_LAT lines earlier.  Returns (taps sets, scales) per line."""
    initial = target_set(reset_config)
    taps = [initial, initial]
    scales = [initial.scale, initial.scale]
    pending = []
    shown = []
    load_lines = set(loads(valid, pre, first, epoch))
    for line in range(len(valid)):
        while pending and pending[0][0] <= line:
            _, bank, values = pending.pop(0)
            scales[bank] = values
        shown.append((tuple(taps), tuple(scales)))
        if line in load_lines:
            bank = epoch[line] & 1
            new = target_set(configs[line])
            taps[bank] = new
            pending.append((line + TGT_LAT, bank, new.scale))
    return shown


# =============================================================================
# Least-squares fit
# =============================================================================

EPOCHS       = 4
LS_MIN_POS   = 96
LS_SOLVE_LAT = 329     # clocks from the close on link E to the solve
LS_SOLVE_MAX = 600
ENERGY_MIN   = 4096
TGT_MIN      = -512
TGT_MAX      = 511
NVAR_MAX     = (1 << 16) - 1
SYM_FRAC     = 6
TGT_FRAC     = 7
NVAR_FRAC    = 12

# Agreement with a floating-point fit of the same samples, in LSBs
FLOAT_TAP_TOL  = 1.0
FLOAT_NVAR_ABS = 8.0
FLOAT_NVAR_REL = 0.01

RECIP_D_CFG = common_ref.RecipConfig(in_w=27, mant_w=16, table_bits=8, iterations=1)
RECIP_N_CFG = common_ref.RecipConfig(in_w=10, mant_w=16, table_bits=8, iterations=1)


def fit_positions(pre, three_tap):
    """Known positions of a unit that the fit reads."""
    if pre:
        return range(2 if three_tap else 1, frame.PRE_SYM)
    return range(frame.SEG_SYM - 1, frame.SEG_SYM) if three_tap \
        else range(frame.SEG_SYM - 2, frame.SEG_SYM)


def known_code(pre, pilots, pol, n):
    """Corner code of known symbol n of a unit on one polarization."""
    if pre:
        return int(PRE_CODES[pol][n])
    return int(pilots[pol][n - frame.DATA_SYM])


def signs(pre, pilots, three_tap, n):
    """s[d][i] of position n: +1 for a +3 component of a[n - i], -1 for -3,
    and 0 for the third tap of the 2-tap target."""
    result = np.zeros((NUM_DIM, TGT_TAPS), dtype=np.int64)
    for i in range(TGT_TAPS if three_tap else TGT_TAPS - 1):
        for pol in range(2):
            code = known_code(pre, pilots, pol, n - i)
            for comp in range(2):
                result[2 * pol + comp, i] = -1 if (code >> comp) & 1 else 1
    return result


@dataclass
class Sums:
    """Exact accumulators of one fit, per dimension, and the samples that
    fed them for the floating-point reference."""

    n: int = 0
    g: np.ndarray = field(default_factory=lambda: np.zeros((NUM_DIM, 3), dtype=np.int64))
    b: np.ndarray = field(default_factory=lambda: np.zeros((NUM_DIM, 3), dtype=np.int64))
    q: np.ndarray = field(default_factory=lambda: np.zeros(NUM_DIM, dtype=np.int64))
    rows: list = field(default_factory=list)     # (signs (4, 3), samples (4,))

    def add(self, s, y):
        y = np.asarray(y, dtype=np.int64)
        self.n += 1
        self.g[:, 0] += s[:, 0] * s[:, 1]
        self.g[:, 1] += s[:, 0] * s[:, 2]
        self.g[:, 2] += s[:, 1] * s[:, 2]
        self.b += s * y[:, None]
        self.q += y * y
        self.rows.append((s, y))


@dataclass
class Fit:
    """One fit: its epoch, its sums, the line that closed it and the result."""

    epoch: int
    three_tap: int
    matched: int
    close_line: int
    sums: Sums
    blanked: bool = False
    solved: bool = False
    cause: str = ""
    h: tuple = ()          # four dimensions of three taps
    nvar: tuple = ()


def solve_dim(n, a, b, c, bv, q):
    """Sequential solve of one dimension: (taps, nvar) or (None, cause)."""
    m00, m11, m22 = n * n - c * c, n * n - b * b, n * n - a * a
    m01, m02, m12 = b * c - a * n, a * c - b * n, a * b - c * n
    d2 = m22
    d3 = n * m00 + a * m01 + b * m02
    if 4 * d2 < n * n or 4 * d3 < n * d2:
        return None, "pivot"

    adjugate = ((m00, m01, m02), (m01, m11, m12), (m02, m12, m22))
    k = [sum(adjugate[i][j] * bv[j] for j in range(3)) for i in range(3)]
    if 3 * d3 >= 1 << RECIP_D_CFG.in_w:
        raise AssertionError("D out of the reciprocal's range")
    mant, exponent, _ = common_ref.recip(RECIP_D_CFG, 3 * d3)
    h = [(k_i * mant + (1 << (13 + exponent))) >> (14 + exponent) for k_i in k]
    if any(not TGT_MIN <= v <= TGT_MAX for v in h):
        return None, "tap range"
    energy = sum(v * v for v in h)
    if energy < ENERGY_MIN:
        return None, "energy"

    residual = (4 * q - 12 * sum(h[i] * bv[i] for i in range(3))
                + 9 * (n * energy + 2 * (a * h[0] * h[1] + b * h[0] * h[2] + c * h[1] * h[2])))
    if residual < 0:
        raise AssertionError("negative residual")
    mant, exponent, _ = common_ref.recip(RECIP_N_CFG, n)
    nvar = (residual * mant + (1 << (16 + exponent))) >> (17 + exponent)
    if nvar > NVAR_MAX:
        return None, "nvar range"
    return (tuple(h), nvar), ""


def solve(fit):
    """Solve a closed fit in place."""
    sums = fit.sums
    if not fit.matched:
        fit.cause = "unmatched"
        return fit
    if fit.blanked:
        fit.cause = "blanked"
        return fit
    if sums.n < LS_MIN_POS:
        fit.cause = "positions"
        return fit
    taps = []
    nvars = []
    for d in range(NUM_DIM):
        a, b, c = (int(v) for v in sums.g[d])
        if not fit.three_tap:
            b = c = 0
        result, cause = solve_dim(sums.n, a, b, c, [int(v) for v in sums.b[d]], int(sums.q[d]))
        if result is None:
            fit.cause = cause
            return fit
        taps.append(result[0])
        nvars.append(result[1])
    fit.solved = True
    fit.h = tuple(taps)
    fit.nvar = tuple(nvars)
    return fit


def float_fit(fit):
    """Floating-point least squares of the same samples: taps in the target
    format's LSBs and the noise variance in the NVAR format's LSBs."""
    taps = TGT_TAPS if fit.three_tap else TGT_TAPS - 1
    s = np.array([row[0] for row in fit.sums.rows], dtype=np.float64)
    y = np.array([row[1] for row in fit.sums.rows], dtype=np.float64) / (1 << SYM_FRAC)
    h = np.zeros((NUM_DIM, TGT_TAPS))
    nvar = np.zeros(NUM_DIM)
    for d in range(NUM_DIM):
        beta, *_ = np.linalg.lstsq(s[:, d, :taps], y[:, d], rcond=None)
        h[d, :taps] = beta / 3.0 * (1 << TGT_FRAC)
        error = y[:, d] - s[:, d, :taps] @ beta
        nvar[d] = np.mean(error * error) * (1 << NVAR_FRAC)
    return h, nvar


def fitted_set(fit, bm_gain):
    scales = tuple(scale(bm_gain, fit.nvar[d]) for d in range(NUM_DIM))
    return TargetSet(three_tap=int(fit.three_tap), h=fit.h, scale=scales)


def tag_from_fields(fields):
    """cpr.Tag of the 19 integers of a tag line."""
    values = [int(v) for v in fields]
    return Tag(*values[:9], pilots=(tuple(values[9:12]), tuple(values[12:15])),
               hist=(tuple(values[15:17]), tuple(values[17:19])))


# =============================================================================
# Unit model over link D and link E
# =============================================================================

@dataclass
class Load:
    line: int
    bank: int
    epoch: int
    source: str            # fixed, training, fitted or held
    target: TargetSet
    fit: Fit = None
    late: Fit = None       # solved fit of the bank that the load discarded


class LeastSquares:
    """orm_tgt one line (clock) at a time: link D loads, link E fits and the
    acquisitions seen on i_acq_good."""

    def __init__(self, reset_config, sym_per_clk):
        self.spc = sym_per_clk
        initial = target_set(reset_config)
        self.banks = [initial, initial]
        self.bank_ls = [None, None]        # (ls_mode, three_tap) of each bank's last load
        self.held = None                   # L
        self.slots = [None, None]          # solved fit held by its epoch bit
        self.last_close = [None, None]
        self.acquired = False
        self.acq_previous = 0
        self.previous_epoch = None
        self.open = None
        self.fits = []
        self.dropped = 0
        self.loads = []

    # -------------------------------------------------------------------------
    # Link D and i_acq_good
    # -------------------------------------------------------------------------

    def acq_good(self, line, value):
        """i_acq_good of a line, after the line's load: an edge in the clock
        of a load counts for the next load."""
        if value and not self.acq_previous:
            self.acquired = True
        self.acq_previous = int(value)

    def link_d(self, line, tag, config):
        """One valid beat of link D.  Returns the Load it makes, or None."""
        loading = (tag.pre and tag.first) or (self.previous_epoch is not None
                                               and tag.epoch != self.previous_epoch)
        self.previous_epoch = tag.epoch
        if not loading:
            return None

        bank = tag.epoch & 1
        slot = self.slots[bank]
        self.slots[bank] = None
        # The model solves a fit on its close, orm_tgt only LS_SOLVE_LAT clocks
        # later, so a load on that clock or before it discards the fit.
        closed = self.last_close[bank]
        late = None
        if slot is not None and line - closed <= LS_SOLVE_LAT:
            late, slot = slot, None
        fit = None
        if not config.ls_mode:
            source = "fixed"
            self.held = None
        elif self.acquired:
            source = "training"
            self.held = None
        elif slot is not None:
            source = "fitted"
            self.held = fit = slot
        elif self.held is not None:
            source = "held"
            fit = self.held
        else:
            source = "training"
        self.acquired = False
        target = target_set(config) if fit is None else fitted_set(fit, config.bm_gain)
        self.banks[bank] = target
        self.bank_ls[bank] = (int(config.ls_mode), int(config.three_tap))
        load = Load(line=line, bank=bank, epoch=tag.epoch, source=source, target=target, fit=fit,
                    late=late)
        self.loads.append(load)
        return load

    @property
    def late(self):
        """Solved fits that a load discarded, because they were still solving."""
        return [load.late for load in self.loads if load.late is not None]

    # -------------------------------------------------------------------------
    # Link E
    # -------------------------------------------------------------------------

    def link_e(self, line, tag, x, y):
        """One valid beat of link E, with x and y of shape (SYM_PER_CLK, 2).
        Returns the Fit that this beat closes, or None."""
        if tag.pre and tag.first:
            if self.open is not None:
                self.dropped += 1
            self.open = None
            mode = self.bank_ls[tag.epoch & 1]
            if mode is not None and mode[0]:
                self.open = Fit(epoch=tag.epoch, three_tap=mode[1], matched=int(tag.matched),
                                close_line=-1, sums=Sums())
        fit = self.open
        if fit is None:
            return None
        if tag.first and not tag.good and tag.epoch == fit.epoch:
            fit.blanked = True
        if tag.good and (not tag.pre or tag.matched):
            base = tag.beat * self.spc
            for n in fit_positions(tag.pre, fit.three_tap):
                if base <= n < base + self.spc:
                    element = n - base
                    samples = (x[element][0], x[element][1], y[element][0], y[element][1])
                    fit.sums.add(signs(tag.pre, tag.pilots, fit.three_tap, n), samples)
        if (not tag.pre and tag.last and tag.seg == frame.SEG_PER_SF - 1
                and tag.epoch == fit.epoch):
            fit.close_line = line
            self.last_close[fit.epoch & 1] = line
            solve(fit)
            self.fits.append(fit)
            if fit.solved:
                self.slots[fit.epoch & 1] = fit
            self.open = None
            return fit
        return None


def float_check(fit, tap_tol=FLOAT_TAP_TOL, nvar_abs=FLOAT_NVAR_ABS, nvar_rel=FLOAT_NVAR_REL):
    """Differences of a solved fit from the floating-point fit, as a list
    of messages for the values outside the tolerance."""
    h_float, nvar_float = float_fit(fit)
    messages = []
    for d in range(NUM_DIM):
        for i in range(TGT_TAPS):
            if abs(fit.h[d][i] - h_float[d, i]) > tap_tol:
                messages.append(f"epoch {fit.epoch} h[{d}][{i}] = {fit.h[d][i]}, "
                                f"float {h_float[d, i]:.3f}")
        if abs(fit.nvar[d] - nvar_float[d]) > nvar_abs + nvar_rel * nvar_float[d]:
            messages.append(f"epoch {fit.epoch} nvar[{d}] = {fit.nvar[d]}, "
                            f"float {nvar_float[d]:.2f}")
    return messages
