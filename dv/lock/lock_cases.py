"""Case files for the lock monitor testbench.

Usage: lock_cases.py CASE SEED OUT_FILE

A case is a list of commands that the testbench runs in order, one or more
cycles each:

* ``rep GAP HEX``: a loop report (``loop_rep_t``) GAP cycles or more after
  the previous one, never fewer than 80;
* ``cfg CH HEX``, ``prof INDEX HEX``: ``LOCK`` and ``LPROF_CMD``;
* ``xc HEX MASK``: cross-correlation settings (``xc_cfg_t``) with the clear
  pulses of the table entries written (bit band * 8 + entry);
* ``scfg CH BAND LEN_M1 CODE``, ``sarm CH RATE EPOCH SEC``, ``supd CH RATE``:
  snooped configuration, arm and update writes;
* ``mode CH HEX``: the loop processor's mode array entry of a channel;
* ``loop CH``: a ``LOOP`` command to the channel;
* ``stall N`` (N cycles, blocking), ``stall_bg N`` (in the background),
  ``limit N`` (``LOCK_STALL``);
* ``hold`` and ``release``: the sequencer takes no action in between;
* ``ready PERCENT``: the chance that the sequencer takes an action in a cycle;
* ``peek CH``: a peek whose answer the checker compares with the model;
* ``wait N``.

Settings that the model applies between two reports are written only after
the reports they must not overlap have been processed: a channel's own
settings, mode array entry, snooped configuration and arm once its last
report is ``QUIET`` cycles old, and profiles, the cross-correlation
settings, stalls long enough to clear, holds and the carrier rates of table
channels once every report is. The checker confirms this from the log.

``expect`` lines state what the case is built to show. They are taken from
the stimulus (the true bit edge, secondary phase, C/N0, Doppler), not from
the model, and the checker applies them to the design's outputs.
"""

from dataclasses import replace
import math
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)),
                                "..", "model"))

from sgn_lock import (ACT_SEC_SET, DIR_ADVANCE, DIR_RETARD,  # noqa: E402
                      NUM_CHANNELS, Entry, LockCfg, LockMonitor, LockProf,
                      XcCfg, XcEntry, pack_report)
from sgn_tlp import (FLAG_BLANK, FLAG_DUMP_LOST, FLAG_FIRST,  # noqa: E402
                     FLAG_GAP, FLAG_LATE, FLAG_SLEWED, FLAG_TIME_LOST,
                     MODE_FLL, MODE_FLL_PLL, MODE_PLL, NUM_TAPS, TAP_N, TAP_P,
                     Report)

QUIET = 20000
MIN_GAP = 80
SAMPLE_RATE = 61.38e6
EPOCH_SAMPLES = 61380
NOISE = 2 * 7.07 * math.sqrt(EPOCH_SAMPLES)  # per component of a 1 ms sum
ACC_MAX = (1 << 27) - 1
PWR_MAX = (1 << 32) - 1
SKIP_FLAGS = (FLAG_LATE, FLAG_GAP, FLAG_TIME_LOST, FLAG_SLEWED,
              FLAG_DUMP_LOST)
CENTRED = (0.5, 0.75, 1.0, 0.75, 0.5)
EARLY_PEAK = (1.3, 0.9, 1.0, 0.6, 0.2)
LATE_PEAK = (0.2, 0.6, 1.0, 0.9, 1.3)


def rate_of_hz(hz):
    """Carrier rate in 2^-32 cycle per sample."""
    return int(round(hz / SAMPLE_RATE * (1 << 32)))


def amplitude(cn0):
    """Prompt amplitude of a 1 ms sum for a C/N0 in dB-Hz."""
    if cn0 is None:
        return 0.0
    return NOISE * math.sqrt(2 * 10 ** (cn0 / 10.0) * 1e-3)


def clip_acc(value):
    return max(-ACC_MAX - 1, min(ACC_MAX, int(round(value))))


def power(i, q):
    return min(PWR_MAX, (i * i + q * q) >> 16)


# PROFILES
# Windows of 20 reports; a window is low below three times the noise floor.
BASE_PROF = LockProf(nw_m=20, nw_k=5, cn0_bias=120, pli_th=160, out_w=20,
                     out_n=3, nf_k=6, out_th=48 * 20, hold_max=8, bs_min=8,
                     bs_gap=4, slip_th=9000, sp_w=20, sp_n=10,
                     slew=0x0010_0000)

# Cross-correlation pairs: quick C/N0 estimates, a stricter bit sync for the
# weak channels and a window low only below the noise floor.
XC_PROF = replace(BASE_PROF, nw_k=4, bs_min=10, bs_gap=6, out_th=16 * 20)


# SIGNALS
class BitSource:
    """Random data bits by index, shared between streams when needed."""

    def __init__(self, rng):
        self.rng = rng
        self.bits = {}

    def bit(self, index):
        if index not in self.bits:
            self.bits[index] = self.rng.choice((1, -1))
        return self.bits[index]


class SharedRun:
    """Bits equal to another source for the first ``run`` of every
    ``frame`` bits and independent otherwise (TLM and HOW words)."""

    def __init__(self, rng, other, run=60, frame=300):
        self.own = BitSource(rng)
        self.other = other
        self.run = run
        self.frame = frame

    def bit(self, index):
        if index % self.frame < self.run:
            return self.other.bit(index)
        return self.own.bit(index)


class Stream:
    """Reports of one channel, one per tick of the generator.

    At tick t the stream reports its epoch step ``k = t + lead``: epoch
    ``epoch0 + k`` with dump sample index ``idx0 + (k + 1) * EPOCH_SAMPLES``,
    so ``lead`` moves a stream ahead in processing order and ``idx0`` shifts
    its dumps by a fraction of an epoch. Data bit j covers the steps from
    ``bit_shift + j * bit_len``. A pilot's prompt sign follows the true
    secondary index against the replica index of the engine, which the
    sequencer corrects two epochs after a ``SEC_SET``.
    """

    def __init__(self, case, ch, tag, cn0=45.0, epoch0=None, idx0=0,
                 bit_len=20, bit_shift=0, bits=None, pilot=False,
                 sec_len=1, sec_code=0, sec_true=0, arm_sec=0, lead=0,
                 coh=20, taps=CENTRED, sign0=1):
        self.rng = case.rng
        self.ch = ch
        self.tag = tag
        self.cn0 = cn0
        self.epoch0 = self.rng.randrange(200, 40000) if epoch0 is None \
            else epoch0
        self.idx0 = idx0
        self.bit_len = bit_len
        self.bit_shift = bit_shift
        self.bits = bits if bits is not None else BitSource(self.rng)
        self.pilot = pilot
        self.sec_len = sec_len
        self.sec_code = sec_code
        self.sec_true = sec_true
        self.arm_sec = arm_sec
        self.sec_fix = 0
        self.sec_pending = None
        self.lead = lead
        self.coh = coh
        self.taps = tuple(taps)
        self.sign0 = sign0
        self.phase = self.rng.uniform(-0.2, 0.2)
        self.phase_jitter = 0.05
        self.mode = MODE_PLL
        self.first = True
        self.last_k = None
        self.noise_tap_scale = 1.0
        self.prompt_override = None
        self.pwr_override = None
        self.slip_next = 0

    def step(self, tick):
        return tick + self.lead

    def epoch_at(self, tick):
        return (self.epoch0 + self.step(tick)) & 0xFFFF

    def idx_at(self, tick):
        return self.idx0 + (self.step(tick) + 1) * EPOCH_SAMPLES

    def sign_at(self, k):
        if self.pilot:
            true_index = (self.arm_sec + k + self.sec_true) % self.sec_len
            replica = (self.arm_sec + k + self.sec_fix) % self.sec_len
            flip = (self.sec_code >> true_index & 1) ^ \
                (self.sec_code >> replica & 1)
            return -self.sign0 if flip else self.sign0
        return self.sign0 * self.bits.bit((k - self.bit_shift) //
                                          self.bit_len)

    def correct(self, index):
        """The engine takes secondary index ``index`` two epochs after the
        last report."""
        k = self.last_k + 2
        self.sec_pending = (k, (index - self.arm_sec - k) % self.sec_len)

    def report(self, tick, flags=0, mode=None, phase_err=None, closed=None):
        k = self.step(tick)
        self.last_k = k
        if self.sec_pending is not None and k >= self.sec_pending[0]:
            self.sec_fix = self.sec_pending[1]
            self.sec_pending = None
        amp = amplitude(self.cn0) * self.sign_at(k)
        phase = self.phase + self.rng.gauss(0.0, self.phase_jitter)
        accs = []
        for tap in range(NUM_TAPS):
            gain = self.taps[tap] if tap < TAP_N else 0.0
            sigma = NOISE if tap < TAP_N else NOISE * self.noise_tap_scale
            accs.append((clip_acc(amp * gain * math.cos(phase) +
                                  self.rng.gauss(0.0, sigma)),
                         clip_acc(amp * gain * math.sin(phase) +
                                  self.rng.gauss(0.0, sigma))))
        if self.prompt_override is not None:
            accs[TAP_P] = self.prompt_override
        pwr = [power(i, q) for i, q in accs]
        if self.pwr_override is not None:
            pwr = list(self.pwr_override)
        if self.slip_next and closed is None and phase_err is None:
            # Slips in the two reports after a SEC_SET change the register
            # array there, which bounds when the held edge may leave.
            closed, phase_err = 1, 30000
        self.slip_next = max(0, self.slip_next - 1)
        if closed is None:
            closed = int((k - self.bit_shift) % self.coh == self.coh - 1)
        if phase_err is None:
            phase_err = int(max(-32768, min(32767, round(
                self.rng.gauss(0.0, 600.0)))))
        if self.first:
            flags |= 1 << FLAG_FIRST
            self.first = False
        return Report(ch=self.ch, tag=self.tag, epoch=self.epoch_at(tick),
                      idx=self.idx_at(tick), flags=flags,
                      prompt=accs[TAP_P], pwr=pwr, closed=closed,
                      phase_err=phase_err if closed else 0,
                      freq_err=self.rng.randrange(-200, 200) if closed else 0,
                      code_err=self.rng.randrange(-500, 500) if closed else 0,
                      mode=self.mode if mode is None else mode)


