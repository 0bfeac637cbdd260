#!/usr/bin/env python3
# =============================================================================
# gen_top.py : stimulus and expected packets of the top-level testbench
# =============================================================================
"""Writes the files that tb_orm_top reads, one value a token.

meta.txt    decimal: SYM_PER_CLK, stimulus lines, packets, packets of group
            0, packets of group 0 that must arrive before the reset, reset
            line, reset clocks, TREADY mode, TREADY percent, TREADY seed,
            random TREADY from line, to line, TREADY low from line, for
            clocks, latency limit (0 to report only), CNT_DROP check, APB
            operations
stim.txt    one line a clock after the setup accesses, decimal: valid, then
            for X and then Y, sample 0 to 2 * SYM_PER_CLK - 1, re then im
apb.txt     one access a line, decimal except the data: stimulus line (-1
            before the first line), 1 for a write or 0 for a read, byte
            address, write data or expected read data in hex
expect.txt  per packet a line of decimals: group, superframe, segment,
            TUSER, input line of data symbol 0, input line of data symbol
            92, beats; then one line a beat: TDATA and TKEEP in hex, TLAST

Group 0 holds the packets from the first reset, group 1 those after the
reset in mid-traffic.  The process exits with status 1 when a case misses
the condition it exists for.
"""

import argparse
import pathlib
import sys
import time

import numpy as np

from ormoc import chain
from ormoc import channel
from ormoc import cpr
from ormoc import csr
from ormoc import frame
from ormoc import frm
from ormoc import inp
from ormoc import llr
from ormoc import mon
from ormoc import tap
from ormoc import tgt

# =============================================================================
# Constants
# =============================================================================

LEAD_SYMBOLS   = 300
LATENCY_LIMIT  = 400
COMMIT_MARGIN  = 600
RESET_CLOCKS   = 16
READY_PERCENT  = 70
GAP_PROB       = 0.08
GAP_MAX        = 4
APB_CLOCKS     = 3

# Clocks before the reset by which a packet's last data symbol must have
# entered for the packet to be required, about twice the latency
REQUIRED_MARGIN = {2: 1200, 8: 700}

TREADY_ALWAYS  = 0
TREADY_PATTERN = 1

ADDR_CTRL    = csr.ADDR_CTRL
ADDR_COMMIT  = csr.ADDR_COMMIT
CTRL_ENABLE  = 1 << csr.CTRL_ENABLE
CTRL_RETRAIN = 1 << csr.CTRL_RETRAIN

# Equalizer tracking and recovery
TRACKING_CASES = ("drift", "blank", "los", "retrain", "diverge", "latepilot")
DRIFT_RATE     = 3.0e4     # rad/s of the drifting rotation
BLANK_SYMBOLS  = 1000
LOS_SYMBOLS    = 3000
RECOVERY_LIMIT = 3.0       # superframes from the end of the blanking

# Dark runs that start in the last beats of a unit, as (superframe, segment
# or None for the preamble, first dark symbol of that unit, symbols). Every
# sample of a run is zero. Each run retrains the equalizer, which acquires at
# the next matched preamble and tracks again a quarter of a superframe later
# in the reduced build and near the end of that superframe at full size, so
# the runs are spaced to leave a tracked line ahead of each. The run from
# segment 127 darkens the preamble after it as well. Every start leaves at
# least one whole dark beat in its own unit.
EDGE_CASES     = ("blank_edge", "blank_edge_lof1")
EDGE_RUNS      = {2: ((2, 60, 75, 450), (3, 127, 80, 400), (5, 70, 89, 600),
                      (7, None, 40, 300)),
                  8: ((2, 60, 74, 450), (4, 127, 81, 400), (7, None, 24, 300))}
EDGE_SUPERFRAMES = {2: 8.5, 8: 9.3}
EDGE_ES_N0     = 40.0
EDGE_RUN_BEATS = 16
# A valid segment may carry a quarter of its bits wrong. Clean segments at
# 40 dB reach 100 in the model, where a boundary phase steps away, and those
# that a dark tail of 22 symbols reached carried 200 to 370.
EDGE_BIT_LIMIT = frame.DATA_SYM * frame.BITS_PER_SYM // 4

# Target cases: least squares by state count and acceleration, fixed taps
# rewritten under traffic, a mode change and a blanked superframe
TGT_CASES        = ("ls3_85", "ls3_90", "ls2_85", "ls2_90", "tgt_rewrite", "tgt_mode",
                    "ls_blank")
ADDR_TGT_FAIL    = csr.ADDR_CNT + 4 * [n for n, _ in csr.COUNTERS].index("TGT_FAIL")
TGT_READ_AT      = 0.6    # superframe position of the TGT_FAIL read, clear of every fit
BLANK_SUPERFRAME = 5      # superframe number of the blanking in ls_blank

# Operating point: clean runs at the reset values, the pilot check at the
# lowest operating Es/N0 and against real losses, a long input gap, a stream
# stopped in verify, a loss of frame inside a superframe, and a loss of signal
# followed by a silence
RUN_CASES      = ("run_85", "run_90", "run_long_85", "run_long_90", "pilot_low_85",
                  "pilot_low_90", "pilot_low_2tap_85", "pilot_low_2tap_90", "gap", "verify_stop",
                  "lof_mid", "pilot_los", "pilot_carrier", "los_silence", "idle_edges",
                  "cfo_ramp", "cut")
RUN_ES_N0      = 22.0
# Es/N0 at which the floating-point detector reaches BER 2e-2, by acceleration
LOW_ES_N0      = {0.85: 15.6, 0.9: 14.1}
IDLE_END       = 256
GAP_CLOCKS     = 4 * IDLE_END
LOSS_AT        = 2.4       # superframe position of the loss in the pilot cases
LOS_BURST_DB   = -6.0      # Es/N0 of the noise that buries the signal
LOS_LENGTH     = 0.6       # superframes
# A lost carrier: phase noise of 50 MHz linewidth, 500 times the specified
# one, for LOST_LENGTH superframes from the loss, about 175 degrees rms a
# segment. It is drawn as a phase step every LOST_STEP symbols. A step of the
# offset is not a lost carrier, because the fine loop settles on an alias of
# the segment rate.
LOST_LINEWIDTH = 50e6
LOST_STEP      = 8
LOST_LENGTH    = 1.5
# Loss of signal in mid-superframe, then the input stops until the end. The
# dark part is given past the last symbol, so the input stays dark to its end.
SILENCE_DARK   = (3.4, 3.5)             # superframe positions of the dark input
SILENCE_CLOCKS = 4 * mon.SF_IDLE
SILENCE_EVENTS = ("relock", "lof", "missed", "los", "blank", "retrain", "tgt_fail")
# Reports reach the framer about eight segments after their last beat entered
# orm_cpr at the reduced build and twelve at full size. A loss that fails a
# fraction p of the valid checks needs (1 - p^L) / ((1 - p) p^L) checks on
# average to give a run of L = lof_pilot_run (framing specification, Sync
# states), and the bound allows four times that and the latency.
LOF_SLACK_SEGS = 14
LOF_MEAN_TIMES = 4
RUN_COUNTERS   = ("relock", "lof", "missed", "slip", "retrain", "diverge", "status")

# Input gaps in lock at the edges of units and inside them, as the framer
# output beat that each gap holds back (superframe, segment or None for the
# preamble, beat) and its clocks. A long gap ends the carrier stream and lets
# its drain finish, a gap after it inside the same unit falls while orphans
# are the latest beats in the ring, and a short one only adds latency.
# orm_meq holds a beat until the next one has entered, so link D idles one
# beat earlier. A gap held back to a unit's first beat therefore leaves the
# last beat of the unit before it as an orphan, and the unit starts a new
# carrier stream. The model times a segment report from the segment's first
# beat on link B, so it can't place link D's idle run exactly at the edge.
EDGE_LONG      = cpr.long_gap_min(2) + 200
EDGE_WAIT      = 400
EDGE_SHORT     = cpr.SHORT_GAP_MAX - 12
IDLE_EDGES     = ((2, 40, 0, EDGE_LONG), (2, 70, 17, EDGE_LONG), (2, 70, 30, EDGE_WAIT),
                  (3, None, 0, EDGE_LONG), (3, 0, 0, EDGE_LONG), (4, None, 16, EDGE_LONG),
                  (4, 50, 0, EDGE_SHORT))
# Carrier streams, drains and orphan beats that these gaps give in the carrier
# unit of the reduced build, with the stream from the first preamble and the
# drain at the end. The orphans are one beat at each of the three edges and
# the rest of segment 70 and of the preamble from the beat before each gap.
IDLE_STREAMS   = 6
IDLE_DRAINS    = 6
IDLE_ORPHANS   = 3 + (cpr.seg_beats(2) - 16) + (cpr.pre_beats(2) - 15)

# Input gaps in lock that end while the carrier unit's drain is still under
# way, given as in IDLE_EDGES. Link D idles before beat - 1 of the unit, so
# beats - beat + 1 of its beats are still to come. A gap longer than IDLE_END
# and at most IDLE_END plus the beats still to come cuts the unit short: the
# resumed beats are orphans and the next unit starts a stream (carrier
# specification, Units, boundaries and streams). In the three segments of
# superframe 2 the drain writes no virtual beat, 14 of the 44 that the unit
# still needs, and all but two. The preamble of superframe 3 is cut halfway
# and that of superframe 4 by the longest gap that still cuts it. Segment 20
# of superframe 3 is a control whose drain completes it.
CUT_GAPS       = ((2, 30, 17, IDLE_END + 1), (2, 60, 5, IDLE_END + 15),
                  (2, 90, 40, IDLE_END + 8), (3, None, 9, IDLE_END + 12),
                  (3, 20, 25, IDLE_END + 25), (4, None, 9, IDLE_END + 24))

# Carrier frequency in lock: a step, a ramp in small steps over one
# superframe and a step back, each one the fine loop follows, with the loop
# gains raised by a commit for the superframe of the ramp. The requirements
# give no rate of change, and a carrier that moves faster than the loop
# follows is a lost carrier (carrier specification).
RAMP_BASE      = 200e6
RAMP_STEP_AT   = (2.3, 1.5e6)
RAMP_SPAN      = (2.6, 3.6)
RAMP_RISE      = 2.0e6
RAMP_STEPS     = 32
RAMP_BACK_AT   = (4.3, -2.5e6)
RAMP_GAINS     = dict(cfo_kp=0x80, cfo_ki=0x60)

# Pilot checks that pause for two superframes or more while the framer holds
# lock, and a stream that a failed check ends just before a new run starts.
# The framer numbers its units modulo UNIT_SPAN, so a pause of half of that
# or more is the case. In retrain_gap the report of segment GAP_RETRAIN_SEG of
# superframe 3 takes CTRL.retrain. At the reduced build the next preamble is
# random data, so the acquisition waits a superframe more, and at full size
# the retrain applies after that preamble anyway. flywheel_gap blanks the
# input from GAP_BLANK (superframe position, superframes), which the framer
# rides out in flywheel. In cut_relock superframe 5 carries the pilots of
# OTHER_SEEDS and is cut after CUT_SEGMENTS segments, where the next run
# starts. The first failed check withholds segment PCHK_UNITS (10 reduced,
# 16 full), so the next run can start no earlier than segment 11 or 17, and
# CUT_SEGMENTS puts the load of superframe 6 at 217 (reduced) and 85 (full)
# clocks after the close of the fit of superframe 4. cut_random puts random
# data between superframe 4 and the next run instead, of a length that
# brings that load onto the clock of the solve.
GAP_CASES       = ("retrain_gap", "flywheel_gap", "cut_relock", "cut_random")
UNIT_SPAN       = 4 * (frame.SEG_PER_SF + 1)
GAP_RETRAIN_SEG = {2: 20, 8: 110}
GAP_RETRAIN_LEAD = {2: 24, 8: 18}   # lines from the segment's start to the write
GAP_BLANK       = {2: (2.1, 1.95), 8: (2.03, 1.2)}
CUT_SEGMENTS    = {2: 11, 8: 18}
OTHER_SEEDS     = (0x1357, 0x0ACE)
RANDOM_FRAME    = frame.FrameConfig(prbs_seed_x=0x0F0F, prbs_seed_y=0x3333,
                                    pre_seed_x=0x0AA, pre_seed_y=0x133)
