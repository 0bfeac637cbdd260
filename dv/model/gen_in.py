#!/usr/bin/env python3
# =============================================================================
# gen_in.py : stimulus and expected outputs of the orm_in testbench
# =============================================================================
"""Writes the files that tb_orm_in reads, decimal, one value a token.

meta.txt    SYM_PER_CLK, stimulus lines, expected lines
stim.txt    one line a clock: i_rx_valid, pwr_window_log2, los_thr, los_hyst,
            blank_thr, blank_run, then for X and then Y the samples 0 to
            2 * SYM_PER_CLK - 1, real part then imaginary part
expect.txt  one line a clock from the first clock after reset: o_valid,
            o_los, o_blank, o_los_event, o_blank_event, the window means X
            and Y after the input beat of the same line (which the testbench
            delays by the measured latency), then the samples as in stim.txt
            (zero on bubbles)

Beat k leaves inp.IN_LATENCY clocks after input beat k + inp.HOLD_BEATS is
presented, so the last inp.HOLD_BEATS beats stay in the unit.

Configuration changes fall inside runs of bubbles longer than the unit's
latency, so no beat is in flight when one is made.
"""

import argparse
import math
import pathlib
import sys

import numpy as np

from ormoc import inp

BUILDS = {"full": 8, "reduced": 2}
CASES  = ("windows", "los", "blank", "runs", "los_back")

SAMPLE_MAX      = 127
SAMPLE_MIN      = -128
QUIET_GAP       = 16
BRIGHT          = 4000.0
LOOK_BACK       = 16
DRAIN           = inp.IN_LATENCY + 4
GAP_PROBABILITY = 0.1
GAP_MAX         = 4

DEFAULT_CFG = {"pwr_window_log2": 6, "los_thr": 0x100, "los_hyst": 0x100,
               "blank_thr": 0x80, "blank_run": 16}
CFG_FIELDS = tuple(DEFAULT_CFG)


# =============================================================================
# Beat content
# =============================================================================

def beats_at_power(rng, count, samples, power, spread=0.5):
    """Random samples whose mean power per sample is near power."""
    if power <= 0:
        return np.zeros((count, samples, 2), dtype=np.int64)
    amplitude = np.sqrt(power / 2.0)
    scale = amplitude * (1.0 + spread * (rng.random((count, 1, 1)) - 0.5))
    values = np.rint(rng.normal(size=(count, samples, 2)) * scale)
    return np.clip(values, SAMPLE_MIN, SAMPLE_MAX).astype(np.int64)


def beat_with_power(level, samples):
    """One beat whose power is exactly level, by squares taken greedily."""
    parts = np.zeros(2 * samples, dtype=np.int64)
    remaining = level * samples
    for index in range(2 * samples):
        parts[index] = min(math.isqrt(remaining), SAMPLE_MAX)
        remaining -= int(parts[index]) ** 2
    if remaining != 0:
        raise ValueError(f"no beat of power {level}")
    return parts.reshape(1, samples, 2)


class Stream:
    """Valid beats with their per-beat configuration, and the clock plan."""

    def __init__(self, rng, samples):
        self.rng = rng
        self.samples = samples
        self.x = []
        self.y = []
        self.cfg = dict(DEFAULT_CFG)
        self.beat_cfg = {field: [] for field in CFG_FIELDS}
        self.lines = []   # (valid, cfg dict) per clock
        self.blank_want = []   # flags that the case is built to give, per beat
        self.los_want = []

    def add(self, x, y):
        for beat in range(len(x)):
            if self.rng.random() < GAP_PROBABILITY:
                for _ in range(int(self.rng.integers(1, GAP_MAX + 1))):
                    self.lines.append((0, dict(self.cfg)))
            self.lines.append((1, dict(self.cfg)))
            self.x.append(x[beat])
            self.y.append(y[beat])
            for field in CFG_FIELDS:
                self.beat_cfg[field].append(self.cfg[field])

    def power(self, count, power_x, power_y=None, spread=0.5):
        power_y = power_x if power_y is None else power_y
        self.add(beats_at_power(self.rng, count, self.samples, power_x, spread),
                 beats_at_power(self.rng, count, self.samples, power_y, spread))

    def change(self, **fields):
        half = QUIET_GAP // 2
        for _ in range(half):
            self.lines.append((0, dict(self.cfg)))
        self.cfg.update(fields)
        for _ in range(QUIET_GAP - half):
            self.lines.append((0, dict(self.cfg)))

    def window_left(self):
        """Beats still needed to close the window in progress."""
        start = 0
        window_log2 = self.beat_cfg["pwr_window_log2"]
        while start < len(window_log2):
            start += 1 << window_log2[start]
        return start - len(window_log2)

    def beats(self):
        return len(self.x)

    def arrays(self):
        return (np.array(self.x, dtype=np.int64), np.array(self.y, dtype=np.int64),
                {field: np.array(values, dtype=np.int64)
                 for field, values in self.beat_cfg.items()})


