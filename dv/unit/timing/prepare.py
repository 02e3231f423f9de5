#!/usr/bin/env python3
"""Search and sync jobs for ok_timing and their expected results, from the fine timing chapter."""

import numpy as np

TAPS = 64
LAGS = 64
CIR_TAPS = 32
NOMINAL_LAG = 16
DEAD_ZONE = 2
TAP_LEAD = 2
FIRST = 0
LAST = 1
# result times after the last beat with ready high: a found word and a word below the quality or
# poisoned
FOUND_BASE_CYCLES = 181
MISSING_CYCLES = 80


def reference_codes(lts):
    start = lts[:TAPS]
    return [(1 if s.real < 0 else 0) | (2 if s.imag < 0 else 0) for s in start]


def correlate_lts(samples, codes, n, two_ant):
    ref_re = np.array([-1 if c & 1 else 1 for c in codes], dtype=np.int64)
    ref_im = np.array([-1 if c & 2 else 1 for c in codes], dtype=np.int64)
    data = np.array(samples, dtype=np.int64)
    magnitudes = np.zeros(n, dtype=np.int64)
    for a in range(2 if two_ant else 1):
        xr = np.lib.stride_tricks.sliding_window_view(data[:, a, 0], TAPS)[:n]
        xi = np.lib.stride_tricks.sliding_window_view(data[:, a, 1], TAPS)[:n]
        re = xr @ ref_re + xi @ ref_im
        im = xi @ ref_re - xr @ ref_im
        magnitudes += (re >> 8) ** 2 + (im >> 8) ** 2
    return [int(m) for m in magnitudes]


def search_model(samples, codes, log2n, two_ant, quality, ratio, span, poisoned):
    n = 1 << log2n
    magnitudes = correlate_lts(samples, codes, n, two_ant)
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


def place_paths(log2n, codes, paths, rng, noise, turn=True):
    """Copies of the reference pattern at the given candidates, with a little noise."""
    count = (1 << log2n) + TAPS - 1
    ref = [((-1 if c & 1 else 1), (-1 if c & 2 else 1)) for c in codes]
    antennas = []
    for a in range(2):
        x = np.zeros(count, dtype=complex)
        for delay, gain in paths:
            phase = np.exp(2j * np.pi * rng.random()) if a and turn else 1.0
            for k in range(TAPS):
                if delay + k < count:
                    x[delay + k] += gain * phase * complex(*ref[k])
        x += noise * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
        antennas.append(quantize(x))
    return [[(int(antennas[a][0][i]), int(antennas[a][1][i])) for a in range(2)]
            for i in range(count)]


