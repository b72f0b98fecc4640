"""Bit-exact model of the L1/E1 acquisition engine.

Written from the specification (Acquisition engine, the acquisition record,
Code and taps, Carrier wipe-off and accumulation). Import it with
``dv/model`` on ``sys.path``; the FFT comes from ``sgn_fft``.

Settings:

* ``AcqCfg``, ``AcqCode``, ``AcqJob``, ``AcqReq`` hold the fields of
  ``acq_cfg_t``, ``acq_code_t``, ``acq_job_t`` and ``acq_req_t``;
  ``pack_acq_cfg``, ``pack_acq_job``, ``pack_acq_req`` turn them into the
  packed integers a testbench drives, and ``clamp_job`` applies the clamps of
  a push (K to 1 .. 65,536 / N, the bin count to 1 .. 64).

Data path, one call per step:

* ``resample(words, cfg)``: ``words`` holds numpy arrays ``idx``, ``i``,
  ``q``, ``gap`` and optionally ``lost`` (the gap is time-lost), one entry
  per conditioned L1 word in arrival order (the first entry is the first
  word after reset or after ``ENABLE`` was set). Returns ``Samples``: ``i``,
  ``q``, the tag ``idx`` and ``rho``, ``word`` (position of the word that
  ended the sample) and ``run`` (number of the resampler run, counted from
  0), plus ``restart_word``, ``restart_sample`` and ``restart_lost`` (word
  position of every restart, the position of the first sample after it and
  whether it was time-lost).
* ``ring_window(samples, n_last, rho_last, length, breaks=())``: position
  and data ``(d_i, d_q)`` of the ``length`` samples ending at the sample
  tagged ``(n_last, rho_last)``. Raises ``WindowError`` if no sample has that
  tag, if the run is shorter than the window, or if a position in
  ``breaks`` (a sample that starts a new capture, such as the first one
  recorded after the ring resumed) falls inside it.
* ``search(d, job, cfg, code_ram=None)``: ``d`` is ``(d_i, d_q)`` of length
  K x N. Returns a dict with ``surfaces`` (nbins x N, accumulated powers
  indexed by lag), ``freq`` and ``wipe`` per bin, ``bins`` (per bin:
  ``peak``, ``lag``, ``second``, ``noise_sum``, ``noise_cnt``), the window
  ``ws`` and ``wl``, ``best`` (bin index) and ``detected``. A memory code
  reads ``code_ram`` (a list or dict of 64-bit words).
* ``arm(result, job, cfg, aid_l1, n_last, rho_last)``: ``Arm`` with
  ``target``, ``period``, ``carr_rate``, ``code_rate`` and the Doppler ``f``.
* ``record_words(job, result, arm_value, flags, cap_num, job_time, n_last,
  rho_last)``: the eight 64-bit words of the acquisition record with
  sequence number 0. ``flags`` is the header flag byte (``FLAG_*`` bits).
* ``arm_command(job, arm_value)``: the ``seq_cmd_t`` fields of the arm as a
  dict.
* ``record_fields(words)``, ``unpack_seq_cmd``, ``unpack_status`` and
  ``unpack_cfg`` decode what a design presents.

Job rules:

* ``AcqControl`` replays the queue, the narrow requests and the ring rules
  over timed events: ``set_enable``, ``set_tag``, ``push``, ``request``,
  ``clear`` and ``job_end`` (the cycle a running job presents its record),
  with the sample arrivals and restarts it is built with. Call
  ``advance(cycle)`` after the events of a cycle so that a free engine takes
  the next job. It predicts which job runs, its flags, the range in which
  its window may end and its capture number, and keeps the queue count,
  request map, ``u``, counters and ``errors`` for comparison.
"""

from dataclasses import dataclass, field
import math

import numpy as np

from sgn_code import LfsrCfg, lfsr_code, mem_code
from sgn_fft import bitrev_array, fft_r22

MASK32 = (1 << 32) - 1
MASK40 = (1 << 40) - 1
MASK64 = (1 << 64) - 1

RING_DEPTH = 65536
CAP_NUM_MOD = 1 << 16
JOB_QUEUE_DEPTH = 8
NUM_CHANNELS = 60
NBINS_MAX = 64
ACC_MAX = (1 << 24) - 1
FFT_MAX = 32767
SMP_MAX = 7
CODE_AMP = 127
RS_RATE_RESET = 0x11155667
RS_PERIOD_RESET = 0x0EFC4000
RS_SHIFT_RESET = 5
AID_L1_RESET = 0x02A8E4C
JOB_TIME_MAX = MASK32

