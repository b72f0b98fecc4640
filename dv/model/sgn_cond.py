"""Conditioner model: blanking, DC removal and AGC statistics of one band.

Inputs are arrays of arrived raw samples (-8..7) in order of arrival. Gaps do
not matter here, because every rule counts arrived samples.
"""

from dataclasses import dataclass, field

import numpy as np

BLANK_DELAY = 16
FE_MIN = -8
FE_MAX = 7
DC_FRAC_W = 16


def saturated(raw_i, raw_q):
    """Saturation flag of each arrived sample."""
    raw_i = np.asarray(raw_i)
    raw_q = np.asarray(raw_q)
    return ((raw_i == FE_MIN) | (raw_i == FE_MAX) |
            (raw_q == FE_MIN) | (raw_q == FE_MAX))


def blank_flags(raw_i, raw_q, enable, run_min, hold):
    """Blank flag of each arrived sample.

    A sample is blanked inside a run of at least ``run_min`` consecutive
    saturated samples, and within the ``hold`` samples after its end.
    """
    sat = saturated(raw_i, raw_q)
    count = len(sat)
    out = np.zeros(count, dtype=bool)
    if not enable:
        return out
    position = 0
    while position < count:
        if not sat[position]:
            position += 1
            continue
        end = position
        while end < count and sat[end]:
            end += 1
        if end - position >= run_min:
            out[position:min(count, end + hold)] = True
        position = end
    return out


def dc_remove(raw, blank, enable, shift, mean=0):
    """Conditioned output of one component and the final mean.

    ``y = x - ((m + 2**15) >> 16)`` and ``m += ((x << 16) - m) >> k`` for
    every sample that is not blanked. Blanked samples output zero and leave
    ``m``. Returns (outputs as int array, final mean).
    """
    raw = np.asarray(raw, dtype=np.int64)
    out = np.zeros(len(raw), dtype=np.int64)
    half = 1 << (DC_FRAC_W - 1)
    for position, value in enumerate(raw.tolist()):
        if blank[position]:
            continue
        if not enable:
            out[position] = value
            continue
        out[position] = value - ((mean + half) >> DC_FRAC_W)
        mean = mean + (((value << DC_FRAC_W) - mean) >> shift)
    return out, mean


@dataclass
class BandCfg:
    """Conditioner settings of one band (fields of ``fe_cfg_t``)."""

    dc_en: int = 0
    dc_k: int = 1
    blank_en: int = 0
    blank_r: int = 1
    blank_h: int = 0


def condition(raw_i, raw_q, cfg):
    """Conditioned (i, q, blank) arrays of one band, in arrival order.

    Sample n leaves the conditioner when sample ``n + 16`` arrives, so only
    the first ``len - 16`` outputs exist at the end of a stream; the caller
    trims them.
    """
    blank = blank_flags(raw_i, raw_q, cfg.blank_en, cfg.blank_r,
                        cfg.blank_h)
    out_i, _ = dc_remove(raw_i, blank, cfg.dc_en, cfg.dc_k)
    out_q, _ = dc_remove(raw_q, blank, cfg.dc_en, cfg.dc_k)
    return out_i, out_q, blank


@dataclass
class AgcWindow:
    """One closed AGC window of a band (``agc_band_t``)."""

    bins: list = field(default_factory=lambda: [0, 0, 0, 0])
    sat: int = 0
    blank: int = 0
    power: int = 0


def agc_bin(value):
    """Magnitude bin of one raw component."""
    magnitude = abs(int(value))
    if magnitude <= 1:
        return 0
    if magnitude <= 3:
        return 1
    if magnitude <= 5:
        return 2
    return 3


def agc_windows(raw_i, raw_q, blank, log2_window, blank_at_decision=False):
    """Closed AGC windows over a stream that starts with a window.

    Every count of a sample falls in the window of its own position in the
    stream, as the specification counts samples when they leave the delay
    line. ``blank_at_decision`` instead counts a blanked sample in the window
    in which its decision is made (when sample ``n + 16`` arrives); it is kept
    only to show that the two readings differ.
    """
    size = 1 << max(4, min(24, log2_window))
    raw_i = np.asarray(raw_i, dtype=np.int64)
    raw_q = np.asarray(raw_q, dtype=np.int64)
    sat = saturated(raw_i, raw_q)
    windows = []
    count = len(raw_i)
    blank_when = np.nonzero(np.asarray(blank))[0]
    if blank_at_decision:
        blank_when = blank_when + BLANK_DELAY
    for start in range(0, count - size + 1, size):
        stop = start + size
        window = AgcWindow()
        for component in (raw_i[start:stop], raw_q[start:stop]):
            for value in component.tolist():
                window.bins[agc_bin(value)] += 1
        window.sat = int(np.count_nonzero(sat[start:stop]))
        window.blank = int(np.count_nonzero((blank_when >= start) &
                                            (blank_when < stop)))
        window.power = int(np.sum(raw_i[start:stop] ** 2 +
                                  raw_q[start:stop] ** 2))
        windows.append(window)
    return windows
