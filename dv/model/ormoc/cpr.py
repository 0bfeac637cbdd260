# =============================================================================
# cpr.py : carrier phase recovery reference of orm_cpr
# =============================================================================
"""Bit-exact transaction-level model of orm_cpr.

The model takes the beats of link D one stimulus line at a time, with the
committed settings and the target banks seen on that line, and returns the
rotated beats of link E, the drift events and the segment reports.  It has
no clocks.  The only timing it gives is the stimulus line whose write reads
each beat, from which the testbench derives the clock of every output.
"""

from dataclasses import dataclass, field, replace
from functools import cached_property

import numpy as np

from . import common_ref
from . import fixed
from . import frame
from . import mon

# =============================================================================
# Constants
# =============================================================================

SYM_W        = 12
SYM_FRAC     = 6
PHASE_W      = 16
TURN         = 1 << PHASE_W
QUARTER_W    = PHASE_W - 2
QUARTER      = 1 << QUARTER_W
TGT_TAPS     = 3
NUM_POL      = 2
NUM_DIM      = 4

SPAN_MAX     = 4
EST_MARGIN   = 50
IDLE_END     = 256
OUT_LAT      = 22     # clocks from the read to link E
DRIFT_LAT    = 3      # clocks from the read to the drift
RPT_LAT      = 4      # clocks from a segment's last output beat to its report
TGT_SETTLE   = 1      # lines from a loading beat to its new target bank

VEC_IN_W     = 16
VEC_STEPS    = 14
ROT_STEPS    = 14
GUARD        = 4
ENERGY_SHIFT = 10
INTERP_FRAC  = 12
HALF_SEG     = frame.SEG_SYM // 2
MIDDLE_POS   = frame.SEG_SYM - 2
MID_FRAC     = 4
MSE_W        = 16

# Idle runs between the two limits make the drain start clock decide which
# beats are read by real writes. A stimulus avoids them unless it asks for
# the exact drain timing.
SHORT_GAP_MAX = IDLE_END - 4

VECTOR_CFG = common_ref.CordicConfig(rotate=False, in_w=VEC_IN_W, phase_w=PHASE_W,
                                     iterations=VEC_STEPS, guard=GUARD)
ROTATE_CFG = common_ref.CordicConfig(rotate=True, in_w=SYM_W, out_w=SYM_W, out_frac=0,
                                     phase_w=PHASE_W, iterations=ROT_STEPS, guard=GUARD,
                                     gain_comp=True)


def seg_beats(sym_per_clk):
    return frame.SEG_SYM // sym_per_clk


def pre_beats(sym_per_clk):
    return frame.PRE_SYM // sym_per_clk


def delay(sym_per_clk):
    return (SPAN_MAX + 1) * seg_beats(sym_per_clk) + pre_beats(sym_per_clk) + EST_MARGIN


def long_gap_min(sym_per_clk):
    """Least idle run that is sure to finish its drain."""
    return IDLE_END + delay(sym_per_clk) + 8


def interp_weight(n):
    """V[n] = floor((n + 1) 4096 / 96 + 1/2)."""
    return ((n + 1) * (2 << INTERP_FRAC) + frame.SEG_SYM) // (2 * frame.SEG_SYM)


INTERP_V = np.array([interp_weight(n) for n in range(frame.SEG_SYM)], dtype=np.int64)

# =============================================================================
# Settings, targets and tags
# =============================================================================


@dataclass(frozen=True)
class Settings:
    """The orm_cpr fields of one committed set."""

    span: int = 4
    weight: tuple = (16, 16, 16, 16, 16)
    outlier_thr: int = 0x1000
    energy_thr: int = 0x0100
    pilot_err_thr: int = 0x0400
    mid_weight: int = 0
    phase_thr: int = 0x1555


def settings_of(cfg):
    """The orm_cpr fields of a committed set given as a dict of fields."""
    return Settings(span=int(cfg["cpr_span"]), weight=tuple(int(w) for w in cfg["cpr_weight"]),
                    outlier_thr=int(cfg["cpr_outlier_thr"]), energy_thr=int(cfg["cpr_energy_thr"]),
                    pilot_err_thr=int(cfg["pilot_err_thr"]), mid_weight=int(cfg["cpr_mid_weight"]),
                    phase_thr=int(cfg["pilot_phase_thr"]))


@dataclass(frozen=True)
class TargetSet:
    """One set of link F: state count, taps h[d][k] and scales."""

    three_tap: int
    h: tuple                    # four dimensions of three taps
    scale: tuple = (0, 0, 0, 0)


@dataclass(frozen=True)
class Tag:
    pre: int
    first: int
    last: int
    beat: int
    seg: int
    epoch: int
    matched: int
    good: int
    emit: int
    pilots: tuple   # [pol][k], corner codes, k = 0 is symbol 93
    hist: tuple     # [pol][k], corner codes, k = 1 is symbol -1

    def fields(self):
        """The 19 integers of a tag line."""
        return list(self.field_values)

    @cached_property
    def field_values(self):
        values = [self.pre, self.first, self.last, self.beat, self.seg, self.epoch,
                  self.matched, self.good, self.emit]
        for pol in range(NUM_POL):
            values += list(self.pilots[pol])
        for pol in range(NUM_POL):
            values += list(self.hist[pol])
        return tuple(map(int, values))


def corner_code(symbol):
    """Outer corner to its two bits, I in bit 0, a set bit for -3."""
    return int(symbol.real < 0) | (int(symbol.imag < 0) << 1)


def code_levels(code):
    """Corner code to its (I, Q) levels."""
    code = np.asarray(code, dtype=np.int64)
    return 3 - 6 * (code & 1), 3 - 6 * ((code >> 1) & 1)


