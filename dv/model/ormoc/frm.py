# =============================================================================
# frm.py : orm_frm correlator, sync states, alignment and tags
# =============================================================================
"""Model of orm_frm at the level of valid beats, placed on clocks.

The correlator, the hunt and the sync state machine work on valid input
beats.  The clocks only decide where results appear, and they come from the
valid pattern: every decision about input beat j is taken on the clock on
which beat j + FRM_DEPTH is presented, and output beat q of a stream detected
at input beat j0 leaves two clocks after beat j0 + q + FRM_DEPTH is
presented.  Pilot check reports and the committed configuration are given by
clock, and each check takes effect at a unit of the stream fixed by the
segment it checks.
"""

from dataclasses import dataclass, field

import numpy as np

from . import frame

SYNC_HUNT     = 0
SYNC_VERIFY   = 1
SYNC_LOCK     = 2
SYNC_FLYWHEEL = 3

CORR_SHIFT   = 6
CORR_W       = 18
THR_FRAC     = 8
CORR_EXTRA   = 7
LEAVE_CLOCKS = 2
EPOCHS       = 4
MISS_LIMIT   = 2

# Units of a stream are numbered modulo UNIT_WRAP, segment k of epoch e as
# 129 e + k and the preamble of epoch e as 129 e - 1
SF_UNITS     = frame.SEG_PER_SF + 1
UNIT_WRAP    = EPOCHS * SF_UNITS
PCHK_UNITS   = {8: 16, 2: 10}
PCHK_DEPTH   = 16
PCHK_LEAD    = 4      # clocks from a report to the last beat it can take effect at

CFG_FIELDS = ("corr_thr", "prbs_len", "prbs_taps", "prbs_seed_x", "prbs_seed_y",
              "lof_pilot_run")

DEFAULT_CFG = {"corr_thr": 0x40, "prbs_len": 15, "prbs_taps": 0x6000,
               "prbs_seed_x": 0x2A5B, "prbs_seed_y": 0x1C3D, "lof_pilot_run": 16}

TAG_FIELDS = ("pre", "first", "last", "beat", "seg", "epoch", "matched", "good", "emit")


# =============================================================================
# Geometry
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
        return self.pre_beats + frame.SEG_PER_SF * self.seg_beats

    @property
    def depth(self):
        return max(self.pre_beats + CORR_EXTRA, self.seg_beats + 1)

    def is_boundary(self, position):
        """First beat of a preamble or segment, position within the superframe."""
        if type(position) is int:
            body = position - self.pre_beats
            return position == 0 or (body >= 0 and body % self.seg_beats == 0)
        position = np.asarray(position)
        body = position - self.pre_beats
        return (position == 0) | ((body >= 0) & (body % self.seg_beats == 0))


# =============================================================================
# Preamble reference and correlator
# =============================================================================

def preamble_bits():
    """(2, 64, 2) bits of the preamble table, [pol][symbol][I, Q]."""
    return np.stack([frame.lfsr_bits(frame.PRE_LFSR_LEN, frame.PRE_LFSR_TAPS, seed,
                                     2 * frame.PRE_SYM).reshape(frame.PRE_SYM, 2)
                     for seed in (frame.PRE_SEED_X, frame.PRE_SEED_Y)]).astype(np.int64)


def reference():
    """DR[k] and DI[k] for k = 0 .. 63, with k = 0 set to zero."""
    bits = preamble_bits()
    u = 1 - 2 * bits[..., 0]
    v = 1 - 2 * bits[..., 1]
    dr = np.zeros(frame.PRE_SYM, dtype=np.int64)
    di = np.zeros(frame.PRE_SYM, dtype=np.int64)
    dr[1:] = np.sum(u[:, 1:] * u[:, :-1] + v[:, 1:] * v[:, :-1], axis=0) // 2
    di[1:] = np.sum(v[:, 1:] * u[:, :-1] - u[:, 1:] * v[:, :-1], axis=0) // 2
    return dr, di