REC_ACQ = 0x04
REC_UNITS = 2
NO_CHANNEL = 0xFF
CMD_ARM = 2

FLAG_DETECTED = 1 << 0
FLAG_ARMED = 1 << 1
FLAG_REUSE_REQ = 1 << 2
FLAG_REUSED = 1 << 3
FLAG_NARROW = 1 << 4
FLAG_STALE = 1 << 5
FLAG_WAITED = 1 << 6
FLAG_TIME_LOST = 1 << 7
FLAG_NAMES = ("DETECTED", "ARMED", "REUSE_REQ", "REUSED", "NARROW", "STALE",
              "WAITED", "TIME_LOST")

COS_TABLE = np.array([round(7 * math.cos(2 * math.pi * (2 * p + 1) / 32))
                      for p in range(16)], dtype=np.int64)
SIN_TABLE = np.array([round(7 * math.sin(2 * math.pi * (2 * p + 1) / 32))
                      for p in range(16)], dtype=np.int64)


def signed32(value):
    value &= MASK32
    return value - (1 << 32) if value >> 31 else value


def flag_text(flags):
    return "+".join(name for bit, name in enumerate(FLAG_NAMES)
                    if (flags >> bit) & 1) or "-"


# SETTINGS
@dataclass
class AcqCfg:
    """``ACQ_CTRL`` and the resampler registers (``acq_cfg_t``)."""

    enable: int = 1
    rs_shift: int = RS_SHIFT_RESET
    if_rate: int = 0
    rs_rate: int = RS_RATE_RESET
    rs_period: int = RS_PERIOD_RESET


@dataclass
class AcqCode:
    """Replica code of a job (``acq_code_t``)."""

    src: int = 0
    boc: int = 0
    len_m1: int = 1022
    mem_base: int = 0
    lfsr1: LfsrCfg = field(default_factory=LfsrCfg)
    lfsr2: LfsrCfg = field(default_factory=LfsrCfg)
    rate: int = 0x3FF00000


@dataclass
class AcqJob:
    """One search as pushed (``acq_job_t``)."""

    id: int = 0
    narrow: int = 0
    reuse: int = 0
    size_16k: int = 0
    k: int = 1
    nbins: int = 1
    center: int = 0
    step: int = 0
    win_start: int = 0
    win_len: int = 0
    excl: int = 8
    prod_shift: int = 0
    pwr_shift: int = 0
    th_noise: int = 0
    th_second: int = 0
    arm_en: int = 0
    ch: int = 0
    tag: int = 0
    epoch: int = 0
    sec_idx: int = 0
    code_rate0: int = 0
    period0: int = 0
    per_aid: int = 0
    code: AcqCode = field(default_factory=AcqCode)

    @property
    def n(self):
        return 16384 if self.size_16k else 4096

    @property
    def length(self):
        return self.k * self.n


@dataclass
class AcqReq:
    """Narrow request of the sequencer (``acq_req_t``)."""

    ch: int
    tag: int
    job: AcqJob


