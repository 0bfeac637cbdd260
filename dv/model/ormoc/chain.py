# =============================================================================
# chain.py : whole-chain model from input beats to output packets
# =============================================================================
"""Transaction-level model of orm_top, composed of the unit models.

The chain runs from one reset: input beats by clock, the committed
configuration of every superframe, and out come the AXI4-Stream packets of
every emitted segment.  The fine frequency loop feeds the drifts of orm_cpr
back into orm_cfo, and a failed acquisition asks orm_cfo for a new coarse
estimate, so the units are run again until these inputs stop changing.
The detector's decisions go back to orm_tap as well.  The window model
(window.py) finds these inputs a window of beats at a time,
and one pass over the whole chain then confirms them. The pilot checks of
orm_cpr go back to orm_frm, whose loss of frame changes the streams, and the
whole chain runs again until the framer agrees with them.

The input has no clean end in a test: orm_frm holds its last beats and the
stream goes on.  The model therefore cuts the last stream at a unit
boundary and reports only the segments that the cut cannot reach (a
segment's smoothing window and ring delay end before it).  Segments after
them are left out of the expected output.
"""

import sys
from dataclasses import dataclass, replace

import numpy as np

from . import bcjr
from . import cfo
from . import cpr
from . import csr
from . import frame
from . import frm
from . import inp
from . import llr
from . import meq
from . import mon
from . import tap
from . import tgt
from . import window

# =============================================================================
# Constants
# =============================================================================

NUM_DIM     = 4
ROUNDS_MAX  = 200
TAIL_CLOCKS = 16
PILOT_ROUNDS = 8

# CTRL.retrain reaches orm_tap on the clock after its write completes. Link C
# runs CFO_LAT clocks behind the framer's clocks, which leave out the fixed
# latency of orm_in, so a request is placed that much earlier among them.
CFO_LAT        = 7
RETRAIN_PULSE  = 1
RETRAIN_MARGIN = {2: 12, 8: 4}

# Decisions of a segment end this many clocks after its report: the report
# comes RPT_LAT clocks after the segment's last link E beat, and the
# detector's first beat BCJR_LAT clocks after it.
RPT_LAT  = 4
BCJR_LAT = 110

# Committed set after reset, by orm_cfg_t field, from the register map
RESET_CFG = csr.reset_config()

IN_FIELDS = ("pwr_window_log2", "los_thr", "los_hyst", "blank_thr", "blank_run")


def reset_cfg():
    return dict(RESET_CFG)


def retrain_clock(line):
    """Framer clock of a CTRL.retrain pulse whose write completes on input
    clock line, on the scale of the segment reports."""
    return line + RETRAIN_PULSE - CFO_LAT - inp.IN_LATENCY


# =============================================================================
# Unit settings of a committed set
# =============================================================================

def tgt_config(cfg):
    return tgt.TgtConfig(
        ls_mode=int(cfg["tgt_ls_mode"]), three_tap=int(cfg["tgt_three_tap"]),
        h=tuple(tuple(int(v) for v in row) for row in cfg["tgt_h"]),
        nvar=tuple(int(v) for v in cfg["tgt_nvar"]), bm_gain=int(cfg["bm_gain"]),
        train_three_tap=int(cfg["train_three_tap"]),
        train_h=tuple(int(v) for v in cfg["train_h"]))


def decision_lead(sym_per_clk):
    """Clocks from a segment's report to the end of its decisions."""
    return BCJR_LAT - RPT_LAT + frame.SEG_SYM // sym_per_clk - 1


def report_item(unit, report, stream, clock):
    """tap.Report of one orm_cpr report, with the phases of the data
    positions from the segment's own link E phases."""
    seg, epoch, good, slip, _, mse, phase94, phase95 = report
    data_phases = None
    if unit is not None and len(unit.phases) >= frame.SEG_SYM:
        data_phases = tuple(int(unit.phases[m]) for m in tap.DD_POS)
    return tap.Report(stream, cfo.segment_id(epoch, seg), int(good), int(mse),
                      (int(phase94), int(phase95)), clock, slip=int(slip),
                      data_phases=data_phases)


