"""Bit-exact transaction-level model of the lock monitor.

The model takes loop reports in the order the lock monitor processes them,
together with the LOCK settings, lock profiles, cross-correlation settings
and table clears, the arbiter writes it snoops (configuration, arm and
update groups), the loop processor's mode array and stall clears. For every
report it gives the actions in the order they enter the action queue, the
edge (or None), the bit event (or None) and the register-array entry written
at the end of the report. Every value is a plain Python integer.

Where the specification leaves a choice, the model reads it as follows:

* the steps of a report run in the order of the specification's sections:
  the noise floor is updated before the window test, the secondary search
  before the side-peak window, and a loss and a C/N0 estimate in one report
  leave C/N0 not valid and the phase-lock flag from the estimate;
* a ``first`` report clears the window sums but not the count of reports in
  the window, which keeps counting from the reinitialization, and it leaves
  the code-lock flag as it is;
* an estimate of a lost channel updates C/N0 and the phase-lock flag and
  leaves C/N0 not valid; a data channel with B = 1 gets C/N0 0 and C/N0
  valid from its estimates;
* bit sync is decided only when a bin increments; the replica index at the
  reinitialization and the pilot NWPR interval take the epoch difference
  modulo 2^16 first, so a pilot interval is M epochs from the first report
  after sync;
* a ``SEC_SET`` raised by a report keeps that report out of the side-peak
  window;
* the cross-correlation test compares C/N0 values of the register array as
  it stands before the report's entry is written, the weak channel's own
  included; after a hit the lowest entry that hit is reported and every pair
  count of the weak channel is zero; ``|d - k*h| < h/2`` is exact;
* a reinitialization clears the channel's pair counts and previous bit as a
  weak channel, and any edge it still had to send; an edge held for epoch
  r + 2 goes before an edge asked for again by a ``LOOP`` command;
* the peek shows the last report with skip clear under the current tag, with
  the sync flag, the phase and the length as they were after that report;
* the mode bits of an entry are taken from the mode array when the entry is
  written.
"""

from dataclasses import dataclass, field, replace
import math

from sgn_tlp import (FLAG_FIRST, MODE_PLL, NUM_TAPS, SKIP_MASK, TAP_N, TAP_P,
                     TAP_VE, TAP_VL, cordic_ratio, wrap)

NUM_CHANNELS = 60
NUM_PROFILES = 4
XC_ENTRIES = 8
XC_HIST = 32
EPOCH_MOD = 1 << 16
NF_COUNT_MAX = 255
HIST_MAX = 63
SLIP_MOD = 4
NW_SHIFT = 8
NW_ACC_MAX = (1 << 51) - 1
NW_ACC_MIN = -(1 << 51)
NF_MAX = (1 << 42) - 1
WIN_MAX = (1 << 38) - 1
SW_MAX = (1 << 37) - 1
SPACING = 2  # epochs after a SIDE_PEAK or SEC_SET kept out
CN0_MAX = 255
CN0_SCALE = 12330
CN0_SCALE_SHIFT = 20
RATIO_BITS = 18
LOG_FRAC = 10
REP_QUEUE = 64
ACT_QUEUE = 8
DROP_MAX = (1 << 32) - 1

ACT_LOSS = 0
ACT_SIDE_PEAK = 1
ACT_XCORR = 2
ACT_SEC_SET = 3
ACT_NAMES = ("LOSS", "SIDE_PEAK", "XCORR", "SEC_SET")
LOSS_OUTAGE = 1
LOSS_STALL = 2
DIR_ADVANCE = 1
DIR_RETARD = 2

LF_LOOP_MODE = 0x7
LF_CODE = 3
LF_PHASE = 4
LF_SYNC = 5
LF_SLIP = 6

LOG2_TABLE = tuple(int(math.floor(1024 * math.log2(1 + (i + 0.5) / 64) + 0.5))
                   for i in range(64))


def bitlen(value):
    return value.bit_length()


def clamp(value, low, high):
    return max(low, min(high, value))


def epoch_diff(later, earlier):
    return (later - earlier) % EPOCH_MOD


# PACKED STRUCTS
class Packed:
    """Pack and unpack a dataclass as a SystemVerilog packed struct.

    ``LAYOUT`` lists (name, width, signed) from the most significant field.
    """

    LAYOUT = ()

    def pack(self):
        value = 0
        for name, width, _ in self.LAYOUT:
            value = (value << width) | (getattr(self, name) &
                                        ((1 << width) - 1))
        return value

    @classmethod
    def unpack(cls, value):
        values = {}
        for name, width, is_signed in reversed(cls.LAYOUT):
            part = value & ((1 << width) - 1)
            values[name] = wrap(part, width) if is_signed else part
            value >>= width
        return cls(**values)

    @classmethod
    def width(cls):
        return sum(width for _, width, _ in cls.LAYOUT)


