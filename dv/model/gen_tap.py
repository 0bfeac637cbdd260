#!/usr/bin/env python3
# =============================================================================
# gen_tap.py : stimulus and expected outputs of the orm_tap testbench
# =============================================================================
"""Writes the files that tb_orm_tap reads, one value a token.

meta.txt           SYM_PER_CLK, clocks, swaps, done and fail events, coarse
                   requests, level checks
stim.txt           one line a clock from the first clock after reset:
                   i_valid, i_tag (hex), i_stream_end, i_coarse_valid,
                   i_coarse_df, i_coarse_epoch, the committed mu_acq_log2,
                   acq_max_pass, acq_mse_thr, train_three_tap, train_h[0..2],
                   level check flag, then the X and Y samples 0 to
                   2 * SYM_PER_CLK - 1, real part then imaginary part
expect_swaps.txt   one line a swap that orm_meq carries out: segment ID,
                   quality, o_mse of its pass, then the standby set h[p][q][k]
                   for p, q and k in that order, real part then imaginary part
expect_events.txt  1 for o_ev_acq_done and 2 for o_ev_acq_fail, in order
expect_levels.txt  o_retrain and whether o_swap_req must be low, at each clock
                   whose check flag is set

The bench stands in for orm_meq: it acknowledges a request on the clock
after the first beat of the named segment enters.  Link C comes from the
orm_cfo model of channel beats, and each coarse estimate reaches the unit
COARSE_DELAY clocks after the last beat of its preamble.
"""

import argparse
import pathlib
import sys
from dataclasses import dataclass, field

import numpy as np

import gen_cfo
from ormoc import cfo
from ormoc import meq
from ormoc import tap

CASES = ("acq", "fail")

LEAD_CLOCKS   = 16
STREAM_GAP    = 40
END_DELAY     = 2
LEVEL_CHECK   = 12
DRAIN_CLOCKS  = 60
COARSE_DELAY  = 19
STALE_DELAY   = 12
MHZ           = 1e6


# =============================================================================
# Cases
# =============================================================================

@dataclass
class StreamSpec:
    offset_hz: float
    superframes: int
    end_segments: int
    cfg: list                       # one dict a superframe
    seed: int
    stale: list = field(default_factory=list)  # superframes with a stale estimate first


def last_slot(g, passes):
    return tap.ACQ_FIRST_SLOT[g.sym_per_clk] + (passes - 1) * tap.ACQ_SLOT_STEP[g.sym_per_clk]


def case_specs(name, g):
    default = dict(tap.DEFAULT_CFG)
    if name == "acq":
        cut = dict(default, acq_mse_thr=0)
        two_tap = dict(default, train_three_tap=0, train_h0=120, train_h1=70, train_h2=-300,
                       acq_mse_thr=0x0300)
        return [StreamSpec(250 * MHZ, 1, last_slot(g, 8) + 3, [default], 31),
                StreamSpec(-180 * MHZ, 1, last_slot(g, 2) + 1, [cut], 32),
                StreamSpec(0.0, 1, last_slot(g, 8) + 2, [two_tap], 33)]
    limit = dict(default, acq_mse_thr=0, acq_max_pass=3, mu_acq_log2=6)
    single = dict(default, acq_mse_thr=0xFFFF, acq_max_pass=0, mu_acq_log2=11)
    return [StreamSpec(120 * MHZ, 2, last_slot(g, 1) + 3, [limit, single], 34, stale=[1])]


@dataclass
class Case:
    geometry: cfo.Geometry
    streams: list                  # link C Beats
    cfg: list                      # per stream, dict of arrays by beat
    coarse: list                   # tap.Coarse, the stale ones included
    stale: set


def build_case(name, g, seed):
    rng = np.random.default_rng(seed * 7907 + CASES.index(name))
    epoch = 1
    raw_streams = []
    requests = []
    cfg = []
    for number, spec in enumerate(case_specs(name, g)):
        matched = [1] * spec.superframes
        tags, pilots, hist = cfo.stream_tags(g, rng, spec.superframes, epoch, matched,
                                             spec.end_segments)
        epoch = (epoch + spec.superframes) % 4
        source = gen_cfo.Stream(spec.offset_hz, spec.superframes, spec.end_segments, matched,
                                [cfo.SYNC_VERIFY], seed * 100 + spec.seed)
        x, y = gen_cfo.channel_beats(g, source, len(tags))
        raw_streams.append(cfo.Beats(tags, pilots, hist, x, y))
        starts = gen_cfo.segment_starts(raw_streams[-1])
        for index in range(1, spec.superframes):
            requests.append((number, int(starts[(index - 1) * cfo.SEG_PER_SF + 100])))
        table = {key: np.array([sf[key] for sf in spec.cfg]) for key in tap.CFG_FIELDS}
        cfg.append({key: np.repeat(values, g.sf_beats)[:len(tags)]
                    for key, values in table.items()})

    kp_ki = [np.tile([0x10, 0x02], (len(beats), 1)) for beats in raw_streams]
    derotated = cfo.run(g, raw_streams, kp_ki, requests)
    coarse = []
    stale = set()
    for number, spec in enumerate(case_specs(name, g)):
        for df, item_epoch, stream, b in derotated.coarse:
            if stream != number:
                continue
            index = b // g.sf_beats
            if index in spec.stale:
                stale_item = tap.Coarse(stream, b, df, (item_epoch - 1) % 4)
                coarse.append(stale_item)
                stale.add(len(coarse) - 1)
            coarse.append(tap.Coarse(stream, b, df, item_epoch))
    return Case(g, derotated.streams, cfg, coarse, stale)