# CASE
class Case:
    """Command list of one case, with the model run along for stimulus
    decisions (the pilot replica correction) and the quiet rules."""

    def __init__(self, name, rng):
        self.name = name
        self.rng = rng
        self.lines = ["case %s" % name, "option quiet %d" % QUIET]
        self.expects = []
        self.cycle = 0
        self.last_rep = -QUIET
        self.ch_last = {}
        self.model = LockMonitor()
        self.gap = (MIN_GAP, 300)
        self.rates = [0] * NUM_CHANNELS
        self.table_channels = set()
        self.streams = {}
        self.limit = 0

    # TIMING
    # ``cycle`` never runs ahead of the testbench, whose commands take at
    # least the cycles counted here.
    def option(self, name, value):
        self.lines.append("option %s %d" % (name, value))

    def wait(self, cycles):
        if cycles > 0:
            self.lines.append("wait %d" % cycles)
            self.cycle += cycles

    def quiet_ch(self, ch):
        self.wait(self.ch_last.get(ch, -QUIET) + QUIET + 1 - self.cycle)

    def quiet_all(self):
        self.wait(self.last_rep + QUIET + 1 - self.cycle)

    def _line(self, text):
        self.lines.append(text)
        self.cycle += 1

    # REPORTS
    def rep(self, report, gap=None):
        if gap is None:
            gap = self.rng.randint(*self.gap)
        gap = max(gap, MIN_GAP)
        self.cycle = max(self.cycle, self.last_rep + gap)
        self.lines.append("rep %d %x" % (gap, pack_report(report)))
        self.last_rep = self.cycle
        self.ch_last[report.ch] = self.cycle
        self.cycle += 1
        result = self.model.report(report)
        stream = self.streams.get(report.ch)
        if stream is not None and stream.tag == report.tag:
            for action in result.actions:
                if action.kind == ACT_SEC_SET:
                    stream.correct(action.arg)
                    stream.slip_next = 2
        return result

    def emit(self, stream, tick, **kwargs):
        gap = kwargs.pop("gap", None)
        return self.rep(stream.report(tick, **kwargs), gap)

    # SETTINGS
    def cfg(self, ch, cfg):
        self.quiet_ch(ch)
        self._line("cfg %d %x" % (ch, cfg.pack()))
        self.model.set_cfg(ch, cfg)

    def prof(self, index, prof):
        self.quiet_all()
        self._line("prof %d %x" % (index, prof.pack()))
        self.model.set_prof(index, prof)

    def xc(self, xc, clear=0):
        self.quiet_all()
        self._line("xc %x %x" % (xc.pack(), clear))
        self.model.set_xc(xc)
        self.model.xc_clear(clear)
        self.table_channels = {entry.ch for band in xc.entries
                               for entry in band if entry.valid}

    def snoop_cfg(self, ch, band=0, sec_len=1, code=0):
        self.quiet_ch(ch)
        self._line("scfg %d %d %d %x" % (ch, band, sec_len - 1, code))
        self.model.snoop_cfg(ch, band, sec_len - 1, code)

    def _rate_quiet(self, ch, rate):
        if rate != self.rates[ch] and ch in self.table_channels:
            self.quiet_all()
        elif rate != self.rates[ch]:
            self.quiet_ch(ch)
        self.rates[ch] = rate

    def snoop_arm(self, ch, rate, epoch, sec):
        self.quiet_ch(ch)
        self._rate_quiet(ch, rate)
        self._line("sarm %d %x %d %d" % (ch, rate & 0xFFFFFFFF, epoch, sec))
        self.model.snoop_arm(ch, rate, epoch, sec)

    def snoop_upd(self, ch, rate):
        self._rate_quiet(ch, rate)
        self._line("supd %d %x" % (ch, rate & 0xFFFFFFFF))
        self.model.snoop_upd(ch, rate)

    def mode(self, ch, entry):
        self.quiet_ch(ch)
        self._line("mode %d %x" % (ch, entry.pack()))
        self.model.set_mode(ch, entry)

    def loop(self, ch):
        self.quiet_ch(ch)
        self._line("loop %d" % ch)
        self.model.loop(ch)

    def limit_set(self, value):
        self._line("limit %d" % value)
        self.limit = value

    def stall(self, cycles):
        """A stall long enough to clear runs at a quiet point."""
        if self.limit and cycles >= self.limit - 4:
            assert cycles >= self.limit + 4, "stall too close to LOCK_STALL"
            self.quiet_all()
            self.model.stall_clear()
        self.lines.append("stall %d" % cycles)
        self.cycle += cycles + 1

    def stall_bg(self, cycles):
        assert self.limit == 0 or cycles <= self.limit - 4
        self._line("stall_bg %d" % cycles)

    def hold(self):
        self.quiet_all()
        self._line("hold")

    def release(self):
        self.quiet_all()
        self._line("release")

    def ready(self, percent):
        self._line("ready %d" % percent)

    def peek(self, ch):
        self.quiet_ch(ch)
        self.wait(8)
        self._line("peek %d" % ch)

    def start(self, stream, cfg, band=0, rate=0, mode_flags=None,
              mode_tag=None):
        """Configuration, arm, LOCK and mode array of a new start."""
        ch = stream.ch
        self.streams[ch] = stream
        self.snoop_cfg(ch, band, stream.sec_len, stream.sec_code)
        self.snoop_arm(ch, rate, stream.epoch_at(0), stream.arm_sec)
        self.cfg(ch, cfg)
        flags = (1 | MODE_PLL << 1) if mode_flags is None else mode_flags
        self.mode(ch, Entry(tag=stream.tag if mode_tag is None else mode_tag,
                            flags=flags))
        stream.first = True

    def comment(self, text):
        self.lines.append("# " + text)

    def expect(self, text):
        self.expects.append("expect " + text)

    def write(self, path):
        with open(path, "w") as out:
            out.write("\n".join(self.lines + self.expects) + "\n")


def run_ticks(case, streams, ticks, start=0, each=None):
    """Reports of every stream for ticks start .. start+ticks-1, in dump
    sample order within a tick. ``each(stream, tick)`` gives the keyword
    arguments of a report, or None to leave it out. Returns the next tick."""
    for tick in range(start, start + ticks):
        for stream in sorted(streams, key=lambda item: item.idx_at(tick)):
            kwargs = {} if each is None else each(stream, tick)
            if kwargs is not None:
                case.emit(stream, tick, **kwargs)
    return start + ticks


def code_bits(rng, length):
    """A secondary code none of whose shifts equals it or its inverse."""
    while True:
        code = rng.getrandbits(length)
        values = [(code >> i) & 1 for i in range(length)]
        if all(sum(values[i] == values[(i + shift) % length]
                   for i in range(length)) not in (0, length)
               for shift in range(1, length)):
            return code


