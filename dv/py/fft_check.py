#!/usr/bin/env python3
"""Fixed-point transform of the reference model against NumPy's FFT."""

import argparse
import subprocess
import sys

import numpy as np

import sacq_tools

N = 2048
STAGES = 11
SCHEDULES = [0x000, 0x7FF, 0x03F, 0x555, 0x2AA, 0x7C0, 0x0F0, 0x001, 0x400]
RMS_FACTOR = 2.0


def bit_reverse(value):
    return int(format(value, "011b")[::-1], 2)


ORDER = np.array([bit_reverse(p) for p in range(N)])


def scaled(schedule, stage):
    return (schedule >> stage) & 1


def tolerance(schedule, largest_rail):
    """Worst-case and root-mean-square error per rail.

    A scaled stage adds up to 1/2 per rail (mean square 1/8) and halves what
    it receives, an unscaled stage doubles it, and a twiddle product adds a
    rounding of 1/2 plus the table's own rounding of the largest rail.
    """
    worst = 0.0
    variance = 0.0
    for stage in range(STAGES):
        if scaled(schedule, stage):
            worst = worst + 0.5
            variance = variance / 2.0 + 0.125
        else:
            worst = 2.0 * worst
            variance = 2.0 * variance
        if stage % 2 == 1 and stage < STAGES - 1:
            worst = worst * (1.0 + 3e-5) + 0.5 + largest_rail / 32768.0
            variance = variance + 1.0 / 12.0 + (largest_rail / 32768.0) ** 2 / 12.0
    return worst, np.sqrt(variance)


def growth(schedule, kind):
    """Largest magnitude of an intermediate value per unit of input."""
    largest = 1.0
    level = 1.0
    for stage in range(STAGES):
        factor = 2.0 if kind == "tone" else np.sqrt(2.0)
        if kind == "impulse":
            factor = 1.0
        level = level * factor / (2.0 if scaled(schedule, stage) else 1.0)
        largest = max(largest, level)
    return largest


def frames(schedule, generator):
    impulse = np.zeros(N, complex)
    impulse[37] = 20000 - 9000j
    yield "impulse", impulse

    amplitude = min(16000.0, 30000.0 / growth(schedule, "tone"))
    n = np.arange(N)
    tone = np.round(amplitude * np.exp(2j * np.pi * 301 * n / N))
    yield "tone", tone

    # uniform input: rms is amplitude / sqrt(3) per rail, peaks kept under 4.5 rms
    amplitude = min(16000.0, 32767.0 / (4.5 * growth(schedule, "random")) * np.sqrt(3.0) / np.sqrt(2.0))
    noise = np.round(generator.uniform(-amplitude, amplitude, N)) + 1j * np.round(generator.uniform(-amplitude, amplitude, N))
    yield "random", noise


def model_transform(x, schedule, inverse):
    text = "".join(f"{int(v.real)} {int(v.imag)}\n" for v in x)
    arguments = ["fft", "--schedule", hex(schedule)] + (["--inverse"] if inverse else [])
    result = sacq_tools.run("sacq_model", arguments, input=text, capture_output=True, text=True)
    lines = result.stdout.split("\n")
    values = np.array([[int(word) for word in line.split()] for line in lines[:N]])
    if not lines[N].startswith("sat "):
        raise RuntimeError("model output lacks the saturation line")
    return values[:, 0] + 1j * values[:, 1], lines[N] == "sat 1"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seed", type=int, default=20)
    args = parser.parse_args()
    generator = np.random.default_rng(args.seed)
    passed = failed = 0

    for schedule in SCHEDULES:
        for inverse in (False, True):
            for kind, x in frames(schedule, generator):
                got, saturated = model_transform(x, schedule, inverse)
                exact = (np.fft.ifft(x) * N if inverse else np.fft.fft(x)) / 2.0 ** bin(schedule).count("1")
                want = exact[ORDER]
                error = np.concatenate([(got - want).real, (got - want).imag])
                largest_rail = max(np.abs(x.real).max(), np.abs(x.imag).max(), np.abs(want.real).max(), np.abs(want.imag).max())
                worst, rms = tolerance(schedule, largest_rail)
                max_error = np.abs(error).max()
                rms_error = np.sqrt(np.mean(error**2))
                ok = (not saturated) and max_error <= worst and rms_error <= RMS_FACTOR * rms
                name = f"schedule 0x{schedule:03x} {'inverse' if inverse else 'forward'} {kind}"
                print(
                    f"{'ok  ' if ok else 'FAIL'} {name}: max {max_error:.2f} (limit {worst:.2f}), "
                    f"rms {rms_error:.3f} (limit {RMS_FACTOR * rms:.3f}){' saturated' if saturated else ''}"
                )
                if ok:
                    passed += 1
                else:
                    failed += 1

    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (subprocess.CalledProcessError, RuntimeError) as error:
        print(f"fft_check: {error}", file=sys.stderr)
        print("0 passed, 1 failed")
        sys.exit(1)
