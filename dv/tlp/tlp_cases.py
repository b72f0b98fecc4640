"""Case files for the loop processor testbench.

Usage: tlp_cases.py CASE SEED OUT_FILE

A case lists the channels (true signal and tap spacing), the number of rounds
and the actions of each round. A round is one epoch of every active channel:
the testbench makes their dumps, offers them to the loop processor at once
and waits for every report, update and forwarded dump. Actions before the
dumps of a round (ARM, band, LOOP, PROF, aiding factors, CORR_EN) are driven
while no dump is in flight. A LOOP with a delay is driven that many cycles
after the channel's dump of the round was taken.

``expect`` lines are read by the checker only.
"""

from dataclasses import replace
import random
import sys

import tlp_loops as loops
from sgn_tlp import (MODE_FLL, MODE_FLL_PLL, MODE_PLL, Coef, LoopCfg,
                     Profile)

NUM_CHANNELS = 60
FLAG_BITS = (0, 1, 2, 3, 4, 5, 6)
SKIP_BITS = (0, 2, 3, 4, 6)
ALL_CHANNELS = (1 << NUM_CHANNELS) - 1


class Case:
    def __init__(self, name, rounds, rng):
        self.name = name
        self.rounds = rounds
        self.rng = rng
        self.options = []
        self.chans = []
        self.actions = []
        self.expects = []
        self.tags = {}

    def option(self, name, value):
        self.options.append("option %s %d" % (name, value))

    def chan(self, ch, cn0, doppler, doppler_rate=0.0, half_narrow=128,
             half_wide=256, pilot=0, bit_edge=0):
        self.chans.append("chan %d %d %d %d %d %d %d %d" % (
            ch, round(cn0 * 1000), round(doppler * 1000),
            round(doppler_rate * 1000), half_narrow, half_wide, pilot,
            bit_edge))

    def act(self, round_index, text):
        self.actions.append((round_index, len(self.actions), text))

    def arm(self, round_index, ch, code_err, freq_err, epoch, tag=None):
        if tag is None:
            tag = (self.tags.get(ch, 0) + 1) & 0xFF
        self.tags[ch] = tag
        self.act(round_index, "arm %d %d %d %d %d" % (
            ch, tag, round(code_err * 1e6), round(freq_err * 1000), epoch))

    def band(self, round_index, ch, band):
        self.act(round_index, "band %d %d" % (ch, band))

    def loop(self, round_index, ch, cfg, delay=-1):
        self.act(round_index, "loop %d %x %d" % (ch, cfg.pack(), delay))

    def prof(self, round_index, index, prof):
        self.act(round_index, "prof %d %x" % (index, prof.pack()))

    def aid(self, round_index, aid_l1, aid_l5):
        self.act(round_index, "aid %x %x" % (aid_l1, aid_l5))

    def corr_en(self, round_index, mask):
        self.act(round_index, "corr_en %x" % mask)

    def flag(self, round_index, ch, mask):
        self.act(round_index, "flag %d %d" % (ch, mask))

    def drop(self, round_index, ch):
        self.act(round_index, "drop %d" % ch)

    def raw(self, round_index, ch):
        self.act(round_index, "raw %d" % ch)

    def retag(self, round_index, ch):
        tag = (self.tags.get(ch, 0) + 1) & 0xFF
        self.tags[ch] = tag
        self.act(round_index, "retag %d %d" % (ch, tag))

    def hold(self, round_index, kind, cycles):
        self.act(round_index, "%s_hold %d" % (kind, cycles))

    def edge(self, round_index, ch, tag, epoch, delay=-1):
        """A lock monitor edge before the round's dumps, or ``delay``
        cycles after the channel's dump of the round was taken."""
        self.act(round_index, "edge %d %d %d %d" % (ch, tag, epoch & 0xFFFF,
                                                    delay))

    def write(self, path):
        lines = ["case %s" % self.name, "rounds %d" % self.rounds]
        lines += self.options + self.chans
        for round_index, _, text in sorted(self.actions):
            lines.append("act %d %s" % (round_index, text))
        lines += self.expects
        with open(path, "w") as out:
            out.write("\n".join(lines) + "\n")