@dataclass
class Correlation:
    cr: np.ndarray   # CR(n0), defined for n0 = 0 .. len - 1
    ci: np.ndarray
    q: np.ndarray
    m: np.ndarray

    def passes(self, n0, threshold):
        n0 = np.asarray(n0)
        threshold = np.asarray(threshold, dtype=np.int64)
        return self.m[n0] * (1 << THR_FRAC) > threshold * self.q[n0] ** 2


def symbol_samples(samples, sym_per_clk):
    """Sample 2m of every symbol, (symbols, 2) as re, im."""
    return np.asarray(samples, dtype=np.int64)[:, 0::2, :].reshape(-1, 2)


def correlate(x, y, sym_per_clk):
    """CR, CI, Q and M of every preamble start n0 whose window lies inside
    the valid beats x, y (beats, 2 * SYM_PER_CLK, 2)."""
    zr = np.zeros(len(x) * sym_per_clk, dtype=np.int64)
    zi = np.zeros_like(zr)
    e = np.zeros_like(zr)
    for pol in (x, y):
        s = symbol_samples(pol, sym_per_clk)
        re, im = s[:, 0], s[:, 1]
        zr[1:] += re[1:] * re[:-1] + im[1:] * im[:-1]
        zi[1:] += im[1:] * re[:-1] - re[1:] * im[:-1]
        e += re * re + im * im
    half = 1 << (CORR_SHIFT - 1)
    big_zr = (zr + half) >> CORR_SHIFT
    big_zi = (zi + half) >> CORR_SHIFT
    big_e = (e + half) >> CORR_SHIFT
    big_zr[0] = 0
    big_zi[0] = 0

    dr, di = reference()
    cr = np.correlate(big_zr, dr, "valid") + np.correlate(big_zi, di, "valid")
    ci = np.correlate(big_zi, dr, "valid") - np.correlate(big_zr, di, "valid")
    q = np.correlate(big_e, np.ones(frame.PRE_SYM, dtype=np.int64), "valid")
    if np.any(np.abs(cr) >= 1 << (CORR_W - 1)) or np.any(np.abs(ci) >= 1 << (CORR_W - 1)):
        raise ValueError("correlation outside 18 bits")
    return Correlation(cr=cr, ci=ci, q=q, m=cr * cr + ci * ci)


# =============================================================================
# Pilot PRBS
# =============================================================================

def prbs_corners(length, taps, seed):
    """Pilot corners of one superframe and polarization, (128, 3) values of
    orm_corner_t (q_neg in bit 1, i_neg in bit 0)."""
    length = max(int(length), 2)
    mask = (1 << length) - 1
    taps &= mask
    state = seed & mask
    bits = np.empty(2 * frame.PILOT_SYM * frame.SEG_PER_SF, dtype=np.int64)
    for step in range(len(bits)):
        bits[step] = (state >> (length - 1)) & 1
        feedback = bin(state & taps).count("1") & 1
        state = ((state << 1) | feedback) & mask
    pairs = bits.reshape(frame.SEG_PER_SF, frame.PILOT_SYM, 2)
    return pairs[..., 0] | (pairs[..., 1] << 1)


def preamble_corners():
    """(2, 64) corner values of the preamble symbols."""
    bits = preamble_bits()
    return bits[..., 0] | (bits[..., 1] << 1)


# =============================================================================
# Results
# =============================================================================

@dataclass
class Superframe:
    number: int          # superframes emitted since reset, the first is 1
    stream: int
    index: int           # superframe within the stream
    state: int
    matched: bool
    n0: int
    start_clock: int     # o_sf_start
    corr: tuple


@dataclass
class Stream:
    j0: int
    offset: int
    n0: int
    detect_clock: int
    stop_beat: int | None = None     # first withheld output beat
    stop_reason: str = ""
    superframes: list = field(default_factory=list)


