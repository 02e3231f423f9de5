#!/usr/bin/env python3
"""Search jobs for ok_timing and their expected results, from the fine timing chapter."""

import numpy as np

TAPS = 64
FIRST = 0
LAST = 1


def reference_codes(lts):
    start = lts[:TAPS]
    return [(1 if s.real < 0 else 0) | (2 if s.imag < 0 else 0) for s in start]


def search_model(samples, codes, log2n, two_ant, quality, ratio, span, poisoned):
    n = 1 << log2n
    ref = np.array([(-1 if c & 1 else 1) + 1j * (-1 if c & 2 else 1) for c in codes])
    magnitudes = []
    for c in range(n):
        total = 0
        for a in range(2 if two_ant else 1):
            re = 0
            im = 0
            for k in range(TAPS):
                xr, xi = samples[c + k][a]
                rr, ri = int(ref[k].real), int(ref[k].imag)
                re += xr * rr + xi * ri
                im += xi * rr - xr * ri
            total += (re >> 8) ** 2 + (im >> 8) ** 2
        magnitudes.append(total)
    peak = max(magnitudes)
    p = magnitudes.index(peak)
    mean = sum(magnitudes) >> log2n
    accept = (not poisoned) and peak != 0 and 256 * peak >= quality * mean
    f = p
    if accept:
        for c in range(max(0, p - span), p + 1):
            if 256 * magnitudes[c] >= ratio * peak:
                f = c
                break
    return accept, f, p, peak, magnitudes


