"""Bit-exact model of the tracking loop processor.

The model takes dumps in the order they leave the dump queue, together with
the LOOP and PROF commands, the arbiter writes it snoops (ARM rates, ASSIGN
band), the aiding factors and ``CORR_EN``. For every dump it gives the rate
update (or None), the loop report and the forwarded dump (or None). Every
value is a plain Python integer.

``replay`` runs a list of time-stamped inputs in order, so a testbench log
can be checked against it. An input applies to every dump taken from the
queue after its cycle, so a LOOP command that lands while a dump of the
channel is being processed takes effect from the next dump.

A LOOP command that sets enable while the stored settings have it clear
makes the next dump reinitialize the channel, and any other LOOP command
makes it realign. Both are remembered until that dump, and a reinitialization
takes the place of a realignment.

An edge of the lock monitor is held until the channel's next dump, and a
newer edge or a LOOP command replaces or discards it. At that dump an edge
of the dump's tag sets edge valid and the edge epoch in the settings and
realigns the channel, as a LOOP command would; an edge of another tag is
dropped.
"""

from dataclasses import dataclass, field, replace
import math

NUM_CHANNELS = 60
NUM_PROFILES = 8
NUM_TAPS = 6
TAP_VE, TAP_E, TAP_P, TAP_L, TAP_VL, TAP_N = range(NUM_TAPS)

ACC_W = 28
EPOCH_W = 16
SUM_W = 34
FLL_SUM_W = 36
STATE_W = 56
EPOCH_MOD = 1 << EPOCH_W
UPDATE_LEAD = 2  # epoch tag of an update, epochs after the dump
RATE_MOD = 1 << 32
PWR_MAX = (1 << 32) - 1
CNT_MAX = 255
PAIR_MAX = 31
PSM_INIT = 16384

# Flag bits of dump_flags_t.
FLAG_LATE = 0
FLAG_BLANK = 1
FLAG_GAP = 2
FLAG_TIME_LOST = 3
FLAG_SLEWED = 4
FLAG_FIRST = 5
FLAG_DUMP_LOST = 6
SKIP_MASK = ((1 << FLAG_LATE) | (1 << FLAG_GAP) | (1 << FLAG_TIME_LOST) |
             (1 << FLAG_SLEWED) | (1 << FLAG_DUMP_LOST))

MODE_FLL = 0
MODE_FLL_PLL = 1
MODE_PLL = 2
MODE_NAMES = ("FLL", "FLL-PLL", "PLL")

BAND_L1 = 0
BAND_L5 = 1
AID_L1_RESET = 0x02A8E4C
AID_L5_RESET = 0x239E0D6

CORDIC_STEPS = 16
CORDIC_W = 18
ATAN_TABLE = tuple(int(math.floor(2 ** 18 * math.atan(2.0 ** -i) /
                                  (2 * math.pi) + 0.5))
                   for i in range(CORDIC_STEPS))


# FIXED-POINT HELPERS
def wrap(value, width):
    """Two's complement value of the low ``width`` bits."""
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def saturate(value, width):
    high = (1 << (width - 1)) - 1
    return max(-high - 1, min(high, value))


def norm_shift(values, width):
    """Right shift that brings the largest magnitude to ``width`` bits."""
    return max(0, max(abs(value) for value in values).bit_length() - width)


def cordic_vector(x, y):
    """Circular vectoring: (atan2 in 2^-16 cycle, magnitude)."""
    shift = norm_shift((x, y), CORDIC_W)
    x >>= shift
    y >>= shift
    if x == 0 and y == 0:
        return 0, 0
    z = 0
    if x < 0:
        z = (1 << 17) if y >= 0 else -(1 << 17)
        x, y = -x, -y
    for step in range(CORDIC_STEPS):
        if y >= 0:
            x, y, z = x + (y >> step), y - (x >> step), z + ATAN_TABLE[step]
        else:
            x, y, z = x - (y >> step), y + (x >> step), z - ATAN_TABLE[step]
    return wrap(z >> 2, 16), x