def crafted_cases(rng, quality):
    """First-path cases that fall on the edges of the block search."""
    codes = [int(c) for c in rng.integers(0, 4, TAPS)]
    cases = []
    # name, log2n, paths (candidate, amplitude), span, ratio, expected first path, expected peak
    plans = [
        ("span_inside_block", 8, [(85, 0.8), (100, 1.0)], 20, 128, 85, 100),
        ("block_max_before_span", 8, [(70, 0.85), (88, 0.8), (100, 1.0)], 20, 128, 88, 100),
        ("hit_in_next_block", 8, [(70, 0.85), (96, 0.8), (100, 1.0)], 10, 128, 96, 100),
        ("peak_in_block0", 6, [(6, 0.8), (10, 1.0)], 5, 128, 6, 10),
        ("span_zero", 7, [(90, 0.9), (100, 1.0)], 0, 64, 100, 100),
        ("span_past_start", 7, [(3, 0.8), (40, 1.0)], 1023, 128, 3, 40),
        ("ratio_zero", 8, [(150, 0.7), (200, 1.0)], 30, 0, 170, 200),
        ("ratio_full", 8, [(150, 0.99), (200, 1.0)], 100, 255, 200, 200),
        ("pre_echo_above", 7, [(20, 0.75), (24, 1.0)], 12, 128, 20, 24),
        ("pre_echo_below", 7, [(20, 0.6), (24, 1.0)], 12, 128, 24, 24),
        ("first_path_tie", 8, [(10, 0.8), (74, 0.8), (138, 1.0)], 200, 128, 10, 138),
        ("far_block_2048", 11, [(1000, 0.8), (1300, 0.9), (2000, 1.0)], 1023, 128, 1000, 2000),
        ("first_block_2048", 11, [(980, 0.8), (1000, 1.0)], 25, 128, 980, 1000),
        ("last_candidate_2048", 11, [(2040, 0.8), (2047, 1.0)], 1023, 128, 2040, 2047),
        ("late_path_64", 6, [(30, 0.8), (63, 1.0)], 40, 128, 30, 63),
    ]
    for name, log2n, paths, span, ratio, first, peak_at in plans:
        noise = 0.0 if name == "first_path_tie" else 20.0
        samples = place_paths(log2n, codes, [(d, 4000.0 * g) for d, g in paths], rng, noise,
                              name != "first_path_tie")
        accept, f, p, peak, magnitudes = search_model(samples, codes, log2n, 1, quality, ratio,
                                                      span, False)
        assert accept and f == first and p == peak_at, (name, accept, f, p)
        if name == "first_path_tie":
            assert magnitudes[10] == magnitudes[74], name
        cases.append((name, log2n, 1, int(rng.integers(2)), int(rng.integers(256)),
                      int(rng.integers(1 << 32)), quality, ratio, span, codes, -1, samples,
                      accept, f, p, peak))
        # the ratio exactly at the first path's level, and one step above it
        if 0 < ratio < 255 and f != p:
            edge = (256 * magnitudes[f]) // peak
            for r in (edge, edge + 1):
                result = search_model(samples, codes, log2n, 1, quality, r, span, False)
                assert (result[1] == f) == (r == edge), name
                cases.append((f"{name}_ratio{r}", log2n, 1, 0, 9, 77, quality, r, span, codes, -1,
                              samples, *result[:4]))
    # random channels over every size and random settings
    for number in range(8):
        log2n = int(rng.integers(6, 12))
        n = 1 << log2n
        paths = [(int(rng.integers(0, n)), float(rng.uniform(0.2, 1.0)))
                 for _ in range(int(rng.integers(1, 6)))]
        samples = place_paths(log2n, codes, [(d, 3000.0 * g) for d, g in paths], rng, 200.0)
        span = int(rng.integers(0, 1024))
        ratio = int(rng.integers(0, 256))
        result = search_model(samples, codes, log2n, 1, 512, ratio, span, False)
        cases.append((f"random{number}", log2n, 1, int(rng.integers(2)), number,
                      int(rng.integers(1 << 32)), 512, ratio, span, codes, -1, samples,
                      *result[:4]))
    return cases


def sync_model(samples, chips, two_ant, quality, ratio, span, poisoned, distance=None):
    """Lag bank result (found, reported shift, the 32 taps), magnitudes and the first path.

    distance is d of the search that the word is measured against, None taking the word's own peak
    to first path distance, so that the first path is always confirmed."""
    beats = len(samples)
    lags = []
    for lag in range(LAGS):
        row = []
        for a in range(2):
            re = 0
            im = 0
            if a == 0 or two_ant:
                for k, chip in enumerate(chips):
                    if lag + k < beats:
                        re += chip * samples[lag + k][a][0]
                        im += chip * samples[lag + k][a][1]
            row += [re, im]
        lags.append(row)
    magnitudes = [sum((v >> 8) ** 2 for v in row) for row in lags]
    peak = max(magnitudes)
    q = magnitudes.index(peak)
    mean = sum(magnitudes) >> 6
    found = (not poisoned) and peak != 0 and 256 * peak >= quality * mean
    if not found:
        return (False, 0, [], MISSING_CYCLES), magnitudes, None
    f = next(lag for lag in range(max(0, q - span), q + 1) if 256 * magnitudes[lag] >= ratio * peak)
    if distance is None:
        distance = q - f
    # the first path and the peak's place for the search's first path move the word only together
    reference = sorted([NOMINAL_LAG, f, q - distance])[1]
    shift = reference - NOMINAL_LAG if abs(reference - NOMINAL_LAG) >= DEAD_ZONE else 0
    start = reference - TAP_LEAD
    taps = [lags[start + t] if 0 <= start + t < LAGS else [0, 0, 0, 0] for t in range(CIR_TAPS)]
    return (True, shift, taps, FOUND_BASE_CYCLES + reference), magnitudes, f