@dataclass
class Line:
    """One stimulus line: link D, the committed settings and link F."""

    valid: int
    tag: Tag
    x: np.ndarray          # (SYM_PER_CLK, 2) re, im in the symbol format
    y: np.ndarray
    settings: Settings
    targets: tuple         # (set of bank 0, set of bank 1)
    end: int = 0           # end mark of the framer's stream, on an idle line


# =============================================================================
# CORDIC
# =============================================================================

def rotation_table():
    """Quadrant and micro-rotation signs of every phase, +1 for a
    counter-clockwise step.  The angle path depends on the phase alone."""
    phase = np.arange(TURN, dtype=np.int64)
    quadrant = ((phase + (1 << (PHASE_W - 3))) >> (PHASE_W - 2)) & 3
    z = fixed.to_signed(phase - (quadrant << (PHASE_W - 2)), PHASE_W) << 4
    signs = np.zeros((TURN, ROT_STEPS), dtype=np.int8)
    for step in range(ROT_STEPS):
        clockwise = z < 0
        signs[:, step] = np.where(clockwise, -1, 1)
        z = np.where(clockwise, z + ROTATE_CFG.atan[step], z - ROTATE_CFG.atan[step])
    return quadrant, signs


ROT_QUADRANT, ROT_SIGNS = rotation_table()
ROT_SIGN_LISTS = None
QUADRANT_SIGN_X = np.array([1, -1, -1, 1], dtype=np.int64)
QUADRANT_SIGN_Y = np.array([1, 1, -1, -1], dtype=np.int64)
SMALL_ROTATE = 16


def rotate_small(x, y, phase):
    """rotate() of a few symbols in plain integers, where array calls cost
    more than the arithmetic."""
    global ROT_SIGN_LISTS
    if ROT_SIGN_LISTS is None:
        ROT_SIGN_LISTS = ROT_SIGNS.tolist()
    shift = GUARD + common_ref.KINV_FRAC
    kinv = ROTATE_CFG.kinv
    out_x = []
    out_y = []
    for xi, yi, pi in zip(x.ravel().tolist(), y.ravel().tolist(), phase.ravel().tolist()):
        xi <<= GUARD
        yi <<= GUARD
        quadrant = int(ROT_QUADRANT[pi])
        if quadrant == 1:
            xi, yi = -yi, xi
        elif quadrant == 2:
            xi, yi = -xi, -yi
        elif quadrant == 3:
            xi, yi = yi, -xi
        for step, sign in enumerate(ROT_SIGN_LISTS[pi]):
            dx = yi >> step
            dy = xi >> step
            xi, yi = xi - sign * dx, yi + sign * dy
        out_x.append(fixed.round_sat(xi * kinv, shift, SYM_W))
        out_y.append(fixed.round_sat(yi * kinv, shift, SYM_W))
    return (np.array(out_x, dtype=np.int64).reshape(x.shape),
            np.array(out_y, dtype=np.int64).reshape(x.shape))


def rotate(x, y, phase):
    """orm_cordic rotation of the symbol format by phase, vectorized."""
    x = np.asarray(x, dtype=np.int64)
    y = np.asarray(y, dtype=np.int64)
    phase = np.asarray(phase, dtype=np.int64) & (TURN - 1)
    if x.size <= SMALL_ROTATE and x.shape == y.shape == phase.shape:
        return rotate_small(x, y, phase)
    x = x << GUARD
    y = y << GUARD
    quadrant = ROT_QUADRANT[phase]
    signs = ROT_SIGNS[phase]
    swap = (quadrant & 1) == 1
    xs = np.where(swap, y, x) * QUADRANT_SIGN_X[quadrant]
    ys = np.where(swap, x, y) * QUADRANT_SIGN_Y[quadrant]
    for step in range(ROT_STEPS):
        sign = signs[..., step].astype(np.int64)
        dx = ys >> step
        dy = xs >> step
        xs, ys = xs - sign * dx, ys + sign * dy
    shift = GUARD + common_ref.KINV_FRAC
    out_x = fixed.round_sat(xs * ROTATE_CFG.kinv, shift, SYM_W)
    out_y = fixed.round_sat(ys * ROTATE_CFG.kinv, shift, SYM_W)
    return out_x, out_y


def rotate_check(rng, count=400):
    """Compare the vectorized rotation with the scalar reference."""
    x = rng.integers(-(1 << (SYM_W - 1)), 1 << (SYM_W - 1), count)
    y = rng.integers(-(1 << (SYM_W - 1)), 1 << (SYM_W - 1), count)
    phase = rng.integers(0, TURN, count)
    out_x, out_y = rotate(x, y, phase)
    for n in range(count):
        ref = common_ref.cordic(ROTATE_CFG, int(x[n]), int(y[n]), int(phase[n]))
        if (int(out_x[n]), int(out_y[n])) != ref[:2]:
            raise AssertionError(f"rotation mismatch at {x[n]}, {y[n]}, {phase[n]}")


def bit_len(value):
    """Least m >= 0 with -2^m <= value < 2^m."""
    return (value if value >= 0 else ~value).bit_length()


def raw_phase(cr, ci):
    shift = max(0, max(bit_len(cr), bit_len(ci)) - (VEC_IN_W - 1))
    return common_ref.cordic(VECTOR_CFG, cr >> shift, ci >> shift, 0)[2]


# =============================================================================
# References
# =============================================================================

def known_positions(pre, three_tap, matched=1):
    if pre:
        if not matched:
            return []
        return list(range(2 if three_tap else 1, frame.PRE_SYM))
    return [frame.SEG_SYM - 1] if three_tap else [frame.SEG_SYM - 2, frame.SEG_SYM - 1]


def preamble_codes():
    """Corner codes of the preamble, shape (2, 64)."""
    tables = (frame.preamble(frame.PRE_SEED_X), frame.preamble(frame.PRE_SEED_Y))
    return np.array([[corner_code(s) for s in table] for table in tables], dtype=np.int64)