# =============================================================================
# Placement and files
# =============================================================================

def place(case, gaps, seed):
    g = case.geometry
    line = gen_cfo.Timeline(np.random.default_rng(seed + 31), gaps)
    line.idle(LEAD_CLOCKS, valid=0)
    ends = []
    for number, beats in enumerate(case.streams):
        clocks = line.stream(len(beats))
        for b, clock in enumerate(clocks):
            line.lines[clock]["beat"] = (number, b)
        line.idle(END_DELAY, valid=0)
        line.lines[-1]["stream_end"] = 1
        ends.append(len(line.lines) - 1)
        line.idle(STREAM_GAP, valid=0)
    line.idle(DRAIN_CLOCKS, valid=0)

    # a stale estimate comes first, the real one COARSE_DELAY clocks after the preamble
    for number, item in enumerate(case.coarse):
        delay = STALE_DELAY if number in case.stale else COARSE_DELAY
        clock = line.beat_clock[item.stream][item.beat] + delay
        if "coarse" in line.lines[clock]:
            raise AssertionError("two estimates on one clock")
        line.lines[clock]["coarse"] = item

    # the committed cfg changes one clock before a preamble enters
    cfg_now = {key: int(case.cfg[0][key][0]) for key in tap.CFG_FIELDS}
    for number, beats in enumerate(case.streams):
        clocks = line.beat_clock[number]
        for b in np.flatnonzero((beats.tags[:, 0] == 1) & (beats.tags[:, 1] == 1)):
            line.lines[clocks[b] - 1]["cfg_change"] = {
                key: int(case.cfg[number][key][b]) for key in tap.CFG_FIELDS}
    for entry in line.lines:
        cfg_now = entry.get("cfg_change", cfg_now)
        entry["cfg"] = cfg_now
    return line, ends


def level_checks(case, line, ends, result):
    """o_retrain where it is settled, o_swap_req low after every stream end."""
    g = case.geometry
    guard = 2 * tap.ACQ_SLOT_STEP[g.sym_per_clk] * g.seg_beats
    for number, beats in enumerate(case.streams):
        clocks = line.beat_clock[number]
        level = result.retrain[number]
        for b in np.flatnonzero((beats.tags[:, 2] == 1) & (beats.tags[:, 0] == 0)):
            window = level[max(0, b - guard):b + guard + 1]
            if np.all(window == level[b]):
                line.lines[clocks[b]]["check"] = (int(level[b]), 0)
        line.lines[ends[number] + LEVEL_CHECK]["check"] = (0, 1)


def write_files(out, case, line, result):
    g = case.geometry
    out.mkdir(parents=True, exist_ok=True)
    packed = [beats.packed(g) for beats in case.streams]
    levels = []
    with open(out / "stim.txt", "w") as handle:
        for entry in line.lines:
            values = [entry["valid"]]
            beat = entry.get("beat")
            values.append(f"{packed[beat[0]][beat[1]]:x}" if beat else "0")
            item = entry.get("coarse")
            values += [entry.get("stream_end", 0), int(item is not None),
                       item.df if item else 0, item.epoch if item else 0]
            values += [entry["cfg"][key] for key in tap.CFG_FIELDS]
            check = entry.get("check")
            values.append(int(check is not None))
            if check is not None:
                levels.append(f"{check[0]} {check[1]}")
            if beat:
                values += [int(v) for v in case.streams[beat[0]].x[beat[1]].ravel()]
                values += [int(v) for v in case.streams[beat[0]].y[beat[1]].ravel()]
            else:
                values += [0] * (4 * g.samples)
            handle.write(" ".join(str(v) for v in values) + "\n")

    swaps = []
    for swap in result.swaps:
        values = [swap.seg_id, swap.good, swap.mse] + [int(v) for v in swap.taps.ravel()]
        swaps.append(" ".join(str(v) for v in values))
    events = ["1" if name == "done" else "2" for name in result.events]
    texts = {"expect_swaps.txt": swaps, "expect_events.txt": events,
             "expect_levels.txt": levels}
    for name, rows in texts.items():
        (out / name).write_text("".join(row + "\n" for row in rows))
    counts = [g.sym_per_clk, len(line.lines), len(swaps), len(events), len(result.coarse_req),
              len(levels)]
    (out / "meta.txt").write_text(" ".join(str(v) for v in counts) + "\n")
    return texts