def cordic_ratio(y, x):
    """Linear vectoring y / x for x > 0, in 2^-15."""
    z = 0
    for step in range(CORDIC_STEPS):
        if y >= 0:
            y -= x >> step
            z += 1 << (15 - step)
        else:
            y += x >> step
            z -= 1 << (15 - step)
    return wrap(z, 17)


def apply_coef(coef, value):
    """K(x) = (x * mant) >>> shift."""
    return (value * coef.mant) >> coef.shift


# SETTINGS
@dataclass(frozen=True)
class Coef:
    mant: int = 0
    shift: int = 0

    def pack(self):
        return (self.shift << 16) | self.mant

    @staticmethod
    def unpack(value):
        return Coef(mant=value & 0xFFFF, shift=(value >> 16) & 0x1F)

    def gain(self):
        return self.mant / float(1 << self.shift)


@dataclass(frozen=True)
class Profile:
    """Loop coefficients and thresholds (``loop_prof_t``)."""

    k1: Coef = Coef()
    k2: Coef = Coef()
    k3: Coef = Coef()
    kf: Coef = Coef()
    kfa: Coef = Coef()
    kd1: Coef = Coef()
    kd2: Coef = Coef()
    f_th: int = 0
    f_drop: int = 0
    p_th: int = 0
    lock_cnt: int = 0
    smooth: int = 0

    COEFS = ("k1", "k2", "k3", "kf", "kfa", "kd1", "kd2")

    def pack(self):
        value = 0
        for name in self.COEFS:
            value = (value << 21) | getattr(self, name).pack()
        for name, width in (("f_th", 16), ("f_drop", 16), ("p_th", 16),
                            ("lock_cnt", 8), ("smooth", 4)):
            value = (value << width) | (getattr(self, name) &
                                        ((1 << width) - 1))
        return value

    @staticmethod
    def unpack(value):
        fields = {}
        for name, width in (("smooth", 4), ("lock_cnt", 8), ("p_th", 16),
                            ("f_drop", 16), ("f_th", 16)):
            fields[name] = value & ((1 << width) - 1)
            value >>= width
        for name in reversed(Profile.COEFS):
            fields[name] = Coef.unpack(value & ((1 << 21) - 1))
            value >>= 21
        return Profile(**fields)

    def registers(self):
        """PROF_* register values, in address order."""
        values = [getattr(self, name).pack() for name in self.COEFS]
        values.append(self.f_th | (self.f_drop << 16))
        values.append(self.p_th | (self.lock_cnt << 16) | (self.smooth << 24))
        return values


@dataclass(frozen=True)
class LoopCfg:
    """Loop settings of one channel (``loop_cfg_t``)."""

    enable: int = 0
    pilot: int = 0
    edge_valid: int = 0
    profile: int = 0
    coh_len: int = 1
    edge_epoch: int = 0

    def pack(self):
        return ((self.enable << 26) | (self.pilot << 25) |
                (self.edge_valid << 24) | (self.profile << 21) |
                (self.coh_len << 16) | self.edge_epoch)

    @staticmethod
    def unpack(value):
        return LoopCfg(enable=(value >> 26) & 1, pilot=(value >> 25) & 1,
                       edge_valid=(value >> 24) & 1,
                       profile=(value >> 21) & 7, coh_len=(value >> 16) & 31,
                       edge_epoch=value & 0xFFFF)

    def length(self):
        return self.coh_len if self.edge_valid else 1


# TRANSACTIONS
DUMP_FIELDS = (("ch", 6), ("tag", 8), ("epoch", 16), ("idx", 48),
               ("flag_cnt", 16), ("flags", 7))
DUMP_W = sum(width for _, width in DUMP_FIELDS) + NUM_TAPS * 2 * ACC_W


