"""Check the FFT model against numpy.fft.fft in double precision.

Usage: fft_model_check.py SEED

Scaled by 2^M and read in bit-reversed order, the model output must stay
within an error bound derived from its rounding. The bound holds only while
nothing saturates, so every frame here is checked to saturate nowhere.

ERROR BOUND

Each level is compared with the exact level: halved butterfly (a 4-point DFT
over 2, which is unitary) and exact twiddle (|W| = 1). With delta =
2^-14 / sqrt(2) the largest error of one twiddle, a level adds per sample at
most:

* halving, 0 or 1/2 per component of t, so sqrt(2)/2 per t, and after the
  butterfly sqrt(2) per sample (at most 1 in root mean square, because the
  2-point butterfly is sqrt(2) times a unitary map),
* the twiddle quantization, at most (|u| + sqrt(2)) * delta, with |u| at
  most sqrt(2) times the largest component of u that the model saw,
* the twiddle rounding, at most 1/2 per component, so sqrt(2)/2.

The exact level is linear. It preserves the root mean square of an incoming
error and at most doubles its largest sample. After M levels the root mean
square error is at most M times the per-level root mean square bound, and
the largest error at most (2^M - 1) times the per-level largest bound.
"""

import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
import sgn_fft  # noqa: E402

DELTA = 2.0**-14 / math.sqrt(2)


def error_bounds(levels, u_peak):
    """(largest, root mean square) error bound in output units."""
    twiddle_error = (u_peak * math.sqrt(2) + math.sqrt(2)) * DELTA + math.sqrt(2) / 2
    largest = math.sqrt(2) * (1 + DELTA) + twiddle_error
    rms = 1.0 * (1 + DELTA) + twiddle_error
    return largest * (2**levels - 1), rms * levels


def check_frames(name, re, im, results):
    """Compare the model with numpy on frames whose last axis is N."""
    size = re.shape[-1]
    log2n = size.bit_length() - 1
    levels = log2n // 2
    stats = {}
    out_re, out_im = sgn_fft.fft_r22(re, im, stats=stats)
    if stats["saturated"]:
        print(f"model {name}: {stats['saturated']} saturated components, bound does not apply")
        results["failed"] += 1
        return
    model = (out_re + 1j * out_im)[..., sgn_fft.bitrev_array(log2n)]
    reference = np.fft.fft(re + 1j * im, axis=-1) / 2**levels
    error = np.abs(model - reference)
    largest = error.max()
    rms = np.sqrt(np.mean(error**2, axis=-1)).max()
    signal = np.sqrt(np.mean(np.abs(reference) ** 2, axis=-1)).min()
    bound_largest, bound_rms = error_bounds(levels, stats["u_peak"])
    ok = largest <= bound_largest and rms <= bound_rms
    print(f"model {name} N={size}: error largest {largest:.2f} (bound {bound_largest:.1f}), "
          f"rms {rms:.3f} (bound {bound_rms:.2f}), signal rms {signal:.1f}: "
          f"{'ok' if ok else 'FAILED'}")
    results["passed" if ok else "failed"] += 1


def scalar_transform(re, im):
    """The recursive block definition, one butterfly at a time in Python
    integers, to check the vectorized model bit for bit."""
    values = [[int(r), int(i)] for r, i in zip(re, im)]

    def sat(v):
        return min(max(v, -32768), 32767)

    def half(v):
        # a half rounds to the even neighbour: add bit 1 before the shift
        return (v + ((v >> 1) & 1)) >> 1

    def rotate(value, exponent, length):
        wr = round(16384 * math.cos(2 * math.pi * exponent / length))
        wi = round(-16384 * math.sin(2 * math.pi * exponent / length))
        ur, ui = value
        return [sat((ur * wr - ui * wi + 8192) >> 14), sat((ur * wi + ui * wr + 8192) >> 14)]

    def block(offset, length):
        if length == 1:
            return
        quarter = length // 4
        for n in range(quarter):
            a = [values[offset + n + k * quarter] for k in range(4)]
            t0 = [half(a[0][c] + a[2][c]) for c in range(2)]
            t1 = [half(a[1][c] + a[3][c]) for c in range(2)]
            t2 = [half(a[0][c] - a[2][c]) for c in range(2)]
            t3 = [half(a[1][c] - a[3][c]) for c in range(2)]
            minus_j = [t3[1], -t3[0]]
            u = [
                [sat(t0[c] + t1[c]) for c in range(2)],
                [sat(t0[c] - t1[c]) for c in range(2)],
                [sat(t2[c] + minus_j[c]) for c in range(2)],
                [sat(t2[c] - minus_j[c]) for c in range(2)],
            ]
            for k, exponent in enumerate((0, 2 * n, n, 3 * n)):
                values[offset + n + k * quarter] = rotate(u[k], exponent, length)
        for k in range(4):
            block(offset + k * quarter, quarter)

    block(0, len(values))
    return [v[0] for v in values], [v[1] for v in values]


