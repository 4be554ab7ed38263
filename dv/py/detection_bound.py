#!/usr/bin/env python3
"""Detection with one fine candidate on the true cell, bit-exact and in double precision."""

import argparse
import subprocess
import sys
import tempfile
from pathlib import Path

import numpy as np

import sacq_tools
from caf_check import TABLE_POWER, gold_code, values

FS = 16.368e6
F_RF = 1575.42e6
SAMPLES_PER_MS = 16368
CHIP_RATE = 1.023e6
STEP_250HZ = 65600
FINE_ROWS = 3
FINE_TAPS = 35
TARGET = 95.0


def circular_distance(a, b):
    d = (a - b) % SAMPLES_PER_MS
    return int(np.ceil(min(d, SAMPLES_PER_MS - d) - 1e-9))


def numpy_fine(v, prn, m, start, center, if_step):
    """Fine sums over 3 rows by 35 taps with an exact carrier and code rate."""
    chips = 1.0 - 2.0 * gold_code(prn)
    n = np.arange(m * SAMPLES_PER_MS)
    if_hz = if_step / 2.0**32 * FS
    sums = np.zeros((FINE_ROWS, FINE_TAPS))
    for e in range(FINE_ROWS):
        doppler = (center + e - 1) * 250.0
        # the table's squared magnitude keeps the sums in the units of the noise figure
        mixed = v * np.sqrt(TABLE_POWER) * np.exp(-2j * np.pi * (if_hz + doppler) * n / FS)
        rate = CHIP_RATE * (1.0 + doppler / F_RF) / FS
        for j in range(FINE_TAPS):
            replica = chips[np.floor((n - start - j) * rate).astype(np.int64) % 1023]
            blocks = (mixed * replica).reshape(m, SAMPLES_PER_MS).sum(axis=1)
            sums[e, j] = np.sum(np.abs(blocks) ** 2)
    # earliest in row then tap order among equal sums, as the fine bank
    row, tap = np.unravel_index(np.argmax(sums), sums.shape)
    return sums[row, tap], (start + tap) % SAMPLES_PER_MS, center + row - 1


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--count", type=int, default=200)
    parser.add_argument("--seed", type=int, default=1000)
    args = parser.parse_args()

    with tempfile.TemporaryDirectory(prefix="detection_bound") as name:
        folder = Path(name)
        run = sacq_tools.run("sacq_model", ["trials", "--count", args.count, "--seed", args.seed, "--bound", folder],
                             capture_output=True, text=True)
        lines = run.stdout.splitlines()
        bounds = [line.split() for line in lines if line.startswith("bound trial")]
        detection = [line for line in lines if line.startswith("detected")]
        if len(bounds) != args.count or len(detection) != 1:
            raise RuntimeError(f"the model gave {len(bounds)} bound lines of {args.count}")

        exact = numpy = 0
        for words in bounds:
            f = {words[i]: words[i + 1] for i in range(1, len(words) - 1, 2)}
            trial, prn, m = int(f["trial"]), int(f["prn"]), int(f["m"])
            delay, doppler = float(f["delay"]), float(f["doppler"])
            noise, threshold = int(f["noise"]), int(f["threshold"])
            v = values(np.fromfile(folder / f"trial_{trial}.bin", dtype=np.uint8).astype(int))
            if v.size != m * SAMPLES_PER_MS:
                raise RuntimeError(f"trial {trial}: snapshot of {v.size} samples")
            peak, phase, fine_doppler = numpy_fine(v, prn, m, int(f["start"]), int(f["center"]), int(f["if_step"]))
            hit = peak * 256 >= threshold * noise
            detected = hit and circular_distance(phase, delay) <= 3 and abs(fine_doppler * 250.0 - doppler) <= 250.0
            exact += int(f["detected"])
            numpy += detected
            ratio = int(f["peak"]) / noise if noise else 0.0
            print(f"trial {trial} prn {prn} delay {delay:.2f} doppler {doppler:.1f}: bit-exact {ratio:.3f}"
                  f" at {f['code_phase']} / {f['fine_doppler']} detected {f['detected']},"
                  f" NumPy {peak / noise if noise else 0.0:.3f} at {phase} / {fine_doppler} detected {int(detected)}")

    count = args.count
    print(detection[0])
    print(f"bound, one candidate on the true cell, bit-exact fine step: {exact} of {count} ({100.0 * exact / count:.1f}%)")
    print(f"bound, one candidate on the true cell, NumPy exact carrier: {numpy} of {count} ({100.0 * numpy / count:.1f}%)")
    ok = 100.0 * exact / count >= TARGET
    print(f"target {TARGET:.0f}%: the bit-exact bound {'reaches' if ok else 'does not reach'} it")
    print(f"{1 if ok else 0} passed, {0 if ok else 1} failed")
    return 0 if ok else 1


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (subprocess.CalledProcessError, RuntimeError, KeyError, ValueError) as error:
        print(f"detection_bound: {error}", file=sys.stderr)
        print("0 passed, 1 failed")
        sys.exit(1)
