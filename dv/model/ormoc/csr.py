# =============================================================================
# csr.py : register map, access rules and interrupt logic
# =============================================================================
"""Clock-by-clock model of the register unit and the monitor as software
sees them through APB and o_irq.

Every output is a register, so step() returns the outputs of the clock it
is given (those loaded at the end of the clock before) and then applies the
clock's inputs.
"""

import re
from dataclasses import dataclass, field

from . import mon

# =============================================================================
# Constants
# =============================================================================

WORD_MASK  = 0xFFFF_FFFF
BLOCK_ID   = 0x4F52_4D01
VERSION    = (1, 1)       # major, minor
CNT_MAX    = WORD_MASK
NARROW_MAX = 7            # totals of the testbench's 3-bit copy of orm_mon
NUM_DIM    = 4

# Interrupt causes other than those of a snapshot
IRQ_COMMIT   = 8
IRQ_W        = 30
IRQ_ALL      = ((1 << IRQ_W) - 1) & ~(1 << 15)

# Counter k: name, interrupt bit of its event
COUNTERS = (
    ("RELOCK",     1),
    ("LOF",        0),
    ("MISSED",     None),
    ("DROP",       4),
    ("LOS",        2),
    ("BLANK",      3),
    ("RETRAIN",    5),
    ("ACQ_FAIL",   9),
    ("SLIP",       6),
    ("ENG_DROP",   7),
    ("PILOT_FAIL", None),
    ("DIVERGE",    10),
    ("TGT_FAIL",   11),
    ("PILOT_ERR",  None),
)
NUM_COUNTERS = len(COUNTERS)

# Offsets
ADDR_ID         = 0x000
ADDR_BUILD      = 0x004
ADDR_CTRL       = 0x008
ADDR_COMMIT     = 0x00C
ADDR_STATUS     = 0x010
ADDR_IRQ_STATUS = 0x014
ADDR_IRQ_MASK   = 0x018
ADDR_VERSION    = 0x01C
ADDR_POWER      = 0x020
ADDR_SNR_FLOOR  = 0x0C0
ADDR_CNT        = 0x100
ADDR_SF_CNT     = 0x140
ADDR_SF_SEQ     = 0x180
ADDR_SF_SNR     = 0x184
ADDR_SF_THR     = 0x1C0

CTRL_ENABLE  = 0
CTRL_RETRAIN = 1
CTRL_CLEAR   = 2


# =============================================================================
# Register map
# =============================================================================

@dataclass(frozen=True)
class Field:
    name: str
    low: int
    width: int
    access: str
    reset: int

    @property
    def mask(self):
        return ((1 << self.width) - 1) << self.low


@dataclass(frozen=True)
class Register:
    name: str
    offset: int
    kind: str                  # live, shadow, snapshot
    fields: tuple = field(default_factory=tuple)

    def mask(self, *access):
        """Bits of the fields with one of the given access types."""
        value = 0
        for item in self.fields:
            if not access or item.access in access:
                value |= item.mask
        return value

    @property
    def reset(self):
        value = 0
        for item in self.fields:
            value |= (item.reset & ((1 << item.width) - 1)) << item.low
        return value


def _shadow(name, offset, *fields):
    return Register(name, offset, "shadow", tuple(Field(n, lo, w, "RW", r) for n, lo, w, r in fields))


