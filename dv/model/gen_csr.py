#!/usr/bin/env python3
# =============================================================================
# gen_csr.py : clock-by-clock stimulus of the register and monitor bench
# =============================================================================
"""Writes the files that tb_orm_csr reads, one value a token.

meta.txt    decimal: SYM_PER_CLK, ENGINES_PER_DIM, clocks, committed sets
stim.txt    one line a clock: rst_n psel penable pwrite, paddr pwdata in hex,
            pstrb sf_start chain_empty epoch sync_state los blank acquired
            retraining pwr_x pwr_y (decimal), events in hex, rpt_valid
            rpt_seg rpt_good pilot_err (decimal), segment EZ X, EZ Y, ER X,
            ER Y in hex, pre_valid, preamble EZ X, EZ Y, ER X, ER Y in hex
expect.txt  one line a clock, the outputs of that clock: prdata in hex,
            pready pslverr irq retrain_req ctrl_enable, committed set index,
            then the 14 totals of the 3-bit copy of orm_mon (decimal)
cfg.txt     per committed set a line: pairs of shadow offset and word in hex

Before writing anything the register header is compared with the map of
the model, and the process exits with status 1 on a difference.
"""

import argparse
import pathlib
import random
import re
import sys

from ormoc import csr
from ormoc import mon

BUILDS = {"full": (8, 10), "reduced": (2, 3)}

NRG_MAX  = (1 << 36) - 1
HOLES    = (0x01E, 0x024, 0x03C, 0x0AC, 0x0BC, 0x0C4, 0x0FC, 0x138, 0x13C, 0x178, 0x17C,
            0x188, 0x1BC, 0x1F8, 0x1FC, 0x200, 0x800, 0xFFC, 0x001, 0x0C2, 0x103, 0x181)
GAP      = 3          # clocks between reports
CUT_GAP  = 12         # clocks between reports around a cut, a segment at full size


# =============================================================================
# Register header
# =============================================================================

def header_macros(path):
    """Object-like macros with integer values, and function-like macros."""
    plain = {}
    functions = {}
    for line in pathlib.Path(path).read_text().splitlines():
        match = re.match(r"\s*#define\s+(\w+)(\(([\w\s,]*)\))?\s+(.*)$", line)
        if not match:
            continue
        name, _, args, body = match.groups()
        body = re.sub(r"/\*.*?\*/", "", body).strip()
        if args is not None:
            functions[name] = ([a.strip() for a in args.split(",") if a.strip()], body)
            continue
        value = evaluate(body, plain)
        if value is not None:
            plain[name] = value
    return plain, functions


def evaluate(body, plain, arguments=None):
    text = re.sub(r"\(unsigned\)", "", body)
    text = re.sub(r"\b(0x[0-9A-Fa-f]+|\d+)[uUlL]+\b", r"\1", text)
    for name, value in (arguments or {}).items():
        text = re.sub(rf"\b{name}\b", str(value), text)
    for name in sorted(plain, key=len, reverse=True):
        text = re.sub(rf"\b{name}\b", str(plain[name]), text)
    if not re.fullmatch(r"[0-9xXa-fA-F\s()+\-*<>&|~]*", text) or not text.strip():
        return None
    try:
        return eval(text, {"__builtins__": {}})  # noqa: S307, digits and operators only
    except SyntaxError:
        return None