def detect_units(units):
    """Symbol metrics (units, 4, 96, 4) of whole segments on link E, each
    given as (unit, rows), with the unit's own target set."""
    samples = np.zeros((len(units), NUM_DIM, frame.SEG_SYM), dtype=np.int64)
    hist = np.zeros((len(units), NUM_DIM, 2), dtype=np.int64)
    pilots = np.zeros((len(units), NUM_DIM, 3), dtype=np.int64)
    taps = np.zeros((len(units), NUM_DIM, 3), dtype=np.int64)
    scale = np.zeros((len(units), NUM_DIM), dtype=np.int64)
    three = np.zeros((len(units), NUM_DIM), dtype=bool)
    for index, (unit, rows) in enumerate(units):
        x = np.concatenate([row[2] for row in rows])
        y = np.concatenate([row[3] for row in rows])
        samples[index] = np.stack([x[:, 0], x[:, 1], y[:, 0], y[:, 1]])
        for dim in range(NUM_DIM):
            pol = dim // 2
            hist[index, dim] = bcjr.corner_levels(np.array(unit.tag.hist[pol]), dim)
            pilots[index, dim] = bcjr.corner_levels(np.array(unit.tag.pilots[pol]), dim)
        taps[index] = np.array(unit.targets.h)
        scale[index] = np.array(unit.targets.scale)
        three[index] = bool(unit.targets.three_tap)
    if not units:
        return np.zeros((0, NUM_DIM, frame.SEG_SYM, 4), dtype=np.int64)
    result = bcjr.detect(samples.reshape(-1, frame.SEG_SYM), hist.reshape(-1, 2),
                         pilots.reshape(-1, 3), taps.reshape(-1, 3), scale.reshape(-1),
                         three.reshape(-1), spreads=False)
    return result.symbol_metrics.reshape(len(units), NUM_DIM, frame.SEG_SYM, 4)


def decisions_of(unit_rows, spc, position_of, clock_of):
    """tap.Decisions of every segment on link E.  position_of(unit) gives
    (stream, first link B beat) of a unit and clock_of that its report
    clock.  A segment whose beats are not all there or not all good gives
    no levels."""
    seg_beats = frame.SEG_SYM // spc
    whole = [(unit, rows) for unit, rows in unit_rows
             if not unit.pre and len(rows) == seg_beats]
    metrics = detect_units([(unit, rows) for unit, rows in whole
                            if all(row[1][7] for row in rows)])
    levels = iter(bcjr.decisions(metrics))
    result = []
    for unit, rows in whole:
        good = all(row[1][7] for row in rows)
        stream, b = position_of(unit)
        clock = clock_of(stream, b) + decision_lead(spc)
        result.append(tap.Decisions(stream, cfo.segment_id(unit.epoch, unit.seg), clock,
                                    next(levels) if good else None, clock - seg_beats + 1))
    return result


def decision_keys(items):
    return [(d.stream, d.seg_id, d.clock, None if d.levels is None else d.levels.tobytes())
            for d in items]


def target_set(cfg):
    """Link F set of one committed configuration."""
    return tgt.target_set(tgt_config(cfg))


def cpr_settings(cfg):
    return cpr.settings_of(cfg)


def tap_cfg(cfg):
    return {"mu_acq_log2": cfg["mu_acq_log2"], "acq_max_pass": cfg["acq_max_pass"],
            "acq_mse_thr": cfg["acq_mse_thr"], "train_three_tap": cfg["train_three_tap"],
            "train_h0": cfg["train_h"][0], "train_h1": cfg["train_h"][1],
            "train_h2": cfg["train_h"][2], "mu_trk_log2": cfg["mu_trk_log2"],
            "leak_log2": cfg["leak_log2"], "div_mse_thr": cfg["div_mse_thr"],
            "div_run": cfg["div_run"], "tgt_ls_mode": cfg["tgt_ls_mode"],
            "tgt_three_tap": cfg["tgt_three_tap"],
            **{f"tgt_h{d}{k}": cfg["tgt_h"][d][k] for d in range(NUM_DIM) for k in range(3)},
            "dd_en": cfg["dd_en"], "mu_dd_log2": cfg["mu_dd_log2"]}


# =============================================================================
# Results
# =============================================================================

@dataclass
class Packet:
    """One expected AXI4-Stream packet."""

    stream: int
    superframe: int      # superframes emitted since reset, the first is 1
    seg: int
    epoch: int
    tuser: int
    beats: list          # (tdata, tkeep, tlast)
    first_input: int     # input clock of the beat holding data symbol 0
    last_input: int      # input clock of the beat holding data symbol 92
    good: int


@dataclass
class ChainResult:
    packets: list
    frm: object
    cfo: object
    tap: object
    meq: object
    cpr: object
    model: object = None
    rounds: int = 0          # whole passes of the loops, the last one confirming
    window_rounds: int = 0   # passes of the windows that found the feedback
    pilot_fail_run: int = 0  # longest run of failed pilot checks of valid segments
    snapshots: list = None   # monitor snapshots of the closes the cut leaves whole


# =============================================================================
# Model
# =============================================================================