def lowest_offset(code, length, true_shift):
    """Offset the search finds for a true phase shift: the lowest d whose
    shifted code equals the true one or its inverse."""
    values = [(code >> i) & 1 for i in range(length)]
    for offset in range(length):
        agree = sum(values[(i + offset) % length] ==
                    values[(i + true_shift) % length] for i in range(length))
        if agree in (0, length):
            return offset
    return None


def xc_settings(strong=(), **kwargs):
    table = [[XcEntry() for _ in range(8)] for _ in range(2)]
    for band, index, ch in strong:
        table[band][index] = XcEntry(valid=1, ch=ch)
    if kwargs.get("modulus"):
        kwargs.setdefault("inverse", (1 << 32) // kwargs["modulus"])
    return XcCfg(entries=tuple(tuple(row) for row in table), **kwargs)


def xc_pair(case, strong_ch, weak_ch, strong_cn0=46.0, weak_cn0=32.0,
            delay=0, idx_shift=0, lead=0, bits=None, weak_bits=None,
            rate_strong=0, rate_weak=0, band=0, weak_sign=1):
    """A strong channel and a weak one on the same bits (or ``weak_bits``).
    The weak bits end ``delay`` epochs and ``idx_shift`` samples after the
    strong ones; ``lead`` moves the strong stream ahead in processing."""
    rng = case.rng
    shift = rng.randrange(20)
    epoch0 = rng.randrange(1000, 30000)
    base_idx = rng.randrange(10 ** 9)
    source = bits if bits is not None else BitSource(rng)
    strong = Stream(case, strong_ch, tag=strong_ch, cn0=strong_cn0,
                    epoch0=epoch0, idx0=base_idx, bit_shift=shift,
                    bits=source, lead=lead)
    weak = Stream(case, weak_ch, tag=weak_ch, cn0=weak_cn0,
                  epoch0=epoch0 + 500, idx0=base_idx + idx_shift,
                  bit_shift=shift + delay,
                  bits=weak_bits if weak_bits is not None else source,
                  sign0=weak_sign)
    case.start(strong, LockCfg(bit_len=20), band=band, rate=rate_strong)
    case.start(weak, LockCfg(bit_len=20, xc_weak=1), band=band,
               rate=rate_weak)
    return strong, weak


# CASES
def case_reinit(rng):
    """Reinitialization by the first report and by a tag change mid-stream,
    reports of a channel never set up, and peeks of all of them."""
    case = Case("reinit", rng)
    case.prof(0, BASE_PROF)
    case.prof(1, replace(BASE_PROF, out_w=5, hold_max=2, out_n=2))
    streams = []
    for n, ch in enumerate((0, 1, 2, 59)):
        stream = Stream(case, ch, tag=10 + n, cn0=None if n == 2 else 45.0,
                        bit_shift=rng.randrange(20))
        case.start(stream, LockCfg(profile=n % 2, bit_len=20))
        streams.append(stream)
    case.peek(3)
    tick = run_ticks(case, streams, 700)
    case.expect("entry_tag 2 12")

    # New tags mid-stream, with and without the first flag, and a channel
    # that takes a tag it had before another.
    streams[0].tag = 44
    streams[1].tag = 45
    streams[1].first = False
    streams[3].tag = 10
    case.expect("entry_tag 0 44")
    case.expect("entry_tag 1 45")
    tick = run_ticks(case, streams, 200, tick)

    # A channel with no settings and no snoops.
    stray = Stream(case, 33, tag=7, cn0=40.0)
    case.streams[33] = stray
    run_ticks(case, streams + [stray], 100, tick)
    for ch in (0, 1, 2, 59, 33):
        case.peek(ch)
    case.expect("entry_tag 33 7")
    return case


def case_first(rng):
    """The first flag without a tag change restarts the hold-off and clears
    the window sums, the low-window count and the loss state."""
    case = Case("first", rng)
    case.prof(0, replace(BASE_PROF, out_w=8, out_n=2, hold_max=4,
                         out_th=48 * 8))
    streams = [Stream(case, ch, tag=20 + ch, cn0=44.0) for ch in (4, 5, 6)]
    for stream in streams:
        case.start(stream, LockCfg(bit_len=20))
    tick = run_ticks(case, streams, 100)

    # Channel 4 loses the signal and is lost, then restarts with first.
    streams[0].cn0 = None
    tick = run_ticks(case, streams, 60, tick)
    case.expect("count 4 LOSS 1 1")
    streams[0].cn0 = 44.0
    restart = tick

    def each(stream, t):
        if stream.ch in (4, 5) and t in (restart + 3, restart + 5):
            return {"flags": 1 << FLAG_FIRST}
        if stream.ch == 6 and t == restart + 50:
            return {"flags": 1 << FLAG_FIRST}
        return {}
    # Channel 6 has the very-early tap above the prompt when its first
    # report lands mid-window, so its hold-off waits for hold_max.
    tick = run_ticks(case, streams, 40, tick, each=each)
    streams[2].taps = EARLY_PEAK
    tick = run_ticks(case, streams, 80, tick, each=each)
    streams[2].taps = CENTRED
    run_ticks(case, streams, 60, tick)
    case.expect("flags 4 0x08 0x08")
    case.expect("flags 6 0x08 0x08")
    return case


def case_noise_floor(rng):
    """Noise floor from the first report with nf_k of 0, 1, 5 and 15, the
    count saturating at 255, steps in the noise tap, and windows tested
    close to the threshold."""
    case = Case("noise_floor", rng)
    # Low below 11 times the noise floor, the prompt-to-noise power ratio
    # at 40 dB-Hz, so windows fall on both sides.
    for index, nf_k in enumerate((0, 1, 5, 15)):
        case.prof(index, replace(BASE_PROF, out_w=4, out_n=15, hold_max=1,
                                 nf_k=nf_k, out_th=16 * 4 * 11))
    streams = []
    for n, ch in enumerate(range(8, 16)):
        stream = Stream(case, ch, tag=1 + n, cn0=40.0)
        case.start(stream, LockCfg(profile=n % 4))
        streams.append(stream)
    tick = run_ticks(case, streams, 300)
    for stream in streams[::2]:
        stream.noise_tap_scale = 1.6
    tick = run_ticks(case, streams, 200, tick)
    for stream in streams[1::2]:
        stream.noise_tap_scale = 0.5
    run_ticks(case, streams, 200, tick)
    # With nf_k of 5 the floor follows the step and every window is low.
    for stream in streams[2::4]:
        case.expect("action %d LOSS 1" % stream.ch)
    return case


def case_outage(rng):
    """Outage after the hold-off with zero signal, the hold-off ended by
    power and by hold_max (0, 1, 5 and 3), and out_n of 0, 1, 4 and 2."""
    case = Case("outage", rng)
    for index, (hold_max, out_n) in enumerate(((0, 0), (1, 1), (5, 4),
                                               (3, 2))):
        case.prof(index, replace(BASE_PROF, out_w=10, out_th=48 * 10,
                                 hold_max=hold_max, out_n=out_n))
    streams = []
    ch = 16
    for index in range(4):
        # One channel ends its hold-off by power, one whose very-early tap
        # stays above the prompt waits for hold_max.
        for taps in (CENTRED, EARLY_PEAK):
            stream = Stream(case, ch, tag=ch, cn0=43.0, taps=taps)
            case.start(stream, LockCfg(profile=index, bit_len=20))
            streams.append(stream)
            ch += 1
    # Fixed powers at the edges of the tests (profile 1: windows of 10, low
    # below three times the floor): a prompt of exactly three times the
    # noise is not low, one less is; a prompt equal to the very-early tap
    # does not end the hold-off (profile 2: hold_max 5).
    fixed = []
    for ch, powers, profile in ((24, (100, 100, 300, 100, 100, 100), 1),
                                (25, (100, 100, 299, 100, 100, 100), 1),
                                (26, (300, 100, 300, 100, 100, 50), 2)):
        stream = Stream(case, ch, tag=ch, cn0=None)
        stream.pwr_override = list(powers)
        case.start(stream, LockCfg(profile=profile, bit_len=20))
        fixed.append(stream)
    case.expect("no_action 24 LOSS")
    case.expect("count 25 LOSS 1 1")
    case.expect("flags 26 0x08 0x08")
    tick = run_ticks(case, streams + fixed, 200)
    case.comment("zero signal on every channel")
    for stream in streams:
        stream.cn0 = None
    tick = run_ticks(case, streams + fixed, 150, tick)
    for stream in streams:
        case.expect("count %d LOSS 1 1" % stream.ch)
    # Signal back: a lost channel stays lost until its hold-off restarts.
    for stream in streams:
        stream.cn0 = 43.0
        stream.taps = CENTRED
    run_ticks(case, streams + fixed, 100, tick)
    for stream in streams:
        case.expect("flags %d 0x08 0x00" % stream.ch)
    return case


def case_bitsync(rng):
    """Bit sync at a chosen edge with data bits every 20 epochs, skips and
    FLL-assisted reports that are no candidates, B = 1, B = 4 across the
    epoch wrap, and a histogram that reaches 63 without sync and is
    cleared."""
    case = Case("bitsync", rng)
    case.prof(0, replace(BASE_PROF, bs_min=10, bs_gap=6))
    case.prof(1, replace(BASE_PROF, bs_min=40, bs_gap=30))
    streams = []
    for n, ch in enumerate((20, 21, 22, 23)):
        stream = Stream(case, ch, tag=50 + n, cn0=rng.choice((38.0, 45.0)),
                        bit_shift=rng.randrange(20))
        case.start(stream, LockCfg(bit_len=20))
        streams.append(stream)
        case.expect("edge %d 20 %d" % (ch, (stream.epoch0 + stream.bit_shift)
                                       % 20))
    one = Stream(case, 24, tag=60, cn0=42.0, bit_len=1)
    one.mode = MODE_FLL
    case.start(one, LockCfg(bit_len=1))
    case.expect("edge 24 1 0")
    case.expect("cn0 24 0 0")
    four = Stream(case, 25, tag=61, cn0=45.0, bit_len=4,
                  epoch0=(1 << 16) - 150, bit_shift=1)
    case.start(four, LockCfg(bit_len=4))
    case.expect("edge 25 4 %d" % ((four.epoch0 + 1) % 4))
    # B = 20 across the wrap, where 2^16 is no multiple of B.
    wrapping = Stream(case, 27, tag=63, cn0=45.0, epoch0=(1 << 16) - 150,
                      bit_shift=7)
    case.start(wrapping, LockCfg(bit_len=20))
    case.expect("cn0 27 164 196")
    streams += [one, four, wrapping]

    def each(stream, tick):
        if stream is one and tick == 30:
            one.mode = MODE_PLL
        if stream.ch in (20, 21) and rng.random() < 0.03:
            return {"flags": 1 << rng.choice(SKIP_FLAGS)}
        if stream.ch == 22 and rng.random() < 0.05:
            return {"mode": MODE_FLL_PLL}
        return {}
    tick = run_ticks(case, streams, 1200, each=each)

    # Channel 26 has its edge in bin 3 or 13 in alternate stretches of ten
    # bits, so two bins grow together, the maximum reaches 63 without the
    # gap of 30 and the histogram is cleared. The edge then stays in bin 3.
    moving = Stream(case, 26, tag=62, cn0=48.0, bit_shift=3)
    moving.lead = -tick
    case.start(moving, LockCfg(bit_len=20, profile=1))
    case.expect("edge 26 20 %d" % ((moving.epoch0 + 3) % 20))
    # A LOOP command before sync sends nothing.
    case.loop(26)
    case.expect("edges 26 1 1")

    def alternate(stream, t):
        k = stream.step(t)
        stream.bit_shift = 13 if (k // 200) % 2 and k < 6000 else 3
        return {}
    run_ticks(case, [moving], 8400, tick, each=alternate)
    return case


def case_secsync(rng):
    """Pilots with secondary codes of 4, 20, 25 and 100, the replica index
    from the arm, a random true phase, d = 0, skips, a code whose shift by
    two is its inverse, and jumps that restart and stop the search."""
    case = Case("secsync", rng)
    case.prof(0, replace(BASE_PROF, nw_m=10, nw_k=4))
    plan = [(27, 4, 0b0111, None), (28, 20, None, None), (29, 25, None, 0),
            (30, 100, None, None), (31, 20, None, None),
            (32, 4, 0b0011, 2), (34, 25, None, None), (35, 100, None, 0),
            (36, 20, None, None)]
    streams = []
    for n, (ch, length, code, true_shift) in enumerate(plan):
        if code is None:
            code = code_bits(rng, length)
        if true_shift is None:
            true_shift = rng.randrange(1, length)
        arm_sec = rng.randrange(length)
        stream = Stream(case, ch, tag=70 + n, cn0=rng.choice((40.0, 46.0)),
                        pilot=True, sec_len=length, sec_code=code,
                        sec_true=true_shift, arm_sec=arm_sec,
                        sign0=rng.choice((1, -1)))
        case.start(stream, LockCfg(pilot=1))
        streams.append(stream)
        if ch == 36:
            case.expect("no_edge 36")
            continue
        # The corrected index of epoch e is (e + base) mod S, with the
        # offset the search must find.
        offset = lowest_offset(code, length, true_shift)
        base = (arm_sec + offset - stream.epoch0) % length
        case.expect("sec %d %d %d %d" % (ch, length, base, offset))
    jumper = streams[-1]

    def each(stream, tick):
        if stream.ch == 31 and rng.random() < 0.04:
            return {"flags": 1 << rng.choice(SKIP_FLAGS)}
        if stream is jumper:
            # Ten reports, a jump of six (the count restarts), fifteen
            # reports, then a jump of exactly S that stops the search.
            if 10 <= tick < 15 or 30 <= tick < 49:
                return None
        return {}
    tick = run_ticks(case, streams, 500, each=each)
    # A LOOP command to a channel without sync sends nothing.
    case.loop(36)
    run_ticks(case, streams, 100, tick, each=each)
    for stream in streams:
        case.peek(stream.ch)
    return case


def case_resend(rng):
    """LOOP commands to synced channels: data channels with B of 20, 1 and
    4 (the last across the epoch wrap) and pilots with codes of 4, 25 and
    100, twice for one channel, and once followed by a new tag."""
    case = Case("resend", rng)
    case.prof(0, replace(BASE_PROF, bs_min=10, bs_gap=6))
    streams = []
    for ch, bit_len, epoch0 in ((1, 20, None), (2, 1, None),
                                (3, 4, (1 << 16) - 900), (4, 20, None)):
        stream = Stream(case, ch, tag=ch, cn0=45.0, bit_len=bit_len,
                        bit_shift=rng.randrange(bit_len), epoch0=epoch0)
        case.start(stream, LockCfg(bit_len=bit_len))
        streams.append(stream)
        case.expect("edge %d %d %d" % (ch, bit_len, (stream.epoch0 +
                                                      stream.bit_shift) %
                                       bit_len))
    for ch, length in ((5, 4), (6, 25), (7, 100)):
        code = 0b0111 if length == 4 else code_bits(rng, length)
        shift = rng.randrange(1, length)
        arm_sec = rng.randrange(length)
        stream = Stream(case, ch, tag=ch, cn0=45.0, pilot=True,
                        sec_len=length, sec_code=code, sec_true=shift,
                        arm_sec=arm_sec)
        case.start(stream, LockCfg(pilot=1))
        streams.append(stream)
        base = (arm_sec + lowest_offset(code, length, shift) -
                stream.epoch0) % length
        case.expect("sec %d %d %d %d" % (ch, length, base, 1))
    tick = run_ticks(case, streams, 700)
    for ch in range(1, 8):
        case.loop(ch)
    tick = run_ticks(case, streams, 300, tick)
    case.loop(1)
    case.loop(4)
    streams[3].tag = 40
    tick = run_ticks(case, streams, 300, tick)
    for ch in (2, 3, 5, 6, 7):
        case.expect("edges %d 2 2" % ch)
    case.expect("edges 1 3 3")
    return case


def case_order(rng):
    """Two actions from one report in the order of the specification: a
    side peak and a cross-correlation, a loss and a side peak, and a loss
    and a secondary index."""
    case = Case("order", rng)
    case.prof(0, XC_PROF)
    case.prof(1, replace(XC_PROF, sp_w=1, sp_n=1))
    case.prof(2, replace(BASE_PROF, out_w=4, hold_max=1, out_n=1,
                         out_th=60000, sp_w=3, sp_n=1))
    case.prof(3, replace(BASE_PROF, out_w=2, hold_max=1, out_n=1,
                         out_th=60000))
    # The weak channel hits at every compared bit (windows of one bit) and
    # raises a side peak every third report.
    strong, weak = xc_pair(case, 40, 41, weak_cn0=40.0,
                           idx_shift=rng.randrange(1, 30000))
    weak.taps = EARLY_PEAK
    case.cfg(41, LockCfg(bit_len=20, xc_weak=1, boc=1, profile=1))
    case.xc(xc_settings(strong=((0, 0, 40),), length=1, hi=1, lo=0,
                        windows=1))
    case.expect("pair 41 SIDE_PEAK XCORR")
    # Outage windows of 4 and side-peak windows of 3 with their spacing
    # both end at report 8, which is the loss.
    both = Stream(case, 42, tag=42, cn0=None)
    both.pwr_override = [500, 100, 200, 100, 100, 400]
    case.start(both, LockCfg(boc=1, profile=2))
    case.expect("pair 42 LOSS SIDE_PEAK")
    # A pilot with a code of 4 finds its phase at report 4, which ends the
    # first outage window after the hold-off.
    pilot = Stream(case, 43, tag=43, cn0=50.0, pilot=True, sec_len=4,
                   sec_code=0b0111, sec_true=1)
    case.start(pilot, LockCfg(pilot=1, profile=3))
    case.expect("pair 43 LOSS SEC_SET")
    run_ticks(case, [strong, weak, both, pilot], 20 * 60)
    return case


def case_saturation(rng):
    """ANB saturates at 2^51 - 1 while AND does not: a full-scale pilot
    prompt with the quadrature a little smaller, 200 intervals of 20. The
    phase-lock flag then compares 256 AND = 3.16e15 with ANB = 2.25e15."""
    case = Case("saturation", rng)
    case.prof(0, replace(BASE_PROF, nw_m=20, nw_k=200, pli_th=1, out_th=0))
    stream = Stream(case, 7, tag=7, cn0=None, pilot=True, sec_len=2,
                    sec_code=0b10)
    stream.prompt_override = ((1 << 27) - 1, 524140 * 256)
    stream.pwr_override = [100] * NUM_TAPS
    case.start(stream, LockCfg(pilot=1))
    case.gap = (MIN_GAP, MIN_GAP)
    run_ticks(case, [stream], 20 * 200 + 30)
    case.expect("flags 7 0x10 0x10")
    case.expect("cn0 7 255 255")
    return case


def case_cn0(rng):
    """NWPR C/N0 from 30 to 50 dB-Hz for data and pilot channels, the
    A <= 0 and B' <= 0 corners, the phase-lock flag and slips."""
    case = Case("cn0", rng)
    case.prof(0, replace(BASE_PROF, nw_k=10, out_th=16 * 20, slip_th=8000))
    case.prof(1, replace(BASE_PROF, nw_m=20, nw_k=8, pli_th=200,
                         out_th=16 * 20))
    case.prof(2, replace(BASE_PROF, nw_m=4, nw_k=1, pli_th=0, cn0_bias=0,
                         out_th=0))
    streams = []
    ch = 37
    for cn0 in (30.0, 35.0, 40.0, 45.0, 50.0):
        stream = Stream(case, ch, tag=ch, cn0=cn0,
                        bit_shift=rng.randrange(20))
        case.start(stream, LockCfg(bit_len=20))
        streams.append(stream)
        case.expect("cn0 %d %d %d" % (ch, 4 * cn0 - 8, 4 * cn0 + 8))
        ch += 1
    for cn0 in (35.0, 45.0):
        stream = Stream(case, ch, tag=ch, cn0=cn0, pilot=True, sec_len=20,
                        sec_code=code_bits(rng, 20),
                        sec_true=rng.randrange(20), arm_sec=rng.randrange(20))
        case.start(stream, LockCfg(pilot=1, profile=1))
        streams.append(stream)
        case.expect("cn0 %d %d %d" % (ch, 4 * cn0 - 8, 4 * cn0 + 8))
        ch += 1
    # Phase off by 60 degrees: the phase-lock flag stays clear.
    tilted = Stream(case, ch, tag=ch, cn0=48.0)
    tilted.phase = math.pi / 3
    tilted.phase_jitter = 0.0
    case.start(tilted, LockCfg(bit_len=20))
    case.expect("flags %d 0x10 0x00" % ch)
    case.expect("flags %d 0x20 0x20" % ch)
    streams.append(tilted)
    ch += 1
    # Pilots with no noise and a code of two: a negative prompt gives
    # B' <= 0 and C/N0 255, a zero prompt A <= 0 and C/N0 0.
    for prompt, pwr, cn0 in (((-1000, 0), 15, 255), ((0, 0), 5, 0)):
        corner = Stream(case, ch, tag=ch, cn0=None, pilot=True, sec_len=2,
                        sec_code=0b10)
        corner.prompt_override = prompt
        corner.pwr_override = [pwr] * NUM_TAPS
        case.start(corner, LockCfg(pilot=1, profile=2))
        case.expect("cn0 %d %d %d" % (ch, cn0, cn0))
        streams.append(corner)
        ch += 1
    slipping = streams[3]

    def each(stream, tick):
        if stream is slipping and tick > 300 and tick % 20 == 19:
            return {"closed": 1, "phase_err": rng.choice(
                (8000, 8001, -8001, -32768, 32767, 100))}
        if stream is slipping and tick > 300 and tick % 20 == 9:
            return {"closed": 1, "phase_err": 20000, "mode": MODE_FLL_PLL}
        return {}
    run_ticks(case, streams, 1600, each=each)
    return case


def case_sidepeak(rng):
    """BOC side peaks in both directions, a tie (retard), windows that do
    not reach sp_n, skipped reports and sp_w and sp_n of 0."""
    case = Case("sidepeak", rng)
    case.prof(0, replace(BASE_PROF, sp_w=10, sp_n=6))
    case.prof(1, replace(BASE_PROF, sp_w=0, sp_n=0))
    streams = []
    plan = ((44, EARLY_PEAK, 0, DIR_ADVANCE),
            (45, LATE_PEAK, 0, DIR_RETARD),
            (46, CENTRED, 0, None),
            (47, (1.05, 0.8, 1.0, 0.8, 0.3), 1, DIR_ADVANCE),
            (48, (0.3, 0.8, 1.0, 0.8, 1.05), 1, DIR_RETARD))
    for ch, taps, profile, direction in plan:
        stream = Stream(case, ch, tag=ch, cn0=45.0, taps=taps)
        case.start(stream, LockCfg(boc=1, bit_len=20, profile=profile))
        streams.append(stream)
        if direction is None:
            case.expect("no_action %d SIDE_PEAK" % ch)
        else:
            case.expect("side %d %d" % (ch, direction))
    # Equal very-early and very-late powers above the prompt: retard.
    tie = Stream(case, 49, tag=49, cn0=None)
    tie.pwr_override = [500, 100, 400, 100, 500, 300]
    case.start(tie, LockCfg(boc=1, profile=0))
    case.expect("side 49 %d" % DIR_RETARD)
    streams.append(tie)
    # Side-peak test off.
    plain = Stream(case, 50, tag=50, cn0=45.0, taps=EARLY_PEAK)
    case.start(plain, LockCfg(boc=0))
    case.expect("no_action 50 SIDE_PEAK")
    streams.append(plain)

    def each(stream, tick):
        if rng.random() < 0.05:
            return {"flags": 1 << rng.choice(SKIP_FLAGS)}
        return {}
    run_ticks(case, streams, 200, each=each)
    return case


def case_xcorr_same(rng):
    """A weak channel on the strong channel's bits is found after the
    default 24 windows of 32 bits, and only once."""
    case = Case("xcorr_same", rng)
    case.prof(0, XC_PROF)
    case.gap = (MIN_GAP, 90)
    strong, weak = xc_pair(case, 1, 2, idx_shift=rng.randrange(1, 20000))
    case.xc(xc_settings(gap=40, strong=((0, 3, 1),)))
    run_ticks(case, [strong, weak], 20 * 860)
    case.expect("xcorr 2 1 %d %d" % (weak.epoch0 + 20 * 768,
                                     weak.epoch0 + 20 * 850))
    case.expect("count 2 XCORR 1 1")
    return case


def case_xcorr_genuine(rng):
    """A genuine weak channel at the strong channel's Doppler whose bits
    share a 60-bit run every 300 bits and are otherwise independent is
    never taken for a cross-correlation over 1,500 bits."""
    case = Case("xcorr_genuine", rng)
    case.prof(0, XC_PROF)
    case.gap = (MIN_GAP, MIN_GAP)
    source = BitSource(rng)
    strong, weak = xc_pair(case, 3, 4, strong_cn0=48.0, weak_cn0=30.0,
                           idx_shift=rng.randrange(1, 30000), bits=source,
                           weak_bits=SharedRun(rng, source))
    case.xc(xc_settings(strong=((0, 0, 3),)))
    run_ticks(case, [strong, weak], 20 * 1560)
    case.expect("no_action 4 XCORR")
    case.expect("reports 4 %d" % (20 * 1560))
    return case


def case_xcorr_offset(rng):
    """Weak bits ending after the strong ones by fractions of an epoch and
    of a bit or before them, and a strong stream ahead in processing order,
    are found as long as the strong bit is among the three newest when the
    weak bit is compared; a weak bit more than half a bit after, or a strong
    stream too far ahead, is not."""
    case = Case("xcorr_offset", rng)
    case.prof(0, XC_PROF)
    case.gap = (MIN_GAP, 120)
    # strong, weak, delay in epochs, delay in samples, strong lead, found.
    # The weak bit is compared one bit late, so the strong bit it copies
    # is bit 1 of the history with no lead, bit 2 with a lead of 30 epochs
    # and bit 3 (none) with 50.
    plan = ((5, 6, 0, 1, 0, True), (7, 8, 0, 25000, 0, True),
            (9, 10, 3, 0, 0, True), (11, 12, 9, 40000, 0, True),
            (13, 14, 10, 30700, 0, False), (15, 16, 0, 2000, 30, True),
            (17, 18, 0, 3000, 50, False), (19, 21, 0, -20000, 0, True))
    # L5 pairs: weak bits exactly half a bit after (not found) and one
    # sample less (found), and inverted weak bits.
    plan += ((22, 23, 10, 0, 0, False), (24, 25, 9, 61379, 0, True),
             (26, 27, 0, 7000, 0, True))
    streams = []
    entries = []
    for index, (s_ch, w_ch, delay, shift, lead, found) in enumerate(plan):
        band = int(index >= 8)
        strong, weak = xc_pair(case, s_ch, w_ch, delay=delay, idx_shift=shift,
                               lead=lead, band=band,
                               weak_sign=-1 if s_ch == 26 else 1)
        streams += [strong, weak]
        entries.append((band, index % 8, s_ch))
        if found:
            case.expect("xcorr %d %d 0 65535" % (w_ch, s_ch))
        else:
            case.expect("no_action %d XCORR" % w_ch)
    case.xc(xc_settings(strong=entries, length=16, hi=14, lo=2, windows=4))
    run_ticks(case, streams, 20 * 120)
    return case


def case_xcorr_lead(rng):
    """Weak bits that end a fraction of an epoch before the matching strong
    bits, with reports in dump order: the false lock of DR-08, found because
    the weak bit is compared one bit late."""
    case = Case("xcorr_lead", rng)
    case.prof(0, XC_PROF)
    case.gap = (MIN_GAP, 120)
    streams = []
    entries = []
    for index, (s_ch, w_ch, shift) in enumerate(((5, 6, -1), (7, 8, -20000),
                                                 (9, 10, -61000))):
        strong, weak = xc_pair(case, s_ch, w_ch, idx_shift=shift)
        streams += [strong, weak]
        entries.append((0, index, s_ch))
        case.expect("xcorr %d %d 0 65535" % (w_ch, s_ch))
    case.xc(xc_settings(strong=entries, length=16, hi=14, lo=2, windows=4))
    run_ticks(case, streams, 20 * 120)
    return case


def case_xcorr_doppler(rng):
    """Doppler test modulo 1 kHz at and beyond the tolerance, the C/N0 gap,
    the L5 table, a strong stream 30 epochs ahead, and table writes that
    restart a history and move an entry."""
    case = Case("xcorr_doppler", rng)
    case.prof(0, XC_PROF)
    case.gap = (MIN_GAP, 100)
    modulus = rate_of_hz(1000.0)
    tolerance = rate_of_hz(5.0)
    settings = dict(length=8, hi=7, lo=1, windows=4, gap=40, tol=tolerance,
                    modulus=modulus)
    base = rate_of_hz(rng.uniform(-4000, 4000))
    # strong, weak, weak rate offset, weak C/N0, band, strong lead
    plan = ((22, 23, 0, 32.0, 0, 0),
            (24, 25, modulus, 32.0, 0, 0),
            (26, 27, -2 * modulus + tolerance, 32.0, 0, 0),
            (28, 29, modulus // 2, 32.0, 0, 0),
            (30, 31, modulus + tolerance + 1, 32.0, 0, 0),
            (32, 33, 0, 41.0, 0, 0),
            (34, 35, -3 * modulus - tolerance, 32.0, 1, 0),
            (36, 37, 0, 32.0, 1, 30))
    streams = []
    entries = []
    for index, (s_ch, w_ch, offset, weak_cn0, band, lead) in enumerate(plan):
        strong, weak = xc_pair(case, s_ch, w_ch, strong_cn0=46.0,
                               weak_cn0=weak_cn0,
                               idx_shift=rng.randrange(1, 30000),
                               rate_strong=base, rate_weak=base + offset,
                               band=band, lead=lead)
        streams += [strong, weak]
        entries.append((band, index if band == 0 else index - 5, s_ch))
        distance = abs(offset) % modulus
        distance = min(distance, modulus - distance)
        if distance <= tolerance and weak_cn0 + 10 <= 46.0:
            case.expect("xcorr %d %d 0 65535" % (w_ch, s_ch))
        else:
            case.expect("no_action %d XCORR" % w_ch)
    case.xc(xc_settings(strong=entries, **settings), clear=0xFFFF)
    tick = run_ticks(case, streams, 20 * 40)
    # Restart the history of channel 36 (L5 entry 2, its stream 30 epochs
    # ahead, so the next weak bits find strong bit 2 missing) and move
    # channel 22 to entry 7.
    moved = [entry for entry in entries if entry[2] != 22] + [(0, 7, 22)]
    case.xc(xc_settings(strong=moved, **settings),
            clear=(1 << (8 + 2)) | (1 << 7))
    # Some bit ends of strong channel 22 fall in FLL-assisted mode for 20
    # bits, so its bits there are not valid.
    plain = {stream.ch: stream for stream in streams}

    moved_at = tick

    def each(stream, tick):
        if stream.ch == 22 and tick < moved_at + 20 * 20 and \
                (stream.step(tick) - stream.bit_shift) % 20 == 19 and \
                rng.random() < 0.3:
            return {"mode": MODE_FLL_PLL}
        return {}
    tick = run_ticks(case, streams, 20 * 60, tick, each=each)
    # New tags for strong channel 24 and weak channel 27: the history of
    # 24 restarts at its first bit under the new tag, and 27 starts with
    # no pair counts.
    for ch, tag in ((24, 124), (27, 127)):
        plain[ch].tag = tag
        plain[ch].first = True
    run_ticks(case, streams, 20 * 80, tick, each=each)
    return case


def case_xcorr_wrap(rng):
    """Carrier rates across the 32-bit wrap without a modulus, at and one
    beyond the tolerance, and a modulus with an inverse one too small."""
    case = Case("xcorr_wrap", rng)
    case.prof(0, XC_PROF)
    case.gap = (MIN_GAP, 100)
    top = (1 << 31) - 100
    bottom = -(1 << 31) + 50
    # strong, weak, strong rate, weak rate, tolerance, modulus, inverse
    # The fourth pair has inverted weak bits, which must qualify with an
    # XC_LO of 0.
    plan = ((38, 39, top, bottom, 150, 0, 0, True),
            (40, 41, top, bottom, 149, 0, 0, False),
            (42, 43, 1000, 1000 + 3 * 69973 + 30, 40, 69973,
             (1 << 32) // 69973 - 1, True),
            (44, 45, 500, 500, 0, 0, 0, True))
    tick = 0
    for index, (s_ch, w_ch, rate_s, rate_w, tol, modulus, inverse,
                found) in enumerate(plan):
        inverted = s_ch == 44
        strong, weak = xc_pair(case, s_ch, w_ch, rate_strong=rate_s,
                               rate_weak=rate_w,
                               idx_shift=rng.randrange(1, 30000),
                               weak_sign=-1 if inverted else 1)
        for stream in (strong, weak):
            stream.lead = -tick
        case.xc(xc_settings(strong=((0, index, s_ch),), length=8,
                            hi=8 if inverted else 7, lo=0 if inverted else 1,
                            windows=3, tol=tol, modulus=modulus,
                            inverse=inverse))
        if found:
            case.expect("xcorr %d %d 0 65535" % (w_ch, s_ch))
        else:
            case.expect("no_action %d XCORR" % w_ch)
        tick = run_ticks(case, [strong, weak], 20 * 60, tick)

    # A strong channel that takes a new tag: its history restarts at its
    # first bit under the new tag. With XC_GAP 0 and a weak channel that
    # never has a C/N0 estimate, the pair is eligible as soon as the strong
    # channel has bits again, so the weak bit compared next finds bit 1
    # missing.
    case.prof(1, replace(XC_PROF, nw_k=255))
    strong, weak = xc_pair(case, 46, 47, rate_strong=700, rate_weak=700,
                           idx_shift=rng.randrange(1, 30000))
    for stream in (strong, weak):
        stream.lead = -tick
    case.cfg(47, LockCfg(bit_len=20, xc_weak=1, profile=1))
    case.xc(xc_settings(strong=((0, 4, 46),), length=8, hi=7, lo=1,
                        windows=6))
    tick = run_ticks(case, [strong, weak], 20 * 50, tick)
    strong.tag = 146
    strong.first = True
    tick = run_ticks(case, [strong, weak], 20 * 90, tick)
    case.expect("xcorr 47 46 0 65535")

    # The same with bits of one epoch (XC_BIT 61,380). The first bit after
    # the new tag is then valid, so old bits kept in the history would be
    # compared.
    strong, weak = xc_pair(case, 48, 49, rate_strong=900, rate_weak=900,
                           idx_shift=rng.randrange(1, 30000))
    for stream in (strong, weak):
        stream.lead = -tick
        stream.bit_len = 1
        stream.bit_shift = 0
    case.cfg(48, LockCfg(bit_len=1))
    case.cfg(49, LockCfg(bit_len=1, xc_weak=1, profile=1))
    case.xc(xc_settings(strong=((0, 5, 48),), length=8, hi=7, lo=1,
                        windows=3, bit_samples=EPOCH_SAMPLES))
    tick = run_ticks(case, [strong, weak], 150, tick)
    strong.tag = 148
    strong.first = True
    run_ticks(case, [strong, weak], 150, tick)
    case.expect("count 49 XCORR 4 12")
    return case


def case_stall(rng):
    """Stall clears with the loss map, stalls shorter than LOCK_STALL in the
    background and alone, a limit of 0, and reports after the clear."""
    case = Case("stall", rng)
    case.prof(0, replace(BASE_PROF, nw_k=2, out_w=10, hold_max=3))
    case.prof(1, replace(BASE_PROF, nw_k=2, out_w=10, hold_max=200))
    streams = []
    for n, ch in enumerate(range(50, 56)):
        stream = Stream(case, ch, tag=90 + n, cn0=45.0,
                        taps=EARLY_PEAK if ch == 55 else CENTRED)
        case.start(stream, LockCfg(bit_len=20, profile=int(ch == 55)))
        streams.append(stream)
    case.limit_set(500)
    tick = run_ticks(case, streams, 300)
    case.stall_bg(300)
    tick = run_ticks(case, streams, 20, tick)
    case.stall(450)
    tick = run_ticks(case, streams, 20, tick)
    # Channels 50 to 54 have code lock, 55 is still held off.
    case.stall(800)
    case.expect("stall_loss 1 %x" % (0x1F << 50))
    for ch in range(50, 56):
        case.peek(ch)
    tick = run_ticks(case, streams, 200, tick)
    for ch in range(51, 55):
        case.expect("flags %d 0x08 0x00" % ch)
    # A clear with no channel in code lock, then a limit of 0.
    case.stall(600)
    case.limit_set(0)
    case.stall(3000)
    tick = run_ticks(case, streams, 100, tick)
    streams[0].tag = 99
    run_ticks(case, streams, 200, tick)
    case.expect("count_stall_loss 1")
    case.expect("flags 50 0x08 0x08")
    return case


def case_rep_overflow(rng):
    """Reports 80 cycles apart from pilots that search a code of 128 with
    one offset per cycle: the report queue fills and drops are counted."""
    case = Case("rep_overflow", rng)
    case.prof(0, replace(BASE_PROF, out_th=0))
    streams = []
    for n, ch in enumerate(range(0, 60, 6)):
        stream = Stream(case, ch, tag=n + 1, cn0=None, pilot=True,
                        sec_len=128, sec_code=rng.getrandbits(128) | 1,
                        arm_sec=rng.randrange(128))
        case.start(stream, LockCfg(pilot=1))
        streams.append(stream)
    case.gap = (MIN_GAP, MIN_GAP)
    run_ticks(case, streams, 260)
    case.expect("report_drops 1")
    for ch in (0, 6):
        case.peek(ch)
    return case


def case_act_overflow(rng):
    """Twelve side-peak actions while the sequencer takes none: eight are
    queued, four dropped and counted, then random backpressure."""
    case = Case("act_overflow", rng)
    case.prof(0, replace(BASE_PROF, sp_w=1, sp_n=1, out_th=0))
    streams = []
    for ch in range(10, 22):
        stream = Stream(case, ch, tag=ch, cn0=45.0)
        stream.pwr_override = [2000, 100, 1000, 100, 100, 374]
        case.start(stream, LockCfg(boc=1))
        streams.append(stream)
    case.ready(50)
    tick = run_ticks(case, streams, 10)
    # Five epochs later every channel is past the spacing of its last
    # side peak, so each of the twelve reports raises one.
    case.hold()
    case.gap = (300, 400)
    run_ticks(case, streams, 1, tick + 5)
    case.release()
    case.expect("drops 4 4")
    case.gap = (MIN_GAP, 200)
    case.ready(20)
    run_ticks(case, streams, 30, tick + 6)
    return case


def case_settings(rng):
    """LOCK changes between reports: another profile, the side-peak test on
    and off, the recovery fields, and a new bit length with a restart."""
    case = Case("settings", rng)
    case.prof(0, BASE_PROF)
    case.prof(1, replace(BASE_PROF, cn0_bias=140, pli_th=250, slip_th=0))
    case.prof(2, replace(BASE_PROF, sp_n=1, cn0_bias=100))
    case.prof(3, replace(BASE_PROF, out_th=60000))
    streams = []
    for ch in (56, 57, 58):
        stream = Stream(case, ch, tag=ch, cn0=45.0,
                        taps=(1.1, 0.9, 1.0, 0.6, 0.2))
        case.start(stream, LockCfg(bit_len=20))
        streams.append(stream)
    tick = run_ticks(case, streams, 400)
    case.cfg(56, LockCfg(bit_len=20, profile=1, rec_en=1, tmpl=1,
                         partner_valid=1, partner=3, epoch_ratio=5,
                         code_ofs=-12345))
    case.cfg(57, LockCfg(bit_len=20, profile=2, boc=1))
    case.cfg(58, LockCfg(bit_len=20, profile=3))
    tick = run_ticks(case, streams, 400, tick)
    case.expect("action 58 LOSS 1")
    case.expect("action 57 SIDE_PEAK %d" % DIR_ADVANCE)
    case.cfg(57, LockCfg(bit_len=20, profile=2, boc=0))
    case.cfg(56, LockCfg(bit_len=10, profile=0))
    streams[0].tag = 66
    streams[0].bit_len = 10
    run_ticks(case, streams, 400, tick)
    for stream in streams:
        case.peek(stream.ch)
    return case


def random_prof(rng):
    return LockProf(nw_m=rng.randrange(0, 21), nw_k=rng.randrange(0, 6),
                    cn0_bias=rng.randrange(90, 140),
                    pli_th=rng.randrange(256), out_w=rng.randrange(0, 21),
                    out_n=rng.randrange(0, 5), nf_k=rng.randrange(16),
                    out_th=rng.randrange(0, 48 * 25),
                    hold_max=rng.randrange(0, 10),
                    bs_min=rng.randrange(1, 12), bs_gap=rng.randrange(0, 6),
                    slip_th=rng.randrange(0, 20000),
                    sp_w=rng.randrange(0, 20), sp_n=rng.randrange(0, 12),
                    slew=rng.getrandbits(32))


def rewrite_prof(rng, prof):
    """A profile rewrite for channels that use it: thresholds only, so no
    window, count or interval length changes under a running channel."""
    return replace(prof, cn0_bias=rng.randrange(90, 140),
                   pli_th=rng.randrange(256), nf_k=rng.randrange(16),
                   out_th=rng.randrange(0, 48 * 25),
                   slip_th=rng.randrange(0, 20000),
                   sp_n=rng.randrange(0, 12), slew=rng.getrandbits(32))


def case_random(rng):
    """Everything at random: channels that start, pause, change settings and
    restart, flags, lost epochs, outages, FLL stretches, slips, BOC, pilots,
    shared bits for the cross-correlation test, profile and table writes,
    short stalls during reports, stall clears, holds and peeks."""
    case = Case("random", rng)
    profiles = [XC_PROF] + [random_prof(rng) for _ in range(3)]
    for index, prof in enumerate(profiles):
        case.prof(index, prof)
    case.option("peek_rate", 4)
    case.ready(rng.choice((30, 60, 90)))
    case.limit_set(rng.choice((0, 300, 1000)))
    channels = rng.sample(range(NUM_CHANNELS), rng.randrange(8, 16))
    streams = {}
    tags = {}
    # Streams on the shared bits have them at the same times and Doppler,
    # like a cross-correlation of one satellite.
    source = BitSource(rng)
    shared_edge = rng.randrange(20)
    shared_idx = rng.randrange(10 ** 6)
    shared_rate = rate_of_hz(rng.uniform(-5000, 5000))
    clock = [0]

    def new_stream(ch):
        tags[ch] = (tags.get(ch, rng.randrange(256)) + 1) & 0xFF
        pilot = rng.random() < 0.25
        shared = not pilot and rng.random() < 0.4
        bit_len = 20 if shared else rng.choice((1, 2, 4, 5, 10, 20, 20))
        length = rng.choice((4, 20, 25, 100)) if pilot else 1
        start = clock[0]
        stream = Stream(case, ch, tag=tags[ch],
                        cn0=rng.choice((None, 30.0, 38.0, 44.0, 50.0)),
                        bit_len=bit_len,
                        bit_shift=shared_edge - start if shared else
                        rng.randrange(bit_len),
                        bits=source if shared else None,
                        pilot=pilot, sec_len=length,
                        sec_code=code_bits(rng, length) if pilot else 0,
                        sec_true=rng.randrange(length),
                        arm_sec=rng.randrange(length),
                        epoch0=rng.randrange(200, 50000),
                        idx0=shared_idx + start * EPOCH_SAMPLES +
                        rng.randrange(30000) if shared else
                        rng.randrange(10 ** 6),
                        lead=-start,
                        taps=rng.choice((CENTRED, CENTRED, CENTRED,
                                         EARLY_PEAK, LATE_PEAK)))
        if shared:
            rate = shared_rate
        else:
            rate = rate_of_hz(rng.choice((0.0, 1000.0, -250.0,
                                          rng.uniform(-5000, 5000))))
        cfg = LockCfg(rec_en=rng.randrange(2), boc=int(rng.random() < 0.3),
                      xc_weak=int(not pilot and rng.random() < 0.5),
                      pilot=int(pilot), profile=rng.randrange(4),
                      tmpl=rng.randrange(2), bit_len=0 if pilot else bit_len,
                      partner_valid=rng.randrange(2),
                      partner=rng.randrange(60), epoch_ratio=rng.randrange(8),
                      code_ofs=rng.randrange(-1000, 1000))
        case.start(stream, cfg, band=0 if shared else rng.randrange(2),
                   rate=rate, mode_flags=rng.randrange(8),
                   mode_tag=stream.tag if rng.random() < 0.8 else
                   rng.randrange(256))
        streams[ch] = stream

    for ch in channels:
        new_stream(ch)
    # A strong and a weak channel on the shared bits that run throughout.
    pair = rng.sample([ch for ch in range(NUM_CHANNELS)
                       if ch not in channels], 2)
    case.comment("strong %d and weak %d on shared bits" % tuple(pair))
    for ch, cn0, weak in ((pair[0], 50.0, 0), (pair[1], 30.0, 1)):
        streams[ch] = Stream(case, ch, tag=rng.randrange(256), cn0=cn0,
                             bit_shift=shared_edge, bits=source,
                             idx0=shared_idx + rng.randrange(15000) +
                             15000 * weak)
        case.start(streams[ch], LockCfg(xc_weak=weak, bit_len=20),
                   rate=shared_rate)
    modulus = rng.choice((0, rate_of_hz(1000.0)))
    xc = xc_settings(length=rng.choice((4, 8)), hi=rng.choice((3, 7)),
                     lo=rng.choice((0, 1)), windows=rng.randrange(1, 4),
                     gap=rng.randrange(0, 20), tol=rate_of_hz(20.0),
                     modulus=modulus,
                     strong=[(0 if streams[ch].bits is source else
                              rng.randrange(2), index, ch)
                             for index, ch in
                             enumerate(rng.sample(channels, 4) +
                                       [pair[0]])])
    case.xc(xc, clear=0xFFFF)
    paused = set()

    def each(stream, tick):
        if stream.ch in paused:
            return None
        roll = rng.random()
        if stream.ch in pair:
            # Rare skips, so that most of the pair's bits are valid.
            roll = 0.04 + roll * 0.96 if roll > 0.005 else roll
        if roll < 0.01:
            return None
        if roll < 0.04:
            return {"flags": 1 << rng.choice(SKIP_FLAGS + (FLAG_BLANK,))}
        if roll < 0.045:
            return {"flags": 1 << FLAG_FIRST}
        if roll < 0.05:
            return {"closed": 1, "phase_err": rng.randrange(-32768, 32768)}
        return {}

    for _ in range(rng.randrange(6, 10)):
        for _ in range(rng.randrange(100, 400)):
            if rng.random() < 0.01:
                case.stall_bg(rng.randrange(1, 200))
            for ch in channels:
                stream = streams[ch]
                if rng.random() < 0.002:
                    stream.mode = rng.choice((MODE_FLL, MODE_FLL_PLL,
                                              MODE_PLL, MODE_PLL))
                if rng.random() < 0.002:
                    stream.cn0 = rng.choice((None, 30.0, 44.0))
            case.gap = (MIN_GAP, MIN_GAP) if rng.random() < 0.1 else \
                (MIN_GAP, 400)
            run_ticks(case, [streams[ch] for ch in channels + pair], 1,
                      clock[0], each=each)
            clock[0] += 1
            if rng.random() < 0.01 and not paused:
                paused.add(rng.choice(channels))
            for ch in sorted(paused):
                if case.cycle - case.ch_last.get(ch, -QUIET) <= QUIET:
                    continue
                paused.discard(ch)
                if rng.random() < 0.5:
                    new_stream(ch)
                else:
                    stream = streams[ch]
                    stream.cn0 = rng.choice((30.0, 44.0, None))
                    case.loop(ch)
                    case.mode(ch, Entry(tag=stream.tag,
                                        flags=rng.randrange(8)))
                    case.snoop_upd(ch, case.rates[ch] +
                                   rng.randrange(-100, 100))
                case.peek(ch)
        # A global quiet point.
        choice = rng.random()
        if choice < 0.25:
            index = rng.randrange(4)
            profiles[index] = rewrite_prof(rng, profiles[index])
            if index == 0:
                profiles[0] = replace(profiles[0], out_th=XC_PROF.out_th)
            case.prof(index, profiles[index])
        elif choice < 0.45:
            case.xc(xc, clear=rng.getrandbits(16))
        elif choice < 0.65 and case.limit:
            case.stall(case.limit + rng.randrange(10, 400))
        elif choice < 0.8:
            case.hold()
            run_ticks(case, [streams[ch] for ch in channels + pair], 3,
                      clock[0], each=each)
            clock[0] += 3
            case.release()
        else:
            case.peek(rng.choice(channels))
    return case


CASES = dict(reinit=case_reinit, first=case_first,
             noise_floor=case_noise_floor, outage=case_outage,
             bitsync=case_bitsync, secsync=case_secsync, cn0=case_cn0,
             sidepeak=case_sidepeak, xcorr_same=case_xcorr_same,
             xcorr_genuine=case_xcorr_genuine, xcorr_offset=case_xcorr_offset,
             xcorr_lead=case_xcorr_lead, xcorr_doppler=case_xcorr_doppler,
             xcorr_wrap=case_xcorr_wrap, stall=case_stall, resend=case_resend,
             order=case_order, saturation=case_saturation,
             rep_overflow=case_rep_overflow, act_overflow=case_act_overflow,
             settings=case_settings, random=case_random)


def main():
    if len(sys.argv) != 4 or sys.argv[1] not in CASES:
        sys.exit("usage: lock_cases.py {%s} SEED OUT_FILE" % "|".join(CASES))
    rng = random.Random("%s-%s" % (sys.argv[1], sys.argv[2]))
    CASES[sys.argv[1]](rng).write(sys.argv[3])


if __name__ == "__main__":
    main()
