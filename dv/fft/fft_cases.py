"""Stimulus of the FFT testbench.

Usage: fft_cases.py CASE SEED OUT_DIR

Writes OUT_DIR/stim.txt for the testbench and OUT_DIR/frames.npz with the
input frames of every run, which fft_check.py transforms with the model.

Every stimulus line holds four integers:

* ``1 IDLE LARGE 0``: wait until the previous run has delivered all its
  outputs, leave IDLE cycles, then pulse i_clear with i_large = LARGE,
* ``0 GAP RE IM``: GAP cycles without i_valid, then one valid sample.

A run is a clear followed by its frames and one more frame that pushes the
last frame out.
"""

import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
import sgn_fft  # noqa: E402

COS = [round(7 * math.cos(2 * math.pi * (2 * p + 1) / 32)) for p in range(16)]
SIN = [round(7 * math.sin(2 * math.pi * (2 * p + 1) / 32)) for p in range(16)]
CODE_AMP = 127
SIZES = {True: 16384, False: 4096}


# FRAME KINDS
def impulse(size, position, value):
    re = np.zeros(size, dtype=np.int64)
    im = np.zeros(size, dtype=np.int64)
    re[position], im[position] = value
    return re, im


def uniform(rng, size, low, high):
    return rng.integers(low, high + 1, size), rng.integers(low, high + 1, size)


def extremes(rng, size):
    """Components drawn from -32768 and 32767 only, so sat() acts often."""
    choice = np.array([-32768, 32767])
    return choice[rng.integers(0, 2, size)], choice[rng.integers(0, 2, size)]


def replica(rng, size, boc=False):
    """A +-127 code replica with a random chip sequence, about 4 samples a chip."""
    rate = int(rng.integers(2**30 - 2**20, 2**30 + 2**20))
    fraction = (rate >> 1) + rate * np.arange(size, dtype=np.int64)
    chip = fraction >> 32
    bits = rng.integers(0, 2, int(chip[-1]) + 1)
    negative = bits[chip] == 1
    if boc:
        negative ^= ((fraction >> 31) & 1) == 1
    re = np.where(negative, -CODE_AMP, CODE_AMP).astype(np.int64)
    return re, np.zeros(size, dtype=np.int64)


def wiped(rng, size, first_sample, rate, code=None, lag=0):
    """Ring samples (-7..7) wiped by psi = j * rate, as a forward frame.

    With a code, the samples hold that code delayed by lag under noise.
    """
    d_i = rng.normal(0.0, 2.0, size)
    d_q = rng.normal(0.0, 2.0, size)
    if code is not None:
        d_i += 1.5 * np.roll(np.sign(code), lag)
    d_i = np.clip(np.rint(d_i), -7, 7).astype(np.int64)
    d_q = np.clip(np.rint(d_q), -7, 7).astype(np.int64)
    j = first_sample + np.arange(size, dtype=np.int64)
    psi = (j * rate) % 2**32
    c = psi >> 28
    cos = np.array(COS)[c]
    sin = np.array(SIN)[c]
    return d_i * cos + d_q * sin, d_q * cos - d_i * sin


def inverse_input(x, s, prod_shift, log2n):
    """Input of an inverse frame: (yr, -yi) of position bitrev(m) at m."""
    xr, xi = x
    sr, si = s
    pr = xr * sr + xi * si
    pi = xi * sr - xr * si
    r = (1 << (prod_shift - 1)) if prod_shift else 0
    yr = np.clip((pr + r) >> prod_shift, -32767, 32767)
    yi = np.clip((pi + r) >> prod_shift, -32767, 32767)
    order = sgn_fft.bitrev_array(log2n)
    return yr[order], -yi[order]