RANDOM_SEED     = 7919

# Acceptance corner cases
ACCEPT_CASES   = ("step", "slip_pilot", "offset_pos", "offset_neg", "flywheel", "lof",
                  "reset_commit", "reset_acq")
STEP_AT        = {"step": (2, 20, 30), "slip_pilot": (2, 30, 93)}  # superframe, segment, symbol
EDGE_OFFSETS   = {"offset_pos": 400e6, "offset_neg": -400e6}
BURST_STARTS   = (0, 24, 48)   # preamble symbols where a noise burst starts
BURST_LENGTH   = 8
BURST_ES_N0    = -15.0
SHIFT_BEATS    = 5
COUNTER_MARGIN = {2: 1000, 8: 250}
# A residual of 1 MHz turns the carrier by 11 degrees a segment, half the
# outlier threshold of the carrier recovery, so the fine loop must end closer.
FINE_LIMIT     = 1.0e6
ADDR_CNT       = {name.lower(): csr.ADDR_CNT + 4 * k for k, (name, _) in enumerate(csr.COUNTERS)}
ADDR_STATUS    = csr.ADDR_STATUS
ADDR_LLR_CFG   = next(r.offset for r in csr.shadow_registers() if r.name == "LLR_CFG")

TAPS_A = ((120, 70, 30), (128, 64, 32), (136, 60, 28), (124, 66, 36))
TAPS_B = ((132, 56, 24), (116, 72, 40), (128, 64, 32), (140, 52, 20))
TAPS_2 = ((128, 80, 0), (120, 88, 0), (136, 72, 0), (128, 96, 0))


def register_writes(cfg, only_changed_from=None):
    """(address, data) of every shadow register, or of those that differ."""
    words = csr.words_of(cfg)
    old = csr.words_of(only_changed_from) if only_changed_from is not None else {}
    return [(offset, data) for offset, data in sorted(words.items()) if old.get(offset) != data]


def with_changes(cfg, **changes):
    new = dict(cfg)
    new.update(changes)
    return new


# =============================================================================
# Cases
# =============================================================================