PRE_CODES = preamble_codes()


def unit_known_codes(pre, tag):
    """Corner codes of the known symbols a unit's references need, by
    symbol index: the preamble table, or the pilots at 93 to 95."""
    if pre:
        return {n: PRE_CODES[:, n] for n in range(frame.PRE_SYM)}
    return {frame.DATA_SYM + k: np.array([tag.pilots[pol][k] for pol in range(NUM_POL)])
            for k in range(frame.PILOT_SYM)}


class BoundedCache:
    """Results kept across the chain model's passes. The store is emptied
    when it is full, and a key that can't be hashed is computed every time."""

    def __init__(self, limit):
        self.limit = limit
        self.store = {}

    def get(self, key, compute):
        try:
            value = self.store.get(key)
        except TypeError:
            return compute()
        if value is None:
            if len(self.store) >= self.limit:
                self.store.clear()
            value = self.store[key] = compute()
        return value


REFERENCE_CACHE = BoundedCache(1 << 16)


def references(targets, pre, tag, positions):
    """R[pol][comp][position] for the known positions, 7 fraction bits.
    The loops ask for the same few sets on every pass, so they are kept."""
    key = (targets, bool(pre), None if pre else tag.pilots, tuple(positions))
    refs = REFERENCE_CACHE.get(key, lambda: unit_references(targets, pre, tag, positions))
    return refs.copy()


def unit_references(targets, pre, tag, positions):
    codes = unit_known_codes(pre, tag)
    refs = np.zeros((NUM_POL, 2, len(positions)), dtype=np.int64)
    taps = TGT_TAPS if targets.three_tap else TGT_TAPS - 1
    for k in range(taps):
        shifted = np.array([codes[n - k] for n in positions], dtype=np.int64)
        levels = code_levels(shifted.reshape(len(positions), NUM_POL))
        for pol in range(NUM_POL):
            for comp in range(2):
                refs[pol, comp] += targets.h[2 * pol + comp][k] * levels[comp][:, pol]
    return refs


# =============================================================================
# Model records
# =============================================================================

@dataclass
class Unit:
    pre: int
    seg: int
    epoch: int
    tag: Tag
    writes: list = field(default_factory=list)   # write indices of its beats
    lines: list = field(default_factory=list)    # stimulus lines of its beats
    x: list = field(default_factory=list)        # (n, 2) per beat
    y: list = field(default_factory=list)
    settings: Settings = None
    targets: TargetSet = None
    boundary: int = -1      # index of its boundary in the stream
    stream_boundaries: list = None
    flushed: bool = False
    phases: np.ndarray = None
    fine: int = None
    quadrant: int = None
    partial: bool = False   # its stream ended inside it
    cut: bool = False       # a new stream started before the drain completed it
    candidate: bool = False  # its step lies near a quarter turn off the track
    banks_in: tuple = None  # banks and epoch before its first beat
    drift_in: int = 0       # track drift before it


@dataclass
class Boundary:
    settings: Settings
    cr: int = 0
    ci: int = 0
    energy: int = 0
    raw: bool = False
    phase: int = 0          # P[k], the middle pilot weighted in
    check: int = 0          # C[k], the known positions alone
    mr: int = 0
    mi: int = 0
    middle: bool = False    # the segment ending here has a middle pilot
    smoothed: int = 0
    units: list = field(default_factory=list)


@dataclass
class Resume:
    """State of a run before the first beat of a non-preamble unit inside a
    stream, from which a later run over the lines that follow goes on: the
    banks in force, the tag before, the track drift and the boundaries
    before the unit (their smoothed values included)."""

    banks: list
    previous_epoch: int
    previous_tag: Tag
    drift: int
    boundaries: list


@dataclass
class Result:
    beats: list       # (trigger, tag fields, x, y) per output beat
    drifts: list      # (line, seg, epoch, good, drift)
    reports: list     # (seg, epoch, good, slip, pilot_fail, mse, phase94, phase95)
    report_triggers: list   # trigger of each report's last beat
    units: list
    boundaries: list  # per stream
    drains: int
    monitor: list = field(default_factory=list)   # (trigger, mon.Report, unit) in order
    pilot_valid: list = field(default_factory=list)   # o_pilot_valid of each report
    orphan_beats: list = field(default_factory=list)    # indices of beats that are orphans
    orphan_reports: list = field(default_factory=list)  # indices of reports of orphan segments
    beat_units: list = field(default_factory=list)    # Unit of each beat, None for an orphan
    beat_phases: list = field(default_factory=list)   # T(n) of each beat's symbols (o_phase)
    track_errors: list = field(default_factory=list)  # (o_track_valid, U) of each report
    report_units: list = field(default_factory=list)  # Unit of each report, None for an orphan
    report_lines: list = field(default_factory=list)  # line of each report's last real beat


# =============================================================================
# Write order and streams
# =============================================================================

