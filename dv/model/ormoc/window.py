# =============================================================================
# window.py : chain feedback found window by window
# =============================================================================
"""Feedback of the chain's loops, found one window of beats at a time.

Every loop of the chain acts on later beats only: a drift applies FINE_D
segments after its own, a segment report and the detector's decisions reach
orm_tap hundreds of clocks after the segment, a coarse request waits for the
next preamble and a fit changes the targets two superframes later.  Each window runs orm_cfo,
orm_tap, orm_meq, orm_cpr and orm_tgt from the states saved at its start
until its feedback repeats.  The next window starts MARGIN_SEGMENTS before
the end, where no output depends on the beats that the window cut off.

The chain model then runs one round over the whole stream with this
feedback, which must give it back unchanged.  Feedback that a window got
wrong costs whole rounds but never changes the result.
"""

import copy
from dataclasses import replace

import numpy as np

from . import cfo
from . import cpr
from . import frame
from . import meq
from . import tap
from . import tgt

# =============================================================================
# Constants
# =============================================================================

# Window length and the part of it kept, in segments.  The margin covers the
# delay of orm_cpr, its smoothing span and the report latency.
WINDOW_SEGMENTS = {2: 40, 8: 44}
MARGIN_SEGMENTS = {2: 20, 8: 24}
ROUNDS_MAX      = 40


class LineTargets:
    """Link F of one line, as the chain model's tracking targets read it."""

    __slots__ = ("targets",)

    def __init__(self, targets):
        self.targets = targets


# =============================================================================
# Windows
# =============================================================================