class Case:
    def __init__(self, name, reduced):
        self.name = name
        self.spc = 2 if reduced else 8
        self.superframes = 4.3 if reduced else 5.3
        self.channel = dict(tau=0.9, es_n0_db=22.0, freq_offset=200e6, linewidth=100e3,
                            rotation="random", phase="random")
        self.cfg = chain.reset_cfg()
        self.hunt_commits = []         # extra configurations committed before the stream
        self.commits = []              # (superframe whose middle holds the write, cfg)
        self.bubbles = False
        self.tready_mode = TREADY_ALWAYS
        self.tready_percent = 100
        self.random_span = (0, 0)      # superframes as fractions of the run
        self.hold = (0.0, 0)           # superframe position, clocks low
        self.reset_at = None           # superframe position of the reset
        self.check_drops = 0
        self.check_latency = not reduced
        self.writes = []               # (stimulus line, address, data), live registers
        self.recovery_from = None      # superframe position where the signal returns
        self.reads = []                # (superframe position, counters) read over APB
        self.shift = None              # superframe position where beats repeat
        self.commit_lost = False       # the reset falls while a commit is pending
        self.empty_before_reset = False
        self.gaps = []                 # (superframe position, clocks with valid low)
        self.pilot_lof = False         # the pilot checks must end the frame
        self.lost_carrier = False      # phase noise far above the linewidth from LOSS_AT
        self.silence = 0               # clocks with valid low after the last beat
        self.unit_gaps = []            # (superframe, segment or None, beat, clocks with valid low)
        self.pieces = []               # (source, first symbol, symbols or None for the rest)

        if name == "clean":
            pass
        elif name == "clean_open":
            # fine frequency loop open, so the drifts reach orm_cfo and change nothing
            self.cfg = with_changes(self.cfg, cfo_kp=0, cfo_ki=0)
        elif name == "clean_2tap":
            self.cfg = with_changes(self.cfg, tgt_three_tap=0, train_three_tap=0,
                                    train_h=(128, 80, 0), tgt_h=TAPS_2)
        elif name == "tready":
            self.tready_mode = TREADY_PATTERN
            self.tready_percent = READY_PERCENT
            self.random_span = (2.0, 2.5)
            self.hold = (2.7, None)
            self.check_drops = 1
        elif name == "bubbles":
            # bubbles add clocks, so the latency is only reported
            self.bubbles = True
            self.check_latency = False
        elif name == "commit":
            # fixed taps, which every later commit rewrites
            first = with_changes(self.cfg, llr_scale=0x30, tgt_ls_mode=0)
            second = with_changes(first, tgt_h=TAPS_A)
            self.hunt_commits = [first, second]
            self.cfg = second
            verify = with_changes(second, llr_scale=0x50, tgt_h=TAPS_B, bm_gain=20)
            lock = with_changes(verify, tgt_h=TAPS_2, tgt_three_tap=0, llr_scale=0x48)
            self.commits = [(0, verify), (2, lock)]
            self.superframes = 4.6 if reduced else 5.3
        elif name == "reset":
            self.reset_at = 2.8
            self.superframes = 6.1 if reduced else 6.8
        elif name in TRACKING_CASES:
            self.tracking(name, reduced)
        elif name in EDGE_CASES:
            self.blank_edge(name)
        elif name in TGT_CASES:
            self.target(name, reduced)
        elif name in ACCEPT_CASES:
            self.acceptance(name)
        elif name in RUN_CASES:
            self.operating(name, reduced)
        elif name in GAP_CASES:
            self.report_gap(name, reduced)
        else:
            raise ValueError(f"unknown case {name}")

    def report_gap(self, name, reduced):
        """Pilot checks that pause in lock or flywheel, and a relock at once
        after a pilot-check loss of frame, at the reset values but for
        lof_pilot_run in the cut cases.  The stream locks at position 2.0."""
        self.superframes = 4.6 if reduced else 5.3
        if name == "retrain_gap":
            seg = GAP_RETRAIN_SEG[self.spc]
            at = 2 + (frame.PRE_SYM + seg * frame.SEG_SYM) / frame.SF_SYM
            line = (sf_line(self, at) + inp.HOLD_BEATS + tap.RPT_CLOCKS[self.spc]
                    + GAP_RETRAIN_LEAD[self.spc])
            self.writes = [(line, ADDR_CTRL, CTRL_ENABLE | CTRL_RETRAIN)]
            if reduced:
                lost = sf_symbol(3.0)
                self.pieces = [("main", 0, lost), ("random", lost, frame.PRE_SYM),
                               ("main", lost + frame.PRE_SYM, None)]
        elif name == "flywheel_gap":
            start, length = GAP_BLANK[self.spc]
            self.channel["events"] = [channel.Blank(sf_symbol(start),
                                                    int(length * frame.SF_SYM))]
            self.superframes = start + length + (1.6 if reduced else 2.3)
        else:
            # One failed check must end the frame inside superframe 5, before
            # the next run's preamble, which a run of 16 would reach first.
            # The phase test is opened to a quarter turn, because it fails
            # about one check in 400 of a clean run at 100 kHz of linewidth,
            # and at a run of 1 that alone would end the frame earlier. The
            # pilots of other seeds fail the amplitude test.
            self.cfg = with_changes(self.cfg, lof_pilot_run=1, pilot_phase_thr=0x3FFF)
            self.pilot_lof = True
            cut = sf_symbol(4.0)
            if name == "cut_relock":
                kept = frame.PRE_SYM + CUT_SEGMENTS[self.spc] * frame.SEG_SYM
                self.pieces = [("main", 0, cut), ("seeds", cut, kept)]
            else:
                # The next run's first beat enters link D the kept beats and
                # one after the last beat of superframe 4, which leaves link E
                # the carrier unit's delay later.
                lag = cpr.delay(self.spc) + cpr.OUT_LAT
                kept = self.spc * (tgt.LS_SOLVE_LAT + lag - 1)
                self.pieces = [("main", 0, cut), ("random", cut, kept)]
            self.pieces.append(("main", sf_symbol(5.0), None))
            self.superframes = 7.6
        total = sf_symbol(self.superframes)
        kept = sum(total - first if count is None else count for _, first, count in self.pieces)
        end = ((kept or total) - LEAD_SYMBOLS) / frame.SF_SYM
        self.reads = [(end - 0.3, ("relock", "lof", "missed"))]

    def operating(self, name, reduced):
        """Cases of the operating point, every one at the reset values.  The
        stream locks at the third preamble (position 2.0)."""
        if name.startswith(("run", "pilot_low")):
            tau = 0.85 if name.endswith("85") else 0.9
            self.channel["tau"] = tau
            self.channel["es_n0_db"] = LOW_ES_N0[tau] if name.startswith("pilot") else RUN_ES_N0
            if "2tap" in name:
                # The 2-tap target is a register choice, so these runs change the
                # state counts and the training target and keep every other reset
                # value. They run at the Es/N0 of the 3-tap operating point.
                self.cfg = with_changes(self.cfg, tgt_three_tap=0, train_three_tap=0,
                                        train_h=(128, 80, 0), tgt_h=TAPS_2)
            self.superframes = 22.3 if "long" in name else 5.3
            self.reads = [(self.superframes - 0.6, RUN_COUNTERS)]
        elif name == "gap":
            self.gaps = [(2.5, GAP_CLOCKS)]
            self.superframes = 5.3
            self.reads = [(5.0, ("relock", "lof", "missed", "status"))]
        elif name == "verify_stop":
            # The shift moves the second preamble, so verify stops, and the
            # framer finds it again a few beats later in tag order.
            self.shift = 0.5
            self.superframes = 4.6
            self.reads = [(4.2, ("relock", "lof", "missed", "status"))]
        elif name in ("lof_mid", "pilot_los", "pilot_carrier"):
            self.pilot_lof = True
            self.superframes = 6.6
            if name == "lof_mid":
                # wrong alignment: the shift moves every later symbol
                self.shift = LOSS_AT
            elif name == "pilot_los":
                # signal buried in noise of higher power, which orm_in does not flag
                start = sf_symbol(LOSS_AT)
                symbols = start + np.arange(int(LOS_LENGTH * frame.SF_SYM))
                self.channel["events"] = [channel.NoiseBurst(symbols, LOS_BURST_DB)]
            else:
                self.lost_carrier = True
            self.reads = [(6.3, ("relock", "lof", "missed"))]
        elif name == "idle_edges":
            self.unit_gaps = list(IDLE_EDGES)
            self.superframes = 5.3
            self.reads = [(5.0, ("relock", "lof", "missed", "status"))]
        elif name == "cut":
            self.unit_gaps = list(CUT_GAPS)
            self.superframes = 5.3
            self.reads = [(5.0, ("relock", "lof", "missed", "status"))]
        elif name == "cfo_ramp":
            self.channel["freq_offset"] = RAMP_BASE
            position, step = RAMP_STEP_AT
            events = [channel.Change(sf_symbol(position), freq_offset=RAMP_BASE + step)]
            first, last = RAMP_SPAN
            for k in range(1, RAMP_STEPS + 1):
                at = first + (last - first) * k / RAMP_STEPS
                offset = RAMP_BASE + step + RAMP_RISE * k / RAMP_STEPS
                events.append(channel.Change(sf_symbol(at), freq_offset=offset))
            position, back = RAMP_BACK_AT
            events.append(channel.Change(sf_symbol(position),
                                         freq_offset=RAMP_BASE + step + RAMP_RISE + back))
            self.channel["events"] = events
            self.commits = [(2, with_changes(self.cfg, **RAMP_GAINS)), (3, self.cfg)]
            self.tready_mode = TREADY_PATTERN
            self.tready_percent = 50
            self.random_span = (3.0, 3.8)
            self.hold = (4.5, None)
            self.check_drops = 1
            self.superframes = 5.3
            self.reads = [(5.0, ("relock", "lof", "missed", "slip", "retrain", "diverge"))]
        elif name == "los_silence":
            first, last = SILENCE_DARK
            self.superframes = last
            self.channel["events"] = [channel.Blank(sf_symbol(first), sf_symbol(last + 0.1)
                                                    - sf_symbol(first), noise=False)]
            self.silence = SILENCE_CLOCKS

    def acceptance(self, name):
        """Corner cases of the acceptance list.  The stream locks at the
        third preamble (position 2.0), so every event falls after that."""
        self.superframes = 3.4
        counters = ("relock", "lof", "missed", "slip")
        if name in STEP_AT:
            superframe, segment, symbol = STEP_AT[name]
            step = sf_symbol(superframe) + frame.PRE_SYM + segment * frame.SEG_SYM + symbol
            self.channel["events"] = [channel.PhaseStep(step)]
            self.reads = [(2.7, counters)]
        elif name in EDGE_OFFSETS:
            self.channel["freq_offset"] = EDGE_OFFSETS[name]
            self.reads = [(2.7, counters)]
        elif name == "flywheel":
            # The bursts at 3.0 end lock, and those at 4.0 hit a preamble in flywheel.
            symbols = np.concatenate([sf_symbol(position) + start + np.arange(BURST_LENGTH)
                                      for position in (3.0, 4.0) for start in BURST_STARTS])
            self.channel["events"] = [channel.NoiseBurst(symbols, BURST_ES_N0)]
            self.superframes = 5.7
            self.reads = [(3.5, counters[:3]), (4.5, counters[:3]), (5.4, counters[:3])]
        elif name == "lof":
            # The case is about missed preambles, so lof_pilot_run 0 keeps the
            # pilot checks from ending the frame first (lof_mid runs such a
            # shift at the reset value). The preambles are missed at 3.0, 4.0
            # and 5.0, and the late preamble at 5.0 is detected again, so the
            # framer locks at 7.0.
            self.shift = 2.5
            self.cfg = with_changes(self.cfg, lof_pilot_run=0)
            self.superframes = 7.7
            self.reads = [(5.5, counters[:3]), (7.35, counters[:3])]
        elif name == "reset_commit":
            # written at 2.6, pending at the reset, due at 3.0
            self.commits = [(2.1, with_changes(self.cfg, llr_scale=0x30))]
            self.reset_at = 2.8
            self.commit_lost = True
            self.superframes = 5.7
            self.reads = [(2.7, ()), (3.3, ()), (5.35, counters[:3])]
        elif name == "reset_acq":
            self.reset_at = 0.08
            self.empty_before_reset = True
            self.superframes = 3.7
            self.reads = [(3.4, counters[:3])]

    def blank_edge(self, name):
        """Dark runs from the last beats of segments and of a preamble in a
        locked, tracked line at the reset values."""
        self.channel["es_n0_db"] = EDGE_ES_N0
        events = []
        for superframe, seg, symbol, length in EDGE_RUNS[self.spc]:
            unit = 0 if seg is None else frame.PRE_SYM + seg * frame.SEG_SYM
            events.append(channel.Blank(sf_symbol(superframe) + unit + symbol, length,
                                        noise=False))
        self.channel["events"] = events
        self.superframes = EDGE_SUPERFRAMES[self.spc]
        self.reads = [(self.superframes - 0.3, ("relock", "lof", "missed"))]
        if name == "blank_edge_lof1":
            # At lof_pilot_run 1 a single failed check of a valid segment ends
            # the frame, so a segment that a dark run reaches and that leaves
            # valid ends it, which the reset run of 16 would absorb. The phase
            # test is opened to a quarter turn, because at 100 kHz of
            # linewidth it fails about one check in 400 of a clean line (here
            # segment 52 ahead of the first run), and that alone would end
            # the frame.
            self.cfg = with_changes(self.cfg, lof_pilot_run=1, pilot_phase_thr=0x3FFF)

    def tracking(self, name, reduced):
        """Equalizer tracking, retrain and recovery.  The stream locks at the
        third preamble (position 2.0), so every event falls after that."""
        self.superframes = 4.3 if reduced else 4.6
        events = []
        if name == "drift":
            events.append(channel.RotationDrift(sf_symbol(1.2), DRIFT_RATE, DRIFT_RATE / 3))
        elif name in ("blank", "latepilot"):
            start = sf_symbol(2.5)
            if name == "latepilot":
                # blanking detected from the first beat of a segment, so no
                # valid segment carries dark pilots
                start = sf_symbol(2.0) + frame.PRE_SYM + 64 * frame.SEG_SYM
            events += [channel.Blank(start, BLANK_SYMBOLS),
                       channel.Change(start + BLANK_SYMBOLS, "random", -150e6)]
            self.recovery_from = (start + BLANK_SYMBOLS - LEAD_SYMBOLS) / frame.SF_SYM
            if name == "latepilot":
                # The case is about lof_pilot_run 1: one failed check of a
                # valid segment drops the frame, so no valid segment may carry
                # dark pilots. The phase test is opened to a quarter turn,
                # because with 100 kHz of linewidth it fails about one check
                # in 400 of a clean run (boundary steps past 30 degrees), and
                # at a run of 1 that alone ends the frame.
                self.cfg = with_changes(self.cfg, lof_pilot_run=1,
                                        pilot_phase_thr=0x3FFF)
                self.channel["es_n0_db"] = 30.0
        elif name == "los":
            start = sf_symbol(2.5)
            events += [channel.Blank(start, LOS_SYMBOLS, noise=False),
                       channel.Change(start + LOS_SYMBOLS, "random", 120e6)]
            self.recovery_from = 2.5 + LOS_SYMBOLS / frame.SF_SYM
        elif name == "retrain":
            # moved later by place_retrain to lie between two segment reports
            self.writes = [(sf_line(self, 2.5), ADDR_CTRL, CTRL_ENABLE | CTRL_RETRAIN)]
        elif name == "diverge":
            # A rotation jump that tracking can't follow. The case is about
            # divergence detection, which counts the same segments that fail
            # their pilot checks. Its run is set shorter, so it retrains
            # before the pilot checks drop frame.
            events.append(channel.Change(sf_symbol(2.5), "random"))
            self.cfg = with_changes(self.cfg, div_run=6,
                                    div_mse_thr=self.cfg["pilot_err_thr"])
        self.channel["events"] = events

    def target(self, name, reduced):
        """orm_tgt at the top level.  A fit of superframe j is used from
        superframe j + 2, so the least-squares cases run until a fitted set
        has reached the output."""
        ls = dict(tgt_ls_mode=1)
        two_tap = dict(tgt_three_tap=0, train_three_tap=0, train_h=(128, 80, 0), tgt_h=TAPS_2)
        if name.startswith("ls") and name[2] in "23":
            self.channel["tau"] = 0.85 if name.endswith("85") else 0.9
            self.cfg = with_changes(self.cfg, **ls, **(two_tap if name[2] == "2" else {}))
        elif name == "tgt_rewrite":
            nvar = (0x0300, 0x0500, 0x0480, 0x0380)
            first = with_changes(self.cfg, tgt_ls_mode=0, tgt_h=TAPS_A, tgt_nvar=nvar, bm_gain=24)
            second = with_changes(first, tgt_h=TAPS_B, tgt_nvar=(0x0200,) * 4, bm_gain=12)
            # Each new set starts a retrain, so the commits are two
            # superframes apart and the run ends after the second acquisition.
            # At full size the acquired swap comes at segment 124, so the
            # commits are three superframes apart and the run is longer, to
            # let each acquisition reach its check.
            self.commits = [(1, first), (3, second)] if reduced else [(1, first), (4, second)]
            self.superframes = 5.6 if reduced else 8.6
        elif name == "tgt_mode":
            # Fixed taps from the setup, least squares from superframe 3
            # and fixed again from 8. Both commits start a retrain, so the
            # training target is valid from 4, the sets fitted from 5 from 7
            # and the fixed set from 9.
            self.cfg = with_changes(self.cfg, tgt_ls_mode=0)
            fitted = with_changes(self.cfg, **ls)
            fixed = with_changes(fitted, tgt_ls_mode=0, tgt_h=TAPS_B)
            self.commits = [(1, fitted), (6, fixed)]
            self.superframes = 9.4
        elif name == "ls_blank":
            # blanking inside superframe 5 after fitted sets are in use
            self.cfg = with_changes(self.cfg, **ls)
            start = sf_symbol(BLANK_SUPERFRAME - 1 + 0.3)
            self.channel["events"] = [channel.Blank(start, BLANK_SYMBOLS)]
            self.superframes = 6.3


# =============================================================================
# Stimulus
# =============================================================================

