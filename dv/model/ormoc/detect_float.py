# =============================================================================
# detect_float.py : floating-point log-MAP and max-log-MAP references
# =============================================================================
"""BCJR detectors of one real PAM4 dimension through a known target.

The observation is y[n] = h0 a[n] + h1 a[n-1] (+ h2 a[n-2]) + w[n] with
a[n] in {-3, -1, +1, +3} and w white Gaussian of the given variance.  Bit
LLRs follow the project convention LLR = ln P(b = 0) / P(b = 1) with the
Gray bits b0 (set for +1, +3) and b1 (set for -1, +1).
"""

import numpy as np

from . import frame

LEVELS = frame.LEVELS


# =============================================================================
# Trellis reductions
# =============================================================================

def _log_sum_exp(values, axis):
    top = np.max(values, axis=axis, keepdims=True)
    top = np.where(np.isfinite(top), top, 0.0)
    with np.errstate(divide="ignore"):
        total = np.log(np.sum(np.exp(values - top), axis=axis, keepdims=True)) + top
    return np.squeeze(total, axis=axis)


def _reduce(values, axis, exact):
    if exact:
        return _log_sum_exp(values, axis)
    return np.max(values, axis=axis)


def _level_index(levels):
    levels = np.asarray(levels)
    index = (levels + 3) // 2
    if np.any((levels % 2 == 0) | (index < 0) | (index > 3)):
        raise ValueError("levels must be -3, -1, +1 or +3")
    return index


# =============================================================================
# BCJR
# =============================================================================

def bcjr(y, h, noise_var, start=None, known=None, exact=True):
    """Bit LLRs of every symbol of y, shape y.shape + (2,) as (b0, b1).

    y          observations, shape (..., T); leading axes are independent
               blocks detected together
    h          target taps, h[0] multiplies the newest symbol (2 or 3 taps)
    noise_var  noise variance, scalar or of shape y.shape[:-1]
    start      known symbols before the block, shape (..., memory) as
               (a[-1], a[-2]); None leaves the start state free
    known      levels known at each position, shape (..., T), 0 where the
               symbol is unknown; only those levels' branches are kept
    exact      log-sum-exp (log-MAP) when True, max (max-log-MAP) when False

    A known symbol gets infinite LLRs.
    """
    h = np.asarray(h, dtype=np.float64)
    memory = len(h) - 1
    if memory < 1:
        raise ValueError("target needs at least two taps")
    y = np.asarray(y, dtype=np.float64)
    batch_shape = y.shape[:-1]
    length = y.shape[-1]
    y = y.reshape(-1, length)
    batch = y.shape[0]
    scale = 1.0 / (2.0 * np.broadcast_to(np.asarray(noise_var, dtype=np.float64),
                                         batch_shape).reshape(batch))
    states = (4,) * memory
    state_axes = tuple(range(2, 2 + memory))

    # target output of every branch, axes (a, a[n-1], ..., a[n-memory])
    expected = np.zeros((4,) * (memory + 1))
    for tap in range(memory + 1):
        shape = [1] * (memory + 1)
        shape[tap] = 4
        expected = expected + h[tap] * LEVELS.reshape(shape)

    # allowed symbols per step
    allowed = np.zeros((batch, length, 4))
    if known is not None:
        known = np.asarray(known).reshape(batch, length)
        fixed = known != 0
        index = _level_index(np.where(fixed, known, 1))
        allowed[fixed] = -np.inf
        allowed[fixed, index[fixed]] = 0.0

    def branch(step):
        distance = y[:, step].reshape((batch,) + (1,) * (memory + 1)) - expected
        metric = -scale.reshape((batch,) + (1,) * (memory + 1)) * distance ** 2
        return metric + allowed[:, step].reshape((batch, 4) + (1,) * memory)

    # forward
    alpha = np.empty((length + 1, batch) + states)
    if start is None:
        alpha[0] = 0.0
    else:
        start_index = _level_index(np.asarray(start).reshape(batch, memory))
        alpha[0] = -np.inf
        alpha[0][(np.arange(batch),) + tuple(start_index.T)] = 0.0
    for step in range(length):
        candidate = alpha[step][:, None] + branch(step)
        update = _reduce(candidate, -1, exact)
        alpha[step + 1] = update - np.max(update.reshape(batch, -1), axis=1).reshape(
            (batch,) + (1,) * memory)

    # backward, combined with the forward metrics
    beta = np.zeros((batch,) + states)
    symbol_metric = np.empty((batch, length, 4))
    for step in range(length - 1, -1, -1):
        gamma = branch(step)
        future = beta[..., None]
        symbol_metric[:, step] = _reduce(alpha[step][:, None] + gamma + future,
                                         state_axes, exact)
        update = _reduce(gamma + future, 1, exact)
        beta = update - np.max(update.reshape(batch, -1), axis=1).reshape(
            (batch,) + (1,) * memory)

    llr = symbol_llrs(symbol_metric, exact)
    return llr.reshape(batch_shape + (length, 2))


def symbol_llrs(symbol_metric, exact=True):
    """Gray bit LLRs from log symbol metrics of levels -3, -1, +1, +3."""
    low = symbol_metric[..., [0, 1]]
    high = symbol_metric[..., [2, 3]]
    outer = symbol_metric[..., [0, 3]]
    inner = symbol_metric[..., [1, 2]]
    with np.errstate(invalid="ignore"):
        b0 = _reduce(low, -1, exact) - _reduce(high, -1, exact)
        b1 = _reduce(outer, -1, exact) - _reduce(inner, -1, exact)
    return np.stack([b0, b1], axis=-1)


