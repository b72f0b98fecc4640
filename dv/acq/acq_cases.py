"""Acquisition testbench cases: python3 acq_cases.py NAME SEED DIR."""

import sys

import numpy as np

import acq_stim as stim
from acq_stim import Case, Source, acq, amplitude, ca_code, hz_rate, mem_code

SAMPLE_WORDS = 15  # front-end words per resampled sample, rounded up
E1_LEN = 4092
CA_MEM_BASE = 300
E1_MEM_BASE = 100
E1_ABSENT_BASE = 600


def ca_source(prn, tau0, doppler, cn0, sigma):
    return Source(stim.ref.ca_code(prn), tau0, doppler,
                  amplitude(cn0, sigma))


def fill_words(samples, words_per_sample=SAMPLE_WORDS):
    """Words that give at least that many resampled samples."""
    return int(samples * words_per_sample) + 2000


def job(ident, n16k, k, nbins, code, center=0, step=0, **fields):
    value = acq.AcqJob(id=ident, size_16k=n16k, k=k, nbins=nbins,
                       center=center, step=step, code=code)
    value.excl = fields.pop("excl", 8)
    value.prod_shift = fields.pop("prod_shift", 4)
    value.pwr_shift = fields.pop("pwr_shift", 8)
    value.th_noise = fields.pop("th_noise", 6 * 16)
    value.th_second = fields.pop("th_second", 2 * 256)
    for name, setting in fields.items():
        setattr(value, name, setting)
    return value


def arm_fields(ch, epoch, sec_idx=0):
    """Arm settings of a C/A job at 61.38 MSa/s (period0 1 ms)."""
    period0 = 61380 << 16
    return {"arm_en": 1, "ch": ch, "epoch": epoch, "sec_idx": sec_idx,
            "code_rate0": hz_rate(stim.CHIP_RATE) & acq.MASK32,
            "period0": period0,
            "per_aid": (period0 << 32) // hz_rate(stim.CARRIER_L1)
            & acq.MASK32}


# SURFACES
def surface(seed):
    """Bit-exact surfaces for N = 4,096 with K = 1, 2, 10 and N = 16,384
    with K = 1, 2, on LFSR and memory codes, one of them BOC, resampled to
    8.184 MSa/s."""
    case = Case("surface", seed)
    rng = case.rng
    case.cfg.if_rate = hz_rate(1.25e6) & acq.MASK32
    case.if_hz = 1.25e6
    case.cfg.rs_shift = 4
    case.cfg.rs_rate = hz_rate(8.184e6)
    case.cfg.rs_period = round(2 ** 56 / case.cfg.rs_rate)
    per_sample = 2 ** 32 / case.cfg.rs_rate
    rate = stim.replica_rate(case.cfg.rs_rate)
    e1_chips = rng.integers(0, 2, E1_LEN)
    ca_mem_chips = rng.integers(0, 2, stim.ref.CA_LEN)
    case.set_mem_code(E1_MEM_BASE, e1_chips)
    case.set_mem_code(CA_MEM_BASE, ca_mem_chips)
    case.sources = [
        ca_source(3, 417.3, 1650.0, 48.0, case.sigma),
        Source(e1_chips, 1211.6, -730.0, amplitude(48.0, case.sigma),
               boc=True, phase=1.1),
        Source(ca_mem_chips, 77.9, 320.0, amplitude(46.0, case.sigma),
               phase=2.0),
    ]
    fill = fill_words(46000, per_sample)
    case.add_words(fill, idle_pct=3)
    case.add_words(1200000, idle_pct=3)
    case.tag(4, 17)
    case.cmd("ports", 70, 60, 0, 5)
    case.cmd("stream")
    case.cmd("waitw", fill)

    # One freeze, then two jobs that reuse it
    step = hz_rate(500.0)
    case.push(job(1, 0, 10, 3, ca_code(3, rate), center=hz_rate(1500.0),
                  step=step, prod_shift=5, pwr_shift=6,
                  **arm_fields(4, 321, 5)))
    case.tick(5000)
    case.push(job(2, 0, 1, 2, mem_code(E1_LEN, E1_MEM_BASE, 1, rate),
                  center=hz_rate(-750.0), step=hz_rate(250.0), prod_shift=6,
                  pwr_shift=4, excl=20, reuse=1))
    case.tick(1)
    case.push(job(3, 1, 2, 2, ca_code(3, rate), center=hz_rate(1625.0),
                  step=hz_rate(125.0), prod_shift=3, pwr_shift=9,
                  win_start=3000, win_len=9000, th_second=0, reuse=1,
                  **arm_fields(4, 9)))

    # Hold the code RAM port off while the memory code job begins
    case.cmd("waitrec", 1)
    case.cmd("ports", 0, 60, 0, 5)
    case.tick(2000)
    case.cmd("ports", 70, 60, 0, 5)
    case.cmd("waitrec", 3)

    # Fresh data after the ring resumed: 16,384 points on a memory code with
    # a window, then saturating products and powers on 4,096 points
    case.tick(300000)
    case.push(job(4, 1, 1, 3, mem_code(E1_LEN, E1_MEM_BASE, 1, rate),
                  center=hz_rate(-730.0), step=hz_rate(200.0), prod_shift=6,
                  pwr_shift=5, win_start=20000, win_len=0, excl=31))
    case.cmd("waitrec", 4)
    case.tick(3000)
    ca_mem = mem_code(stim.ref.CA_LEN, CA_MEM_BASE, 0, rate)
    case.push(job(5, 0, 2, 3, ca_mem,
                  center=hz_rate(300.0), step=hz_rate(400.0), prod_shift=0,
                  pwr_shift=4, excl=0, th_noise=0, th_second=0))
    case.cmd("waitrec", 5)
    case.tick(200)
    return case