def sync_samples(rng, chips, paths, arrival, amplitude, noise, data_level):
    """Data around a word whose first chip arrives at lag 16 + arrival."""
    count = len(chips) + LAGS - 1
    antennas = []
    for a in range(2):
        x = data_level * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
        start = NOMINAL_LAG + arrival
        for delay, gain in paths:
            phase = np.exp(2j * np.pi * rng.random())
            for k, chip in enumerate(chips):
                n = start + delay + k
                if 0 <= n < count:
                    x[n] += amplitude * gain * phase * chip
        x += noise * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
        antennas.append(quantize(x))
    return [[(int(antennas[a][0][i]), int(antennas[a][1][i])) for a in range(2)]
            for i in range(count)]


def sync_cases(rng):
    cases = []
    quality = 8 * 256
    # name, L, two_ant, channel, arrival, ratio, span, kind
    plans = [
        ("word31", 31, 1, [(0, 1.0), (2, 0.4)], 0, 64, 8, "found"),
        ("word127", 127, 1, [(0, 1.0), (3, 0.5), (7, 0.2)], 0, 64, 8, "found"),
        ("word255", 255, 1, [(0, 1.0), (1, 0.6)], 0, 64, 8, "found"),
        ("early31", 31, 1, [(0, 1.0)], -5, 64, 8, "found"),
        ("late127", 127, 1, [(0, 1.0), (4, 0.3)], 9, 64, 8, "found"),
        ("earliest255", 255, 1, [(0, 1.0)], -16, 64, 8, "found"),
        ("late_past_taps127", 127, 1, [(0, 1.0), (2, 0.5)], 30, 64, 8, "found"),
        ("latest31", 31, 1, [(0, 1.0)], 47, 64, 8, "found"),
        ("dead_late127", 127, 1, [(0, 1.0), (3, 0.4)], 1, 64, 8, "found"),
        ("dead_early255", 255, 1, [(0, 1.0)], -1, 64, 8, "found"),
        ("edge_late255", 255, 1, [(0, 1.0), (2, 0.5)], 2, 64, 8, "found"),
        ("edge_early127", 127, 0, [(0, 1.0)], -2, 64, 8, "found"),
        ("second_lag31", 31, 1, [(0, 1.0)], -15, 64, 8, "found"),
        ("one_antenna127", 127, 0, [(0, 1.0), (5, 0.4)], -3, 64, 8, "found"),
        ("one_antenna31", 31, 0, [(0, 1.0)], 4, 64, 8, "found"),
        ("pre_echo_above127", 127, 1, [(0, 0.7), (4, 1.0)], 0, 64, 8, "first_path"),
        ("pre_echo_below127", 127, 1, [(0, 0.3), (4, 1.0)], 0, 128, 8, "peak"),
        ("noise31", 31, 1, [], 0, 64, 8, "missing"),
        ("noise255", 255, 1, [], 0, 64, 8, "missing"),
        ("wrong_word127", 127, 1, [(0, 1.0)], 0, 64, 8, "wrong"),
        ("poisoned127", 127, 1, [(0, 1.0)], 0, 64, 8, "poison"),
    ]
    for name, length, two_ant, channel, arrival, ratio, span, kind in plans:
        chips = [int(c) for c in 1 - 2 * rng.integers(0, 2, length)]
        sent = chips
        if kind == "wrong":
            sent = [int(c) for c in 1 - 2 * rng.integers(0, 2, length)]
        level = 1500.0 if length == 31 else 600.0
        samples = sync_samples(rng, sent, channel, arrival, 6000.0, 300.0, level)
        poisoned = kind == "poison"
        result, magnitudes, f = sync_model(samples, chips, two_ant, quality, ratio, span,
                                           poisoned)
        found, shift, _, _ = result
        # the scenarios must mean what they say under the specified rule
        if kind in ("missing", "wrong", "poison"):
            assert not found, name
        else:
            assert found, name
            delay = 0 if kind != "peak" else 4
            assert f - NOMINAL_LAG == arrival + delay, (name, f, arrival)
            assert shift == (arrival + delay if abs(arrival + delay) >= DEAD_ZONE else 0), name
        case = dict(name=name, bank=int(rng.integers(2)), burst_id=int(rng.integers(256)),
                    symbol=int(rng.integers(1 << 16)), two_ant=two_ant,
                    index0=int(rng.integers(1 << 32)), chips=chips, quality=quality, ratio=ratio,
                    span=span, poison_beat=40 if poisoned else -1, samples=samples, result=result,
                    searches=[own_distance(magnitudes, f)])
        cases.append(case)
        # span and ratio exactly at the first path, and one step short of it
        if kind == "first_path":
            first = NOMINAL_LAG + arrival
            peak_lag = magnitudes.index(max(magnitudes))
            for width in (peak_lag - first - 1, peak_lag - first):
                result, _, f = sync_model(samples, chips, two_ant, quality, ratio, width, False)
                assert (f == first) == (width == peak_lag - first), name
                cases.append(dict(case, name=f"{name}_span{width}", span=width, result=result,
                                  searches=[own_distance(magnitudes, f)]))
            edge = (256 * magnitudes[first]) // max(magnitudes)
            for r in (edge, edge + 1):
                result, _, f = sync_model(samples, chips, two_ant, quality, r, span, False)
                assert (f == first) == (r == edge), name
                cases.append(dict(case, name=f"{name}_ratio{r}", ratio=r, result=result,
                                  searches=[own_distance(magnitudes, f)]))
        # quality exactly at the found rule's edge, and one step past it
        if kind == "found" and length != 31:
            mean = sum(magnitudes) >> 6
            edge = (256 * max(magnitudes)) // mean
            for q in (edge, edge + 1):
                result, _, f = sync_model(samples, chips, two_ant, q, ratio, span, False)
                assert result[0] == (q == edge), name
                cases.append(dict(case, name=f"{name}_quality{q}", quality=q, result=result,
                                  searches=[own_distance(magnitudes, f)]))
    # full-scale samples reach the widest correlation and magnitude
    chips = [int(c) for c in 1 - 2 * rng.integers(0, 2, 255)]
    count = 255 + LAGS - 1
    for name, level in (("full_scale_low", -32768), ("full_scale_high", 32767)):
        samples = []
        for n in range(count):
            k = n - NOMINAL_LAG
            value = level * chips[k] if 0 <= k < 255 else 0
            value = max(-32768, min(32767, value))
            samples.append([(value, value), (value, value)])
        result, magnitudes, _ = sync_model(samples, chips, 1, 256, 128, 8, False)
        assert result[0] and result[1] == 0 and max(magnitudes) >= 1 << 31, name
        cases.append(dict(name=name, bank=0, burst_id=3, symbol=1, two_ant=1, index0=5,
                          chips=chips, quality=256, ratio=128, span=8, poison_beat=-1,
                          samples=samples, result=result, searches=[0]))
    cases += confirmation_cases(rng)
    return cases


