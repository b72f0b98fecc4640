"""Self-test of the acquisition model against independent transcriptions."""

import math
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "lfsr"))
sys.path.insert(0, os.path.join(HERE, "..", "model"))

import gnss_codes as ref  # noqa: E402
import sgn_acq as acq  # noqa: E402
from acq_stim import ca_code  # noqa: E402
from sgn_code import mem_code_words  # noqa: E402

PASSED = 0
FAILED = 0


def check(ok, what):
    global PASSED, FAILED
    if ok:
        PASSED += 1
    else:
        FAILED += 1
        print("FAIL %s" % what)


# RESAMPLER, ONE WORD AT A TIME
def resample_loop(words, cfg):
    angle = [2 * math.pi * (2 * p + 1) / 32 for p in range(16)]
    cos = [round(7 * math.cos(value)) for value in angle]
    sin = [round(7 * math.sin(value)) for value in angle]

    def requant(value):
        if cfg.rs_shift:
            value = (value + (1 << (cfg.rs_shift - 1))) >> cfg.rs_shift
        return max(-7, min(7, value))

    out = []
    theta = rho = sum_i = sum_q = 0
    for pos in range(len(words["idx"])):
        if pos == 0 or words["gap"][pos]:
            theta = rho = sum_i = sum_q = 0
        sector = theta >> 28
        si, sq = int(words["i"][pos]), int(words["q"][pos])
        sum_i += si * cos[sector] + sq * sin[sector]
        sum_q += sq * cos[sector] - si * sin[sector]
        theta = (theta + cfg.if_rate) & acq.MASK32
        total = rho + cfg.rs_rate
        rho = total & acq.MASK32
        if total >> 32:
            out.append((requant(sum_i), requant(sum_q), int(words["idx"][pos]),
                        rho))
            sum_i = sum_q = 0
    return out


def test_resampler(rng):
    for _ in range(6):
        count = 20000
        gap = rng.random(count) < 0.001
        skip = np.where(gap, rng.integers(1, 300, count), 0)
        words = {"idx": 1000 + np.cumsum(1 + skip),
                 "i": rng.integers(-15, 16, count),
                 "q": rng.integers(-15, 16, count), "gap": gap}
        cfg = acq.AcqCfg(rs_shift=int(rng.integers(0, 13)),
                         if_rate=int(rng.integers(0, 1 << 32)),
                         rs_rate=int(rng.integers(1 << 28, 1 << 32)))
        samples = acq.resample(words, cfg)
        seen = list(zip(samples.i.tolist(), samples.q.tolist(),
                        samples.idx.tolist(), samples.rho.tolist()))
        check(seen == resample_loop(words, cfg),
              "resampler against the word loop (shift %d)" % cfg.rs_shift)
        check(all(samples.run[pos] == np.searchsorted(
            samples.restart_word, samples.word[pos], side="right") - 1
            for pos in range(0, len(samples), 997)), "resampler run numbers")


# REPLICA
def test_replica():
    code = ca_code(3)
    n = 4096
    value = acq.replica(code, n)
    chips = ref.ca_code(3)
    phase = (code.rate >> 1) + np.arange(n) * code.rate
    expected = 127 * (1 - 2 * chips[(phase >> 32) % 1023].astype(np.int64))
    check(np.array_equal(value, expected), "C/A replica from the LFSR pair")
    boc = acq.AcqCode(src=1, boc=1, len_m1=4091, mem_base=2000,
                      rate=code.rate)
    bits = np.random.default_rng(4).integers(0, 2, 4092)
    ram = {}
    for offset, word in enumerate(mem_code_words(bits)):
        ram[(2000 + offset) % 2048] = word
    value = acq.replica(boc, 16384, ram)
    phase = (boc.rate >> 1) + np.arange(16384) * boc.rate
    sign = np.where(phase & (1 << 31), -1, 1)
    expected = sign * 127 * (1 - 2 * bits[(phase >> 32) % 4092]
                             .astype(np.int64))
    check(np.array_equal(value, expected),
          "BOC memory replica across the code RAM end")


