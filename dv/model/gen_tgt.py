#!/usr/bin/env python3
# =============================================================================
# gen_tgt.py : stimulus and expected files of the orm_tgt testbench
# =============================================================================
"""Writes the files that tb_orm_tgt reads, one value a token, decimal but for
the tag word.

meta.txt    SYM_PER_CLK, stimulus lines, configurations, target sets,
            rotated beats given (0 or 1), unsolvable fits, fitted loads,
            tap tolerance in thousandths of an LSB, LS_SOLVE_MAX
configs.txt one configuration a line: tgt_ls_mode, tgt_three_tap,
            tgt_h[d][k] for d 0..3 and k 0..2, tgt_nvar[d], bm_gain,
            train_three_tap, train_h[k]
sets.txt    one set a line: three_tap, h[d][k]
stim.txt    one line a clock: valid, the tag word, the configuration on
            i_cfg, i_acq_good
rot.txt     one line a clock, least-squares case only: link E valid, its
            tag word, then i_rot_x and i_rot_y, symbol 0 first, re then im
expect.txt  one line a clock: for bank 0 and then bank 1, the set shown
            and its four scales
expect_trk.txt
            one line a clock: 0 where o_trk_bank is not checked, else 1 and
            for bank 0 and then bank 1 its state count and c[d][k]
fails.txt   the line that closes each unsolvable fit
floats.txt  per load of a fitted set: the line that shows it, its bank and
            the twelve taps of the floating-point fit of the same samples

The first line's configuration is the one applied during reset.  The
process exits with status 1 when a corner of the case is not reached.
"""

import argparse
import pathlib
import sys

import numpy as np

from ormoc import cpr
from ormoc import frame
from ormoc import tgt
from ormoc.tag import word as tag_word

EPOCHS    = 4
GAP_MAX   = 3
IDLE_TAIL = 24

NVAR_CORNERS = (0, 1, 2, 3, 0x00FF, 0x0100, 0x0101, 0x0400, 0x7FFF, 0x8000, 0x8001, 0xFFFF)
GAIN_CORNERS = (0, 1, 16, 255)

# Least-squares case: link E follows link D by the delay of orm_cpr
ROT_LAG      = {2: 344, 8: 140}
BUBBLE_PROB  = 0.01
SYM_MAX      = (1 << 11) - 1

# A fit is solved SOLVE_LAT clocks after the clock of its close on link E
SOLVE_LAT    = 329


# =============================================================================
# Configurations
# =============================================================================

def random_taps(rng):
    return tuple(int(v) for v in rng.integers(-512, 512, tgt.TGT_TAPS))


def random_config(rng, number):
    """Configurations that walk the nvar and gain corners first, then random
    values spread over every exponent."""
    nvar = []
    for d in range(tgt.NUM_DIM):
        index = (number - 1) * tgt.NUM_DIM + d
        if 0 <= index < len(NVAR_CORNERS):
            nvar.append(NVAR_CORNERS[index])
        else:
            nvar.append(int(rng.integers(1, 1 << int(rng.integers(1, 17)))))
    gain = (GAIN_CORNERS[number - 1] if 1 <= number <= len(GAIN_CORNERS)
            else int(rng.integers(0, 256)))
    ls_mode = int(number % 7 == 5)
    return tgt.TgtConfig(ls_mode=ls_mode, three_tap=int(rng.integers(0, 2)),
                         h=tuple(random_taps(rng) for _ in range(tgt.NUM_DIM)),
                         nvar=tuple(nvar), bm_gain=gain,
                         train_three_tap=1, train_h=random_taps(rng))


# =============================================================================
# Beats
# =============================================================================

def beat_tags(sym_per_clk, kind, seg, epoch):
    count = frame.PRE_SYM // sym_per_clk if kind == "pre" else frame.SEG_SYM // sym_per_clk
    return [(int(kind == "pre"), int(beat == 0), int(beat == count - 1), beat, seg, epoch)
            for beat in range(count)]