def frame_set(rng, size, flavour):
    """The frames of one run, as (label, re, im)."""
    log2n = size.bit_length() - 1
    frames = []
    positions = [0, 1, size // 4 + 3, size // 2, size - 1, int(rng.integers(2, size - 1))]
    values = [(32767, 0), (-32768, -32768), (12345, -321), (0, 32767), (-1, 1), (20000, 20000)]
    if flavour == 1:
        positions = positions[::-1]
    for position, value in zip(positions, values):
        frames.append((f"impulse {value} at {position}",) + impulse(size, position, value))
    frames.append(("full scale",) + uniform(rng, size, -32768, 32767))
    frames.append(("full scale",) + uniform(rng, size, -32768, 32767))
    frames.append(("extremes",) + extremes(rng, size))
    frames.append(("small 16",) + uniform(rng, size, -16, 16))
    frames.append(("small 1",) + uniform(rng, size, -1, 1))

    # Acquisition frames: replica, forward frames and inverse frames
    code = replica(rng, size, boc=flavour == 1)
    spectrum = sgn_fft.fft_r22(*code)
    frames.append(("replica",) + code)
    for index, prod_shift in enumerate((0, 3)):
        rate = int(rng.integers(0, 2**32))
        forward = wiped(rng, size, index * size, rate, code[0], lag=int(rng.integers(size)))
        frames.append((f"wiped rate {rate:#x}",) + forward)
        product = inverse_input(sgn_fft.fft_r22(*forward), spectrum, prod_shift, log2n)
        frames.append((f"inverse prod_shift {prod_shift}",) + product)
    return frames


# BUBBLES
def gaps(rng, size, mode):
    """Bubble cycles before every sample of one frame."""
    if mode == "none":
        return np.zeros(size, dtype=np.int64)
    if mode == "alternate":
        return np.ones(size, dtype=np.int64)
    if mode == "pairs":
        return (np.arange(size) % 2 == 0).astype(np.int64)
    if mode == "sparse":
        return rng.integers(0, 4, size) * (rng.random(size) < 0.3)
    if mode == "bursts":
        result = np.zeros(size, dtype=np.int64)
        starts = rng.random(size) < 0.003
        result[starts] = rng.integers(20, 400, int(starts.sum()))
        return result
    raise ValueError(mode)


BUBBLE_MODES = ["sparse", "alternate", "none", "bursts", "pairs"]


# CASES
def build_case(name):
    """List of runs: (large, idle before clear, bubbles, frames)."""
    if name == "b2b":
        return [(True, 8, False, 0), (False, 8, False, 0), (True, 8, False, 1)]
    if name == "bubbles":
        return [(False, 3, True, 1), (True, 50, True, 0), (False, 1, True, 0)]
    raise ValueError(f"unknown case {name}")


def main():
    name, seed, out_dir = sys.argv[1], int(sys.argv[2]), Path(sys.argv[3])
    out_dir.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng([seed, sum(map(ord, name))])
    arrays = {}
    lines = []
    runs = build_case(name)
    for run, (large, idle, bubbles, flavour) in enumerate(runs):
        size = SIZES[large]
        frames = frame_set(rng, size, flavour)
        if flavour == 1:
            frames.append(("flush random",) + uniform(rng, size, -32768, 32767))
        else:
            frames.append(("flush zeros",) + impulse(size, 0, (0, 0)))
        re = np.array([frame[1] for frame in frames], dtype=np.int64)
        im = np.array([frame[2] for frame in frames], dtype=np.int64)
        arrays[f"run{run}_re"] = re
        arrays[f"run{run}_im"] = im
        arrays[f"run{run}_labels"] = np.array([frame[0] for frame in frames])
        lines.append(f"1 {idle} {int(large)} 0")
        for index in range(len(frames)):
            if bubbles:
                gap = gaps(rng, size, BUBBLE_MODES[(index + run) % len(BUBBLE_MODES)])
                gap[0] = int(rng.integers(0, 300)) if index % 3 else 0
            else:
                gap = np.zeros(size, dtype=np.int64)
            for cycles, real, imag in zip(gap, re[index], im[index]):
                lines.append(f"0 {cycles} {real} {imag}")
    arrays["runs"] = np.array([int(run[0]) for run in runs])
    np.savez(out_dir / "frames.npz", **arrays)
    (out_dir / "stim.txt").write_text("\n".join(lines) + "\n")
    print(f"fft case {name}: {len(runs)} runs, {sum(1 for line in lines if line[0] == '0')} samples")


if __name__ == "__main__":
    main()