def log_map(y, h, noise_var, start=None, known=None):
    return bcjr(y, h, noise_var, start, known, exact=True)


def max_log_map(y, h, noise_var, start=None, known=None):
    return bcjr(y, h, noise_var, start, known, exact=False)


# =============================================================================
# Segmented detection
# =============================================================================

def segment_detect(y, levels, position, h, noise_var, exact=True):
    """Detect every whole segment of a real-dimension stream on its own.

    y         observations per stream symbol
    levels    transmitted levels per stream symbol; only the preamble and
              pilot symbols are read
    position  superframe position per stream symbol
    Each segment starts from the known symbols before it (the preamble tail
    or the previous pilots) and ends on its three known pilots, as the
    hardware does.  Returns (data_index, llr): the stream index of every
    detected data symbol and its LLRs, shape (count, 2).
    """
    h = np.asarray(h, dtype=np.float64)
    memory = len(h) - 1
    y = np.asarray(y, dtype=np.float64)
    levels = np.asarray(levels)
    position = np.asarray(position)
    kind, _, index = frame.layout()
    starts = np.flatnonzero((kind[position] != frame.KIND_PREAMBLE) & (index[position] == 0))
    starts = starts[(starts >= memory) & (starts + frame.SEG_SYM <= len(y))]
    if len(starts) == 0:
        return np.zeros(0, dtype=np.int64), np.zeros((0, 2))

    window = starts[:, None] + np.arange(frame.SEG_SYM)
    history = starts[:, None] - 1 - np.arange(memory)
    known = np.zeros(window.shape, dtype=np.int64)
    known[:, frame.DATA_SYM:] = levels[window[:, frame.DATA_SYM:]]
    llr = bcjr(y[window], h, noise_var, start=levels[history], known=known, exact=exact)
    data_index = window[:, :frame.DATA_SYM].ravel()
    return data_index, llr[:, :frame.DATA_SYM].reshape(-1, 2)


# =============================================================================
# Test channels and reference equalizer
# =============================================================================

def pr_channel(rng, levels, h, noise_var, start=None):
    """Observations of a partial-response channel for the given levels.

    start holds (a[-1], a[-2], ...) and defaults to zero symbols.
    """
    h = np.asarray(h, dtype=np.float64)
    memory = len(h) - 1
    levels = np.asarray(levels, dtype=np.float64)
    history = np.zeros(memory)
    if start is not None:
        history = np.asarray(start, dtype=np.float64)[..., ::-1]
    history = np.broadcast_to(history, levels.shape[:-1] + (memory,))
    extended = np.concatenate([history, levels], axis=-1)
    clean = sum(h[tap] * extended[..., memory - tap:memory - tap + levels.shape[-1]]
                for tap in range(memory + 1))
    return clean + rng.normal(scale=np.sqrt(noise_var), size=clean.shape)


def genie_equalize(samples, symbols, h, taps=11):
    """Least-squares 2x2 T/2 equalizer to the target, trained on all symbols.

    samples  (2, 2N) complex samples with the carrier phase removed
    symbols  (2, N) transmitted complex symbols
    Returns (equalized (2, N) complex, noise_var (4,)) where noise_var is the
    residual variance per real dimension against the target output.
    """
    samples = np.asarray(samples)
    symbols = np.asarray(symbols)
    h = np.asarray(h, dtype=np.float64)
    count = symbols.shape[1]
    centre = taps // 2
    padded = np.pad(samples, ((0, 0), (taps, taps)))
    rows = 2 * np.arange(count) + centre + taps
    regressor = np.concatenate(
        [padded[pol][rows[:, None] - np.arange(taps)] for pol in range(2)], axis=1)
    target = sum(h[tap] * np.pad(symbols, ((0, 0), (tap, 0)))[:, :count]
                 for tap in range(len(h)))
    weights, *_ = np.linalg.lstsq(regressor, target.T, rcond=None)
    equalized = (regressor @ weights).T
    residual = equalized - target
    noise_var = np.array([np.var(residual[0].real), np.var(residual[0].imag),
                          np.var(residual[1].real), np.var(residual[1].imag)])
    return equalized, noise_var


# =============================================================================
# Bit error rate
# =============================================================================

def hard_bits(llr):
    """Bit decisions from LLR signs; an LLR of zero decides bit 0."""
    return (np.asarray(llr) < 0).astype(np.uint8)


def bit_errors(llr, bits):
    return int(np.count_nonzero(hard_bits(llr) != np.asarray(bits)))


def ber(llr, bits):
    bits = np.asarray(bits)
    return bit_errors(llr, bits) / bits.size


def snr_at_ber(snr_db, ber_values, target=2e-2):
    """SNR at which the BER curve falls through target.

    The curve is interpolated linearly in log10(BER) between the two sweep
    points around the first crossing (linearly in BER when the lower point
    has no errors).  Raises ValueError when the sweep does not bracket
    the target.
    """
    order = np.argsort(snr_db)
    snr = np.asarray(snr_db, dtype=np.float64)[order]
    rate = np.asarray(ber_values, dtype=np.float64)[order]
    for point in range(len(snr) - 1):
        upper, lower = rate[point], rate[point + 1]
        if upper >= target > lower:
            if lower > 0.0:
                fraction = (np.log10(upper) - np.log10(target)) / (np.log10(upper)
                                                                    - np.log10(lower))
            else:
                fraction = (upper - target) / upper
            return float(snr[point] + fraction * (snr[point + 1] - snr[point]))
    raise ValueError(f"BER sweep does not bracket {target}")