def write_order(lines, sym_per_clk, previous_tag=None, exact_drain=False):
    """Real and virtual writes, ('R', line) or ('V', drain, nominal line),
    and the kind of each real write: 'S' starts a stream, 'C' continues one,
    'O' is an orphan.  A virtual write of nominal line L falls in the clock
    of the real write of line L + 1, which takes its place when that line
    holds a beat."""
    beats_delay = delay(sym_per_clk)
    writes = []
    kinds = []
    idle = 0
    last_real = -1
    drains = 0
    draining = False
    open_stream = previous_tag is not None
    ended = False
    timed_run = True
    previous = previous_tag
    idle_runs = []
    for number, line in enumerate(lines):
        if line.valid:
            if line.end:
                raise ValueError(f"line {number} holds a beat and an end mark")
            if idle and timed_run:
                idle_runs.append(idle)
            tag = line.tag
            if open_stream and not ended and continues(previous, tag):
                kind = "C"
            elif tag.first:
                kind = "S"
                open_stream = True
            else:
                kind = "O"
                open_stream = False
            idle = 0
            draining = False
            ended = False
            timed_run = True
            previous = tag
            writes.append(("R", number))
            kinds.append(kind)
            last_real = len(writes) - 1
            continue
        idle += 1

        # no drain while the latest beat is an orphan, so its timing is free
        if not open_stream:
            timed_run = False
        elif not ended and line.end:
            ended = True
            timed_run = idle > IDLE_END + 1
        elif idle > IDLE_END:
            ended = True
        holds_real = last_real >= 0 and last_real >= len(writes) - beats_delay
        following = lines[number + 1].valid if number + 1 < len(lines) else False
        if ended and holds_real and not following:
            if not draining:
                draining = True
                drains += 1
            writes.append(("V", drains - 1, number))
            kinds.append(None)
    if idle and timed_run:
        idle_runs.append(idle)
    if lines and not lines[0].valid:
        idle_runs = idle_runs[1:]
    for run in [] if exact_drain else idle_runs:
        if SHORT_GAP_MAX < run < long_gap_min(sym_per_clk):
            raise ValueError(f"idle run of {run} lines: its drain timing is open")
    return writes, drains, kinds


def drained(writes, unit):
    """Virtual writes that follow the unit's last real write."""
    count = 0
    for write in writes[unit.writes[-1] + 1:]:
        if write[0] != "V":
            break
        count += 1
    return count


def continues(previous, tag):
    if not previous.last:
        return (tag.pre == previous.pre and tag.seg == previous.seg and not tag.first
                and tag.beat == previous.beat + 1)
    if not tag.first or tag.beat != 0:
        return False
    if previous.pre:
        return not tag.pre and tag.seg == 0
    if previous.seg == frame.SEG_PER_SF - 1:
        return bool(tag.pre)
    return not tag.pre and tag.seg == previous.seg + 1


def split_streams(writes, kinds, truncated=False, continuing=False):
    """Streams as lists of write indices, the write index that ends each,
    and the orphan writes.  A truncated stimulus stops at a reset, so its
    last stream never ends."""
    streams = [[]] if continuing else []
    orphans = []
    for index, kind in enumerate(kinds):
        if kind == "S":
            streams.append([index])
        elif kind == "C":
            streams[-1].append(index)
        elif kind == "O":
            orphans.append(index)
    if continuing and not streams[0]:
        streams.pop(0)
    ends = []
    for number, stream in enumerate(streams):
        end = stream[-1] + 1
        if end < len(writes) or number + 1 < len(streams):
            ends.append(end)
        elif truncated:
            ends.append(len(writes) + 1 + max((len(s) for s in streams), default=0))
        else:
            raise ValueError("the stimulus must end with a drain")
    return streams, ends, orphans


# =============================================================================
# Model
# =============================================================================