@dataclass(frozen=True)
class LockCfg(Packed):
    """Lock settings of one channel (``lock_cfg_t``)."""

    rec_en: int = 0
    boc: int = 0
    xc_weak: int = 0
    pilot: int = 0
    profile: int = 0
    tmpl: int = 0
    bit_len: int = 0
    partner_valid: int = 0
    partner: int = 0
    epoch_ratio: int = 0
    code_ofs: int = 0

    LAYOUT = (("rec_en", 1, False), ("boc", 1, False), ("xc_weak", 1, False),
              ("pilot", 1, False), ("profile", 2, False), ("tmpl", 1, False),
              ("bit_len", 5, False), ("partner_valid", 1, False),
              ("partner", 6, False), ("epoch_ratio", 3, False),
              ("code_ofs", 32, True))

    def bits(self):
        return self.bit_len or 1


@dataclass(frozen=True)
class LockProf(Packed):
    """Lock profile (``lock_prof_t``)."""

    nw_m: int = 0
    nw_k: int = 0
    cn0_bias: int = 0
    pli_th: int = 0
    out_w: int = 0
    out_n: int = 0
    nf_k: int = 0
    out_th: int = 0
    hold_max: int = 0
    bs_min: int = 0
    bs_gap: int = 0
    slip_th: int = 0
    sp_w: int = 0
    sp_n: int = 0
    slew: int = 0

    LAYOUT = (("nw_m", 5, False), ("nw_k", 8, False), ("cn0_bias", 8, False),
              ("pli_th", 8, False), ("out_w", 6, False), ("out_n", 4, False),
              ("nf_k", 4, False), ("out_th", 16, False),
              ("hold_max", 8, False), ("bs_min", 6, False),
              ("bs_gap", 6, False), ("slip_th", 16, False),
              ("sp_w", 6, False), ("sp_n", 6, False), ("slew", 32, False))


@dataclass(frozen=True)
class XcEntry:
    valid: int = 0
    ch: int = 0


def empty_table():
    return tuple(tuple(XcEntry() for _ in range(XC_ENTRIES)) for _ in range(2))


@dataclass(frozen=True)
class XcCfg:
    """Cross-correlation settings (``xc_cfg_t``), reset values as XC_CTRL
    and XC_BIT."""

    length: int = 0x20
    hi: int = 0x1C
    lo: int = 0x04
    windows: int = 0x18
    gap: int = 0
    tol: int = 0
    modulus: int = 0
    inverse: int = 0
    bit_samples: int = 1227600
    entries: tuple = field(default_factory=empty_table)

    SCALARS = (("length", 6), ("hi", 6), ("lo", 6), ("windows", 8),
               ("gap", 8), ("tol", 32), ("modulus", 32), ("inverse", 32),
               ("bit_samples", 32))

    def pack(self):
        value = 0
        for name, width in self.SCALARS:
            value = (value << width) | (getattr(self, name) &
                                        ((1 << width) - 1))
        for band in (1, 0):
            for index in reversed(range(XC_ENTRIES)):
                entry = self.entries[band][index]
                value = (value << 7) | (entry.valid << 6) | (entry.ch & 0x3F)
        return value

    @staticmethod
    def unpack(value):
        table = [[None] * XC_ENTRIES for _ in range(2)]
        for band in (0, 1):
            for index in range(XC_ENTRIES):
                table[band][index] = XcEntry(valid=(value >> 6) & 1,
                                             ch=value & 0x3F)
                value >>= 7
        values = {}
        for name, width in reversed(XcCfg.SCALARS):
            values[name] = value & ((1 << width) - 1)
            value >>= width
        return XcCfg(entries=tuple(tuple(row) for row in table), **values)

    @staticmethod
    def width():
        return sum(width for _, width in XcCfg.SCALARS) + 2 * XC_ENTRIES * 7

    def xc_len(self):
        return 32 if self.length == 0 or self.length > 32 else self.length


@dataclass(frozen=True)
class Action(Packed):
    """Action for the sequencer (``lock_act_t``)."""

    kind: int
    ch: int
    tag: int
    epoch: int
    idx: int
    arg: int

    LAYOUT = (("kind", 2, False), ("ch", 6, False), ("tag", 8, False),
              ("epoch", 16, False), ("idx", 48, False), ("arg", 16, False))

    def __str__(self):
        return "%s ch %d tag %d epoch %d idx %d arg %d" % (
            ACT_NAMES[self.kind], self.ch, self.tag, self.epoch, self.idx,
            self.arg)


@dataclass(frozen=True)
class Edge(Packed):
    """Bit or secondary edge (``lock_edge_t``)."""

    ch: int
    tag: int
    epoch: int

    LAYOUT = (("ch", 6, False), ("tag", 8, False), ("epoch", 16, False))