def own_distance(magnitudes, f):
    """The search distance that confirms the word's own first path."""
    if f is None:
        return 0
    return magnitudes.index(max(magnitudes)) - f


def confirmation_cases(rng):
    """Words measured against searches whose distance agrees with the word's first path or not."""
    cases = []
    quality = 8 * 256
    # name, L, two_ant, channel, arrival, searches before the word (distance, or None for a
    # poisoned search, with the word's burst id unless marked other), expected shift
    plans = [
        ("agree_exact255", 255, 1, [(0, 1.0)], 3, [0], 3),
        ("peak_in_place255", 255, 1, [(0, 1.0)], 3, [3], 0),
        ("peak_one_short127", 127, 1, [(0, 1.0)], 3, [1], 2),
        ("peak_two_short127", 127, 1, [(0, 1.0)], 3, [2], 0),
        ("median_in_dead_zone255", 255, 1, [(0, 0.7), (4, 1.0)], -2, [3], 0),
        ("median_late127", 127, 1, [(0, 0.7), (4, 1.0)], 2, [5], 0),
        ("echo_by_one255", 255, 1, [(0, 0.7), (4, 1.0)], 5, [3], 5),
        ("echo_by_two255", 255, 1, [(0, 0.7), (4, 1.0)], 5, [2], 5),
        ("early_peak_short31", 31, 1, [(0, 1.0)], -4, [2], -4),
        ("anchor_below_bank127", 127, 0, [(0, 1.0)], -5, [12], -5),
        ("echo_agree255", 255, 1, [(0, 0.7), (4, 1.0)], 5, [4], 5),
        ("echo_peak_early255", 255, 1, [(0, 0.7), (4, 1.0)], 5, [0], 5),
        ("older_search255", 255, 1, [(0, 1.0)], 3, [3, ("other", 0)], 0),
        ("no_match255", 255, 1, [(0, 0.7), (4, 1.0)], 3, [("other", 4), ("other", 4)], 3),
        ("no_match_single255", 255, 1, [(0, 1.0)], 3, [("other", 3), ("other", 3)], 3),
        ("rejected_latest127", 127, 1, [(0, 1.0)], 3, [3, None], 3),
        ("swapped_peak255", 255, 1, [(0, 1.0), (10, 0.9)], 0, [10], 0),
    ]
    for name, length, two_ant, channel, arrival, searches, expected in plans:
        chips = [int(c) for c in 1 - 2 * rng.integers(0, 2, length)]
        level = 1500.0 if length == 31 else 600.0
        samples = sync_samples(rng, chips, channel, arrival, 6000.0, 300.0, level)
        result, magnitudes, f = sync_model(samples, chips, two_ant, quality, 64, 8, False)
        assert result[0] and f - NOMINAL_LAG == arrival, (name, f)
        cases.append(dict(name=name, bank=int(rng.integers(2)), burst_id=int(rng.integers(256)),
                          symbol=int(rng.integers(1 << 16)), two_ant=two_ant,
                          index0=int(rng.integers(1 << 32)), chips=chips, quality=quality,
                          ratio=64, span=8, poison_beat=-1, samples=samples, result=None,
                          searches=searches, expected_shift=expected))
    return cases


