"""Radix-2^2 FFT of the acquisition engine, bit for bit.

The last axis holds a frame of N = 4^M samples in natural order, and leading
axes hold further frames. The output is in position order, so position q
holds frequency bitrev(q) scaled by 2^-M.
"""

import numpy as np

COMP_MIN = -32768
COMP_MAX = 32767
TW_FRAC = 14


def bitrev(q, log2n):
    """q with its log2n low bits reversed."""
    result = 0
    for _ in range(log2n):
        result = (result << 1) | (q & 1)
        q >>= 1
    return result


def bitrev_array(log2n):
    """bitrev of 0 .. 2^log2n - 1 as an int64 array."""
    q = np.arange(1 << log2n, dtype=np.int64)
    result = np.zeros_like(q)
    for _ in range(log2n):
        result = (result << 1) | (q & 1)
        q >>= 1
    return result


def twiddle(e, L):
    """Twiddle W^e of a block of length L, components in 2^-14."""
    e = np.asarray(e, dtype=np.float64)
    angle = 2 * np.pi * e / L
    wr = np.rint(2.0**TW_FRAC * np.cos(angle)).astype(np.int64)
    wi = np.rint(-(2.0**TW_FRAC) * np.sin(angle)).astype(np.int64)
    if wr.ndim == 0:
        return int(wr), int(wi)
    return wr, wi


def _sat(value, stats):
    clipped = np.clip(value, COMP_MIN, COMP_MAX)
    if stats is not None:
        stats["saturated"] += int(np.count_nonzero(clipped != value))
    return clipped


def _half(value):
    return (value + ((value >> 1) & 1)) >> 1


def _level(re, im, L, stats):
    """One radix-2^2 level over every block of length L, in place."""
    shape = re.shape
    quarter = L // 4
    re = re.reshape(shape[:-1] + (shape[-1] // L, 4, quarter))
    im = im.reshape(shape[:-1] + (shape[-1] // L, 4, quarter))
    a0r, a1r, a2r, a3r = (re[..., i, :] for i in range(4))
    a0i, a1i, a2i, a3i = (im[..., i, :] for i in range(4))

    # Halved sums and differences
    t0r, t0i = _half(a0r + a2r), _half(a0i + a2i)
    t1r, t1i = _half(a1r + a3r), _half(a1i + a3i)
    t2r, t2i = _half(a0r - a2r), _half(a0i - a2i)
    t3r, t3i = _half(a1r - a3r), _half(a1i - a3i)

    # Butterfly with -j on t3
    ur = [t0r + t1r, t0r - t1r, t2r + t3i, t2r - t3i]
    ui = [t0i + t1i, t0i - t1i, t2i - t3r, t2i + t3r]
    if stats is not None:
        peak = max(int(np.abs(v).max(initial=0)) for v in ur + ui)
        stats["u_peak"] = max(stats["u_peak"], peak)
    ur = [_sat(v, stats) for v in ur]
    ui = [_sat(v, stats) for v in ui]

    # Twiddles W^0, W^2n, W^n, W^3n
    n = np.arange(quarter, dtype=np.int64)
    out_re = np.empty_like(re)
    out_im = np.empty_like(im)
    for index, factor in enumerate((0, 2, 1, 3)):
        wr, wi = twiddle(factor * n, L)
        prod_re = ur[index] * wr - ui[index] * wi + (1 << (TW_FRAC - 1))
        prod_im = ur[index] * wi + ui[index] * wr + (1 << (TW_FRAC - 1))
        out_re[..., index, :] = _sat(prod_re >> TW_FRAC, stats)
        out_im[..., index, :] = _sat(prod_im >> TW_FRAC, stats)
    return out_re.reshape(shape), out_im.reshape(shape)


def fft_r22(re, im, stats=None):
    """Transform the frames on the last axis; returns (re, im) in position order.

    With a dict ``stats``, its "saturated" entry counts the components that
    any sat() clamped, and "u_peak" is the largest |component| of u before
    sat().
    """
    re = np.array(re, dtype=np.int64)
    im = np.array(im, dtype=np.int64)
    if re.shape != im.shape:
        raise ValueError("re and im differ in shape")
    size = re.shape[-1]
    log2n = size.bit_length() - 1
    if size < 4 or size != 1 << log2n or log2n % 2:
        raise ValueError(f"frame length {size} is not a power of 4")
    for part in (re, im):
        if part.size and (part.min() < COMP_MIN or part.max() > COMP_MAX):
            raise ValueError("input component outside 16 bits")
    if stats is not None:
        stats.setdefault("saturated", 0)
        stats.setdefault("u_peak", 0)
    length = size
    while length > 1:
        re, im = _level(re, im, length, stats)
        length //= 4
    return re, im