def check_header(path, regs):
    """Differences between the header and the map, one line each."""
    plain, functions = header_macros(path)
    problems = []

    def offset_of(name):
        if f"ORM_{name}" in plain:
            return plain[f"ORM_{name}"]
        match = re.match(r"(\w+?)_(\d+)$", name)
        if match and f"ORM_{match.group(1)}" in functions:
            args, body = functions[f"ORM_{match.group(1)}"]
            return evaluate(body, plain, {args[0]: int(match.group(2))})
        match = re.match(r"(CNT|SF_CNT|SF_THR)_(\w+)$", name)
        if match:
            index = [n for n, _ in csr.COUNTERS].index(match.group(2))
            function = functions.get(f"ORM_{match.group(1)}")
            if function:
                return evaluate(function[1], plain, {function[0][0]: index})
        return None

    for reg in regs:
        seen = offset_of(reg.name)
        if seen != reg.offset:
            problems.append(f"offset of {reg.name}: header {seen}, map 0x{reg.offset:03X}")

    masks = {item.mask for reg in regs for item in reg.fields}
    masks |= {1 << b for b in range(csr.IRQ_W)}
    offsets = {f"ORM_{reg.name}" for reg in regs}
    for name, value in plain.items():
        if name in offsets:
            continue
        if name.endswith("_MASK") and value not in masks:
            problems.append(f"{name} = 0x{value:08X} is the mask of no field")
        if name.endswith("_SHIFT") and name[:-6] + "_MASK" in plain:
            mask = plain[name[:-6] + "_MASK"]
            if mask and (mask & -mask) != 1 << value:
                problems.append(f"{name} = {value} does not match its mask")

    resets = {}
    for reg in regs:
        base = re.sub(r"_\d+$", "", reg.name)
        if reg.mask("RW"):
            resets.setdefault(base, reg.reset)
    for base, value in resets.items():
        seen = plain.get(f"ORM_{base}_RESET")
        if seen is None and re.match(r"SF_THR_", base):
            seen = plain.get("ORM_SF_THR_RESET")
        if seen != value:
            problems.append(f"reset of {base}: header {seen}, map 0x{value:08X}")

    causes = {"LOF": 0, "LOCK": 1, "LOS": 2, "BLANK": 3, "DROP": 4, "RETRAIN": 5, "SLIP": 6,
              "ENG_DROP": 7, "COMMIT": 8, "ACQ_FAIL": 9, "DIVERGE": 10, "TGT_FAIL": 11,
              "SNAP": 12, "SNR_X": 13, "SNR_Y": 14}
    for cause, bit in causes.items():
        if plain.get(f"ORM_IRQ_{cause}") != 1 << bit:
            problems.append(f"ORM_IRQ_{cause}: header {plain.get(f'ORM_IRQ_{cause}')}, "
                            f"map 0x{1 << bit:08X}")
    return problems


# =============================================================================
# Stimulus builder
# =============================================================================

class Bench:
    """Clocks of stimulus, run through the model as they are added."""

    def __init__(self, spc, engines, seed):
        self.model = csr.Model(spc, engines)
        self.regs = self.model.regs
        self.rng = random.Random(seed)
        self.side = csr.Inputs()
        self.rows = []
        self.sets = []
        self.set_index = {}
        self.flags = set()

    # -------------------------------------------------------------------------
    # Clocks
    # -------------------------------------------------------------------------

    def tick(self, **pulse):
        inputs = csr.Inputs(**{**self.side.__dict__, **pulse})
        out = self.model.step(inputs)
        key = tuple(sorted(out.committed.items()))
        if key not in self.set_index:
            self.set_index[key] = len(self.sets)
            self.sets.append(key)
        self.rows.append((inputs, out, self.set_index[key]))
        return out

    def idle(self, count=1):
        for _ in range(count):
            self.tick()

    def access(self, write, address, data=0, strb=0xF, on_setup=None, on_access=None):
        """One APB transfer; returns (read data, error) of the completing clock."""
        bus = dict(psel=1, pwrite=int(write), paddr=address & 0xFFF,
                   pwdata=data & csr.WORD_MASK if write else self.rng.getrandbits(32),
                   pstrb=strb if write else 0)
        self.tick(penable=0, **bus, **(on_setup or {}))
        waits = 0
        while True:
            out = self.tick(penable=1, **bus, **((on_access or {}) if waits == 0 else {}))
            if out.pready:
                return out.prdata, out.pslverr
            waits += 1

    def write(self, address, data, strb=0xF, **sides):
        self.access(True, address, data, strb, **sides)
        self.tick()

    def read(self, address, **sides):
        self.access(False, address, **sides)
        self.tick()

    # -------------------------------------------------------------------------
    # Monitor inputs
    # -------------------------------------------------------------------------

    def segment(self, seg, good=1, pilot_err=None, err=None, ref=None, **more):
        rng = self.rng
        report = mon.Report(
            seg_valid=1, seg=seg, good=good,
            pilot_err=rng.randrange(5) if pilot_err is None else pilot_err,
            seg_err=err or (rng.randrange(1 << 20), rng.randrange(1 << 20)),
            seg_ref=ref or (rng.randrange(1 << 22), rng.randrange(1 << 22)))
        return dict(report=report, **more)

    def preamble(self, err=None, ref=None):
        rng = self.rng
        report = mon.Report(pre_valid=1,
                            pre_err=err or (rng.randrange(1 << 26), rng.randrange(1 << 26)),
                            pre_ref=ref or (rng.randrange(1 << 30), rng.randrange(1 << 30)))
        return dict(report=report)

    def superframe(self, last=126, events=0.0, **segment_args):
        """Preamble report and segments 0 to last, with random events; the
        caller closes it with segment 127."""
        self.tick(**self.preamble())
        self.idle(GAP)
        for seg in range(last + 1):
            pulse = self.segment(seg, **segment_args)
            if self.rng.random() < events:
                pulse["events"] = self.rng.getrandbits(mon.NUM_EVENTS)
            self.tick(**pulse)
            self.idle(GAP)

    def close(self, **more):
        return self.tick(**self.segment(mon.LAST_SEG, **more))