def random_profile(rng):
    """Profile with coefficients over the whole range, for arithmetic."""
    def coef(low_shift):
        return Coef(mant=rng.randrange(1 << 16),
                    shift=rng.randrange(low_shift, 32))
    return Profile(k1=coef(2), k2=coef(6), k3=coef(14), kf=coef(1),
                   kfa=coef(4), kd1=coef(8), kd2=coef(14),
                   f_th=rng.randrange(1 << 16), f_drop=rng.randrange(1 << 16),
                   p_th=rng.randrange(1 << 16),
                   lock_cnt=rng.randrange(256), smooth=rng.randrange(16))


def track_cfg(rng, length, start, profile=0, pilot=0, enable=1):
    """Loop settings; ``start`` is (bit edge, epoch count at the arm).

    The edge epoch is a bit edge a little before the arm epoch, so the
    distance modulo 2^16 that the loop processor takes is the true one.
    """
    if length == 1 and rng.random() < 0.5:
        return LoopCfg(enable=enable, pilot=pilot, edge_valid=0,
                       profile=profile, coh_len=rng.randrange(1, 21),
                       edge_epoch=rng.randrange(1 << 16))
    bit_edge, arm_epoch = start
    edge = arm_epoch - (arm_epoch - bit_edge) % 20 - 20 * rng.randrange(4)
    return LoopCfg(enable=enable, pilot=pilot, edge_valid=1, profile=profile,
                   coh_len=length, edge_epoch=edge)


def aligned_edge(start, ahead):
    """Edge epoch of a bit edge ``ahead`` epochs or more after the arm."""
    bit_edge, arm_epoch = start
    return (arm_epoch + ahead + (bit_edge - arm_epoch - ahead) % 20) & 0xFFFF


def setup_profiles(case, rng):
    case.prof(0, 0, loops.TRACK)
    case.prof(0, 1, loops.THIRD)
    for index in range(2, 8):
        case.prof(0, index, random_profile(rng))


def start_channel(case, rng, ch, cn0, length, profile=0, pilot=0,
                  code_err=0.05, freq_err=2.0, band=0, half_narrow=128,
                  half_wide=256, doppler=None, round_index=0, arm_epoch=None):
    bit_edge = rng.randrange(20)
    if doppler is None:
        doppler = rng.uniform(-4000.0, 4000.0)
    case.chan(ch, cn0, doppler, rng.uniform(-0.8, 0.8), half_narrow,
              half_wide, pilot, bit_edge)
    if arm_epoch is None:
        arm_epoch = rng.randrange(100, 1 << 16)
    case.band(round_index, ch, band)
    case.arm(round_index, ch, code_err, freq_err, arm_epoch)
    return bit_edge, arm_epoch


# CASES
def case_pullin(rng):
    """C/A channels armed 0.3 chip and 200 Hz off, pulled in to PLL."""
    case = Case("pullin", 3500, rng)
    setup_profiles(case, rng)
    for ch, cn0, sign in ((0, 45.0, 1), (1, 45.0, -1), (2, 42.0, 1)):
        start = start_channel(case, rng, ch, cn0, 20, code_err=0.3 * sign,
                             freq_err=200.0 * sign)
        case.loop(0, ch, track_cfg(rng, 20, start))
        case.expects.append("expect pullin %d 3000 0.05 0.1" % ch)
        case.expects.append("expect ontime %d" % ch)
    case.option("lock_every", 50)
    return case


def case_coherent(rng):
    """Coherent lengths 1, 5 and 20, pilots, third-order PLL, L5 band."""
    case = Case("coherent", 1500, rng)
    setup_profiles(case, rng)
    plan = ((3, 1, 0, 0, 0, 45.0), (4, 5, 0, 0, 0, 45.0),
            (5, 20, 0, 0, 0, 40.0), (6, 20, 0, 1, 0, 45.0),
            (7, 1, 0, 1, 0, 45.0), (8, 20, 1, 0, 0, 45.0),
            (9, 20, 1, 1, 0, 38.0), (10, 5, 0, 0, 1, 45.0),
            (11, 20, 2, 0, 0, 45.0), (12, 5, 3, 0, 1, 50.0),
            (13, 1, 4, 1, 0, 30.0), (14, 20, 0, 0, 0, 33.0))
    for ch, length, profile, pilot, band, cn0 in plan:
        start = start_channel(case, rng, ch, cn0, length, pilot=pilot,
                             band=band, half_narrow=rng.choice((26, 64, 128)),
                             half_wide=rng.choice((128, 200, 256)))
        case.loop(0, ch, track_cfg(rng, length, start, profile, pilot))
    # A low F_DROP sends the locked channels back to FLL, then they pull in
    # again with the tracking profile.
    case.prof(900, 0, replace(loops.TRACK, f_drop=100))
    case.prof(1000, 0, loops.TRACK)
    case.option("lock_every", 25)
    return case