@dataclass
class FrmResult:
    lines: int
    valid: np.ndarray            # o_valid by clock
    tag: np.ndarray              # (lines, 9) TAG_FIELDS
    pilots: np.ndarray           # (lines, 2, 3)
    hist: np.ndarray             # (lines, 2, 2)
    x: np.ndarray                # (lines, samples, 2)
    y: np.ndarray
    sf_start: np.ndarray
    sync_state: np.ndarray
    corr_valid: np.ndarray
    corr_re: np.ndarray
    corr_im: np.ndarray
    ev_relock: np.ndarray
    ev_missed: np.ndarray
    ev_lof: np.ndarray
    stream_end: np.ndarray       # one clock, as o_sync_state turns to hunt at a stop
    cfg: dict                    # committed configuration by clock, commits applied
    streams: list
    beats: list                  # (stream, output beat, leave clock) in order

    def beat_records(self):
        """Everything an output beat carries, in order, without clocks."""
        records = []
        for _, _, clock in self.beats:
            records.append((tuple(self.tag[clock]), self.pilots[clock].tobytes(),
                            self.hist[clock].tobytes(), self.x[clock].tobytes(),
                            self.y[clock].tobytes(), bool(self.corr_valid[clock]),
                            int(self.corr_re[clock]), int(self.corr_im[clock])))
        return records

    def event_list(self):
        """Names of the events, superframe starts and state changes in order."""
        names = ("stream_end", "sf_start", "ev_relock", "ev_missed", "ev_lof")
        events = []
        for clock in range(self.lines):
            for name in names:
                if getattr(self, name)[clock]:
                    events.append(name)
            if clock > 0 and self.sync_state[clock] != self.sync_state[clock - 1]:
                events.append(f"state {self.sync_state[clock]}")
        return events


# =============================================================================
# Model
# =============================================================================

