# =============================================================================
# inp.py : orm_in beat power, loss of signal and blanking
# =============================================================================
"""Transaction-level model of orm_in.

Beats are the valid input beats, counted from 0 after reset.  Samples are
integer arrays of shape (beats, 2 * SYM_PER_CLK, 2), real part first.  The
configuration is given per beat as the committed values in force while the
beat passes the unit.
"""

from dataclasses import dataclass

import numpy as np

from . import fixed

PWR_W         = 16
WINDOW_W      = 31
LOS_SUM_W     = 17
IN_LATENCY    = 6
BLANK_RUN_MAX = 16
LOS_BACK      = 16
HOLD_BEATS    = 15


# =============================================================================
# Beat power
# =============================================================================

def beat_power(samples):
    """Mean of re^2 + im^2 over the samples of each beat, rounded half up."""
    samples = np.asarray(samples, dtype=np.int64)
    count = samples.shape[1]
    total = np.sum(samples[..., 0] ** 2 + samples[..., 1] ** 2, axis=1)
    return (total + count // 2) // count


def leave_pattern(valid):
    """Valid pattern of the beats that leave, by input clock.  Beat j leaves
    with beat j + HOLD_BEATS, IN_LATENCY clocks after that beat is presented,
    and the fixed IN_LATENCY is left out."""
    valid = np.asarray(valid, dtype=bool)
    held = valid.copy()
    held[np.flatnonzero(valid)[:HOLD_BEATS]] = False
    return held


# =============================================================================
# Model
# =============================================================================

@dataclass
class InResult:
    power_x: np.ndarray    # p of every beat
    power_y: np.ndarray
    mean_x: np.ndarray     # o_pwr_x carried by every beat
    mean_y: np.ndarray
    los: np.ndarray
    blank: np.ndarray
    los_event: np.ndarray
    blank_event: np.ndarray
    window_ends: list      # (beat, n, mean_x, mean_y, los) of every window


def window_mean(total, n):
    if n == 0:
        return int(total)
    return (int(total) + (1 << (n - 1))) >> n


def run(x, y, cfg):
    """cfg holds per-beat arrays pwr_window_log2, los_thr, los_hyst,
    blank_thr and blank_run."""
    power_x = beat_power(x)
    power_y = beat_power(y)
    beats = len(power_x)
    if np.any(power_x >= 1 << PWR_W) or np.any(power_y >= 1 << PWR_W):
        raise ValueError("beat power outside 16 bits")

    # power windows and loss of signal
    mean_x = np.zeros(beats, dtype=np.int64)
    mean_y = np.zeros(beats, dtype=np.int64)
    los = np.zeros(beats, dtype=bool)
    window_ends = []
    start = 0
    state = False
    last_x = 0
    last_y = 0
    while start < beats:
        n = int(cfg["pwr_window_log2"][start])
        end = start + (1 << n)
        if end <= beats:
            total_x = int(np.sum(power_x[start:end]))
            total_y = int(np.sum(power_y[start:end]))
            if total_x >= 1 << WINDOW_W or total_y >= 1 << WINDOW_W:
                raise ValueError("window sum outside 31 bits")
            window_x = window_mean(total_x, n)
            window_y = window_mean(total_y, n)
            threshold = int(cfg["los_thr"][end - 1])
            leave = fixed.wrap(threshold + int(cfg["los_hyst"][end - 1]), LOS_SUM_W)
            before = state
            if window_x < threshold or window_y < threshold:
                state = True
            elif window_x > leave and window_y > leave:
                state = False
            los[start:end - 1] = before
            mean_x[start:end - 1] = last_x
            mean_y[start:end - 1] = last_y
            last_x, last_y = window_x, window_y
            los[end - 1] = state
            if state and not before:
                los[max(start, end - LOS_BACK):end] = True
            mean_x[end - 1] = window_x
            mean_y[end - 1] = window_y
            window_ends.append((end - 1, n, window_x, window_y, state))
        else:
            los[start:] = los[start - 1] if start > 0 else False
            mean_x[start:] = last_x
            mean_y[start:] = last_y
        start = end

    # blanking
    # The beat that completes a run also blanks the dark beats before it,
    # at most BLANK_RUN_MAX - 1 of them, so blank_run above the maximum acts
    # as the maximum.
    dark = (power_x < cfg["blank_thr"]) & (power_y < cfg["blank_thr"])
    need = np.minimum(np.asarray(cfg["blank_run"], dtype=np.int64), BLANK_RUN_MAX)
    blank = np.zeros(beats, dtype=bool)
    run_length = 0
    for beat in range(beats):
        run_length = min(run_length + 1, BLANK_RUN_MAX) if dark[beat] else 0
        if need[beat] != 0 and run_length >= need[beat]:
            blank[beat - run_length + 1:beat + 1] = True

    previous_los = np.concatenate(([False], los[:-1]))
    previous_blank = np.concatenate(([False], blank[:-1]))
    return InResult(power_x=power_x, power_y=power_y, mean_x=mean_x, mean_y=mean_y, los=los,
                    blank=blank, los_event=los & ~previous_los,
                    blank_event=blank & ~previous_blank, window_ends=window_ends)
