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
from ormoc import frame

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

ADDR_COMMIT = 0x00C

# (offset, [(field, index or None, low bit, width)])
REGISTERS = (
    (0x040, [("pwr_window_log2", None, 0, 4), ("blank_run", None, 8, 8)]),
    (0x044, [("los_thr", None, 0, 16), ("los_hyst", None, 16, 16)]),
    (0x048, [("blank_thr", None, 0, 16)]),
    (0x04C, [("corr_thr", None, 0, 8), ("prbs_len", None, 8, 5), ("lof_pilot_run", None, 16, 8)]),
    (0x050, [("prbs_taps", None, 0, 31)]),
    (0x054, [("prbs_seed_x", None, 0, 31)]),
    (0x058, [("prbs_seed_y", None, 0, 31)]),
    (0x05C, [("cfo_kp", None, 0, 8), ("cfo_ki", None, 8, 8)]),
    (0x060, [("mu_acq_log2", None, 0, 4), ("mu_trk_log2", None, 4, 4), ("leak_log2", None, 8, 4),
             ("acq_max_pass", None, 12, 4), ("div_run", None, 16, 8)]),
    (0x064, [("acq_mse_thr", None, 0, 16), ("div_mse_thr", None, 16, 16)]),
    (0x068, [("train_three_tap", None, 0, 1)]),
    (0x06C, [("train_h", 0, 0, 10), ("train_h", 1, 16, 10)]),
    (0x070, [("train_h", 2, 0, 10)]),
    (0x074, [("cpr_span", None, 0, 3), ("cpr_outlier_thr", None, 16, 14)]),
    (0x078, [("cpr_weight", k, 8 * k, 8) for k in range(4)]),
    (0x07C, [("cpr_weight", 4, 0, 8)]),
    (0x080, [("cpr_energy_thr", None, 0, 16), ("pilot_err_thr", None, 16, 16)]),
    (0x084, [("tgt_ls_mode", None, 0, 1), ("tgt_three_tap", None, 1, 1), ("bm_gain", None, 8, 8)]),
    *[(0x088 + 8 * d, [("tgt_h", (d, 0), 0, 10), ("tgt_h", (d, 1), 16, 10)]) for d in range(4)],
    *[(0x08C + 8 * d, [("tgt_h", (d, 2), 0, 10), ("tgt_nvar", d, 16, 16)]) for d in range(4)],
    (0x0A8, [("llr_scale", None, 0, 8)]),
)

TAPS_A = ((120, 70, 30), (128, 64, 32), (136, 60, 28), (124, 66, 36))
TAPS_B = ((132, 56, 24), (116, 72, 40), (128, 64, 32), (140, 52, 20))
TAPS_2 = ((128, 80, 0), (120, 88, 0), (136, 72, 0), (128, 96, 0))


def field_value(cfg, name, index):
    value = cfg[name]
    if index is None:
        return int(value)
    if isinstance(index, tuple):
        return int(value[index[0]][index[1]])
    return int(value[index])


def register_writes(cfg, only_changed_from=None):
    """(address, data) of every shadow register, or of those that differ."""
    writes = []
    for offset, fields in REGISTERS:
        data = 0
        for name, index, low, width in fields:
            data |= (field_value(cfg, name, index) & ((1 << width) - 1)) << low
        if only_changed_from is not None:
            old = 0
            for name, index, low, width in fields:
                old |= (field_value(only_changed_from, name, index) & ((1 << width) - 1)) << low
            if old == data:
                continue
        writes.append((offset, data))
    return writes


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

        if name == "clean":
            pass
        elif name == "clean_open":
            # fine frequency loop open, so the drifts reach orm_cfo and change nothing
            self.cfg = with_changes(self.cfg, cfo_kp=0, cfo_ki=0)
        elif name == "clean_2tap":
            self.cfg = with_changes(self.cfg, tgt_three_tap=0, train_three_tap=0,
                                    train_h=(128, 80, 0), tgt_h=TAPS_2, lof_pilot_run=0)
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
            first = with_changes(self.cfg, llr_scale=0x30, lof_pilot_run=0)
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
        else:
            raise ValueError(f"unknown case {name}")


# =============================================================================
# Stimulus
# =============================================================================

def make_beats(case, seed, gaps_seed=None):
    symbols = int(LEAD_SYMBOLS + case.superframes * frame.SF_SYM)
    gaps = ()
    if gaps_seed is not None:
        rng = np.random.default_rng(gaps_seed)
        gaps = channel.random_gaps(rng, -(-symbols // case.spc), GAP_PROB, GAP_MAX)
    beats, truth = channel.generate(seed, symbols, sym_per_clk=case.spc,
                                    frame_offset=frame.SF_SYM - LEAD_SYMBOLS, gaps=gaps,
                                    **case.channel)
    return beats, truth


def sf_line(case, position):
    """Stimulus line of a superframe position (superframes from the first
    preamble of the stream, gap-free)."""
    return int((LEAD_SYMBOLS + position * frame.SF_SYM) // case.spc)


def run_model(case, beats, commits_at_lines, start=0, stop=None, cfg=None):
    """Chain from a reset whose first clock is stimulus line start."""
    part = beats[start:stop]
    valid = part["valid"]
    x = part["x"][valid].astype(np.int64)
    y = part["y"][valid].astype(np.int64)
    model = chain.Chain(case.spc, valid, x, y, cfg or case.cfg)
    model.front_end()

    # a commit written at a line is taken at the next superframe start
    commits = {}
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
    model = chain.Chain(case.spc, valid, x, y, cfg or case.cfg, commits)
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
    return apb, commit_lines


def packet_key(packet):
    return (packet.superframe, packet.seg, packet.tuser, tuple(packet.beats))


# =============================================================================
# Output files
# =============================================================================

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
    beats, _ = make_beats(case, args.seed, args.seed + 1000 if case.bubbles else None)
    lines = len(beats)

    apb, commit_lines = accesses(case)

    reset_line = None
    required = 0
    if case.reset_at is None:
        result = run_model(case, beats, commit_lines)
        groups = [result.packets, []]
        required = len(result.packets)
        notes = [result]
    else:
        reset_line = sf_line(case, case.reset_at)
        first = run_model(case, beats, commit_lines, 0, reset_line)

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
        if required == 0 or not second.packets:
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
        run_limit = case.cfg["lof_pilot_run"]
        if run_limit and result.pilot_fail_run >= run_limit:
            print("gen_top: the model's pilot checks would declare loss of frame")
            return 1

    write_files(args.out, case, beats, apb, groups, required, reset_line, tready)
    good = sum(p.good for p in packets)
    print(f"gen_top: {args.case} SYM_PER_CLK={case.spc}, {lines} lines, {len(packets)} packets "
          f"({good} valid), first packet superframe {packets[0].superframe} segment "
          f"{packets[0].seg}, loop rounds {max(r.rounds for r in notes)}, "
          f"{time.time() - started:.1f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())