def run(lines, sym_per_clk, truncated=False, resume=None, exact_drain=False):
    """Expected link E beats, drifts and reports of a stimulus.  A truncated
    stimulus is cut by a reset: beats not read by then give nothing.  With a
    Resume the lines go on from an earlier run, whose stream is still open.
    With exact_drain an idle run may end while its drain is under way."""
    beats_delay = delay(sym_per_clk)
    continuing = resume is not None
    writes, drains, kinds = write_order(lines, sym_per_clk,
                                        resume.previous_tag if continuing else None,
                                        exact_drain)
    streams, ends, _ = split_streams(writes, kinds, truncated, continuing)

    # Banks load on a stream start, a preamble's first beat or a new epoch.
    # Orphans load none and take the bank in force.
    banks = [lines[0].settings, lines[0].settings]
    previous_epoch = None
    units = []
    stream_units = []
    orphans = []
    if continuing:
        banks = list(resume.banks)
        previous_epoch = resume.previous_epoch
        stream_units.append([])
    for index, kind in enumerate(kinds):
        if kind is None:
            continue
        line = lines[writes[index][1]]
        tag = line.tag
        bank = tag.epoch & 1
        if kind == "O":
            orphans.append((index, banks[bank]))
            if index + beats_delay >= len(writes) and not truncated:
                raise ValueError("an orphan is never read")
            continue
        if kind == "S":
            stream_units.append([])
        state_in = (tuple(banks), previous_epoch)
        if kind == "S" or (tag.pre and tag.first) or tag.epoch != previous_epoch:
            banks[bank] = line.settings
        previous_epoch = tag.epoch
        if tag.first:
            settle = lines[min(writes[index][1] + TGT_SETTLE, len(lines) - 1)]
            unit = Unit(pre=tag.pre, seg=tag.seg, epoch=tag.epoch, tag=tag,
                        settings=banks[bank], targets=settle.targets[bank],
                        banks_in=state_in)
            units.append(unit)
            stream_units[-1].append(unit)
            if index + beats_delay >= len(writes) and not truncated:
                raise ValueError("a unit is never read")
        unit = stream_units[-1][-1]
        unit.writes.append(index)
        unit.lines.append(writes[index][1])
        unit.x.append(line.x)
        unit.y.append(line.y)

    # A unit cut by the reset is never read, and no unit read before the
    # reset has its boundary in a window, so it is left out.  A stream that
    # ends inside a unit leaves it partial: virtual beats complete it.  When
    # a real beat stops the drain first, the unit is cut short and its
    # boundary takes nothing from its beats.  The model finds a cut unit's
    # boundary only once a later stream starts, so it refuses a stimulus in
    # which none does.
    if truncated and units:
        last = units[-1]
        expected = pre_beats(sym_per_clk) if last.pre else seg_beats(sym_per_clk)
        if len(last.writes) != expected:
            units.pop()
            stream_units[-1].pop()
    last_units = {id(members[-1]) for members in stream_units if members}
    for unit in units:
        expected = pre_beats(sym_per_clk) if unit.pre else seg_beats(sym_per_clk)
        if len(unit.writes) != expected:
            if id(unit) not in last_units:
                raise ValueError("a new stream starts while a unit is open")
            unit.partial = True
            unit.cut = drained(writes, unit) < expected - len(unit.writes)
            if unit.cut and not any(kind == "S" for kind in kinds[unit.writes[-1]:]):
                raise ValueError("a unit cut short never closes")
        unit.x = np.concatenate(unit.x)
        unit.y = np.concatenate(unit.y)
        check_targets(lines, writes, unit, beats_delay)

    # Flushed units and boundaries per stream
    if continuing and not stream_units[0]:
        stream_units.pop(0)
        continuing = False
    all_boundaries = []
    for number, (stream, end, members) in enumerate(zip(streams, ends, stream_units)):
        for unit in members:
            unit.flushed = unit.writes[0] + beats_delay >= end
        prior = []
        drift = 0
        if continuing and number == 0:
            prior = [replace(boundary, units=list(boundary.units))
                     for boundary in resume.boundaries]
            drift = resume.drift
        boundaries = build_boundaries(members, prior)
        # the last boundaries before the resumed lines see the new ones
        smooth(boundaries, max(0, len(prior) - SPAN_MAX))
        for unit in members:
            unit.stream_boundaries = boundaries
            unit.drift_in = drift
            drift = interpolate(unit, boundaries, drift)
        all_boundaries.append(boundaries[len(prior):])

    # Rotation, beats, drifts and reports, each keyed by the write of the
    # beat that gives it, so that the orphans fall in place
    beats = []
    drifts = []
    reports = []
    monitor = []
    phase_of = {}
    track_of = {}
    for unit, (out_x, out_y) in zip(units, rotate_units(units)):
        good = int(unit.tag.good and not unit.flushed)
        for number, index in enumerate(unit.writes):
            if index + beats_delay >= len(writes):
                break
            tag = lines[writes[index][1]].tag
            out_fields = list(tag.field_values)
            out_fields[7] = int(tag.good and not unit.flushed)
            trigger = writes[index + beats_delay]
            steps = slice(number * sym_per_clk, (number + 1) * sym_per_clk)
            beats.append((index, (trigger, out_fields, out_x[steps], out_y[steps]), unit))
            phase_of[index] = unit.phases[steps].copy()
        if unit.pre and unit.writes[-1] + beats_delay >= len(writes):
            continue
        boundaries = unit.stream_boundaries
        has_previous = unit.fine is not None
        if (not unit.pre and unit.seg != 0 and has_previous and not unit.flushed
                and not unit.candidate
                and boundaries[unit.boundary - 1].raw and boundaries[unit.boundary].raw):
            if unit.writes[0] + beats_delay < len(writes):
                trigger = writes[unit.writes[0] + beats_delay]
                if trigger[0] != "R":
                    raise AssertionError("a drift read by a virtual write")
                drifts.append((trigger[1], unit.seg, unit.epoch, int(unit.tag.good), unit.fine))
        last = unit.writes[-1]
        if last + beats_delay >= len(writes) or unit.partial:
            continue
        trigger = writes[last + beats_delay]
        if unit.pre:
            last_tag = lines[writes[last][1]].tag
            if last_tag.matched and last_tag.good and not unit.flushed:
                err, ref, _ = pilot_energy(unit, out_x, out_y)
                monitor.append((last, (trigger, mon.Report(pre_valid=1, pre_err=err,
                                                           pre_ref=ref), unit)))
            continue
        slip = int(has_previous and unit.quadrant != 0)
        mse = pilot_mse(unit, out_x, out_y)
        tested = int(has_previous and boundaries[unit.boundary].raw)
        track = track_error(unit) if tested else 0
        fail = int(mse > unit.settings.pilot_err_thr or abs(track) > unit.settings.phase_thr)
        checked = int(good and boundaries[unit.boundary].raw)
        report = (unit.seg, unit.epoch, good, slip, fail, mse,
                  int(unit.phases[frame.SEG_SYM - 2]), int(unit.phases[frame.SEG_SYM - 1]))
        track_of[last] = (tested, track)
        reports.append((last, (report, trigger, checked), unit))
        err, ref, wrong = pilot_energy(unit, out_x, out_y)
        monitor.append((last, (trigger, mon.Report(seg_valid=1, seg=unit.seg, good=good,
                                                   pilot_err=wrong, seg_err=err, seg_ref=ref,
                                                   events=slip << mon.EV_SLIP
                                                   | (checked & fail) << mon.EV_PILOT_FAIL),
                               unit)))

    orphan_outputs(lines, writes, orphans, sym_per_clk, beats, reports, monitor)
    beats.sort(key=lambda entry: entry[0])
    zero = np.zeros(sym_per_clk, dtype=np.int64)
    reports.sort(key=lambda entry: entry[0])
    monitor.sort(key=lambda entry: entry[0])
    return Result(beats=[item for _, item, _ in beats], drifts=drifts,
                  reports=[r for _, (r, _, _), _ in reports],
                  report_triggers=[t for _, (_, t, _), _ in reports], units=units,
                  boundaries=all_boundaries, drains=drains,
                  monitor=[item for _, item in monitor],
                  pilot_valid=[c for _, (_, _, c), _ in reports],
                  orphan_beats=[n for n, (_, _, unit) in enumerate(beats) if unit is None],
                  orphan_reports=[n for n, (_, _, unit) in enumerate(reports) if unit is None],
                  beat_units=[unit for _, _, unit in beats],
                  beat_phases=[phase_of.get(index, zero) for index, _, _ in beats],
                  track_errors=[track_of.get(index, (0, 0)) for index, _, _ in reports],
                  report_units=[unit for _, _, unit in reports],
                  report_lines=[writes[key][1] for key, _, _ in reports])


