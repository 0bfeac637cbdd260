# =============================================================================
# mon.py : superframe counts, SNR estimate and snapshot causes
# =============================================================================
"""orm_mon clock by clock: totals, counts of the current superframe, the
close on the report of segment 127, on the first report after a cut
superframe or after SF_IDLE clocks without a report, the SNR of each
polarization and the snapshot with its interrupt causes SNAP_LAT clocks
after the close.
"""

import math
from dataclasses import dataclass, field

# =============================================================================
# Constants
# =============================================================================

NUM_CNT       = 14
NUM_EVENTS    = 13
EV_SLIP       = 8
EV_PILOT_FAIL = 10
EV_PILOT_ERR  = 13
LAST_SEG      = 127
SNAP_LAT      = 3
SF_IDLE       = 4096       # clocks without a report that close a superframe
COUNT_MAX     = (1 << 16) - 1
SUM_MAX       = (1 << 40) - 1
SEQ_MASK      = (1 << 16) - 1
SNR_MAX       = 32767
LOG_FRAC      = 8
MANT_BITS     = 6
DB_SCALE      = 12330      # 10 log10(2) 2^12
DB_SHIFT      = 16

IRQ_SNAP      = 12
IRQ_SNR       = (13, 14)
IRQ_THR       = 16

# 256 log2(1 + m / 64), rounded
LOG_TABLE = tuple(int(math.floor(256 * math.log2(1 + m / 64) + 0.5)) for m in range(64))


# =============================================================================
# SNR
# =============================================================================

def log2_fixed(value):
    """L(v): log2 of v >= 1 with 8 fraction bits, 6-bit mantissa."""
    if value < 1:
        raise ValueError("log of a value below 1")
    lead = value.bit_length() - 1
    mant = ((value << MANT_BITS) >> lead) - (1 << MANT_BITS)
    return (lead << LOG_FRAC) + LOG_TABLE[mant]


def snr_db(ref, err):
    """(SNR in dB with 4 fraction bits, valid) of the energy sums ER, EZ."""
    if ref == 0:
        return 0, 0
    if err == 0:
        return SNR_MAX, 1
    diff = log2_fixed(ref) - log2_fixed(err)
    return (diff * DB_SCALE + (1 << (DB_SHIFT - 1))) >> DB_SHIFT, 1


def to_signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


# =============================================================================
# Reports and snapshots
# =============================================================================

@dataclass
class Report:
    """Segment or preamble report of orm_cpr on one clock."""

    seg_valid: int = 0
    seg: int = 0
    good: int = 0
    pilot_err: int = 0
    seg_err: tuple = (0, 0)
    seg_ref: tuple = (0, 0)
    pre_valid: int = 0
    pre_err: tuple = (0, 0)
    pre_ref: tuple = (0, 0)
    events: int = 0           # event bits raised with the report (slip, pilot_fail)


@dataclass
class Snapshot:
    counts: list = field(default_factory=lambda: [0] * NUM_CNT)
    snr: tuple = (0, 0)
    valid: tuple = (0, 0)
    seq: int = 0

    def copy(self):
        return Snapshot(list(self.counts), tuple(self.snr), tuple(self.valid), self.seq)


def event_counts(events, report):
    """What one clock adds to each counter."""
    counts = [events >> k & 1 for k in range(NUM_EVENTS)]
    pilot = 0
    if report is not None and report.seg_valid and report.good:
        pilot = report.pilot_err
    return counts + [pilot]


def cuts(report, is_open, last_seg):
    """A report that closes a cut superframe on its clock: a preamble report,
    or a segment report no later than the last one, while a superframe is
    open.  Segment 127 always closes in the usual way."""
    if report is None or not is_open:
        return False
    if report.seg_valid and report.seg == LAST_SEG:
        return False
    return bool(report.pre_valid or (report.seg_valid and report.seg <= last_seg))


def causes_of(snapshot, thresholds, floor):
    """IRQ_STATUS bits 12 to 29 of a snapshot, with SF_THR_* and SNR_FLOOR."""
    bits = 1 << IRQ_SNAP
    floors = (to_signed16(floor), to_signed16(floor >> 16))
    for pol in range(2):
        if snapshot.valid[pol] and to_signed16(snapshot.snr[pol]) < floors[pol]:
            bits |= 1 << IRQ_SNR[pol]
    for k in range(NUM_CNT):
        if snapshot.counts[k] > thresholds[k]:
            bits |= 1 << (IRQ_THR + k)
    return bits