@dataclass
class Dump:
    """A dump as it leaves the dump queue (``dump_t``)."""

    ch: int
    tag: int
    epoch: int
    idx: int = 0
    flag_cnt: int = 0
    flags: int = 0
    acc: list = field(default_factory=lambda: [(0, 0)] * NUM_TAPS)

    def pack(self):
        value = 0
        for name, width in DUMP_FIELDS:
            value = (value << width) | (getattr(self, name) &
                                        ((1 << width) - 1))
        for tap in reversed(range(NUM_TAPS)):
            i, q = self.acc[tap]
            value = (value << ACC_W) | (i & ((1 << ACC_W) - 1))
            value = (value << ACC_W) | (q & ((1 << ACC_W) - 1))
        return value

    @staticmethod
    def unpack(value):
        acc = []
        for _ in range(NUM_TAPS):
            q = wrap(value, ACC_W)
            value >>= ACC_W
            i = wrap(value, ACC_W)
            value >>= ACC_W
            acc.append((i, q))
        fields = {}
        for name, width in reversed(DUMP_FIELDS):
            fields[name] = value & ((1 << width) - 1)
            value >>= width
        return Dump(acc=acc, **fields)


@dataclass
class Update:
    """Rate update towards the arbiter (``tlp_cmd_t``, seq left out)."""

    ch: int
    tag: int
    epoch: int
    carr_rate: int
    code_rate: int

    @staticmethod
    def unpack(value):
        code_rate = value & 0xFFFFFFFF
        carr_rate = wrap(value >> 32, 32)
        epoch = (value >> 64) & 0xFFFF
        tag = (value >> 81) & 0xFF
        ch = (value >> 89) & 0x3F
        return Update(ch=ch, tag=tag, epoch=epoch, carr_rate=carr_rate,
                      code_rate=code_rate)


UPD_W = 6 + 8 + 1 + 16 + 32 + 32
REP_FIELDS_HEAD = (("ch", 6), ("tag", 8), ("epoch", 16), ("idx", 48),
                   ("flags", 7))
REP_W = 85 + 2 * ACC_W + NUM_TAPS * 32 + 1 + 16 + 16 + 17 + 2


@dataclass
class Report:
    """Loop report (``loop_rep_t``)."""

    ch: int
    tag: int
    epoch: int
    idx: int
    flags: int
    prompt: tuple
    pwr: list
    closed: int = 0
    phase_err: int = 0
    freq_err: int = 0
    code_err: int = 0
    mode: int = MODE_FLL

    @staticmethod
    def unpack(value):
        mode = value & 3
        value >>= 2
        code_err = wrap(value, 17)
        value >>= 17
        freq_err = wrap(value, 16)
        value >>= 16
        phase_err = wrap(value, 16)
        value >>= 16
        closed = value & 1
        value >>= 1
        pwr = []
        for _ in range(NUM_TAPS):
            pwr.append(value & 0xFFFFFFFF)
            value >>= 32
        q = wrap(value, ACC_W)
        value >>= ACC_W
        i = wrap(value, ACC_W)
        value >>= ACC_W
        fields = {}
        for name, width in reversed(REP_FIELDS_HEAD):
            fields[name] = value & ((1 << width) - 1)
            value >>= width
        return Report(prompt=(i, q), pwr=pwr, closed=closed,
                      phase_err=phase_err, freq_err=freq_err,
                      code_err=code_err, mode=mode, **fields)


LOCK_W = 25


@dataclass
class LockEntry:
    """Mode array entry (``lock_entry_t``)."""

    tag: int = 0
    cn0_valid: int = 0
    cn0: int = 0
    flags: int = 0

    @staticmethod
    def unpack(value):
        return LockEntry(tag=(value >> 17) & 0xFF, cn0_valid=(value >> 16) & 1,
                         cn0=(value >> 8) & 0xFF, flags=value & 0xFF)