# SEARCH ON A CLEAN SIGNAL
def test_search(rng):
    cfg = acq.AcqCfg()
    job = acq.AcqJob(id=9, k=2, nbins=5, center=0,
                     step=round(500 / 61.38e6 * 2 ** 32), excl=6,
                     prod_shift=6, pwr_shift=8, th_noise=80, th_second=400,
                     code=ca_code(7), period0=61380 << 16)
    job.per_aid = (job.period0 << 32) // round(1575.42e6 / 61.38e6 * 2 ** 32)
    lag = 1234
    doppler_bin = 3
    n = job.n
    chips = ref.ca_code(7).astype(np.int64)
    j = np.arange(job.length)
    phase = (job.code.rate >> 1) + (j - lag) * job.code.rate
    code = 1 - 2 * chips[(phase >> 32) % 1023]
    f = acq.bin_freq(job, doppler_bin) / 2 ** 32 * 61.38e6 / 4.096e6
    carrier = np.exp(2j * np.pi * f * j)
    noise = rng.normal(0, 1.5, job.length) + 1j * rng.normal(0, 1.5,
                                                              job.length)
    d = 3.0 * code * carrier + noise
    d_i = np.clip(np.round(d.real), -7, 7).astype(np.int64)
    d_q = np.clip(np.round(d.imag), -7, 7).astype(np.int64)
    result = acq.search((d_i, d_q), job, cfg)
    best = result["bins"][result["best"]]
    check(result["best"] == doppler_bin and best["lag"] == lag,
          "clean signal found at bin %d lag %d (got %d, %d)"
          % (doppler_bin, lag, result["best"], best["lag"]))
    check(result["detected"], "clean signal detected")
    n_last, rho_last = 5_000_000, 0x12345678
    arm_value = acq.arm(result, job, cfg, acq.AID_L1_RESET, n_last, rho_last)
    period = cfg.rs_period / 2 ** 24
    end = n_last + 1 - rho_last * cfg.rs_period / 2 ** 56
    epoch = end - (job.length - lag) * period
    check(abs(arm_value.target / 65536 - epoch) < 2 ** -15,
          "target is the start of d_p")
    check(result["surfaces"].shape == (5, n), "surface shape")

    # Window and exclusion rules on a made-up surface
    surface = np.arange(100, dtype=np.int64) % 7
    surface[40] = 50
    surface[45] = 49
    peak = acq.peak_search(surface, 30, 20, 4)
    check(peak["lag"] == 40 and peak["second"] == 49 and
          peak["noise_cnt"] == 11, "peak, second peak outside the exclusion")
    peak = acq.peak_search(surface, 38, 5, 9)
    check(peak["second"] == 0 and peak["noise_cnt"] == 0,
          "no lag outside the exclusion")


# RECORD FIELDS
def test_record():
    job = acq.AcqJob(id=200, k=10, size_16k=1, arm_en=1, ch=59, tag=255)
    result = {"best": 63, "bins": [None] * 63 + [
        {"peak": (1 << 24) - 1, "second": 12345, "noise_sum": (1 << 38) - 1,
         "noise_cnt": 16384, "lag": 16383}]}
    arm_value = acq.Arm(target=acq.MASK64, period=acq.MASK40, carr_rate=0,
                        code_rate=0, f=-1)
    words = acq.record_words(job, result, arm_value, 0x7F, 0xFFFF,
                             1 << 40, (1 << 48) - 1, acq.MASK32)
    fields = acq.record_fields(words)
    expected = {"type": 4, "units": 2, "ch": 59, "tag": 255, "seq": 0,
                "id": 200, "flags": 0x7F, "peak": (1 << 24) - 1,
                "second": 12345, "cap_num": 0xFFFF,
                "noise_sum": (1 << 38) - 1, "noise_cnt": 16384, "bin": 63,
                "n16k": 1, "lag": 16383, "k": 10, "job_time": acq.MASK32,
                "n_last": (1 << 48) - 1, "rho_last": acq.MASK32,
                "f": acq.MASK32, "target": acq.MASK64, "period": acq.MASK40}
    check(fields == expected, "record fields %s" % {
        name: (fields[name], expected[name]) for name in fields
        if fields[name] != expected[name]})


# JOB RULES
def test_control():
    count = 400000
    words = {"idx": np.arange(count), "i": np.ones(count, dtype=np.int64),
             "q": np.zeros(count, dtype=np.int64),
             "gap": np.zeros(count, dtype=bool),
             "lost": np.zeros(count, dtype=bool)}
    words["lost"][240000] = True
    samples = acq.resample(words, acq.AcqCfg())
    check(list(samples.restart_lost) == [False, True], "time-lost restart")

    def job(ident, reuse=0, **fields):
        return acq.AcqJob(id=ident, reuse=reuse, **fields)

    model = acq.AcqControl(samples, samples.word + 1, samples.restart_word + 1,
                           4, resume_cycles=[82000, 160000, 250000])
    model.set_enable(0, 1)
    model.set_tag(0, 5, 1)
    model.push(70000, job(1))
    model.advance(70000)
    check(model.current.flags == 0 and not model.recording,
          "a job on a recording ring with u >= L freezes it at once")
    model.push(70010, job(2, reuse=1))
    model.request(70010, acq.AcqReq(ch=9, tag=0, job=job(3)))
    model.request(70020, acq.AcqReq(ch=5, tag=1, job=job(4, reuse=1)))
    model.request(70030, acq.AcqReq(ch=7, tag=0, job=job(5)))
    model.clear(70040, 7)
    model.advance(70040)
    check(model.req_map() == (1 << 5) | (1 << 9), "request map after a clear")
    for cycle in (80000, 81000, 82000):
        model.job_end(cycle)
        model.advance(cycle)
    check([run.job.id for run in model.runs] == [1, 4, 2, 3],
          "round-robin requests alternating with host jobs")
    check([run.flags for run in model.runs[1:3]] ==
          [acq.FLAG_NARROW | acq.FLAG_REUSED | acq.FLAG_REUSE_REQ,
           acq.FLAG_REUSED | acq.FLAG_REUSE_REQ], "reuse jobs share")
    model.advance(150000)
    run = model.current
    check(run.flags == acq.FLAG_NARROW | acq.FLAG_WAITED and run.start > 0
          and model.cap_num == 2, "a job without reuse takes fresh samples")
    model.request(150010, acq.AcqReq(ch=12, tag=3, job=job(6)))
    model.job_end(160000)
    model.advance(160000)
    check([run.job.id for run in model.dropped] == [6] and model.recording
          and model.cap_num == 3, "a dropped request alone resumes the ring")
    model.push(230000, job(7, arm_en=1, ch=5))
    model.advance(230000)
    model.push(245000, job(8, reuse=1))
    model.job_end(250000)
    flags = model.result_flags(model.runs[-1], True)
    check(flags == acq.FLAG_DETECTED | acq.FLAG_TIME_LOST,
          "a time-lost gap after the freeze stops the arm")
    model.advance(250000)
    check(model.recording and model.current.job.id == 8,
          "the time-lost gap leaves nothing to reuse")
    model.advance(330000)
    check(model.current.flags == acq.FLAG_WAITED | acq.FLAG_REUSE_REQ,
          "the reuse job waits for fresh samples")
    for ident in range(10, 19):
        check(model.push(330000 + ident, job(ident)) == (ident < 18),
              "queue of eight")
    check(model.unused_resumes() == [] and not model.errors,
          "resume bookkeeping %s %s" % (model.unused_resumes(),
                                        model.errors))