def case_skips(rng):
    """Skip flags, lost dumps, tag changes and LOOP commands mid-interval."""
    case = Case("skips", 1200, rng)
    setup_profiles(case, rng)
    channels = list(range(20, 30))
    starts = {}
    for ch in channels:
        length = rng.choice((1, 5, 20))
        starts[ch] = start_channel(case, rng, ch, rng.uniform(38, 48), length)
        case.loop(0, ch, track_cfg(rng, length, starts[ch],
                                   rng.choice((0, 1))))
    for round_index in range(2, case.rounds - 2):
        for ch in channels:
            roll = rng.random()
            if roll < 0.02:
                case.flag(round_index, ch, 1 << rng.choice(FLAG_BITS))
            elif roll < 0.025:
                case.drop(round_index, ch)
            elif roll < 0.027:
                case.retag(round_index, ch)
            elif roll < 0.028:
                case.raw(round_index, ch)
            elif roll < 0.029:
                case.arm(round_index, ch, rng.uniform(-0.2, 0.2),
                         rng.uniform(-20, 20), rng.randrange(1 << 16))
            elif roll < 0.034:
                length = rng.choice((1, 2, 5, 20))
                cfg = track_cfg(rng, length, starts[ch], rng.randrange(8),
                                rng.randrange(2), int(rng.random() < 0.85))
                delay = -1 if rng.random() < 0.5 else rng.randrange(1, 12)
                case.loop(round_index, ch, cfg, delay)
        if rng.random() < 0.01:
            case.prof(round_index, rng.randrange(8),
                      loops.TRACK if rng.random() < 0.5 else
                      random_profile(rng))
        if rng.random() < 0.01:
            case.band(round_index, rng.choice(channels), rng.randrange(2))
        if rng.random() < 0.005:
            case.aid(round_index, rng.randrange(1 << 26),
                     rng.randrange(1 << 26))
    case.option("lock_every", 20)
    return case


def case_backpressure(rng):
    """Forwarding to a stalled writer and updates held by the arbiter."""
    case = Case("backpressure", 400, rng)
    setup_profiles(case, rng)
    channels = rng.sample(range(NUM_CHANNELS), 20)
    for ch in channels:
        length = rng.choice((1, 5, 20))
        start = start_channel(case, rng, ch, rng.uniform(38, 48), length)
        case.loop(0, ch, track_cfg(rng, length, start, rng.choice((0, 1))))
    case.corr_en(0, sum(1 << ch for ch in rng.sample(channels, 10)))
    case.option("rec_percent", 60)
    case.option("upd_percent", 40)
    for round_index in range(1, case.rounds):
        if rng.random() < 0.1:
            case.hold(round_index, "rec", rng.randrange(500, 6000))
        if rng.random() < 0.1:
            case.hold(round_index, "upd", rng.randrange(500, 6000))
        if rng.random() < 0.03:
            case.corr_en(round_index, rng.getrandbits(NUM_CHANNELS))
    case.option("lock_every", 40)
    return case


def case_burst(rng):
    """Sixty channels, so every round offers 60 dumps at once."""
    case = Case("burst", 120, rng)
    setup_profiles(case, rng)
    for ch in range(NUM_CHANNELS):
        length = rng.choice((1, 5, 20, 20))
        start = start_channel(case, rng, ch, rng.uniform(35, 48), length,
                             band=rng.randrange(2))
        case.loop(0, ch, track_cfg(rng, length, start, rng.choice((0, 1))))
    case.corr_en(0, ALL_CHANNELS)
    for round_index in range(1, case.rounds):
        case.act(round_index, "burst")
    case.option("lock_every", 30)
    return case