def check_scalar(rng, results):
    failures = 0
    for size, amplitude in ((4, 32768), (16, 32768), (64, 3000), (256, 32768), (4096, 32768),
                            (4096, 50), (16384, 32768)):
        re = rng.integers(-amplitude, amplitude, size)
        im = rng.integers(-amplitude, amplitude, size)
        model_re, model_im = sgn_fft.fft_r22(re, im)
        scalar_re, scalar_im = scalar_transform(re, im)
        differ = np.count_nonzero((model_re != scalar_re) | (model_im != scalar_im))
        print(f"model scalar N={size} amplitude {amplitude}: {differ} positions differ")
        failures += differ != 0
    results["passed" if not failures else "failed"] += 1


def check_helpers(results):
    failures = []
    for log2n in (2, 4, 12, 14):
        table = sgn_fft.bitrev_array(log2n)
        scalar = [sgn_fft.bitrev(q, log2n) for q in range(0, 1 << log2n, 37)]
        if list(table[::37]) != scalar:
            failures.append(f"bitrev_array({log2n}) differs from bitrev")
        if sorted(table) != list(range(1 << log2n)):
            failures.append(f"bitrev_array({log2n}) is not a permutation")
        if any(table[table] != np.arange(1 << log2n)):
            failures.append(f"bitrev_array({log2n}) is not an involution")
    if sgn_fft.bitrev(1, 14) != 8192 or sgn_fft.bitrev(0b110, 4) != 0b0110:
        failures.append("bitrev of single values")
    for length in (4096, 16384):
        if sgn_fft.twiddle(0, length) != (16384, 0):
            failures.append(f"W^0 of L={length} is not (16384, 0)")
        if sgn_fft.twiddle(length // 4, length) != (0, -16384):
            failures.append(f"W^(L/4) of L={length} is not -j")
        if sgn_fft.twiddle(length // 8, length) != (11585, -11585):
            failures.append(f"W^(L/8) of L={length} is not (11585, -11585)")
    for failure in failures:
        print(f"model helpers: {failure}")
    print(f"model helpers: {'ok' if not failures else 'FAILED'}")
    results["passed" if not failures else "failed"] += 1


def main():
    seed = int(sys.argv[1]) if len(sys.argv) > 1 else 1
    rng = np.random.default_rng(seed)
    results = {"passed": 0, "failed": 0}
    check_helpers(results)
    check_scalar(rng, results)

    # Every 4^M up to 16,384, random components
    for levels in range(1, 8):
        size = 4**levels
        amplitude = 8000
        re = rng.integers(-amplitude, amplitude + 1, (4, size))
        im = rng.integers(-amplitude, amplitude + 1, (4, size))
        check_frames(f"random {amplitude}", re, im, results)

    for size in (4096, 16384):
        levels = size.bit_length() // 2

        # Small amplitude, where the rounding matters most
        re = rng.integers(-40, 41, (3, size))
        im = rng.integers(-40, 41, (3, size))
        check_frames("random 40", re, im, results)

        # Impulses
        positions = [0, 1, size // 2 + 3, size - 1, int(rng.integers(size))]
        re = np.zeros((len(positions), size), dtype=np.int64)
        im = np.zeros_like(re)
        for row, position in enumerate(positions):
            re[row, position] = 30000
            im[row, position] = -20000
        check_frames("impulse", re, im, results)

        # Tones between bins, every output bin small enough not to saturate
        n = np.arange(size)
        tones = []
        for frequency in (3.0, 17.25, size / 3 + 0.5):
            phase = 2 * np.pi * frequency * n / size
            tones.append((np.rint(200 * np.cos(phase)), np.rint(200 * np.sin(phase))))
        re = np.array([tone[0] for tone in tones], dtype=np.int64)
        im = np.array([tone[1] for tone in tones], dtype=np.int64)
        check_frames("tone", re, im, results)

    print(f"{results['passed']} passed, {results['failed']} failed")
    return 0 if results["failed"] == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