def register_map(sym_per_clk, engines_per_dim):
    """Every register of the map in offset order."""
    regs = [
        Register("ID", ADDR_ID, "live", (Field("id", 0, 32, "RO", BLOCK_ID),)),
        Register("BUILD", ADDR_BUILD, "live", (Field("sym_per_clk", 0, 8, "RO", sym_per_clk),
                                               Field("engines_per_dim", 8, 8, "RO",
                                                     engines_per_dim))),
        Register("CTRL", ADDR_CTRL, "live", (Field("enable", 0, 1, "RW", 1),
                                             Field("retrain", 1, 1, "W1P", 0),
                                             Field("clear", 2, 1, "W1P", 0))),
        Register("COMMIT", ADDR_COMMIT, "live", (Field("request", 0, 1, "W1S", 0),
                                                 Field("epoch", 4, 2, "RO", 0))),
        Register("STATUS", ADDR_STATUS, "live", (Field("sync", 0, 2, "RO", 0),
                                                 Field("los", 2, 1, "RO", 0),
                                                 Field("blank", 3, 1, "RO", 0),
                                                 Field("acquired", 4, 1, "RO", 0),
                                                 Field("retraining", 5, 1, "RO", 0))),
        Register("IRQ_STATUS", ADDR_IRQ_STATUS, "live", (Field("causes_low", 0, 15, "W1C", 0),
                                                         Field("causes_high", 16, 14, "W1C", 0))),
        Register("IRQ_MASK", ADDR_IRQ_MASK, "live", (Field("enables", 0, IRQ_W, "RW", 0),)),
        Register("VERSION", ADDR_VERSION, "live", (Field("minor", 0, 8, "RO", VERSION[1]),
                                                   Field("major", 8, 8, "RO", VERSION[0]))),
        Register("POWER", ADDR_POWER, "live", (Field("pwr_x", 0, 16, "RO", 0),
                                               Field("pwr_y", 16, 16, "RO", 0))),
        _shadow("IN_CFG", 0x040, ("pwr_window_log2", 0, 4, 6), ("blank_run", 8, 8, 16)),
        _shadow("LOS_THR", 0x044, ("los_thr", 0, 16, 0x0100), ("los_hyst", 16, 16, 0x0100)),
        _shadow("BLANK_THR", 0x048, ("blank_thr", 0, 16, 0x0080)),
        _shadow("FRM_CFG", 0x04C, ("corr_thr", 0, 8, 0x40), ("prbs_len", 8, 5, 15),
                ("lof_pilot_run", 16, 8, 16)),
        _shadow("PRBS_TAPS", 0x050, ("prbs_taps", 0, 31, 0x6000)),
        _shadow("PRBS_SEED_X", 0x054, ("prbs_seed_x", 0, 31, 0x2A5B)),
        _shadow("PRBS_SEED_Y", 0x058, ("prbs_seed_y", 0, 31, 0x1C3D)),
        _shadow("CFO_CFG", 0x05C, ("cfo_kp", 0, 8, 0x40), ("cfo_ki", 8, 8, 0xC0)),
        _shadow("LMS_CFG", 0x060, ("mu_acq_log2", 0, 4, 8), ("mu_trk_log2", 4, 4, 9),
                ("leak_log2", 8, 4, 15), ("acq_max_pass", 12, 4, 15), ("div_run", 16, 8, 32)),
        _shadow("MSE_THR", 0x064, ("acq_mse_thr", 0, 16, 0x0C00),
                ("div_mse_thr", 16, 16, 0x0800)),
        _shadow("TRAIN_CFG", 0x068, ("train_three_tap", 0, 1, 1)),
        _shadow("TRAIN_H01", 0x06C, ("train_h0", 0, 10, 128), ("train_h1", 16, 10, 72)),
        _shadow("TRAIN_H2", 0x070, ("train_h2", 0, 10, 0x3D8)),
        _shadow("CPR_CFG", 0x074, ("cpr_span", 0, 3, 2), ("cpr_outlier_thr", 16, 14, 0x1000)),
        _shadow("CPR_WEIGHT0", 0x078, *[(f"cpr_weight{n}", 8 * n, 8, w)
                                           for n, w in enumerate((255, 41, 8, 0))]),
        _shadow("CPR_WEIGHT1", 0x07C, ("cpr_weight4", 0, 8, 0)),
        _shadow("CPR_THR", 0x080, ("cpr_energy_thr", 0, 16, 0x0100),
                ("pilot_err_thr", 16, 16, 0x1000)),
        _shadow("TGT_CFG", 0x084, ("tgt_ls_mode", 0, 1, 1), ("tgt_three_tap", 1, 1, 1),
                ("bm_gain", 8, 8, 16)),
    ]
    for dim in range(NUM_DIM):
        regs.append(_shadow(f"TGT_H01_{dim}", 0x088 + 8 * dim, ("tgt_h0", 0, 10, 128),
                            ("tgt_h1", 16, 10, 72)))
        regs.append(_shadow(f"TGT_H2_{dim}", 0x08C + 8 * dim, ("tgt_h2", 0, 10, 0x3D8),
                            ("tgt_nvar", 16, 16, 0x0400)))
    regs.append(_shadow("LLR_CFG", 0x0A8, ("llr_scale", 0, 8, 0x40)))
    regs.append(_shadow("TRK_CFG", 0x0AC, ("dd_en", 0, 1, 1), ("mu_dd_log2", 4, 4, 10)))
    regs.append(_shadow("PCHK_CFG", 0x0B0, ("pilot_phase_thr", 0, 14, 0x1555),
                        ("cpr_mid_weight", 16, 8, 5)))
    regs.append(Register("SNR_FLOOR", ADDR_SNR_FLOOR, "live",
                         (Field("snr_floor_x", 0, 16, "RW", 0x8000),
                          Field("snr_floor_y", 16, 16, "RW", 0x8000))))
    for k, (name, _) in enumerate(COUNTERS):
        regs.append(Register(f"CNT_{name}", ADDR_CNT + 4 * k, "live",
                             (Field("count", 0, 32, "RO", 0),)))
    for k, (name, _) in enumerate(COUNTERS):
        regs.append(Register(f"SF_CNT_{name}", ADDR_SF_CNT + 4 * k, "snapshot",
                             (Field("count", 0, 16, "RO", 0),)))
    regs.append(Register("SF_SEQ", ADDR_SF_SEQ, "snapshot",
                         (Field("seq", 0, 16, "RL", 0), Field("snr_valid_x", 16, 1, "RL", 0),
                          Field("snr_valid_y", 17, 1, "RL", 0))))
    regs.append(Register("SF_SNR", ADDR_SF_SNR, "snapshot",
                         (Field("snr_x", 0, 16, "RO", 0), Field("snr_y", 16, 16, "RO", 0))))
    for k, (name, _) in enumerate(COUNTERS):
        regs.append(Register(f"SF_THR_{name}", ADDR_SF_THR + 4 * k, "live",
                             (Field("thr", 0, 16, "RW", 0xFFFF),)))
    return regs