@dataclass(frozen=True)
class Peek(Packed):
    """Last report and carrier rate of a channel (``lock_peek_t``)."""

    valid: int = 0
    tag: int = 0
    epoch: int = 0
    idx: int = 0
    sync: int = 0
    phase: int = 0
    period_m1: int = 0
    carr_rate: int = 0

    LAYOUT = (("valid", 1, False), ("tag", 8, False), ("epoch", 16, False),
              ("idx", 48, False), ("sync", 1, False), ("phase", 7, False),
              ("period_m1", 7, False), ("carr_rate", 32, True))


@dataclass(frozen=True)
class Entry(Packed):
    """Register-array or mode-array entry (``lock_entry_t``)."""

    tag: int = 0
    cn0_valid: int = 0
    cn0: int = 0
    flags: int = 0

    LAYOUT = (("tag", 8, False), ("cn0_valid", 1, False), ("cn0", 8, False),
              ("flags", 8, False))

    def __str__(self):
        return "tag %d cn0 %d%s flags %02x" % (
            self.tag, self.cn0, "" if self.cn0_valid else " (not valid)",
            self.flags)


@dataclass(frozen=True)
class BitEvent:
    """Bit event of a data channel (``lock_bit_t``)."""

    ch: int
    tag: int
    band: int
    xc_weak: int
    valid: int
    sign: int
    idx: int


REPORT_FIELDS = (("ch", 6), ("tag", 8), ("epoch", 16), ("idx", 48),
                 ("flags", 7))


def pack_report(report):
    """``loop_rep_t`` of a report, the inverse of ``Report.unpack``."""
    value = 0
    for name, width in REPORT_FIELDS:
        value = (value << width) | (getattr(report, name) & ((1 << width) - 1))
    for part in report.prompt:
        value = (value << 28) | (part & ((1 << 28) - 1))
    for tap in reversed(range(NUM_TAPS)):
        value = (value << 32) | (report.pwr[tap] & 0xFFFFFFFF)
    value = (value << 1) | (report.closed & 1)
    value = (value << 16) | (report.phase_err & 0xFFFF)
    value = (value << 16) | (report.freq_err & 0xFFFF)
    value = (value << 17) | (report.code_err & 0x1FFFF)
    value = (value << 2) | (report.mode & 3)
    return value


REPORT_W = 85 + 56 + 32 * NUM_TAPS + 1 + 16 + 16 + 17 + 2


# C/N0
def cn0_estimate(anb, awb, length, bias):
    """C/N0 in 0.25 dB-Hz from the NWPR sums, before any override."""
    narrow = anb - awb
    wide = length * awb - anb
    if narrow <= 0:
        return 0
    if wide <= 0:
        return CN0_MAX
    exponent = bitlen(narrow) - bitlen(wide)
    if exponent > 0:
        narrow >>= exponent
    else:
        wide >>= -exponent
    shift = max(0, bitlen(narrow) - RATIO_BITS)
    narrow >>= shift
    wide >>= shift
    ratio = cordic_ratio(narrow, wide)
    size = bitlen(ratio)
    index = (ratio >> (size - 7)) & 63
    log = 1024 * (exponent + size - 16) + LOG2_TABLE[index]
    return clamp(((log * CN0_SCALE) >> CN0_SCALE_SHIFT) + bias, 0, CN0_MAX)


def doppler_pass(xc, rate_weak, rate_strong):
    diff = wrap(rate_weak - rate_strong, 32)
    if xc.modulus == 0:
        distance = abs(diff)
    else:
        quotient = (diff * xc.inverse) >> 32
        rest = diff - quotient * xc.modulus
        if rest < 0:
            rest += xc.modulus
        elif rest >= xc.modulus:
            rest -= xc.modulus
        distance = min(rest, xc.modulus - rest)
    return distance <= xc.tol


