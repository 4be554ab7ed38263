#!/usr/bin/env python3
"""Coarse CAF of the reference model against a NumPy double-precision correlation."""

import argparse
import subprocess
import sys
import tempfile
from pathlib import Path

import numpy as np

import sacq_tools

FS = 16.368e6
SAMPLES_PER_MS = 16368
N = 2048
IF_STEP = 0x40000000
STEP_250HZ = 65600
LIMIT_DB = 0.5

# every entry of the 3-bit carrier table has a squared magnitude of 5
TABLE_POWER = 5.0

# defaults of the scaling registers
SCALE_CODE = 0x000
SCALE_SIGNAL = 0x000
SCALE_INVERSE = 0x03F
PROD_SHIFT = 7
POWER_SHIFT = 7

WINDOW = np.ceil(1023 * np.arange(N) / 128).astype(int)


def gold_code(prn):
    taps = [(2, 6), (3, 7), (4, 8), (5, 9), (1, 9), (2, 10), (1, 8), (2, 9), (3, 10), (2, 3), (3, 4), (5, 6),
            (6, 7), (7, 8), (8, 9), (9, 10), (1, 4), (2, 5), (3, 6), (4, 7), (5, 8), (6, 9), (1, 3), (4, 6),
            (5, 7), (6, 8), (7, 9), (8, 10), (1, 6), (2, 7), (3, 8), (4, 9)][prn - 1]
    g1 = [1] * 10
    g2 = [1] * 10
    bits = []
    for _ in range(1023):
        bits.append(g1[9] ^ g2[taps[0] - 1] ^ g2[taps[1] - 1])
        g1 = [g1[2] ^ g1[9]] + g1[:9]
        g2 = [g2[1] ^ g2[2] ^ g2[5] ^ g2[7] ^ g2[8] ^ g2[9]] + g2[:9]
    return np.array(bits)


def values(codes):
    return (1 - 2 * ((codes >> 1) & 1)) * (1 + 2 * (codes & 1))


COS_TABLE = np.array([2, 1, -1, -2, -2, -1, 1, 2])
SIN_TABLE = np.array([1, 2, 2, 1, -1, -2, -2, -1])