def build(rng, sym_per_clk):
    """Lines of (valid, tag fields, configuration index).

    Streams are short: a preamble and a few segments, as after a loss of
    frame and a new lock.  One stream runs across segment 127 into the next
    preamble, and two start with a segment of a new epoch, which loads a set
    without a preamble.  The configuration changes a few lines before each
    superframe start, on the start itself, and inside epochs.
    """
    lines = []
    configs = [random_config(rng, 0)]
    epoch = 0

    def config_now():
        return len(configs) - 1

    def emit(tags, gaps=True):
        for tag in tags:
            if gaps and rng.random() < 0.08:
                for _ in range(int(rng.integers(1, GAP_MAX + 1))):
                    junk = (int(rng.integers(0, 2)), int(rng.integers(0, 2)), 0,
                            int(rng.integers(0, 8)), int(rng.integers(0, 128)),
                            int(rng.integers(0, EPOCHS)))
                    lines.append([0, junk, config_now()])
            lines.append([1, tag, config_now()])

    def new_config():
        configs.append(random_config(rng, len(configs)))

    plan = ["short"] * 10 + ["segment_start"] + ["short"] * 6 + ["long"] + ["short"] * 6 \
        + ["segment_start"] + ["short"] * 8
    for step in plan:
        epoch = (epoch + 1) % EPOCHS
        lead = int(rng.integers(0, 12))
        new_config()
        if lead:
            # the new set must appear only at the load, not when i_cfg changes
            for _ in range(lead):
                lines.append([0, (0, 0, 0, 0, 0, 0), config_now()])
        if step == "segment_start":
            seg = int(rng.integers(1, 120))
            for k in range(2):
                emit(beat_tags(sym_per_clk, "seg", seg + k, epoch))
            continue
        emit(beat_tags(sym_per_clk, "pre", 0, epoch))
        count = frame.SEG_PER_SF if step == "long" else int(rng.integers(1, 4))
        for seg in range(count):
            if seg == count // 2 and step != "long":
                new_config()      # inside the epoch: must not load
            emit(beat_tags(sym_per_clk, "seg", seg, epoch))
        if step == "long":
            epoch = (epoch + 1) % EPOCHS
            new_config()
            emit(beat_tags(sym_per_clk, "pre", 0, epoch))
            emit(beat_tags(sym_per_clk, "seg", 0, epoch))
    for _ in range(IDLE_TAIL):
        lines.append([0, (0, 0, 0, 0, 0, 0), config_now()])
    return lines, configs


# =============================================================================
# Least-squares superframes
# =============================================================================

def plan_of(entries):
    base = dict(ls=1, three=1, train_three=1, matched="all", bad=(), skip=(), gaps={},
                cut=None, pilots="random", gain=None, sigma=None, bm_gain=16, new_stream=False,
                acq_fall=None, acq_rise=None, next_at=None)
    return [dict(base, **entry) for entry in entries]


def ls_plan():
    """One entry a superframe.  The comment names the set that the load of
    that superframe's epoch gives."""
    return plan_of([
        dict(ls=0, acq_rise=4),                            # fixed
        dict(ls=0),                                        # fixed
        dict(),                                            # training, two fixed before
        dict(),                                            # training
        dict(matched="none"),                              # fitted
        dict(),                                            # fitted
        dict(matched="first", pilots="equal"),             # held, unmatched before
        dict(gain=(0.0, 0.0, 0.0), bm_gain=40),            # fitted
        dict(gain=(4.6, 0.5, 0.2)),                        # held, pivot before
        dict(sigma=7.0, bm_gain=9),                        # held, energy before
        dict(skip=tuple(range(30, 127))),                  # held, tap range before
        dict(gaps={40: cpr.IDLE_END}),                     # held, nvar range before
        dict(three=0),                                     # held, too few positions before
        dict(three=0, bad=(20,)),                          # fitted 3-tap set in 2-tap mode
        dict(three=0),                                     # fitted
        dict(three=0),                                     # held, blanked before
        dict(acq_fall=100),                                # fitted 2-tap set in 3-tap mode
        dict(acq_rise=10),                                 # fitted, acquisition after the load
        dict(train_three=0),                               # training after the acquisition
        dict(),                                            # training, blanked before
        dict(gaps={64: cpr.IDLE_END + 1}),                 # fitted
        dict(acq_fall=120),                                # fitted, a new stream before
        dict(acq_rise="pre"),                              # fitted, acquisition on the load
        dict(),                                            # training
        dict(),                                            # fitted
        dict(ls=0),                                        # fixed, L emptied
        dict(),                                            # fitted across one fixed superframe
        dict(),                                            # held
        dict(cut=50),                                      # fitted
        dict(new_stream=True),                             # fitted, new stream
        dict(),                                            # held, the cut fit dropped
        dict(),                                            # fitted
    ])