# =============================================================================
# Cases
# =============================================================================

def case_windows(stream, rng):
    """Window lengths changed between and inside windows, power levels from
    silence to full scale."""
    stream.change(los_thr=0x40, los_hyst=0x20, blank_run=0)
    for n in (0, 1, 3, 2, 5, 0, 7, 4, 9, 6):
        windows = 3 if n < 7 else 2
        for _ in range(windows):
            stream.power(1 << n, float(rng.uniform(0, 3000)), float(rng.uniform(0, 3000)))
        # part of a window, then a change that waits for the next window
        stream.power(int(rng.integers(1, (1 << n) + 1)), float(rng.uniform(0, 500)))
        stream.change(pwr_window_log2=int(rng.integers(0, 10)))
        stream.power(int(rng.integers(1, 40)), float(rng.uniform(0, 3000)))
        stream.change(pwr_window_log2=n)
        stream.power(int(rng.integers(1, 40)), float(rng.uniform(0, 3000)))

    # full-scale beats reach the largest power, mean and window sum
    stream.change(pwr_window_log2=3)
    full = np.full((24, stream.samples, 2), SAMPLE_MIN, dtype=np.int64)
    stream.add(full, full)
    stream.power(40, 100.0)
    stream.power(stream.window_left(), 100.0)
    stream.change(pwr_window_log2=15)
    full = np.full((1 << 15, stream.samples, 2), SAMPLE_MIN, dtype=np.int64)
    stream.add(full, full)
    stream.change(pwr_window_log2=1)
    stream.power(8, 100.0)


def case_los(stream, rng):
    """Entry, hold inside the hysteresis band, exit, one polarization low,
    threshold changes and the events."""
    thr = 0x200
    hyst = 0x100
    stream.change(pwr_window_log2=3, los_thr=thr, los_hyst=hyst, blank_run=0)
    for _ in range(3):
        stream.power(64, 4 * thr)
        stream.power(32, thr / 4)                        # enter
        stream.power(40, thr + hyst / 2, spread=0.05)    # hold inside the band
        stream.power(40, 3 * thr)                        # leave
        stream.power(24, 3 * thr, thr / 3)               # one polarization low
        stream.power(24, 3 * thr, thr + hyst / 2, spread=0.05)
        stream.power(24, 3 * thr)
        stream.power(int(rng.integers(8, 30)), float(rng.uniform(0, 2 * thr)))

    # band edges: exactly los_thr stays, exactly los_thr + los_hyst stays
    stream.change(pwr_window_log2=0)
    for level in (thr, thr + hyst, thr - 1, thr + hyst, thr + hyst + 1, thr):
        edge = beat_with_power(level, stream.samples)
        stream.add(edge, edge)
        stream.add(edge, edge)

    # hysteresis of zero, a sum at the top of 16 bits, and silence
    stream.change(pwr_window_log2=2, los_thr=0x300, los_hyst=0)
    stream.power(16, 0x300 * 2)
    stream.power(16, 0x300 / 2)
    stream.power(16, 0x300 * 2)
    stream.change(los_thr=0x8000, los_hyst=0xFFFF)
    stream.power(16, 0x8000)
    stream.power(16, 3000.0)
    stream.change(los_thr=0x0, los_hyst=0x10)
    stream.power(16, 0)
    stream.power(16, 200.0)
    stream.change(los_thr=0x10, los_hyst=0x10)
    stream.power(16, 0)
    stream.power(16, 200.0)


