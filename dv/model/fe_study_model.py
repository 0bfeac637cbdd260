# =============================================================================
# fe_study_model.py : floating-point front end of the front-end study
# =============================================================================
"""Equalizer tracking and boundary phase of the chain in floating point."""

from dataclasses import dataclass
from dataclasses import replace

import numpy as np

import gen_top
import measure_accuracy
from ormoc import channel
from ormoc import detect_float
from ormoc import frame
from ormoc import meq
from ormoc import tap

# =============================================================================
# Constants
# =============================================================================

FIR_TAPS    = meq.FIR_TAPS
CENTRE      = FIR_TAPS // 2
WIDTH       = 2 * FIR_TAPS          # complex taps of one output polarization
MEMORY      = 2                     # 3-tap target
ACQ_PASSES  = 15
ACQ_LEAK    = 6
ACQ_FIRST   = 3                     # preamble symbols of the acquisition sum
ACQ_LAST    = 61
ACQ_CHECK   = 8                     # counted reports before decisions are used
PRE_KNOWN   = 2                     # first known preamble position, 3 taps
MID_ONE     = 16                    # cpr_mid_weight of a whole position
OUTLIER     = np.pi / 8             # cpr_outlier_thr at reset, 0x1000 phase units
SPAN_MAX    = 4
SYMBOL_RATE = channel.SYMBOL_RATE
LINEWIDTH   = 100e3

# Acquired swap of the first preamble, in segments from the end of that
# preamble, at full size. Pilot-only updates keep the distance of release
# 1.0, and updates with data terms take the decision distance of each build.
ACQ_SWAP     = tap.ACQ_FIRST_SLOT[8] + (ACQ_PASSES - 1) * tap.ACQ_SLOT_STEP[8]
TRK_D        = 16
D_DD_FULL    = tap.D_DD[8]
D_DD_REDUCED = tap.D_DD[2]


# =============================================================================
# Settings of one run
# =============================================================================

@dataclass(frozen=True)
class Front:
    """One front end: equalizer and phase recovery, and their settings.

    equalizer  "genie" (least squares on every symbol, true phase) or
               "track" (acquisition and LMS tracking as the chain)
    phase      "true" (every sample turned back by the true phase),
               "pilot" (boundary phases from the known positions) or
               "pilot-true" (true phase at every last pilot, interpolated,
               as the pilot-only reference)

    The defaults are the reset values of release 1.0, without data terms.
    """

    equalizer:   str = "track"
    phase:       str = "pilot"
    mu_acq_log2: int = 8
    mu_trk_log2: int = 9
    leak_log2:   int = 15
    trk_fast:    int = tap.TRK_FAST
    trk_boost:   int = tap.TRK_BOOST
    positions:   tuple = ()            # data positions of the decision-directed terms
    mu_dd_log2:  int = 9
    dd_delay:    int = D_DD_FULL
    span:        int = 0
    weights:     tuple = (16, 16, 16, 16, 16)
    mid_weight:  int = 0               # 4 fraction bits
    pilot_delay: int = 0               # distance of the pilot terms, 0 for that of the update
    neutral:     str = ""              # "set", "row" or "signal": update without common rotation
    compensate:  str = ""              # "taps" or "signal": swap rotation taken out of the phase
    trained:     str = ""              # "true": taps tracked with the true phase, then replayed
    start:       str = ""              # "genie": tracking starts from the genie taps
    dd_boost:    tuple = ()            # (updates, boost) of the data step at the start


def spread_positions(count):
    """count data positions spread evenly over the 93 data symbols."""
    return tuple(int(v) for v in np.floor((np.arange(count) + 0.5) * frame.DATA_SYM / count))


# =============================================================================
# Channel of one point
# =============================================================================

