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
TURNED_LATENCY = 51
FLAT_LATENCY = 23


def sat16(value):
    return max(-32768, min(32767, value))


def trunc_div(a, b):
    q = abs(a) // abs(b)
    return q if (a >= 0) == (b >= 0) else -q


def wrap16(value):
    return (value + 32768) % 65536 - 32768


def angle(re, im):
    return math.atan2(im, re) / (2 * math.pi) * 65536 if (re or im) else 0.0


SINE = [math.floor(16384 * math.sin(2 * math.pi * i / 1024) + 0.5) for i in range(1024)]


def slope_of(a_cross, count, span):
    gain = trunc_div((count - 1) << 24, span)
    return max(-SLOPE_MAX, min(SLOPE_MAX, trunc_div(a_cross * gain, 1 << 16)))


def turned_sum(freqs, values, log2n, slope):
    """Pilots summed in eight bands of N/8, each band turned by the slope at its centre.

    Bands 4 + p and 3 - p have opposite centres and are turned together, rounded once.
    """
    size = 1 << log2n
    width = size // 8
    bands = [[0, 0] for _ in range(8)]
    for k, (re, im) in zip(freqs, values):
        band = (k + size // 2) // width
        bands[band][0] += re
        bands[band][1] += im
    t_re = t_im = 0
    for pair in range(4):
        upper, lower = bands[4 + pair], bands[3 - pair]
        turn = (slope * (2 * pair + 1) * size // 16) % (1 << 24)
        phase = ((turn + (1 << 13)) >> 14) % 1024
        c = SINE[(phase + 256) % 1024]
        s = SINE[phase]
        fold = (upper[0] + lower[0], upper[1] + lower[1])
        difference = (upper[0] - lower[0], upper[1] - lower[1])
        t_re += (fold[0] * c + difference[1] * s + (1 << 13)) >> 14
        t_im += (fold[1] * c - difference[0] * s + (1 << 13)) >> 14
    return t_re, t_im


def offset_sum(freqs, log2n):
    size = 1 << log2n
    width = size // 8
    return sum((k + size // 2) % width - width // 2 for k in freqs)


def estimate(a_turned, slope, count, offsets):
    return wrap16(a_turned - trunc_div(slope * offsets, 256 * count)), slope


def main():
    rng = random.Random(99)
    lines = []
    cases = [0, 1, 2, 3, 4, 8, 16, 4, 6, 64, 256, 2, 12, 4]
    # window errors in samples on the default layout (N, d), past the 1.23 samples at which
    # the plain pilot sum vanishes
    window_errors = [(2048, 1.0), (2048, 1.27), (2048, -1.6), (2048, 2.0), (64, 1.27), (64, -1.9), (2048, 5.0),
                     (2048, 7.5), (2048, 8.5), (2048, -12.0)]
    cases += [None] * len(window_errors)
    for symbol, count in enumerate(cases):
        phase = rng.uniform(-0.5, 0.5)
        if count is None:
            size, error = window_errors[symbol - len(cases) + len(window_errors)]
            half = size * 13 // 32
            side = max(2, size // 32)
            offsets = [math.floor((j + 0.5) * half / side + 0.5) for j in range(side)]
            freqs = sorted([-f for f in offsets] + offsets)
            count = len(freqs)
            slope_turns = -error / size
        else:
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
        log2n = size.bit_length() - 1
        values = []
        for k in freqs:
            amplitude = rng.uniform(0.5, 1.5) * 4096
            v = amplitude * cmath.exp(2j * math.pi * (phase + k * slope_turns))
            v += complex(rng.gauss(0, 40), rng.gauss(0, 40))
            values.append((sat16(round(v.real)), sat16(round(v.imag))))
        c_re = c_im = 0
        for p in range(1, len(values)):
            (xr, xi), (yr, yi) = values[p], values[p - 1]
            c_re += (xr * yr + xi * yi + 2048) >> 12
            c_im += (xi * yr - xr * yi + 2048) >> 12
        span = freqs[-1] - freqs[0] if freqs else 0
        offsets = offset_sum(freqs, log2n)
        a_cross = angle(c_re, c_im)
        results = set()
        centre = (0, 0)
        if count >= 2 and span != 0:
            for dc in range(-ANGLE_TOLERANCE, ANGLE_TOLERANCE + 1):
                slope = slope_of(wrap16(round(a_cross) + dc), count, span)
                a_turned = angle(*turned_sum(freqs, values, log2n, slope))
                for ds in range(-ANGLE_TOLERANCE, ANGLE_TOLERANCE + 1):
                    results.add(estimate(wrap16(round(a_turned) + ds), slope, count, offsets))
                if dc == 0:
                    centre = estimate(wrap16(round(a_turned)), slope, count, offsets)
        else:
            # no slope, so the cpe is the angle of the plain sum
            a_sum = angle(sum(v[0] for v in values), sum(v[1] for v in values))
            results = {(wrap16(round(a_sum) + ds), 0) for ds in range(-ANGLE_TOLERANCE, ANGLE_TOLERANCE + 1)}
            centre = (wrap16(round(a_sum)), 0)
        if count == 0:
            results = {(0, 0)}
            centre = (0, 0)
            latency = 1
        elif count >= 2 and span != 0:
            latency = TURNED_LATENCY
        else:
            latency = FLAT_LATENCY
        slopes = [s for _, s in results]
        cpe_tol = max(abs(wrap16(c - centre[0])) for c, _ in results)
        slope_tol = max(abs(s - centre[1]) for s in slopes)
        # the slope must be near the truth while it is in range, the cpe while the window error is at
        # most 5 samples, and from 10 to 14 samples the cpe is half a turn off, as the chapter states
        if count >= 2 and span and abs(slope_turns) < 1 / 64:
            assert abs(centre[1] - slope_turns * (1 << 24)) < 0.02 * (1 << 24) / max(1, span / (count - 1)), symbol
            window_error = abs(slope_turns) * size
            flip = 32768 if 10 <= window_error <= 14 else 0
            if window_error <= 5 or flip:
                assert abs(wrap16(centre[0] - round(phase * 65536) - flip)) < 1200, (symbol, centre, phase)
        lines.append(f"symbol {symbol} {count} {int(count == 0)} {centre[0]} {cpe_tol} {centre[1]} {slope_tol} {latency} "
                     f"{log2n}")
        for k, (re, im) in zip(freqs, values):
            lines.append(f"pilot {k} {re} {im}")
    with open("pilot_vectors.txt", "w") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