def clamp_job(job):
    """The job as queued: K clamped to 1 .. 65,536 / N, bins to 1 .. 64."""
    out = AcqJob(**{name: getattr(job, name)
                    for name in job.__dataclass_fields__})
    out.k = min(max(job.k, 1), RING_DEPTH // job.n)
    out.nbins = min(max(job.nbins, 1), NBINS_MAX)
    return out


def _pack(fields):
    word = 0
    for value, width in fields:
        word = (word << width) | (int(value) & ((1 << width) - 1))
    return word


def _pack_lfsr(cfg):
    return _pack([(cfg.taps, 16), (cfg.init, 16), (cfg.stages_m1, 4),
                  (cfg.reload_en, 1), (cfg.reload_idx, 14)])


def pack_acq_cfg(cfg):
    """``acq_cfg_t`` (101 bits)."""
    return _pack([(cfg.enable, 1), (cfg.rs_shift, 4), (cfg.if_rate, 32),
                  (cfg.rs_rate, 32), (cfg.rs_period, 32)])


def pack_acq_code(code):
    """``acq_code_t`` (161 bits)."""
    return _pack([(code.src, 1), (code.boc, 1), (code.len_m1, 14),
                  (code.mem_base, 11), (_pack_lfsr(code.lfsr1), 51),
                  (_pack_lfsr(code.lfsr2), 51), (code.rate, 32)])


ACQ_JOB_BITS = 465
ACQ_REQ_BITS = 479


def pack_acq_job(job):
    """``acq_job_t`` (465 bits)."""
    return _pack([(job.id, 8), (job.narrow, 1), (job.reuse, 1),
                  (job.size_16k, 1), (job.k, 5), (job.nbins, 7),
                  (job.center, 32), (job.step, 32), (job.win_start, 14),
                  (job.win_len, 15), (job.excl, 5), (job.prod_shift, 4),
                  (job.pwr_shift, 5), (job.th_noise, 16), (job.th_second, 16),
                  (job.arm_en, 1), (job.ch, 6), (job.tag, 8), (job.epoch, 16),
                  (job.sec_idx, 7), (job.code_rate0, 32), (job.period0, 40),
                  (job.per_aid, 32), (pack_acq_code(job.code), 161)])


def pack_acq_req(req):
    """``acq_req_t`` (479 bits)."""
    return _pack([(req.ch, 6), (req.tag, 8),
                  (pack_acq_job(req.job), ACQ_JOB_BITS)])


# RESAMPLER
@dataclass
class Samples:
    """Resampled stream with tags."""

    i: np.ndarray
    q: np.ndarray
    idx: np.ndarray
    rho: np.ndarray
    word: np.ndarray
    run: np.ndarray
    restart_word: np.ndarray
    restart_sample: np.ndarray
    restart_lost: np.ndarray

    def __len__(self):
        return len(self.i)

    def find(self, n_last, rho_last):
        """Position of the sample tagged (n_last, rho_last), or None."""
        pos = int(np.searchsorted(self.idx, n_last))
        if pos < len(self.idx) and self.idx[pos] == n_last \
                and self.rho[pos] == rho_last:
            return pos
        return None


def requantize(value, shift):
    """``Q(v)`` of the resampler for shift 0 to 12."""
    value = np.asarray(value, dtype=np.int64)
    if shift:
        value = (value + (1 << (shift - 1))) >> shift
    return np.clip(value, -SMP_MAX, SMP_MAX)


def resample(words, cfg):
    """Resampled samples of a word stream (see the module notes)."""
    idx = np.asarray(words["idx"], dtype=np.int64)
    si = np.asarray(words["i"], dtype=np.int64)
    sq = np.asarray(words["q"], dtype=np.int64)
    lost = np.asarray(words.get("lost", np.zeros(len(idx))), dtype=bool)
    gap = np.asarray(words["gap"], dtype=bool) | lost
    count = len(idx)
    empty = np.zeros(0, dtype=np.int64)
    if count == 0 or not cfg.enable:
        return Samples(empty, empty, empty, empty, empty, empty, empty, empty,
                       np.zeros(0, dtype=bool))
    if not 1 <= cfg.rs_shift <= 12 and cfg.rs_shift != 0:
        raise ValueError("RS_SHIFT above 12")
    if cfg.rs_rate < (1 << 28):
        raise ValueError("ACQ_RS_RATE below 2^28")

    restart = gap.copy()
    restart[0] = True
    restart_word = np.flatnonzero(restart)
    run_of_word = np.cumsum(restart) - 1
    position = np.arange(count, dtype=np.int64)
    offset = position - restart_word[run_of_word]

    # Carrier mix at the phase before the add
    theta = (offset * (cfg.if_rate & MASK32)) & MASK32
    sector = theta >> 28
    mi = si * COS_TABLE[sector] + sq * SIN_TABLE[sector]
    mq = sq * COS_TABLE[sector] - si * SIN_TABLE[sector]

    # Resampling phase and sample ends
    rho_before = (offset * cfg.rs_rate) & MASK32
    rho_sum = rho_before + cfg.rs_rate
    ends = np.flatnonzero(rho_sum > MASK32)
    rho_after = rho_sum & MASK32

    # Sums from the word after the previous end, or from the restart word
    cum_i = np.concatenate([[0], np.cumsum(mi)])
    cum_q = np.concatenate([[0], np.cumsum(mq)])
    first = np.empty(len(ends), dtype=np.int64)
    if len(ends):
        first[0] = restart_word[run_of_word[ends[0]]]
        first[1:] = ends[:-1] + 1
        same_run = run_of_word[ends[1:]] == run_of_word[ends[:-1]]
        first[1:] = np.where(same_run, first[1:],
                             restart_word[run_of_word[ends[1:]]])
    sum_i = cum_i[ends + 1] - cum_i[first]
    sum_q = cum_q[ends + 1] - cum_q[first]
    if len(ends) and (ends - first).max() >= 16:
        raise AssertionError("a sample summed more than 16 words")

    run = run_of_word[ends]
    restart_sample = np.searchsorted(ends, restart_word)
    return Samples(i=requantize(sum_i, cfg.rs_shift),
                   q=requantize(sum_q, cfg.rs_shift), idx=idx[ends],
                   rho=rho_after[ends], word=ends, run=run,
                   restart_word=restart_word, restart_sample=restart_sample,
                   restart_lost=lost[restart_word])


class WindowError(Exception):
    """The requested window is not one unbroken capture."""


def ring_window(samples, n_last, rho_last, length, breaks=()):
    """Data of the job window ending at the tagged sample."""
    last = samples.find(n_last, rho_last)
    if last is None:
        raise WindowError("no resampled sample is tagged n=%d rho=0x%08x"
                          % (n_last, rho_last))
    first = last - length + 1
    if first < 0:
        raise WindowError("only %d samples precede the tag" % (last + 1))
    if samples.run[first] != samples.run[last]:
        raise WindowError("a resampler restart lies inside the window")
    for pos in breaks:
        if first < pos <= last:
            raise WindowError("the capture breaks at sample %d inside the "
                              "window %d..%d" % (pos, first, last))
    return first, (samples.i[first:last + 1], samples.q[first:last + 1])


# REPLICA
def code_chips(code, code_ram=None):
    """Chip bits 0 to len_m1 of the replica code."""
    length = code.len_m1 + 1
    if code.src:
        if code_ram is None:
            raise ValueError("a memory code needs the code RAM image")
        return mem_code(code_ram, code.mem_base, length)
    return lfsr_code(code.lfsr1, code.lfsr2, length)


def replica(code, n, code_ram=None):
    """The N replica samples (real part, the imaginary part is 0)."""
    chips = code_chips(code, code_ram).astype(np.int64)
    phase = (code.rate >> 1) + np.arange(n, dtype=np.int64) * code.rate
    chip = (phase >> 32) % (code.len_m1 + 1)
    frac = phase & MASK32
    value = CODE_AMP * (1 - 2 * chips[chip])
    if code.boc:
        value = np.where(frac >> 31, -value, value)
    return value


# SEARCH
def bin_freq(job, b):
    """Doppler of bin b, signed 32 bits."""
    return signed32(job.center + (b - job.nbins // 2) * job.step)


def bin_wipe(job, cfg, b):
    """Wipe-off rate of bin b, 2^-32 cycle per resampled sample."""
    return (bin_freq(job, b) * cfg.rs_period >> 24) & MASK32


def window_of(job):
    n = job.n
    ws = job.win_start % n
    wl = n - ws if job.win_len == 0 else min(job.win_len, n - ws)
    return ws, wl


def peak_search(surface, ws, wl, excl):
    """Peak, second peak and noise of one accumulated surface."""
    window = surface[ws:ws + wl]
    lag = int(np.argmax(window))
    peak = int(window[lag])
    lags = np.arange(ws, ws + wl)
    outside = np.abs(lags - (ws + lag)) > excl
    rest = window[outside]
    return {"peak": peak, "lag": ws + lag,
            "second": int(rest.max()) if len(rest) else 0,
            "noise_sum": int(rest.sum()), "noise_cnt": int(len(rest))}


def search(d, job, cfg, code_ram=None):
    """Correlation surfaces and result of a job on its data d."""
    n = job.n
    log2n = n.bit_length() - 1
    k_frames = job.k
    d_i = np.asarray(d[0], dtype=np.int64)
    d_q = np.asarray(d[1], dtype=np.int64)
    if len(d_i) != k_frames * n:
        raise ValueError("the data hold %d samples, the job needs %d"
                         % (len(d_i), k_frames * n))
    rev = bitrev_array(log2n)

    # Code spectrum
    code_re = replica(job.code, n, code_ram)
    s_re, s_im = fft_r22(code_re, np.zeros(n, dtype=np.int64))

    # Forward frames of every bin, wiped at psi = j * w_b
    j = np.arange(k_frames * n, dtype=np.int64)
    shift = job.prod_shift
    rounding = (1 << (shift - 1)) if shift else 0
    ws, wl = window_of(job)
    surfaces = np.zeros((job.nbins, n), dtype=np.int64)
    freq = []
    wipe = []
    bins = []
    for b in range(job.nbins):
        freq.append(bin_freq(job, b))
        wipe.append(bin_wipe(job, cfg, b))
        sector = ((j * wipe[-1]) & MASK32) >> 28
        x_re = d_i * COS_TABLE[sector] + d_q * SIN_TABLE[sector]
        x_im = d_q * COS_TABLE[sector] - d_i * SIN_TABLE[sector]
        x_re, x_im = fft_r22(x_re.reshape(k_frames, n),
                             x_im.reshape(k_frames, n))

        # Product with the code spectrum, then inverse in frequency order
        p_re = x_re * s_re + x_im * s_im
        p_im = x_im * s_re - x_re * s_im
        y_re = np.clip((p_re + rounding) >> shift, -FFT_MAX, FFT_MAX)
        y_im = np.clip((p_im + rounding) >> shift, -FFT_MAX, FFT_MAX)
        z_re, z_im = fft_r22(y_re[:, rev], -y_im[:, rev])

        # Power by lag, accumulated with saturation
        power = np.minimum((z_re * z_re + z_im * z_im) >> job.pwr_shift,
                           ACC_MAX)
        acc = np.zeros(n, dtype=np.int64)
        for frame in range(k_frames):
            acc[rev] = np.minimum(acc[rev] + power[frame], ACC_MAX) \
                if frame else power[frame]
        surfaces[b] = acc
        bins.append(peak_search(acc, ws, wl, job.excl))

    best = 0
    for b in range(1, job.nbins):
        if bins[b]["peak"] > bins[best]["peak"]:
            best = b
    top = bins[best]
    detected = top["noise_sum"] > 0 and \
        (top["peak"] * top["noise_cnt"] * 16
         > job.th_noise * top["noise_sum"]) and \
        (top["peak"] * 256 > job.th_second * top["second"])
    return {"surfaces": surfaces, "freq": freq, "wipe": wipe, "bins": bins,
            "ws": ws, "wl": wl, "best": best, "detected": bool(detected)}


# ARM AND RECORD
@dataclass
class Arm:
    """Arm values of a result."""

    target: int
    period: int
    carr_rate: int
    code_rate: int
    f: int


def arm(result, job, cfg, aid_l1, n_last, rho_last):
    """Target, period and rates from the best bin of a result."""
    best = result["bins"][result["best"]]
    f = result["freq"][result["best"]]
    lag = best["lag"]
    target = (((n_last + 1) << 16) - ((rho_last * cfg.rs_period) >> 40)
              - (((job.length - lag) * cfg.rs_period) >> 8)) & MASK64
    period = (job.period0 - ((f * job.per_aid) >> 32)) & MASK40
    carr_rate = (cfg.if_rate + f) & MASK32
    code_rate = (job.code_rate0 + ((f * aid_l1) >> 32)) & MASK32
    return Arm(target=target, period=period, carr_rate=carr_rate,
               code_rate=code_rate, f=f)


def arm_command(job, arm_value):
    """Fields of the ``seq_cmd_t`` ARM sent for a job."""
    return {"op": CMD_ARM, "ch": job.ch, "tag": job.tag,
            "target": arm_value.target, "period": arm_value.period,
            "epoch": job.epoch, "sec_idx": job.sec_idx,
            "carr_rate": arm_value.carr_rate,
            "code_rate": arm_value.code_rate, "code_ofs": 0}


def _unpack(value, fields):
    out = {}
    for name, width in reversed(fields):
        out[name] = value & ((1 << width) - 1)
        value >>= width
    return out


SEQ_CMD_FIELDS = (("op", 3), ("ch", 6), ("tag", 8), ("target", 64),
                  ("period", 40), ("epoch", 16), ("sec_idx", 7),
                  ("carr_rate", 32), ("code_rate", 32), ("code_ofs", 32),
                  ("ofs_seq", 1), ("ofs_epoch", 16), ("ofs_rate", 32),
                  ("ofs_sec_set", 1), ("ofs_sec_idx", 7))
STATUS_FIELDS = (("queued", 4), ("busy", 1), ("frozen", 1), ("cap_num", 16),
                 ("unbroken", 17), ("push_drop", 32), ("jobs_done", 32),
                 ("req_map", 60))
RECORD_FIELDS = (
    # word, low bit, width, name
    (0, 0, 8, "type"), (0, 8, 8, "units"), (0, 16, 8, "ch"),
    (0, 24, 8, "tag"), (0, 32, 16, "seq"), (0, 48, 8, "id"),
    (0, 56, 8, "flags"), (1, 0, 24, "peak"), (1, 24, 24, "second"),
    (1, 48, 16, "cap_num"), (2, 0, 38, "noise_sum"), (2, 38, 16, "noise_cnt"),
    (2, 54, 6, "bin"), (2, 60, 1, "n16k"), (3, 0, 14, "lag"), (3, 16, 5, "k"),
    (3, 32, 32, "job_time"), (4, 0, 48, "n_last"), (5, 0, 32, "rho_last"),
    (5, 32, 32, "f"), (6, 0, 64, "target"), (7, 0, 40, "period"))


CFG_FIELDS = (("enable", 1), ("rs_shift", 4), ("if_rate", 32),
              ("rs_rate", 32), ("rs_period", 32))


def unpack_cfg(value):
    """Fields of an ``acq_cfg_t`` (101 bits)."""
    return _unpack(value, CFG_FIELDS)


def unpack_seq_cmd(value):
    """Fields of a ``seq_cmd_t`` (297 bits)."""
    return _unpack(value, SEQ_CMD_FIELDS)


def unpack_status(value):
    """Fields of an ``acq_status_t`` (163 bits)."""
    return _unpack(value, STATUS_FIELDS)


def record_fields(words):
    """Named fields of the eight record words."""
    return {name: (words[word] >> low) & ((1 << width) - 1)
            for word, low, width, name in RECORD_FIELDS}


def record_words(job, result, arm_value, flags, cap_num, job_time, n_last,
                 rho_last):
    """The eight words of the acquisition record, sequence number 0."""
    best = result["bins"][result["best"]]
    ch, tag = (job.ch, job.tag) if job.arm_en else (NO_CHANNEL, 0)
    info = (job.id & 0xFF) | ((flags & 0xFF) << 8)
    header = REC_ACQ | (REC_UNITS << 8) | (ch << 16) | ((tag & 0xFF) << 24) \
        | (info << 48)
    return [
        header,
        best["peak"] | (best["second"] << 24) | ((cap_num & 0xFFFF) << 48),
        best["noise_sum"] | (best["noise_cnt"] << 38)
        | (result["best"] << 54) | (job.size_16k << 60),
        best["lag"] | (job.k << 16) | (min(job_time, JOB_TIME_MAX) << 32),
        n_last & ((1 << 48) - 1),
        (rho_last & MASK32) | ((arm_value.f & MASK32) << 32),
        arm_value.target,
        arm_value.period,
    ]


# JOB RULES
@dataclass
class JobRun:
    """One job as the controller takes it."""

    job: AcqJob
    source: str  # "push" or "narrow"
    accept: int  # cycle of the push or of the request
    take: int = -1
    flags: int = 0
    dropped: bool = False
    window_end: int = -1  # sample position of d_(L-1)
    window_end_lo: int = -1  # accepted range of the freeze point
    window_end_hi: int = -1
    cap_num: int = -1
    start: int = -1  # cycle the data were held
    end: int = -1
    time_lost: bool = False  # a time-lost gap came after the freeze


class AcqControl:
    """Queue, narrow requests and ring rules over timed events.

    ``sample_cycle`` gives, per resampled sample, the earliest cycle it can
    reach the ring, and ``latency`` how many cycles later it may arrive.
    ``restart_cycle`` does the same for every entry of
    ``samples.restart_sample``. Events are applied in cycle order with
    ``set_enable``, ``set_tag``, ``push``, ``request``, ``clear`` and
    ``job_end`` (the cycle the design presents the record of the running
    job, since the model does not time the pipeline). ``advance(cycle)``
    applies the samples and restarts up to that cycle, lets a waiting job
    freeze the ring and lets a free engine take the next job.

    Requested channels are taken in round-robin order after the channel
    taken last (channel 0 first after reset). When requests and host jobs
    both wait, the source not taken last goes first, a request first after
    reset. A dropped request counts as taken.

    ``resume_cycles`` are the cycles at which the design resumed recording.
    A resume that the rules call for is placed at the observed one, if one
    lies between ``RESUME_EARLY`` cycles before and ``RESUME_LATE`` after the
    model's cycle; otherwise it is placed at the model's cycle and an entry
    goes to ``errors``.
    """

    RESUME_EARLY = 256
    RESUME_LATE = 16

    def __init__(self, samples, sample_cycle, restart_cycle, latency,
                 resume_cycles=()):
        self.samples = samples
        self.sample_cycle = np.asarray(sample_cycle, dtype=np.int64)
        self.restart_cycle = [int(value) for value in restart_cycle]
        self.latency = latency
        self.queue = []
        self.requests = {}
        self.tags = {}
        self.push_drop = 0
        self.jobs_done = 0
        self.recording = True
        self.enabled = False
        self.cap_num = 0
        self.u = 0
        self.run_first = 0  # first sample of the capture being recorded
        self.run_first_hi = 0
        self.arrived = -1  # newest sample that reached the ring
        self.next_restart = 0
        self.frozen_end = -1
        self.current = None
        self.last_channel = NUM_CHANNELS - 1
        self.request_turn = True
        self.runs = []
        self.dropped = []
        self.breaks = []  # first sample of every capture
        self.resume_cycles = sorted(int(value) for value in resume_cycles)
        self.resume_used = [False] * len(self.resume_cycles)
        self.errors = []

    # Ring
    def _apply_samples(self, cycle):
        """Apply the restarts and samples that reach the ring by cycle."""
        while True:
            following = self.arrived + 1
            sample_at = None
            if following < len(self.sample_cycle):
                sample_at = int(self.sample_cycle[following])
            if self.next_restart < len(self.restart_cycle):
                restart_at = self.restart_cycle[self.next_restart]
                restart_pos = int(
                    self.samples.restart_sample[self.next_restart])
                if restart_at <= cycle and restart_pos <= following:
                    self._restart(restart_pos, bool(
                        self.samples.restart_lost[self.next_restart]))
                    self.next_restart += 1
                    continue
            if sample_at is None or sample_at > cycle:
                return
            self.arrived = following
            if not self.recording or not self.enabled:
                continue
            self.u = min(self.u + 1, RING_DEPTH)
            waiting = self.current
            if waiting is not None and waiting.start < 0 and \
                    self.u >= waiting.job.length:
                self._freeze(waiting, sample_at, waited=True)

    def _restart(self, first, lost):
        if self.recording:
            self._new_capture(first)
        elif lost:
            # The frozen samples lose their time: no later job uses them.
            self.u = 0
            if self.current is not None and self.current.start >= 0:
                self.current.time_lost = True

    def _new_capture(self, first, first_hi=None):
        self.cap_num = (self.cap_num + 1) % CAP_NUM_MOD
        self.u = 0
        self.run_first = first
        self.run_first_hi = first if first_hi is None else first_hi
        self.breaks.append(first)

    def _freeze(self, run, cycle, waited):
        self.recording = False
        run.start = cycle
        run.window_end = self.arrived
        if waited:
            run.flags |= FLAG_WAITED
            length = run.job.length
            run.window_end_lo = self.run_first + length - 1
            run.window_end_hi = self.run_first_hi + length
        else:
            # The freeze may fall a few cycles after the take.
            run.window_end_lo = self._arrived_by(cycle - self.latency)
            run.window_end_hi = self._arrived_by(cycle + 2 * self.latency)
        run.cap_num = self.cap_num
        self.frozen_end = run.window_end

    def _arrived_by(self, cycle):
        return int(np.searchsorted(self.sample_cycle, cycle,
                                   side="right")) - 1

    def resync_window(self, run, window_end):
        """Follow the design's freeze point once it lies in the tolerance.

        Samples after the model's freeze point that the design still wrote
        count towards u, and samples the design left out are taken off.
        """
        self.u = min(max(self.u + window_end - run.window_end, 0),
                     RING_DEPTH)
        run.window_end = window_end
        self.frozen_end = window_end
        self.arrived = max(self.arrived, window_end)

    def _resume(self, cycle):
        """Resume recording, at the design's resume cycle if one is near.

        A sample that reaches the ring within ``latency`` cycles of the
        resume may fall either side of it, so the first sample of the new
        capture is known only to lie in a range. ``u`` counts from the
        middle of it.
        """
        at = cycle
        for pos, observed in enumerate(self.resume_cycles):
            if not self.resume_used[pos] and \
                    cycle - self.RESUME_EARLY <= observed <= \
                    cycle + self.RESUME_LATE:
                self.resume_used[pos] = True
                at = observed
                break
        else:
            self.errors.append("the ring should resume at cycle %d, the "
                               "design shows no resume near it" % cycle)
        self.recording = True
        first_lo = self._arrived_by(at - self.latency - 1) + 1
        first_hi = self._arrived_by(at) + 1
        first_mid = self._arrived_by(at - self.latency // 2) + 1
        self._new_capture(first_lo, first_hi)
        self.u = max(self.arrived - first_mid + 1, 0)
        self.arrived = max(self.arrived, first_lo - 1)

    # Events
    def advance(self, cycle):
        """Apply the ring up to cycle and let a free engine take a job.

        Call it after the events of a cycle, so that a request and a push
        of the same cycle both wait before the choice.
        """
        self._apply_samples(cycle)
        self._choose(cycle)

    def push(self, cycle, job):
        """A host push; returns False if the queue was full."""
        self._apply_samples(cycle)
        if len(self.queue) >= JOB_QUEUE_DEPTH:
            self.push_drop += 1
            return False
        queued = clamp_job(job)
        queued.narrow = 0
        if queued.arm_en:
            queued.tag = self.tags.get(queued.ch, 0)
        self.queue.append(JobRun(job=queued, source="push", accept=cycle))
        return True

    def request(self, cycle, req):
        self._apply_samples(cycle)
        job = clamp_job(req.job)
        job.narrow = 1
        job.ch = req.ch
        job.tag = req.tag
        self.requests[req.ch] = (req, JobRun(job=job, source="narrow",
                                             accept=cycle))

    def clear(self, cycle, ch):
        self._apply_samples(cycle)
        self.requests.pop(ch, None)

    def set_enable(self, cycle, enable):
        """``ACQ_CTRL.ENABLE``; the ring records nothing while it is clear,
        and the first word after it is set restarts the resampler (that
        word must be a restart of ``samples``)."""
        self._apply_samples(cycle)
        self.enabled = bool(enable)
        if not enable:
            self.u = 0

    def set_tag(self, cycle, ch, tag):
        self._apply_samples(cycle)
        self.tags[ch] = tag

    def job_end(self, cycle):
        """The running job presents its record at cycle."""
        self._apply_samples(cycle)
        run = self.current
        if run is None or run.start < 0:
            raise RuntimeError("a record appeared while no job ran")
        run.end = cycle
        self.jobs_done += 1
        self.current = None
        if not self.queue and not self.requests:
            self._resume(cycle)
        return run

    def force_start(self, run, cycle, window_end):
        """Follow the design when it started a job the rules would not
        have started yet, so the later jobs can still be checked."""
        self.recording = False
        run.start = cycle
        run.window_end = window_end
        run.cap_num = self.cap_num
        self.frozen_end = window_end

    def result_flags(self, run, detected):
        """DETECTED, ARMED, STALE and TIME_LOST at the end of a job."""
        flags = run.flags
        if detected:
            flags |= FLAG_DETECTED
        if run.job.arm_en:
            if run.job.ch >= NUM_CHANNELS or \
                    self.tags.get(run.job.ch, 0) != run.job.tag:
                flags |= FLAG_STALE
            elif detected and run.time_lost:
                flags |= FLAG_TIME_LOST
            elif detected:
                flags |= FLAG_ARMED
        return flags

    def _next_request(self):
        """Channel of the next request in round-robin order."""
        return min(self.requests, key=lambda ch: (ch - self.last_channel - 1)
                   % NUM_CHANNELS)

    def _choose(self, cycle):
        while self.current is None and self.enabled:
            if self.requests and (self.request_turn or not self.queue):
                ch = self._next_request()
                req, run = self.requests.pop(ch)
                self.last_channel = ch
                self.request_turn = False
                run.take = cycle
                if self.tags.get(ch, 0) != req.tag:
                    run.dropped = True
                    self.dropped.append(run)
                    if not self.recording and not self.requests and \
                            not self.queue:
                        self._resume(cycle)
                    continue
                run.flags |= FLAG_NARROW
            elif self.queue:
                run = self.queue.pop(0)
                self.request_turn = True
                run.take = cycle
            else:
                return
            if run.job.reuse:
                run.flags |= FLAG_REUSE_REQ
            self.current = run
            self.runs.append(run)
            length = run.job.length
            if not self.recording:
                if run.job.reuse and self.u >= length:
                    run.flags |= FLAG_REUSED
                    run.start = cycle
                    run.window_end = self.frozen_end
                    run.window_end_lo = run.window_end_hi = self.frozen_end
                    run.cap_num = self.cap_num
                    return
                self._resume(cycle)
            if self.u >= length:
                self._freeze(run, cycle, waited=False)
            return

    def unused_resumes(self):
        """Resume cycles of the design that no rule called for."""
        return [value for value, used in zip(self.resume_cycles,
                                             self.resume_used) if not used]

    def queued(self):
        return len(self.queue)

    def busy(self):
        return self.current is not None

    def req_map(self):
        value = 0
        for ch in self.requests:
            value |= 1 << ch
        return value