def case_blank(stream, rng):
    """Dark runs around blank_run, blank_run of 255 acting as 16, blank_run of
    0 and 1, one polarization dark, threshold changes."""
    stream.change(pwr_window_log2=4, los_thr=0x20, los_hyst=0x10, blank_thr=0x80,
                  blank_run=16)
    for run_length in (15, 16, 17, 1, 40):
        stream.power(20, 2000.0)
        stream.power(run_length, 0x80 / 8)
    stream.power(10, 2000.0)
    stream.power(30, 0x80 / 8, 2000.0)          # X dark only
    stream.power(10, 2000.0)

    stream.change(blank_run=255)
    stream.power(300, 4.0)                       # longer than any run counted
    stream.power(5, 2000.0)
    stream.power(254, 4.0)
    stream.power(5, 2000.0)

    stream.change(blank_run=1)
    for _ in range(12):
        stream.power(int(rng.integers(1, 6)), 2000.0)
        stream.power(int(rng.integers(1, 4)), 2.0)

    stream.change(blank_run=0)
    stream.power(40, 2.0)
    stream.change(blank_run=3)
    stream.power(6, 2.0)                         # run already long
    stream.power(6, 2000.0)

    # threshold edge: a beat exactly at blank_thr is not dark
    stream.change(blank_thr=0x200, blank_run=2)
    level = np.zeros((1, stream.samples, 2), dtype=np.int64)
    level[0, :, 0] = 16                          # 256 per sample
    level[0, :, 1] = 16                          # 512 per sample
    low = level.copy()
    low[0, 0, 1] = 15                            # a little below
    for beats in (level, low, low, low, level, low, level):
        stream.add(beats, beats)
    stream.power(10, 2000.0)
    stream.change(blank_thr=0)
    stream.power(20, 0)
    stream.change(blank_thr=0xFFFF, blank_run=8)
    stream.power(20, 20000.0)


def case_runs(stream, rng):
    """Dark runs of exactly min(blank_run, 16) beats and one beat shorter,
    for blank_run from 1 to 16 and above 16, between bright beats.  Loss of
    signal stays clear, so every flag comes from blanking."""
    stream.change(pwr_window_log2=4, los_thr=0, los_hyst=0x10, blank_thr=0x80)
    for blank_run in (16, 1, 2, 3, 5, 8, 15, 17, 40, 255, 16):
        stream.change(blank_run=blank_run)
        need = min(blank_run, LOOK_BACK)
        lengths = [need, need - 1, need, need + int(rng.integers(1, 6)), need - 1]
        for length in lengths:
            stream.power(int(rng.integers(2, 9)), BRIGHT)
            start = stream.beats()
            stream.power(length, 0)
            if length >= need:
                stream.blank_want += range(start, start + length)
    stream.power(8, BRIGHT)
    stream.change(blank_run=0)
    stream.power(40, 0)
    stream.power(8, BRIGHT)


