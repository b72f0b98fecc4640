"""Engine case: a noise-free C/A signal built with galois must peak in the
prompt tap of the channel armed at its code phase."""

import numpy as np

import gnss_codes as ref
from engine_stim import BLOCK_LEN, Case, model
from test_lfsr import ca_settings

AMPLITUDE = 10
RATE = (1 << 32) // 6  # C/A at six samples per chip
SIGNAL_START = 1000 + 12 * BLOCK_LEN + 21
PRNS = (1, 3, 19)


def build(seed):
    case = Case("ca_peak", seed)
    codes = {prn: ref.ca_code(prn) for prn in PRNS}

    def signal(band, indices):
        chips = ((indices - SIGNAL_START) * RATE) >> 32
        value = 1 - 2 * codes[PRNS[0] if band == 0 else PRNS[1]][
            chips % ref.CA_LEN].astype(np.int64)
        value = np.where(indices >= SIGNAL_START, value * AMPLITUDE, 0)
        return value, np.zeros(len(indices), dtype=np.int64)

    case.signal = signal
    case.add_blocks(420)
    period = (ref.CA_LEN << 48) // RATE
    # Slot 0 and 1 match the signal of their band, slot 2 is the wrong PRN
    # and slot 3 is the right PRN half a code period off.
    plans = ((0, PRNS[0], 0), (1, PRNS[1], 0), (2, PRNS[2], 0),
             (3, PRNS[0], 3069))
    for slot, prn, shift in plans:
        lfsr1, lfsr2 = ca_settings(prn)
        cfg = model.ChanCfg(src=0, band=slot % 2 if slot < 2 else 0,
                            len_m1=ref.CA_LEN - 1, lfsr1=lfsr1, lfsr2=lfsr2,
                            half_narrow=128, half_wide=256)
        arm = model.ChanArm(target=(SIGNAL_START + shift) << 16,
                            period=period, epoch=100, code_rate=RATE)
        case.assign(slot, 0, 20 + slot * 9, cfg)
        case.arm(slot, 0, 24 + slot * 9, arm)
    case.peak = {0: True, 1: True, 2: False, 3: False}
    return case
