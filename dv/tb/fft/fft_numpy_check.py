#!/usr/bin/env python3
"""Check the frames that tb_fft dumps with +fft_dump against NumPy's FFT."""

import argparse
import math
import sys

import numpy as np

N = 2048
STAGES = 11
FULL_SCALE = 32768
# largest |W' - W| of the 17-bit twiddle table
TWIDDLE_ERROR = 0.70711 / FULL_SCALE
# one rounding of every rail, at most 0.5, over the whole frame
ROUNDING = 0.70711 * math.sqrt(N)


class DumpError(Exception):
    pass


def bit_reverse(value, bits=STAGES):
    result = 0
    for b in range(bits):
        result |= ((value >> b) & 1) << (bits - 1 - b)
    return result


REVERSED = np.array([bit_reverse(p) for p in range(N)])


def read_frames(path):
    frames = []
    with open(path) as dump:
        lines = dump.read().splitlines()
    row = 0
    while row < len(lines):
        words = lines[row].split()
        if len(words) < 10 or words[0] != "frame" or words[2] != "schedule" or words[4] != "inverse" \
                or words[6] != "sat" or words[9] != "name":
            raise DumpError(f"{path}:{row + 1}: expected a frame header")
        header = {
            "number": int(words[1]),
            "schedule": int(words[3]),
            "inverse": int(words[5]) != 0,
            "model_sat": int(words[7]) != 0,
            "seen_sat": int(words[8]) != 0,
            "name": " ".join(words[10:]),
        }
        body = lines[row + 1:row + 1 + N]
        if len(body) != N:
            raise DumpError(f"{path}: frame {header['number']} has {len(body)} samples")
        try:
            values = np.array([[int(v) for v in line.split()] for line in body], dtype=np.int64)
        except ValueError as error:
            raise DumpError(f"{path}: frame {header['number']}: {error}") from error
        if values.shape != (N, 4):
            raise DumpError(f"{path}: frame {header['number']} rows must hold four values")
        header["input"] = values[:, 0] + 1j * values[:, 1]
        header["in_re"] = values[:, 0]
        header["in_im"] = values[:, 1]
        header["out_re"] = values[:, 2]
        header["out_im"] = values[:, 3]
        frames.append(header)
        row += 1 + N
    return frames


# A butterfly stage scales the l2 norm of the frame, and of any error in it, by sqrt(2), or by
# 1/sqrt(2) when the stage is scaled. Every rounding and the twiddle table add their own error.
def error_bound(schedule, signal):
    error = 0.0
    for s in range(STAGES):
        if (schedule >> s) & 1:
            signal = signal / math.sqrt(2) + ROUNDING
            error = error / math.sqrt(2) + ROUNDING
        else:
            signal *= math.sqrt(2)
            error *= math.sqrt(2)
        if s % 2 == 1 and s < STAGES - 1:
            error = error * (1 + TWIDDLE_ERROR) + ROUNDING + TWIDDLE_ERROR * signal
            signal = signal * (1 + TWIDDLE_ERROR) + ROUNDING
    return error


def float_reference(frame):
    scale = 2.0 ** -bin(frame["schedule"]).count("1")
    if frame["inverse"]:
        return np.fft.ifft(frame["input"]) * N * scale
    return np.fft.fft(frame["input"]) * scale


def twiddle_table():
    angle = 2 * np.pi * np.arange(N) / N
    re = FULL_SCALE * np.cos(angle)
    im = -FULL_SCALE * np.sin(angle)
    away = lambda v: (np.sign(v) * np.floor(np.abs(v) + 0.5)).astype(np.int64)
    return away(re), away(im)


TWIDDLE_RE, TWIDDLE_IM = twiddle_table()


def saturate(values):
    clipped = np.clip(values, -32768, 32767)
    return clipped, bool(np.any(clipped != values))


