"""Loop, lock and template settings of the lock loop testbench.

Usage: lock_settings.py OUT_FILE

The C/A loop profile is the tracking profile of ``dv/tlp/tlp_loops.py``. The
E1 profile is designed here the same way for a 4 ms pilot epoch closed at
every epoch (coherent length 1): a second-order PLL, an FLL on the pairs of
consecutive epochs for pull-in and a first-order carrier-aided DLL whose gain
is scaled for the BOC(1,1) early-minus-late slope. The outage settings of the
C/A lock profile come from ``lock_detector.py``.

The file holds one setting per line, as the testbench reads it:
``loop_prof INDEX HEX``, ``lock_prof INDEX HEX``, ``tmpl INDEX HEX`` and
``value NAME HEX``.
"""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "tlp"))
sys.path.insert(0, os.path.join(HERE, "..", "model"))

import tlp_loops as loops  # noqa: E402
from sgn_tlp import Profile  # noqa: E402

SAMPLE_RATE = 61.38e6
RATE_ONE = 2.0 ** 32
RATIO_ONE = 2.0 ** 15
E1_EPOCH_S = 4e-3
E1_EPOCH_SAMPLES = 245520
E1_HALF_NARROW = 26  # 0.1 chip, in 1/256 chip
E1_HALF_WIDE = 128  # 0.5 chip

LOOP_CA = 0
LOOP_E1 = 1
LOOP_PILOT = 2
LOCK_CA = 0
LOCK_E1 = 1


# E1 LOOP PROFILE
def e1_profile(bandwidth=10.0, fll_gain=0.3, dll_bandwidth=1.0):
    """Second-order PLL, FLL and first-order DLL closed every 4 ms epoch."""
    scale = RATE_ONE / E1_EPOCH_SAMPLES  # cycles per epoch to mantissa units
    omega = bandwidth / 0.53
    k1 = 1.414 * omega * E1_EPOCH_S
    k2 = omega ** 2 * E1_EPOCH_S * E1_EPOCH_S
    # BOC(1,1) near the main peak: D = 3e / (1 - 3h) for half spacing h.
    half = E1_HALF_NARROW / 256.0
    code_scale = (1.0 - 3.0 * half) / 3.0 * 2.0 ** 48 / (RATIO_ONE * E1_EPOCH_SAMPLES)
    kd1 = 4.0 * dll_bandwidth * E1_EPOCH_S
    return Profile(k1=loops.coef_for(k1 * scale), k2=loops.coef_for(k2 * scale),
                   kf=loops.coef_for(fll_gain * scale),
                   kfa=loops.coef_for(0.05 * scale),
                   kd1=loops.coef_for(kd1 * code_scale),
                   **loops.TRACK_THRESHOLDS)


# C/A-timed pilot closed at every 1 ms epoch (coherent length 1): a
# second-order PLL of 10 Hz with the tracking profile's FLL, DLL and
# thresholds, for the pilots of the recovery flows.
PILOT = loops.pll_profile(10.0, 2, 1, fll_gain=0.3, assist_gain=0.05,
                          dll_bandwidth=1.0,
                          half_spacing=loops.TRACK_HALF_SPACING,
                          thresholds=loops.TRACK_THRESHOLDS)


# LOCK PROFILES (lock_prof_t, first field in the high bits)
LOCK_FIELDS = (("nw_m", 5), ("nw_k", 8), ("cn0_bias", 8), ("pli_th", 8),
               ("out_w", 6), ("out_n", 4), ("nf_k", 4), ("out_th", 16),
               ("hold_max", 8), ("bs_min", 6), ("bs_gap", 6),
               ("slip_th", 16), ("sp_w", 6), ("sp_n", 6), ("slew", 32))


def pack(fields, values):
    word = 0
    for name, width in fields:
        value = values[name]
        assert 0 <= value < (1 << width), (name, value)
        word = (word << width) | value
    return word


# Outage detection on 1 ms C/A epochs: ten reports per window, three low
# windows in a row, a window low below 2.6 noise floors per report.
CA_LOCK = dict(nw_m=20, nw_k=50, cn0_bias=120, pli_th=128, out_w=10, out_n=3,
               nf_k=8, out_th=416, hold_max=10, bs_min=10, bs_gap=6,
               slip_th=16384, sp_w=8, sp_n=6, slew=0)

# E1: 4 ms epochs, so a window of five reports is 20 ms. The side-peak test
# raises its action after three of four reports with a very early or very
# late tap above the prompt, and the re-center moves the code half a chip in
# one epoch.
E1_SLEW = int(round(0.5 * RATE_ONE / E1_EPOCH_SAMPLES))
E1_LOCK = dict(nw_m=1, nw_k=50, cn0_bias=96, pli_th=128, out_w=5, out_n=3,
               nf_k=8, out_th=400, hold_max=10, bs_min=10, bs_gap=6,
               slip_th=16384, sp_w=4, sp_n=3, slew=E1_SLEW)


# REQUEUE TEMPLATES (rec_tmpl_t, first field in the high bits)
TMPL_FIELDS = (("id", 8), ("size_16k", 1), ("k", 5), ("nbins", 7),
               ("nbins_warm", 7), ("excl", 5), ("prod_shift", 4),
               ("pwr_shift", 5), ("step", 32), ("th_noise", 16),
               ("th_second", 16), ("code_rate", 32), ("code_rate0", 32),
               ("period0", 40), ("per_aid", 32))

CA_TMPL = dict(id=0x51, size_16k=0, k=4, nbins=9, nbins_warm=21, excl=6,
               prod_shift=3, pwr_shift=12, step=0x0001_1175, th_noise=0x0140,
               th_second=0x0300, code_rate=0x3FF0_0000, code_rate0=0x0444_4444,
               period0=0xEFC4_0000, per_aid=156724663)
E1_TMPL = dict(id=0xE1, size_16k=1, k=2, nbins=5, nbins_warm=13, excl=4,
               prod_shift=2, pwr_shift=11, step=0x0000_8888, th_noise=0x0120,
               th_second=0x0280, code_rate=0x3FF0_0000, code_rate0=0x0444_4444,
               period0=0x3_BF10_0000, per_aid=626898652)

# RECOVERY SETTINGS
VALUES = dict(acq_if=0x0123_4567, l5_if=-0x0021_4000 & 0xFFFFFFFF,
              l5_code_rate0=0x2AAA_AAAB, l5_period0=0xEFC4_0000,
              l5_per_aid=0x0255_3EFD, aid_l5=0x239_E0D6, max_narrow=2,
              max_warm=1)


def main():
    if len(sys.argv) != 2:
        sys.exit(__doc__)
    lines = ["loop_prof %d %x" % (LOOP_CA, loops.TRACK.pack()),
             "loop_prof %d %x" % (LOOP_E1, e1_profile().pack()),
             "loop_prof %d %x" % (LOOP_PILOT, PILOT.pack()),
             "lock_prof %d %x" % (LOCK_CA, pack(LOCK_FIELDS, CA_LOCK)),
             "lock_prof %d %x" % (LOCK_E1, pack(LOCK_FIELDS, E1_LOCK)),
             "tmpl 0 %x" % pack(TMPL_FIELDS, CA_TMPL),
             "tmpl 1 %x" % pack(TMPL_FIELDS, E1_TMPL)]
    lines += ["value %s %x" % item for item in VALUES.items()]
    with open(sys.argv[1], "w") as out:
        out.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
