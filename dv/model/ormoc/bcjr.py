# =============================================================================
# bcjr.py : bit-exact max-log-MAP detector and its test segments
# =============================================================================
"""Symbol metrics of orm_bcjr from exact max-log-MAP over valid states and
pilot-constrained branches, and the segments that exercise it.

Every array runs over items, one item being one segment in one real
dimension, so a whole test is detected in one pass.  The metrics are exact
integers without any modulo arithmetic.  They are held in int64, which is
exact here because no value exceeds about 2^43 (the largest is S * D * D of
the branch metric).
"""

from dataclasses import dataclass

import numpy as np

from . import fixed
from . import frame

# =============================================================================
# Formats and frame
# =============================================================================

SEG_SYM    = frame.SEG_SYM
PILOT_SYM  = frame.PILOT_SYM
DATA_SYM   = frame.DATA_SYM
NUM_DIM    = 4
NUM_POL    = 2
PAM_LEVELS = 4
LEVELS     = frame.LEVELS

SYM_W      = 12
SYM_FRAC   = 6
TGT_W      = 10
TGT_FRAC   = 7
SCALE_W    = 16
SCALE_FRAC = 10
BM_W       = 9
SM_W       = 12
SYMM_W     = 10

BM_MAX        = (1 << BM_W) - 1
SYMM_MAX      = (1 << SYMM_W) - 1
BM_SHIFT      = 2 * TGT_FRAC + SCALE_FRAC
MODULO_SPREAD = 1 << (SM_W - 1)

LEVEL_M3 = 0
LEVEL_P3 = 3

# Larger than any reachable path metric (96 steps of 511) and small enough
# that three of them still add up inside int64.
UNREACHED = 1 << 40

# Items times states times steps of one block of the candidate spreads
SPREAD_BLOCK = 1 << 15

# Items times states up to which a step takes its smallest candidate by one
# reduction, which has fewer array calls than the elementwise minimums
FEW_ITEMS = 1 << 8


# =============================================================================
# Trellis
# =============================================================================

@dataclass(frozen=True)
class Trellis:
    memory: int
    states: int
    next_state: np.ndarray  # (states, levels)
    previous: np.ndarray    # L(a[n-1]) of a state
    oldest: np.ndarray      # L(a[n-2]) of a state, zero for memory 1


def trellis(memory):
    states = PAM_LEVELS ** memory
    state = np.arange(states)[:, None]
    level = np.arange(PAM_LEVELS)[None, :]
    top = PAM_LEVELS ** (memory - 1)
    next_state = level * top + state // PAM_LEVELS
    previous = np.arange(states) // top
    oldest = np.arange(states) % PAM_LEVELS if memory == 2 else np.zeros(states, np.int64)
    return Trellis(memory, states, next_state, previous, oldest)


def state_index(memory, newest, older=None):
    """State index from level indices of a[n-1] (and a[n-2])."""
    if memory == 2:
        return PAM_LEVELS * np.asarray(newest) + np.asarray(older)
    return np.asarray(newest)


# =============================================================================
# Branch metrics
# =============================================================================

def branch_metrics(samples, taps, scale, memory):
    """G of every step, state and level, shape (items, 96, states, 4).

    samples  (items, 96) rotated samples, SYM format
    taps     (items, 3) target taps, TGT format
    scale    (items,) branch-metric scale, SCALE format
    """
    grid = trellis(memory)
    value = LEVELS.astype(np.int64)
    taps = np.asarray(taps, dtype=np.int64)
    newest = value[None, None, :]
    previous = value[grid.previous][None, :, None]
    output = taps[:, 0, None, None] * newest + taps[:, 1, None, None] * previous
    if memory == 2:
        oldest = value[grid.oldest][None, :, None]
        output = output + taps[:, 2, None, None] * oldest

    # round half up by BM_SHIFT, in place on the one large array
    metric = 2 * np.asarray(samples, dtype=np.int64)[:, :, None, None] - output[:, None]
    np.multiply(metric, metric, out=metric)
    metric *= np.asarray(scale, dtype=np.int64)[:, None, None, None]
    metric += 1 << (BM_SHIFT - 1)
    metric >>= BM_SHIFT
    return np.minimum(metric, BM_MAX, out=metric)


# =============================================================================
# Detector
# =============================================================================