# =============================================================================
# Sequences
# =============================================================================

def register_addresses(bench):
    return [reg.offset for reg in bench.regs]


def seq_reset_values(bench):
    for address in register_addresses(bench):
        bench.read(address)


def seq_first_clock(bench):
    """An access phase on the first clock after reset waits, and one whose
    setup phase is there completes at once."""
    for _ in range(4):
        bench.tick(rst_n=0)
    bench.side.rst_n = 0
    bench.tick(psel=1, penable=0, paddr=csr.ADDR_ID)
    bench.side.rst_n = 1
    while not bench.tick(psel=1, penable=1, paddr=csr.ADDR_ID).pready:
        pass
    bench.idle()
    for _ in range(3):
        bench.tick(rst_n=0)
    bench.read(csr.ADDR_BUILD)


def seq_patterns(bench):
    """All ones, all zeros and random words with random strobes to every
    register, each read back."""
    rng = bench.rng
    for reg in bench.regs:
        for data, strb in ((csr.WORD_MASK, 0xF), (0, 0xF), (csr.WORD_MASK, 0x5),
                           (rng.getrandbits(32), rng.randrange(16)), (csr.WORD_MASK, 0xA)):
            if reg.offset == csr.ADDR_CTRL:
                data &= ~(1 << csr.CTRL_CLEAR) if rng.random() < 0.5 else data
            bench.write(reg.offset, data, strb)
            bench.read(reg.offset)
    bench.write(csr.ADDR_CTRL, 1)
    bench.write(csr.ADDR_IRQ_MASK, 0)
    bench.write(csr.ADDR_IRQ_STATUS, csr.WORD_MASK)


def seq_unmapped(bench):
    for address in HOLES:
        bench.write(address, csr.WORD_MASK)
        bench.read(address)
    for reg in bench.regs:
        if reg.kind == "shadow":
            bench.read(reg.offset)


def seq_status_inputs(bench):
    """Live inputs change every clock, so a read shows the clock its data is
    loaded on."""
    rng = bench.rng
    for _ in range(24):
        for address in (csr.ADDR_STATUS, csr.ADDR_POWER, csr.ADDR_COMMIT):
            bench.side.sync_state = rng.randrange(4)
            bench.side.los = rng.randrange(2)
            bench.side.blank = rng.randrange(2)
            bench.side.acquired = rng.randrange(2)
            bench.side.retraining = rng.randrange(2)
            bench.side.pwr_x = rng.getrandbits(16)
            bench.side.pwr_y = rng.getrandbits(16)
            bench.side.epoch = rng.randrange(4)
            bench.access(False, address)
            bench.side.pwr_x = rng.getrandbits(16)
            bench.side.epoch = rng.randrange(4)
            bench.tick()


def seq_ctrl(bench):
    bench.write(csr.ADDR_CTRL, 0)
    bench.read(csr.ADDR_CTRL)
    bench.write(csr.ADDR_CTRL, 1, strb=0x2)
    bench.write(csr.ADDR_CTRL, 1)
    bench.write(csr.ADDR_CTRL, 3)
    bench.idle(3)
    bench.write(csr.ADDR_CTRL, 3, strb=0)
    bench.idle(3)
    bench.read(csr.ADDR_CTRL)


def shadow_write(bench):
    reg = bench.rng.choice([r for r in bench.regs if r.kind == "shadow"])
    bench.write(reg.offset, bench.rng.getrandbits(32))