def symbol_phases(result):
    """o_phase of every link E beat in order, (beats, SYM_PER_CLK): the
    phase T(n) by which each symbol was rotated, 0 for an orphan."""
    if not result.beat_phases:
        return np.zeros((0, 0), dtype=np.int64)
    return np.stack(result.beat_phases).astype(np.int64)


def resume_state(unit):
    """Resume before the first beat of a non-preamble unit of this run."""
    k = unit.boundary
    before = unit.stream_boundaries[max(0, k - 2 * SPAN_MAX - 1):k]
    banks, epoch = unit.banks_in
    return Resume(banks=list(banks), previous_epoch=epoch, previous_tag=None,
                  drift=unit.drift_in,
                  boundaries=[replace(boundary, units=list(boundary.units))
                              for boundary in before])


def orphan_outputs(lines, writes, orphans, sym_per_clk, beats, reports, monitor):
    """Orphans leave in order with good clear, turned by phase 0.  A segment
    whose last beat is an orphan is reported with no slip, no valid check and
    zero phases."""
    beats_delay = delay(sym_per_clk)
    if not orphans:
        return
    symbols = [lines[writes[index][1]] for index, _ in orphans]
    x = np.concatenate([line.x for line in symbols])
    y = np.concatenate([line.y for line in symbols])
    zero = np.zeros(len(x), dtype=np.int64)
    out_x = np.stack(rotate(x[:, 0], x[:, 1], zero), axis=-1)
    out_y = np.stack(rotate(y[:, 0], y[:, 1], zero), axis=-1)
    for number, (index, settings) in enumerate(orphans):
        if index + beats_delay >= len(writes):
            continue
        line = symbols[number]
        tag = line.tag
        fields = list(tag.field_values)
        fields[7] = 0
        trigger = writes[index + beats_delay]
        steps = slice(number * sym_per_clk, (number + 1) * sym_per_clk)
        beats.append((index, (trigger, fields, out_x[steps], out_y[steps]), None))
        if tag.pre or not tag.last:
            continue

        # the known positions lie in the segment's last beat
        settle = lines[min(writes[index][1] + TGT_SETTLE, len(lines) - 1)]
        unit = Unit(pre=0, seg=tag.seg, epoch=tag.epoch, tag=tag, settings=settings,
                    targets=settle.targets[tag.epoch & 1])
        seg_x = np.zeros((frame.SEG_SYM, 2), dtype=np.int64)
        seg_y = np.zeros((frame.SEG_SYM, 2), dtype=np.int64)
        seg_x[frame.SEG_SYM - sym_per_clk:] = out_x[steps]
        seg_y[frame.SEG_SYM - sym_per_clk:] = out_y[steps]
        mse = pilot_mse(unit, seg_x, seg_y)
        fail = int(mse > settings.pilot_err_thr)
        reports.append((index, ((tag.seg, tag.epoch, 0, 0, fail, mse, 0, 0), trigger, 0), None))
        err, ref, wrong = pilot_energy(unit, seg_x, seg_y)
        monitor.append((index, (trigger, mon.Report(seg_valid=1, seg=tag.seg, good=0,
                                                    pilot_err=wrong, seg_err=err, seg_ref=ref,
                                                    events=0), unit)))


def rotate_units(units):
    """Rotated symbols (n, 2) of both polarizations of every unit, by its
    phases, in one pass over all units."""
    if not units:
        return []
    counts = [len(unit.x) for unit in units]
    rot = np.concatenate([(TURN - unit.phases[:len(unit.x)]) % TURN for unit in units])
    rot = np.concatenate([rot, rot])
    symbols = np.concatenate([unit.x for unit in units] + [unit.y for unit in units])
    out = np.stack(rotate(symbols[:, 0], symbols[:, 1], rot), axis=-1)
    half = len(out) // 2
    ends = np.cumsum(counts)[:-1]
    return list(zip(np.split(out[:half], ends), np.split(out[half:], ends)))


def run_with_reset(lines, sym_per_clk, reset_line):
    """A stimulus with a reset asserted on reset_line.  What would leave
    after the reset's first clock is lost, and the lines from the reset on
    form a fresh run whose lines and drains are renumbered."""
    before = run(lines[:reset_line], sym_per_clk, truncated=True)
    after = run(lines[reset_line:], sym_per_clk)
    if before.drains:
        raise ValueError("the reset must not follow a drain")

    def shift(trigger):
        if trigger[0] == "R":
            return ("R", trigger[1] + reset_line)
        return ("V", trigger[1] + before.drains, trigger[2] + reset_line)

    beats = [b for b in before.beats if b[0][1] + OUT_LAT <= reset_line]
    beats += [(shift(b[0]),) + b[1:] for b in after.beats]
    drifts = [d for d in before.drifts if d[0] + DRIFT_LAT <= reset_line]
    drifts += [(d[0] + reset_line,) + d[1:] for d in after.drifts]
    kept = [n for n, t in enumerate(before.report_triggers)
            if t[1] + OUT_LAT + RPT_LAT <= reset_line]
    reports = [before.reports[n] for n in kept] + after.reports
    pilot_valid = [before.pilot_valid[n] for n in kept] + after.pilot_valid
    triggers = [before.report_triggers[n] for n in kept] + [shift(t) for t in
                                                            after.report_triggers]
    monitor = [m for m in before.monitor if m[0][1] + OUT_LAT + RPT_LAT <= reset_line]
    monitor += [(shift(m[0]),) + m[1:] for m in after.monitor]

    # what is kept from before the reset is a prefix of each list
    kept_beats = len(beats) - len(after.beats)
    orphan_beats = [n for n in before.orphan_beats if n < kept_beats]
    orphan_beats += [n + kept_beats for n in after.orphan_beats]
    orphan_reports = [n for n in before.orphan_reports if n < len(kept)]
    orphan_reports += [n + len(kept) for n in after.orphan_reports]
    return Result(beats=beats, drifts=drifts, reports=reports, report_triggers=triggers,
                  units=before.units + after.units, boundaries=before.boundaries
                  + after.boundaries, drains=before.drains + after.drains, monitor=monitor,
                  pilot_valid=pilot_valid, orphan_beats=orphan_beats,
                  orphan_reports=orphan_reports,
                  beat_units=before.beat_units[:kept_beats] + after.beat_units,
                  beat_phases=before.beat_phases[:kept_beats] + after.beat_phases,
                  track_errors=[before.track_errors[n] for n in kept] + after.track_errors,
                  report_units=[before.report_units[n] for n in kept] + after.report_units,
                  report_lines=[before.report_lines[n] for n in kept]
                  + [line + reset_line for line in after.report_lines])