# =============================================================================
# Committed set as the chain model takes it
# =============================================================================

SIGNED_FIELDS = ("train_h", "tgt_h")
ARRAY_FIELDS  = ("train_h", "cpr_weight", "tgt_h", "tgt_nvar")


def config_key(reg, item):
    """(configuration name, index or None) of a shadow field."""
    match = re.fullmatch(r"(train_h|cpr_weight|tgt_h)(\d)", item.name)
    dim = re.search(r"_(\d)$", reg.name)
    if match and match.group(1) == "tgt_h":
        return "tgt_h", (int(dim.group(1)), int(match.group(2)))
    if match:
        return match.group(1), int(match.group(2))
    if item.name == "tgt_nvar":
        return "tgt_nvar", int(dim.group(1))
    return item.name, None


def shadow_registers():
    return [reg for reg in register_map(2, 3) if reg.kind == "shadow"]


def config_of(words):
    """Configuration dict of committed words by offset."""
    values = {}
    for reg in shadow_registers():
        word = words[reg.offset]
        for item in reg.fields:
            name, index = config_key(reg, item)
            value = word >> item.low & ((1 << item.width) - 1)
            if name in SIGNED_FIELDS and value >> (item.width - 1):
                value -= 1 << item.width
            values.setdefault(name, {})[index] = value
    cfg = {}
    for name, entries in values.items():
        if None in entries:
            cfg[name] = entries[None]
        elif name == "tgt_h":
            dims = max(d for d, _ in entries) + 1
            cfg[name] = tuple(tuple(entries[(d, k)] for k in range(3)) for d in range(dims))
        else:
            cfg[name] = tuple(entries[k] for k in range(len(entries)))
    return cfg


def words_of(cfg):
    """Shadow words by offset of a configuration dict."""
    words = {}
    for reg in shadow_registers():
        word = 0
        for item in reg.fields:
            name, index = config_key(reg, item)
            value = cfg[name]
            if isinstance(index, tuple):
                value = value[index[0]][index[1]]
            elif index is not None:
                value = value[index]
            word |= (int(value) & ((1 << item.width) - 1)) << item.low
        words[reg.offset] = word
    return words


def reset_config():
    return config_of({reg.offset: reg.reset for reg in shadow_registers()})


def strobe_mask(strb):
    value = 0
    for lane in range(4):
        if strb >> lane & 1:
            value |= 0xFF << (8 * lane)
    return value


# =============================================================================
# Clock-by-clock model
# =============================================================================

