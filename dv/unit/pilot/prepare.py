"""Pilot tracker vectors and their expected corrections.

The expected cpe and slope follow the pilot tracker chapter bit for bit, with the
pilot angles from the CORDIC rules of the library chapter. A symbol line also
carries the slope and phase that the pilots were made with, so the testbench can
measure the error of the design's own output.
"""

import math
import random

import numpy as np

SLOPE_MAX = (1 << 19) - 1
POST_LATENCY = 38
NONE_LATENCY = 2
SNR_DB = 10.0
SNR_SYMBOLS = 200
AMPLITUDE = 4096

# atan(2^-i) / (2 pi) x 2^48 from the library chapter, i = 0 to 15
ATAN48 = [0x200000000000, 0x12e4051d9df3, 0x09fb385b5ee4, 0x051111d41dde, 0x028b0d430e59, 0x0145d7e15904,
          0x00a2f61e5c28, 0x00517c5511d4, 0x0028be5346d1, 0x00145f2ebb31, 0x000a2f980092, 0x000517cc14a8,
          0x00028be60ce0, 0x000145f306c1, 0x0000a2f9836b, 0x0000517cc1b7]


def cordic_angle(x, y, in_w=16, angle_w=16, iterations=16, xy_guard=4, angle_guard=4):
    if x == 0 and y == 0:
        return 0
    z_w = angle_w + angle_guard
    steps = [(t + (1 << (47 - z_w))) >> (48 - z_w) for t in ATAN48[:iterations]]
    if x < 0:
        big_x, big_y, acc = -x << xy_guard, -y << xy_guard, 1 << (z_w - 1)
    else:
        big_x, big_y, acc = x << xy_guard, y << xy_guard, 0
    for i in range(iterations):
        if big_y >= 0:
            big_x, big_y, acc = big_x + (big_y >> i), big_y - (big_x >> i), acc + steps[i]
        else:
            big_x, big_y, acc = big_x - (big_y >> i), big_y + (big_x >> i), acc - steps[i]
    angle = ((acc + (1 << (angle_guard - 1))) % (1 << z_w)) >> angle_guard
    return angle - (1 << angle_w) if angle >= 1 << (angle_w - 1) else angle


def signed(value, bits):
    value %= 1 << bits
    return value - (1 << bits) if value >= 1 << (bits - 1) else value


def reciprocal(x):
    """z(x) and R(x) = floor(2^61 / (x 2^z)) with x 2^z in [2^36, 2^37)."""
    shift = 36 - (x.bit_length() - 1)
    return shift, (1 << 61) // (x << shift)


def fits(value, bits):
    return -(1 << (bits - 1)) <= value < 1 << (bits - 1)


def estimate(freqs, values, log2n):
    """(cpe, slope, reliable) of one symbol, as the chapter defines them."""
    kept = [(k, v) for k, v in zip(freqs, values) if v != (0, 0)]
    if not kept:
        return 0, 0, False
    freqs = [k for k, _ in kept]
    count = len(freqs)
    angles = [cordic_angle(re, im) for _, (re, im) in kept]
    unwrapped = [0]
    reference = 0
    doubtful = False
    for p in range(1, count):
        error = signed(angles[p] - angles[0] - reference, 16)
        doubtful |= abs(error) >= 3 << 13
        unwrapped.append(reference + error)
        reference += error >> 1 if log2n >= 8 else error
    k_sum = sum(freqs)
    k_square = sum(k * k for k in freqs)
    phase_sum = sum(unwrapped)
    moment = sum(k * f for k, f in zip(freqs, unwrapped))
    den = count * k_square - k_sum * k_sum
    num = count * moment - k_sum * phase_sum
    assert all(fits(f, 24) for f in unwrapped) and fits(reference, 24)
    assert fits(k_sum, 20) and 0 <= k_square < 1 << 29
    assert fits(phase_sum, 32) and fits(moment, 42) and 0 <= den < 1 << 37 and fits(num, 51)
    if den == 0:
        slope = 0
    else:
        shift, inverse = reciprocal(den)
        assert 1 << 24 <= inverse <= 1 << 25
        slope = max(-SLOPE_MAX, min(SLOPE_MAX, (num * inverse) >> (53 - shift)))
    centre = (phase_sum << 8) - slope * k_sum
    assert fits(centre, 40)
    shift, inverse = reciprocal(count)
    offset = (centre * inverse) >> (69 - shift)
    return signed(angles[0] + offset, 16), slope, den != 0 and not doubtful