# STATE
@dataclass
class Chan:
    """Lock monitor state of one channel."""

    tag: int = 0
    e0: int = 0
    prev: int = 0
    pos: int = 0
    edge_pending: tuple = None  # (first epoch, edge) of a secondary edge
    resend: bool = False
    spacing: int = None  # epoch of the last SIDE_PEAK or SEC_SET
    clean: tuple = None  # last report with skip clear, for the peek
    # outage and hold-off
    holdoff: bool = False
    hold_windows: int = 0
    win_count: int = 0
    wp: int = 0
    wve: int = 0
    wvl: int = 0
    low_count: int = 0
    lost: bool = False
    # flags and C/N0
    code_lock: bool = False
    phase_lock: bool = False
    sync: bool = False
    slips: int = 0
    cn0: int = 0
    cn0_valid: bool = False
    # noise floor
    nf: int = 0
    nc: int = 0
    # bit sync
    hist: dict = field(default_factory=dict)
    max_bin: int = 0
    max_count: int = 0
    runner_up: int = 0
    prev_sign: int = 0
    prev_sign_valid: bool = False
    edge_bin: int = 0
    # secondary sync
    sec_u: int = 0
    sec_y: list = field(default_factory=list)
    sec_stopped: bool = False
    sec_offset: int = None  # d once secondary sync is found
    # NWPR
    nw_on: bool = False
    nw_ref: int = None
    sum_i: int = 0
    sum_q: int = 0
    sum_w: int = 0
    nw_ok: bool = False
    anb: int = 0
    and_: int = 0
    awb: int = 0
    nw_n: int = 0
    # side peak
    sp_count: int = 0
    sp_hits: int = 0
    sp_ve: int = 0
    sp_vl: int = 0
    # cross-correlation, as a weak channel
    weak_prev: tuple = None  # (sign, valid, bit end)


@dataclass
class History:
    """Strong-table entry: bits newest first as (sign, valid)."""

    tag: int = 0
    bits: list = field(default_factory=list)
    end: int = 0


@dataclass
class Pair:
    n: int = 0
    a: int = 0
    windows: int = 0


@dataclass
class Result:
    """Outputs of one report."""

    actions: list = field(default_factory=list)
    edge: Edge = None
    bit: BitEvent = None
    xc_hit: int = None
    entry: Entry = None
    reinit: bool = False
    sec_found: int = None  # offset d at a secondary sync
    bit_sync: bool = False
    estimate: bool = False


