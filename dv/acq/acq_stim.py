"""Stimulus of the acquisition testbench: word stream, code RAM and program.

A case is written into a directory as ``words.hex`` (one word entry a
line), ``cram.hex`` (the 2,048 code RAM words), ``prog.txt`` (the program
that ``tb_acq`` plays) and ``case.pkl`` (the settings, jobs and truth that
the checker needs).
"""

import math
import os
import pickle
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "lfsr"))
sys.path.insert(0, os.path.join(HERE, "..", "model"))

import gnss_codes as ref  # noqa: E402
import sgn_acq as acq  # noqa: E402
from sgn_code import (LfsrCfg, lfsr_settings_from_sequence,  # noqa: E402
                      mem_code_words)

FS = 61.38e6
CHIP_RATE = 1.023e6
CARRIER_L1 = 1575.42e6
RS_FS = 4.096e6
CA_RATE = 0x3FF00000  # 2^-32 chip per resampled sample
CODE_DEPTH = 2048
WORD_MAX = 1 << 22

# Widths the testbench checks against the package
STRUCT_BITS = (("acq_job_t", acq.ACQ_JOB_BITS),
               ("acq_req_t", acq.ACQ_REQ_BITS), ("acq_cfg_t", 101),
               ("seq_cmd_t", 297), ("acq_status_t", 163))


def hz_rate(freq):
    """A frequency in 2^-32 cycle per front-end sample."""
    return int(round(freq / FS * 2 ** 32))


def rate_hz(rate):
    return acq.signed32(rate) * FS / 2 ** 32


def ca_settings(prn):
    """LFSR pair of a C/A code (G1, and G2 started at the table delay)."""
    g1_first = [1] * 10
    g2 = ref.sequence(ref.G2_POWERS, [1] * 10, ref.CA_LEN)
    g2_first = np.roll(g2, ref.CA_TABLE[prn][1])[:10]
    pair = []
    for powers, first in ((ref.G1_POWERS, g1_first),
                          (ref.G2_POWERS, g2_first)):
        taps, init, stages_m1 = lfsr_settings_from_sequence(powers, first)
        pair.append(LfsrCfg(taps=taps, init=init, stages_m1=stages_m1))
    return pair


def replica_rate(rs_rate):
    """Chip rate of the replica in 2^-32 chip per resampled sample."""
    return round(2 ** 64 * CHIP_RATE / FS / rs_rate)


def ca_code(prn, rate=CA_RATE):
    lfsr1, lfsr2 = ca_settings(prn)
    return acq.AcqCode(src=0, len_m1=ref.CA_LEN - 1, lfsr1=lfsr1,
                       lfsr2=lfsr2, rate=rate)


def mem_code(length, base, boc=0, rate=CA_RATE):
    return acq.AcqCode(src=1, boc=boc, len_m1=length - 1, mem_base=base,
                       rate=rate)


class Source:
    """One satellite signal: code chips, code phase at word 0, Doppler."""

    def __init__(self, chips, tau0, doppler, amp, boc=False, phase=0.0):
        self.chips = np.asarray(chips, dtype=np.int64)
        self.tau0 = tau0  # chips at word 0
        self.doppler = doppler
        self.amp = amp
        self.boc = boc
        self.phase = phase

    def chip_rate(self):
        return CHIP_RATE * (1 + self.doppler / CARRIER_L1)

    def epoch_index(self, near):
        """Front-end sample time (in word positions) of the code epoch
        nearest to ``near``."""
        length = len(self.chips)
        step = FS / self.chip_rate()
        count = round((near / step + self.tau0) / length)
        return (count * length - self.tau0) * step


def amplitude(cn0_dbhz, sigma):
    """Complex amplitude of a carrier at C/N0 with noise sigma per part."""
    return math.sqrt(10 ** (cn0_dbhz / 10) * 2 * sigma ** 2 / FS)