def numpy_cell(v, prn, m, center, d, lag, carrier):
    """Double-precision CAF of row d at one lag, summed over m blocks."""
    chips = 1 - 2 * gold_code(prn)
    code = np.add.reduceat(chips[np.arange(SAMPLES_PER_MS) // 16].astype(float), WINDOW)
    code_spectrum = np.conj(np.fft.fft(code))
    # exact: an ideal carrier at the row's NCO frequency, as the requirement reads
    # table: the model's own set NCO, 3-bit tables and bin rotation, which
    # leaves only the transform, multiply and detector arithmetic to compare
    if carrier == "table":
        step = (IF_STEP + (center + 2 * (d & 1)) * STEP_250HZ) % 2**32
        rotation = (d - 1) // 2 if d & 1 else d // 2
    else:
        step = (IF_STEP + (center + 2 * d) * STEP_250HZ) % 2**32
        rotation = 0
    total = 0.0
    for block in range(m):
        n = block * SAMPLES_PER_MS + np.arange(SAMPLES_PER_MS)
        phase = n.astype(np.int64) * step % 2**32
        if carrier == "table":
            octant = phase >> 29
            mixed = v[n] * (COS_TABLE[octant] - 1j * SIN_TABLE[octant]) / np.sqrt(TABLE_POWER)
        else:
            mixed = v[n] * np.exp(-2j * np.pi * phase / 2.0**32)
        spectrum = np.roll(np.fft.fft(np.add.reduceat(mixed, WINDOW)), -rotation)
        correlation = np.fft.ifft(spectrum * code_spectrum) * N
        total += abs(correlation[lag]) ** 2
    return total


def read_truth(path):
    fields = {}
    for line in Path(path).read_text().splitlines():
        words = line.split()
        if words and words[0] == "prn":
            fields = {words[i]: float(words[i + 1]) for i in range(0, len(words) - 1, 2)}
    return fields


def read_cells(path):
    rows = {}
    for line in Path(path).read_text().splitlines():
        words = line.split()
        rows[int(words[0])] = np.array([int(w) for w in words[1:]])
    return rows


def trial(folder, seed, prn, center, doppler, cn0, m, carrier, noise):
    samples = folder / f"s{seed}.bin"
    truth_path = folder / f"s{seed}.truth"
    cells_path = folder / f"s{seed}.cells"
    sacq_tools.run("sacq_siggen", ["--seed", seed, "--ms", m, "--signal", f"prn={prn},doppler={doppler},cn0={cn0}",
                                   "--out", samples, "--truth", truth_path] + ([] if noise else ["--no-noise"]),
                    capture_output=True)
    truth = read_truth(truth_path)
    sacq_tools.run("sacq_model", ["job", "--samples", samples, "--prn", prn, "--m", m, "--rows", 21,
                                  "--cells", cells_path, "--center", center], capture_output=True)
    cells = read_cells(cells_path)

    d = int(np.clip(np.round((truth["doppler"] - 250.0 * center) / 500.0), -10, 10))
    lag = int(np.round(truth["delay"] * N / SAMPLES_PER_MS)) % N
    total_shift = (bin(SCALE_CODE).count("1") + bin(SCALE_SIGNAL).count("1") + PROD_SHIFT
                   + bin(SCALE_INVERSE).count("1"))
    # undo the schedule, product and power shifts and the table gain
    model = cells[d][lag] * 2.0 ** (2 * total_shift + POWER_SHIFT) / TABLE_POWER

    v = values(np.fromfile(samples, dtype=np.uint8).astype(int))
    reference = numpy_cell(v, prn, m, center, d, lag, carrier)
    return d, lag, truth, 10 * np.log10(model / reference)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--cn0", type=float, default=40.0)
    parser.add_argument("--m", type=int, default=4)
    parser.add_argument("--seeds", type=int, nargs="+", default=[7101, 7102, 7103, 7104, 7105, 7106, 7107, 7108])
    parser.add_argument("--centers", type=int, nargs="+", default=[0, 3],
                        help="job centers in 250 Hz steps, taken in turn by seed")
    parser.add_argument("--dopplers", type=float, nargs="+", help="signal Doppler from the job center, Hz",
                        default=[-4980.0, -3730.0, -2115.0, -260.0, 0.0, 845.0, 2500.0, 4120.0])
    parser.add_argument("--carrier", choices=["exact", "table"], default="exact",
                        help="exact carrier at the row frequency (the requirement), or the model's "
                             "3-bit tables with bin rotation (the datapath alone)")
    parser.add_argument("--no-noise", action="store_true")
    args = parser.parse_args()

    passed = failed = 0
    worst = 0.0
    with tempfile.TemporaryDirectory(prefix="caf_check") as name:
        folder = Path(name)
        for index, seed in enumerate(args.seeds):
            for doppler in args.dopplers:
                prn = 1 + (seed + index * 7 + int(abs(doppler))) % 32
                center = args.centers[index % len(args.centers)]
                d, lag, truth, difference = trial(folder, seed, prn, center, doppler + 250.0 * center, args.cn0,
                                                  args.m, args.carrier, not args.no_noise)
                ok = abs(difference) <= LIMIT_DB
                worst = max(worst, abs(difference))
                residual = truth["doppler"] - 250.0 * center - 500.0 * d
                print(f"{'ok  ' if ok else 'FAIL'} seed {seed} prn {prn} center {center} doppler {truth['doppler']:.0f}"
                      f" delay {truth['delay']:.1f}"
                      f" row {d} (set {'B' if d & 1 else 'A'}, {residual:+.0f} Hz off) lag {lag}:"
                      f" model minus NumPy {difference:+.3f} dB")
                if ok:
                    passed += 1
                else:
                    failed += 1
    print(f"carrier {args.carrier}, {args.cn0} dB-Hz, M = {args.m}: largest difference {worst:.3f} dB, limit {LIMIT_DB} dB")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (subprocess.CalledProcessError, RuntimeError, KeyError, ValueError) as error:
        print(f"caf_check: {error}", file=sys.stderr)
        print("0 passed, 1 failed")
        sys.exit(1)