class LockMonitor:
    """Lock monitor state for all channels."""

    def __init__(self):
        self.cfg = [LockCfg() for _ in range(NUM_CHANNELS)]
        self.prof = [LockProf() for _ in range(NUM_PROFILES)]
        self.xc = XcCfg()
        self.band = [0] * NUM_CHANNELS
        self.sec_len = [1] * NUM_CHANNELS
        self.sec_code = [0] * NUM_CHANNELS
        self.carr_rate = [0] * NUM_CHANNELS
        self.arm_epoch = [0] * NUM_CHANNELS
        self.arm_sec = [0] * NUM_CHANNELS
        self.mode = [Entry() for _ in range(NUM_CHANNELS)]
        self.state = [Chan() for _ in range(NUM_CHANNELS)]
        self.started = [False] * NUM_CHANNELS
        self.entries = [Entry() for _ in range(NUM_CHANNELS)]
        self.history = [[History() for _ in range(XC_ENTRIES)]
                        for _ in range(2)]
        self.pairs = [[Pair() for _ in range(XC_ENTRIES)]
                      for _ in range(NUM_CHANNELS)]

    # INPUTS
    def set_cfg(self, ch, cfg):
        self.cfg[ch] = cfg

    def set_prof(self, index, prof):
        self.prof[index] = prof

    def set_xc(self, xc):
        self.xc = xc

    def xc_clear(self, mask):
        for band in range(2):
            for index in range(XC_ENTRIES):
                if mask >> (band * XC_ENTRIES + index) & 1:
                    self.history[band][index].bits = []

    def snoop_cfg(self, ch, band, sec_len_m1, sec_code):
        self.band[ch] = band
        self.sec_len[ch] = sec_len_m1 + 1
        self.sec_code[ch] = sec_code

    def snoop_arm(self, ch, carr_rate, arm_epoch, arm_sec):
        self.carr_rate[ch] = wrap(carr_rate, 32)
        self.arm_epoch[ch] = arm_epoch
        self.arm_sec[ch] = arm_sec

    def snoop_upd(self, ch, carr_rate):
        self.carr_rate[ch] = wrap(carr_rate, 32)

    def set_mode(self, ch, entry):
        self.mode[ch] = entry

    def loop(self, ch):
        """A LOOP command: a channel with sync sends its edge again."""
        state = self.state[ch]
        if self.started[ch] and state.sync:
            state.resend = True

    def peek(self, ch):
        clean = self.state[ch].clean if self.started[ch] else None
        if clean is None:
            return Peek(carr_rate=self.carr_rate[ch])
        return replace(clean, carr_rate=self.carr_rate[ch])

    def stall_clear(self):
        """Clear every lock flag; returns the map of channels lost."""
        lost = 0
        for ch in range(NUM_CHANNELS):
            state = self.state[ch]
            if self.entries[ch].flags >> LF_CODE & 1:
                lost |= 1 << ch
                state.lost = True
            state.code_lock = False
            state.phase_lock = False
            state.cn0_valid = False
            entry = self.entries[ch]
            self.entries[ch] = replace(
                entry, cn0_valid=0,
                flags=entry.flags & ~((1 << LF_CODE) | (1 << LF_PHASE)))
        return lost

    # REPORT
    def report(self, rep):
        ch = rep.ch
        cfg = self.cfg[ch]
        prof = self.prof[cfg.profile]
        out = Result()
        skip = bool(rep.flags & SKIP_MASK)
        sign = int(rep.prompt[0] < 0)

        # REINITIALIZATION
        reinit = not self.started[ch] or rep.tag != self.state[ch].tag
        self.started[ch] = True
        if reinit:
            self.state[ch] = Chan(tag=rep.tag, e0=rep.epoch,
                                  prev=(rep.epoch - 1) % EPOCH_MOD,
                                  holdoff=True)
            self.pairs[ch] = [Pair() for _ in range(XC_ENTRIES)]
            sec_len = self.sec_len[ch]
            self.state[ch].sec_u = (self.arm_sec[ch] + epoch_diff(
                rep.epoch, self.arm_epoch[ch])) % sec_len
        state = self.state[ch]
        out.reinit = reinit
        bits = cfg.bits()
        if rep.flags >> FLAG_FIRST & 1:
            state.holdoff = True
            state.hold_windows = 0
            state.wp = state.wve = state.wvl = 0
            state.low_count = 0
            state.lost = False
        jump = epoch_diff(rep.epoch, state.prev)
        cont = jump == 1
        if not reinit:
            state.pos = (state.pos + jump) % bits
        state.prev = rep.epoch
        pos = state.pos

        # HELD SECONDARY EDGE
        # The edge of a secondary sync with d not 0 waits for epoch r + 2.
        if state.edge_pending is not None and \
                wrap(rep.epoch - state.edge_pending[0], 16) >= 0:
            out.edge = Edge(ch=ch, tag=state.tag, epoch=state.edge_pending[1])
            state.edge_pending = None

        # OFFSET SPACING
        if state.spacing is not None and \
                wrap(rep.epoch - state.spacing, 16) > SPACING:
            state.spacing = None
            state.sp_count = state.sp_hits = 0
            state.sp_ve = state.sp_vl = 0

        # NOISE FLOOR
        shift = min(bitlen(state.nc), prof.nf_k)
        state.nf = clamp(state.nf + (((rep.pwr[TAP_N] << 8) - state.nf) >>
                                     shift), 0, NF_MAX)
        state.nc = min(state.nc + 1, NF_COUNT_MAX)

        # OUTAGE AND HOLD-OFF
        loss = False
        state.wp = min(WIN_MAX, state.wp + rep.pwr[TAP_P])
        state.wve = min(WIN_MAX, state.wve + rep.pwr[TAP_VE])
        state.wvl = min(WIN_MAX, state.wvl + rep.pwr[TAP_VL])
        state.win_count += 1
        if state.win_count >= (prof.out_w or 1):
            if not state.lost:
                if state.holdoff:
                    state.hold_windows += 1
                    if ((state.wp > state.wve and state.wp > state.wvl) or
                            state.hold_windows >= max(1, prof.hold_max)):
                        state.holdoff = False
                        state.code_lock = True
                else:
                    low = (state.wp << 12) < prof.out_th * state.nf
                    state.low_count = state.low_count + 1 if low else 0
                    if state.low_count >= (prof.out_n or 1):
                        loss = True
                        state.lost = True
                        state.code_lock = False
                        state.phase_lock = False
                        state.cn0_valid = False
            state.win_count = 0
            state.wp = state.wve = state.wvl = 0

        # BIT SYNC
        found_now = False
        if not cfg.pilot and not state.sync:
            if bits == 1:
                if rep.mode == MODE_PLL:
                    found_now = True
                    state.edge_bin = 0
            elif (rep.mode == MODE_PLL and cont and not skip and
                  state.prev_sign_valid and sign != state.prev_sign):
                value = state.hist.get(pos, 0) + 1
                state.hist[pos] = value
                if pos == state.max_bin:
                    state.max_count = value
                elif value > state.max_count:
                    state.runner_up = state.max_count
                    state.max_bin = pos
                    state.max_count = value
                elif value > state.runner_up:
                    state.runner_up = value
                if (state.max_count >= prof.bs_min and
                        state.max_count - state.runner_up >= prof.bs_gap):
                    found_now = True
                    state.edge_bin = state.max_bin
                elif state.max_count >= HIST_MAX:
                    state.hist = {}
                    state.max_bin = state.max_count = state.runner_up = 0
            if found_now:
                state.sync = True
                out.bit_sync = True
                place = (pos - state.edge_bin) % bits
                out.edge = Edge(ch=ch, tag=state.tag,
                                epoch=(rep.epoch - place) % EPOCH_MOD)
        state.prev_sign = sign
        state.prev_sign_valid = rep.mode == MODE_PLL and not skip

        # SECONDARY SYNC
        sec_action = None
        sec_len = self.sec_len[ch]
        code = self.sec_code[ch]
        if not reinit:
            if jump >= sec_len:
                state.sec_stopped = True
            state.sec_u = (state.sec_u + jump) % sec_len
        y_value = sign ^ (code >> state.sec_u & 1)
        if rep.mode != MODE_PLL or not cont or skip:
            state.sec_y = [y_value]
        else:
            state.sec_y = ([y_value] + state.sec_y)[:sec_len]
        if (cfg.pilot and sec_len >= 2 and not state.sync and
                not state.sec_stopped and len(state.sec_y) >= sec_len and
                state.spacing is None):
            offset = self._sec_search(state.sec_y, state.sec_u, code, sec_len)
            if offset is not None:
                found_now = True
                state.sync = True
                state.sec_offset = offset
                out.sec_found = offset
                index = (state.sec_u + 2 + offset) % sec_len
                edge = (rep.epoch + 2 + (sec_len - index) % sec_len) % \
                    EPOCH_MOD
                if offset:
                    sec_action = index
                    state.spacing = rep.epoch
                    state.edge_pending = ((rep.epoch + 2) % EPOCH_MOD, edge)
                else:
                    out.edge = Edge(ch=ch, tag=state.tag, epoch=edge)

        # C/N0, PHASE LOCK AND BIT EVENTS
        xc_hit = None
        if state.nw_on:
            if cfg.pilot:
                length = prof.nw_m or 1
                if state.nw_ref is None:
                    state.nw_ref = rep.epoch
                place = epoch_diff(rep.epoch, state.nw_ref) % length
            else:
                length = bits
                place = (pos - state.edge_bin) % bits
            if place == 0:
                state.sum_i = state.sum_q = state.sum_w = 0
                state.nw_ok = True
            state.nw_ok = state.nw_ok and not skip and (place == 0 or cont)
            state.sum_i += rep.prompt[0] >> NW_SHIFT
            state.sum_q += rep.prompt[1] >> NW_SHIFT
            state.sum_w = min(SW_MAX, state.sum_w + rep.pwr[TAP_P])
            if place == length - 1:
                if state.nw_ok:
                    self._accumulate(state, cfg, prof, length, out)
                if not cfg.pilot:
                    out.bit = BitEvent(
                        ch=ch, tag=state.tag, band=self.band[ch],
                        xc_weak=cfg.xc_weak,
                        valid=int(state.nw_ok and rep.mode == MODE_PLL),
                        sign=int(state.sum_i < 0), idx=rep.idx)
                    xc_hit = self._xcorr(out.bit)
        if found_now:
            state.nw_on = True

        # EDGE ASKED FOR AGAIN
        # After a LOOP command: the first epoch of the report's bit, or of
        # its secondary period.
        if state.resend and out.edge is None:
            if cfg.pilot:
                place = (state.sec_u + state.sec_offset) % sec_len \
                    if state.sec_offset is not None else 0
            else:
                place = (pos - state.edge_bin) % bits
            out.edge = Edge(ch=ch, tag=state.tag,
                            epoch=(rep.epoch - place) % EPOCH_MOD)
        state.resend = False

        # SLIPS
        if (rep.closed and rep.mode == MODE_PLL and
                abs(rep.phase_err) > prof.slip_th):
            state.slips = (state.slips + 1) % SLIP_MOD

        # SIDE PEAK
        side = None
        if cfg.boc and not skip and state.spacing is None:
            state.sp_count += 1
            if (rep.pwr[TAP_VE] > rep.pwr[TAP_P] or
                    rep.pwr[TAP_VL] > rep.pwr[TAP_P]):
                state.sp_hits += 1
            state.sp_ve = min(WIN_MAX, state.sp_ve + rep.pwr[TAP_VE])
            state.sp_vl = min(WIN_MAX, state.sp_vl + rep.pwr[TAP_VL])
            if state.sp_count >= (prof.sp_w or 1):
                if state.sp_hits >= (prof.sp_n or 1):
                    side = DIR_ADVANCE if state.sp_ve > state.sp_vl \
                        else DIR_RETARD
                    state.spacing = rep.epoch
                state.sp_count = state.sp_hits = 0
                state.sp_ve = state.sp_vl = 0

        # ACTIONS IN ORDER
        def action(kind, arg):
            out.actions.append(Action(kind=kind, ch=ch, tag=state.tag,
                                      epoch=rep.epoch, idx=rep.idx, arg=arg))
        if loss:
            action(ACT_LOSS, LOSS_OUTAGE)
        if side is not None:
            action(ACT_SIDE_PEAK, side)
        if xc_hit is not None:
            action(ACT_XCORR, xc_hit)
            out.xc_hit = xc_hit
        if sec_action is not None:
            action(ACT_SEC_SET, sec_action)

        # REGISTER ARRAY
        mode = self.mode[ch]
        flags = (mode.flags & LF_LOOP_MODE) if mode.tag == state.tag else 0
        flags |= (int(state.code_lock) << LF_CODE |
                  int(state.phase_lock) << LF_PHASE |
                  int(state.sync) << LF_SYNC | state.slips << LF_SLIP)
        out.entry = Entry(tag=state.tag, cn0_valid=int(state.cn0_valid),
                          cn0=state.cn0, flags=flags)
        self.entries[ch] = out.entry

        # PEEK
        if not skip:
            if cfg.pilot:
                phase = (state.sec_u + state.sec_offset) % sec_len \
                    if state.sec_offset is not None else 0
                period = sec_len
            else:
                phase = (pos - state.edge_bin) % bits if state.sync else 0
                period = bits
            state.clean = Peek(valid=1, tag=state.tag, epoch=rep.epoch,
                               idx=rep.idx, sync=int(state.sync),
                               phase=phase, period_m1=period - 1)
        return out

    @staticmethod
    def _sec_search(values, index, code, sec_len):
        """Lowest offset d with a(d) = S or 0, or None."""
        mask = (1 << sec_len) - 1
        observed = 0
        for j, value in enumerate(values[:sec_len]):
            observed |= value << j
        # Bit j of the pattern of offset d is c[(u - j + d) mod S].
        place = index % sec_len
        pattern = 0
        for j in range(sec_len):
            pattern |= (code >> ((place - j) % sec_len) & 1) << j
        for offset in range(sec_len):
            differ = bin(observed ^ pattern).count("1")
            if differ in (0, sec_len):
                return offset
            place = (place + 1) % sec_len
            pattern = ((pattern << 1) & mask) | (code >> place & 1)
        return None

    def _accumulate(self, state, cfg, prof, length, out):
        power_i = state.sum_i * state.sum_i
        power_q = state.sum_q * state.sum_q
        state.anb = min(NW_ACC_MAX, state.anb + power_i + power_q)
        state.and_ = clamp(state.and_ + power_i - power_q, NW_ACC_MIN,
                           NW_ACC_MAX)
        state.awb = min(NW_ACC_MAX, state.awb + state.sum_w)
        state.nw_n += 1
        if state.nw_n < (prof.nw_k or 1):
            return
        out.estimate = True
        if not cfg.pilot and cfg.bits() == 1:
            state.cn0 = 0
        else:
            state.cn0 = cn0_estimate(state.anb, state.awb, length,
                                     prof.cn0_bias)
        if not state.lost:
            state.cn0_valid = True
        state.phase_lock = (state.and_ << 8) > prof.pli_th * state.anb
        state.anb = state.and_ = state.awb = state.nw_n = 0

    def _register_cn0(self, ch):
        entry = self.entries[ch]
        return entry.cn0 if entry.cn0_valid else 0

    def _xcorr(self, bit):
        """Strong-table update and the weak test of one bit event; returns
        the strong channel of a hit or None. A weak channel compares its
        previous bit."""
        xc = self.xc
        table = xc.entries[bit.band]
        histories = self.history[bit.band]
        for index, entry in enumerate(table):
            if entry.valid and entry.ch == bit.ch:
                history = histories[index]
                if history.tag != bit.tag:
                    history.bits = []
                    history.tag = bit.tag
                history.bits = ([(bit.sign, bit.valid)] +
                                history.bits)[:XC_HIST]
                history.end = bit.idx
        if not bit.xc_weak:
            return None
        state = self.state[bit.ch]
        previous = state.weak_prev
        state.weak_prev = (bit.sign, bit.valid, bit.idx)
        if previous is None or not previous[1]:
            return None
        sign, _, end = previous
        hit = None
        bit_samples = xc.bit_samples
        weak_cn0 = self._register_cn0(bit.ch)
        for index, entry in enumerate(table):
            history = histories[index]
            pair = self.pairs[bit.ch][index]
            strong = entry.ch
            eligible = (entry.valid and strong != bit.ch and
                        len(history.bits) >= 1 and
                        doppler_pass(xc, self.carr_rate[bit.ch],
                                     self.carr_rate[strong]) and
                        self._register_cn0(strong) >= weak_cn0 + xc.gap)
            match = None
            if eligible:
                distance = history.end - end
                for k in range(3):
                    if 2 * abs(distance - k * bit_samples) < bit_samples:
                        match = k
                        break
            if (match is None or match >= len(history.bits) or
                    not history.bits[match][1]):
                self.pairs[bit.ch][index] = Pair()
                continue
            pair.n += 1
            if history.bits[match][0] == sign:
                pair.a += 1
            if pair.n >= xc.xc_len():
                qualifying = pair.a >= xc.hi or pair.a <= xc.lo
                pair.windows = pair.windows + 1 if qualifying else 0
                pair.n = pair.a = 0
                if pair.windows >= (xc.windows or 1) and hit is None:
                    hit = strong
        if hit is not None:
            self.pairs[bit.ch] = [Pair() for _ in range(XC_ENTRIES)]
        return hit


