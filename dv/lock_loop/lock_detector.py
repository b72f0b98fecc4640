"""Statistics of the lock monitor's outage detector for C/A channels.

The detector of the interface specification (Lock monitor, Noise floor and
Outage and hold-off) is run here in NumPy on synthesized prompt and noise
tap powers, with the integer arithmetic of the specification: the tap power
``(I^2 + Q^2) >> 16``, the noise floor ``nf`` in 2^-8 with its growing time
constant, windows of ``out_w`` reports and ``out_n`` low windows in a row.
The accumulators are synthesized the way the testbench does it: carrier
table gain 7.07 and 2 LSB of noise per sample and component, so the noise on
one component of a 1 ms accumulator has a standard deviation of
2 * 7.07 * sqrt(61,380).

For each candidate setting it prints the probability that a window of a
tracked channel at 35 dB-Hz is low, the expected false declarations per
100,000 epochs (windows nearly independent, so p^out_n per window), and the
loss latency at 40 dB-Hz over outages that start at a random time. It is an
estimate used to choose the lock profile. The targets are measured by the
RTL runs of ``make test-lock_false`` and ``make test-lock_outage``.

Usage: lock_detector.py [trials]
"""

import sys

import numpy as np

SAMPLE_RATE = 61.38e6
EPOCH_SAMPLES = 61380
GAIN = 7.07
SIGMA = 2.0
ACC_SIGMA = SIGMA * GAIN * np.sqrt(EPOCH_SAMPLES)
WARMUP = 300  # reports before the window under test, nf settled

# (out_w, out_n, threshold in noise floors per report)
CANDIDATES = ((10, 3, 2.0), (10, 3, 2.5), (10, 3, 2.6), (9, 3, 2.5),
              (9, 3, 2.7), (8, 4, 2.5), (8, 4, 2.25), (12, 2, 2.5),
              (7, 4, 2.5))


def amplitude(cn0_dbhz):
    """Signal amplitude of one component of a 1 ms prompt accumulator."""
    per_sample = np.sqrt(2.0 * SIGMA ** 2 * 10.0 ** (cn0_dbhz / 10.0) /
                         SAMPLE_RATE)
    return per_sample * GAIN * EPOCH_SAMPLES


def tap_power(rng, signal):
    """Report power of a tap with the given signal amplitude (array)."""
    phase = rng.uniform(0.0, 2.0 * np.pi, signal.shape)
    i = np.rint(signal * np.cos(phase) + ACC_SIGMA * rng.standard_normal(signal.shape))
    q = np.rint(signal * np.sin(phase) + ACC_SIGMA * rng.standard_normal(signal.shape))
    return (i.astype(np.int64) ** 2 + q.astype(np.int64) ** 2) >> 16


def noise_floor(noise, nf_k):
    """nf after every report, reports along axis 1."""
    nf = np.zeros(noise.shape[0], dtype=np.int64)
    out = np.empty(noise.shape, dtype=np.int64)
    for count in range(noise.shape[1]):
        shift = min(int(min(count, 255)).bit_length(), nf_k)
        nf = nf + (((noise[:, count] << 8) - nf) >> shift)
        out[:, count] = nf
    return out


def low_probability(rng, cn0, out_w, out_th, nf_k, windows):
    """Probability that a window of a tracked channel is low."""
    per_row = 40
    rows = max(1, windows // per_row)
    length = WARMUP + per_row * out_w
    prompt = tap_power(rng, np.full((rows, length), amplitude(cn0)))
    noise = tap_power(rng, np.zeros((rows, length)))
    nf = noise_floor(noise, nf_k)
    total = prompt[:, WARMUP:].reshape(rows, per_row, out_w).sum(axis=2)
    floor = nf[:, WARMUP + out_w - 1::out_w]
    return np.mean((total << 12) < out_th * floor)


def latency(rng, cn0, out_w, out_n, out_th, nf_k, trials):
    """Loss latency in ms after outages at random times, NaN when missed."""
    horizon = 60 + (out_n + 2) * out_w
    phase = rng.integers(0, out_w, trials)  # report of the window at the outage
    start = rng.uniform(0.0, 1.0, trials)  # fraction of that epoch before it
    before = WARMUP + phase
    length = WARMUP + out_w + horizon
    index = np.arange(length)[None, :]
    fraction = np.clip((before[:, None] + start[:, None]) - index, 0.0, 1.0)
    prompt = tap_power(rng, amplitude(cn0) * fraction)
    noise = tap_power(rng, np.zeros((trials, length)))
    nf = noise_floor(noise, nf_k)
    result = np.full(trials, np.nan)
    sums = np.zeros(trials, dtype=np.int64)
    count = np.zeros(trials, dtype=np.int64)
    for report in range(length):
        sums += prompt[:, report]
        if (report + 1) % out_w:
            continue
        low = (sums << 12) < out_th * nf[:, report]
        count = np.where(low, count + 1, 0)
        lost = (count >= out_n) & np.isnan(result) & (report >= before)
        result[lost] = report + 1 - (before[lost] + start[lost])
        count[lost] = -10 ** 6
        sums[:] = 0
    return result


def main():
    trials = int(sys.argv[1]) if len(sys.argv) > 1 else 20000
    rng = np.random.default_rng(1)
    nf_k = 8
    print("noise per component %.0f, prompt power at 35 dB-Hz %.2f and at "
          "40 dB-Hz %.2f times the noise" %
          (ACC_SIGMA, amplitude(35.0) ** 2 / (2 * ACC_SIGMA ** 2) + 1.0,
           amplitude(40.0) ** 2 / (2 * ACC_SIGMA ** 2) + 1.0))
    print("%5s %5s %6s %10s %12s %8s %8s %8s %10s %6s" %
          ("out_w", "out_n", "out_th", "p_low(35)", "false/1e5", "lat max",
           "lat p99", "lat mean", "P(>40 ms)", "missed"))
    for out_w, out_n, factor in CANDIDATES:
        out_th = int(round(16 * factor * out_w))
        p_low = low_probability(rng, 35.0, out_w, out_th, nf_k, trials * 10)
        false_rate = p_low ** out_n / out_w * 1e5
        lat = latency(rng, 40.0, out_w, out_n, out_th, nf_k, trials)
        found = lat[~np.isnan(lat)]
        print("%5d %5d %6d %10.2e %12.3g %8.2f %8.2f %8.2f %10.2e %6d" %
              (out_w, out_n, out_th, p_low, false_rate, found.max(),
               np.percentile(found, 99), found.mean(), np.mean(found > 40.0),
               np.isnan(lat).sum()))


if __name__ == "__main__":
    main()