@dataclass
class Inputs:
    """Inputs of one clock."""

    rst_n: int = 1
    psel: int = 0
    penable: int = 0
    pwrite: int = 0
    paddr: int = 0
    pwdata: int = 0
    pstrb: int = 0
    sf_start: int = 0
    chain_empty: int = 0
    epoch: int = 0
    sync_state: int = 0
    los: int = 0
    blank: int = 0
    acquired: int = 0
    retraining: int = 0
    pwr_x: int = 0
    pwr_y: int = 0
    events: int = 0           # counter k's event at bit k, except PILOT_ERR
    report: object = None     # mon.Report of the clock, or None


@dataclass
class Outputs:
    prdata: int
    pready: int
    pslverr: int
    irq: int
    retrain_req: int
    ctrl_enable: int
    committed: dict           # committed word by shadow offset
    narrow: list              # totals of a 3-bit copy of orm_mon


class Model:
    """orm_csr with orm_mon behind it, from reset."""

    def __init__(self, sym_per_clk, engines_per_dim, reset_clocks=0):
        self.regs = register_map(sym_per_clk, engines_per_dim)
        self.by_offset = {reg.offset: reg for reg in self.regs}
        self.rst_pipe = [0] * reset_clocks
        self.monitor = mon.Monitor()
        self.reset_state()

    # -------------------------------------------------------------------------
    # Reset
    # -------------------------------------------------------------------------

    def reset_state(self):
        self.shadow = {r.offset: r.reset for r in self.regs if r.kind == "shadow"}
        self.committed = dict(self.shadow)
        self.enable = 1
        self.pending = 0
        self.irq_status = 0
        self.irq_mask = 0
        self.snr_floor = self.by_offset[ADDR_SNR_FLOOR].reset
        self.sf_thr = [0xFFFF] * NUM_COUNTERS
        self.totals = [0] * NUM_COUNTERS
        self.narrow = [0] * NUM_COUNTERS
        self.empty_r = 0
        self.prdata = 0
        self.pslverr = 0
        self.pready = 0
        self.irq = 0
        self.retrain_r = 0
        self.buffer = mon.Snapshot()
        self.monitor.reset()

    # -------------------------------------------------------------------------
    # Read values
    # -------------------------------------------------------------------------

    def read_value(self, offset, inputs):
        """Read data of offset, from the state and inputs of this clock."""
        snapshot = self.buffer
        if offset == ADDR_ID:
            return BLOCK_ID
        if offset == ADDR_BUILD:
            return self.by_offset[ADDR_BUILD].reset
        if offset == ADDR_CTRL:
            return self.enable
        if offset == ADDR_COMMIT:
            return self.pending | (inputs.epoch & 3) << 4
        if offset == ADDR_STATUS:
            return (inputs.sync_state & 3 | inputs.los << 2 | inputs.blank << 3
                    | inputs.acquired << 4 | inputs.retraining << 5)
        if offset == ADDR_IRQ_STATUS:
            return self.irq_status
        if offset == ADDR_IRQ_MASK:
            return self.irq_mask
        if offset == ADDR_VERSION:
            return self.by_offset[ADDR_VERSION].reset
        if offset == ADDR_POWER:
            return (inputs.pwr_x & 0xFFFF) | (inputs.pwr_y & 0xFFFF) << 16
        if offset in self.shadow:
            return self.shadow[offset]
        if offset == ADDR_SNR_FLOOR:
            return self.snr_floor
        if ADDR_CNT <= offset < ADDR_CNT + 4 * NUM_COUNTERS:
            return self.totals[(offset - ADDR_CNT) // 4]
        if ADDR_SF_CNT <= offset < ADDR_SF_CNT + 4 * NUM_COUNTERS:
            return snapshot.counts[(offset - ADDR_SF_CNT) // 4]
        if offset == ADDR_SF_SEQ:
            # the read data shows the snapshot that the latch copies
            live = self.monitor.snapshot
            return live.seq | live.valid[0] << 16 | live.valid[1] << 17
        if offset == ADDR_SF_SNR:
            return (snapshot.snr[0] & 0xFFFF) | (snapshot.snr[1] & 0xFFFF) << 16
        if ADDR_SF_THR <= offset < ADDR_SF_THR + 4 * NUM_COUNTERS:
            return self.sf_thr[(offset - ADDR_SF_THR) // 4]
        return 0

    def mapped(self, offset):
        return offset & 3 == 0 and offset in self.by_offset

    # -------------------------------------------------------------------------
    # One clock
    # -------------------------------------------------------------------------

    def outputs(self):
        return Outputs(prdata=self.prdata, pready=self.pready, pslverr=self.pslverr,
                       irq=self.irq, retrain_req=self.retrain_r, ctrl_enable=self.enable,
                       committed=dict(self.committed), narrow=list(self.narrow))

    def step(self, inputs):
        out = self.outputs()
        self.rst_pipe = [inputs.rst_n] + self.rst_pipe
        unit_rst_n = self.rst_pipe.pop()
        if not unit_rst_n:
            self.reset_state()
            return out
        self.clock(inputs)
        return out

    def clock(self, inputs):
        setup_or_wait = inputs.psel and not (inputs.penable and self.pready)
        complete = inputs.psel and inputs.penable and self.pready
        offset = inputs.paddr
        is_mapped = self.mapped(offset)
        write = complete and inputs.pwrite and is_mapped
        lanes = strobe_mask(inputs.pstrb) if write else 0
        data = inputs.pwdata & lanes

        # read data and its latch
        if setup_or_wait:
            reads = is_mapped and not inputs.pwrite
            self.prdata = self.read_value(offset, inputs) if reads else 0
            self.pslverr = int(not is_mapped)
            if is_mapped and offset == ADDR_SF_SEQ and not inputs.pwrite:
                self.buffer = self.monitor.snapshot.copy()
        else:
            self.prdata = 0
            self.pslverr = 0

        # monitor: totals, superframe counts, close and snapshot
        clear = bool(write and offset == ADDR_CTRL and data >> CTRL_CLEAR & 1)
        causes = self.monitor.clock(inputs.events, inputs.report, self.sf_thr, self.snr_floor)
        counts = mon.event_counts(inputs.events, inputs.report)
        for k in range(NUM_COUNTERS):
            if clear:
                self.totals[k] = 0
                self.narrow[k] = 0
            else:
                self.totals[k] = min(CNT_MAX, self.totals[k] + counts[k])
                self.narrow[k] = min(NARROW_MAX, self.narrow[k] + counts[k])

        # commit
        take = self.pending and (inputs.sf_start or self.empty_r)
        committed = dict(self.committed)
        if take:
            committed = dict(self.shadow)
        pending = self.pending
        if take:
            pending = 0
        if write and offset == ADDR_COMMIT and data & 1:
            pending = 1
        self.empty_r = inputs.chain_empty

        # interrupt status
        status = self.irq_status
        if write and offset == ADDR_IRQ_STATUS:
            status &= ~data
        for k, (_, bit) in enumerate(COUNTERS):
            if bit is not None and inputs.events >> k & 1:
                status |= 1 << bit
        if take:
            status |= 1 << IRQ_COMMIT
        status |= causes
        status &= IRQ_ALL

        # register writes
        mask = self.irq_mask
        if write:
            reg = self.by_offset[offset]
            if reg.kind == "shadow":
                rw = reg.mask("RW") & lanes
                self.shadow[offset] = (self.shadow[offset] & ~rw) | (inputs.pwdata & rw)
            elif offset == ADDR_CTRL and inputs.pstrb & 1:
                self.enable = inputs.pwdata & 1
            elif offset == ADDR_IRQ_MASK:
                rw = reg.mask("RW") & lanes
                mask = (mask & ~rw) | (inputs.pwdata & rw)
            elif offset == ADDR_SNR_FLOOR:
                rw = reg.mask("RW") & lanes
                self.snr_floor = (self.snr_floor & ~rw) | (inputs.pwdata & rw)
            elif ADDR_SF_THR <= offset < ADDR_SF_THR + 4 * NUM_COUNTERS:
                k = (offset - ADDR_SF_THR) // 4
                rw = 0xFFFF & lanes
                self.sf_thr[k] = (self.sf_thr[k] & ~rw) | (inputs.pwdata & rw)

        # retrain is a pulse on the clock after its write
        self.retrain_r = int(bool(write and offset == ADDR_CTRL and data >> CTRL_RETRAIN & 1))

        self.committed = committed
        self.pending = pending
        self.irq_status = status
        self.irq_mask = mask
        self.irq = int(status & mask != 0)
        self.pready = 1