@dataclass
class Detection:
    symbol_metrics: np.ndarray    # (items, 96, 4) SM, SYMM format
    forward_peak: np.ndarray      # (items,) largest valid forward metric
    backward_peak: np.ndarray     # (items,) largest valid backward metric
    candidate_spread: np.ndarray  # (items,) widest spread of one ACS's valid candidates
    state_spread: np.ndarray      # (items,) widest spread of valid state metrics of a step


def _allowed(pilots):
    """Allowed levels per step, (items, 96, 4)."""
    items = len(pilots)
    allowed = np.ones((items, SEG_SYM, PAM_LEVELS), dtype=bool)
    for position in range(PILOT_SYM):
        step = DATA_SYM + position
        allowed[:, step] = np.arange(PAM_LEVELS)[None, :] == pilots[:, position, None]
    return allowed


def _spread(values, valid, axes):
    top = np.max(np.where(valid, values, -UNREACHED), axis=axes)
    low = np.min(np.where(valid, values, UNREACHED), axis=axes)
    return np.where(np.any(valid, axis=axes), top - low, 0)


def _min4(parts):
    """Elementwise smallest of four arrays, which numpy forms far faster than
    a reduction over an inner axis."""
    return np.minimum(np.minimum(parts[0], parts[1]), np.minimum(parts[2], parts[3]))