def late_plan():
    """Streams cut short so that the next one starts while the fit two
    superframes back is solved, on the clock it is written and on the clock
    after."""
    return plan_of([
        dict(acq_rise=4),                                  # training
        dict(),                                            # training after the acquisition
        dict(),                                            # training, blanked before
        dict(),                                            # fitted
        dict(next_at=150),                                 # fitted
        dict(),                                            # held, its fit still solving
        dict(next_at=SOLVE_LAT),                           # held, the cut fit dropped
        dict(),                                            # held, its fit written on the load
        dict(next_at=SOLVE_LAT + 1),                       # held, the cut fit dropped
        dict(),                                            # fitted, solved the clock before
        dict(),                                            # held, the cut fit dropped
        dict(),                                            # fitted
    ])


def ls_gain(rng, entry):
    if entry["gain"] is not None:
        return np.tile(np.array(entry["gain"]), (tgt.NUM_DIM, 1))
    gain = np.array([1.0, 0.55, 0.2]) + rng.uniform(-0.25, 0.25, (tgt.NUM_DIM, 3))
    if not entry["three"]:
        gain[:, 1] += 0.2
        gain[:, 2] = 0.0
    return gain


def ls_config(rng, entry):
    return tgt.TgtConfig(ls_mode=entry["ls"], three_tap=entry["three"],
                         h=tuple(random_taps(rng) for _ in range(tgt.NUM_DIM)),
                         nvar=tuple(int(rng.integers(1, 1 << 16)) for _ in range(tgt.NUM_DIM)),
                         bm_gain=entry["bm_gain"], train_three_tap=entry["train_three"],
                         train_h=random_taps(rng))


def ls_symbols(rng, entry):
    """Levels (4 dimensions, superframe positions) and the pilot codes
    (128, 2 polarizations, 3)."""
    levels = np.zeros((tgt.NUM_DIM, frame.SF_SYM), dtype=np.int64)
    for pol in range(2):
        i_level, q_level = cpr.code_levels(cpr.PRE_CODES[pol])
        levels[2 * pol, :frame.PRE_SYM] = i_level
        levels[2 * pol + 1, :frame.PRE_SYM] = q_level
    data = (tgt.NUM_DIM, frame.SF_SYM - frame.PRE_SYM)
    levels[:, frame.PRE_SYM:] = rng.choice(frame.LEVELS, data)
    if entry["pilots"] == "equal":
        codes = np.repeat(rng.integers(0, 4, (frame.SEG_PER_SF, 2, 1)), frame.PILOT_SYM, axis=2)
    else:
        codes = rng.integers(0, 4, (frame.SEG_PER_SF, 2, frame.PILOT_SYM))
    for seg in range(frame.SEG_PER_SF):
        for k in range(frame.PILOT_SYM):
            n = frame.PRE_SYM + seg * frame.SEG_SYM + frame.DATA_SYM + k
            for pol in range(2):
                i_level, q_level = cpr.code_levels(codes[seg, pol, k])
                levels[2 * pol, n] = i_level
                levels[2 * pol + 1, n] = q_level
    return levels, codes


