# =============================================================================
# tgt.py : target sets and branch-metric scales of orm_tgt
# =============================================================================
"""Bit-exact model of orm_tgt in fixed mode and of the training target that
least-squares mode gives while no solver is built.

The sets follow the beats of link D.  A set is loaded on the first beat of a
preamble and on a beat whose epoch differs from the previous beat's; its
taps and state count show on link F on the clock after that beat and its
scales TGT_LAT clocks after that beat.
"""

from dataclasses import dataclass

from . import common_ref
from .cpr import TargetSet

NUM_DIM   = 4
TGT_TAPS  = 3
SCALE_W   = 16
SCALE_MAX = (1 << SCALE_W) - 1
BM_SHIFT  = 21      # 2^11 from 1 / (2 nvar) with 12 fraction bits, 2^10 for S
TGT_LAT   = 8

RECIP_CFG = common_ref.RecipConfig(in_w=16, mant_w=16, table_bits=8, iterations=1)


@dataclass(frozen=True)
class TgtConfig:
    """The orm_tgt fields of one committed set."""

    ls_mode: int = 0
    three_tap: int = 1
    h: tuple = ((128, 64, 32),) * NUM_DIM
    nvar: tuple = (0x0400,) * NUM_DIM
    bm_gain: int = 16
    train_three_tap: int = 1
    train_h: tuple = (128, 64, 32)


def scale(bm_gain, nvar):
    """S = bm_gain / (2 nvar) through the reciprocal, 10 fraction bits."""
    if nvar == 0:
        return SCALE_MAX
    mant, exponent, _ = common_ref.recip(RECIP_CFG, nvar)
    shift = RECIP_CFG.frac + exponent
    value = (bm_gain * (1 << BM_SHIFT) * mant + (1 << (shift - 1))) >> shift
    return min(SCALE_MAX, value)


def target_set(config):
    """The set that a load of this configuration gives."""
    if config.ls_mode:
        three_tap = config.train_three_tap
        rows = (config.train_h,) * NUM_DIM
    else:
        three_tap = config.three_tap
        rows = config.h
    h = tuple(tuple(int(row[k]) if (k < TGT_TAPS - 1 or three_tap) else 0
                    for k in range(TGT_TAPS)) for row in rows)
    scales = tuple(scale(config.bm_gain, config.nvar[d]) for d in range(NUM_DIM))
    return TargetSet(three_tap=int(three_tap), h=h, scale=scales)


def loads(valid, pre, first, epoch):
    """Lines whose beat loads a set: a preamble's first beat, or a beat whose
    epoch differs from the previous beat's."""
    result = []
    previous = None
    for line, (v, p, f, e) in enumerate(zip(valid, pre, first, epoch)):
        if not v:
            continue
        if (p and f) or (previous is not None and e != previous):
            result.append(line)
        previous = e
    return result


def link_f(configs, reset_config, valid, pre, first, epoch):
    """Per line, the two sets that link F shows on that line: taps and state
    count from the loads on earlier lines, scales from the loads at least
    TGT_LAT lines earlier.  Returns (taps sets, scales) per line."""
    initial = target_set(reset_config)
    taps = [initial, initial]
    scales = [initial.scale, initial.scale]
    pending = []
    shown = []
    load_lines = set(loads(valid, pre, first, epoch))
    for line in range(len(valid)):
        while pending and pending[0][0] <= line:
            _, bank, values = pending.pop(0)
            scales[bank] = values
        shown.append((tuple(taps), tuple(scales)))
        if line in load_lines:
            bank = epoch[line] & 1
            new = target_set(configs[line])
            taps[bank] = new
            pending.append((line + TGT_LAT, bank, new.scale))
    return shown