def _detect_memory(samples, hist, pilots, taps, scale, memory, spreads=True):
    grid = trellis(memory)
    items = len(samples)
    states = grid.states
    groups = states // PAM_LEVELS
    rows = np.arange(items)

    # A barred level gets a branch metric of UNREACHED, so a sum is at or
    # above UNREACHED exactly when one of its terms is not valid. Such sums
    # grow over the steps (below 2^48) and are clipped back to UNREACHED once
    # the recursions end.
    gamma = np.where(_allowed(pilots)[:, :, None, :],
                     branch_metrics(samples, taps, scale, memory), UNREACHED)

    # step first, then state s = 4 q + r, which goes to l * groups + q
    gamma_steps = np.ascontiguousarray(
        gamma.reshape(items, SEG_SYM, groups, PAM_LEVELS, PAM_LEVELS).transpose(1, 0, 2, 3, 4))

    # start and end states
    start = state_index(memory, hist[:, 1], hist[:, 0])
    end = state_index(memory, pilots[:, 2], pilots[:, 1])

    # forward, axes (step, item, q, r)
    alpha = np.full((SEG_SYM + 1, items, groups, PAM_LEVELS), UNREACHED, dtype=np.int64)
    alpha[0].reshape(items, states)[rows, start] = 0
    few = items * states <= FEW_ITEMS
    for step in range(SEG_SYM):
        now = alpha[step]
        branch = gamma_steps[step]
        if few:
            best = (now[:, :, :, None] + branch).min(axis=2)
        else:
            best = _min4([now[:, :, r, None] + branch[:, :, r] for r in range(PAM_LEVELS)])
        alpha[step + 1] = best.transpose(0, 2, 1).reshape(items, groups, PAM_LEVELS)

    # backward
    beta = np.full((SEG_SYM + 1, items, groups, PAM_LEVELS), UNREACHED, dtype=np.int64)
    beta[SEG_SYM].reshape(items, states)[rows, end] = 0
    for step in range(SEG_SYM - 1, -1, -1):
        future = beta[step + 1].reshape(items, PAM_LEVELS, groups)
        branch = gamma_steps[step]
        if few:
            beta[step] = (branch + future.transpose(0, 2, 1)[:, :, None, :]).min(axis=3)
        else:
            beta[step] = _min4([branch[:, :, :, l] + future[:, l, :, None]
                                for l in range(PAM_LEVELS)])

    # The candidate spreads need only the finished recursions, so they are
    # formed over blocks of steps and not inside the step loops, where the
    # array calls on a few items cost more than the arithmetic.
    candidate_spread = np.zeros(items, dtype=np.int64)
    if spreads:
        block = max(1, SPREAD_BLOCK // max(1, items * states))
        for first in range(0, SEG_SYM, block):
            steps = slice(first, min(SEG_SYM, first + block))
            candidate = alpha[steps][:, :, :, :, None] + gamma_steps[steps]
            candidate_spread = np.maximum(
                candidate_spread,
                np.max(_spread(candidate, candidate < UNREACHED, 3), axis=(0, 2, 3)))
            future = beta[1:][steps].reshape(-1, items, PAM_LEVELS, groups)
            candidate = gamma_steps[steps] + future.transpose(0, 1, 3, 2)[:, :, :, None, :]
            candidate_spread = np.maximum(
                candidate_spread,
                np.max(_spread(candidate, candidate < UNREACHED, 4), axis=(0, 2, 3)))
    np.minimum(alpha, UNREACHED, out=alpha)
    np.minimum(beta, UNREACHED, out=beta)

    # symbol metrics, the smallest over r and then over q
    future = beta[1:].reshape(SEG_SYM, items, PAM_LEVELS, groups).transpose(0, 1, 3, 2)
    head = alpha[:SEG_SYM]
    total = _min4([head[:, :, :, r, None] + gamma_steps[:, :, :, r]
                   for r in range(PAM_LEVELS)]) + future
    metric = total[:, :, 0]
    for group in range(1, groups):
        metric = np.minimum(metric, total[:, :, group])
    metric = np.minimum(metric, UNREACHED).transpose(1, 0, 2)
    has_metric = metric < UNREACHED
    smallest = np.min(metric, axis=2, keepdims=True)
    symbol_metrics = np.where(has_metric, np.minimum(metric - smallest, SYMM_MAX), SYMM_MAX)

    alpha = alpha.reshape(SEG_SYM + 1, items, states).transpose(1, 0, 2)
    beta = beta.reshape(SEG_SYM + 1, items, states).transpose(1, 0, 2)
    forward_valid = alpha < UNREACHED
    backward_valid = beta < UNREACHED
    state_spread = np.zeros(items, dtype=np.int64)
    if spreads:
        state_spread = np.maximum(np.max(_spread(alpha, forward_valid, 2), axis=1),
                                  np.max(_spread(beta, backward_valid, 2), axis=1))
    return Detection(
        symbol_metrics=np.ascontiguousarray(symbol_metrics),
        forward_peak=np.max(np.where(forward_valid, alpha, 0), axis=(1, 2)),
        backward_peak=np.max(np.where(backward_valid, beta, 0), axis=(1, 2)),
        candidate_spread=candidate_spread,
        state_spread=state_spread)


# Detections of recent items by their inputs. The chain model detects the
# segments of a window again in each of its rounds, in the margin of the next
# window and in its last whole round, so most items repeat.
CACHE_ITEMS = 1 << 16
_cache = {}


def _item_keys(samples, hist, pilots, taps, scale, three_tap, spreads):
    # every input fits int32 once its format is checked
    fields = np.concatenate([samples, hist, pilots, taps, scale[:, None], three_tap[:, None],
                             np.full((len(samples), 1), spreads)], axis=1).astype(np.int32)
    return [row.tobytes() for row in fields]


def detect(samples, hist, pilots, taps, scale, three_tap, spreads=True):
    """Symbol metrics of every item.  Without spreads the candidate and state
    spreads, which only check the hardware's arithmetic, are left at 0.

    samples    (items, 96) rotated samples, SYM format
    hist       (items, 2) level indices of a[-2], a[-1]
    pilots     (items, 3) level indices of a[93], a[94], a[95]
    taps       (items, 3) H[0], H[1], H[2], TGT format
    scale      (items,) S, SCALE format
    three_tap  (items,) 16 states when true, 4 when false
    """
    samples = np.asarray(samples, dtype=np.int64)
    hist = np.asarray(hist, dtype=np.int64)
    pilots = np.asarray(pilots, dtype=np.int64)
    taps = np.asarray(taps, dtype=np.int64)
    scale = np.asarray(scale, dtype=np.int64)
    three_tap = np.asarray(three_tap, dtype=bool)
    items = len(samples)
    _check_formats(samples, taps, scale)

    # detect each new input once
    keys = _item_keys(samples, hist, pilots, taps, scale, three_tap, bool(spreads))
    first = {}
    for index, key in enumerate(keys):
        if key not in _cache and key not in first:
            first[key] = index
    fresh = np.array(list(first.values()), dtype=np.int64)
    for memory in (2, 1):
        chosen = fresh[three_tap[fresh] == (memory == 2)]
        if not len(chosen):
            continue
        part = _detect_memory(samples[chosen], hist[chosen], pilots[chosen], taps[chosen],
                              scale[chosen], memory, spreads)
        for offset, index in enumerate(chosen.tolist()):
            _cache[keys[index]] = (part.symbol_metrics[offset].astype(np.int16),
                                   int(part.forward_peak[offset]),
                                   int(part.backward_peak[offset]),
                                   int(part.candidate_spread[offset]),
                                   int(part.state_spread[offset]))

    entries = [_cache[key] for key in keys]
    result = Detection(
        symbol_metrics=np.zeros((items, SEG_SYM, PAM_LEVELS), dtype=np.int64),
        forward_peak=np.array([entry[1] for entry in entries], dtype=np.int64),
        backward_peak=np.array([entry[2] for entry in entries], dtype=np.int64),
        candidate_spread=np.array([entry[3] for entry in entries], dtype=np.int64),
        state_spread=np.array([entry[4] for entry in entries], dtype=np.int64))
    if items:
        result.symbol_metrics[:] = np.stack([entry[0] for entry in entries])

    # drop the oldest entries, keeping those of this call
    for key in keys:
        _cache[key] = _cache.pop(key)
    excess = len(_cache) - max(CACHE_ITEMS, items)
    if excess > 0:
        for key in list(_cache)[:excess]:
            del _cache[key]
    return result


def _check_formats(samples, taps, scale):
    sym_low, sym_high = fixed.limits(SYM_W)
    tgt_low, tgt_high = fixed.limits(TGT_W)
    if np.any((samples < sym_low) | (samples > sym_high)):
        raise ValueError("sample outside the SYM format")
    if np.any((taps < tgt_low) | (taps > tgt_high)):
        raise ValueError("tap outside the TGT format")
    if np.any((scale < 0) | (scale >= 1 << SCALE_W)):
        raise ValueError("scale outside the SCALE format")


def decisions(symbol_metrics):
    """Hard decision of every symbol, the level index of its smallest symbol
    metric, shape (..., 96).  np.argmin keeps the first of equal values, so a
    tie goes to the lower level index."""
    return np.argmin(np.asarray(symbol_metrics), axis=-1).astype(np.int64)


# =============================================================================
# Hardware arithmetic check
# =============================================================================

def modulo_metrics(samples, hist, pilots, taps, scale, three_tap):
    """Symbol metrics from 12-bit modulo state metrics, re-referenced to the
    lowest-numbered valid state of each step, as the hardware forms them.

    The exact detector and this one agree whenever every spread of valid
    candidates stays below 2^11.  It is a check of the model, not a second
    definition.
    """
    samples = np.asarray(samples, dtype=np.int64)
    three_tap = np.asarray(three_tap, dtype=bool)
    out = np.zeros((len(samples), SEG_SYM, PAM_LEVELS), dtype=np.int64)
    for memory, chosen in ((2, three_tap), (1, ~three_tap)):
        if np.any(chosen):
            out[chosen] = _modulo_memory(samples[chosen], np.asarray(hist)[chosen],
                                         np.asarray(pilots)[chosen], np.asarray(taps)[chosen],
                                         np.asarray(scale)[chosen], memory)
    return out


def _modulo_less(left, right):
    return fixed.to_signed(left - right, SM_W) < 0


def _modulo_select(candidate, valid, axis):
    """Smallest valid candidate along axis by pairwise modulo comparison."""
    moved = np.moveaxis(candidate, axis, -1)
    moved_valid = np.moveaxis(valid, axis, -1)
    best = moved[..., 0]
    best_valid = moved_valid[..., 0]
    for index in range(1, moved.shape[-1]):
        value = moved[..., index]
        take = moved_valid[..., index] & (~best_valid | _modulo_less(value, best))
        best = np.where(take, value, best)
        best_valid = best_valid | moved_valid[..., index]
    return fixed.wrap(best, SM_W), best_valid


def _relative(metrics, valid):
    reference = np.argmax(valid, axis=-1)
    base = np.take_along_axis(metrics, reference[..., None], axis=-1)
    return fixed.to_signed(metrics - base, SM_W)


def _modulo_memory(samples, hist, pilots, taps, scale, memory):
    grid = trellis(memory)
    items = len(samples)
    states = grid.states
    gamma = branch_metrics(samples, taps, scale, memory)
    allowed = _allowed(pilots)[:, :, None, :]
    rows = np.arange(items)
    start = state_index(memory, hist[:, 1], hist[:, 0])
    end = state_index(memory, pilots[:, 2], pilots[:, 1])

    alpha = np.zeros((items, SEG_SYM + 1, states), dtype=np.int64)
    alpha_valid = np.zeros(alpha.shape, dtype=bool)
    alpha_valid[rows, 0, start] = True
    for step in range(SEG_SYM):
        valid = alpha_valid[:, step, :, None] & allowed[:, step]
        candidate = alpha[:, step, :, None] + gamma[:, step]
        shape = (items, states // PAM_LEVELS, PAM_LEVELS, PAM_LEVELS)
        best, best_valid = _modulo_select(candidate.reshape(shape), valid.reshape(shape), 2)
        alpha[:, step + 1] = best.transpose(0, 2, 1).reshape(items, states)
        alpha_valid[:, step + 1] = best_valid.transpose(0, 2, 1).reshape(items, states)

    beta = np.zeros((items, SEG_SYM + 1, states), dtype=np.int64)
    beta_valid = np.zeros(beta.shape, dtype=bool)
    beta_valid[rows, SEG_SYM, end] = True
    for step in range(SEG_SYM - 1, -1, -1):
        valid = beta_valid[:, step + 1][:, grid.next_state] & allowed[:, step]
        candidate = beta[:, step + 1][:, grid.next_state] + gamma[:, step]
        beta[:, step], beta_valid[:, step] = _modulo_select(candidate, valid, 2)

    forward = _relative(alpha[:, :SEG_SYM], alpha_valid[:, :SEG_SYM])
    backward = _relative(beta[:, 1:], beta_valid[:, 1:])
    future = backward[:, :, grid.next_state]
    valid = (alpha_valid[:, :SEG_SYM, :, None] & beta_valid[:, 1:][:, :, grid.next_state]
             & allowed)
    total = np.where(valid, forward[:, :, :, None] + gamma + future, UNREACHED)
    metric = np.min(total, axis=2)
    has_metric = np.any(valid, axis=2)
    smallest = np.min(metric, axis=2, keepdims=True)
    return np.where(has_metric, np.minimum(metric - smallest, SYMM_MAX), SYMM_MAX)


# =============================================================================
# Target sets
# =============================================================================

@dataclass
class TargetSet:
    """One bank of i_tgt_bank: taps (4, 3) TGT format, scale (4,) SCALE format."""

    three_tap: bool
    taps: np.ndarray
    scale: np.ndarray

    def real_taps(self):
        taps = self.taps / float(1 << TGT_FRAC)
        if not self.three_tap:
            taps = taps.copy()
            taps[:, 2] = 0.0
        return taps


def quantize_taps(taps):
    return fixed.quantize(taps, TGT_FRAC, TGT_W)


def scale_for_noise(sigma, gain):
    """S of a noise standard deviation per real dimension and a metric gain
    in units per nat, saturated to the SCALE format."""
    scale = gain / (2.0 * np.asarray(sigma, dtype=np.float64) ** 2)
    return fixed.quantize(scale, SCALE_FRAC, SCALE_W, signed=False)


def random_target(rng, three_tap, sigma, gain):
    """Random taps of a plausible partial-response target.

    The unused third tap of a 2-tap set is drawn anyway, to show that it is
    ignored.
    """
    taps = np.stack([rng.uniform(0.7, 1.3, NUM_DIM),
                     rng.uniform(-0.8, 0.8, NUM_DIM),
                     rng.uniform(-0.4, 0.4, NUM_DIM)], axis=1)
    if not three_tap:
        taps[:, 2] = rng.uniform(-4.0, 3.99, NUM_DIM)
    sigma = np.broadcast_to(np.asarray(sigma, dtype=np.float64), NUM_DIM)
    return TargetSet(bool(three_tap), quantize_taps(taps), scale_for_noise(sigma, gain))


# =============================================================================
# Segments
# =============================================================================

@dataclass
class Segments:
    """Rotated samples and known symbols of consecutive segments.

    levels holds the level index of a[n], n = -2 to 95, per segment and
    dimension.  Pilots and hist are outer corners as in the tag, shape
    (segments, pol, 3) and (segments, pol, 2), bit 0 the I sign and bit 1 the
    Q sign (set for -3); hist index 1 is a[-1].
    """

    levels: np.ndarray   # (segments, 4, 98)
    samples: np.ndarray  # (segments, 4, 96)
    pilots: np.ndarray
    hist: np.ndarray

    def __len__(self):
        return len(self.samples)


def corner_levels(corners, dim):
    """Level index of the dimension's component of corners."""
    bit = (np.asarray(corners) >> (dim % 2)) & 1
    return np.where(bit == 1, LEVEL_M3, LEVEL_P3)


def levels_corners(levels):
    """Corners of outer level indices of (X I, X Q, Y I, Y Q), last axis."""
    negative = (np.asarray(levels) == LEVEL_M3).astype(np.int64)
    x = negative[..., 0] | (negative[..., 1] << 1)
    y = negative[..., 2] | (negative[..., 3] << 1)
    return np.stack([x, y], axis=-1)


def random_levels(rng, count, first_hist, data_levels=np.arange(PAM_LEVELS)):
    """Level indices of count consecutive segments, shape (count, 4, 98).

    Pilots are random outer corners, and a segment's history is the last two
    pilots of the segment before it (first_hist, level indices (4, 2), for
    the first).
    """
    data_levels = np.asarray(data_levels)
    levels = np.empty((count, NUM_DIM, SEG_SYM + 2), dtype=np.int64)
    levels[:, :, 2:] = data_levels[rng.integers(0, len(data_levels),
                                                size=(count, NUM_DIM, SEG_SYM))]
    pilots = np.where(rng.integers(0, 2, size=(count, NUM_DIM, PILOT_SYM)) == 1,
                      LEVEL_M3, LEVEL_P3)
    levels[:, :, 2 + DATA_SYM:] = pilots
    levels[0, :, :2] = first_hist
    levels[1:, :, :2] = pilots[:-1, :, 1:]
    return levels


def preamble_hist(config=frame.FrameConfig()):
    """Level indices (4, 2) of the last two preamble symbols."""
    known_x, known_y = config.known()
    tail = [known_x[frame.PRE_SYM - 2:frame.PRE_SYM], known_y[frame.PRE_SYM - 2:frame.PRE_SYM]]
    parts = [tail[0].real, tail[0].imag, tail[1].real, tail[1].imag]
    return np.array([(np.rint(part).astype(np.int64) + 3) // 2 for part in parts])


def channel(levels, taps, sigma, rng):
    """Samples h * a + noise of every segment, SYM format (segments, 4, 96).

    taps   (segments, 4, 3) real taps, the third zero for a 2-tap target
    sigma  (segments, 4) noise standard deviation, zero for none
    """
    value = LEVELS[levels].astype(np.float64)
    clean = sum(taps[:, :, tap, None] * value[:, :, 2 - tap:2 - tap + SEG_SYM]
                for tap in range(3))
    noise = rng.normal(size=clean.shape) * np.asarray(sigma, dtype=np.float64)[:, :, None]
    return fixed.quantize(clean + noise, SYM_FRAC, SYM_W)


def make_segments(levels, samples):
    pilot_levels = levels[:, :, 2 + DATA_SYM:].transpose(0, 2, 1)
    hist_levels = levels[:, :, :2].transpose(0, 2, 1)
    return Segments(levels=levels, samples=samples,
                    pilots=levels_corners(pilot_levels).transpose(0, 2, 1),
                    hist=levels_corners(hist_levels).transpose(0, 2, 1))


def items(segments, targets):
    """Detector inputs of every segment and dimension, flattened to items.

    targets holds the TargetSet of every segment.
    """
    count = len(segments)
    samples = segments.samples.reshape(count * NUM_DIM, SEG_SYM)
    hist = segments.levels[:, :, :2].reshape(count * NUM_DIM, 2)
    pilots = segments.levels[:, :, 2 + DATA_SYM:].reshape(count * NUM_DIM, PILOT_SYM)
    taps = np.stack([target.taps for target in targets]).reshape(count * NUM_DIM, 3)
    scale = np.stack([target.scale for target in targets]).reshape(count * NUM_DIM)
    three_tap = np.repeat([target.three_tap for target in targets], NUM_DIM)
    return samples, hist, pilots, taps, scale, three_tap