# REPLAY
@dataclass
class Replay:
    """Everything the lock monitor gave for a list of inputs."""

    actions: list = field(default_factory=list)  # delivered, in order
    action_keys: list = field(default_factory=list)
    dropped_actions: list = field(default_factory=list)
    raised: list = field(default_factory=list)  # (report number, Action)
    edges: list = field(default_factory=list)
    edge_keys: list = field(default_factory=list)
    entries: dict = field(default_factory=dict)  # ch -> [Entry], collapsed
    # Position of each entry change, edge and action among the reports:
    # report n has key n, and a stall clear before report n has n - 0.5.
    entry_keys: dict = field(default_factory=dict)
    stall_losses: list = field(default_factory=list)
    peeks: list = field(default_factory=list)
    results: list = field(default_factory=list)  # (Report, Result)
    report_drops: int = 0
    drop_count: int = 0


def collapse_append(sequence, value, keys=None, key=None):
    if not sequence or sequence[-1] != value:
        sequence.append(value)
        if keys is not None:
            keys.append(key)


def replay(inputs, probe=None):
    """Run time-stamped inputs in cycle order.

    ``inputs`` holds (cycle, kind, payload) with kind one of ``report``
    (Report), ``report_drop`` (Report dropped at a full queue), ``cfg`` (ch,
    LockCfg), ``prof`` (index, LockProf), ``xc`` (XcCfg), ``xc_clear``
    (mask), ``snoop_cfg`` (ch, band, sec_len_m1, code), ``snoop_arm`` (ch,
    rate, epoch, sec), ``snoop_upd`` (ch, rate), ``mode`` (ch, Entry),
    ``loop`` (ch),
    ``stall_clear`` (None), ``act_hold`` (True while the sequencer takes no
    action, from an empty queue) and ``peek`` (ch). Inputs of one cycle keep
    their order. Outside a hold every action is taken; during one, the
    queue keeps the first eight and drops the rest.
    """
    monitor = LockMonitor()
    out = Replay()
    for ch in range(NUM_CHANNELS):
        out.entries[ch] = [Entry()]
        out.entry_keys[ch] = [-1]
    held = False
    queued = 0
    pending = []
    for _, kind, payload in sorted(inputs, key=lambda item: item[0]):
        if probe is not None:
            probe(monitor, kind, payload)
        if kind == "report":
            result = monitor.report(payload)
            key = len(out.results)
            out.results.append((payload, result))
            for action in result.actions:
                out.raised.append((key, action))
                if held and queued >= ACT_QUEUE:
                    out.dropped_actions.append(action)
                    out.drop_count = min(DROP_MAX, out.drop_count + 1)
                elif held:
                    queued += 1
                    pending.append((key, action))
                else:
                    out.actions.append(action)
                    out.action_keys.append(key)
            if result.edge is not None:
                out.edges.append(result.edge)
                out.edge_keys.append(key)
            collapse_append(out.entries[payload.ch], result.entry,
                            out.entry_keys[payload.ch], key)
        elif kind == "report_drop":
            out.report_drops += 1
            out.drop_count = min(DROP_MAX, out.drop_count + 1)
        elif kind == "cfg":
            monitor.set_cfg(*payload)
        elif kind == "prof":
            monitor.set_prof(*payload)
        elif kind == "xc":
            monitor.set_xc(payload)
        elif kind == "xc_clear":
            monitor.xc_clear(payload)
        elif kind == "snoop_cfg":
            monitor.snoop_cfg(*payload)
        elif kind == "snoop_arm":
            monitor.snoop_arm(*payload)
        elif kind == "snoop_upd":
            monitor.snoop_upd(*payload)
        elif kind == "mode":
            monitor.set_mode(*payload)
        elif kind == "loop":
            monitor.loop(payload)
        elif kind == "stall_clear":
            lost = monitor.stall_clear()
            if lost:
                out.stall_losses.append(lost)
            for ch in range(NUM_CHANNELS):
                collapse_append(out.entries[ch], monitor.entries[ch],
                                out.entry_keys[ch], len(out.results) - 0.5)
        elif kind == "act_hold":
            if held and not payload:
                for key, action in pending:
                    out.actions.append(action)
                    out.action_keys.append(key)
                pending = []
                queued = 0
            held = bool(payload)
        elif kind == "peek":
            out.peeks.append(monitor.peek(payload))
        else:
            raise ValueError("unknown input kind %s" % kind)
    for key, action in pending:
        out.actions.append(action)
        out.action_keys.append(key)
    return out