# CHANNEL STATE
@dataclass
class ChannelState:
    tag: int = 0
    carr_w: int = 0
    carr_a: int = 0
    code_w: int = 0
    mode: int = MODE_FLL
    fsm: int = PSM_INIT
    psm: int = PSM_INIT
    cnt: int = 0
    pos: int = 0
    e_prev: int = 0
    sums: list = field(default_factory=lambda: [[0, 0] for _ in
                                                range(NUM_TAPS)])
    fc: int = 0
    fd: int = 0
    pairs: int = 0
    prev: tuple = (0, 0)
    prev_valid: bool = False
    ok: bool = False


@dataclass
class Close:
    """Discriminators and filter outputs of one interval close."""

    phase_err: int
    freq_err: int
    code_err: int
    carr_rate: int
    code_rate: int


class Tlp:
    """Loop processor state for all channels."""

    def __init__(self):
        self.cfg = [LoopCfg() for _ in range(NUM_CHANNELS)]
        self.prof = [Profile() for _ in range(NUM_PROFILES)]
        self.band = [BAND_L1] * NUM_CHANNELS
        self.carr_arm = [0] * NUM_CHANNELS
        self.code_arm = [0] * NUM_CHANNELS
        self.aid = [AID_L1_RESET, AID_L5_RESET]
        self.corr_en = 0
        self.state = [ChannelState() for _ in range(NUM_CHANNELS)]
        self.started = [False] * NUM_CHANNELS
        self.reinit_pending = [False] * NUM_CHANNELS
        self.realign_pending = [False] * NUM_CHANNELS
        self.held_edge = [None] * NUM_CHANNELS
        self.lock = [LockEntry() for _ in range(NUM_CHANNELS)]

    # INPUTS
    def loop(self, ch, cfg):
        if cfg.enable and not self.cfg[ch].enable:
            self.reinit_pending[ch] = True
        else:
            self.realign_pending[ch] = True
        self.cfg[ch] = cfg
        self.held_edge[ch] = None

    def edge(self, ch, tag, epoch):
        self.held_edge[ch] = (tag, epoch)

    def profile(self, index, prof):
        self.prof[index] = prof

    def snoop_arm(self, ch, carr_rate, code_rate):
        self.carr_arm[ch] = wrap(carr_rate, 32)
        self.code_arm[ch] = code_rate & 0xFFFFFFFF

    def snoop_cfg(self, ch, band):
        self.band[ch] = band

    def set_aid(self, aid_l1, aid_l5):
        self.aid = [aid_l1, aid_l5]

    def set_corr_en(self, mask):
        self.corr_en = mask

    # DUMP
    def _fresh(self, dump):
        return ChannelState(tag=dump.tag, e_prev=dump.epoch,
                            carr_w=wrap(self.carr_arm[dump.ch] << 16,
                                        STATE_W))

    def dump(self, dump):
        """Process one dump: (update or None, report, forwarded or None)."""
        ch = dump.ch
        if self.held_edge[ch] is not None:
            tag, epoch = self.held_edge[ch]
            self.held_edge[ch] = None
            if tag == dump.tag:
                self.cfg[ch] = replace(self.cfg[ch], edge_valid=1,
                                       edge_epoch=epoch)
                self.realign_pending[ch] = True
        cfg = self.cfg[ch]
        reinit = (not self.started[ch] or self.reinit_pending[ch] or
                  dump.tag != self.state[ch].tag)
        realign = self.realign_pending[ch] and not reinit
        self.started[ch] = True
        self.reinit_pending[ch] = False
        self.realign_pending[ch] = False
        if reinit:
            self.state[ch] = self._fresh(dump)
        state = self.state[ch]

        close = None
        if cfg.enable:
            close = self._accumulate(state, cfg, dump, reinit or realign)

        update = None
        closed = close is not None
        if closed:
            update = Update(ch=ch, tag=state.tag,
                            epoch=(dump.epoch + UPDATE_LEAD) % EPOCH_MOD,
                            carr_rate=close.carr_rate,
                            code_rate=close.code_rate)
        report = Report(
            ch=ch, tag=dump.tag, epoch=dump.epoch, idx=dump.idx,
            flags=dump.flags, prompt=tuple(dump.acc[TAP_P]),
            pwr=[min(PWR_MAX, (i * i + q * q) >> 16) for i, q in dump.acc],
            closed=int(closed),
            phase_err=close.phase_err if closed else 0,
            freq_err=close.freq_err if closed else 0,
            code_err=close.code_err if closed else 0,
            mode=state.mode)
        self.lock[ch] = LockEntry(tag=dump.tag,
                                  flags=cfg.enable | (state.mode << 1))
        forward = replace(dump) if (self.corr_en >> ch) & 1 else None
        return update, report, forward

    def _accumulate(self, state, cfg, dump, align):
        length = cfg.length()
        epoch = dump.epoch
        skip = bool(dump.flags & SKIP_MASK)
        cont = epoch == (state.e_prev + 1) % EPOCH_MOD

        # POSITION IN THE INTERVAL
        if align:
            state.pos = wrap(epoch - cfg.edge_epoch, EPOCH_W) % length
            state.ok = False
        else:
            state.pos = (state.pos + (epoch - state.e_prev) % EPOCH_MOD) % \
                length
        state.e_prev = epoch

        # COHERENT SUMS
        if state.pos == 0:
            state.sums = [[0, 0] for _ in range(NUM_TAPS)]
            state.fc = state.fd = state.pairs = 0
            state.ok = True
        if skip or (state.pos != 0 and not cont):
            state.ok = False
        for tap in range(NUM_TAPS):
            for part in range(2):
                state.sums[tap][part] = wrap(
                    state.sums[tap][part] + dump.acc[tap][part], SUM_W)

        # FLL PAIR
        prompt_i, prompt_q = dump.acc[TAP_P]
        shift = norm_shift((prompt_i, prompt_q), 14)
        qi, qq = prompt_i >> shift, prompt_q >> shift
        if state.prev_valid and cont and not skip:
            pi, pq = state.prev
            cross = pi * qq - pq * qi
            dot = pi * qi + pq * qq
            if dot < 0:
                cross, dot = -cross, -dot
            state.fc = wrap(state.fc + cross, FLL_SUM_W)
            state.fd = wrap(state.fd + dot, FLL_SUM_W)
            state.pairs = min(PAIR_MAX, state.pairs + 1)
        state.prev = (qi, qq)
        state.prev_valid = not skip

        if state.pos != length - 1 or not state.ok:
            return None
        return self._close(state, cfg, dump.ch)

    def _close(self, state, cfg, ch):
        prof = self.prof[cfg.profile]

        # DISCRIMINATORS
        sum_i, sum_q = state.sums[TAP_P]
        if not (cfg.pilot and cfg.edge_valid) and sum_i < 0:
            sum_i, sum_q = -sum_i, -sum_q
        phase_err, _ = cordic_vector(sum_i, sum_q)
        freq_err = cordic_vector(state.fd, state.fc)[0] if state.pairs else 0
        early_i, early_q = state.sums[TAP_E]
        late_i, late_q = state.sums[TAP_L]
        shift = norm_shift((early_i, early_q, late_i, late_q), 18)
        mag_early = cordic_vector(early_i >> shift, early_q >> shift)[1]
        mag_late = cordic_vector(late_i >> shift, late_q >> shift)[1]
        total = mag_early + mag_late
        code_err = cordic_ratio(mag_early - mag_late, total) if total else 0

        # CARRIER FILTER
        if state.mode == MODE_FLL:
            state.carr_w = wrap(state.carr_w + apply_coef(prof.kf, freq_err),
                                STATE_W)
            carr_fr = state.carr_w
        else:
            state.carr_a = wrap(state.carr_a + apply_coef(prof.k3, phase_err),
                                STATE_W)
            assist = apply_coef(prof.kfa, freq_err) \
                if state.mode == MODE_FLL_PLL else 0
            state.carr_w = wrap(state.carr_w + state.carr_a +
                                apply_coef(prof.k2, phase_err) + assist,
                                STATE_W)
            carr_fr = state.carr_w + apply_coef(prof.k1, phase_err)
        carr_rate = wrap(carr_fr >> 16, 32)

        # CODE FILTER
        state.code_w = wrap(state.code_w + apply_coef(prof.kd2, code_err),
                            STATE_W)
        carr_dev = saturate(carr_rate - self.carr_arm[ch], 24)
        code_fr = ((self.code_arm[ch] << 16) +
                   ((carr_dev * self.aid[self.band[ch]]) >> 16) +
                   state.code_w + apply_coef(prof.kd1, code_err))
        code_rate = (code_fr >> 16) & (RATE_MOD - 1)

        # MODE SWITCH
        if state.pairs:
            state.fsm += (abs(freq_err) - state.fsm) >> prof.smooth
        state.psm += (abs(phase_err) - state.psm) >> prof.smooth
        # Only an incremented count is compared, so an LCNT of 0 still needs
        # one qualifying interval.
        if state.mode == MODE_FLL:
            if state.fsm >= prof.f_th:
                state.cnt = 0
            else:
                state.cnt = min(CNT_MAX, state.cnt + 1)
                if state.cnt >= prof.lock_cnt:
                    state.mode, state.cnt = MODE_FLL_PLL, 0
        elif state.fsm > prof.f_drop:
            state.mode, state.cnt = MODE_FLL, 0
        elif state.mode == MODE_FLL_PLL and state.psm < prof.p_th:
            state.cnt = min(CNT_MAX, state.cnt + 1)
            if state.cnt >= prof.lock_cnt:
                state.mode, state.cnt = MODE_PLL, 0

        return Close(phase_err=phase_err, freq_err=freq_err,
                     code_err=code_err, carr_rate=carr_rate,
                     code_rate=code_rate)