def case_random(rng):
    """Everything at random, profiles included."""
    case = Case("random", 500, rng)
    setup_profiles(case, rng)
    channels = rng.sample(range(NUM_CHANNELS), 30)
    starts = {}
    for ch in channels:
        length = rng.randrange(1, 21)
        starts[ch] = start_channel(case, rng, ch, rng.uniform(30, 55), length,
                                  code_err=rng.uniform(-0.4, 0.4),
                                  freq_err=rng.uniform(-100, 100),
                                  band=rng.randrange(2),
                                  half_narrow=rng.randrange(1, 129),
                                  half_wide=rng.randrange(128, 257))
        case.loop(0, ch, track_cfg(rng, length, starts[ch], rng.randrange(8),
                                   rng.randrange(2),
                                   int(rng.random() < 0.9)))
    case.corr_en(0, rng.getrandbits(NUM_CHANNELS))
    case.option("rec_percent", 70)
    case.option("upd_percent", 70)
    for round_index in range(1, case.rounds - 1):
        for ch in channels:
            roll = rng.random()
            if roll < 0.03:
                mask = 0
                for bit in FLAG_BITS:
                    if rng.random() < 0.3:
                        mask |= 1 << bit
                case.flag(round_index, ch, mask)
            elif roll < 0.035:
                case.drop(round_index, ch)
            elif roll < 0.036:
                case.raw(round_index, ch)
            elif roll < 0.037:
                case.arm(round_index, ch, rng.uniform(-0.3, 0.3),
                         rng.uniform(-50, 50), rng.randrange(1 << 16))
            elif roll < 0.04:
                length = rng.randrange(1, 21)
                cfg = track_cfg(rng, length, starts[ch], rng.randrange(8),
                                rng.randrange(2), int(rng.random() < 0.9))
                case.loop(round_index, ch, cfg,
                          rng.choice((-1, rng.randrange(1, 40))))
        if rng.random() < 0.05:
            case.hold(round_index, rng.choice(("rec", "upd")),
                      rng.randrange(100, 3000))
        if rng.random() < 0.02:
            case.prof(round_index, rng.randrange(8), random_profile(rng))
        if rng.random() < 0.02:
            case.corr_en(round_index, rng.getrandbits(NUM_CHANNELS))
        if rng.random() < 0.01:
            case.aid(round_index, rng.randrange(1 << 26),
                     rng.randrange(1 << 26))
    case.option("lock_every", 10)
    return case


def case_realign(rng):
    """LOOP commands to locked channels, which must keep their frequency."""
    case = Case("realign", 2000, rng)
    setup_profiles(case, rng)
    at = 1000
    starts = {}
    cfgs = {}
    for ch in range(29, 36):
        starts[ch] = start_channel(case, rng, ch, 45.0, 20, code_err=0.1,
                                   freq_err=50.0)
        cfgs[ch] = track_cfg(rng, 20, starts[ch])
        case.loop(0, ch, cfgs[ch])
        case.expects.append("expect ontime %d" % ch)
        case.expects.append("expect align %d" % ch)
    epoch = {ch: (starts[ch][1] + at) & 0xFFFF for ch in starts}

    # Same settings, a shorter interval, an edge 40 epochs back taken
    # mid-dump, an edge ahead of the channel and another profile.
    case.loop(at, 30, cfgs[30])
    case.loop(at, 31, replace(cfgs[31], coh_len=10))
    case.loop(at, 32, replace(cfgs[32], edge_epoch=(cfgs[32].edge_epoch -
                                                   40) & 0xFFFF), delay=5)
    case.loop(at, 33, replace(cfgs[33], edge_epoch=aligned_edge(
        (starts[33][0], epoch[33]), 300)))
    case.loop(at, 34, replace(cfgs[34], profile=1))
    for ch, first in ((30, at), (31, at), (32, at + 1), (33, at), (34, at)):
        case.expects.append("expect realign %d %d" % (ch, first))

    # Disabled and enabled again, 10 epochs later or before the next dump:
    # the enable reinitializes.
    case.loop(at, 35, replace(cfgs[35], enable=0))
    case.loop(at + 10, 35, cfgs[35])
    case.loop(at, 29, replace(cfgs[29], enable=0))
    case.loop(at, 29, cfgs[29])
    for ch, first in ((35, at + 10), (29, at)):
        case.expects.append("expect mode %d %d %d %d" % (ch, first, first,
                                                          MODE_FLL))
    case.option("lock_every", 50)
    return case