def ls_samples(rng, levels, history, gain, sigma):
    """Equalized samples of one superframe in the symbol format, with the
    target memory running on from the superframe before."""
    full = np.concatenate([history, levels], axis=1)
    values = np.zeros(levels.shape)
    for k in range(tgt.TGT_TAPS):
        values += gain[:, k:k + 1] * full[:, 2 - k:full.shape[1] - k]
    values += sigma * rng.normal(size=values.shape)
    samples = np.floor(values * (1 << tgt.SYM_FRAC) + 0.5).astype(np.int64)
    return np.clip(samples, -SYM_MAX - 1, SYM_MAX)


def build_ls(rng, sym_per_clk, plan):
    """Link D lines and the link E lines that follow them.  Each line is
    [tag or None, x, y, configuration index, i_acq_good]."""
    configs = []
    lines = []
    idle = (None, None, None)
    history = np.full((tgt.NUM_DIM, 2), 3, dtype=np.int64)
    hist_codes = np.zeros((2, 2), dtype=np.int64)
    pre_beats = frame.PRE_SYM // sym_per_clk
    seg_beats = frame.SEG_SYM // sym_per_clk
    acq = 0
    close_line = None
    start_at = None

    def add(item):
        lines.append([*item, len(configs) - 1, acq])

    for number, entry in enumerate(plan):
        epoch = number % EPOCHS
        configs.append(ls_config(rng, entry))
        gap = cpr.IDLE_END + 40 if entry["new_stream"] else int(rng.integers(0, 12))
        if start_at is not None:
            gap = start_at - len(lines)
            if gap < 0:
                raise ValueError(f"superframe {number} starts {-gap} lines after its place")
            start_at = None
        for _ in range(gap):
            add(idle)

        # A stream cut short where the next one starts next_at lines after the
        # close of the fit before, as on link E.
        if entry["next_at"] is not None:
            if close_line is None:
                raise ValueError(f"superframe {number} follows one without a fit")
            start_at = close_line + ROT_LAG[sym_per_clk] + entry["next_at"]
        close_line = None
        levels, codes = ls_symbols(rng, entry)
        sigma = entry["sigma"] if entry["sigma"] is not None else float(rng.uniform(0.1, 0.6))
        samples = ls_samples(rng, levels, history, ls_gain(rng, entry), sigma)
        history = levels[:, -2:]

        # Missing segments leave idle lines in their place, because the next
        # superframe starts a superframe period later in a real stream.
        units = [("pre", 0)] + [("seg", seg) for seg in range(frame.SEG_PER_SF)]
        if entry["cut"] is not None:
            units = units[:entry["cut"] + 1]
        for kind, seg in units:
            pre = kind == "pre"
            count = pre_beats if pre else seg_beats
            start = 0 if pre else frame.PRE_SYM + seg * frame.SEG_SYM
            if start_at is not None and len(lines) + count + 4 * GAP_MAX > start_at:
                break
            if not pre:
                for _ in range(entry["gaps"].get(seg, 0)):
                    add(idle)
                if seg in entry["skip"]:
                    for _ in range(seg_beats):
                        add(idle)
                    continue

            # the quality state of orm_meq clears good on the segments it covers
            if entry["acq_rise"] == ("pre" if pre else seg):
                acq = 1
            if not pre and entry["acq_fall"] == seg:
                acq = 0
            good = 1 if pre else int(seg not in entry["bad"] and acq)
            pilots = ((0,) * 3, (0,) * 3) if pre else tuple(
                tuple(int(v) for v in codes[seg, pol]) for pol in range(2))
            hist = tuple(tuple(int(v) for v in hist_codes[pol]) for pol in range(2))
            for beat in range(count):
                if beat and rng.random() < BUBBLE_PROB:
                    for _ in range(int(rng.integers(1, GAP_MAX + 1))):
                        add(idle)
                matched = int(entry["matched"] == "all" or not pre
                              or (entry["matched"] == "first" and beat == 0))
                tag = cpr.Tag(pre=int(pre), first=int(beat == 0), last=int(beat == count - 1),
                              beat=beat, seg=seg, epoch=epoch, matched=matched,
                              good=good, emit=1, pilots=pilots, hist=hist)
                at = slice(start + beat * sym_per_clk, start + (beat + 1) * sym_per_clk)
                x = np.stack([samples[0, at], samples[1, at]], axis=-1)
                y = np.stack([samples[2, at], samples[3, at]], axis=-1)
                add((tag, x, y))
            if not pre and seg == frame.SEG_PER_SF - 1:
                close_line = len(lines) - 1
            if not pre:
                hist_codes = np.array([[codes[seg, pol, 2], codes[seg, pol, 1]]
                                       for pol in range(2)])
            else:
                hist_codes = np.array([[cpr.PRE_CODES[pol][frame.PRE_SYM - 1],
                                        cpr.PRE_CODES[pol][frame.PRE_SYM - 2]]
                                       for pol in range(2)])
        if entry["cut"] is not None:
            for _ in range((frame.SEG_PER_SF - 1 - entry["cut"]) * seg_beats):
                add(idle)
    for _ in range(ROT_LAG[sym_per_clk] + tgt.LS_SOLVE_MAX + IDLE_TAIL):
        add(idle)
    return lines, configs, plan