class Windows:
    """Fixed point of the loops of one Chain, over its cut link B streams."""

    def __init__(self, chain, streams_b, kp_ki, tap_fields, clocks, retrains):
        from . import chain as module
        self.module = module
        self.chain = chain
        self.g = chain.g
        self.spc = chain.spc
        self.streams_b = streams_b
        self.kp_ki = kp_ki
        self.tap_fields = tap_fields
        self.clocks = clocks
        self.retrains = retrains
        self.ls_mode = any(cfg["tgt_ls_mode"]
                           for cfg in [chain.cfg0, *chain.commits.values()])
        self.skeleton()
        self.rounds = 0
        self.unsettled = 0

        # link C and link D containers, filled window by window
        g = self.g
        self.link_c = [cfo.Beats(b.tags.copy(), b.pilots.copy(), b.hist.copy(),
                                 np.zeros_like(b.x), np.zeros_like(b.y)) for b in streams_b]
        self.link_d_x = [np.zeros((len(b), g.sym_per_clk, 2), dtype=np.int64)
                         for b in streams_b]
        self.link_d_y = [np.zeros((len(b), g.sym_per_clk, 2), dtype=np.int64)
                         for b in streams_b]

    # -------------------------------------------------------------------------
    # Lines
    # -------------------------------------------------------------------------

    def skeleton(self):
        """Every link D line as Chain.link_d_lines lays it out: ("beat",
        stream, beat) or ("idle", line it copies, end mark)."""
        chain = self.chain
        kinds = []
        line_units = []
        line_of = []

        def idle_lines(number, count):
            source = len(kinds) - 1
            if chain.frm.streams[number].stop_beat is not None:
                kinds.append(("idle", source, 1))
                line_units.append(None)
                count -= 1
            for _ in range(count):
                kinds.append(("idle", source, None))
                line_units.append(None)

        drain = cpr.long_gap_min(self.spc) + 8
        for number, beats in enumerate(self.streams_b):
            if number > 0:
                idle_lines(number - 1, chain.stream_gap(number))
            rows = []
            start = 0
            for b, idle in chain.long_idles(number, len(beats)):
                for k in range(start, b):
                    rows.append(len(kinds))
                    kinds.append(("beat", number, k))
                    line_units.append((number, k))
                source = rows[b - 1]
                for _ in range(idle):
                    kinds.append(("idle", source, None))
                    line_units.append(None)
                start = b
            for k in range(start, len(beats)):
                rows.append(len(kinds))
                kinds.append(("beat", number, k))
                line_units.append((number, k))
            line_of.append(np.array(rows, dtype=np.int64))
        if not self.streams_b:
            raise ValueError("the chain has no stream")
        idle_lines(len(self.streams_b) - 1, drain)
        self.kinds = kinds
        self.line_units = line_units
        self.line_of = line_of
        self.real = np.array([n for n, kind in enumerate(kinds) if kind[0] == "beat"],
                             dtype=np.int64)
        self.built = [None] * len(kinds)
        self.tag_cache = {}

        # committed settings and link F of every beat, as Chain.stream_tags
        initial = self.module.target_set(chain.cfg0)
        banks = [initial, initial]
        per_superframe = {}
        self.settings = []
        self.committed = []
        for number, beats in enumerate(self.streams_b):
            superframes = chain.b_superframe[number].tolist()
            rows = beats.tags.tolist()
            settings = []
            targets = []
            for b in range(len(beats)):
                superframe = superframes[b]
                if superframe not in per_superframe:
                    cfg = chain.cfg_of(superframe)
                    per_superframe[superframe] = (self.module.cpr_settings(cfg),
                                                  self.module.target_set(cfg))
                unit_settings, unit_targets = per_superframe[superframe]
                row = rows[b]
                if row[0] and row[1]:
                    banks[row[5] & 1] = unit_targets
                settings.append(unit_settings)
                targets.append((banks[0], banks[1]))
            self.settings.append(settings)
            self.committed.append(targets)
        self.banks = [None] * len(kinds)
        for number, kind in enumerate(kinds):
            if kind[0] == "beat":
                self.banks[number] = self.committed[kind[1]][kind[2]]
            else:
                self.banks[number] = self.banks[kind[1]]

    def build_lines(self, start, stop, guess):
        """cpr.Line objects of lines start to stop - 1 from link D and the
        link F sets of guess (line: banks)."""
        lines = []
        built = self.built
        ls_mode = self.ls_mode
        for number in range(start, stop):
            kind = self.kinds[number]
            if kind[0] == "beat":
                _, stream, b = kind
                row = self.meq.rows[stream][0][b]
                key = (stream, b, int(row[7]))
                tag = self.tag_cache.get(key)
                if tag is None:
                    beats = self.streams_b[stream]
                    tag = cpr.Tag(*row.tolist(), pilots=tuple(map(tuple, beats.pilots[b].tolist())),
                                  hist=tuple(map(tuple, beats.hist[b].tolist())))
                    self.tag_cache[key] = tag
                fields = (1, tag, self.link_d_x[stream][b].copy(), self.link_d_y[stream][b].copy(),
                          self.settings[stream][b], self.committed[stream][b], 0)
            else:
                # an idle line copies the line before it, as replace(valid=0) does
                _, source, end = kind
                fields = (0,) + built[source][1:6] + (built[source][6] if end is None else end,)
            built[number] = fields
            targets = guess(number) if ls_mode else fields[5]
            lines.append(cpr.Line(fields[0], fields[1], fields[2], fields[3], fields[4], targets,
                                  fields[6]))
        return lines

    # -------------------------------------------------------------------------
    # Positions
    # -------------------------------------------------------------------------

    def cuts(self):
        """Beats where a window may start: a stream's first beat, or the first
        beat of a segment whose line follows its previous beat's line."""
        result = []
        for number, beats in enumerate(self.streams_b):
            if not len(beats):
                continue
            result.append((number, 0))
            tags = beats.tags
            lines = self.line_of[number]
            starts = np.flatnonzero((tags[:, 1] == 1) & (tags[:, 0] == 0))
            for b in starts.tolist():
                if b > 0 and lines[b] == lines[b - 1] + 1:
                    result.append((number, b))
        return result

    def line(self, position):
        stream, b = position
        if stream >= len(self.streams_b):
            return len(self.kinds)
        return int(self.line_of[stream][b])

    def index(self, position):
        stream, b = position
        return int(sum(len(s) for s in self.streams_b[:stream])) + b

    # -------------------------------------------------------------------------
    # Unit walks
    # -------------------------------------------------------------------------

    def walk(self, unit, start, stop, save_at, resumed):
        """Steps unit from beat start up to stop (stream, beat), ending every
        stream it leaves.  Returns the state saved before beat save_at."""
        stream, b = start
        saved = None
        count_streams = len(self.streams_b)
        while stream < count_streams and (stream, b) < stop:
            if b == 0 and not resumed:
                unit.start_stream(stream)
            resumed = False
            count = len(self.streams_b[stream])
            end = count if stream < stop[0] else min(count, stop[1])
            save_beat = (save_at[1] if type(save_at) is tuple and len(save_at) == 2
                         and save_at[0] == stream else None)
            for k in range(b, end):
                if k == save_beat:
                    saved = unit.save()
                unit.step(k)
            if end < count:
                break
            unit.end_stream()
            stream += 1
            b = 0
        return saved

    # -------------------------------------------------------------------------
    # One round of a window
    # -------------------------------------------------------------------------

    def fresh_units(self):
        g = self.g
        self.cfo = cfo.Cfo(g, self.streams_b, self.kp_ki)
        self.tap = tap.Tap(g, self.link_c, self.tap_fields, clocks=self.clocks,
                           trk=self.track_target)
        self.tap.begin()
        self.meq = meq.Meq(g, self.link_c)
        self.tgt = tgt.LeastSquares(self.module.tgt_config(self.chain.cfg0), self.spc)

    def round(self, start, stop, save_at, saved, last):
        """Runs the units from start to stop with the feedback in force and
        returns the feedback of the window's own units."""
        g = self.g
        resumed = saved is not None
        if not resumed:
            self.fresh_units()
        else:
            self.cfo.restore(saved["cfo"])
            self.tap.restore(saved["tap"])

        # orm_cfo, one segment past the stop for the reads of the last beats
        self.cfo.set_feedback(self.requests, self.drifts)
        ahead = stop
        if stop[0] < len(self.streams_b) and stop[1] > 0:
            ahead = (stop[0], min(len(self.streams_b[stop[0]]), stop[1] + g.seg_beats))
        states = {"cfo": self.walk_linked(self.cfo, self.write_rotated, start, ahead, save_at,
                                          resumed)}

        # orm_tap
        coarse = [tap.Coarse(stream, beat, df, epoch)
                  for df, epoch, stream, beat in self.cfo.out.coarse]
        self.tap.set_feedback(coarse, self.reports, self.retrains, start, self.decisions)
        states["tap"] = self.walk(self.tap, start, stop, save_at, resumed)

        # orm_meq
        swaps = self.chain.swaps_of(self.tap.out, self.link_c)
        if resumed:
            self.meq.restore(saved["meq"], swaps, start)
        else:
            self.meq.set_swaps(swaps)
        states["meq"] = self.walk_linked(self.meq, self.write_filtered, start, stop, save_at,
                                        resumed)

        # orm_cpr on the window's lines
        first_line = self.line(start)
        last_line = len(self.kinds) if last else self.line(stop)
        guess = self.guess_of(first_line)
        lines = self.build_lines(first_line, last_line, guess)
        resume = saved["cpr"] if resumed and saved["cpr"] is not None else None
        cpr_out = cpr.run(lines, self.spc, truncated=not last, resume=resume,
                          exact_drain=True)

        # orm_tgt
        banks = {}
        if self.ls_mode:
            if resumed:
                self.tgt = copy_model(saved["tgt"])
            banks, states["tgt"] = self.tgt_banks(lines, first_line, cpr_out,
                                                  self.line(save_at) if save_at else None)
        states["cpr"] = self.cpr_state(cpr_out, first_line, save_at)
        return cpr_out, first_line, banks, states

    def walk_linked(self, unit, write, start, stop, save_at, resumed):
        """A unit from start to stop, stream by stream, and write(stream, b,
        end) for the beats it ran."""
        saved = None
        stream, b = start
        while stream < len(self.streams_b) and (stream, b) < stop:
            count = len(self.streams_b[stream])
            end = count if stream < stop[0] else min(count, stop[1])
            state = self.walk(unit, (stream, b), (stream, end) if end < count
                              else (stream + 1, 0), save_at, resumed)
            saved = saved or state
            if end > b:
                write(stream, b, end)
            resumed = False
            if end < count:
                break
            stream += 1
            b = 0
        return saved

    def write_rotated(self, stream, b, end):
        """Link C of orm_cfo's beats b to end."""
        x, y = self.cfo.rotated(b, end)
        self.link_c[stream].x[b:end] = x
        self.link_c[stream].y[b:end] = y

    def write_filtered(self, stream, b, end):
        """Link D of orm_meq's beats b to end."""
        _, set_of_beat, _, _ = self.meq.rows[stream]
        x, y = self.meq.filter(self.link_c[stream], set_of_beat, b, end)
        self.link_d_x[stream][b:end] = x
        self.link_d_y[stream][b:end] = y

    # -------------------------------------------------------------------------
    # Feedback of a round
    # -------------------------------------------------------------------------

    def guess_of(self, first_line):
        """Link F of a line: the banks that orm_tgt gave in the last round,
        and past them the banks of the line before the window."""
        if not self.ls_mode:
            return lambda number: self.banks[number]
        previous = self.round_banks
        held = self.banks[first_line - 1] if first_line else None
        if previous:
            held = previous[max(previous)]

        def guess(number):
            if number in previous:
                return previous[number]
            return held if held is not None else self.banks[number]
        return guess

    def track_target(self, stream, epoch, clock):
        """i_trk_bank of orm_tap, from the link F sets in force."""
        numbers = self.line_of[stream]
        if not len(numbers):
            return tap.cfg_track_target(self.module.tap_cfg(self.chain.cfg0))
        clocks = self.chain.b_clocks[stream][:len(numbers)]
        b = max(0, int(np.searchsorted(clocks, clock, side="right")) - 1)
        bank = self.current_banks(int(numbers[b]))[epoch & 1]
        key = id(bank)
        if key not in self.trk_cache:
            three, rows = tgt.track_target(bank)
            self.trk_cache[key] = (bank, tap.TrackTarget(three, rows))
        return self.trk_cache[key][1]

    def current_banks(self, number):
        if self.ls_mode and number >= self.round_first_line:
            return self.round_guess(number)
        return self.banks[number]

    def tgt_banks(self, lines, first_line, cpr_out, save_line):
        """Link F of the window's lines, as Chain.tgt_banks gives it."""
        chain = self.chain
        model = self.tgt
        for trigger, fields, x, y in cpr_out.beats:
            key = tuple(fields)
            if key not in chain.link_e_tags:
                chain.link_e_tags[key] = tgt.tag_from_fields(fields)
            self.link_e_round[trigger[-1] + first_line + cpr.OUT_LAT] = (chain.link_e_tags[key],
                                                                         x, y)
        # each link E beat is kept with the first line of its unit
        for (trigger, _, _, _), unit in zip(cpr_out.beats, cpr_out.beat_units):
            owner = unit.lines[0] if unit is not None else trigger[-1]
            self.link_e_owner[trigger[-1] + first_line + cpr.OUT_LAT] = owner + first_line
        current = list(model.banks)
        banks = {}
        configs = self.tgt_configs
        saved = None
        for offset, line in enumerate(lines):
            number = first_line + offset
            if number == save_line:
                saved = copy_model(model)
            link_e = self.link_e_round.get(number)
            if link_e is None:
                link_e = self.link_e.get(number)
            if link_e is not None:
                model.link_e(number, *link_e)
            if line.valid:
                stream, b = self.line_units[number]
                superframe = int(chain.b_superframe[stream][b])
                if superframe not in configs:
                    configs[superframe] = self.module.tgt_config(chain.cfg_of(superframe))
                load = model.link_d(number, line.tag, configs[superframe])
                if load is not None:
                    current[load.bank] = load.target
                model.acq_good(number, int(self.meq.rows[stream][2][b]))
            banks[number] = tuple(current)
        return banks, saved

    def cpr_state(self, cpr_out, first_line, save_at):
        """Resume of orm_cpr before the unit that starts at save_at."""
        if save_at is None or save_at[1] == 0:
            return None
        target = self.line(save_at) - first_line
        for unit in cpr_out.units:
            if unit.lines and unit.lines[0] == target:
                state = cpr.resume_state(unit)
                previous = self.built[self.line(save_at) - 1]
                return replace(state, previous_tag=previous[1])
        raise ValueError("no orm_cpr unit starts where the next window starts")

    def feedback(self, cpr_out, first_line):
        """Drifts, reports and coarse requests of the units that start in the
        window, each with the line that orders it."""
        chain = self.chain
        delay = cpr.delay(self.spc)
        drifts = []
        for trigger, seg, epoch, good, value in cpr_out.drifts:
            trigger += first_line
            before = int(np.searchsorted(self.real, trigger))
            if before >= delay:
                first = int(self.real[before - delay])
            else:
                first = trigger
                count = 0
                while count < delay:
                    first -= 1
                    if self.kinds[first][0] == "beat":
                        count += 1
            stream, b = self.line_units[first]
            superframe = chain.b_superframe[stream][b]
            index = chain.superframe_index(stream, superframe)
            drifts.append((first, cfo.Drift(stream, index * frame.SEG_PER_SF + seg, int(value),
                                            int(good))))
        reports = []
        for (unit, line), report, last in zip(chain.report_owners(cpr_out), cpr_out.reports,
                                              cpr_out.report_lines):
            if unit is not None:
                stream, b = self.line_units[unit.lines[0] + first_line]
            else:
                stream, b = self.line_units[line + first_line]
                b -= self.g.seg_beats - 1
            clock = int(chain.b_clocks[stream][b]) + tap.RPT_CLOCKS[self.spc]
            reports.append((last + first_line, self.module.report_item(unit, report, stream,
                                                                       clock)))

        # decisions, ordered by the last line of their segment
        unit_rows = chain.unit_rows(cpr_out)
        items = self.module.decisions_of(
            unit_rows, self.spc, lambda unit: self.line_units[unit.lines[0] + first_line],
            lambda stream, b: int(chain.b_clocks[stream][b]) + tap.RPT_CLOCKS[self.spc])
        lasts = [unit.lines[-1] + first_line for unit, rows in unit_rows
                 if not unit.pre and len(rows) == self.g.seg_beats]
        decisions = list(zip(lasts, items))
        return drifts, reports, decisions

    # -------------------------------------------------------------------------
    # Run
    # -------------------------------------------------------------------------

    def run(self):
        g = self.g
        window = WINDOW_SEGMENTS[self.spc] * g.seg_beats
        margin = MARGIN_SEGMENTS[self.spc] * g.seg_beats
        cuts = self.cuts()
        indices = [self.index(c) for c in cuts]
        end = (len(self.streams_b), 0)

        self.drift_items = []      # (line, Drift), ordered
        self.report_items = []     # (line, Report), ordered
        self.decision_items = []   # (line, Decisions), ordered
        self.request_items = set()
        self.link_e = {}
        self.tgt_configs = {}
        self.trk_cache = {}
        self.chain.link_e_tags = getattr(self.chain, "link_e_tags", {})

        start = cuts[0] if cuts else end
        saved = None
        self.round_banks = {}
        self.have_round = False
        while True:
            at = self.index(start)
            stop_index = at + window
            later = [c for c, i in zip(cuts, indices) if i >= stop_index]
            stop = later[0] if later else end
            last = stop == end
            save_at = None
            if not last:
                keep = self.index(stop) - margin
                candidates = [c for c, i in zip(cuts, indices) if at < i <= keep]
                if not candidates:
                    raise ValueError("a window keeps no beat")
                save_at = candidates[-1]
            first_line = self.line(start)
            previous = None
            for _ in range(ROUNDS_MAX):
                self.rounds += 1
                self.install(first_line)
                cpr_out, first_line, banks, states = self.round(start, stop, save_at, saved,
                                                                last)
                drifts, reports, decisions = self.feedback(cpr_out, first_line)
                requests = {r for r in self.tap.out.coarse_req if r >= start}
                now = (drifts, reports, requests, banks, decisions)
                if previous is not None and self.same(previous, now):
                    break
                previous = now
                self.round_drifts = drifts
                self.round_reports = reports
                self.round_decisions = decisions
                self.round_requests = requests
                self.round_banks = banks
                self.have_round = True
            else:
                # the whole rounds of the chain model settle what is left
                self.unsettled += 1

            # keep what the window settled
            keep_line = len(self.kinds) if last else self.line(save_at)
            self.drift_items = ([item for item in self.drift_items if item[0] < first_line]
                                + [item for item in drifts if item[0] < keep_line])
            self.report_items = ([item for item in self.report_items if item[0] < first_line]
                                 + [item for item in reports if item[0] < keep_line])
            self.decision_items = ([item for item in self.decision_items if item[0] < first_line]
                                   + [item for item in decisions if item[0] < keep_line])
            self.request_items = ({r for r in self.request_items if r < start}
                                  | {r for r in requests if last or r < save_at})
            for number, value in banks.items():
                if number < keep_line:
                    self.banks[number] = value
            for number, value in self.link_e_round.items():
                if self.link_e_owner[number] < keep_line:
                    self.link_e[number] = value
            if last:
                break
            saved = states
            start = save_at

            # the window's last round starts the next window off
            self.round_drifts = [item for item in drifts if item[0] >= keep_line]
            self.round_reports = [item for item in reports if item[0] >= keep_line]
            self.round_decisions = [item for item in decisions if item[0] >= keep_line]
            self.round_requests = {r for r in requests if r >= save_at}
            self.round_banks = {n: v for n, v in banks.items() if n >= keep_line}
            self.have_round = True
        return self.result()

    def install(self, first_line):
        """Feedback in force for a round: the settled items before the window
        and the last round's items of the window."""
        drifts = [d for _, d in self.drift_items]
        reports = [r for _, r in self.report_items]
        decisions = [d for _, d in self.decision_items]
        requests = set(self.request_items)
        if self.have_round:
            drifts += [d for _, d in self.round_drifts]
            reports += [r for _, r in self.round_reports]
            decisions += [d for _, d in self.round_decisions]
            requests |= self.round_requests
        self.drifts = drifts
        self.reports = reports
        self.decisions = decisions
        self.requests = requests
        guess = self.guess_of(first_line)
        self.round_guess = guess
        self.round_first_line = first_line
        self.link_e_round = {}
        self.link_e_owner = {}

    def same(self, previous, now):
        keys = self.module.decision_keys
        return (previous[0] == now[0] and previous[1] == now[1] and previous[2] == now[2]
                and previous[3] == now[3]
                and keys([d for _, d in previous[4]]) == keys([d for _, d in now[4]]))

    def result(self):
        """Feedback of the whole chain in the chain model's own order."""
        drifts = [d for _, d in sorted(self.drift_items, key=lambda item: item[0])]
        reports = [r for _, r in sorted(self.report_items, key=lambda item: item[0])]
        decisions = [d for _, d in sorted(self.decision_items, key=lambda item: item[0])]
        lines = [LineTargets(banks) for banks in self.banks]
        return drifts, set(self.request_items), reports, list(self.banks), lines, decisions


def copy_model(model):
    """A tgt.LeastSquares that goes on apart from model.  Closed fits are
    never changed again, so only the open one is copied."""
    new = copy.copy(model)
    for name in ("banks", "bank_ls", "slots", "last_close", "fits", "loads"):
        setattr(new, name, list(getattr(model, name)))
    new.open = copy.deepcopy(model.open)
    return new