def seq_commit(bench):
    """Every commit case of the interface document."""
    side = bench.side
    side.chain_empty = 0
    bench.tick(sf_start=1)
    shadow_write(bench)
    bench.write(csr.ADDR_COMMIT, 0)
    bench.write(csr.ADDR_COMMIT, 1, strb=0xE)
    bench.read(csr.ADDR_COMMIT)
    bench.write(csr.ADDR_COMMIT, 1)
    bench.read(csr.ADDR_COMMIT)
    bench.idle(10)
    bench.tick(sf_start=1)
    bench.read(csr.ADDR_COMMIT)

    # commit written on the clock of a superframe start
    shadow_write(bench)
    bench.write(csr.ADDR_COMMIT, 1, on_access=dict(sf_start=1))
    bench.idle(4)
    bench.tick(sf_start=1)

    # commit write and shadow write on the clock a commit is taken
    bench.write(csr.ADDR_COMMIT, 1)
    bench.write(csr.ADDR_COMMIT, 1, on_access=dict(sf_start=1))
    bench.read(csr.ADDR_COMMIT)
    bench.write(0x0A8, bench.rng.getrandbits(32), on_access=dict(sf_start=1))
    bench.tick(sf_start=1)

    # two writes, one commit of the later shadow set
    bench.write(csr.ADDR_COMMIT, 1)
    shadow_write(bench)
    bench.write(csr.ADDR_COMMIT, 1)
    shadow_write(bench)
    bench.tick(sf_start=1)
    bench.idle(2)
    bench.tick(sf_start=1)

    # chain empty, taken a clock after the input is seen, and at once after
    shadow_write(bench)
    bench.write(csr.ADDR_COMMIT, 1)
    side.chain_empty = 1
    bench.idle(3)
    shadow_write(bench)
    bench.write(csr.ADDR_COMMIT, 1)
    bench.idle(2)

    # pending on the clock the framer leaves hunt
    shadow_write(bench)
    bench.write(csr.ADDR_COMMIT, 1)
    side.chain_empty = 0
    bench.tick(sf_start=1)

    # pending over a loss of frame until the chain empties again
    shadow_write(bench)
    bench.write(csr.ADDR_COMMIT, 1)
    bench.idle(20)
    side.chain_empty = 1
    bench.idle(3)
    side.chain_empty = 0
    bench.read(csr.ADDR_IRQ_STATUS)
    bench.write(csr.ADDR_IRQ_STATUS, csr.WORD_MASK)