def run_ls(lines, configs, sym_per_clk):
    """The model over every line: link F as shown, the loads and the fits."""
    lag = ROT_LAG[sym_per_clk]
    model = tgt.LeastSquares(configs[lines[0][3]], sym_per_clk)
    taps = list(model.banks)
    scales = [s.scale for s in model.banks]
    pending = []
    shown = []
    for line in range(len(lines)):
        while pending and pending[0][0] <= line:
            _, bank, values = pending.pop(0)
            scales[bank] = values
        shown.append((tuple(taps), tuple(scales)))
        if line >= lag and lines[line - lag][0] is not None:
            tag, x, y = lines[line - lag][:3]
            model.link_e(line, tag, x, y)
        tag, _, _, index, acq = lines[line]
        if tag is not None:
            load = model.link_d(line, tag, configs[index])
            if load is not None:
                taps[load.bank] = load.target
                pending.append((line + tgt.TGT_LAT, load.bank, load.target.scale))
        model.acq_good(line, acq)
    return shown, model


# =============================================================================
# Files
# =============================================================================

def tag_text(sym_per_clk, fields):
    pre, first, last, beat, seg, epoch = fields
    return tag_word(sym_per_clk, [pre, first, last, beat, seg, epoch, 1, 1, 1], [0] * 6, [0] * 4)


def tag_object_text(sym_per_clk, tag):
    fields = tag.fields()
    return tag_word(sym_per_clk, fields[:9], fields[9:15], fields[15:])


def track_rows(shown):
    """o_trk_bank of every line: the monic taps of the sets that link F showed
    TRK_TGT_LAT lines earlier, unchecked before that."""
    rows = []
    for line in range(len(shown)):
        if line < tgt.TRK_TGT_LAT:
            rows.append("0")
            continue
        values = [1]
        for target in shown[line - tgt.TRK_TGT_LAT][0]:
            three_tap, c = tgt.track_target(target)
            values += [three_tap] + [v for row in c for v in row]
        rows.append(" ".join(str(v) for v in values))
    return rows


def write_common(out, sym_per_clk, configs, shown, stim_rows, extra_meta):
    sets = {}
    expect = []
    for taps, scales in shown:
        row = []
        for bank in range(2):
            key = (taps[bank].three_tap, taps[bank].h)
            row.append(sets.setdefault(key, len(sets)))
            row += list(scales[bank])
        expect.append(" ".join(str(v) for v in row))

    out.mkdir(parents=True, exist_ok=True)
    rows = []
    for c in configs:
        rows.append(" ".join(str(v) for v in [c.ls_mode, c.three_tap, *[h for row in c.h for h in row],
                                              *c.nvar, c.bm_gain, c.train_three_tap,
                                              *c.train_h]))
    (out / "configs.txt").write_text("\n".join(rows) + "\n")
    rows = [" ".join(str(v) for v in [three_tap, *[h for row in h_rows for h in row]])
            for (three_tap, h_rows) in sets]
    (out / "sets.txt").write_text("\n".join(rows) + "\n")
    (out / "stim.txt").write_text("\n".join(stim_rows) + "\n")
    (out / "expect.txt").write_text("\n".join(expect) + "\n")
    (out / "expect_trk.txt").write_text("\n".join(track_rows(shown)) + "\n")
    meta = [sym_per_clk, len(shown), len(configs), len(sets), *extra_meta]
    (out / "meta.txt").write_text(" ".join(str(v) for v in meta) + "\n")
    return sets