@dataclass
class Point:
    tau: float
    es_n0: float
    target: np.ndarray
    ramp_samples: np.ndarray   # (2, 2N) samples, offset ramp removed
    true_samples: np.ndarray   # (2, 2N) samples, true phase removed
    ramp_rows: np.ndarray      # regressor rows, offset ramp removed
    true_rows: np.ndarray      # regressor rows, true phase removed
    symbols: np.ndarray        # (2, N) complex levels sent
    wanted: np.ndarray         # (2, N) target output of the symbols sent
    phase: np.ndarray          # residual carrier phase at every symbol centre
    levels: np.ndarray         # (4, N) real levels
    bits: np.ndarray           # (N, 8)
    segments: np.ndarray       # first symbol of every segment from the first preamble
    preamble_after: dict       # segment number -> first symbol of the preamble after it
    first_preamble: int
    counted: np.ndarray        # segment numbers whose bits are counted
    bit_count: int = 0
    pilot_errors: int = 0
    reference_errors: int = 0


def make_point(tau, es_n0_db, seed, superframes, count_from, count_to):
    """Channel, regressors and truth of one Es/N0 point at full size."""
    case = measure_accuracy.point_case(tau, es_n0_db, False, superframes)
    beats, truth = gen_top.make_beats(case, seed)
    ramp = measure_accuracy.offset_ramp(truth)
    raw = np.stack([channel.beat_samples(beats, name) / truth.gain
                    for name in channel.BEAT_FIELDS])
    count = len(truth.x)
    residual = truth.sample_phase - ramp
    ramp_samples = raw * np.exp(-1j * ramp)
    true_samples = raw * np.exp(-1j * truth.sample_phase)
    target = np.array(measure_accuracy.TARGETS[tau]) / 128.0
    symbols = np.stack([truth.x, truth.y])
    wanted = sum(target[j] * np.pad(symbols, ((0, 0), (j, 0)))[:, :count]
                 for j in range(MEMORY + 1))

    first = int(np.flatnonzero(truth.position == 0)[0])
    starts = np.flatnonzero((truth.kind != frame.KIND_PREAMBLE) & (truth.index == 0))
    starts = starts[(starts > first) & (starts + frame.SEG_SYM <= count)]
    preamble_after = {}
    for number, start in enumerate(starts):
        after = start + frame.SEG_SYM
        if after < count and truth.position[after] == 0 and after + frame.PRE_SYM <= count:
            preamble_after[number] = int(after)
    superframe = (starts - first) // frame.SF_SYM
    # the last segments lack the boundaries ahead of them
    usable = np.arange(len(starts)) < len(starts) - SPAN_MAX - 2
    counted = np.flatnonzero((superframe >= count_from) & (superframe < count_to) & usable)

    point = Point(tau=tau, es_n0=es_n0_db, target=target, ramp_samples=ramp_samples,
                  true_samples=true_samples,
                  ramp_rows=measure_accuracy.regressors(ramp_samples, count, FIR_TAPS),
                  true_rows=measure_accuracy.regressors(true_samples, count, FIR_TAPS),
                  symbols=symbols, wanted=wanted, phase=residual[0::2],
                  levels=np.stack([truth.levels(dim) for dim in range(4)]), bits=truth.bits,
                  segments=starts, preamble_after=preamble_after, first_preamble=first,
                  counted=counted)

    # genie references over the same bits
    keep = (point.segments[counted][:, None] + np.arange(frame.DATA_SYM)).ravel()
    for name, phase in (("reference", None), ("pilot", measure_accuracy.pilot_phase(truth))):
        llrs = measure_accuracy.reference_llrs(case, beats, truth, phase)
        errors = detect_float.bit_errors(llrs[keep], truth.bits[keep])
        setattr(point, f"{name}_errors", errors)
    point.bit_count = keep.size * frame.BITS_PER_SYM
    return point


# =============================================================================
# Boundary phase
# =============================================================================

def wrap(value, period):
    return (value + period / 2) % period - period / 2