def exact_transform(in_re, in_im, schedule, inverse):
    re, im = (in_im.copy(), in_re.copy()) if inverse else (in_re.copy(), in_im.copy())
    saturated = False
    index = np.arange(N)
    for s in range(STAGES):
        h = 1024 >> s
        top = index[index % (2 * h) < h]
        a_re, a_im = re[top], im[top]
        b_re, b_im = re[top + h], im[top + h]
        if s % 2 == 1:
            turn = (top % (4 * h)) >= 2 * h
            b_re, b_im = np.where(turn, b_im, b_re), np.where(turn, -b_re, b_im)
        rails = [a_re + b_re, a_im + b_im, a_re - b_re, a_im - b_im]
        if (schedule >> s) & 1:
            rails = [(y + 1) >> 1 for y in rails]
        results = []
        for y in rails:
            y, clipped = saturate(y)
            saturated |= clipped
            results.append(y)
        re[top], im[top], re[top + h], im[top + h] = results
        if s % 2 == 1 and s < STAGES - 1:
            length = 4 * h
            exponent = (index % h) * np.array([0, 2, 1, 3])[(index % length) // h] * (N // length)
            c, d = TWIDDLE_RE[exponent], TWIDDLE_IM[exponent]
            new_re, clipped_re = saturate((re * c - im * d + 16384) >> 15)
            new_im, clipped_im = saturate((re * d + im * c + 16384) >> 15)
            saturated |= clipped_re or clipped_im
            re, im = new_re, new_im
    if inverse:
        re, im = im, re
    return re, im, saturated


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("dump", help="fft_frames.txt written by tb_fft with +fft_dump")
    parser.add_argument("--exact", action="store_true",
                        help="also recompute every frame with the specified integer arithmetic, bit for bit")
    args = parser.parse_args(argv)

    try:
        frames = read_frames(args.dump)
    except (OSError, DumpError) as error:
        print(f"fft_numpy_check: {error}")
        return 1
    if not frames:
        print("fft_numpy_check: the dump holds no frame")
        return 1

    failures = 0
    compared = 0
    skipped = 0
    exact_compared = 0
    worst_ratio = 0.0
    for frame in frames:
        label = (f"frame {frame['number']} ({frame['name']}, schedule 0x{frame['schedule']:03x}, "
                 f"{'inverse' if frame['inverse'] else 'forward'})")
        output = frame["out_re"] + 1j * frame["out_im"]
        natural = np.empty(N, dtype=complex)
        natural[REVERSED] = output

        if args.exact:
            re, im, saturated = exact_transform(frame["in_re"], frame["in_im"], frame["schedule"], frame["inverse"])
            differ = int(np.count_nonzero((re != frame["out_re"]) | (im != frame["out_im"])))
            exact_compared += 1
            if differ or saturated != frame["seen_sat"]:
                failures += 1
                first = int(np.argmax((re != frame["out_re"]) | (im != frame["out_im"]))) if differ else -1
                print(f"FAIL {label}: {differ} samples differ from the integer arithmetic"
                      + (f", first at position {first}: seen ({frame['out_re'][first]}, {frame['out_im'][first]}),"
                         f" expected ({re[first]}, {im[first]})" if differ else "")
                      + f"; saturation seen {int(frame['seen_sat'])}, expected {int(saturated)}")

        if frame["model_sat"] or frame["seen_sat"]:
            skipped += 1
            continue
        reference = float_reference(frame)
        error = float(np.linalg.norm(natural - reference))
        bound = error_bound(frame["schedule"], float(np.linalg.norm(frame["input"])))
        ratio = error / bound
        worst_ratio = max(worst_ratio, ratio)
        compared += 1
        if error > bound:
            failures += 1
            print(f"FAIL {label}: error norm {error:.1f} above the bound {bound:.1f}")

    print(f"fft_numpy_check: {compared} frames within their bound (worst at {worst_ratio:.3f} of it), "
          f"{skipped} saturated frames left to the bit-exact check"
          + (f", {exact_compared} frames checked bit for bit" if args.exact else ""))
    if compared == 0:
        print("fft_numpy_check: no frame without saturation was compared")
        return 1
    print(f"{len(frames) - failures} passed, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