def case_los_back(stream, rng):
    """Loss of signal entered at the end of windows of 1 to 256 beats, so
    that the windows up to 16 beats are flagged whole and the longer ones
    on their last 16 beats.  Blanking is off."""
    stream.change(los_thr=0x100, los_hyst=0x100, blank_run=0)
    for n in (0, 1, 2, 3, 4, 5, 6, 8, 3):
        stream.change(pwr_window_log2=n)
        stream.power(stream.window_left(), BRIGHT)
        length = 1 << n
        for _ in range(2):
            stream.power(length, BRIGHT)

        # entry, by a window that is dark from a random beat on
        start = stream.beats()
        lit = int(rng.integers(0, length // 8 + 1))
        stream.power(lit, 100.0)
        stream.power(length - lit, 0)
        stream.los_want += range(start + length - min(length, LOOK_BACK), start + length)

        # held by a second low window, left at the end of the first bright one
        stream.power(length, 0)
        stream.los_want += range(start + length, start + 3 * length - 1)
        stream.power(length, BRIGHT)
    stream.power(16, BRIGHT)


# =============================================================================
# Files
# =============================================================================

def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("--case", required=True, choices=CASES)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--build", choices=sorted(BUILDS), default="full")
    args = parser.parse_args()
    rng = np.random.default_rng([args.seed, CASES.index(args.case)])

    sym_per_clk = BUILDS[args.build]
    samples = 2 * sym_per_clk
    stream = Stream(rng, samples)
    {"windows": case_windows, "los": case_los, "blank": case_blank, "runs": case_runs,
     "los_back": case_los_back}[args.case](stream, rng)
    x, y, cfg = stream.arrays()
    result = inp.run(x, y, cfg)
    blank_want = np.zeros(len(x), dtype=bool)
    blank_want[stream.blank_want] = True
    los_want = np.zeros(len(x), dtype=bool)
    los_want[stream.los_want] = True

    # the case must reach what it is for
    checks = {
        "windows": len(result.window_ends) > 20
                   and any(end[1] == 15 and end[2] == 1 << 15 for end in result.window_ends),
        "los": np.sum(result.los_event) >= 3 and np.any(result.los[:-1] & ~result.los[1:]),
        "blank": np.sum(result.blank_event) >= 4,
        "runs": np.array_equal(result.blank, blank_want) and not np.any(result.los),
        "los_back": np.array_equal(result.los, los_want) and not np.any(result.blank),
    }
    if not checks[args.case]:
        sys.exit(f"gen_in: case {args.case} does not reach its goal")

    args.out.mkdir(parents=True, exist_ok=True)
    num_lines = len(stream.lines)
    expect_lines = num_lines + DRAIN

    with open(args.out / "stim.txt", "w") as handle:
        beat = 0
        for valid, line_cfg in stream.lines:
            values = [valid] + [line_cfg[field] for field in CFG_FIELDS]
            if valid:
                values += list(x[beat].ravel()) + list(y[beat].ravel())
                beat += 1
            else:
                values += [0] * (4 * samples)
            handle.write(" ".join(str(int(value)) for value in values) + "\n")

    # outputs by clock, the beat of input line c on line c + latency; the
    # mean power columns belong to input line c itself
    mean_after = np.zeros((expect_lines, 2), dtype=np.int64)
    beat = 0
    for line in range(expect_lines):
        if line < num_lines and stream.lines[line][0] == 1:
            mean_after[line] = (result.mean_x[beat], result.mean_y[beat])
            beat += 1
        elif line > 0:
            mean_after[line] = mean_after[line - 1]
    if not np.any(mean_after[:num_lines]):
        sys.exit("gen_in: no window mean differs from zero")

    # input beat index of every stimulus line, -1 on bubbles
    line_beat = np.cumsum([valid for valid, _ in stream.lines]) - 1
    line_beat[[valid == 0 for valid, _ in stream.lines]] = -1

    with open(args.out / "expect.txt", "w") as handle:
        held = [0, 0]
        beat = 0
        for line in range(expect_lines):
            source = line - inp.IN_LATENCY
            valid = 0 <= source < num_lines and line_beat[source] >= inp.HOLD_BEATS
            means = [int(value) for value in mean_after[line]]
            if valid:
                held = [int(result.los[beat]), int(result.blank[beat])]
                values = [1, held[0], held[1], int(result.los_event[beat]),
                          int(result.blank_event[beat])] + means
                values += list(x[beat].ravel()) + list(y[beat].ravel())
                beat += 1
            else:
                values = [0, held[0], held[1], 0, 0] + means + [0] * (4 * samples)
            handle.write(" ".join(str(int(value)) for value in values) + "\n")

    with open(args.out / "meta.txt", "w") as handle:
        handle.write(f"{sym_per_clk} {num_lines} {expect_lines}\n")

    print(f"gen_in: {args.case} {args.build}, {len(x)} beats, {num_lines} clocks, "
          f"{len(result.window_ends)} windows, {int(np.sum(result.los_event))} loss events, "
          f"{int(np.sum(result.blank_event))} blank events")


if __name__ == "__main__":
    main()