# =============================================================================
# Clock-by-clock model
# =============================================================================

class Monitor:

    def __init__(self):
        self.reset()

    def reset(self):
        self.counts = [0] * NUM_CNT
        self.err = [0, 0]
        self.ref = [0, 0]
        self.pipe = []           # (clocks left, snapshot) after a close
        self.snapshot = Snapshot()
        self.is_open = False
        self.last_seg = 0
        self.idle = 0

    def close(self):
        snr = [snr_db(self.ref[p], self.err[p]) for p in range(2)]
        closed = Snapshot(list(self.counts), tuple(s for s, _ in snr),
                          tuple(v for _, v in snr), 0)
        self.pipe.append((SNAP_LAT - 1, closed))
        self.counts = [0] * NUM_CNT
        self.err = [0, 0]
        self.ref = [0, 0]
        self.is_open = False

    def clock(self, events, report, thresholds, floor):
        """One clock; returns the snapshot causes raised on it."""
        causes = 0

        # snapshot load, SNAP_LAT clocks after the close
        if self.pipe and self.pipe[0][0] == 0:
            _, closed = self.pipe.pop(0)
            closed.seq = (self.snapshot.seq + 1) & SEQ_MASK
            causes = causes_of(closed, thresholds, floor)
            self.snapshot = closed
        self.pipe = [(left - 1, snap) for left, snap in self.pipe]

        # idle close, decided on the state at the start of the clock
        was_open = self.is_open
        reported = report is not None and bool(report.seg_valid or report.pre_valid)
        idle_close = was_open and not reported and self.idle == SF_IDLE - 1

        # cut close, before this clock's events
        if cuts(report, self.is_open, self.last_seg):
            self.close()

        added = event_counts(events, report)
        for k in range(NUM_CNT):
            self.counts[k] = min(COUNT_MAX, self.counts[k] + added[k])
        if report is not None:
            if report.seg_valid and report.good:
                self.accumulate(report.seg_err, report.seg_ref)
            if report.pre_valid:
                self.accumulate(report.pre_err, report.pre_ref)

        # close
        if report is not None and report.seg_valid:
            self.is_open = True
            self.last_seg = report.seg
            if report.seg == LAST_SEG:
                self.close()

        # idle close, after this clock's events
        if idle_close:
            self.close()
        self.idle = 0 if (not was_open or reported or idle_close) else self.idle + 1
        return causes

    def accumulate(self, err, ref):
        for p in range(2):
            self.err[p] = min(SUM_MAX, self.err[p] + int(err[p]))
            self.ref[p] = min(SUM_MAX, self.ref[p] + int(ref[p]))


def snapshots(reports, idle_end=False):
    """Snapshots of a report sequence in order, one per close, for the
    whole-chain model.  Only the events that come with a report are counted.
    The sequence holds no clocks, so a pause of more than SF_IDLE clocks is
    taken to fall only before a report that cuts the open superframe, where
    the idle close gives the same snapshot.  With idle_end, the sequence is
    followed by at least SF_IDLE clocks with no report, so a superframe open
    at its end is closed."""
    counts = [0] * NUM_CNT
    err = [0, 0]
    ref = [0, 0]
    is_open = False
    last_seg = 0
    result = []

    def close():
        snr = [snr_db(ref[p], err[p]) for p in range(2)]
        result.append(Snapshot(list(counts), tuple(s for s, _ in snr),
                               tuple(v for _, v in snr), len(result) + 1))

    for report in reports:
        if cuts(report, is_open, last_seg):
            close()
            counts = [0] * NUM_CNT
            err = [0, 0]
            ref = [0, 0]
            is_open = False
        added = event_counts(report.events, report)
        for k in range(NUM_CNT):
            counts[k] = min(COUNT_MAX, counts[k] + added[k])
        for flag, e, r in ((report.seg_valid and report.good, report.seg_err, report.seg_ref),
                           (report.pre_valid, report.pre_err, report.pre_ref)):
            if flag:
                for p in range(2):
                    err[p] = min(SUM_MAX, err[p] + int(e[p]))
                    ref[p] = min(SUM_MAX, ref[p] + int(r[p]))
        if report.seg_valid:
            is_open = True
            last_seg = report.seg
            if report.seg == LAST_SEG:
                close()
                counts = [0] * NUM_CNT
                err = [0, 0]
                ref = [0, 0]
                is_open = False
    if idle_end and is_open:
        close()
    return result
