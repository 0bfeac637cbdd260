# =============================================================================
# test_bcjr_dec.py : self-tests of the detector's hard decisions
# =============================================================================

import numpy as np

from ormoc import bcjr
from ormoc import fixed
from ormoc import frame


def test_outer_run_decides_plus_three():
    # target (1, 0.5, 0.25) on a run of +3: y = 5.25 and the cheapest level is +3
    taps = bcjr.quantize_taps(np.array([[1.0, 0.5, 0.25]]))
    levels = np.full((1, 1, frame.SEG_SYM + 2), bcjr.LEVEL_P3, dtype=np.int64)
    samples = bcjr.channel(levels, taps[None] / 2.0 ** bcjr.TGT_FRAC, np.zeros((1, 1)),
                           np.random.default_rng(0))
    assert np.all(samples == fixed.quantize(5.25, bcjr.SYM_FRAC, bcjr.SYM_W))
    scale = np.array([8 << bcjr.SCALE_FRAC])
    result = bcjr.detect(samples[0], levels[0, :, :2], levels[0, :, 2 + frame.DATA_SYM:],
                         taps, scale, np.array([True]))
    decided = bcjr.decisions(result.symbol_metrics)
    assert np.all(decided == bcjr.LEVEL_P3)

    # the largest metric would pick -3, the case that costs were read as scores
    assert np.all(np.argmax(result.symbol_metrics[0, :frame.DATA_SYM], axis=1)
                  == bcjr.LEVEL_M3)


def test_ties_go_to_lower_level():
    metrics = np.array([[0, 0, 5, 5], [7, 0, 0, 3], [9, 9, 0, 0], [0, 1023, 1023, 0],
                        [4, 4, 4, 4], [1, 0, 2, 0]])
    assert bcjr.decisions(metrics).tolist() == [0, 1, 2, 0, 0, 1]


def test_noiseless_random_levels():
    rng = np.random.default_rng(11)
    for three_tap, row in ((True, (1.0, 0.5, 0.25)), (False, (1.0, 0.5, 0.0))):
        count = 6
        levels = bcjr.random_levels(rng, count, bcjr.preamble_hist())
        taps = np.tile(row, (count, bcjr.NUM_DIM, 1))
        samples = bcjr.channel(levels, taps, np.zeros((count, bcjr.NUM_DIM)), rng)
        target = bcjr.TargetSet(three_tap, bcjr.quantize_taps(np.tile(row, (bcjr.NUM_DIM, 1))),
                                np.full(bcjr.NUM_DIM, 4 << bcjr.SCALE_FRAC))
        segments = bcjr.make_segments(levels, samples)
        result = bcjr.detect(*bcjr.items(segments, [target] * count))
        decided = bcjr.decisions(result.symbol_metrics)
        assert np.array_equal(decided, levels[:, :, 2:].reshape(-1, frame.SEG_SYM))