def raw_correlations(point, output, segments, mid_weight):
    """Correlation of every boundary's known positions with their target
    output. Boundary 0 is the first preamble and boundary i + 1 the end of
    segment i, with the preamble after it."""
    target = point.target
    corr = np.zeros(len(segments) + 1, dtype=np.complex128)
    pre = point.first_preamble + np.arange(PRE_KNOWN, frame.PRE_SYM)
    corr[0] = np.sum(output[:, pre] * np.conj(point.wanted[:, pre]))
    last = point.segments[segments] + frame.SEG_SYM - 1
    corr[1:] = np.sum(output[:, last] * np.conj(point.wanted[:, last]), axis=0)
    if mid_weight:
        mid = last - 1
        known = target[0] * point.symbols[:, mid] + target[1] * point.symbols[:, mid - 1]
        corr[1:] += mid_weight / MID_ONE * np.sum(output[:, mid] * np.conj(known), axis=0)
    for slot, number in enumerate(segments):
        start = point.preamble_after.get(int(number))
        if start is not None:
            pre = start + np.arange(PRE_KNOWN, frame.PRE_SYM)
            corr[slot + 1] += np.sum(output[:, pre] * np.conj(point.wanted[:, pre]))
    return corr


def smooth(raw, span, weights):
    """Smoothed boundary phases, residuals modulo a quarter turn."""
    weights = np.asarray(weights, dtype=np.float64)
    count = len(raw)
    result = raw.copy()
    if span == 0:
        return result
    for k in range(count):
        low, high = max(0, k - span), min(count, k + span + 1)
        residual = wrap(raw[low:high] - raw[k], np.pi / 2)
        weight = weights[np.abs(np.arange(low, high) - k)]
        weight = np.where(np.abs(residual) > OUTLIER, 0.0, weight)
        if weight.sum() > 0:
            result[k] = raw[k] + np.sum(weight * residual) / weight.sum()
    return result


def symbol_phases(smoothed):
    """Phase of every symbol of the segments between the boundaries, shape
    (boundaries - 1, 96), on the track unwrapped over the full turn."""
    line = smoothed[0] + np.concatenate(([0.0], np.cumsum(wrap(np.diff(smoothed), 2 * np.pi))))
    fraction = (np.arange(frame.SEG_SYM) + 1) / frame.SEG_SYM
    return line[:-1, None] + (line[1:] - line[:-1])[:, None] * fraction


def raw_phase_spread(point, mid_weight):
    """Variance of the raw phase error of the boundaries without a preamble
    (radians squared), and the error power of the equalizer output a complex
    symbol, with the genie equalizer."""
    output = genie_taps(point) @ point.ramp_rows.T
    segments = np.arange(point.counted[-1] + SPAN_MAX + 2)
    raw = np.angle(raw_correlations(point, output, segments, mid_weight))[1:]
    plain = np.array([int(k) not in point.preamble_after for k in segments])
    error = wrap(raw - point.phase[point.segments[segments] + frame.SEG_SYM - 1], 2 * np.pi)
    error = error[plain]
    window = (point.segments[point.counted][:, None] + np.arange(frame.DATA_SYM)).ravel()
    rotated = output[:, window] * np.exp(-1j * point.phase[window])[None]
    noise = float(np.mean(np.abs(rotated - point.wanted[:, window]) ** 2))
    return float(np.var(error)), noise


# =============================================================================
# Detection
# =============================================================================