def partner_searches(rng, case):
    """Search jobs placed right before a sync job, so the unit keeps the distances they give."""
    codes = [int(c) for c in rng.integers(0, 4, TAPS)]
    searches = []
    for number, plan in enumerate(case["searches"]):
        burst_id = case["burst_id"]
        distance = plan
        if isinstance(plan, tuple):
            burst_id = (case["burst_id"] + 1 + number) % 256
            distance = plan[1]
        poisoned = distance is None
        wanted = 0 if poisoned else distance
        for _ in range(20):
            paths = [(20, 4000.0)] if wanted == 0 else [(20, 3200.0), (20 + wanted, 4000.0)]
            samples = place_paths(6, codes, paths, rng, 20.0)
            accept, f, p, peak, _ = search_model(samples, codes, 6, 1, 2048, 128, 12, poisoned)
            if poisoned and not accept or not poisoned and accept and p - f == wanted:
                break
        else:
            raise SystemExit(f"{case['name']}: no search with distance {wanted}")
        searches.append((f"{case['name']}_search{number}", 6, 1, int(rng.integers(2)), burst_id,
                         int(rng.integers(1 << 32)), 2048, 128, 12, codes, 37 if poisoned else -1,
                         samples, accept, f, p, peak))
    return searches


def write_search(out, case):
    (name, log2n, two_ant, bank, burst_id, index0, quality, ratio, span, codes, poison_beat,
     samples, accept, f, p, peak) = case
    word = 0
    for k, c in enumerate(codes):
        word |= c << (2 * k)
    out.write(f"lts {name} {log2n} {two_ant} {bank} {burst_id} {index0} {quality} {ratio} "
              f"{span} {poison_beat} {word:032x} {len(samples)}\n")
    for s in samples:
        out.write(f"{s[0][0]} {s[0][1]} {s[1][0]} {s[1][1]}\n")
    out.write(f"{int(accept)} {(index0 + f) % (1 << 32)} {(index0 + p) % (1 << 32)} {peak}\n")