def burst(rng, log2n, guard, repeat, taps, snr_db, amplitude):
    n = 1 << log2n
    lts = (rng.standard_normal(n) + 1j * rng.standard_normal(n)) / np.sqrt(2)
    sts_period = (rng.standard_normal(repeat) + 1j * rng.standard_normal(repeat)) / np.sqrt(2)
    sts = np.tile(sts_period, max(8, n // repeat + 2))
    data = (rng.standard_normal(3 * n) + 1j * rng.standard_normal(3 * n)) / np.sqrt(2)
    tx = np.concatenate([sts, lts[n - guard:] if guard else lts[:0], lts, lts, data])
    start = len(sts) + guard
    length = len(tx) + 32
    antennas = []
    for _ in range(2):
        rx = np.zeros(length, dtype=complex)
        for delay, gain in taps:
            rx[delay:delay + len(tx)] += gain * np.exp(2j * np.pi * rng.random()) * tx
        noise = (rng.standard_normal(length) + 1j * rng.standard_normal(length)) / np.sqrt(2)
        if taps:
            rx = rx + noise * 10 ** (-snr_db / 20)
        else:
            rx = noise
        antennas.append(rx * amplitude)
    return lts, antennas, start


def quantize(values):
    re = np.clip(np.floor(values.real + 0.5), -32768, 32767).astype(int)
    im = np.clip(np.floor(values.imag + 0.5), -32768, 32767).astype(int)
    return re, im


def main():
    rng = np.random.default_rng(20261220)
    cases = []
    # name, log2n, two_ant, guard, repeat, taps, snr, offset of copy 1 in the window, kind
    plans = [
        ("clean64", 6, 1, 16, 16, [(0, 1.0)], 30, 20, "signal"),
        ("multipath64", 6, 1, 16, 16, [(0, 1.0), (2, 0.5), (5, 0.3)], 10, 40, "signal"),
        ("edge_low64", 6, 1, 0, 16, [(0, 1.0), (1, 0.4)], 15, 1, "signal"),
        ("edge_high64", 6, 1, 16, 32, [(0, 1.0), (3, 0.3)], 15, 62, "signal"),
        ("edge_low128", 7, 1, 32, 64, [(0, 1.0), (2, 0.5)], 12, 0, "signal"),
        ("edge_high128", 7, 1, 0, 16, [(0, 1.0), (4, 0.4)], 12, 126, "signal"),
        ("one_antenna64", 6, 0, 16, 16, [(0, 1.0), (1, 0.3)], 15, 30, "signal"),
        ("pre_echo64", 6, 1, 16, 16, [(0, 0.55), (4, 1.0)], 25, 20, "first_path"),
        ("pre_echo128", 7, 1, 32, 32, [(0, 0.6), (6, 1.0), (9, 0.4)], 25, 50, "first_path"),
        ("multipath2048", 11, 1, 512, 64, [(0, 1.0), (7, 0.6), (20, 0.3)], 8, 2047, "signal"),
        ("noise64", 6, 1, 16, 16, [], 0, 20, "noise"),
        ("noise128", 7, 1, 32, 32, [], 0, 20, "noise"),
        ("poisoned64", 6, 1, 16, 16, [(0, 1.0)], 30, 20, "poison"),
    ]
    quality = 8 * 256
    ratio = 51
    span = 12
    for name, log2n, two_ant, guard, repeat, taps, snr, offset, kind in plans:
        n = 1 << log2n
        sub = np.random.default_rng(int(rng.integers(1 << 30)))
        lts, antennas, start = burst(sub, log2n, guard, repeat, taps if kind != "noise" else [],
                                     snr, 3000.0)
        c0 = start - offset
        count = n + TAPS - 1
        parts = [quantize(x[c0:c0 + count]) for x in antennas]
        samples = [[(int(parts[a][0][i]), int(parts[a][1][i])) for a in range(2)] for i in range(count)]
        codes = reference_codes(lts)
        poison_beat = 37 if kind == "poison" else -1
        accept, f, p, peak, magnitudes = search_model(samples, codes, log2n, two_ant, quality,
                                                      ratio, span, kind == "poison")
        # the scenarios must mean what they say under the specified rule
        if kind == "noise" or kind == "poison":
            assert not accept, name
        else:
            assert accept, name
            assert abs(p - offset) <= max(d for d, _ in taps), (name, p, offset)
        if kind == "first_path":
            assert f == offset and p != offset, (name, f, p, offset)
        index0 = int(rng.integers(1 << 32)) if name != "multipath64" else (1 << 32) - 50
        bank = int(rng.integers(2))
        cases.append((name, log2n, two_ant, bank, int(rng.integers(256)), index0, quality, ratio,
                      span, codes, poison_beat, samples, accept, f, p, peak))
        # settings exactly at the decision thresholds, and one step past them
        if kind in ("signal", "first_path") and name != "multipath64":
            mean = sum(magnitudes) >> log2n
            edge = (256 * peak) // mean
            for q in (edge, edge + 1):
                if q < 1 << 16:
                    result = search_model(samples, codes, log2n, two_ant, q, ratio, span, False)
                    assert result[0] == (q == edge), name
                    cases.append((name + f"_quality{q}", log2n, two_ant, bank, 1, index0, q, ratio,
                                  span, codes, -1, samples, *result[:4]))
        if kind == "first_path":
            edge = (256 * magnitudes[offset]) // peak
            for r in (edge, edge + 1):
                result = search_model(samples, codes, log2n, two_ant, quality, r, span, False)
                assert (result[1] == offset) == (r == edge), name
                cases.append((name + f"_ratio{r}", log2n, two_ant, bank, 2, index0, quality, r,
                              span, codes, -1, samples, *result[:4]))
            for width in (p - offset - 1, p - offset):
                result = search_model(samples, codes, log2n, two_ant, quality, ratio, width, False)
                assert (result[1] == offset) == (width == p - offset), name
                cases.append((name + f"_span{width}", log2n, two_ant, bank, 3, index0, quality,
                              ratio, width, codes, -1, samples, *result[:4]))
    # exact ties: the earliest candidate must win, also among all-zero magnitudes
    base = np.random.default_rng(5)
    pattern = [(int(base.integers(-3000, 3000)), int(base.integers(-3000, 3000))) for _ in range(TAPS)]
    codes = [(1 if re < 0 else 0) | (2 if im < 0 else 0) for re, im in pattern]
    for name, log2n, samples in (
            ("tie128", 7, [(0, 0)] * 10 + pattern + pattern + [(0, 0)] * (128 + 63 - 138)),
            ("zeros64", 6, [(0, 0)] * (64 + 63))):
        stereo = [[x, x] for x in samples]
        accept, f, p, peak, _ = search_model(stereo, codes, log2n, 1, quality, ratio, span, False)
        assert (name == "tie128") == accept, name
        assert p == (10 if name == "tie128" else 0), (name, p)
        cases.append((name, log2n, 1, 0, 7, 1000, quality, ratio, span, codes, -1, stereo, accept,
                      f, p, peak))

    with open("timing_cases.txt", "w") as out:
        out.write(f"{len(cases)}\n")
        for (name, log2n, two_ant, bank, burst_id, index0, quality, ratio, span, codes,
             poison_beat, samples, accept, f, p, peak) in cases:
            word = 0
            for k, c in enumerate(codes):
                word |= c << (2 * k)
            out.write(f"{name} {log2n} {two_ant} {bank} {burst_id} {index0} {quality} {ratio} {span} "
                      f"{poison_beat} {word:032x} {len(samples)}\n")
            for s in samples:
                out.write(f"{s[0][0]} {s[0][1]} {s[1][0]} {s[1][1]}\n")
            out.write(f"{int(accept)} {(index0 + f) % (1 << 32)} {(index0 + p) % (1 << 32)} {peak}\n")
    print(f"wrote {len(cases)} cases")


if __name__ == "__main__":
    main()