class Framer:
    """One run of orm_frm from reset.

    valid        bool by clock, the input valid pattern
    x, y         samples of the valid beats, (beats, 2 * SYM_PER_CLK, 2)
    flagged      bool by valid beat, i_los or i_blank
    reports      (clock, fail, segment, epoch) of every i_pilot_valid
    cfg          committed configuration by clock, dict of arrays
    commits      {superframe number: {field: value}}, taken on the clock of
                 that superframe's o_sf_start and in force from the next
    """

    def __init__(self, geometry, valid, x, y, flagged, reports, cfg, commits=None):
        self.geometry = geometry
        self.valid = np.asarray(valid, dtype=bool)
        self.lines = len(self.valid)
        self.beat_clock = np.flatnonzero(self.valid)
        self.beats = len(self.beat_clock)
        self.x = np.asarray(x, dtype=np.int64)
        self.y = np.asarray(y, dtype=np.int64)
        if len(self.x) != self.beats or len(self.y) != self.beats:
            raise ValueError("sample count differs from the valid beats")
        self.flagged = np.asarray(flagged, dtype=bool)
        self.reports = sorted((int(clock), bool(fail), int(seg), int(epoch))
                              for clock, fail, seg, epoch in reports)
        self.cfg = {name: np.array(cfg[name], dtype=np.int64) for name in CFG_FIELDS}
        self.commits = dict(commits or {})
        self.corr = correlate(self.x, self.y, self.geometry.sym_per_clk)
        self.symbols_x = self.x.reshape(-1, 2, 2)
        self.symbols_y = self.y.reshape(-1, 2, 2)
        self.pre_corners = preamble_corners()

    # -------------------------------------------------------------------------
    # Clocks
    # -------------------------------------------------------------------------

    def decision_clock(self, beat):
        """Clock of the decision about input beat, None if never taken."""
        later = beat + self.geometry.depth
        if later >= self.beats:
            return None
        return int(self.beat_clock[later])

    def leave_clock(self, stream, q):
        clock = self.decision_clock(stream.j0 + q)
        return None if clock is None else clock + LEAVE_CLOCKS

    # -------------------------------------------------------------------------
    # Hunt
    # -------------------------------------------------------------------------

    def hunt(self, first_beat):
        """First peak in stream order from input beat first_beat, as (j, a)."""
        spc = self.geometry.sym_per_clk
        last_beat = self.beats - self.geometry.depth - 1
        if first_beat > last_beat:
            return None
        beats = np.arange(first_beat, last_beat + 1)
        n0 = (spc * beats[:, None] + np.arange(spc)[None, :]).ravel()
        threshold = self.cfg["corr_thr"][self.beat_clock[beats + self.geometry.depth]]
        threshold = np.repeat(threshold, spc)
        m = self.corr.m
        peak = (self.corr.passes(n0, threshold) & (m[n0] > m[n0 - 1]) & (m[n0] >= m[n0 + 1]))
        hits = np.flatnonzero(peak)
        if len(hits) == 0:
            return None
        first = int(n0[hits[0]])
        return first // spc, first % spc

    # -------------------------------------------------------------------------
    # Run
    # -------------------------------------------------------------------------

    def run(self):
        geometry = self.geometry
        lines = self.lines
        out = FrmResult(
            lines=lines, valid=np.zeros(lines, dtype=bool),
            tag=np.zeros((lines, len(TAG_FIELDS)), dtype=np.int64),
            pilots=np.zeros((lines, 2, frame.PILOT_SYM), dtype=np.int64),
            hist=np.zeros((lines, 2, 2), dtype=np.int64),
            x=np.zeros((lines, geometry.samples, 2), dtype=np.int64),
            y=np.zeros((lines, geometry.samples, 2), dtype=np.int64),
            sf_start=np.zeros(lines, dtype=bool),
            sync_state=np.full(lines, SYNC_HUNT, dtype=np.int64),
            corr_valid=np.zeros(lines, dtype=bool),
            corr_re=np.zeros(lines, dtype=np.int64), corr_im=np.zeros(lines, dtype=np.int64),
            ev_relock=np.zeros(lines, dtype=bool), ev_missed=np.zeros(lines, dtype=bool),
            ev_lof=np.zeros(lines, dtype=bool), stream_end=np.zeros(lines, dtype=bool),
            cfg=self.cfg, streams=[], beats=[])
        self.out = out
        self.state_changes = []
        self.emitted = 0

        hunt_from = 1
        while True:
            found = self.hunt(hunt_from)
            if found is None:
                break
            j0, offset = found
            stream = Stream(j0=j0, offset=offset, n0=geometry.sym_per_clk * j0 + offset,
                            detect_clock=self.decision_clock(j0))
            out.streams.append(stream)
            self.run_stream(stream)
            self.emit_beats(stream)
            if stream.stop_beat is None:
                break
            hunt_from = j0 + stream.stop_beat + 1

        # sync state by clock
        for clock, state in sorted(self.state_changes):
            out.sync_state[clock:] = state
        return out

    def start_superframe(self, stream, index, state, matched, events=()):
        """Emits the preamble of superframe index of the stream."""
        q = index * self.geometry.sf_beats
        leave = self.leave_clock(stream, q)
        start = leave - 1
        self.emitted += 1
        if self.emitted in self.commits:
            for name, value in self.commits[self.emitted].items():
                self.cfg[name][start + 1:] = value
        n0 = stream.n0 + index * frame.SF_SYM
        corr = (int(self.corr.cr[n0]), int(self.corr.ci[n0]))
        stream.superframes.append(Superframe(number=self.emitted, stream=len(self.out.streams) - 1,
                                             index=index, state=state, matched=matched, n0=n0,
                                             start_clock=start, corr=corr))
        self.out.sf_start[start] = True
        for name in events:
            getattr(self.out, name)[start] = True
        if matched:
            self.out.corr_valid[leave] = True
            self.out.corr_re[leave], self.out.corr_im[leave] = corr
        self.state_changes.append((leave, state))

    def stop(self, stream, q, reason):
        stream.stop_beat = q
        stream.stop_reason = reason
        leave = self.leave_clock(stream, q)
        if leave is not None:
            self.state_changes.append((leave, SYNC_HUNT))
            if leave < self.lines:
                self.out.stream_end[leave] = True

    def run_stream(self, stream):
        geometry = self.geometry
        self.start_superframe(stream, 0, SYNC_VERIFY, True)
        state = SYNC_VERIFY
        verified = 0
        misses = 0
        fails = 0
        effects, late = self.check_units(stream)
        effects = iter(effects)
        effect = next(effects, None)

        index = 1
        while True:
            q = index * geometry.sf_beats
            decision = self.decision_clock(stream.j0 + q)

            # checks that take effect before this preamble, in the state of
            # their own superframe
            stop = None
            while effect is not None and (decision is None or effect[0] < index * SF_UNITS):
                unit, fail, problem = effect
                effect = next(effects, None)
                if stream.superframes[unit // SF_UNITS].state not in (SYNC_LOCK, SYNC_FLYWHEEL):
                    continue
                if problem:
                    raise ValueError(problem)
                if not fail:
                    fails = 0
                    continue
                run = int(self.cfg["lof_pilot_run"][self.unit_leave(stream, unit) - 2])
                if run == 0 or fails + 1 < run:
                    fails += 1
                    continue
                self.out.ev_lof[self.unit_leave(stream, unit) - 1] = True
                self.stop(stream, self.unit_beats(unit + 1)[0], "pilot")
                stop = self.unit_leave(stream, unit) - 2
                break

            # Judge late reports only after the checks, up to the clock of a
            # stop or of this preamble, because the reports of the next
            # stream come after the stop and are not this stream's.
            self.late_reports(stream, late, decision if stop is None else stop)
            if stop is not None or decision is None:
                return

            # expected preamble
            n0 = stream.n0 + index * frame.SF_SYM
            match = bool(self.corr.passes(n0, self.cfg["corr_thr"][decision]))
            if state == SYNC_VERIFY:
                if not match:
                    self.stop(stream, q, "verify")
                    return
                if verified == 0:
                    verified = 1
                    self.start_superframe(stream, index, SYNC_VERIFY, True)
                else:
                    state = SYNC_LOCK
                    misses = 0
                    fails = 0
                    self.start_superframe(stream, index, SYNC_LOCK, True, ("ev_relock",))
            elif match:
                state = SYNC_LOCK
                misses = 0
                self.start_superframe(stream, index, SYNC_LOCK, True)
            elif state == SYNC_LOCK or misses < MISS_LIMIT:
                state = SYNC_FLYWHEEL
                misses += 1
                self.start_superframe(stream, index, SYNC_FLYWHEEL, False, ("ev_missed",))
            else:
                leave = self.leave_clock(stream, q)
                self.out.ev_missed[leave - 1] = True
                self.out.ev_lof[leave - 1] = True
                self.stop(stream, q, "missed")
                return
            index += 1

    # -------------------------------------------------------------------------
    # Pilot checks
    # -------------------------------------------------------------------------

    @staticmethod
    def late_reports(stream, late, end):
        """Raises on a report too late for its unit that comes before clock
        end (every report when end is None) while the stream is in lock or
        flywheel.  In hunt such a report is dropped."""
        while late and (end is None or late[0][0] < end):
            clock, problem = late.pop(0)
            known = [sf for sf in stream.superframes if sf.start_clock <= clock]
            if known and known[-1].state in (SYNC_LOCK, SYNC_FLYWHEEL):
                raise ValueError(problem)

    def unit_beats(self, unit):
        return unit_beats(self.geometry, unit)

    def unit_leave(self, stream, unit):
        """Clock on which the unit's last beat passes the gate, None if never."""
        return self.leave_clock(stream, self.unit_beats(unit)[1])

    def check_units(self, stream):
        """(unit, fail, problem) of every check that reaches the stream, in
        order, and (clock, reason) of every report that comes too late.  A
        report that comes in hunt is dropped.  The check of segment k of epoch
        e takes effect at the last beat of the stream's next unit numbered
        129 e + k + PCHK_UNITS - 1 whose last beat leaves at least PCHK_LEAD
        clocks after the report, which must lie PCHK_UNITS - 1 units after
        that segment.  A report that breaks a rule of orm_frm's assertions
        carries the reason, which stops the model if it meets lock or
        flywheel."""
        span = PCHK_UNITS[self.geometry.sym_per_clk]
        first_epoch = (self.emitted - len(stream.superframes) + 1) % EPOCHS
        origin = (first_epoch * SF_UNITS - 1) % UNIT_WRAP
        effects = []
        late = []
        waiting = []
        for clock, fail, seg, epoch in self.reports:
            if clock < stream.detect_clock:
                continue
            target = (epoch * SF_UNITS + seg + span - 1) % UNIT_WRAP
            unit = (target - origin) % UNIT_WRAP
            while True:
                leave = self.unit_leave(stream, unit)
                if leave is None or leave >= clock + PCHK_LEAD:
                    break
                unit += UNIT_WRAP
            if leave is None:
                break
            checked = unit - span + 1
            if checked < 0 or self.unit_leave(stream, checked) >= clock:
                late.append((clock, f"the report on clock {clock} of segment {seg}, epoch "
                                    f"{epoch} comes after the beat at which it takes effect"))
                continue
            problem = None
            if effects and unit < effects[-1][0]:
                problem = f"the report on clock {clock} takes effect before the one ahead of it"
            waiting = [end for end in waiting if end - 2 > clock] + [leave]
            if len(waiting) > PCHK_DEPTH:
                problem = f"more than {PCHK_DEPTH} pilot checks wait on clock {clock}"
            effects.append((unit, fail, problem))
        return effects, late

    # -------------------------------------------------------------------------
    # Output beats
    # -------------------------------------------------------------------------

    def emit_beats(self, stream):
        geometry = self.geometry
        out = self.out
        spc = geometry.sym_per_clk
        end = self.beats - geometry.depth - stream.j0
        if stream.stop_beat is not None:
            end = min(end, stream.stop_beat)

        # a preamble or segment with any flagged beat is not good on any beat
        span = end + geometry.seg_beats
        flags = self.flagged[stream.j0:stream.j0 + span + 1]
        flagged = flags[:span].copy()
        if stream.offset != 0:
            flagged[:len(flags) - 1] |= flags[1:span + 1]

        good = True
        pilot_table = {}
        sf_beats = geometry.sf_beats
        pre_beats = geometry.pre_beats
        seg_beats = geometry.seg_beats
        for q in range(end):
            clock = self.leave_clock(stream, q)
            superframe = stream.superframes[q // sf_beats]
            position = q % sf_beats
            if geometry.is_boundary(position):
                length = pre_beats if position == 0 else seg_beats
                if q + length > len(flagged):
                    raise ValueError("unit extends past the input")
                good = not np.any(flagged[q:q + length])

            pre = position < pre_beats
            if pre:
                beat = position
                seg = 0
                last = beat == pre_beats - 1
            else:
                seg, beat = divmod(position - pre_beats, seg_beats)
                last = beat == seg_beats - 1
            emit = superframe.state in (SYNC_LOCK, SYNC_FLYWHEEL)
            out.valid[clock] = True
            out.tag[clock] = (int(pre), int(beat == 0), int(last), beat, seg,
                              superframe.number % EPOCHS, int(superframe.matched), int(good),
                              int(emit))
            if not pre:
                if superframe.number not in pilot_table:
                    pilot_table[superframe.number] = self.pilot_corners(superframe.start_clock + 1)
                corners = pilot_table[superframe.number]
                out.pilots[clock] = corners[:, seg, :]
                if seg == 0:
                    out.hist[clock] = self.pre_corners[:, frame.PRE_SYM - 2:]
                else:
                    out.hist[clock] = corners[:, seg - 1, 1:]
            first_symbol = stream.n0 + spc * q
            out.x[clock] = self.symbols_x[first_symbol:first_symbol + spc].reshape(-1, 2)
            out.y[clock] = self.symbols_y[first_symbol:first_symbol + spc].reshape(-1, 2)
            out.beats.append((len(out.streams) - 1, q, clock))

    def pilot_corners(self, clock):
        cfg = {name: int(self.cfg[name][clock]) for name in CFG_FIELDS}
        return np.stack([prbs_corners(cfg["prbs_len"], cfg["prbs_taps"], cfg[seed])
                         for seed in ("prbs_seed_x", "prbs_seed_y")])


def unit_beats(geometry, unit):
    """First and last output beat of a unit of a stream, the detected
    preamble being unit 0."""
    superframe, rest = divmod(unit, SF_UNITS)
    first = superframe * geometry.sf_beats
    if rest == 0:
        return first, first + geometry.pre_beats - 1
    first += geometry.pre_beats + (rest - 1) * geometry.seg_beats
    return first, first + geometry.seg_beats - 1


def run(geometry, valid, x, y, flagged, reports, cfg, commits=None):
    return Framer(geometry, valid, x, y, flagged, reports, cfg, commits).run()
