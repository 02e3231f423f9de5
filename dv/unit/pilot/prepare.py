"""Pilot tracker vectors with a known common phase and slope.

The sums, divisions and rounding follow the pilot tracker chapter exactly. The
angles are taken in floating point, and every angle within ANGLE_TOLERANCE of
it is accepted, so the expected results are ranges that the CORDIC must land in.
"""

import cmath
import math
import random

ANGLE_TOLERANCE = 3
SLOPE_MAX = (1 << 19) - 1


def sat16(value):
    return max(-32768, min(32767, value))


def trunc_div(a, b):
    q = abs(a) // abs(b)
    return q if (a >= 0) == (b >= 0) else -q


def wrap16(value):
    return (value + 32768) % 65536 - 32768


def angle(re, im):
    return math.atan2(im, re) / (2 * math.pi) * 65536 if (re or im) else 0.0


def estimate(a_sum, a_cross, count, span, freq_sum):
    if count >= 2 and span != 0:
        slope = max(-SLOPE_MAX, min(SLOPE_MAX, trunc_div(a_cross * (count - 1) * 256, span)))
        cpe = wrap16(a_sum - trunc_div(slope * freq_sum, 256 * count))
        return cpe, slope
    return wrap16(a_sum), 0


def main():
    rng = random.Random(99)
    lines = []
    cases = [0, 1, 2, 3, 4, 8, 16, 4, 6, 64, 256, 2, 12, 4]
    for symbol, count in enumerate(cases):
        phase = rng.uniform(-0.5, 0.5)
        size = rng.choice([64, 128, 512, 2048]) if count <= 32 else rng.choice([512, 2048])
        slope_turns = rng.uniform(-1, 1) / (4 * size)
        if symbol == 12:
            slope_turns = 0.2
        if count:
            freqs = sorted(rng.sample(range(-size // 2, size // 2), count))
        else:
            freqs = []
        if symbol == 11:
            freqs = [5, 5]
        if symbol == 12:
            freqs = list(range(-6, 6))
        values = []
        for k in freqs:
            amplitude = rng.uniform(0.5, 1.5) * 4096
            v = amplitude * cmath.exp(2j * math.pi * (phase + k * slope_turns))
            v += complex(rng.gauss(0, 40), rng.gauss(0, 40))
            values.append((sat16(round(v.real)), sat16(round(v.imag))))
        a_re = sum(v[0] for v in values)
        a_im = sum(v[1] for v in values)
        c_re = c_im = 0
        for p in range(1, len(values)):
            (xr, xi), (yr, yi) = values[p], values[p - 1]
            c_re += (xr * yr + xi * yi + 2048) >> 12
            c_im += (xi * yr - xr * yi + 2048) >> 12
        span = freqs[-1] - freqs[0] if freqs else 0
        freq_sum = sum(freqs)
        a_sum = angle(a_re, a_im)
        a_cross = angle(c_re, c_im)
        results = set()
        for ds in range(-ANGLE_TOLERANCE, ANGLE_TOLERANCE + 1):
            for dc in range(-ANGLE_TOLERANCE, ANGLE_TOLERANCE + 1):
                results.add(estimate(wrap16(round(a_sum) + ds), wrap16(round(a_cross) + dc), count, span,
                                     freq_sum))
        if count == 0:
            results = {(0, 0)}
            latency = 1
        elif count >= 2 and span != 0:
            latency = 35 if freq_sum == 0 else 48
        else:
            latency = 23
        slopes = [s for _, s in results]
        centre = estimate(wrap16(round(a_sum)), wrap16(round(a_cross)), count, span, freq_sum)
        cpe_tol = max(abs(wrap16(c - centre[0])) for c, _ in results)
        slope_tol = max(abs(s - centre[1]) for s in slopes)
        # the estimate must be near the truth when the slope is in range
        if count >= 2 and span and abs(slope_turns) < 1 / 64:
            assert abs(centre[1] - slope_turns * (1 << 24)) < 0.02 * (1 << 24) / max(1, span / (count - 1)), symbol
            assert abs(wrap16(centre[0] - round(phase * 65536))) < 1200, symbol
        lines.append(f"symbol {symbol} {count} {int(count == 0)} {centre[0]} {cpe_tol} {centre[1]} {slope_tol} {latency}")
        for k, (re, im) in zip(freqs, values):
            lines.append(f"pilot {k} {re} {im}")
    with open("pilot_vectors.txt", "w") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