def detect(point, rotated, segments):
    """Max-log-MAP LLRs of whole segments, shape (S, 96, 8), from the rotated
    detector input (2, S, 96)."""
    starts = point.segments[segments]
    window = starts[:, None] + np.arange(frame.SEG_SYM)
    history = starts[:, None] - 1 - np.arange(MEMORY)
    llrs = np.empty((len(segments), frame.SEG_SYM, frame.BITS_PER_SYM))
    for dim in range(4):
        part = rotated[dim // 2]
        observed = part.real if dim % 2 == 0 else part.imag
        levels = point.levels[dim]
        known = np.zeros(window.shape, dtype=np.int64)
        known[:, frame.DATA_SYM:] = levels[window[:, frame.DATA_SYM:]]
        llrs[:, :, 2 * dim:2 * dim + 2] = detect_float.max_log_map(
            observed, point.target, 1.0, start=levels[history], known=known)
    return llrs


def decided_symbols(point, llrs, segments):
    """Complex levels of every symbol, decided data and known pilots, with two
    known symbols before each segment, shape (2, S, 98)."""
    b0 = llrs[..., 0::2] < 0
    b1 = llrs[..., 1::2] < 0
    level = np.where(b0, 1, -1) * np.where(b1, 1, 3)           # (S, 96, 4)
    starts = point.segments[segments]
    window = starts[:, None] + np.arange(-MEMORY, frame.SEG_SYM)
    sent = point.symbols[:, window]                             # (2, S, 98)
    decided = (level[..., 0::2] + 1j * level[..., 1::2]).transpose(2, 0, 1)
    result = sent.copy()
    result[:, :, MEMORY:MEMORY + frame.DATA_SYM] = decided[:, :, :frame.DATA_SYM]
    return result


def bit_errors(point, llrs, segments):
    starts = point.segments[segments]
    window = (starts[:, None] + np.arange(frame.DATA_SYM)).ravel()
    hard = llrs[:, :frame.DATA_SYM].reshape(-1, frame.BITS_PER_SYM) < 0
    return int(np.count_nonzero(hard != point.bits[window]))


# =============================================================================
# Equalizer
# =============================================================================

def genie_taps(point):
    """Least-squares equalizer of every symbol with the true phase removed."""
    taps, *_ = np.linalg.lstsq(point.true_rows, point.wanted.T, rcond=None)
    return taps.T


def acquire(point, rows, samples, front):
    """Taps after the acquisition passes over the first preamble, and the
    mean power of a capture sample."""
    first = point.first_preamble
    symbols = first + np.arange(ACQ_FIRST, ACQ_LAST + 1)
    capture = samples[:, 2 * first:2 * (first + frame.PRE_SYM)]
    power = float(np.mean(np.abs(capture) ** 2))
    taps = np.zeros((2, WIDTH), dtype=np.complex128)
    taps[0, CENTRE] = taps[1, FIR_TAPS + CENTRE] = 0.125
    regressor = rows[symbols]
    for _ in range(ACQ_PASSES):
        error = point.wanted[:, symbols] - taps @ regressor.T
        gradient = error @ np.conj(regressor)
        taps = taps - taps / 2 ** ACQ_LEAK + gradient / (2 ** front.mu_acq_log2 * power)
    return taps, power


def run(point, front):
    """Bit errors of the counted segments for one front end, and the mean
    square error of their rotated data symbols against the target output."""
    rows = point.true_rows if front.phase == "true" else point.ramp_rows
    samples = point.true_samples if front.phase == "true" else point.ramp_samples
    if front.equalizer == "genie":
        output = genie_taps(point) @ rows.T
        segments = np.arange(point.counted[-1] + SPAN_MAX + 2)
        phases = phase_of(point, front, output, segments)
        rotated = rotate(point, output, phases, point.counted)
        llrs = detect(point, rotated, point.counted)
    elif front.trained == "true":
        rotated, llrs = replay(point, front)
    else:
        rotated, llrs = track(point, front, rows, samples)
    return bit_errors(point, llrs, point.counted), error_power(point, rotated)


def error_power(point, rotated):
    window = point.segments[point.counted][:, None] + np.arange(frame.DATA_SYM)
    return float(np.mean(np.abs(rotated[:, :, :frame.DATA_SYM] - point.wanted[:, window]) ** 2))


def phase_of(point, front, output, segments, turned=None):
    """Symbol phases (S, 96) of the segments 0 to S - 1. turned holds the
    rotation of the taps of every segment against the acquired set, which
    is taken out of the boundary after that segment and put back into the
    segment's own symbols."""
    if front.phase == "true":
        return np.zeros((len(segments), frame.SEG_SYM))
    if front.phase == "pilot-true":
        last = point.segments[segments] + frame.SEG_SYM - 1
        pre = point.first_preamble + frame.PRE_SYM - 1
        raw = np.concatenate(([point.phase[pre]], point.phase[last]))
        return symbol_phases(wrap(raw, 2 * np.pi))
    raw = np.angle(raw_correlations(point, output, segments, front.mid_weight))
    if turned is None:
        smoothed = smooth(raw, min(front.span, SPAN_MAX), front.weights)
        return symbol_phases(smoothed)
    offset = np.concatenate(([0.0], turned[:len(segments)]))
    smoothed = smooth(wrap(raw - offset, 2 * np.pi), min(front.span, SPAN_MAX), front.weights)
    line = smoothed[0] + np.concatenate(([0.0], np.cumsum(wrap(np.diff(smoothed), 2 * np.pi))))
    fraction = (np.arange(frame.SEG_SYM) + 1) / frame.SEG_SYM
    phases = line[:-1, None] + (line[1:] - line[:-1])[:, None] * fraction
    return phases + offset[1:, None]


def rotate(point, output, phases, segments):
    """Detector input of the given segments, shape (2, S, 96)."""
    window = point.segments[segments][:, None] + np.arange(frame.SEG_SYM)
    return output[:, window] * np.exp(-1j * phases[segments])[None]


def neutral(front, state, step, metric):
    """The step without the part that turns the output of the tap set
    (both rows, "set"), of each row ("row"), or of the set measured on the
    signal ("signal"). metric is the identity or the regressor covariance."""
    if not front.neutral:
        return step
    if front.neutral == "row":
        turn = np.imag(np.sum(np.conj(state) * step, axis=1)) / np.sum(np.abs(state) ** 2, axis=1)
        return step - 1j * turn[:, None] * state
    weighted = state @ metric.T
    turn = np.imag(np.sum(np.conj(weighted) * step)) / np.real(np.sum(np.conj(weighted) * state))
    return step - 1j * turn * state


def replay(point, front):
    """Detector input and LLRs of the counted segments when the taps that
    tracking reaches with the true phase meet the front end's own phase."""
    sets = {}
    tracked = replace(front, phase="true", trained="", span=0, mid_weight=0)
    track(point, tracked, point.true_rows, point.true_samples, sets)
    total = point.counted[-1] + SPAN_MAX + 2
    output = np.zeros(point.wanted.shape, dtype=np.complex128)
    pre = point.first_preamble + np.arange(frame.PRE_SYM)
    output[:, pre] = sets[-1] @ point.ramp_rows[pre].T
    for number in range(total):
        symbols = np.arange(point.segments[number], point.segments[number] + frame.SEG_SYM)
        if number in point.preamble_after:
            symbols = np.concatenate([symbols, point.preamble_after[number]
                                      + np.arange(frame.PRE_SYM)])
        output[:, symbols] = sets[number] @ point.ramp_rows[symbols].T
    phases = phase_of(point, front, output, np.arange(total))
    rotated = rotate(point, output, phases, point.counted)
    return rotated, detect(point, rotated, point.counted)


def track(point, front, rows, samples, sets=None):
    """Acquisition on the first preamble, then one LMS update a segment
    from the pilot position and the data positions, applied at its fixed
    distance. Returns the detector input and LLRs of the counted segments,
    and keeps the tap set of every segment in sets (-1 for the preamble)."""
    taps, power = acquire(point, rows, samples, front)
    if front.start == "genie":
        taps = genie_taps(point)
    if sets is not None:
        sets[-1] = taps
    state = taps.copy()
    counted = point.counted
    total = counted[-1] + SPAN_MAX + 2
    start = ACQ_SWAP
    use_dd = bool(front.positions)
    delay = front.dd_delay if use_dd else TRK_D
    pilot_delay = front.pilot_delay or delay
    early = min(delay, pilot_delay)
    span = min(front.span, SPAN_MAX) if front.phase == "pilot" else 0
    block = max(1, early - span - 1)
    metric = np.eye(WIDTH)
    if "signal" in (front.neutral, front.compensate):
        metric = (np.conj(rows.T) @ rows) / len(rows)
    turned = np.zeros(total) if front.compensate else None
    rotation = 0.0
    positions = np.array(front.positions, dtype=np.int64)
    dd_scale = 2.0 ** -front.mu_dd_log2 / power

    output = np.zeros(point.wanted.shape, dtype=np.complex128)
    phases = np.zeros((total, frame.SEG_SYM))
    updates = {}
    pilot_updates = {}
    formed = start             # first segment whose update is not yet formed
    kept = {}
    wanted = set(counted.tolist())

    for number in range(total):
        # updates in segment order, each from its own distance on
        due = sorted(k for k in updates if k + delay <= number)
        due_pilot = sorted(k for k in pilot_updates if k + pilot_delay <= number)
        if due or due_pilot:
            step = sum((updates.pop(k) for k in due), np.zeros_like(state))
            step = step + sum((pilot_updates.pop(k) for k in due_pilot), np.zeros_like(state))
            before = state
            state = state - state / 2 ** front.leak_log2 + neutral(front, state, step, metric)
            if front.compensate:
                rotation += np.angle(np.sum(np.conj(before) * (state @ metric.T)))
        if turned is not None:
            turned[number] = rotation
        if number >= start and formed <= number - early:
            raise RuntimeError(f"update of segment {formed} late at segment {number}")

        # equalizer output of the segment and of a preamble after it
        first = point.segments[number]
        symbols = np.arange(first, first + frame.SEG_SYM)
        if number in point.preamble_after:
            symbols = np.concatenate([symbols, point.preamble_after[number]
                                      + np.arange(frame.PRE_SYM)])
        if number == 0:
            pre = point.first_preamble + np.arange(frame.PRE_SYM)
            output[:, pre] = taps @ rows[pre].T
        output[:, symbols] = (taps if number < start else state) @ rows[symbols].T
        if sets is not None:
            sets[number] = taps if number < start else state

        # segments whose boundary phases are known, in blocks
        ready = number - span
        if ready < formed or (ready - formed + 1 < block and number < total - 1):
            continue
        batch = np.arange(formed, ready + 1)
        phases[:ready + 1] = phase_of(point, front, output, np.arange(number + 1),
                                      turned)[:ready + 1]
        rotated = rotate(point, output, phases, batch)
        if use_dd:
            llrs = detect(point, rotated, batch)
            decided = decided_symbols(point, llrs, batch)
            for slot, k in enumerate(batch):
                if k in wanted:
                    kept[int(k)] = llrs[slot]

        for slot, k in enumerate(batch):
            order = k - start + 1
            shift = front.mu_trk_log2 - (front.trk_boost if order <= front.trk_fast else 0)
            seg_first = point.segments[k]
            last = seg_first + frame.SEG_SYM - 1

            # pilot position
            error = (point.wanted[:, last] - rotated[:, slot, -1]) * np.exp(1j * phases[k, -1])
            step = error[:, None] * np.conj(rows[last])[None, :] * 2.0 ** -max(shift, 0) / power
            if front.pilot_delay:
                pilot_updates[int(k)] = step
                step = np.zeros_like(step)

            # data positions, from the acquisition check on
            if use_dd and order > ACQ_CHECK:
                target = sum(point.target[j] * decided[:, slot, MEMORY + positions - j]
                             for j in range(MEMORY + 1))
                error = (target - rotated[:, slot, positions]) * np.exp(1j * phases[k, positions])
                scale = dd_scale
                if front.dd_boost and order <= front.dd_boost[0]:
                    scale = 2.0 ** -max(0, front.mu_dd_log2 - front.dd_boost[1]) / power
                step = step + scale * (error @ np.conj(rows[seg_first + positions]))
            updates[int(k)] = step
        formed = ready + 1

    rotated = rotate(point, output, phases, counted)
    if use_dd:
        llrs = np.stack([kept[int(k)] for k in counted])
    else:
        llrs = detect(point, rotated, counted)
    return rotated, llrs