def seq_event_irq(bench):
    """Every event cause alone with its mask, W1C with and without its
    strobe, and the collisions of a clear or a mask write with a cause."""
    for k, (_, bit) in enumerate(csr.COUNTERS[:mon.NUM_EVENTS]):
        bench.write(csr.ADDR_IRQ_MASK, 0 if bit is None else 1 << bit)
        bench.tick(events=1 << k)
        bench.read(csr.ADDR_IRQ_STATUS)
        bench.write(csr.ADDR_IRQ_MASK, csr.WORD_MASK ^ (0 if bit is None else 1 << bit))
        if bit is not None:
            bench.write(csr.ADDR_IRQ_STATUS, 1 << bit, strb=0xF ^ (1 << (bit // 8)))
            bench.read(csr.ADDR_IRQ_STATUS)
        bench.write(csr.ADDR_IRQ_STATUS, csr.WORD_MASK)
    bench.write(csr.ADDR_IRQ_MASK, csr.WORD_MASK)

    # clear on the clock of the cause
    bench.tick(events=1 << 8)
    bench.write(csr.ADDR_IRQ_STATUS, csr.WORD_MASK, on_access=dict(events=1 << 8))
    bench.read(csr.ADDR_IRQ_STATUS)
    bench.write(csr.ADDR_IRQ_STATUS, csr.WORD_MASK)

    # mask write on the clock of a cause
    bench.write(csr.ADDR_IRQ_MASK, 0, on_access=dict(events=1 << 0))
    bench.write(csr.ADDR_IRQ_MASK, 0x2, on_access=dict(events=1 << 1))
    bench.idle(2)
    bench.write(csr.ADDR_IRQ_STATUS, csr.WORD_MASK)
    bench.write(csr.ADDR_IRQ_MASK, csr.WORD_MASK)


def seq_counters(bench):
    """Totals with random events, clear on an event clock, clear without its
    strobe, a read on the clock of its event, and saturation of the narrow copy."""
    rng = bench.rng
    bench.write(csr.ADDR_CTRL, 5)
    # segment indices rise, so that only the report of segment 3 below cuts
    seg = 20
    for _ in range(150):
        report = {}
        if rng.random() < 0.3 and seg < mon.LAST_SEG - 20:
            report = bench.segment(seg)
            seg += 1
        bench.tick(events=rng.getrandbits(mon.NUM_EVENTS), **report)
    for k in range(csr.NUM_COUNTERS):
        bench.read(csr.ADDR_CNT + 4 * k, on_setup=dict(events=(1 << mon.NUM_EVENTS) - 1))
    bench.write(csr.ADDR_CTRL, 5, on_access=dict(events=(1 << mon.NUM_EVENTS) - 1,
                                                  **bench.segment(3, pilot_err=4)))
    for k in range(csr.NUM_COUNTERS):
        bench.read(csr.ADDR_CNT + 4 * k)
    bench.tick(events=(1 << mon.NUM_EVENTS) - 1)
    bench.write(csr.ADDR_CTRL, 5, strb=0xE)
    bench.read(csr.ADDR_CNT)
    for seg in range(4, 16):
        bench.tick(events=(1 << mon.NUM_EVENTS) - 1, **bench.segment(seg, pilot_err=3))
    bench.read(csr.ADDR_CNT + 4 * mon.EV_PILOT_ERR)
    bench.write(csr.ADDR_CTRL, 5)


def read_snapshot(bench):
    bench.read(csr.ADDR_SF_SEQ)
    for k in range(csr.NUM_COUNTERS):
        bench.read(csr.ADDR_SF_CNT + 4 * k)
    bench.read(csr.ADDR_SF_SNR)


def seq_snapshots(bench):
    """Superframes with random reports and events, thresholds and floors
    near the values, and every collision of an access with a close or a
    snapshot load."""
    rng = bench.rng
    bench.write(csr.ADDR_IRQ_MASK, csr.WORD_MASK)
    bench.write(csr.ADDR_IRQ_STATUS, csr.WORD_MASK)
    read_snapshot(bench)

    # plain superframe, then thresholds at and below the counts seen
    bench.superframe(events=0.2)
    bench.close()
    bench.idle(6)
    read_snapshot(bench)
    bench.read(csr.ADDR_IRQ_STATUS)
    bench.write(csr.ADDR_IRQ_STATUS, csr.WORD_MASK)
    snap = bench.model.monitor.snapshot
    for k in range(csr.NUM_COUNTERS):
        bench.write(csr.ADDR_SF_THR + 4 * k, snap.counts[k] - (k % 2))
        bench.read(csr.ADDR_SF_THR + 4 * k)
    floor = (snap.snr[0] + 1) & 0xFFFF | (snap.snr[1] & 0xFFFF) << 16
    bench.write(csr.ADDR_SNR_FLOOR, floor)
    bench.read(csr.ADDR_SNR_FLOOR)

    # SF_SEQ read latching on the load clock, c + 3
    bench.superframe(events=0.2)
    bench.close()
    bench.idle(2)
    bench.read(csr.ADDR_SF_SEQ)
    for k in range(csr.NUM_COUNTERS):
        bench.read(csr.ADDR_SF_CNT + 4 * k)
    bench.read(csr.ADDR_SF_SNR)
    read_snapshot(bench)

    # SF_CNT and SF_SNR read on the load clock, and SF_SEQ setup just after
    bench.superframe(events=0.1)
    bench.close()
    bench.idle(2)
    bench.read(csr.ADDR_SF_CNT + 4 * 13)
    bench.superframe(events=0.1)
    bench.close()
    bench.idle(2)
    bench.read(csr.ADDR_SF_SNR)
    bench.superframe(events=0.1)
    bench.close()
    bench.idle(3)
    read_snapshot(bench)

    # IRQ_STATUS clear completing on the load clock
    bench.write(csr.ADDR_IRQ_STATUS, csr.WORD_MASK)
    bench.superframe(events=0.1)
    bench.close()
    bench.idle(1)
    bench.write(csr.ADDR_IRQ_STATUS, csr.WORD_MASK)
    bench.read(csr.ADDR_IRQ_STATUS)

    # threshold and floor writes completing on the load clock
    bench.superframe(events=0.1)
    bench.close()
    bench.idle(1)
    bench.write(csr.ADDR_SF_THR + 4 * 13, 0)
    bench.superframe(events=0.1)
    bench.close()
    bench.idle(1)
    bench.write(csr.ADDR_SNR_FLOOR, 0x7FFF7FFF)
    bench.read(csr.ADDR_IRQ_STATUS)
    bench.write(csr.ADDR_IRQ_STATUS, csr.WORD_MASK)

    # clear on the close clock and on the clock after
    bench.superframe(events=0.3)
    bench.write(csr.ADDR_CTRL, 5, on_access=bench.segment(mon.LAST_SEG))
    bench.write(csr.ADDR_CTRL, 5)
    bench.idle(4)
    read_snapshot(bench)
    for k in range(csr.NUM_COUNTERS):
        bench.read(csr.ADDR_CNT + 4 * k)

    # SNR corners: no valid report, zero error energy, saturated sums,
    # error above the known energy, a preamble alone
    bench.write(csr.ADDR_SNR_FLOOR, 0)
    bench.superframe(good=0)
    bench.close(good=0)
    bench.idle(5)
    read_snapshot(bench)
    bench.tick(**bench.preamble(err=(0, 0), ref=(0, 0)))
    bench.superframe(err=(0, 0))
    bench.close(err=(0, 0))
    bench.idle(5)
    read_snapshot(bench)
    bench.superframe(err=(NRG_MAX, 1 << 20), ref=(NRG_MAX, NRG_MAX))
    bench.close()
    bench.idle(5)
    read_snapshot(bench)
    bench.superframe(err=(1 << 30, 5), ref=(1 << 10, 7))
    bench.close(err=(1 << 30, 5), ref=(1 << 10, 7))
    bench.idle(5)
    read_snapshot(bench)
    bench.tick(**bench.preamble(err=(3, 0), ref=(1, 0)))
    bench.idle(GAP)
    bench.close(good=0)
    bench.idle(5)
    read_snapshot(bench)
    bench.read(csr.ADDR_IRQ_STATUS)
    bench.write(csr.ADDR_IRQ_STATUS, csr.WORD_MASK)

    # small ratios cover the table: single reports of every mantissa
    for step in range(24):
        ref = (rng.randrange(1, 1 << rng.randrange(1, 37)), rng.randrange(1, 1 << 36))
        err = (rng.randrange(1, 1 << rng.randrange(1, 37)), rng.randrange(1, 1 << 12))
        bench.close(err=err, ref=ref, pilot_err=step % 5)
        bench.idle(4 + step % 3)
        read_snapshot(bench)


def seq_saturation(bench):
    """Superframe counts reach 65535 and stay there."""
    bench.write(csr.ADDR_SF_THR + 4 * 3, 0xFFFE)
    every = (1 << mon.NUM_EVENTS) - 1
    bench.tick(**bench.preamble())
    for _ in range(mon.COUNT_MAX + 20):
        bench.tick(events=every)
    for seg in range(4):
        bench.tick(**bench.segment(seg, pilot_err=4, events=every))

    # A repeated segment index would close a cut superframe, so the pilot
    # error count can't reach 65535 from reports (128 segments of 4 at most).
    for seg in range(4, mon.LAST_SEG):
        bench.tick(**bench.segment(seg, pilot_err=4))
    bench.close()
    bench.idle(5)
    read_snapshot(bench)
    bench.read(csr.ADDR_IRQ_STATUS)
    bench.write(csr.ADDR_IRQ_STATUS, csr.WORD_MASK)


def seq_cut(bench):
    """Superframes cut before segment 127 and closed by the next report: a
    preamble report, a lower and an equal segment index, events and a read
    on the cut clock, a long silence and segment 127 after a cut.  Reports
    are at least CUT_GAP clocks apart, as segments are."""
    every = (1 << mon.NUM_EVENTS) - 1
    bench.write(csr.ADDR_IRQ_STATUS, csr.WORD_MASK)

    def segments(first, last, **args):
        for seg in range(first, last + 1):
            bench.tick(**bench.segment(seg, **args))
            bench.idle(CUT_GAP)

    # cut by a preamble report, events between the last report and the cut
    bench.tick(**bench.preamble())
    bench.idle(CUT_GAP)
    segments(0, 40)
    bench.tick(events=every)
    bench.idle(20)
    bench.tick(**bench.preamble(), events=every)
    bench.idle(CUT_GAP)
    read_snapshot(bench)
    bench.read(csr.ADDR_IRQ_STATUS)
    bench.write(csr.ADDR_IRQ_STATUS, csr.WORD_MASK)

    # cut by a lower segment index, with SF_SEQ read on the cut clock
    segments(0, 59)
    bench.read(csr.ADDR_SF_SEQ, on_setup=bench.segment(2, events=every))
    bench.idle(CUT_GAP)
    read_snapshot(bench)

    # cut by the same index, then the rest closes as usual
    segments(3, 8, pilot_err=3)
    bench.tick(**bench.segment(8, pilot_err=1, events=every))
    bench.idle(CUT_GAP)
    read_snapshot(bench)
    segments(9, mon.LAST_SEG - 1)
    bench.close()
    bench.idle(CUT_GAP)
    read_snapshot(bench)

    # a long silence keeps a cut superframe open, and segment 127 closes it
    bench.tick(**bench.preamble())
    bench.idle(CUT_GAP)
    segments(0, 10)
    bench.idle(300)
    bench.tick(events=every)
    bench.close(events=every)
    bench.idle(CUT_GAP)
    read_snapshot(bench)

    # a preamble report after a close opens nothing, and a cut straight
    # after the first segment report of a superframe
    bench.tick(**bench.preamble())
    bench.idle(CUT_GAP)
    bench.tick(**bench.preamble())
    bench.idle(CUT_GAP)
    segments(0, 0)
    segments(0, 0)
    bench.tick(**bench.preamble())
    bench.idle(CUT_GAP)
    read_snapshot(bench)
    bench.read(csr.ADDR_IRQ_STATUS)
    bench.write(csr.ADDR_IRQ_STATUS, csr.WORD_MASK)


def seq_idle(bench):
    """Superframes whose reports stop: a report SF_IDLE clocks after the last
    one keeps the superframe open, and SF_IDLE quiet clocks close it with
    the events of the closing clock.  A preamble report after an idle close
    opens nothing, a later segment index opens the next superframe, and a
    superframe closed by segment 127 is never closed again."""
    every = (1 << mon.NUM_EVENTS) - 1
    bench.write(csr.ADDR_IRQ_STATUS, csr.WORD_MASK)

    # the last quiet clock before the close carries a report
    bench.tick(**bench.preamble())
    bench.idle(CUT_GAP)
    for seg in range(0, 21):
        bench.tick(**bench.segment(seg))
        bench.idle(CUT_GAP)
    bench.idle(mon.SF_IDLE - 1 - CUT_GAP)
    bench.tick(**bench.segment(21, events=every))

    # idle close with events on its clock and on the clock after
    bench.idle(mon.SF_IDLE - 1)
    bench.tick(events=every)
    bench.tick(events=every)
    bench.idle(CUT_GAP)
    read_snapshot(bench)
    bench.read(csr.ADDR_IRQ_STATUS)
    bench.write(csr.ADDR_IRQ_STATUS, csr.WORD_MASK)

    # a preamble report after the idle close, then the rest of the
    # superframe counts in the next one, which segment 127 closes
    bench.tick(**bench.preamble())
    bench.idle(CUT_GAP)
    for seg in range(22, mon.LAST_SEG):
        bench.tick(**bench.segment(seg))
        bench.idle(GAP)
    bench.close(events=every)
    bench.idle(mon.SF_IDLE + 20)
    read_snapshot(bench)

    # a lone report of segment 127 one to three clocks after an idle close;
    # only the first snapshot crosses the pilot error threshold
    bench.write(csr.ADDR_SF_THR + 4 * mon.EV_PILOT_ERR, 2)
    bench.write(csr.ADDR_IRQ_STATUS, csr.WORD_MASK)
    for after in range(1, mon.SNAP_LAT + 1):
        bench.tick(**bench.segment(40 + after, pilot_err=4))
        bench.idle(mon.SF_IDLE - 1)
        bench.tick(events=every)
        bench.idle(after - 1)
        bench.close(pilot_err=0)
        bench.idle(CUT_GAP)
        read_snapshot(bench)
        bench.read(csr.ADDR_IRQ_STATUS)
        bench.write(csr.ADDR_IRQ_STATUS, csr.WORD_MASK)
    bench.write(csr.ADDR_SF_THR + 4 * mon.EV_PILOT_ERR, mon.COUNT_MAX)

    # a single segment report, closed while a read is under way
    bench.tick(**bench.segment(5, pilot_err=2))
    bench.idle(mon.SF_IDLE - 4)
    read_snapshot(bench)
    bench.idle(CUT_GAP)
    read_snapshot(bench)
    bench.read(csr.ADDR_IRQ_STATUS)
    bench.write(csr.ADDR_IRQ_STATUS, csr.WORD_MASK)


def seq_random(bench, clocks):
    """Random accesses among random events and reports."""
    rng = bench.rng
    addresses = register_addresses(bench) + list(HOLES)
    seg = 0
    start = len(bench.rows)
    while len(bench.rows) - start < clocks:
        side = bench.side
        # an assertion holds the chain full on the clock of a superframe start
        side.chain_empty = int(rng.random() < 0.1)
        side.sync_state = rng.randrange(4)
        side.pwr_x = rng.getrandbits(16)
        side.epoch = rng.randrange(4)
        pulse = {}
        if rng.random() < 0.05:
            pulse["events"] = rng.getrandbits(mon.NUM_EVENTS)
        if rng.random() < 0.02 and not side.chain_empty:
            pulse["sf_start"] = 1
        # segments in order, and the preamble report only after segment
        # 127, so that no superframe is cut and closes stay far apart
        if rng.random() < 0.3 and seg >= 0:
            pulse.update(bench.segment(seg, good=int(rng.random() < 0.9)))
            seg = seg + 1 if seg < mon.LAST_SEG else -1
        elif rng.random() < 0.3 and seg < 0:
            pulse.update(bench.preamble())
            seg = 0
        if rng.random() < 0.5:
            address = rng.choice(addresses)
            if address == csr.ADDR_CTRL:
                data = 1 | rng.getrandbits(3)
            else:
                data = rng.getrandbits(32)
            write = rng.random() < 0.5
            if write:
                bench.access(True, address, data, rng.randrange(16), on_access=pulse)
            else:
                bench.access(False, address, on_setup=pulse)
        else:
            bench.tick(**pulse)


def seq_reset_mid(bench):
    """Reset in the access phase of a write and inside a superframe."""
    bench.superframe(last=40, events=0.3)
    bench.tick(psel=1, penable=0, pwrite=1, paddr=0x0A8, pwdata=0x11, pstrb=0xF)
    for _ in range(3):
        bench.tick(rst_n=0, psel=1, penable=1, pwrite=1, paddr=0x0A8, pwdata=0x11, pstrb=0xF)
    bench.tick(rst_n=0)
    bench.idle()
    seq_reset_values(bench)
    bench.superframe(last=126)
    bench.close()
    bench.idle(5)
    read_snapshot(bench)


# =============================================================================
# Output files
# =============================================================================

def hex36(value):
    return f"{value & ((1 << 40) - 1):x}"


def write_files(out, bench, spc, engines):
    out.mkdir(parents=True, exist_ok=True)
    with open(out / "stim.txt", "w") as stim, open(out / "expect.txt", "w") as expect:
        for inputs, outputs, index in bench.rows:
            report = inputs.report or mon.Report()
            stim.write(
                f"{inputs.rst_n} {inputs.psel} {inputs.penable} {inputs.pwrite} "
                f"{inputs.paddr:x} {inputs.pwdata:x} {inputs.pstrb} {inputs.sf_start} "
                f"{inputs.chain_empty} {inputs.epoch} {inputs.sync_state} {inputs.los} "
                f"{inputs.blank} {inputs.acquired} {inputs.retraining} {inputs.pwr_x} "
                f"{inputs.pwr_y} {inputs.events:x} {report.seg_valid} {report.seg} "
                f"{report.good} {report.pilot_err} "
                f"{' '.join(hex36(v) for v in report.seg_err + report.seg_ref)} "
                f"{report.pre_valid} "
                f"{' '.join(hex36(v) for v in report.pre_err + report.pre_ref)}\n")
            expect.write(f"{outputs.prdata:x} {outputs.pready} {outputs.pslverr} {outputs.irq} "
                         f"{outputs.retrain_req} {outputs.ctrl_enable} {index} "
                         f"{' '.join(str(v) for v in outputs.narrow)}\n")
    with open(out / "cfg.txt", "w") as handle:
        for key in bench.sets:
            handle.write(" ".join(f"{offset:x} {word:x}" for offset, word in key) + "\n")
    meta = [spc, engines, len(bench.rows), len(bench.sets), len(bench.sets[0])]
    (out / "meta.txt").write_text(" ".join(str(v) for v in meta) + "\n")


# =============================================================================
# Main
# =============================================================================

def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("--build", choices=sorted(BUILDS), required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--header", type=pathlib.Path, default=pathlib.Path("sw/orm_regs.h"))
    parser.add_argument("--random-clocks", type=int, default=20000)
    args = parser.parse_args()

    spc, engines = BUILDS[args.build]
    bench = Bench(spc, engines, args.seed)

    problems = check_header(args.header, bench.regs)
    for line in problems:
        print(f"gen_csr: header: {line}")
    if problems:
        return 1

    for _ in range(3):
        bench.tick(rst_n=0)
    seq_reset_values(bench)
    seq_first_clock(bench)
    seq_reset_values(bench)
    seq_patterns(bench)
    seq_unmapped(bench)
    seq_status_inputs(bench)
    seq_ctrl(bench)
    seq_commit(bench)
    seq_event_irq(bench)
    seq_counters(bench)
    seq_snapshots(bench)
    seq_saturation(bench)
    seq_cut(bench)
    seq_idle(bench)
    seq_random(bench, args.random_clocks)
    seq_reset_mid(bench)

    write_files(args.out, bench, spc, engines)
    snaps = bench.model.monitor.snapshot.seq
    print(f"gen_csr: {args.build}, {len(bench.rows)} clocks, {len(bench.sets)} committed sets, "
          f"{snaps} snapshots since the last reset")
    return 0


if __name__ == "__main__":
    sys.exit(main())