def check_targets(lines, writes, unit, beats_delay):
    """The bank of the unit's epoch must hold from its first beat to its
    last read, because the model takes it once.  orm_tgt presents a new set
    on the clock after the beat that loads it, so the stimulus changes link F
    TGT_SETTLE lines after that beat."""
    bank = unit.epoch & 1
    first = unit.lines[0] + TGT_SETTLE
    read = unit.writes[-1] + beats_delay
    last = len(lines) - 1
    if read < len(writes):
        last = min(last, writes[read][-1] + OUT_LAT)
    for number in range(first, last + 1):
        seen = lines[number].targets[bank]
        if seen is not unit.targets and seen != unit.targets:
            raise ValueError(f"target bank {bank} changes at line {number} while epoch "
                             f"{unit.epoch} is in flight")


# -----------------------------------------------------------------------------
# Figures of a unit, kept across the chain model's passes
# -----------------------------------------------------------------------------

UNIT_CACHE = BoundedCache(1 << 16)


def unit_key(name, unit, *arrays):
    """Everything of the unit that a figure reads, and its symbols."""
    pilots = None if unit.pre else unit.tag.pilots
    return (name, unit.pre, unit.tag.matched, unit.targets, pilots,
            *((a.shape, a.dtype.str, a.tobytes()) for a in arrays))


def cached(key, compute):
    return UNIT_CACHE.get(key, compute)


def build_boundaries(members, prior=()):
    boundaries = list(prior)
    for position, unit in enumerate(members):
        joins = unit.pre and position > 0
        if not joins:
            boundaries.append(Boundary(settings=unit.settings))
        boundary = boundaries[-1]
        boundary.units.append(unit)
        unit.boundary = len(boundaries) - 1
        positions = [n for n in known_positions(unit.pre, unit.targets.three_tap,
                                                unit.tag.matched) if n < len(unit.x)]
        if not positions or unit.cut:
            continue
        cr, ci, energy = cached(unit_key("boundary", unit, unit.x, unit.y),
                                lambda: boundary_sums(unit, positions))
        boundary.cr += cr
        boundary.ci += ci
        boundary.energy += energy
        if not unit.pre and unit.targets.three_tap and MIDDLE_POS < len(unit.x):
            boundary.mr, boundary.mi = cached(unit_key("middle", unit, unit.x, unit.y),
                                              lambda: middle_sums(unit))
            boundary.middle = True
    for boundary in boundaries[len(prior):]:
        threshold = boundary.settings.energy_thr << ENERGY_SHIFT
        boundary.raw = boundary.energy != 0 and boundary.energy >= threshold
        if boundary.raw:
            boundary.check = raw_phase(boundary.cr, boundary.ci)
            weight = boundary.settings.mid_weight
            if weight and boundary.middle:
                boundary.phase = raw_phase((boundary.cr << MID_FRAC) + weight * boundary.mr,
                                           (boundary.ci << MID_FRAC) + weight * boundary.mi)
            else:
                boundary.phase = boundary.check
    return boundaries


def middle_sums(unit):
    """MR and MI of a segment's middle pilot, whose reference leaves out the
    data symbol's term."""
    known = replace(unit.targets, three_tap=0)
    refs = references(known, False, unit.tag, [MIDDLE_POS])
    mr = mi = 0
    for pol, symbols in enumerate((unit.x, unit.y)):
        y_i = int(symbols[MIDDLE_POS, 0])
        y_q = int(symbols[MIDDLE_POS, 1])
        r_i, r_q = int(refs[pol, 0, 0]), int(refs[pol, 1, 0])
        mr += y_i * r_i + y_q * r_q
        mi += y_q * r_i - y_i * r_q
    return mr, mi


def boundary_sums(unit, positions):
    """A unit's part of its boundary's correlation and reference energy."""
    refs = references(unit.targets, unit.pre, unit.tag, positions)
    at = np.array(positions)
    cr = ci = energy = 0
    for pol, symbols in enumerate((unit.x, unit.y)):
        y_i = symbols[at, 0].astype(np.int64)
        y_q = symbols[at, 1].astype(np.int64)
        r_i, r_q = refs[pol]
        cr += int(np.sum(y_i * r_i + y_q * r_q))
        ci += int(np.sum(y_q * r_i - y_i * r_q))
        energy += int(np.sum(r_i * r_i + r_q * r_q))
    return cr, ci, energy


def wrap_quarter(value):
    return ((value + (QUARTER >> 1)) % QUARTER) - (QUARTER >> 1)