# REPLAY
def replay(inputs, probe=None):
    """Run time-stamped inputs in order and collect every output.

    ``inputs`` holds (cycle, kind, payload) tuples with kind one of ``loop``
    (ch, LoopCfg), ``prof`` (index, Profile), ``arm`` (ch, carr, code),
    ``cfg`` (ch, band), ``aid`` (l1, l5), ``corr_en`` (mask), ``dump``
    (Dump), ``edge`` (ch, tag, epoch) and ``lock`` (anything, answered with
    a copy of the mode array).
    Inputs of one cycle keep their given order. Returns a dict of lists:
    ``updates``, ``reports``, ``forwards`` and ``locks``. ``probe``, when
    given, is called with the model, the kind and the payload before each
    input is applied.
    """
    tlp = Tlp()
    out = dict(updates=[], reports=[], forwards=[], locks=[])
    for _, kind, payload in sorted(inputs, key=lambda item: item[0]):
        if probe is not None:
            probe(tlp, kind, payload)
        if kind == "dump":
            update, report, forward = tlp.dump(payload)
            if update is not None:
                out["updates"].append(update)
            out["reports"].append(report)
            if forward is not None:
                out["forwards"].append(forward)
        elif kind == "loop":
            tlp.loop(*payload)
        elif kind == "prof":
            tlp.profile(*payload)
        elif kind == "arm":
            tlp.snoop_arm(*payload)
        elif kind == "cfg":
            tlp.snoop_cfg(*payload)
        elif kind == "aid":
            tlp.set_aid(*payload)
        elif kind == "corr_en":
            tlp.set_corr_en(payload)
        elif kind == "edge":
            tlp.edge(*payload)
        elif kind == "lock":
            out["locks"].append([replace(entry) for entry in tlp.lock])
        else:
            raise ValueError("unknown input kind %s" % kind)
    return out