def case_edge(rng):
    """Edge epochs ahead of the channel, across the epoch wrap too."""
    case = Case("edge", 1500, rng)
    setup_profiles(case, rng)
    plan = ((36, 0, 20, None, 1), (37, 0, 20, (1 << 16) - 30, 45),
            (38, 1, 5, None, 3), (39, 0, 20, None, -30000),
            (44, 0, 20, 5, -20))
    for ch, pilot, length, arm_epoch, ahead in plan:
        start = start_channel(case, rng, ch, 45.0, length, pilot=pilot,
                              code_err=0.1, freq_err=50.0,
                              arm_epoch=arm_epoch)
        if pilot:
            edge = (start[1] + ahead) & 0xFFFF
        else:
            edge = aligned_edge(start, ahead)
        case.loop(0, ch, LoopCfg(enable=1, pilot=pilot, edge_valid=1,
                                 coh_len=length, edge_epoch=edge))
        case.expects.append("expect pullin %d 1200 0.05 0.1" % ch)
        case.expects.append("expect ontime %d" % ch)
        case.expects.append("expect align %d" % ch)
    case.option("lock_every", 50)
    return case


def case_lcnt(rng):
    """Profiles rewritten with a lower LCNT while counting, LCNT 0 and 1."""
    case = Case("lcnt", 1400, rng)
    case.prof(0, 0, loops.TRACK)
    counting = replace(loops.TRACK, f_th=0xFFFF, f_drop=0xFFFF)
    stuck = replace(loops.TRACK, f_th=0, p_th=0, f_drop=0xFFFF)
    fll, fll_pll, pll = MODE_FLL, MODE_FLL_PLL, MODE_PLL

    # FLL counting towards 250, lowered to 8.
    case.prof(0, 2, replace(counting, lock_cnt=250))
    case.prof(700, 2, replace(counting, lock_cnt=8))
    # FLL-assisted PLL counting towards 250, lowered to 8.
    case.prof(0, 3, replace(counting, p_th=0, lock_cnt=2))
    case.prof(200, 3, replace(counting, p_th=0xFFFF, lock_cnt=250))
    case.prof(900, 3, replace(counting, p_th=0xFFFF, lock_cnt=8))
    # LCNT 0 and 1: no switch without a qualifying interval, then a switch
    # at the first one.
    for index, lock_cnt, first in ((4, 0, 400), (5, 1, 500)):
        case.prof(0, index, replace(stuck, lock_cnt=lock_cnt))
        case.prof(first, index, replace(stuck, f_th=0xFFFF,
                                        lock_cnt=lock_cnt))
        case.prof(first + 400, index, replace(counting, p_th=0xFFFF,
                                              lock_cnt=lock_cnt))

    for ch, profile in ((40, 2), (41, 3), (42, 4), (43, 5)):
        start = start_channel(case, rng, ch, 45.0, 20, code_err=0.05,
                              freq_err=5.0)
        case.loop(0, ch, track_cfg(rng, 20, start, profile))
        case.expects.append("expect ontime %d" % ch)
    case.expects += [
        "expect mode 40 0 699 %d" % fll,
        "expect lowered 40 2",
        "expect step 40 700 %d %d" % (fll, fll_pll),
        "expect mode 41 100 899 %d" % fll_pll,
        "expect lowered 41 3",
        "expect step 41 900 %d %d" % (fll_pll, pll),
        "expect mode 42 0 399 %d" % fll,
        "expect step 42 400 %d %d" % (fll, fll_pll),
        "expect mode 42 460 799 %d" % fll_pll,
        "expect step 42 800 %d %d" % (fll_pll, pll),
        "expect mode 43 0 499 %d" % fll,
        "expect step 43 500 %d %d" % (fll, fll_pll),
        "expect mode 43 560 899 %d" % fll_pll,
        "expect step 43 900 %d %d" % (fll_pll, pll)]
    case.option("lock_every", 50)
    return case


JITTER_CN0 = (35.0, 40.0, 45.0)
JITTER_PER_CN0 = 4
JITTER_ROUNDS = 14000


def case_jitter(rng):
    """Tracking profile at 35, 40 and 45 dB-Hz for the jitter targets."""
    case = Case("jitter", JITTER_ROUNDS, rng)
    case.prof(0, 0, loops.TRACK)
    ch = 0
    for cn0 in JITTER_CN0:
        for _ in range(JITTER_PER_CN0):
            start = start_channel(case, rng, ch, cn0, loops.TRACK_LENGTH,
                                 code_err=rng.uniform(-0.1, 0.1),
                                 freq_err=rng.uniform(-5, 5))
            case.loop(0, ch, track_cfg(rng, loops.TRACK_LENGTH, start))
            case.expects.append("expect jitter %d %g" % (ch, cn0))
            case.expects.append("expect ontime %d" % ch)
            ch += 1
    case.option("lock_every", 500)
    return case