def smooth(boundaries, start=0):
    count = len(boundaries)
    for k in range(start, count):
        boundary = boundaries[k]
        settings = boundary.settings
        span = min(settings.span, SPAN_MAX)
        order = [k] + [j for distance in range(1, span + 1) for j in (k - distance, k + distance)]
        ref = next((j for j in order if 0 <= j < count and boundaries[j].raw), None)
        if ref is None:
            boundary.smoothed = boundaries[k - 1].smoothed if k > 0 else 0
            continue
        base = boundaries[ref].phase
        total = 0
        weights = 0
        for j in range(max(0, k - span), min(count, k + span + 1)):
            if not boundaries[j].raw:
                continue
            residual = wrap_quarter(boundaries[j].phase - base)
            if abs(residual) > settings.outlier_thr:
                continue
            weight = settings.weight[abs(j - k)]
            total += weight * residual
            weights += weight
        mean = (2 * total + weights) // (2 * weights) if weights else 0
        boundary.smoothed = (base + mean) % TURN


def wrap_turn(value):
    return ((value + (TURN >> 1)) % TURN) - (TURN >> 1)


def track_offset(value):
    """Offset from the track, a quarter turn ahead of its quadrant's edge."""
    return (value + (QUARTER >> 1)) % TURN


def near_quarter(offset):
    """The step offset lies within 22.5 degrees of a whole quarter turn."""
    return QUARTER >> 2 <= offset % QUARTER <= 3 * (QUARTER >> 2) - 1


def near_quarter_next(offset):
    """The next boundary's offset lies within 33.75 degrees of one."""
    return QUARTER >> 3 <= offset % QUARTER <= 7 * (QUARTER >> 3) - 1


def interpolate(unit, boundaries, drift):
    """Phases of a unit's symbols on the unwrapped track.  Returns the track
    drift after the unit."""
    count = frame.PRE_SYM if unit.pre else frame.SEG_SYM
    end = boundaries[unit.boundary].smoothed
    if unit.pre or unit.boundary == 0:
        unit.phases = np.full(count, end, dtype=np.int64)
        return drift
    start = boundaries[unit.boundary - 1].smoothed
    step = wrap_turn(end - start)
    quadrant = 0
    offset1 = track_offset(end - start - drift)
    following = unit.boundary + 1
    unit.candidate = bool(offset1 // QUARTER and near_quarter(offset1))
    if (unit.candidate and unit.tag.good and following < len(boundaries)
            and boundaries[following].raw):
        offset2 = track_offset(boundaries[following].phase - start - 2 * drift)
        if near_quarter_next(offset2) and offset2 // QUARTER == offset1 // QUARTER:
            quadrant = offset1 // QUARTER
    fine = wrap_turn(step - quadrant * QUARTER)
    n = np.arange(count)
    phases = start + ((fine * INTERP_V + (1 << (INTERP_FRAC - 1))) >> INTERP_FRAC)
    phases = phases + np.where(n >= HALF_SEG, quadrant * QUARTER, 0)
    unit.phases = phases % TURN
    unit.fine = int(fine)
    unit.quadrant = int(quadrant)
    if (unit.tag.good and not unit.candidate and boundaries[unit.boundary - 1].raw
            and boundaries[unit.boundary].raw):
        drift += (fine - drift) // 4
    return drift


def track_error(unit):
    """U, the check phase of the segment's boundary against the track
    predicted from the boundary before it, its quadrant change removed."""
    boundaries = unit.stream_boundaries
    start = boundaries[unit.boundary - 1].smoothed
    check = boundaries[unit.boundary].check
    return wrap_turn(check - start - unit.drift_in - unit.quadrant * QUARTER)


def pilot_mse(unit, out_x, out_y):
    return cached(unit_key("mse", unit, out_x, out_y), lambda: unit_pilot_mse(unit, out_x, out_y))


def unit_pilot_mse(unit, out_x, out_y):
    positions = known_positions(False, unit.targets.three_tap)
    refs = references(unit.targets, False, unit.tag, positions)
    at = np.array(positions)
    total = 0
    for pol, rotated in enumerate((out_x, out_y)):
        z_i = 2 * rotated[at, 0].astype(np.int64) - refs[pol, 0]
        z_q = 2 * rotated[at, 1].astype(np.int64) - refs[pol, 1]
        total += int(np.sum(z_i * z_i + z_q * z_q))
    shift = 5 if unit.targets.three_tap else 6
    return min((1 << MSE_W) - 1, (total + (1 << (shift - 1))) >> shift)


def pilot_energy(unit, out_x, out_y):
    """EZ and ER of each polarization over the unit's known positions, 14
    fraction bits, and the pilot symbols in error of a segment."""
    return cached(unit_key("energy", unit, out_x, out_y),
                  lambda: unit_pilot_energy(unit, out_x, out_y))


def unit_pilot_energy(unit, out_x, out_y):
    positions = known_positions(unit.pre, unit.targets.three_tap)
    refs = references(unit.targets, unit.pre, unit.tag, positions)
    codes = unit_known_codes(unit.pre, unit.tag)
    at = np.array(positions, dtype=np.int64)
    known = np.array([codes[n] for n in positions], dtype=np.int64)
    signs = [levels // 3 for levels in code_levels(known.reshape(len(positions), NUM_POL))]
    err = []
    ref = []
    wrong = 0
    for pol, rotated in enumerate((out_x, out_y)):
        total_z = 0
        total_r = 0
        symbol_wrong = np.zeros(len(positions), dtype=bool)
        for comp in range(2):
            z = 2 * rotated[at, comp].astype(np.int64) - refs[pol, comp]
            total_z += int(np.sum(z * z))
            total_r += int(np.sum(refs[pol, comp] * refs[pol, comp]))
            sign = signs[comp][:, pol]
            symbol_wrong |= sign * z <= -int(unit.targets.h[2 * pol + comp][0])
        err.append(total_z)
        ref.append(total_r)
        wrong += int(np.sum(symbol_wrong))
    return tuple(err), tuple(ref), wrong