# TARGET
def target(seed):
    """The C/A search of 21 bins, K = 10, N = 4,096 from the push, with the
    ring already holding 10 ms."""
    case = Case("target", seed)
    case.sources = [ca_source(7, 903.2, -2210.0, 45.0, case.sigma)]
    case.add_words(fill_words(40960) + 2000)
    case.add_words(200000)
    case.tag(11, 42)
    case.cmd("ports", 90, 80, 0, 3)
    case.cmd("stream")
    case.cmd("waitw", fill_words(40960) + 2000)
    case.target_job = 1
    case.push(job(1, 0, 10, 21, ca_code(7), step=hz_rate(500.0),
                  prod_shift=4, pwr_shift=6, **arm_fields(11, 77)))
    case.cmd("waitrec", 1)
    case.tick(200)
    return case


# JOBS
def jobs(seed):
    """Queue, narrow requests, ring rules and ENABLE."""
    case = Case("jobs", seed)
    case.if_hz = 3.1e6
    case.cfg.if_rate = hz_rate(case.if_hz) & acq.MASK32
    case.cfg.rs_shift = 4
    case.sources = [ca_source(3, 611.0, 900.0, 52.0, case.sigma),
                    ca_source(7, 88.4, -1300.0, 52.0, case.sigma)]
    case.add_words(2500000, idle_pct=5)
    ca3 = ca_code(3)
    ca7 = ca_code(7)
    absent = ca_code(10)
    step = hz_rate(500.0)

    def small(ident, code=ca3, center=hz_rate(1000.0), **fields):
        fields.setdefault("th_second", 384)
        return job(ident, 0, fields.pop("k", 1), fields.pop("nbins", 1), code,
                   center=center, step=step, **fields)

    def snap(label):
        case.tick(8)
        case.cmd("snap", label)

    for ch, tag in ((5, 3), (9, 7), (12, 1), (20, 2), (30, 0), (40, 6),
                    (41, 2), (45, 8), (50, 1)):
        case.tag(ch, tag)
    case.cmd("ports", 80, 50, 0, 4)
    case.cmd("stream")
    case.cmd("waitw", fill_words(20000))

    # A job and a reuse job queued behind it share one capture
    case.push(small(1, k=4, nbins=2, **arm_fields(5, 100)))
    case.tick(3000)
    case.push(small(2, k=2, reuse=1))

    # Behind them, a narrow request and a reuse job in one cycle: the
    # request takes fresh samples, and the reuse job then finds too few
    # frozen ones and takes fresh samples as well
    case.cmd("waitrec", 1)
    case.tick(3000)
    case.request(9, 7, small(3, code=ca7, center=hz_rate(-1500.0), k=2,
                             **arm_fields(9, 200)))
    case.push(small(4, k=4, reuse=1))
    snap("dr11_waiting")
    case.cmd("waitrec", 4)

    # Requests in round-robin order after channel 9, alternating with host
    # jobs: one replaced by a newer one, one cleared, one lost to a clear in
    # its own cycle
    case.tick(1000)
    case.push(small(5, k=2, reuse=1))
    case.tick(2000)
    case.request(30, 0, small(6, code=ca7))
    case.tick(1)
    case.request(45, 8, small(7, code=ca7, center=hz_rate(-1500.0),
                              reuse=1))
    case.tick(1)
    case.request(20, 2, small(8))
    snap("requests")
    case.tick(100)
    case.clear(20)
    case.request(30, 0, small(9, code=ca7, center=hz_rate(-1500.0),
                              reuse=1))
    case.tick(1)
    case.request(40, 6, small(10))
    case.clear(40)
    snap("cleared")
    case.push(small(11, k=0, nbins=0, reuse=1))
    case.tick(1)
    case.push(small(12, reuse=1, **arm_fields(5, 300)))

    # Retag the channel while its arming job runs
    case.cmd("waitrec", 8)
    case.tick(3000)
    case.tag(5, 4)
    case.cmd("waitrec", 9)

    # A stale request alone: dropped, and the ring resumes
    case.tick(500)
    case.push(small(13))
    case.tick(3000)
    case.request(12, 9, small(14))
    case.cmd("waitrec", 10)
    case.tick(200)
    snap("dropped")

    # An arming job that does not detect, retagged while it runs
    case.tick(1000)
    case.push(small(15, code=absent, **arm_fields(50, 9)))
    case.tick(3000)
    case.tag(50, 2)
    case.cmd("waitrec", 11)

    # A waiting job, eight reuse jobs queued behind it and one refused, then
    # records held by the writer for longer than a job takes
    case.tick(500)
    case.push(small(16))
    for ident in range(17, 25):
        case.tick(20)
        case.push(small(ident, code=ca7 if ident % 2 else ca3, reuse=1,
                        center=hz_rate(-1500.0 if ident % 2 else 1000.0),
                        win_start=(ident * 397 + 2000) % 4096,
                        win_len=1000 + ident, excl=ident))
    snap("full_before")
    case.push(small(25))
    snap("full_after")
    case.cmd("waitrec", 12)
    case.cmd("ports", 80, 50, 25000, 25000)
    case.cmd("waitrec", 15)
    case.cmd("ports", 80, 50, 0, 4)
    case.cmd("waitrec", 20)

    # A gap, then a job that must wait for L fresh samples
    case.tick(20000)
    case.cmd("gap", 100)
    case.tick(3000)
    snap("after_gap")
    case.tick(1)
    case.push(small(26, code=ca7, center=hz_rate(-1500.0)))
    case.cmd("waitrec", 21)

    # A reuse job after the ring resumed, with a gap while it waits
    case.tick(1000)
    case.push(small(27, reuse=1))
    case.tick(30000)
    case.cmd("gap", 10)
    case.cmd("waitrec", 22)

    # A narrow request that finds the engine idle
    case.tick(80000)
    case.request(41, 2, small(28, code=ca7, center=hz_rate(-1500.0),
                              **arm_fields(41, 5)))

    # A time-lost gap while an arming job runs on frozen data: no arm, and
    # the reuse job behind it finds no usable samples
    case.tick(1000)
    case.push(small(29, reuse=1))
    case.tick(3000)
    case.cmd("lost", 5000)
    case.cmd("waitrec", 24)

    # Powers shifted to zero: every lag and bin ties
    case.tick(1000)
    case.push(small(30, nbins=3, pwr_shift=31, th_noise=0, th_second=0))
    case.cmd("waitrec", 25)

    # ENABLE cleared with the stream stopped, a push while it is clear
    case.tick(1000)
    case.cmd("halt")
    case.tick(20)
    disabled = acq.AcqCfg(**vars(case.cfg))
    disabled.enable = 0
    case.cmd("cfg", "%x" % acq.pack_acq_cfg(disabled))
    case.tick(20)
    case.cmd("stream")
    case.tick(2000)
    case.push(small(31))
    snap("disabled")
    case.tick(2000)
    case.cmd("halt")
    case.tick(20)
    case.cmd("cfg", "%x" % acq.pack_acq_cfg(case.cfg))
    case.tick(20)
    case.cmd("stream")
    case.cmd("waitrec", 26)
    case.tick(200)
    snap("end")
    return case