def case_edge_port(rng):
    """Edges from the lock monitor: of the channel's tag (used at its next
    dump), of an old tag (dropped), replaced by a newer one, discarded by a
    LOOP command, arriving while the channel's dump is processed, and
    followed by a tag change."""
    case = Case("edge_port", 900, rng)
    setup_profiles(case, rng)
    at = 300
    starts = {}
    for ch in range(50, 57):
        starts[ch] = start_channel(case, rng, ch, 45.0, 20, code_err=0.05,
                                   freq_err=5.0)
        # No edge yet: every epoch closes an interval of one.
        case.loop(0, ch, LoopCfg(enable=1, edge_valid=0, coh_len=20))
        case.expects.append("expect close_period %d 10 %d 1 0" % (ch, at - 1))

    def bit_edge(ch, ahead):
        return aligned_edge((starts[ch][0], (starts[ch][1] + at) & 0xFFFF),
                            ahead)

    tags = {ch: case.tags[ch] for ch in starts}
    # Channel 50: an edge of its tag, used at the next dump.
    edge = bit_edge(50, -40)
    case.edge(at, 50, tags[50], edge)
    case.expects.append("expect close_period 50 %d %d 20 %d" % (
        at + 20, case.rounds - 1, edge))
    # Channel 51: an edge of another tag is dropped.
    case.edge(at, 51, (tags[51] - 1) & 0xFF, bit_edge(51, -40))
    case.expects.append("expect close_period 51 %d %d 1 0" % (
        at, case.rounds - 1))
    # Channel 52: a LOOP command after the edge discards it.
    case.edge(at, 52, tags[52], bit_edge(52, -40))
    case.loop(at, 52, LoopCfg(enable=1, edge_valid=0, coh_len=20))
    case.expects.append("expect close_period 52 %d %d 1 0" % (
        at, case.rounds - 1))
    # Channel 53: two edges before one dump, the newer one is used.
    case.edge(at, 53, tags[53], bit_edge(53, -40) + 7)
    edge = bit_edge(53, -20)
    case.edge(at, 53, tags[53], edge)
    case.expects.append("expect close_period 53 %d %d 20 %d" % (
        at + 20, case.rounds - 1, edge))
    # Channel 54: an edge 3 cycles after its dump was taken applies from
    # its next dump.
    edge = bit_edge(54, -60)
    case.edge(at, 54, tags[54], edge, delay=3)
    case.expects.append("expect close_period 54 %d %d 20 %d" % (
        at + 21, case.rounds - 1, edge))
    # Channel 55: a tag change before the next dump drops the edge.
    case.edge(at, 55, tags[55], bit_edge(55, -40))
    case.retag(at, 55)
    case.expects.append("expect close_period 55 %d %d 1 0" % (
        at + 1, case.rounds - 1))
    # Channel 56: an edge during the dump, then a LOOP command that
    # realigns to another edge; the LOOP command wins.
    case.edge(at, 56, tags[56], bit_edge(56, -40), delay=2)
    edge = bit_edge(56, 0)
    case.loop(at + 1, 56, LoopCfg(enable=1, edge_valid=1, coh_len=20,
                                  edge_epoch=edge))
    case.expects.append("expect close_period 56 %d %d 20 %d" % (
        at + 21, case.rounds - 1, edge))
    case.option("lock_every", 50)
    return case


CASES = dict(pullin=case_pullin, coherent=case_coherent, skips=case_skips,
             backpressure=case_backpressure, burst=case_burst,
             random=case_random, realign=case_realign, edge=case_edge,
             lcnt=case_lcnt, jitter=case_jitter, edge_port=case_edge_port)


def main():
    if len(sys.argv) != 4 or sys.argv[1] not in CASES:
        sys.exit("usage: tlp_cases.py {%s} SEED OUT_FILE" % "|".join(CASES))
    rng = random.Random("%s-%s" % (sys.argv[1], sys.argv[2]))
    CASES[sys.argv[1]](rng).write(sys.argv[3])


if __name__ == "__main__":
    main()