def write_sync(out, case):
    word = sum(1 << k for k, c in enumerate(case["chips"]) if c < 0)
    out.write(f"sync {case['name']} {case['bank']} {case['burst_id']} {case['symbol']} "
              f"{case['two_ant']} {case['index0']} {len(case['chips'])} {word:064x} "
              f"{case['quality']} {case['ratio']} {case['span']} {case['poison_beat']} "
              f"{len(case['samples'])}\n")
    for s in case["samples"]:
        out.write(f"{s[0][0]} {s[0][1]} {s[1][0]} {s[1][1]}\n")
    found, shift, taps, cycles = case["result"]
    out.write(f"{int(found)} {shift} {cycles}\n")
    for t in taps:
        out.write(" ".join(str(v) for v in t) + "\n")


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
        samples = [[(int(parts[a][0][i]), int(parts[a][1][i])) for a in range(2)]
                   for i in range(count)]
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

    cases += crafted_cases(rng, quality)
    syncs = sync_cases(rng)

    # sync jobs are interleaved with searches, so each kind of job follows the other, and each
    # comes right behind the searches it is measured against
    order = []
    pending = list(syncs)
    for number, case in enumerate(cases):
        order.append(("lts", case))
        if number % 3 == 0 and pending:
            word = pending.pop(0)
            order += [("lts", search) for search in partner_searches(rng, word)]
            order.append(("sync", word))
    for word in pending:
        order += [("lts", search) for search in partner_searches(rng, word)]
        order.append(("sync", word))

    # the distances the unit keeps, and each word's result under them
    kept = []
    for kind, case in order:
        if kind == "lts":
            accept, f, p = case[12], case[13], case[14]
            kept = (kept + [(case[4], p - f if accept else 0)])[-2:]
            continue
        matches = [d for burst_id, d in kept if burst_id == case["burst_id"]]
        distance = matches[-1] if matches else 0
        result, _, _ = sync_model(case["samples"], case["chips"], case["two_ant"], case["quality"],
                                  case["ratio"], case["span"], case["poison_beat"] >= 0, distance)
        if case["result"] is not None:
            assert result == case["result"], case["name"]
        else:
            assert result[0], case["name"]
            assert result[1] == case["expected_shift"], (case["name"], result[1])
            case["result"] = result

    with open("timing_cases.txt", "w") as out:
        out.write(f"{len(order)}\n")
        for kind, case in order:
            if kind == "lts":
                write_search(out, case)
            else:
                write_sync(out, case)
    print(f"wrote {len(cases)} search cases and {len(syncs)} sync cases")
    for case in syncs:
        print(f"sync case {case['name']}: found {int(case['result'][0])} "
              f"shift {case['result'][1]}")


if __name__ == "__main__":
    main()