class Case:
    """Words, code RAM, program and jobs of one testbench run."""

    def __init__(self, name, seed):
        self.name = name
        self.seed = seed
        self.rng = np.random.default_rng(seed)
        self.cfg = acq.AcqCfg()
        self.aid = acq.AID_L1_RESET
        self.idx0 = int(self.rng.integers(1 << 20, 1 << 40))
        self.chunks = []
        self.cram = [int(value) for value in self.rng.integers(
            0, 1 << 63, CODE_DEPTH, dtype=np.uint64)]
        self.prog = []
        self.jobs = {}
        self.truth = {}
        self.target_job = None
        self.scenario = {}
        self.sources = []
        self.sigma = 2.0
        self.if_hz = 0.0
        self.num_words = 0

    # Word stream
    def add_words(self, count, idle_pct=0, idle_max=3):
        """Signal plus noise over the next count words."""
        start = self.num_words
        t = np.arange(start, start + count, dtype=np.float64)
        value = self.sigma * (self.rng.standard_normal(count)
                              + 1j * self.rng.standard_normal(count))
        for src in self.sources:
            chip_pos = src.tau0 + t * src.chip_rate() / FS
            chip = np.floor(chip_pos).astype(np.int64) % len(src.chips)
            sign = 1.0 - 2.0 * src.chips[chip]
            if src.boc:
                sign = np.where((chip_pos % 1.0) >= 0.5, -sign, sign)
            phase = 2 * np.pi * (self.if_hz + src.doppler) * t / FS + src.phase
            value = value + src.amp * sign * np.exp(1j * phase)
        # Sixteen odd levels, so the quantizer has no DC offset
        i = 2 * np.clip(np.floor(value.real), -8, 7).astype(np.int64) + 1
        q = 2 * np.clip(np.floor(value.imag), -8, 7).astype(np.int64) + 1
        idle = np.zeros(count, dtype=np.int64)
        if idle_pct:
            busy = self.rng.random(count) < idle_pct / 100
            idle[busy] = self.rng.integers(1, idle_max + 1, busy.sum())
        self.chunks.append((i, q, idle))
        self.num_words += count

    def words(self):
        i = np.concatenate([chunk[0] for chunk in self.chunks])
        q = np.concatenate([chunk[1] for chunk in self.chunks])
        idle = np.concatenate([chunk[2] for chunk in self.chunks])
        return i, q, idle

    def set_mem_code(self, base, chips):
        for offset, word in enumerate(mem_code_words(chips)):
            self.cram[(base + offset) % CODE_DEPTH] = word

    # Program
    def cmd(self, *parts):
        self.prog.append(" ".join(str(part) for part in parts))

    def tick(self, cycles):
        self.cmd("tick", int(cycles))

    def push(self, job):
        if job.id in self.jobs:
            raise ValueError("job id %d used twice" % job.id)
        self.jobs[job.id] = job
        self.cmd("push", "%x" % acq.pack_acq_job(job))

    def request(self, ch, tag, job):
        if job.id in self.jobs:
            raise ValueError("job id %d used twice" % job.id)
        job.narrow = 1
        job.ch = ch
        job.tag = tag
        self.jobs[job.id] = job
        self.cmd("req", "%x" % acq.pack_acq_req(acq.AcqReq(ch=ch, tag=tag,
                                                              job=job)))

    def clear(self, ch):
        self.cmd("clear", ch)

    def tag(self, ch, tag, run=1):
        self.cmd("tag", ch, tag, run)

    def settings(self, cfg):
        """Write the settings with the stream held for 20 cycles either
        side, so that no word is near the write."""
        self.cmd("halt")
        self.tick(20)
        self.cmd("cfg", "%x" % acq.pack_acq_cfg(cfg))
        self.tick(20)
        self.cmd("stream")

    def write(self, directory):
        os.makedirs(directory, exist_ok=True)
        if self.num_words > WORD_MAX:
            raise ValueError("more words than the testbench holds")
        i, q, idle = self.words()
        entries = (i & 0x1F) | ((q & 0x1F) << 5) | (idle << 12)
        with open(os.path.join(directory, "words.hex"), "w") as out:
            out.write("\n".join("%08x" % value for value in entries))
            out.write("\n")
        with open(os.path.join(directory, "cram.hex"), "w") as out:
            out.write("\n".join("%016x" % value for value in self.cram))
            out.write("\n")
        with open(os.path.join(directory, "prog.txt"), "w") as out:
            out.write(" ".join(str(bits) for _, bits in STRUCT_BITS) + "\n")
            out.write("%d %x\n" % (self.num_words, self.idx0))
            out.write("cfg %x\n" % acq.pack_acq_cfg(self.cfg))
            out.write("aid %x\n" % self.aid)
            out.write("\n".join(self.prog) + "\nend\n")
        state = {"name": self.name, "seed": self.seed, "cfg": self.cfg,
                 "aid": self.aid, "idx0": self.idx0, "i": i.astype(np.int8),
                 "q": q.astype(np.int8), "idle": idle.astype(np.int8),
                 "cram": self.cram, "jobs": self.jobs,
                 "truth": self.truth, "target_job": self.target_job,
                 "scenario": self.scenario}
        with open(os.path.join(directory, "case.pkl"), "wb") as out:
            pickle.dump(state, out)
