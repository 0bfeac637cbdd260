# =============================================================================
# test_fast_paths.py : self-tests of the model's alternative array paths
# =============================================================================

import numpy as np

from ormoc import bcjr
from ormoc import frame
from ormoc import meq


def detect_inputs(rng, items):
    samples = rng.integers(-2048, 2048, (items, frame.SEG_SYM))
    hist = rng.integers(0, bcjr.PAM_LEVELS, (items, 2))
    pilots = rng.integers(0, bcjr.PAM_LEVELS, (items, frame.PILOT_SYM))
    taps = rng.integers(-512, 512, (items, 3))
    scale = rng.integers(0, 1 << bcjr.SCALE_W, items)
    return samples, hist, pilots, taps, scale


def test_detector_paths_agree():
    # one reduction per step against four elementwise minimums, and the
    # candidate spreads in one block against one step a block
    rng = np.random.default_rng(12)
    saved = bcjr.FEW_ITEMS, bcjr.SPREAD_BLOCK
    try:
        for items in (1, 3, 20):
            for memory in (1, 2):
                inputs = detect_inputs(rng, items)
                results = []
                for few, block in ((1 << 20, 1 << 20), (0, 1)):
                    bcjr.FEW_ITEMS, bcjr.SPREAD_BLOCK = few, block
                    results.append(bcjr._detect_memory(*inputs, memory))
                for name in ("symbol_metrics", "forward_peak", "backward_peak",
                             "candidate_spread", "state_spread"):
                    assert np.array_equal(getattr(results[0], name),
                                          getattr(results[1], name)), (items, memory, name)
    finally:
        bcjr.FEW_ITEMS, bcjr.SPREAD_BLOCK = saved


def test_windows_read_zero_outside_the_samples():
    rng = np.random.default_rng(4)
    cases = [(count, rng.integers(0, count, 9)) for count in (1, 6, 11, 40)]
    # centres clear of both ends, and runs that reach one end only
    cases += [(40, np.array(centres)) for centres in ((5, 20, 34), (0, 3, 20), (20, 35, 39))]
    for count, centres in cases:
        samples = rng.integers(-500, 500, (count, 2))
        windows = meq.windows(samples, centres)
        for row, centre in enumerate(centres):
            for k in range(meq.FIR_TAPS):
                index = centre + meq.FIR_CENTRE - k
                wanted = samples[index] if 0 <= index < count else (0, 0)
                assert tuple(windows[row, k]) == tuple(wanted), (count, centre, k)