def make_beats(case, seed, gaps_seed=None):
    symbols = int(LEAD_SYMBOLS + case.superframes * frame.SF_SYM)
    gaps = ()
    if gaps_seed is not None:
        rng = np.random.default_rng(gaps_seed)
        gaps = channel.random_gaps(rng, -(-symbols // case.spc), GAP_PROB, GAP_MAX)
    elif case.gaps or case.unit_gaps:
        gaps = [(sf_line(case, position), clocks) for position, clocks in case.gaps]
        # orm_frm lets a beat leave only when the beat FRM_DEPTH later enters
        # it, and orm_in holds HOLD_BEATS beats ahead of it
        depth = frm.Geometry(case.spc).depth + inp.HOLD_BEATS
        gaps += [(unit_line(case, superframe, seg, beat) + depth, clocks)
                 for superframe, seg, beat, clocks in case.unit_gaps]
        gaps.sort()
    if case.lost_carrier:
        rng = np.random.default_rng([seed, LOST_STEP])
        sigma = np.sqrt(2 * np.pi * LOST_LINEWIDTH * LOST_STEP / channel.SYMBOL_RATE)
        starts = np.arange(sf_symbol(LOSS_AT), sf_symbol(LOSS_AT + LOST_LENGTH), LOST_STEP)
        case.channel["events"] = [channel.PhaseStep(int(n), float(step))
                                  for n, step in zip(starts, rng.normal(0.0, sigma, len(starts)))]
    beats, truth = channel.generate(seed, symbols, sym_per_clk=case.spc,
                                    frame_offset=frame.SF_SYM - LEAD_SYMBOLS, gaps=gaps,
                                    **case.channel)

    if case.pieces:
        beats = spliced_beats(case, seed, symbols, beats)

    # repeated beats delay the rest of the stream, so its preambles come late
    if case.shift is not None:
        at = sf_line(case, case.shift)
        beats = np.concatenate([beats[:at], beats[at - SHIFT_BEATS:at], beats[at:]])
    if case.silence:
        beats = np.concatenate([beats, np.zeros(case.silence, dtype=beats.dtype)])
    return beats, truth


def spliced_beats(case, seed, symbols, beats):
    """Beats of the case's pieces, joined at symbol edges.  A piece is taken
    from the case's channel (main), from the same channel with the pilots of
    OTHER_SEEDS (seeds), or from random data of another channel, whose
    preamble and pilot seeds match nothing (random)."""
    frame_offset = frame.SF_SYM - LEAD_SYMBOLS
    others = {"seeds": (seed, frame.FrameConfig(prbs_seed_x=OTHER_SEEDS[0],
                                                prbs_seed_y=OTHER_SEEDS[1])),
              "random": (seed + RANDOM_SEED, RANDOM_FRAME)}
    sources = {"main": beats}
    parts = {name: [] for name in channel.BEAT_FIELDS}
    for source, first, count in case.pieces:
        if source not in sources:
            source_seed, config = others[source]
            sources[source], _ = channel.generate(source_seed, symbols, sym_per_clk=case.spc,
                                                  frame_offset=frame_offset,
                                                  frame_config=config, **case.channel)
        if not sources[source]["valid"].all():
            raise ValueError("a spliced source has gaps")
        for name in channel.BEAT_FIELDS:
            per_symbol = sources[source][name].reshape(-1, 2, 2)
            end = len(per_symbol) if count is None else first + count
            if end > len(per_symbol):
                raise ValueError("a piece runs past its source")
            parts[name].append(per_symbol[first:end])
    total = sum(len(part) for part in parts["x"]) // case.spc
    joined = np.zeros(total, dtype=beats.dtype)
    joined["valid"] = True
    for name in channel.BEAT_FIELDS:
        whole = np.concatenate(parts[name])[:total * case.spc]
        joined[name] = whole.reshape(total, 2 * case.spc, 2)
    return joined


def sf_symbol(position):
    """Stream symbol of a superframe position."""
    return int(LEAD_SYMBOLS + position * frame.SF_SYM)


def unit_line(case, superframe, seg, beat):
    """Stimulus line, gap-free, of a beat of the preamble (seg None) or of a
    segment, with superframes counted from the first preamble."""
    if LEAD_SYMBOLS % case.spc:
        raise ValueError("the stream does not start on a beat edge")
    unit = 0 if seg is None else frame.PRE_SYM + seg * frame.SEG_SYM
    return (LEAD_SYMBOLS + superframe * frame.SF_SYM + unit) // case.spc + beat


def sf_line(case, position):
    """Stimulus line of a superframe position (superframes from the first
    preamble of the stream, gap-free)."""
    return int((LEAD_SYMBOLS + position * frame.SF_SYM) // case.spc)


def run_model(case, beats, commits_at_lines, start=0, stop=None, cfg=None, retrain=()):
    """Chain from a reset whose first clock is stimulus line start."""
    part = beats[start:stop]
    valid = part["valid"]
    x = part["x"][valid].astype(np.int64)
    y = part["y"][valid].astype(np.int64)
    # a commit written at a line is taken at the next superframe start
    commits = {}
    starts = []
    if commits_at_lines:
        model = chain.Chain(case.spc, valid, x, y, cfg or case.cfg)
        model.front_end()
        starts = [(sf.start_clock, sf.number) for stream in model.frm.streams
                  for sf in stream.superframes]
    for line, new_cfg in commits_at_lines:
        later = [(clock, number) for clock, number in starts if clock > line - start]
        if not later:
            raise ValueError("a commit is never taken")
        clock, number = later[0]
        if clock - (line - start) < COMMIT_MARGIN:
            raise ValueError("a commit write lies too close to a superframe start")
        commits[number] = new_cfg
    model = chain.Chain(case.spc, valid, x, y, cfg or case.cfg, commits,
                        retrain=[line - start for line in retrain])
    return model.run()


def accesses(case):
    """APB accesses of a case, and the line after the last write of each
    commit under traffic with the set it commits."""
    apb = []
    previous = chain.reset_cfg()

    # setup accesses while the chain is empty: hunt commits, then the case's set
    for cfg in case.hunt_commits or [case.cfg]:
        for address, data in register_writes(cfg, previous):
            apb.append((-1, 1, address, data))
        apb.append((-1, 1, ADDR_COMMIT, 1))
        previous = cfg

    # commits under traffic, written in the middle of a superframe
    commit_lines = []
    for position, cfg in case.commits:
        line = sf_line(case, position + 0.5)
        writes = register_writes(cfg, previous)
        for address, data in writes:
            apb.append((line, 1, address, data))
        apb.append((line, 1, ADDR_COMMIT, 1))
        commit_lines.append((line + APB_CLOCKS * (len(writes) + 1), cfg))
        previous = cfg

    # live writes under traffic
    for line, address, data in case.writes:
        apb.append((line, 1, address, data))
    apb.sort(key=lambda access: access[0])
    return apb, commit_lines


def retrain_lines(case):
    """Stimulus line after each CTRL.retrain write completes."""
    return [line + APB_CLOCKS for line, address, data in case.writes
            if address == ADDR_CTRL and data & CTRL_RETRAIN]


def place_retrain(case, beats):
    """Move each CTRL.retrain write to the middle between the two segment
    reports around it, so the report that takes it is never in doubt."""
    valid = beats["valid"]
    model = chain.Chain(case.spc, valid, beats["x"][valid].astype(np.int64),
                        beats["y"][valid].astype(np.int64), case.cfg)
    model.front_end()
    reports = np.sort(np.concatenate([clocks[np.flatnonzero(
        (link.field("first") == 1) & (link.field("pre") == 0))]
        for clocks, link in zip(model.b_clocks, model.link_b)]) + tap.RPT_CLOCKS[case.spc])
    moved = []
    for line, address, data in case.writes:
        if address == ADDR_CTRL and data & CTRL_RETRAIN:
            clock = chain.retrain_clock(line + APB_CLOCKS)
            after = reports[reports > clock]
            before = reports[reports <= clock]
            if len(after) and len(before):
                line += (int(before[-1]) + int(after[0])) // 2 - clock
        moved.append((line, address, data))
    case.writes = moved


def recovery(case, packets):
    """Superframes from the line where the signal returns to the last data
    symbol of the first valid segment after it, or None."""
    start = sf_line(case, case.recovery_from)
    later = [p for p in packets if p.good and p.first_input >= start]
    if not later:
        return None
    return (later[0].last_input - start) * case.spc / frame.SF_SYM


def tracking_errors(case, result):
    """Conditions that a tracking case exists for."""
    errors = []
    packets = result.packets
    if len(result.frm.streams) != 1:
        errors.append("the framer lost frame")
    valid = [n for n, p in enumerate(packets) if p.good]
    if not valid:
        return errors + ["no valid segment"]
    held = packets[valid[0]:]
    if case.name == "drift":
        if not all(p.good for p in held):
            errors.append("a segment after acquisition is invalid")
        return errors
    if not result.tap.retrain_starts:
        errors.append("no retrain")
    if case.name == "diverge" and "diverge" not in result.tap.events:
        errors.append("no divergence")
    if all(p.good for p in held):
        errors.append("no segment is marked invalid by the event")
    if not held[-1].good:
        errors.append("valid segments do not resume")
    if case.recovery_from is not None:
        figure = recovery(case, packets)
        if figure is None:
            errors.append("no valid segment after the signal returns")
        else:
            print(f"gen_top: {case.name} recovery {figure:.2f} superframes from the signal's "
                  f"return to the last data symbol of the first valid segment")
            if case.name in ("blank", "latepilot") and figure > RECOVERY_LIMIT:
                errors.append(f"recovery above {RECOVERY_LIMIT} superframes")
    return errors


def dark_units(truth, spc):
    """(superframe, segment or None) of every unit that holds a symbol of a
    dark run with at least EDGE_RUN_BEATS whole dark beats, and the first
    and last symbol of each such run, from the channel's own record."""
    dark = np.concatenate(([False], truth.blanked, [False]))
    edges = np.flatnonzero(dark[1:] != dark[:-1])
    units = set()
    runs = []
    for first, end in zip(edges[0::2], edges[1::2]):
        whole = end // spc - -(-first // spc)
        if whole < EDGE_RUN_BEATS:
            continue
        runs.append((int(first), int(end) - 1))
        for m in range(first, end):
            seg = int(truth.segment[m])
            units.add((int(truth.superframe[m]), None if seg < 0 else seg))
    return units, runs


def blank_edge_errors(case, result, truth):
    """Every segment that a long dark run reaches leaves invalid, every valid
    segment is nearly free of bit errors, valid segments resume after every
    run, and no run ends the frame."""
    errors = []
    packets = result.packets
    counts = {name: int(np.count_nonzero(getattr(result.frm, "ev_" + name)))
              for name in ("relock", "missed", "lof")}
    if len(result.frm.streams) != 1 or counts["lof"]:
        errors.append("a dark run ends the frame")

    # segments by the channel's superframe and segment
    starts = np.flatnonzero((truth.kind == frame.KIND_DATA) & (truth.index == 0))
    symbol_of = {(int(truth.beat[m]), int(truth.segment[m])): m for m in starts}
    by_unit = {}
    for packet in packets:
        m = symbol_of[(packet.first_input, packet.seg)]
        by_unit[(int(truth.superframe[m]), packet.seg)] = (packet, m)

    units, runs = dark_units(truth, case.spc)
    if len(runs) != len(case.channel["events"]):
        errors.append(f"{len(runs)} dark runs of {EDGE_RUN_BEATS} beats or more, not "
                      f"{len(case.channel['events'])}")
    for unit in sorted(units, key=lambda u: (u[0], -1 if u[1] is None else u[1])):
        if unit[1] is None:
            continue
        if unit not in by_unit:
            errors.append(f"segment {unit[1]} of superframe {unit[0]} holds dark symbols and "
                          "is not emitted")
        elif by_unit[unit][0].good:
            errors.append(f"segment {unit[1]} of superframe {unit[0]} holds dark symbols and "
                          "leaves valid")

    bit_errors = segment_errors(packets, truth, case.spc)
    worst = max(bit_errors.values(), default=0)
    over = sorted(key for key, count in bit_errors.items() if count > EDGE_BIT_LIMIT)
    if over:
        errors.append(f"valid segments {over[:8]} with more than {EDGE_BIT_LIMIT} bit errors")

    # a tracked line ahead of every run, and valid segments before the next
    resumed = []
    ahead = sorted((m, p.good) for p, m in by_unit.values())
    for number, (first, last) in enumerate(runs):
        before = [good for m, good in ahead if m + frame.SEG_SYM <= first]
        if not before or not before[-1]:
            errors.append(f"the segment ahead of the dark run from symbol {first} is invalid")
        until = runs[number + 1][0] if number + 1 < len(runs) else len(truth.blanked)
        later = [m for m, good in ahead if good and last < m and m + frame.SEG_SYM <= until]
        if not later:
            errors.append(f"no valid segment between the dark run from symbol {first} and "
                          "the next")
            continue
        resumed.append(round(float(later[0] - last) / frame.SF_SYM, 2))
    touched = sum(1 for unit in units if unit in by_unit and not by_unit[unit][0].good)
    print(f"gen_top: {case.name} {len(runs)} dark runs, {len(units)} units reached, "
          f"{touched} segments reached and invalid, {len(bit_errors)} valid segments with at "
          f"most {worst} bit errors, first valid segment {resumed} superframes after each run, "
          f"{counts['missed']} missed preambles, {counts['lof']} losses of frame")
    if not packets[-1].good:
        errors.append("the last segment is invalid")
    return errors


def load_superframe(model, load):
    stream, b = model.line_units[load.line]
    return int(model.b_superframe[stream][b])


def fit_clock(model, fit):
    """Input line near which a fit closes: the framer's clock of the link D
    beat whose write reads the closing beat, plus the lines after it."""
    trigger = fit.close_line - cpr.OUT_LAT
    line = trigger
    while model.line_units[line] is None:
        line -= 1
    stream, b = model.line_units[line]
    return int(model.b_clocks[stream][b]) + trigger - line + cpr.OUT_LAT


def target_changed(old, new):
    """The commit changes the training target, the fixed target in fixed
    mode, the mode or the number of taps."""
    names = ("tgt_ls_mode", "tgt_three_tap", "train_three_tap", "train_h")
    if any(old[name] != new[name] for name in names):
        return True
    return not new["tgt_ls_mode"] and old["tgt_h"] != new["tgt_h"]


def target_errors(case, result, apb):
    """Conditions of a target case, the floating-point check of every fitted
    set and the read of TGT_FAIL, which is added to the accesses."""
    errors = []
    model = result.model
    packets = result.packets
    if len(result.frm.streams) != 1:
        errors.append("the framer lost frame")
    tgt_model = getattr(model, "tgt_model", None)
    emitted = {p.superframe for p in packets if p.good}
    sources = {}
    if tgt_model is not None:
        for load in tgt_model.loads:
            sources.setdefault(load_superframe(model, load), load.source)
            if load.fit is not None:
                errors += tgt.float_check(load.fit)
        print(f"gen_top: {case.name} sets by superframe {sorted(sources.items())}, fits "
              f"{[(f.epoch, f.sums.n, f.cause or 'solved') for f in tgt_model.fits]}")
    used = {sources.get(number) for number in emitted}

    # Target change. Tracking, or a retrain outcome not yet carried out, at the
    # first beat of the changed epoch must retrain there. Waiting needs no action,
    # because the next acquisition takes the new bank, so the check asks only that
    # no segment of that superframe leaves valid before the next acquired swap.
    changes = {(stream, int(model.b_superframe[stream][b]))
               for stream, b in result.tap.target_changes}
    swaps = sorted(result.tap.swaps, key=lambda s: (s.stream, s.beat))
    for number in sorted(model.commits):
        if not target_changed(model.cfg_of(number - 1), model.cfg_of(number)):
            continue
        for stream, superframes in enumerate(model.b_superframe):
            beats = np.flatnonzero(np.asarray(superframes) == number)
            if not len(beats):
                continue
            start = int(beats[0])
            before = [s for s in swaps if s.stream == stream and 0 <= s.beat < start]
            tracking = bool(before) and before[-1].outcome in (tap.OUT_ACQUIRED, tap.OUT_UPDATE)
            if tracking and (stream, number) not in changes:
                errors.append(f"the commit taken at superframe {number} starts no retrain there")
            acquired = [s for s in swaps if s.stream == stream and s.beat >= start
                        and s.outcome == tap.OUT_ACQUIRED]
            if acquired and int(superframes[acquired[0].beat]) == number:
                first_valid = acquired[0].seg_id % frame.SEG_PER_SF
            else:
                first_valid = frame.SEG_PER_SF
            if any(p.good and p.superframe == number
                   and p.seg < first_valid for p in packets):
                errors.append(f"valid segments in superframe {number} before the acquired swap "
                              "after a target commit")

    # acquisition trains toward the target in force, so every check passes
    if case.name in ("tgt_rewrite", "tgt_mode") and "fail" in result.tap.events:
        errors.append(f"{result.tap.events.count('fail')} acquisitions fail their check")
    if case.name.startswith("ls") or case.name == "tgt_mode":
        if "fitted" not in used:
            errors.append("no valid segment is detected with a fitted set")
    if case.name == "tgt_mode" and not {"fixed", "training", "fitted"} <= used:
        errors.append("the output does not cover fixed, training and fitted sets")
    if case.name == "ls_blank":
        # superframe 5 is blanked and 6 acquires again: 5 and 6 keep the
        # fitted sets of 3 and 4, and 7 takes the training target
        blanked = BLANK_SUPERFRAME
        by_number = {load_superframe(model, load): load for load in tgt_model.loads}
        kept = by_number.get(blanked + 1)
        if sources.get(blanked) != "fitted":
            errors.append("the blanked superframe is not detected with a fitted set")
        if kept is None or kept.fit is None or kept.fit.epoch != (blanked - 1) % 4:
            errors.append("the superframe after the blanking does not keep the previous fit")
        if not any(f.cause == "blanked" and f.epoch == blanked % 4 for f in tgt_model.fits):
            errors.append("the blanked superframe's fit is not unsolvable by blanking")
        if sources.get(blanked + 2) != "training":
            errors.append("the superframe after the acquisition does not take the training target")
        if not {blanked, blanked + 1, blanked + 2} <= emitted:
            errors.append("the superframes around the blanking are not all emitted")

    # TGT_FAIL after the fits that closed before the read
    if tgt_model is not None:
        read_line = sf_line(case, int(case.superframes) - 1 + TGT_READ_AT)
        closes = [fit_clock(model, f) for f in tgt_model.fits]
        if any(read_line - tgt.LS_SOLVE_MAX - 100 < c < read_line + 50 for c in closes):
            errors.append("a fit closes too near the TGT_FAIL read")
        count = sum(1 for f, c in zip(tgt_model.fits, closes) if not f.solved and c < read_line)
        apb.append((read_line, 0, ADDR_TGT_FAIL, count))
        apb.sort(key=lambda access: access[0])
    return errors


def segment_errors(packets, truth, spc):
    """Hard-decision bit errors of every valid packet, by (superframe of the
    stream, segment), from the LLR signs against the bits sent."""
    starts = np.flatnonzero((truth.kind == frame.KIND_DATA) & (truth.index == 0))
    symbol_of = {(int(truth.beat[m]), int(truth.segment[m])): m for m in starts}
    per_beat = frame.BITS_PER_SYM * spc
    errors = {}
    for packet in packets:
        if not packet.good:
            continue
        m = symbol_of[(packet.first_input, packet.seg)]
        llrs = []
        for tdata, _, _ in packet.beats:
            fields = [(tdata >> (llr.LLR_W * k)) & 0x3F for k in range(per_beat)]
            llrs += [value - 64 if value >= 32 else value for value in fields]
        llrs = np.array(llrs[:frame.DATA_SYM * frame.BITS_PER_SYM]).reshape(frame.DATA_SYM, -1)
        wrong = np.count_nonzero((llrs < 0) != truth.bits[m:m + frame.DATA_SYM])
        errors[(int(truth.superframe[m]), packet.seg)] = wrong
    return errors


def event_lines(result, start):
    """Input lines of the counted events of one model run from a reset at
    line start: the framer's events and the slips of the segment reports."""
    frm_out = result.frm
    lines = {"relock": np.flatnonzero(frm_out.ev_relock) + start,
             "lof": np.flatnonzero(frm_out.ev_lof) + start,
             "missed": np.flatnonzero(frm_out.ev_missed) + start}
    slips = []
    for report, trigger in zip(result.cpr.reports, result.cpr.report_triggers):
        # a report of the drain comes after the last input line
        if report[3] and trigger[0] == "R":
            stream, b = result.model.line_units[trigger[1]]
            slips.append(result.model.input_clock(stream, b, 0) + start)
        elif report[3]:
            slips.append(np.iinfo(np.int64).max)
    lines["slip"] = np.array(slips, dtype=np.int64)

    # retrain level rises and divergences, by the framer's clock of their beat
    model = result.model
    lines["retrain"] = np.array([int(model.b_clocks[stream][min(b, len(model.b_clocks[stream]) - 1)])
                                 + start for stream, b in result.tap.retrain_starts],
                                dtype=np.int64)
    diverged = result.tap.events.count("diverge")
    lines["diverge"] = np.full(diverged, -1, dtype=np.int64)
    return lines


def status_trace(result, start, count):
    """STATUS by input line from the model: sync state, loss of signal,
    blanking, acquired taps and retrain level."""
    model = result.model
    lines = np.arange(count) - start
    inside = (lines >= 0) & (lines < len(result.frm.sync_state))
    sync = np.zeros(count, dtype=np.int64)
    sync[inside] = result.frm.sync_state[lines[inside]]
    valid_clocks = np.flatnonzero(model.valid)
    beat = np.searchsorted(valid_clocks, lines, side="right") - 1
    flags = np.zeros((count, 2), dtype=np.int64)
    ok = beat >= 0
    flags[ok, 0] = model.inp.los[beat[ok]]
    flags[ok, 1] = model.inp.blank[beat[ok]]
    acquired = np.zeros(count, dtype=np.int64)
    retraining = np.zeros(count, dtype=np.int64)
    for stream, clocks in enumerate(model.b_clocks):
        end = model.cut[stream]
        if not end:
            continue
        quality = np.asarray(result.meq.quality[stream])[:end]
        level = np.asarray(result.tap.retrain[stream])[:end]
        at = np.searchsorted(clocks[:end], lines, side="right") - 1
        within = (at >= 0) & (lines <= clocks[end - 1])
        acquired[within] = quality[at[within]] != 0
        retraining[within] = level[at[within]]
    return sync | flags[:, 0] << 2 | flags[:, 1] << 3 | acquired << 4 | retraining << 5


def commit_read(result, line, start, pending):
    """COMMIT as read at a line: the request bit and the epoch of the last
    superframe start."""
    numbers = [sf.number for stream in result.frm.streams for sf in stream.superframes
               if sf.start_clock + start < line]
    epoch = numbers[-1] % 4 if numbers else 0
    return int(pending) | epoch << 4


def acceptance_reads(case, notes, reset_line, last_input):
    """APB reads of the case's counters, expected from the model run that
    covers each read, placed clear of every event they count."""
    restart = None if reset_line is None else reset_line + RESET_CLOCKS + 4
    margin = COUNTER_MARGIN[case.spc]
    reads = []
    for position, names in case.reads:
        line = sf_line(case, position)
        after = restart is not None and line >= restart
        result = notes[-1] if after else notes[0]
        events = event_lines(result, restart if after else 0)
        if line + margin > last_input:
            raise ValueError(f"the read at {position} follows the last expected packet")
        for name in names:
            if name == "status":
                trace = status_trace(result, restart if after else 0, line + margin + 1)
                if np.any(trace[line - margin:] != trace[line]):
                    raise ValueError(f"STATUS changes within {margin} lines of the read "
                                     f"at {position}")
                reads.append((line, 0, ADDR_STATUS, int(trace[line])))
                continue
            if np.any(np.abs(events[name] - line) < margin):
                raise ValueError(f"a {name} event lies within {margin} lines of the read "
                                 f"at {position}")
            reads.append((line, 0, ADDR_CNT[name], int(np.count_nonzero(events[name] < line))))
        if case.name == "reset_commit":
            written = case.commits[0][1]["llr_scale"]
            llr_scale = chain.RESET_CFG["llr_scale"] if after else written
            reads.append((line, 0, ADDR_LLR_CFG, llr_scale))
            reads.append((line, 0, ADDR_COMMIT,
                          commit_read(result, line, restart if after else 0, not after)))
    return reads


def acceptance_errors(case, notes, apb, seed, reset_line):
    """Conditions and figures of an acceptance case.  The counter reads are
    added to the accesses."""
    errors = []
    result = notes[-1]
    packets = result.packets
    good = [p for p in packets if p.good]
    if not good:
        return ["no valid segment"]
    held = packets[packets.index(good[0]):]
    counts = {name: int(np.count_nonzero(getattr(result.frm, "ev_" + name)))
              for name in ("relock", "missed", "lof")}
    slips = sum(report[3] for report in result.cpr.reports)

    if case.name in STEP_AT:
        # the same run without the step, judged segment by segment
        plain = Case(case.name, case.spc == 2)
        plain.channel["events"] = []
        plain_beats, truth = make_beats(plain, seed)
        plain_result = run_model(plain, plain_beats, [])
        reference = segment_errors(plain_result.packets, truth, case.spc)
        stepped = segment_errors(packets, truth, case.spc)
        plain_slips = sum(report[3] for report in plain_result.cpr.reports)
        step = case.channel["events"][0].symbol
        superframe, segment = int(truth.superframe[step]), int(truth.segment[step])
        neighbour = segment - 1 if truth.index[step] < frame.SEG_SYM // 2 else segment + 1
        around = {(superframe, segment), (superframe, neighbour)}
        if set(stepped) != set(reference):
            errors.append("the step changes which segments are valid")
        extra = {key: stepped[key] - reference.get(key, 0) for key in stepped}
        inside = sum(extra[key] for key in around if key in extra)
        # Tracking lets the noise errors of the two runs differ after the
        # step, so the rest is judged by its total, within three standard
        # deviations, and no segment may gain a tenth of its bits, as a wrong
        # quadrant would.
        rest = [key for key in extra if key not in around]
        outside = sum(extra[key] for key in rest)
        limit = 3.0 * np.sqrt(sum(reference[key] for key in rest))
        worst = max((extra[key] for key in rest), default=0)
        segment_limit = frame.DATA_SYM * frame.BITS_PER_SYM // 10
        print(f"gen_top: {case.name}, pi/2 step in segment {segment} symbol {truth.index[step]}: "
              f"{inside} more bit errors in the two segments around it, {outside} more "
              f"elsewhere (limit {limit:.0f}), at most {worst} more in one segment (limit "
              f"{segment_limit}), {slips} slips and {plain_slips} without the step")
        if outside > limit or worst > segment_limit:
            worse = sorted((key, int(extra[key])) for key in rest if extra[key] > 0)
            print(f"gen_top: more errors by (superframe, segment) {worse[:12]}")
            errors.append("the step adds errors outside the two segments around it")
        if plain_slips:
            errors.append(f"{plain_slips} slips without the step")
        if slips != plain_slips + 1:
            errors.append(f"{slips - plain_slips} slips from the step where one is expected")
    elif case.name in EDGE_OFFSETS:
        offset = case.channel["freq_offset"]
        hertz = 2.0 * channel.SYMBOL_RATE / 2.0 ** 32
        coarse = result.cfo.coarse[0][0] * hertz if result.cfo.coarse else None
        fine = result.cfo.freq_at_end[-1] * hertz
        print(f"gen_top: {case.name} offset {offset / 1e6:.0f} MHz, coarse estimate "
              f"{coarse / 1e6 if coarse is not None else float('nan'):.1f} MHz, NCO at the end "
              f"{fine / 1e6:.2f} MHz, {len(good)} of {len(held)} segments valid after lock")
        if coarse is None:
            errors.append("no coarse estimate")
        if abs(fine - offset) > FINE_LIMIT:
            errors.append(f"the fine loop ends {abs(fine - offset) / 1e6:.2f} MHz off")
        if len(result.frm.streams) != 1 or counts["relock"] != 1:
            errors.append("the framer does not hold lock")
        if not all(p.good for p in held):
            errors.append("a segment after acquisition is invalid")
    elif case.name == "flywheel":
        flywheel = [p for p in held if p.superframe in (4, 5)]
        print(f"gen_top: flywheel {counts['missed']} missed preambles, {counts['lof']} losses "
              f"of frame, {len(flywheel)} segments emitted in flywheel, "
              f"{sum(p.good for p in held)} of {len(held)} valid after lock")
        if counts["missed"] != 2 or counts["lof"] or len(result.frm.streams) != 1:
            errors.append("the bursts do not give two missed preambles and lock kept")
        if not flywheel or not all(p.good for p in held):
            errors.append("segments after the corrupted preamble are missing or invalid")
    elif case.name == "lof":
        second = [p for p in packets if p.stream == 1]
        resumed = [p for p in second if p.good]
        shift = sf_line(case, case.shift)
        figure = ((resumed[0].last_input - shift) * case.spc / frame.SF_SYM
                  if resumed else float("nan"))
        print(f"gen_top: lof {counts['missed']} missed preambles, {counts['lof']} losses of "
              f"frame, {counts['relock']} locks, {len(second)} segments after the relock, "
              f"first valid {figure:.2f} superframes after the shift")
        if counts["lof"] != 1 or counts["relock"] != 2 or len(result.frm.streams) != 2:
            errors.append("the shift does not give one loss of frame and a relock")
        if not resumed:
            errors.append("output does not resume after the relock")
    elif case.name == "reset_commit":
        first = notes[0]
        due = [sf.start_clock for stream in first.frm.streams for sf in stream.superframes
               if sf.start_clock > sf_line(case, case.commits[0][0] + 0.5)]
        if due:
            errors.append("the commit is taken before the reset")
    elif case.name == "reset_acq":
        first = notes[0]
        if not first.frm.streams or "done" in first.tap.events:
            errors.append("the reset does not fall between detection and acquired taps")
        print(f"gen_top: reset_acq {len(first.frm.streams)} stream before the reset, "
              f"{len(good)} valid segments after it")

    last_input = max(p.last_input for p in packets)
    apb += acceptance_reads(case, notes, reset_line, last_input)
    apb.sort(key=lambda access: access[0])
    return errors


def lof_bound(rate, run):
    """Segments from a loss to the pilot-check loss of frame that the test
    allows, for a fraction rate of failed checks and a run of run."""
    if rate >= 1.0:
        return run + LOF_SLACK_SEGS
    if rate <= 0.0:
        return float("inf")
    mean = (1 - rate ** run) / ((1 - rate) * rate ** run)
    return LOF_MEAN_TIMES * mean + LOF_SLACK_SEGS


def cut_closes(result):
    """Snapshots closed by a cut rather than by the report of segment 127."""
    full = sum(1 for _, report, _ in result.model.cpr_out.monitor
               if report.seg_valid and report.seg == mon.LAST_SEG)
    return len(result.snapshots) - min(full, len(result.snapshots))


def run_errors(case, notes, apb, reset_line):
    """Conditions and figures of an operating-point case.  The counter and
    STATUS reads are added to the accesses."""
    errors = []
    result = notes[0]
    packets = result.packets
    frm_out = result.frm
    counts = {name: int(np.count_nonzero(getattr(frm_out, "ev_" + name)))
              for name in ("relock", "missed", "lof")}
    slips = sum(report[3] for report in result.cpr.reports)
    retrains = len(result.tap.retrain_starts)
    diverged = result.tap.events.count("diverge")
    failed = result.tap.events.count("fail")
    good = [p for p in packets if p.good]
    held = packets[packets.index(good[0]):] if good else []
    run_limit = case.cfg["lof_pilot_run"]
    stops = [(s.stop_reason, s.stop_beat) for s in frm_out.streams]
    print(f"gen_top: {case.name} framer streams {stops}, {counts['relock']} locks, "
          f"{counts['lof']} losses of frame, {counts['missed']} missed preambles, {slips} slips, "
          f"{retrains} retrains, {diverged} divergences, {failed} failed acquisitions, "
          f"{len(good)} of {len(packets)} segments valid, longest pilot-check failure run "
          f"{result.pilot_fail_run} (lof_pilot_run {run_limit}), "
          f"{len(result.snapshots)} snapshots, {cut_closes(result)} cut")
    if not good:
        return errors + ["no valid segment"]

    if case.name.startswith(("run", "pilot_low")):
        if len(frm_out.streams) != 1 or counts["relock"] != 1 or counts["lof"]:
            errors.append("the framer does not hold lock")
        if counts["missed"]:
            errors.append("missed preambles on a clean channel")
        if slips:
            errors.append("quadrant slips on a clean channel")
        if retrains or diverged or failed:
            errors.append("a retrain, divergence or failed acquisition on a clean channel")
        if run_limit and result.pilot_fail_run >= run_limit:
            errors.append("the pilot-check failure run reaches lof_pilot_run")
        if not all(p.good for p in held):
            errors.append("a segment after acquisition is invalid")
    elif case.name == "gap":
        if len(frm_out.streams) != 1 or counts["lof"]:
            errors.append("the framer loses frame over an input gap")
        if not held[-1].good:
            errors.append("valid segments do not resume after the gap")
    elif case.name == "idle_edges":
        cpr_out = result.cpr
        shape = (len(cpr_out.boundaries), cpr_out.drains, len(cpr_out.orphan_beats))
        print(f"gen_top: {case.name} carrier streams, drains and orphan beats {shape}, "
              f"{len(cpr_out.drifts)} drifts, {len(result.cfo.drifts_applied)} applied")
        if len(frm_out.streams) != 1 or counts["lof"]:
            errors.append("the framer loses frame over an input gap")
        if shape != (IDLE_STREAMS, IDLE_DRAINS, IDLE_ORPHANS):
            errors.append("the gaps do not fall at the unit edges they are placed at")
        if not held[-1].good:
            errors.append("valid segments do not resume after the gaps")
    elif case.name == "cut":
        errors += cut_errors(case, result, counts)
    elif case.name == "cfo_ramp":
        hertz = 2.0 * channel.SYMBOL_RATE / 2.0 ** 32
        offset = RAMP_BASE + RAMP_STEP_AT[1] + RAMP_RISE + RAMP_BACK_AT[1]
        fine = result.cfo.freq_at_end[-1] * hertz
        deltas = [abs(delta) for _, _, delta in result.cfo.drifts_applied]
        print(f"gen_top: {case.name} offset at the end {offset / 1e6:.2f} MHz, NCO "
              f"{fine / 1e6:.2f} MHz, {len(deltas)} drifts applied, largest "
              f"{max(deltas, default=0)} (2^-16 turns a segment)")
        if len(frm_out.streams) != 1 or counts["relock"] != 1 or counts["lof"]:
            errors.append("the framer does not hold lock")
        if slips or retrains or diverged or failed:
            errors.append("a slip, retrain, divergence or failed acquisition")
        if run_limit and result.pilot_fail_run >= run_limit:
            errors.append("the pilot-check failure run reaches lof_pilot_run")
        if abs(fine - offset) > FINE_LIMIT:
            errors.append(f"the fine loop ends {abs(fine - offset) / 1e6:.2f} MHz off")
        if not all(p.good for p in held):
            errors.append("a segment after acquisition is invalid")
    elif case.name == "verify_stop":
        if len(frm_out.streams) != 2 or frm_out.streams[0].stop_reason != "verify":
            errors.append("the shift does not stop the first stream in verify")
        if counts["relock"] != 1 or counts["lof"]:
            errors.append("the second detection does not lock once")
        if any(p.stream == 0 for p in packets):
            errors.append("the stream stopped in verify emits segments")
        if not all(p.good for p in held):
            errors.append("a segment after acquisition is invalid")
    elif case.pilot_lof:
        first = frm_out.streams[0]
        loss = sf_line(case, LOSS_AT)
        starts = event_lines(result, 0)["retrain"]
        print(f"gen_top: {case.name} retrains start "
              f"{[round((s - loss) * case.spc / frame.SEG_SYM, 1) for s in starts]} segments "
              f"after the loss")
        after = [check[1] for check in result.model.framer_checks() if check[0] >= loss]
        if after and first.stop_reason != "pilot":
            rate = sum(after) / len(after)
            mean = (lof_bound(rate, run_limit) - LOF_SLACK_SEGS) / LOF_MEAN_TIMES
            print(f"gen_top: {case.name} {len(after)} valid checks after the loss, {rate:.1%} "
                  f"failed, a run of {run_limit} takes {mean:.0f} checks on average")
        if first.stop_reason != "pilot":
            errors.append("the pilot checks do not end the frame")
        else:
            g = result.model.g_frm
            lof = int(np.flatnonzero(frm_out.ev_lof)[0])
            fails = [check[1] for check in result.model.framer_checks()
                     if loss <= check[0] <= lof]
            rate = sum(fails) / len(fails) if fails else 0.0
            segments = lof_bound(rate, run_limit)
            print(f"gen_top: {case.name} loss of frame {(lof - loss) * case.spc / frame.SEG_SYM:.1f} "
                  f"segments after the loss, {len(fails)} valid checks of which {rate:.1%} "
                  f"failed (bound {segments:.0f} segments), stream stopped at beat "
                  f"{first.stop_beat % g.sf_beats} of its superframe")
            if lof - loss > segments * frame.SEG_SYM // case.spc:
                errors.append("loss of frame later than lof_pilot_run allows")
            if lof < loss:
                errors.append("loss of frame before the loss")
            if case.name == "lof_mid" and first.stop_beat % g.sf_beats == 0:
                errors.append("the stream stops at a superframe boundary")
        if not cut_closes(result):
            errors.append("no superframe is closed by a cut")
        if counts["relock"] < 2 or not packets[-1].good:
            errors.append("the framer does not lock again with valid segments")
    elif case.name == "los_silence":
        errors += silence_errors(case, result, apb)

    if errors:
        return errors
    last_input = max(p.last_input for p in packets)
    apb += acceptance_reads(case, notes, reset_line, last_input)
    apb.sort(key=lambda access: access[0])
    return errors


def cut_plan(case):
    """Units cut short, units that their drain completes, and the carrier
    streams, drains and orphan beats that CUT_GAPS give by the carrier
    specification. Each gap ends a stream and the next unit starts one, and
    a drain that writes a virtual beat counts once, as does the last one."""
    cut = set()
    completed = set()
    drains = 1
    orphans = 0
    for superframe, seg, beat, clocks in case.unit_gaps:
        beats = cpr.pre_beats(case.spc) if seg is None else cpr.seg_beats(case.spc)
        to_come = beats - beat + 1
        virtual = clocks - IDLE_END - 1
        if IDLE_END < clocks <= IDLE_END + to_come:
            cut.add((superframe, seg))
        elif clocks > IDLE_END + to_come:
            completed.add((superframe, seg))
        drains += virtual > 0
        orphans += to_come
    return cut, completed, (1 + len(case.unit_gaps), drains, orphans)


def carrier_unit_positions(result):
    """(superframe from the first preamble, segment or None) of every orm_cpr
    unit that is cut short or that its drain completes."""
    model = result.model
    first = model.frm.streams[0].superframes[0].number
    cut = set()
    completed = set()
    for unit in result.cpr.units:
        if not unit.partial:
            continue
        stream, b = model.line_units[unit.lines[0]]
        where = (int(model.b_superframe[stream][b]) - first, None if unit.pre else unit.seg)
        (cut if unit.cut else completed).add(where)
    return cut, completed


def cut_errors(case, result, counts):
    """The carrier unit shows exactly the cut units, drains and orphans that
    the gaps give, and the framer holds lock over them."""
    errors = []
    cpr_out = result.cpr
    shape = (len(cpr_out.boundaries), cpr_out.drains, len(cpr_out.orphan_beats))
    cut, completed = carrier_unit_positions(result)
    want_cut, want_completed, want_shape = cut_plan(case)
    print(f"gen_top: {case.name} carrier streams, drains and orphan beats {shape}, units cut "
          f"short {sorted(cut, key=str)}, completed by their drain "
          f"{sorted(completed, key=str)}, {len(cpr_out.drifts)} drifts")
    if len(result.frm.streams) != 1 or counts["lof"]:
        errors.append("the framer loses frame over an input gap")
    if cut != want_cut:
        errors.append(f"the carrier unit cuts short {sorted(cut, key=str)}, not "
                      f"{sorted(want_cut, key=str)}")
    if completed != want_completed:
        errors.append(f"the drain completes {sorted(completed, key=str)}, not "
                      f"{sorted(want_completed, key=str)}")
    if shape != want_shape:
        errors.append(f"carrier streams, drains and orphan beats {shape}, not {want_shape}")
    packets = result.packets
    good = [p for p in packets if p.good]
    if not good or not packets[-1].good:
        errors.append("valid segments do not resume after the gaps")
    return errors


def silence_errors(case, result, apb):
    """The superframe cut by the loss of signal gets no report after the
    silence starts, so the monitor closes it SF_IDLE clocks after its last
    report. The snapshots take that close, and the snapshot registers are
    read at the end of the silence."""
    errors = []
    model = result.model
    entries = [report for _, report, _ in model.cpr_out.monitor]
    result.snapshots = mon.snapshots(entries, idle_end=True)
    last = entries[-1] if entries else None
    if len(result.frm.streams) != 1 or result.frm.streams[0].stop_beat is not None:
        errors.append("the framer stops the stream")
    if last is None or not last.seg_valid or last.seg == mon.LAST_SEG:
        errors.append("the last report does not leave a superframe open")
    beats_los = np.asarray(model.inp.los, dtype=bool)
    beats_blank = np.asarray(model.inp.blank, dtype=bool)
    if not beats_los.any():
        errors.append("the dark input does not enter loss of signal")
    if errors:
        return errors

    # event lines, with the window of the cut superframe starting at the
    # report of segment 127 of the superframe before it
    valid_clocks = np.flatnonzero(model.valid)
    events = event_lines(result, 0)
    for name, level in (("los", beats_los), ("blank", beats_blank)):
        rises = np.flatnonzero(level & ~np.concatenate([[False], level[:-1]]))
        events[name] = valid_clocks[rises]
    events["tgt_fail"] = np.array([fit_clock(model, f) for f in model.tgt_model.fits
                                   if not f.solved], dtype=np.int64)
    closes = [p for p in result.packets if p.seg == mon.LAST_SEG]
    start = closes[-1].last_input
    margin = COUNTER_MARGIN[case.spc]
    names = [name.lower() for name, _ in csr.COUNTERS]
    snap = result.snapshots[-1]
    counts = list(snap.counts)
    for name in SILENCE_EVENTS:
        if np.any(np.abs(events[name] - start) <= margin):
            errors.append(f"a {name} event lies near the start of the cut superframe")
        counts[names.index(name)] = int(np.count_nonzero(events[name] > start))
    if result.tap.events.count("diverge") or result.tap.events.count("fail"):
        errors.append("a divergence or failed acquisition")
    if not counts[names.index("los")] or not counts[names.index("retrain")]:
        errors.append("the cut superframe counts no loss of signal or no retrain")
    print(f"gen_top: {case.name} {len(result.snapshots)} snapshots, the last closed after "
          f"segment {last.seg} with counts {counts}, SNR {snap.snr} valid {snap.valid}")

    # snapshot registers after the silence
    line = len(model.valid) - 100
    seq = len(result.snapshots) | snap.valid[0] << 16 | snap.valid[1] << 17
    apb.append((line, 0, csr.ADDR_SF_SEQ, seq))
    for k, value in enumerate(counts):
        apb.append((line, 0, csr.ADDR_SF_CNT + 4 * k, value))
    apb.append((line, 0, csr.ADDR_SF_SNR, (snap.snr[0] & 0xFFFF) | (snap.snr[1] & 0xFFFF) << 16))
    return errors


def check_pauses(result):
    """(units, stream, superframe, segment) from every valid pilot check
    that orm_frm takes to the next one of the same stream, with the
    superframe and segment of the later check."""
    model = result.model
    held = model.held_reports()
    valid = getattr(model.cpr_out, "pilot_valid", None)
    owners = model.report_owners(model.cpr_out)
    previous = {}
    pauses = []
    for index, ((unit, line), row) in enumerate(zip(owners, model.cpr_out.reports)):
        check = valid[index] if valid is not None else row[2]
        if not check or index in held:
            continue
        if unit is not None:
            stream, b = model.line_units[unit.lines[0]]
        else:
            stream, b = model.line_units[line]
            b -= model.g.seg_beats - 1
        seg, epoch = int(row[0]), int(row[1])
        number = ((frame.SEG_PER_SF + 1) * epoch + seg) % UNIT_SPAN
        if stream in previous:
            pauses.append(((number - previous[stream]) % UNIT_SPAN, stream,
                           int(model.b_superframe[stream][b]), seg))
        previous[stream] = number
    return pauses


def retrain_segment(model, result):
    """(superframe, segment) of each report that took CTRL.retrain."""
    taken = []
    for update in result.tap.updates:
        if update.outcome == tap.OUT_RETRAIN:
            superframe = int(model.b_superframe[update.stream][update.beat])
            taken.append((superframe, update.seg_id % frame.SEG_PER_SF))
    return taken


def gap_errors(case, result):
    """Conditions of the pause and relock cases: a pause of half the unit
    span or more while lock holds, or a pilot-check loss of frame in
    superframe 5 followed by a new run, whose first load discards the fit of
    superframe 4."""
    errors = []
    model = result.model
    frm_out = result.frm
    packets = result.packets
    counts = {name: int(np.count_nonzero(getattr(frm_out, "ev_" + name)))
              for name in ("relock", "missed", "lof")}
    pauses = check_pauses(result)
    longest = max(pauses, default=(0, None, None, None))
    stops = [(s.stop_reason, s.superframes[0].number if s.superframes else None)
             for s in frm_out.streams]
    print(f"gen_top: {case.name} framer streams {stops}, {counts['relock']} locks, "
          f"{counts['missed']} missed preambles, {counts['lof']} losses of frame, longest "
          f"pause of the pilot checks {longest[0]} units before superframe {longest[2]} "
          f"segment {longest[3]}, {len(result.tap.retrain_starts)} retrains, "
          f"{sum(p.good for p in packets)} of {len(packets)} segments valid")
    if not packets or not packets[-1].good:
        errors.append("valid segments do not resume")

    if case.name in ("retrain_gap", "flywheel_gap"):
        if len(frm_out.streams) != 1 or counts["lof"]:
            errors.append("the framer loses frame")
        if longest[0] < UNIT_SPAN // 2:
            errors.append(f"no pause of the pilot checks of {UNIT_SPAN // 2} units or more")
        if not result.tap.retrain_starts:
            errors.append("no retrain")
    if case.name == "retrain_gap":
        taken = retrain_segment(model, result)
        want = (3, GAP_RETRAIN_SEG[case.spc])
        print(f"gen_top: {case.name} CTRL.retrain taken by the reports of {taken}")
        if taken[:1] != [want]:
            errors.append(f"CTRL.retrain is not taken by the report of segment {want[1]} of "
                          f"superframe {want[0]}")
        if counts["missed"] != (1 if case.spc == 2 else 0):
            errors.append(f"{counts['missed']} missed preambles")
    elif case.name == "flywheel_gap" and counts["missed"] not in (1, 2):
        errors.append(f"{counts['missed']} missed preambles, where the blanking spans one "
                      "or two")
    if case.name in ("cut_relock", "cut_random"):
        errors += relock_errors(case, result, stops)
    return errors


def relock_errors(case, result, stops):
    """The pilot checks end the first stream in superframe 5 and the next run
    starts superframe 6, whose load comes at most LS_SOLVE_LAT clocks after
    the fit of superframe 4 closed, in cut_random exactly that many, and
    discards the fit."""
    errors = []
    model = result.model
    tgt_model = model.tgt_model
    first = result.frm.streams[0]
    last = first.superframes[-1].number if first.superframes else None
    if len(stops) != 2 or first.stop_reason != "pilot" or last != 5 or stops[1][1] != 6:
        return [f"the streams are {stops}, where a pilot check must end superframe 5 and the "
                "next run start superframe 6"]
    loads = [load for load in tgt_model.loads if load_superframe(model, load) == 6]
    fits = [f for f in tgt_model.fits if loads and f.close_line < loads[0].line]
    fit = fits[-1] if fits else None
    if fit is None or not fit.solved or fit.epoch != 4 % 4:
        return errors + ["the last fit before the load of superframe 6 is not the solved fit "
                         "of superframe 4"]
    load = loads[0]
    after = load.line - fit.close_line
    print(f"gen_top: {case.name} superframe 6 loaded {after} clocks after the fit of "
          f"superframe 4 closed, source {load.source}, fits "
          f"{[(f.epoch, f.cause or 'solved') for f in tgt_model.fits]}")
    if case.name == "cut_random" and after != tgt.LS_SOLVE_LAT:
        errors.append(f"the load of superframe 6 comes {after} clocks after the close, not on "
                      f"the clock of the solve, {tgt.LS_SOLVE_LAT}")
    elif not 0 < after <= tgt.LS_SOLVE_LAT:
        errors.append(f"the load of superframe 6 comes {after} clocks after the close, "
                      f"not within {tgt.LS_SOLVE_LAT}")
    if load.fit is fit or load.late is not fit:
        errors.append("the load of superframe 6 does not discard the fit still being solved")
    return errors


def packet_key(packet):
    return (packet.superframe, packet.seg, packet.tuser, tuple(packet.beats))


# =============================================================================
# Output files
# =============================================================================

def monitor_settings(notes):
    """SF_THR_* and SNR_FLOOR for the top-level test: the thresholds of the
    counters the model knows by superframe sit at their medians, so that
    some snapshots cross them, and the others cannot be crossed."""
    snaps = [s for result in notes for s in result.snapshots]
    thresholds = [mon.COUNT_MAX] * mon.NUM_CNT
    thresholds[mon.EV_SLIP] = 0
    for k in (mon.EV_PILOT_FAIL, mon.EV_PILOT_ERR):
        values = sorted(s.counts[k] for s in snaps)
        thresholds[k] = values[len(values) // 2] if values else 0
    floors = []
    for pol in range(2):
        values = sorted(s.snr[pol] for s in snaps if s.valid[pol])
        floors.append(values[len(values) // 2] if values else -1)
    floor = (floors[0] & 0xFFFF) | (floors[1] & 0xFFFF) << 16
    return thresholds, floor


def write_monitor(out, notes):
    """mon.txt: the thresholds and floor, per group its snapshot count and
    the totals of orm_frm's events, then per snapshot a line of decimals:
    group, seq, valid X, valid Y, SNR X, SNR Y, the counts of slips, failed
    pilot checks and pilot errors, and the causes it sets in hex."""
    thresholds, floor = monitor_settings(notes)
    lines = [" ".join(str(v) for v in thresholds) + f" {floor:x}", str(len(notes))]
    for result in notes:
        lines.append(f"{len(result.snapshots)} {int(result.frm.ev_relock.sum())} "
                     f"{int(result.frm.ev_lof.sum())} {int(result.frm.ev_missed.sum())}")
    for group, result in enumerate(notes):
        for snap in result.snapshots:
            causes = mon.causes_of(snap, thresholds, floor)
            lines.append(f"{group} {snap.seq} {snap.valid[0]} {snap.valid[1]} {snap.snr[0]} "
                         f"{snap.snr[1]} {snap.counts[mon.EV_SLIP]} "
                         f"{snap.counts[mon.EV_PILOT_FAIL]} {snap.counts[mon.EV_PILOT_ERR]} "
                         f"{causes:x}")
    (out / "mon.txt").write_text("\n".join(lines) + "\n")


def write_files(out, case, beats, apb, groups, required, reset_line, tready):
    out.mkdir(parents=True, exist_ok=True)
    rows = channel.beat_rows(beats)
    np.savetxt(out / "stim.txt", rows, fmt="%d", delimiter=" ")
    with open(out / "apb.txt", "w") as handle:
        for line, write, address, data in apb:
            handle.write(f"{line} {write} {address} {data:08x}\n")
    packets = sum(len(group) for group in groups)
    with open(out / "expect.txt", "w") as handle:
        for number, group in enumerate(groups):
            for packet in group:
                handle.write(f"{number} {packet.superframe} {packet.seg} {packet.tuser} "
                             f"{packet.first_input} {packet.last_input} {len(packet.beats)}\n")
                for tdata, tkeep, tlast in packet.beats:
                    handle.write(f"{tdata:x} {tkeep:x} {int(tlast)}\n")
    reset_clocks = RESET_CLOCKS if reset_line is not None else 0
    limit = LATENCY_LIMIT if case.check_latency else 0
    meta = [case.spc, len(rows), packets, len(groups[0]), required,
            -1 if reset_line is None else reset_line, reset_clocks, case.tready_mode,
            case.tready_percent, tready["seed"], tready["random"][0], tready["random"][1],
            tready["hold"][0], tready["hold"][1], limit, case.check_drops, len(apb)]
    (out / "meta.txt").write_text(" ".join(str(v) for v in meta) + "\n")


# =============================================================================
# Main
# =============================================================================

def failed(errors):
    """Print the case's errors and tell whether there were any."""
    for message in errors:
        print(f"gen_top: {message}")
    return bool(errors)


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("--case", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--reduced", action="store_true")
    parser.add_argument("--set", action="append", default=[], metavar="FIELD=VALUE",
                        help="change a field of the case's configuration")
    args = parser.parse_args()

    started = time.time()
    case = Case(args.case, args.reduced)
    for item in args.set:
        name, value = item.split("=")
        case.cfg = with_changes(case.cfg, **{name: int(value, 0)})
        case.hunt_commits = [with_changes(cfg, **{name: int(value, 0)})
                             for cfg in case.hunt_commits]
        case.commits = [(position, with_changes(cfg, **{name: int(value, 0)}))
                        for position, cfg in case.commits]
    beats, truth = make_beats(case, args.seed, args.seed + 1000 if case.bubbles else None)
    lines = len(beats)

    if case.name in ("retrain", "retrain_gap"):
        place_retrain(case, beats)
    apb, commit_lines = accesses(case)

    reset_line = None
    required = 0
    if case.reset_at is None:
        result = run_model(case, beats, commit_lines, retrain=retrain_lines(case))
        groups = [result.packets, []]
        required = len(result.packets)
        notes = [result]
    else:
        reset_line = sf_line(case, case.reset_at)
        first = run_model(case, beats, [] if case.commit_lost else commit_lines, 0, reset_line)

        # packets that leave well before the reset must arrive
        groups = [first.packets]
        margin = REQUIRED_MARGIN[case.spc]
        required = sum(1 for p in first.packets if p.last_input + margin < reset_line)

        # the beat on the first clock after the reset is ignored, and the
        # next three are bubbles, so the new run starts after them
        restart = reset_line + RESET_CLOCKS
        beats["valid"][restart] = True
        beats["valid"][restart + 1:restart + 4] = False
        second = run_model(case, beats, [], restart + 4, None, chain.reset_cfg())
        for packet in second.packets:
            packet.first_input += restart + 4
            packet.last_input += restart + 4
        groups.append(second.packets)
        notes = [first, second]
        if (required == 0 and not case.empty_before_reset) or not second.packets:
            print("gen_top: the reset case has no packets on one side")
            return 1

    # gap-free run for the bubble case
    if case.bubbles:
        plain, _ = make_beats(case, args.seed)
        reference = run_model(case, plain, commit_lines)
        if [packet_key(p) for p in reference.packets] != [packet_key(p) for p in groups[0]]:
            print("gen_top: bubbles change the model's packets")
            return 1

    # TREADY pattern
    tready = {"seed": args.seed, "random": (0, 0), "hold": (0, 0)}
    if case.tready_mode == TREADY_PATTERN:
        tready["random"] = (sf_line(case, case.random_span[0]), sf_line(case, case.random_span[1]))
        fifo_beats = 4 * (-(-frame.DATA_SYM // case.spc))
        tready["hold"] = (sf_line(case, case.hold[0]), 4 * fifo_beats + 200)

    packets = groups[0] + groups[1]
    if not packets:
        print("gen_top: no packet is expected")
        return 1
    if case.name == "clean" and not any(p.good for p in packets):
        print("gen_top: no valid segment after acquisition")
        return 1
    for result in notes:
        if not case.pilot_lof and any(s.stop_reason == "pilot" for s in result.frm.streams):
            print("gen_top: the model's pilot checks declare loss of frame "
                  f"({result.pilot_fail_run} failed checks in a row)")
            return 1

    if case.name in TGT_CASES and failed(target_errors(case, notes[0], apb)):
        return 1

    if case.name in TRACKING_CASES and failed(tracking_errors(case, notes[0])):
        return 1

    if case.name in RUN_CASES and failed(run_errors(case, notes, apb, reset_line)):
        return 1

    if case.name in ACCEPT_CASES and failed(acceptance_errors(case, notes, apb, args.seed,
                                                              reset_line)):
        return 1

    if case.name in GAP_CASES and failed(gap_errors(case, notes[0])):
        return 1
    if case.name in EDGE_CASES and failed(blank_edge_errors(case, notes[0], truth)):
        return 1
    if case.name in GAP_CASES or case.name in EDGE_CASES:
        last_input = max(p.last_input for p in packets)
        apb += acceptance_reads(case, notes, reset_line, last_input)
        apb.sort(key=lambda access: access[0])

    write_files(args.out, case, beats, apb, groups, required, reset_line, tready)
    write_monitor(args.out, notes)
    good = sum(p.good for p in packets)
    print(f"gen_top: {args.case} SYM_PER_CLK={case.spc}, {lines} lines, {len(packets)} packets "
          f"({good} valid), first packet superframe {packets[0].superframe} segment "
          f"{packets[0].seg}, loop rounds {max(r.rounds for r in notes)} whole and "
          f"{max(r.window_rounds for r in notes)} in windows, "
          f"longest pilot-check failure run {max(r.pilot_fail_run for r in notes)}, "
          f"{time.time() - started:.1f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())