def main_fixed(args, rng, sym_per_clk):
    lines, configs = build(rng, sym_per_clk)
    valid = [line[0] for line in lines]
    pre = [line[1][0] for line in lines]
    first = [line[1][1] for line in lines]
    epoch = [line[1][5] for line in lines]
    per_line = [configs[line[2]] for line in lines]
    shown = tgt.link_f(per_line, configs[lines[0][2]], valid, pre, first, epoch)

    # corners of the scale reached by a load
    load_lines = tgt.loads(valid, pre, first, epoch)
    loaded = [tgt.target_set(per_line[line]) for line in load_lines]
    values = [v for s in loaded for v in s.scale]
    missing = []
    if tgt.SCALE_MAX not in values:
        missing.append("saturated scale")
    if 0 not in values:
        missing.append("zero scale")
    if not any(per_line[line].ls_mode for line in load_lines):
        missing.append("least-squares mode")
    if {s.three_tap for s in loaded} != {0, 1}:
        missing.append("both state counts")
    if len({per_line[line].nvar[d] for line in load_lines for d in range(tgt.NUM_DIM)}) < 40:
        missing.append("noise variances")

    # i_acq_good toggles at random, because no fit is ever solved here
    acq = (rng.random(len(lines)) < 0.5).astype(int)
    rows = [" ".join(str(v) for v in [line[0], tag_text(sym_per_clk, line[1]), line[2], acq[n]])
            for n, line in enumerate(lines)]
    for name in ("rot.txt", "fails.txt", "floats.txt"):
        (args.out / name).unlink(missing_ok=True)
    write_common(args.out, sym_per_clk, configs, shown, rows,
                 [0, 0, 0, int(tgt.FLOAT_TAP_TOL * 1000), tgt.LS_SOLVE_MAX])
    print(f"gen_tgt: SYM_PER_CLK={sym_per_clk}, {len(lines)} lines, {len(load_lines)} loads, "
          f"{len(configs)} configurations")
    return missing


def ls_missing(lines, configs, model):
    """Corners of the least-squares case that the model did not reach."""
    missing = []
    sources = {load.source for load in model.loads}
    for source in ("fixed", "training", "fitted", "held"):
        if source not in sources:
            missing.append(f"{source} load")
    causes = {fit.cause for fit in model.fits if not fit.solved}
    for cause in ("unmatched", "blanked", "positions", "pivot", "tap range", "energy",
                  "nvar range"):
        if cause not in causes:
            missing.append(f"unsolvable fit by {cause}")
    if {fit.three_tap for fit in model.fits if fit.solved} != {0, 1}:
        missing.append("fits of both state counts")
    if not any(load.fit is not None and load.fit.three_tap != configs[lines[load.line][3]].three_tap
               for load in model.loads):
        missing.append("a fitted set of the other state count")
    if not model.dropped:
        missing.append("a dropped fit")
    load_lines = {load.line for load in model.loads}
    if not any(lines[n][4] and not lines[n - 1][4] and n in load_lines
               for n in range(1, len(lines))):
        missing.append("an acquisition on the clock of a load")
    return missing