# RULES
RULES_STRONG_WORD = 900_000  # first word of the strong signal


def rules(seed):
    """Round-robin order after a re-request and across channel 59, arm
    channels above 59, time-lost gaps that must not flag, ENABLE cleared
    while a job runs or waits, and RS_SHIFT 0 and 12."""
    case = Case("rules", seed)
    case.if_hz = 3.1e6
    case.cfg.if_rate = hz_rate(case.if_hz) & acq.MASK32
    case.cfg.rs_shift = 4
    ca3 = ca_code(3)
    absent = ca_code(10)
    case.sources = [ca_source(3, 611.0, 900.0, 52.0, case.sigma)]
    case.add_words(RULES_STRONG_WORD, idle_pct=2)

    # A saturated carrier at the IF, so that RS_SHIFT 12 still leaves about
    # one sample in five non-zero at 16 words per sample
    case.sources = [Source(stim.ref.ca_code(3), 611.0, 900.0, 60.0)]
    case.add_words(300000)

    def small(ident, code=ca3, **fields):
        fields.setdefault("th_second", 384)
        return job(ident, 0, fields.pop("k", 1), fields.pop("nbins", 1), code,
                   center=fields.pop("center", hz_rate(1000.0)),
                   step=hz_rate(500.0), **fields)

    def snap(label):
        case.tick(8)
        case.cmd("snap", label)

    for ch, tag in ((3, 4), (5, 3), (9, 7), (20, 2), (58, 11)):
        case.tag(ch, tag)
    case.cmd("ports", 80, 50, 0, 4)
    case.cmd("stream")
    case.cmd("waitw", fill_words(4096))

    # Requests on 5 and 9 wait behind a host job, so 5 goes first. Channel
    # 5 asks again before the next take, and 9 must still come before it.
    case.push(small(1))
    case.tick(2000)
    case.request(9, 7, small(2, reuse=1))
    case.tick(1)
    case.request(5, 3, small(3, reuse=1))
    snap("rr_both")
    case.cmd("waitrec", 1)
    case.tick(2000)
    case.request(5, 3, small(4, reuse=1))
    snap("rr_again")
    case.cmd("waitrec", 3)

    # Channel 58 taken last, then 3 and 58 wait: 3 comes first
    case.tick(2000)
    case.request(58, 11, small(5, reuse=1))
    case.cmd("waitrec", 4)
    case.tick(2000)
    case.request(58, 11, small(6, reuse=1))
    case.tick(1)
    case.request(3, 4, small(7, reuse=1))
    snap("rr_wrap")

    # Arm channels 60 and 63 count as stale, detected or not. The host
    # jobs alternate with the request of channel 58 still waiting.
    case.cmd("waitrec", 5)
    case.tick(2000)
    case.push(small(8, reuse=1, **arm_fields(60, 12)))
    case.tick(1)
    case.push(small(9, code=absent, reuse=1, **arm_fields(63, 13)))
    snap("high_channels")

    # Time-lost gaps that must not flag: an arming job that does not detect,
    # and a detecting job without an arm
    case.cmd("waitrec", 7)
    case.tick(2000)
    case.push(small(10, code=absent, reuse=1, **arm_fields(20, 14)))
    case.tick(1)
    case.push(small(11, reuse=1))
    case.cmd("waitrec", 9)
    case.tick(3000)
    case.cmd("lost", 5000)
    case.cmd("waitrec", 10)
    case.tick(75000)
    case.cmd("lost", 3000)
    case.cmd("waitrec", 11)

    # ENABLE cleared while a job runs with nothing behind it: the record
    # comes, the ring resumes and stays empty
    disabled = acq.AcqCfg(**vars(case.cfg))
    disabled.enable = 0
    case.tick(70000)
    case.push(small(12))
    case.tick(3000)
    case.settings(disabled)
    case.cmd("waitrec", 12)
    snap("off_after_job")
    case.tick(5000)
    snap("off_idle")
    case.settings(case.cfg)

    # The same with a reuse job queued: the ring stays frozen with u at 0,
    # and the job is taken only when ENABLE is set again. It then waits for
    # fresh samples, and clearing ENABLE holds it until ENABLE is set.
    case.tick(70000)
    case.push(small(13))
    case.tick(1)
    case.push(small(14, reuse=1))
    case.tick(3000)
    case.settings(disabled)
    case.cmd("waitrec", 13)
    snap("off_queued")
    case.tick(3000)
    case.settings(case.cfg)
    case.tick(20000)
    snap("waiting")
    case.settings(disabled)
    case.tick(100000)
    snap("off_waiting")
    case.settings(case.cfg)
    case.cmd("waitrec", 14)

    # RS_SHIFT 0: nearly every sample clamps to +-7
    shift0 = acq.AcqCfg(**vars(case.cfg))
    shift0.rs_shift = 0
    case.tick(1000)
    case.settings(disabled)
    disabled = acq.AcqCfg(**vars(shift0))
    disabled.enable = 0
    case.settings(disabled)
    case.settings(shift0)
    case.push(small(15, nbins=2))
    case.cmd("waitrec", 15)

    # RS_SHIFT 12 at the lowest resampler rate, on the saturated carrier,
    # with an arm to check the target at the other sample period
    shift12 = acq.AcqCfg(**vars(shift0))
    shift12.rs_shift = 12
    shift12.rs_rate = 1 << 28
    shift12.rs_period = 1 << 28
    case.cmd("waitw", RULES_STRONG_WORD)
    case.settings(disabled)
    disabled = acq.AcqCfg(**vars(shift12))
    disabled.enable = 0
    case.settings(disabled)
    case.settings(shift12)
    case.push(small(16, code=ca_code(3, stim.replica_rate(shift12.rs_rate)),
                    nbins=2, th_noise=0, th_second=0, **arm_fields(9, 15)))
    case.cmd("waitrec", 16)
    case.tick(200)
    snap("end")

    clean = acq.FLAG_TIME_LOST | acq.FLAG_ARMED | acq.FLAG_STALE
    case.scenario = {
        "order": [1, 3, 2, 4, 5, 7, 8, 6, 9, 10, 11, 12, 13, 14, 15, 16],
        "flags": {
            2: (acq.FLAG_REUSED, 0), 4: (acq.FLAG_REUSED, 0),
            7: (acq.FLAG_REUSED, 0), 6: (acq.FLAG_REUSED, 0),
            8: (acq.FLAG_DETECTED | acq.FLAG_STALE, acq.FLAG_ARMED),
            9: (acq.FLAG_STALE, acq.FLAG_DETECTED | acq.FLAG_ARMED),
            10: (acq.FLAG_REUSED, acq.FLAG_DETECTED | clean),
            11: (acq.FLAG_DETECTED | acq.FLAG_WAITED, clean),
            14: (acq.FLAG_WAITED, acq.FLAG_REUSED),
            16: (acq.FLAG_DETECTED | acq.FLAG_ARMED, 0)},
        "time_lost": {10: True, 11: True}}
    return case