def noisy_pilots(rng, freqs, phase, slope_turns, amplitudes, noise):
    values = []
    for k, amplitude in zip(freqs, amplitudes):
        v = amplitude * AMPLITUDE * np.exp(2j * np.pi * (phase + k * slope_turns))
        v += complex(rng.gauss(0, noise), rng.gauss(0, noise))
        values.append((max(-32768, min(32767, round(v.real))), max(-32768, min(32767, round(v.imag)))))
    return values


def even_layout(size, per_side):
    half = size * 13 // 32
    offsets = [math.floor((j + 0.5) * half / per_side + 0.5) for j in range(per_side)]
    return sorted([-f for f in offsets] + offsets)


def ideal_fit(freqs, values, phase, slope_turns):
    """Float64 least-squares line through the pilot phases taken against the true line, which needs no unwrap.

    Returns the errors of the slope in samples and of the phase at k = 0 in turns.
    """
    k = np.array(freqs, dtype=float)
    v = np.array([complex(re, im) for re, im in values])
    residual = np.angle(v * np.exp(-2j * np.pi * (phase + k * slope_turns))) / (2 * np.pi)
    slope, intercept = np.polyfit(k, residual, 1)
    return slope, intercept


def main():
    rng = random.Random(7)
    symbols = []

    # directed cases: (freqs, log2n, values or None for a clean line, phase, slope in turns)
    def clean(freqs, log2n, phase, slope_turns, amplitude=1.0):
        values = noisy_pilots(rng, freqs, phase, slope_turns, [amplitude] * len(freqs), 0.0)
        symbols.append(("directed", freqs, values, log2n, phase, slope_turns))

    clean([-20, -7, 7, 20], 6, 0.1, 0.5 / 64)
    clean([-20, -7, 7, 20], 6, -0.3, -1.9 / 64)
    clean([5], 6, 0.2, 0.0)
    clean([5, 5], 6, -0.4, 0.0)
    clean([9, -3, 17, 1, -25], 6, 0.05, 0.2 / 64)
    clean(list(range(-6, 6)), 7, 0.3, 0.2)
    clean(list(range(-1024, 1024, 8)), 11, 0.45, 1.3 / 2048)
    clean(list(range(-1024, -768)), 11, -0.2, 0.0018)
    clean(list(range(768, 1024)), 11, 0.33, -0.0019)
    clean(list(range(-128, 128)), 8, 0.25, 0.49 / 1)
    clean(list(range(-128, 128)), 8, -0.15, 1.0 / 64)
    clean([-30, 30], 6, 0.0, 0.4999 / 60)
    clean([-32, -16, 0, 16, 31], 6, 0.2, 0.45 / 16)
    symbols.append(("directed", [-20, -7, 7, 20], [(0, 0)] * 4, 6, 0.0, 0.0))
    symbols.append(("directed", [-20, -7, 7, 20], [(3000, 1000), (0, 0), (2000, 2500), (-100, 4000)], 6, 0.0, 0.0))
    symbols.append(("directed", [-20, -7, 7, 20], [(0, 0), (0, 0), (2000, 2500), (0, 0)], 6, 0.0, 0.0))
    symbols.append(("directed", [-1024, 1023], [(32767, -32768), (-32768, 32767)], 11, 0.0, 0.0))
    symbols.append(("none", [], [], 6, 0.0, 0.0))
    for _ in range(20):
        log2n = rng.choice([6, 7, 9, 11])
        size = 1 << log2n
        count = rng.choice([1, 2, 3, 4, 8, 16, 64, 256]) if size >= 256 else rng.choice([1, 2, 4, 8, 16])
        freqs = rng.sample(range(-size // 2, size // 2), count)
        if rng.random() < 0.5:
            freqs.sort()
        amplitudes = [rng.uniform(0.3, 1.7) for _ in freqs]
        values = noisy_pilots(rng, freqs, rng.uniform(-0.5, 0.5), rng.uniform(-1, 1) / (8 * size), amplitudes, 200.0)
        symbols.append(("directed", freqs, values, log2n, 0.0, 0.0))

    # 10 dB per pilot on the even layouts at N = 64 and 2,048, equal magnitudes and magnitudes alternating
    # in pairs between 0.5 and 1.5
    noise = AMPLITUDE / math.sqrt(2 * 10 ** (SNR_DB / 10))
    for log2n, per_side in [(6, 2), (11, 64)]:
        size = 1 << log2n
        freqs = even_layout(size, per_side)
        for unequal in (False, True):
            for _ in range(SNR_SYMBOLS):
                phase = rng.uniform(-0.5, 0.5)
                slope_turns = rng.uniform(-1.0, 1.0) / size
                amplitudes = [(0.5 if (j // 2) % 2 else 1.5) if unequal else 1.0 for j in range(len(freqs))]
                values = noisy_pilots(rng, freqs, phase, slope_turns, amplitudes, noise)
                symbols.append((f"snr10_n{size}_{'unequal' if unequal else 'equal'}", freqs, values, log2n, phase,
                                slope_turns))

    # a faded band of 32 list neighbours at magnitude 0.3, where the unwrap can slip
    freqs = even_layout(2048, 64)
    for _ in range(SNR_SYMBOLS // 2):
        phase = rng.uniform(-0.5, 0.5)
        slope_turns = rng.uniform(-1.0, 1.0) / 2048
        amplitudes = [0.3 if 48 <= j < 80 else 1.0 for j in range(len(freqs))]
        values = noisy_pilots(rng, freqs, phase, slope_turns, amplitudes, noise)
        symbols.append(("fade_n2048", freqs, values, 11, phase, slope_turns))

    lines = []
    reference = {}
    for index, (kind, freqs, values, log2n, phase, slope_turns) in enumerate(symbols):
        if kind == "none":
            cpe, slope, reliable, latency = 0, 0, False, NONE_LATENCY
        else:
            cpe, slope, reliable = estimate(freqs, values, log2n)
            latency = POST_LATENCY
        if kind.startswith("snr") or kind.startswith("fade"):
            reference.setdefault(kind, []).append(ideal_fit(freqs, values, phase, slope_turns))
            reference[kind][-1] = (reference[kind][-1][0] * (1 << log2n), reference[kind][-1][1])
        lines.append(f"symbol {index} {kind} {len(freqs)} {int(kind == 'none')} {cpe} {slope} {int(reliable)} {latency} "
                     f"{log2n} {phase!r} {slope_turns!r}")
        for k, (re, im) in zip(freqs, values):
            lines.append(f"pilot {k} {re} {im}")
    with open("pilot_vectors.txt", "w") as handle:
        handle.write("\n".join(lines) + "\n")
    for kind, errors in reference.items():
        slope_errors = np.array([e[0] for e in errors])
        phase_errors = np.array([e[1] for e in errors]) * 360
        print(f"float64 line {kind}: slope RMS {np.sqrt(np.mean(slope_errors ** 2)):.4f} samples, "
              f"phase mean {np.mean(phase_errors):.3f} and RMS {np.sqrt(np.mean(phase_errors ** 2)):.3f} degrees")

if __name__ == "__main__":
    main()