def test_request_rules():
    count = 300000
    words = {"idx": np.arange(count), "i": np.ones(count, dtype=np.int64),
             "q": np.zeros(count, dtype=np.int64),
             "gap": np.zeros(count, dtype=bool)}
    samples = acq.resample(words, acq.AcqCfg())
    model = acq.AcqControl(samples, samples.word + 1,
                           samples.restart_word + 1, 4)
    model.set_enable(0, 1)
    for ch, tag in ((3, 4), (5, 3), (9, 7), (58, 11)):
        model.set_tag(0, ch, tag)

    def job(ident, **fields):
        return acq.AcqJob(id=ident, reuse=1, **fields)

    def ask(cycle, ch, tag, ident):
        model.request(cycle, acq.AcqReq(ch=ch, tag=tag, job=job(ident)))
        model.advance(cycle)

    def finish(cycle):
        model.job_end(cycle)
        model.advance(cycle)
        return model.current.job.id

    # Requested channels in round-robin order after the one taken last
    model.push(70000, job(1))
    model.advance(70000)
    ask(70010, 9, 7, 2)
    ask(70011, 5, 3, 3)
    check(finish(80000) == 3, "channel 5 before 9 after reset")
    ask(80010, 5, 3, 4)
    check(finish(81000) == 2, "channel 9 before a new request of 5")
    check(finish(82000) == 4, "the new request of 5 after 9")
    ask(82010, 58, 11, 5)
    check(finish(83000) == 5, "channel 58 alone")
    ask(83010, 58, 11, 6)
    ask(83011, 3, 4, 7)
    check(finish(84000) == 7, "channel 3 before 58 after 58")

    # Arm channels above 59 are stale, detected or not
    model.push(84010, job(8, arm_en=1, ch=60))
    model.advance(84010)
    check(finish(85000) == 8, "host job after a request")
    for detected in (True, False):
        flags = model.result_flags(model.current, detected)
        check(flags & acq.FLAG_STALE and not flags & acq.FLAG_ARMED,
              "arm channel 60 stale (detected %s)" % detected)
    check(finish(86000) == 6, "request of 58 after the host job")

    # A time-lost gap flags only a job that would arm
    for arm_en, detected, expected in ((0, True, acq.FLAG_DETECTED),
                                       (1, False, 0),
                                       (1, True, acq.FLAG_DETECTED
                                        | acq.FLAG_TIME_LOST)):
        run = acq.JobRun(job=acq.AcqJob(arm_en=arm_en, ch=5, tag=3),
                         source="push", accept=0, time_lost=True)
        check(model.result_flags(run, detected) == expected,
              "time-lost flag with arm_en %d, detected %s"
              % (arm_en, detected))

    # A job that waits for samples holds while ENABLE is clear
    model.push(86010, acq.AcqJob(id=9))
    model.job_end(87000)
    model.advance(87000)
    run = model.current
    model.set_enable(87010, 0)
    model.advance(180000)
    check(run.job.id == 9 and run.start < 0 and model.u == 0,
          "no start while ENABLE is clear")
    model.set_enable(180000, 1)
    model.advance(260000)
    check(run.start > 180000 and run.flags & acq.FLAG_WAITED,
          "start after ENABLE is set again")


def main():
    rng = np.random.default_rng(int(sys.argv[1]) if len(sys.argv) > 1 else 1)
    test_resampler(rng)
    test_replica()
    test_search(rng)
    test_record()
    test_control()
    test_request_rules()
    print("%d passed, %d failed" % (PASSED, FAILED))
    return 0 if FAILED == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