# DETECTION FROM THE TRUTH
def detect(seed):
    """C/A and an E1-like BOC memory code at about 45 dB-Hz, each present
    and absent, checked against the generated code phase and Doppler, on a
    full ring."""
    case = Case("detect", seed)
    rng = case.rng
    case.cfg.if_rate = hz_rate(-0.8e6) & acq.MASK32
    case.if_hz = -0.8e6
    e1_present = rng.integers(0, 2, E1_LEN)
    e1_absent = rng.integers(0, 2, E1_LEN)
    case.set_mem_code(E1_MEM_BASE, e1_present)
    case.set_mem_code(E1_ABSENT_BASE, e1_absent)
    ca_doppler = float(rng.uniform(-2400.0, 2400.0))
    e1_doppler = float(rng.uniform(-300.0, 300.0))
    ca_src = ca_source(5, float(rng.uniform(0, 1023)), ca_doppler, 45.0,
                       case.sigma)
    e1_src = Source(e1_present, float(rng.uniform(0, E1_LEN)), e1_doppler,
                    amplitude(45.0, case.sigma), boc=True, phase=0.4)
    case.sources = [ca_src, e1_src]
    fill = fill_words(65536) + 3000
    case.add_words(fill)
    case.add_words(20000)
    case.tag(2, 5)
    case.cmd("ports", 60, 70, 0, 2)
    case.cmd("stream")
    case.cmd("waitw", fill)

    ca_step = hz_rate(500.0)
    e1_step = hz_rate(125.0)
    common = {"prod_shift": 4, "pwr_shift": 6, "th_noise": 6 * 16,
              "th_second": 2 * 256, "reuse": 1}
    # The whole ring first (K = 31 clamps to 16), then the searches reuse it
    case.push(job(5, 0, 31, 1, ca_code(5), excl=8, **dict(common, reuse=0)))
    case.tick(1)
    case.push(job(1, 0, 4, 11, ca_code(5), step=ca_step, excl=8,
                  **arm_fields(2, 1), **common))
    case.tick(1)
    case.push(job(2, 0, 4, 5, ca_code(10), step=ca_step, excl=8, **common))
    case.tick(1)
    case.push(job(3, 1, 2, 5, mem_code(E1_LEN, E1_MEM_BASE, boc=1),
                  step=e1_step, excl=8, **common))
    case.tick(1)
    case.push(job(4, 1, 2, 3, mem_code(E1_LEN, E1_ABSENT_BASE, boc=1),
                  step=e1_step, excl=8, **common))
    case.tick(1)

    # A bin count of 100 clamps to 64, so the bins span 32 kHz. One frame is
    # too weak a test of detection over 262,144 cells, so this job is
    # checked against the model only.
    case.push(job(6, 0, 1, 100, ca_code(5), step=ca_step, excl=8, **common))
    case.truth = {1: ("present", ca_src, ca_step), 2: ("absent",),
                  3: ("present", e1_src, e1_step), 4: ("absent",)}
    case.cmd("waitrec", 6)
    case.tick(200)
    return case


CASES = {"surface": surface, "target": target, "jobs": jobs, "detect": detect,
         "rules": rules}


def main():
    name, seed, directory = sys.argv[1], int(sys.argv[2]), sys.argv[3]
    case = CASES[name](seed)
    case.write(directory)
    print("acq case %s seed %d: %d words, %d jobs" % (
        name, seed, case.num_words, len(case.jobs)))


if __name__ == "__main__":
    np.seterr(all="raise")
    main()