def late_missing(lines, configs, model):
    """Corners of the late case that the model did not reach: the clocks from
    a solved fit's close to the next load of its epoch bit."""
    missing = []
    waits = set()
    for fit in model.fits:
        later = [load.line for load in model.loads
                 if load.bank == fit.epoch & 1 and load.line > fit.close_line]
        if fit.solved and later:
            waits.add(later[0] - fit.close_line)
    if not any(wait < SOLVE_LAT for wait in waits):
        missing.append("a load while a fit of its epoch bit is solved")
    for wait, name in ((SOLVE_LAT, "a fit solved on the clock of a load"),
                       (SOLVE_LAT + 1, "a fit solved on the clock before a load")):
        if wait not in waits:
            missing.append(name)
    sources = {load.source for load in model.loads}
    for source in ("fitted", "held"):
        if source not in sources:
            missing.append(f"{source} load")
    return missing


def main_ls(args, rng, sym_per_clk):
    plan = late_plan() if args.case == "late" else ls_plan()
    lines, configs, plan = build_ls(rng, sym_per_clk, plan)
    shown, model = run_ls(lines, configs, sym_per_clk)
    lag = ROT_LAG[sym_per_clk]

    problems = []
    for fit in model.fits:
        if fit.solved:
            problems += tgt.float_check(fit)
    corners = late_missing if args.case == "late" else ls_missing
    missing = corners(lines, configs, model)

    stim = []
    for tag, _, _, index, acq in lines:
        word = tag_object_text(sym_per_clk, tag) if tag is not None else "0"
        stim.append(" ".join(str(v) for v in [int(tag is not None), word, index, acq]))
    rot = []
    zero = [0] * (4 * sym_per_clk)
    for line in range(len(lines)):
        tag, x, y = lines[line - lag][:3] if line >= lag else (None, None, None)
        if tag is None:
            rot.append(" ".join(str(v) for v in [0] * 2 + zero))
            continue
        values = ([1, tag_object_text(sym_per_clk, tag)] + [int(v) for v in x.reshape(-1)]
                  + [int(v) for v in y.reshape(-1)])
        rot.append(" ".join(str(v) for v in values))
    fails = [fit.close_line for fit in model.fits if not fit.solved]
    floats = []
    for load in model.loads:
        if load.fit is None:
            continue
        h_float, _ = tgt.float_fit(load.fit)
        floats.append(" ".join([str(load.line + 1), str(load.bank)]
                               + [f"{v:.4f}" for v in h_float.reshape(-1)]))

    (args.out / "rot.txt").parent.mkdir(parents=True, exist_ok=True)
    (args.out / "rot.txt").write_text("\n".join(rot) + "\n")
    (args.out / "fails.txt").write_text("".join(f"{v}\n" for v in fails))
    (args.out / "floats.txt").write_text("".join(f"{v}\n" for v in floats))
    write_common(args.out, sym_per_clk, configs, shown, stim,
                 [1, len(fails), len(floats), int(tgt.FLOAT_TAP_TOL * 1000), tgt.LS_SOLVE_MAX])
    counts = {source: sum(load.source == source for load in model.loads)
              for source in ("fixed", "training", "fitted", "held")}
    print(f"gen_tgt: least squares, SYM_PER_CLK={sym_per_clk}, {len(lines)} lines, "
          f"{len(plan)} superframes, loads {counts}, {len(model.fits)} fits closed, "
          f"unsolvable {sorted(fit.cause for fit in model.fits if not fit.solved)}")
    for message in problems:
        print(f"gen_tgt: outside the floating-point tolerance: {message}", file=sys.stderr)
    return missing + (["floating-point agreement"] if problems else [])


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("--case", choices=("fixed", "ls", "late"), default="fixed")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--reduced", action="store_true")
    args = parser.parse_args()
    sym_per_clk = 2 if args.reduced else 8
    rng = np.random.default_rng([args.seed, sym_per_clk])
    args.out.mkdir(parents=True, exist_ok=True)

    if args.case == "fixed":
        missing = main_fixed(args, rng, sym_per_clk)
    else:
        missing = main_ls(args, rng, sym_per_clk)
    if missing:
        print(f"gen_tgt: not covered: {', '.join(missing)}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