def complex_passes(case, coarse, cfg, count):
    """MSE of the first passes from complex arithmetic, for comparison."""
    g = case.geometry
    beats = case.streams[coarse.stream]
    start = coarse.beat - g.pre_beats + 1
    pols = []
    for name in ("x", "y"):
        capture = getattr(beats, name)[start:coarse.beat + 1].reshape(-1, 2)
        rotated = tap.rotate_capture(capture, coarse.df).astype(np.float64)
        pols.append(rotated[:, 0] + 1j * rotated[:, 1])
    levels = tap.preamble_levels()
    corners = levels[..., 0] + 1j * levels[..., 1]
    train = [cfg["train_h0"], cfg["train_h1"]] + ([cfg["train_h2"]] if cfg["train_three_tap"] else [])
    m = np.arange(tap.SYM_FIRST, tap.SYM_LAST + 1)
    target = sum(gain * corners[:, m - j] for j, gain in enumerate(train))
    h = meq.initial_taps().astype(np.float64)
    h = h[..., 0] + 1j * h[..., 1]
    shift = cfg["mu_acq_log2"] + tap.MU_BASE
    result = []
    for _ in range(count):
        error = np.zeros((2, len(m)), dtype=np.complex128)
        for p in range(2):
            total = sum(np.convolve(pols[q], h[p, q])[2 * m + meq.FIR_CENTRE] for q in range(2))
            out = np.clip(np.floor((total.real + 256) / 512), -2048, 2047) \
                + 1j * np.clip(np.floor((total.imag + 256) / 512), -2048, 2047)
            error[p] = target[p] - 2 * out
        power = np.sum(np.abs(error) ** 2)
        result.append(int(min(65535, np.floor((power + 4096) / 8192))))
        new = h.copy()
        for p in range(2):
            for q in range(2):
                for k in range(meq.FIR_TAPS):
                    grad = np.sum(error[p] * np.conj(pols[q][2 * m + meq.FIR_CENTRE - k]))
                    step = (np.floor((grad.real + 2 ** (shift - 1)) / 2 ** shift)
                            + 1j * np.floor((grad.imag + 2 ** (shift - 1)) / 2 ** shift))
                    value = h[p, q, k] + step
                    new[p, q, k] = (np.clip(value.real, -32768, 32767)
                                    + 1j * np.clip(value.imag, -32768, 32767))
        h = new
    return result


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("--case", required=True, choices=CASES)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--reduced", action="store_true")
    parser.add_argument("--gaps", action="store_true", help="random input bubbles")
    args = parser.parse_args()

    g = cfo.Geometry(2 if args.reduced else 8)
    case = build_case(args.case, g, args.seed)
    result = tap.run(g, case.streams, case.cfg, case.coarse)
    line, ends = place(case, args.gaps, args.seed)
    level_checks(case, line, ends, result)
    write_files(args.out, case, line, result)

    outcomes = [[p.outcome[0] for p in passes] for passes in result.acquisitions]
    mse = [[p.mse for p in passes] for passes in result.acquisitions]
    errors = []
    first = next(item for number, item in enumerate(case.coarse) if number not in case.stale)
    cfg = {key: int(case.cfg[first.stream][key][first.beat]) for key in tap.CFG_FIELDS}
    if complex_passes(case, first, cfg, len(mse[0])) != mse[0]:
        errors.append("the first acquisition differs from complex arithmetic")
    if args.case == "acq":
        reached = len(outcomes[0]) + 2 + len(outcomes[2])
        if outcomes[0][-1] != "a" or outcomes[2][-1] != "a":
            errors.append("an acquisition of the case does not converge")
        if outcomes[1][:2] != ["c", "c"] or len(result.swaps) != reached:
            errors.append("the cut acquisition does not end after two swaps")
        if result.events != ["done", "done"] or result.coarse_req:
            errors.append(f"events {result.events}, the case is written for two acquisitions")
    else:
        if outcomes != [["c", "c", "f"], ["a"]]:
            errors.append(f"outcomes {outcomes}, the case is written for ccf then a")
        if result.events != ["fail", "done"] or len(result.coarse_req) != 2:
            errors.append("the case is written for a failure, a stale estimate and a success")
        extremes = [int(np.max(np.abs(swap.taps))) for swap in result.swaps]
        if (1 << (meq.TAP_W - 1)) not in extremes or (1 << tap.MSE_W) - 1 not in mse[0]:
            errors.append("the failing passes no longer saturate the taps and the MSE")
    for message in errors:
        print(f"gen_tap: {message}")
    print(f"gen_tap: {args.case} SYM_PER_CLK={g.sym_per_clk}, {len(line.lines)} clocks, "
          f"{len(result.swaps)} swaps, events {result.events}, "
          f"{len(result.coarse_req)} coarse requests, MSE {mse}")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