class Chain:
    """orm_top from one reset.

    valid     bool by input clock (the first clock after reset is 0)
    x, y      samples of the valid beats, (beats, 2 * SYM_PER_CLK, 2)
    cfg       committed set in force from reset (after any commit taken
              while the chain was empty)
    commits   {superframe number: cfg} for commits taken at a superframe start
    retrain   input clocks on which a CTRL.retrain write completes
    """

    def __init__(self, sym_per_clk, valid, x, y, cfg, commits=None, retrain=()):
        self.spc = sym_per_clk
        self.g_frm = frm.Geometry(sym_per_clk)
        self.g = cfo.Geometry(sym_per_clk)
        # idle clocks after the stimulus, where the framer's last beats leave
        self.valid = np.concatenate([np.asarray(valid, dtype=bool),
                                     np.zeros(TAIL_CLOCKS, dtype=bool)])
        self.x = np.asarray(x, dtype=np.int64)
        self.y = np.asarray(y, dtype=np.int64)
        self.cfg0 = dict(cfg)
        self.commits = dict(commits or {})
        self.retrain = list(retrain)
        self.pilot_checks = []

    # -------------------------------------------------------------------------
    # Configuration by superframe
    # -------------------------------------------------------------------------

    def cfg_of(self, number):
        """Committed set of superframe number (1 is the first after reset)."""
        current = self.cfg0
        for start in sorted(self.commits):
            if start <= number:
                current = self.commits[start]
        return current

    # -------------------------------------------------------------------------
    # Front end
    # -------------------------------------------------------------------------

    def front_end(self):
        beats = len(self.x)
        in_cfg = {name: np.full(beats, int(self.cfg0[name]), dtype=np.int64)
                  for name in IN_FIELDS}
        self.inp = inp.run(self.x, self.y, in_cfg)
        if any(name in commit and commit[name] != self.cfg0[name]
               for commit in self.commits.values() for name in IN_FIELDS):
            raise ValueError("orm_in fields are changed only while the chain is empty")
        flagged = self.inp.los | self.inp.blank

        # orm_in holds its last HOLD_BEATS beats, which never reach the framer
        framed = max(beats - inp.HOLD_BEATS, 0)
        clocks = len(self.valid)
        frm_cfg = {name: np.full(clocks, int(self.cfg0[name]), dtype=np.int64)
                   for name in frm.CFG_FIELDS}
        frm_commits = {number: {name: int(cfg[name]) for name in frm.CFG_FIELDS}
                       for number, cfg in self.commits.items()}
        frm_valid = inp.leave_pattern(self.valid)
        self.frm_inputs = (self.g_frm, frm_valid, self.x[:framed], self.y[:framed],
                           flagged[:framed], frm_cfg, frm_commits)
        self.frm = frm.run(self.g_frm, frm_valid, self.x[:framed], self.y[:framed],
                           flagged[:framed], self.pilot_checks, frm_cfg, frm_commits)

        # link B beats grouped by stream
        by_stream = {}
        for stream, q, clock in self.frm.beats:
            by_stream.setdefault(stream, []).append((q, clock))
        self.link_b = []
        self.b_clocks = []
        self.b_superframe = []
        for number in range(len(self.frm.streams)):
            items = by_stream.get(number, [])
            clocks_b = np.array([clock for _, clock in items], dtype=np.int64)
            record = self.frm
            self.link_b.append(cfo.Beats(
                tags=record.tag[clocks_b].copy(), pilots=record.pilots[clocks_b].copy(),
                hist=record.hist[clocks_b].copy(), x=record.x[clocks_b].copy(),
                y=record.y[clocks_b].copy()))
            self.b_clocks.append(clocks_b)
            q = np.array([q for q, _ in items], dtype=np.int64)
            sf_index = q // self.g.sf_beats
            numbers = np.array([s.number for s in self.frm.streams[number].superframes])
            self.b_superframe.append(numbers[sf_index] if len(q) else q)

    # -------------------------------------------------------------------------
    # Loops
    # -------------------------------------------------------------------------

    def cut_streams(self):
        """Cut the last stream at a unit boundary so that every segment kept
        in the cut-free part sees the same chain as in the simulation."""
        g = self.g
        self.cut = []
        for number, beats in enumerate(self.link_b):
            count = len(beats)
            last = number == len(self.link_b) - 1
            stopped = self.frm.streams[number].stop_beat is not None
            if not last or stopped:
                self.cut.append(count)
                continue

            # orm_meq holds the newest beat and orm_cpr reads a unit's last
            # beat DELAY writes later, so stop a segment short of both
            limit = count - 1 - g.seg_beats
            first = np.flatnonzero(beats.field("first")[:limit + 1] == 1)
            self.cut.append(int(first[-1]) if len(first) else 0)

    def stream_cfg(self, number, beats):
        # one configuration a superframe, spread over its beats
        numbers = np.asarray(self.b_superframe[number][:len(beats)], dtype=np.int64)
        unique, inverse = np.unique(numbers, return_inverse=True)
        configs = [self.cfg_of(int(n)) for n in unique]
        kp_ki = np.array([[cfg["cfo_kp"], cfg["cfo_ki"]] for cfg in configs],
                         dtype=np.int64).reshape(-1, 2)[inverse].reshape(-1, 2)
        fields = [tap_cfg(cfg) for cfg in configs]
        tap_fields = {name: np.array([entry[name] for entry in fields],
                                     dtype=np.int64)[inverse].reshape(-1)
                      for name in tap.CFG_FIELDS}
        return kp_ki, tap_fields

    def run_loops(self):
        g = self.g
        streams_b = []
        kp_ki = []
        tap_fields = []
        for number, beats in enumerate(self.link_b):
            end = self.cut[number]
            part = cfo.Beats(beats.tags[:end], beats.pilots[:end], beats.hist[:end],
                             beats.x[:end], beats.y[:end])
            streams_b.append(part)
            kk, tf = self.stream_cfg(number, part)
            kp_ki.append(kk)
            tap_fields.append(tf)

        clocks = [self.b_clocks[number][:self.cut[number]] for number in range(len(self.cut))]
        retrains = self.retrain_requests()

        # Feedback found window by window, which one round must confirm.  A
        # window model that fails leaves the rounds to start from nothing.
        drifts = []
        requests = set()
        reports = []
        decisions = []
        self.window_rounds = 0
        try:
            windows = window.Windows(self, streams_b, kp_ki, tap_fields, clocks, retrains)
            drifts, requests, reports, banks, line_targets, decisions = windows.run()
            self.window_rounds = windows.rounds
            self.ls_banks = banks
            self.trk_lines = (line_targets, windows.line_units)
        except (ValueError, AssertionError, KeyError, IndexError) as error:
            print(f"chain: the window model stopped ({error}), so every round runs over "
                  "the whole stream", file=sys.stderr)
            drifts, requests, reports, decisions = [], set(), [], []
            self.ls_banks = None
            self.trk_lines = None
        for rounds in range(1, ROUNDS_MAX + 1):
            cfo_out = cfo.run(g, streams_b, kp_ki, sorted(requests), drifts)
            coarse = [tap.Coarse(stream, beat, df, epoch)
                      for df, epoch, stream, beat in cfo_out.coarse]
            tap_out = tap.run(g, cfo_out.streams, tap_fields, coarse, reports, retrains, clocks,
                              trk=self.track_targets(), decisions=decisions)
            swaps = self.swaps_of(tap_out, cfo_out.streams)
            meq_out = meq.run(g, cfo_out.streams, swaps)
            lines, line_units = self.link_d_lines(meq_out.streams)
            cpr_out = self.run_cpr(lines, line_units, meq_out)
            self.trk_lines = (lines, line_units)
            new_drifts = self.drifts_of(cpr_out, lines, line_units)
            new_requests = set(tap_out.coarse_req)
            new_reports = self.reports_of(cpr_out, line_units)
            new_decisions = self.decisions_of(cpr_out, line_units)
            if (new_drifts == drifts and new_requests == requests and new_reports == reports
                    and decision_keys(new_decisions) == decision_keys(decisions)
                    and self.ls_settled):
                break
            drifts = new_drifts
            requests = new_requests
            reports = new_reports
            decisions = new_decisions
        else:
            raise RuntimeError("the frequency loop did not settle")
        self.rounds = rounds
        self.check_tracking(tap_out, cpr_out, line_units, reports, retrains)
        self.tap_reports = reports
        self.tap_decisions = decisions
        self.cfo_out = cfo_out
        self.tap_out = tap_out
        self.meq_out = meq_out
        self.lines = lines
        self.line_units = line_units
        self.cpr_out = cpr_out

    def track_targets(self):
        """i_trk_bank of orm_tap: the monic link F set of an epoch bit at a
        framer clock, from the link D lines of the round before.  The sets
        of one epoch bit change two superframes apart, far from the reports
        that read them, so the clock is taken at the beat without latency.
        The first round takes the committed sets."""
        if getattr(self, "trk_lines", None) is None:
            return None
        lines, line_units = self.trk_lines
        line_of = {}
        for number, unit in enumerate(line_units):
            if unit is not None:
                line_of.setdefault(unit[0], []).append(number)
        cache = {}

        def trk(stream, epoch, clock):
            numbers = line_of.get(stream)
            if not numbers:
                return tap.cfg_track_target(tap_cfg(self.cfg0))
            clocks = self.b_clocks[stream][:len(numbers)]
            b = max(0, int(np.searchsorted(clocks, clock, side="right")) - 1)
            bank = lines[numbers[b]].targets[epoch & 1]
            if id(bank) not in cache:
                three, rows = tgt.track_target(bank)
                cache[id(bank)] = (bank, tap.TrackTarget(three, rows))
            return cache[id(bank)][1]
        return trk

    def reports_of(self, cpr_out, line_units):
        """orm_cpr segment reports on the framer's clocks of their stream."""
        result = []
        for (unit, line), report in zip(self.report_owners(cpr_out), cpr_out.reports):
            if unit is not None:
                stream, b = line_units[unit.lines[0]]
            else:
                # an orphan reports at the segment's last beat
                stream, b = line_units[line]
                b -= self.g.seg_beats - 1
            clock = int(self.b_clocks[stream][b]) + tap.RPT_CLOCKS[self.spc]
            result.append(report_item(unit, report, stream, clock))
        return result

    def decisions_of(self, cpr_out, line_units):
        """orm_bcjr decisions on the framer's clocks of their stream."""
        return decisions_of(self.unit_rows(cpr_out), self.spc,
                            lambda unit: line_units[unit.lines[0]],
                            lambda stream, b: int(self.b_clocks[stream][b])
                            + tap.RPT_CLOCKS[self.spc])

    @staticmethod
    def report_owners(cpr_out):
        """(unit or None, link D line of an orphan's last beat) of every
        report.  Without the owner lists of orm_cpr's model every
        non-preamble unit has exactly one report."""
        units = getattr(cpr_out, "report_units", None)
        if units is None:
            return [(unit, None) for unit in cpr_out.units if not unit.pre]
        return list(zip(units, cpr_out.report_lines))

    @staticmethod
    def unit_rows(cpr_out):
        """(unit, link E rows) of every unit in order.  The rows of an orphan
        tail go with the unit that holds the first beat of its segment."""
        owners = getattr(cpr_out, "beat_units", None)
        if owners is None:
            beat_iter = iter(cpr_out.beats)
            return [(unit, [next(beat_iter) for _ in range(len(unit.writes))])
                    for unit in cpr_out.units]
        result = []
        for row, unit in zip(cpr_out.beats, owners):
            first = row[1][1]
            if unit is not None and (not result or result[-1][0] is not unit):
                result.append((unit, [row]))
            elif result and not first:
                result[-1][1].append(row)
        return result

    def retrain_requests(self):
        """CTRL.retrain pulses on the framer's clocks of the stream they meet."""
        requests = []
        for line in self.retrain:
            clock = retrain_clock(line)
            for number, clocks in enumerate(self.b_clocks):
                if len(clocks) and clocks[0] <= clock <= clocks[-1]:
                    requests.append(tap.RetrainRequest(number, clock))
        return requests

    def held_reports(self):
        """Indices of the reports that o_pilot_hold keeps from orm_frm: the
        TRK_D - 1 reports of a stream after each retrain outcome."""
        held = set()
        reports = self.tap_reports
        for update in self.tap_out.updates:
            if update.outcome != tap.OUT_RETRAIN:
                continue
            index = next(n for n, r in enumerate(reports)
                         if r.stream == update.stream and r.clock == update.clock)
            later = [n for n in range(index + 1, len(reports))
                     if reports[n].stream == update.stream]
            held.update(later[:tap.TRK_D[self.spc] - 1])
        return held

    def check_tracking(self, tap_out, cpr_out, line_units, reports, retrains):
        """Every update used the link E symbols that orm_cpr emits, and no
        CTRL.retrain pulse lies so close to a report that its order is open."""
        segment_rows = {}
        for unit, rows in self.unit_rows(cpr_out):
            if not unit.pre and rows:
                segment_rows[line_units[unit.lines[0]]] = rows
        positions = np.asarray(tap.DD_POS)
        for update in tap_out.updates:
            if update.outcome != tap.OUT_UPDATE:
                continue
            rows = segment_rows.get((update.stream, update.beat))
            if rows is None:
                continue
            seen = np.stack([rows[-1][2][-2:], rows[-1][3][-2:]])
            if not np.array_equal(seen, update.rotated):
                raise AssertionError("a tracking update used symbols other than link E's")
            if update.data:
                x = np.concatenate([row[2] for row in rows])
                y = np.concatenate([row[3] for row in rows])
                chosen = positions[:update.data_rotated.shape[1]]
                seen = np.stack([x[chosen], y[chosen]])
                if not np.array_equal(seen, update.data_rotated):
                    raise AssertionError("a data error used symbols other than link E's")
        if tap_out.stray_coarse:
            raise AssertionError("a coarse estimate reached orm_tap outside WAIT")
        margin = RETRAIN_MARGIN[self.spc]
        for request in retrains:
            near = [r for r in reports if r.stream == request.stream
                    and abs(r.clock - request.clock) < margin]
            if near:
                raise ValueError("a CTRL.retrain pulse lies within "
                                 f"{margin} clocks of a segment report")

    def swaps_of(self, tap_out, streams_c):
        """orm_tap requests as orm_meq sees them: each one is written after
        the previous swap and after the preamble of its own superframe, which
        is where the acquisition that made it started."""
        swaps = []
        previous = None
        preambles = {}
        for record in tap_out.swaps:
            firsts = streams_c[record.stream].field("first")
            pres = streams_c[record.stream].field("pre")
            if record.beat < 0:
                starts = np.flatnonzero((firsts[:record.beat] == 1) & (pres[:record.beat] == 1))
            else:
                if record.stream not in preambles:
                    preambles[record.stream] = np.flatnonzero((firsts == 1) & (pres == 1))
                starts = preambles[record.stream]
                starts = starts[:np.searchsorted(starts, record.beat)]
            at = int(starts[-1]) + 1 if len(starts) else 0
            if previous is not None and previous.stream == record.stream:
                at = max(at, previous.beat + 1)
            swaps.append(meq.Swap(record.stream, at, record.seg_id, record.good, record.taps))
            previous = record
        return swaps

    # -------------------------------------------------------------------------
    # Link D lines and drifts
    # -------------------------------------------------------------------------

    def link_d_lines(self, streams_d):
        """One line a beat, idle runs longer than IDLE_END inside a stream,
        idle runs between streams as the framer leaves them, and a drain at
        the end.  Shorter idle runs change only latency and are left out.
        The longer ones keep their length, which times the drain exactly."""
        lines = []
        line_units = []
        drain = cpr.long_gap_min(self.spc) + 8
        for number, beats in enumerate(streams_d):
            if number > 0:
                gap = self.stream_gap(number)
                self.idle_lines(lines, number - 1, gap)
                line_units.extend([None] * gap)
            tags, settings, targets = self.stream_tags(number, beats)
            rows = list(map(cpr.Line, [1] * len(beats), tags, list(beats.x), list(beats.y),
                            settings, targets))
            start = 0
            for b, idle in self.long_idles(number, len(beats)):
                lines.extend(rows[start:b])
                line_units.extend((number, k) for k in range(start, b))
                lines.extend([replace(rows[b - 1], valid=0)] * idle)
                line_units.extend([None] * idle)
                start = b
            lines.extend(rows[start:])
            line_units.extend((number, k) for k in range(start, len(beats)))
        if streams_d:
            self.idle_lines(lines, len(streams_d) - 1, drain)
        else:
            lines.extend([self.idle_line(lines)] * drain)
        line_units.extend([None] * drain)
        return lines, line_units

    def long_idles(self, number, count):
        """(beat, idle clocks before it on link D) of every idle run longer
        than IDLE_END inside a stream.  orm_meq holds a beat until the next
        one has entered, so a gap after framer beat b + 1 idles link D
        before beat b."""
        clocks = self.b_clocks[number][:count + 1]
        idle = np.diff(clocks) - 1
        where = np.flatnonzero(idle[1:] > cpr.IDLE_END) + 1
        return [(int(b), int(idle[b])) for b in where if b < count]

    def idle_lines(self, lines, number, count):
        """Idle lines after stream number.  orm_meq passes the framer's end
        mark of a stopped stream on the line after its last beat."""
        idle = self.idle_line(lines)
        if self.frm.streams[number].stop_beat is not None:
            lines.append(replace(idle, end=1))
            count -= 1
        lines.extend([idle] * count)

    def stream_tags(self, number, beats):
        """Tags, settings and link F banks of a stream's link D beats.  Only
        the samples change from one round to the next, so these are kept."""
        cache = getattr(self, "tag_cache", {})
        self.tag_cache = cache
        key = (beats.tags.tobytes(), beats.pilots.tobytes(), beats.hist.tobytes())
        if number in cache and cache[number][0] == key:
            return cache[number][1]

        if number == 0 or number - 1 not in cache:
            initial = target_set(self.cfg0)
            banks = [initial, initial]
        else:
            banks = list(cache[number - 1][2])
        # tags of beats unchanged since the last round are kept
        tag_rows = getattr(self, "tag_rows", {})
        self.tag_rows = tag_rows
        previous = tag_rows.get(number)
        if previous is not None and len(previous[0]) == len(beats):
            kept = ((previous[0] == beats.tags).all(axis=1)
                    & (previous[1] == beats.pilots).all(axis=(1, 2))
                    & (previous[2] == beats.hist).all(axis=(1, 2))).tolist()
            kept_tags = previous[3]
        else:
            kept = [False] * len(beats)
            kept_tags = None
        rows = beats.tags.tolist()
        pilot_rows = beats.pilots.tolist()
        hist_rows = beats.hist.tolist()

        per_superframe = {}
        tags = []
        settings = []
        targets = []
        superframes = self.b_superframe[number].tolist()
        for b in range(len(beats)):
            superframe = superframes[b]
            if superframe not in per_superframe:
                cfg = self.cfg_of(superframe)
                per_superframe[superframe] = (cpr_settings(cfg), target_set(cfg))
            unit_settings, unit_targets = per_superframe[superframe]
            row = rows[b]
            if row[0] and row[1]:
                banks[row[5] & 1] = unit_targets
            if kept[b]:
                tags.append(kept_tags[b])
            else:
                tags.append(cpr.Tag(*row, pilots=tuple(map(tuple, pilot_rows[b])),
                                    hist=tuple(map(tuple, hist_rows[b]))))
            settings.append(unit_settings)
            targets.append((banks[0], banks[1]))
        cache[number] = (key, (tags, settings, targets), tuple(banks))
        tag_rows[number] = (beats.tags.copy(), beats.pilots.copy(), beats.hist.copy(), tags)
        return tags, settings, targets

    def run_cpr(self, lines, line_units, meq_out):
        """orm_cpr with link F as orm_tgt drives it.  In least-squares mode a
        fit changes the sets two superframes later, so the loop goes on until
        the sets of one round are those that the round ran with."""
        self.ls_settled = True
        if not any(cfg["tgt_ls_mode"] for cfg in [self.cfg0, *self.commits.values()]):
            return cpr.run(lines, self.spc, exact_drain=True)
        guess = getattr(self, "ls_banks", None)
        if guess is not None and len(guess) == len(lines):
            for number, banks in enumerate(guess):
                if lines[number].targets != banks:
                    lines[number] = replace(lines[number], targets=banks)
        cpr_out = cpr.run(lines, self.spc, exact_drain=True)
        banks, self.tgt_model = self.tgt_banks(lines, line_units, cpr_out, meq_out)
        self.ls_settled = banks == guess
        self.ls_banks = banks
        return cpr_out

    def tgt_banks(self, lines, line_units, cpr_out, meq_out):
        """Link F on every link D line from the loads of link D, the fits of
        the link E beats that orm_cpr gave and the quality state of orm_meq,
        whose rising edges are the acquisitions."""
        model = tgt.LeastSquares(tgt_config(self.cfg0), self.spc)
        link_e = {}
        tags = getattr(self, "link_e_tags", {})
        self.link_e_tags = tags
        for trigger, fields, x, y in cpr_out.beats:
            key = tuple(fields)
            if key not in tags:
                tags[key] = tgt.tag_from_fields(fields)
            link_e[trigger[-1] + cpr.OUT_LAT] = (tags[key], x, y)
        current = list(model.banks)
        banks = []
        configs = {}
        for number, line in enumerate(lines):
            if number in link_e:
                model.link_e(number, *link_e[number])
            if line.valid:
                stream, b = line_units[number]
                superframe = int(self.b_superframe[stream][b])
                if superframe not in configs:
                    configs[superframe] = tgt_config(self.cfg_of(superframe))
                load = model.link_d(number, line.tag, configs[superframe])
                if load is not None:
                    current[load.bank] = load.target
                model.acq_good(number, int(meq_out.quality[stream][b]))
            banks.append(tuple(current))
        return banks, model

    def stream_gap(self, number):
        """Idle link D lines between two streams, from the framer's clocks.
        A new run can start while orm_cpr still drains the stopped stream,
        and the run's loads in orm_tgt can then race the solve of a fit, so
        the gap is never stretched."""
        previous = self.b_clocks[number - 1]
        end = previous[self.cut[number - 1] - 1] if self.cut[number - 1] else previous[-1]
        start = self.b_clocks[number][0]
        return max(int(start - end - 1), 1)

    @staticmethod
    def idle_line(lines):
        last = lines[-1]
        return replace(last, valid=0)

    def drifts_of(self, cpr_out, lines, line_units):
        """orm_cfo drifts from the orm_cpr drift list."""
        delay = cpr.delay(self.spc)
        real = np.flatnonzero([bool(line.valid) for line in lines])
        drifts = []
        for trigger, seg, epoch, good, value in cpr_out.drifts:
            # the first beat of the drift's segment was written DELAY real
            # beats before its trigger
            before = int(np.searchsorted(real, trigger))
            if before >= delay:
                first = int(real[before - delay])
            else:
                first = trigger
                count = 0
                while count < delay:
                    first -= 1
                    if lines[first].valid:
                        count += 1
            stream, b = line_units[first]
            superframe = self.b_superframe[stream][b]
            index = self.superframe_index(stream, superframe)
            drifts.append(cfo.Drift(stream, index * frame.SEG_PER_SF + seg, int(value),
                                    int(good)))
        return drifts

    def superframe_index(self, stream, number):
        for superframe in self.frm.streams[stream].superframes:
            if superframe.number == number:
                return superframe.index
        raise KeyError(number)

    # -------------------------------------------------------------------------
    # Detection and output
    # -------------------------------------------------------------------------

    def output(self):
        spc = self.spc

        # segments of link E in order, with their stream and first beat
        segments = []
        for unit, rows in self.unit_rows(self.cpr_out):
            if unit.pre:
                continue
            first_line = unit.lines[0]
            stream, b = self.line_units[first_line]
            # left out when the model's cut of the last stream reaches the
            # segment, but not when a drain inside the stream flushed it
            cut_stream = (stream == len(self.link_b) - 1
                          and self.frm.streams[stream].stop_beat is None)
            near_cut = b >= self.cut[stream] - cpr.delay(spc)
            if unit.flushed and cut_stream and near_cut:
                continue
            segments.append((unit, rows, stream, b))

        if not segments:
            return []
        metrics = detect_units([(unit, rows) for unit, rows, _, _ in segments])
        samples = np.zeros((len(segments), NUM_DIM, frame.SEG_SYM), dtype=np.int64)
        for index, (_, rows, _, _) in enumerate(segments):
            x = np.concatenate([row[2] for row in rows])
            y = np.concatenate([row[3] for row in rows])
            samples[index] = np.stack([x[:, 0], x[:, 1], y[:, 0], y[:, 1]])

        packets = []
        self.packet_samples = []   # detector input of each packet
        for index, (unit, rows, stream, b) in enumerate(segments):
            tag = rows[0][1]
            emit = tag[8]
            if not emit:
                continue
            self.packet_samples.append(samples[index])
            superframe = int(self.b_superframe[stream][b])
            scale_k = int(self.cfg_of(superframe)["llr_scale"])
            llrs = llr.symbol_llrs(metrics[index], scale_k)
            out_beats = llr.segment_beats(llrs, spc)
            good = int(tag[7])
            packets.append(Packet(
                stream=stream, superframe=superframe, seg=int(tag[4]), epoch=int(tag[5]),
                tuser=llr.tuser(int(tag[4]), good, False), beats=out_beats,
                first_input=self.input_clock(stream, b, 0),
                last_input=self.input_clock(stream, b, frame.DATA_SYM - 1), good=good))
        return packets

    def input_clock(self, stream, b, symbol):
        """Input clock of the valid beat that carries the given symbol of the
        segment whose first link B beat is b."""
        if not hasattr(self, "beat_q"):
            self.beat_q = {}
            for s, q, _ in self.frm.beats:
                self.beat_q.setdefault(s, []).append(q)
            self.valid_clocks = np.flatnonzero(self.valid)
        q = self.beat_q[stream][b]
        n = self.frm.streams[stream].n0 + self.spc * q + symbol
        return int(self.valid_clocks[n // self.spc])

    def framer_checks(self):
        """Pilot checks as orm_frm takes them: one (clock, fail) for every
        report of a valid segment that o_pilot_hold lets through."""
        held = self.held_reports()
        valid = getattr(self.cpr_out, "pilot_valid", None)
        checks = []
        for index, (report, row) in enumerate(zip(self.tap_reports, self.cpr_out.reports)):
            check = valid[index] if valid is not None else row[2]
            if check and index not in held:
                checks.append((report.clock, bool(row[4]), int(row[0]), int(row[1])))
        return checks

    def framer_agrees(self, checks):
        """orm_frm given these checks emits what the loops ran on."""
        g_frm, valid, x, y, flagged, frm_cfg, frm_commits = self.frm_inputs
        again = frm.run(g_frm, valid, x, y, flagged, checks, frm_cfg, frm_commits)
        return (again.beats == self.frm.beats and again.beat_records() == self.frm.beat_records()
                and np.array_equal(again.ev_lof, self.frm.ev_lof))

    def clear_caches(self):
        for name in ("tag_cache", "tag_rows", "ls_banks", "beat_q", "valid_clocks", "trk_lines"):
            if hasattr(self, name):
                delattr(self, name)

    def run(self):
        # The pilot checks of orm_cpr can end the framer's stream, which
        # changes every unit after it, so the chain runs again with the
        # checks of the last run until the framer agrees with them.
        for _ in range(PILOT_ROUNDS):
            self.clear_caches()
            self.front_end()
            self.cut_streams()
            self.run_loops()
            checks = self.framer_checks()
            if self.framer_agrees(checks):
                break
            self.pilot_checks = checks
        else:
            raise RuntimeError("the pilot checks and the framer did not settle")
        packets = self.output()
        run = longest = 0
        for _, fail, *_ in checks:
            run = run + 1 if fail else 0
            longest = max(longest, run)
        return ChainResult(packets=packets, frm=self.frm, cfo=self.cfo_out, tap=self.tap_out,
                           meq=self.meq_out, cpr=self.cpr_out, model=self, rounds=self.rounds,
                           window_rounds=self.window_rounds,
                           pilot_fail_run=longest, snapshots=self.snapshots())

    def snapshots(self):
        """Snapshots of orm_mon from the reports of orm_cpr, with the event
        counts left at zero.  Units flushed only because the model cuts the
        last stream are reported good by the design, so they end the list."""
        entries = list(self.cpr_out.monitor)
        if self.frm.streams and self.frm.streams[-1].stop_beat is None:
            while entries and entries[-1][2].flushed:
                entries.pop()
        return mon.snapshots([report for _, report, _ in entries])


def run(sym_per_clk, valid, x, y, cfg, commits=None):
    return Chain(sym_per_clk, valid, x, y, cfg, commits).run()
