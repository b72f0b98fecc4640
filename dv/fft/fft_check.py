"""Compare the FFT testbench output with the model.

Usage: fft_check.py OUT_DIR

Reads OUT_DIR/frames.npz from fft_cases.py and OUT_DIR/out.txt from the
testbench. The testbench writes one line per output sample:

  o RUN RE IM FIRST LAST LATENCY

with LATENCY the cycles since the valid input that produced it (-1 when no
input was due one), and one line per finished run:

  r RUN INPUTS

A run of F frames and one flush frame gives (F + 1) x N inputs. The first
N - 1 give no output and every later one gives one, so the run has F x N + 1
outputs, which are every position of its F frames and position 0 of the
flush frame.
"""

import sys
from collections import defaultdict
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
import sgn_fft  # noqa: E402

REPORT_LIMIT = 8


def main():
    out_dir = Path(sys.argv[1])
    data = np.load(out_dir / "frames.npz")
    sizes = [16384 if large else 4096 for large in data["runs"]]
    outputs = defaultdict(list)
    inputs = {}
    unparsed = 0
    for line in (out_dir / "out.txt").read_text().splitlines():
        fields = line.split()
        if len(fields) == 7 and fields[0] == "o":
            outputs[int(fields[1])].append([int(v) for v in fields[2:]])
        elif len(fields) == 3 and fields[0] == "r":
            inputs[int(fields[1])] = int(fields[2])
        else:
            unparsed += 1

    passed = 0
    failed = 0
    if unparsed:
        print(f"fft check: {unparsed} unparsed lines in out.txt")
        failed += 1
    stray = sum(len(lines) for run, lines in outputs.items() if not 0 <= run < len(sizes))
    if stray:
        print(f"fft check: {stray} outputs outside every run")
        failed += 1
    latencies = defaultdict(set)
    for run, size in enumerate(sizes):
        re = data[f"run{run}_re"]
        im = data[f"run{run}_im"]
        labels = data[f"run{run}_labels"]
        frames = re.shape[0]
        expected_re, expected_im = sgn_fft.fft_r22(re, im)
        expected_re = expected_re.reshape(-1)
        expected_im = expected_im.reshape(-1)
        seen = np.array(outputs.get(run, []), dtype=np.int64).reshape(-1, 5)
        due = frames * size - (size - 1)
        tag = f"run {run} (N={size})"

        # Counts
        if inputs.get(run) != frames * size:
            print(f"{tag}: testbench reports {inputs.get(run)} inputs, stimulus has {frames * size}")
            failed += 1
        if seen.shape[0] != due:
            print(f"{tag}: {seen.shape[0]} outputs, expected {due}")
            failed += 1
        else:
            passed += 1

        # Samples, frame by frame
        count = min(seen.shape[0], due)
        position = np.arange(count) % size
        wrong_data = (seen[:count, 0] != expected_re[:count]) | (seen[:count, 1] != expected_im[:count])
        wrong_first = seen[:count, 2] != (position == 0)
        wrong_last = seen[:count, 3] != (position == size - 1)
        reported = 0
        for frame in range((count + size - 1) // size):
            part = slice(frame * size, min((frame + 1) * size, count))
            bad_data = np.flatnonzero(wrong_data[part])
            bad_marks = np.flatnonzero(wrong_first[part] | wrong_last[part])
            if bad_data.size == 0 and bad_marks.size == 0:
                passed += 1
                continue
            failed += 1
            print(f"{tag} frame {frame} ({labels[frame]}): {bad_data.size} samples differ, "
                  f"o_first/o_last wrong at {bad_marks.size} positions")
            for q in list(bad_data[:3]) + list(bad_marks[:2]):
                if reported >= REPORT_LIMIT:
                    break
                reported += 1
                k = frame * size + q
                print(f"  position {q}: expected ({expected_re[k]}, {expected_im[k]}) "
                      f"first {int(q == 0)} last {int(q == size - 1)}, "
                      f"seen ({seen[k, 0]}, {seen[k, 1]}) first {seen[k, 2]} last {seen[k, 3]}")
        latencies[size].update(int(v) for v in seen[:, 4])

    # One fixed latency per size, from the valid input that pushed the output
    for size, values in sorted(latencies.items()):
        if len(values) == 1 and min(values) > 0:
            print(f"N={size}: every output {min(values)} cycles after its input")
            passed += 1
        else:
            shown = sorted(values)[:6]
            print(f"N={size}: output latency not fixed, seen {shown}{' ...' if len(values) > 6 else ''}")
            failed += 1

    print(f"fft check {out_dir.name}: {passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
