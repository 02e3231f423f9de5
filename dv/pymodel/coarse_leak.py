#!/usr/bin/env python3
"""Coarse frequency error with long-training products in the coarse sum, before and after the fine
estimate over the second LTS copy. Timing is taken as ideal, so only the frequency path is measured.
"""

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import ok_float_rx  # noqa: E402


class Rule:
    def __init__(self, repeat, fall):
        self.repeat = repeat
        self.fall = fall


def make_burst(rng, n, d, repeats, snr_db, offset):
    pattern = (rng.standard_normal(d) + 1j * rng.standard_normal(d)) / np.sqrt(2)
    lts = np.fft.ifft(np.exp(0.5j * np.pi * rng.integers(0, 4, n))) * np.sqrt(n)
    lead = 3 * d
    guard = n // 4
    tx = np.concatenate([np.zeros(lead), np.tile(pattern, repeats), lts[-guard:], lts, lts, np.zeros(4 * d)])
    index = np.arange(len(tx))
    sigma = 10 ** (-snr_db / 20) / np.sqrt(2)
    rx = np.zeros((2, len(tx)), complex)
    for a in range(2):
        h = (rng.standard_normal() + 1j * rng.standard_normal()) / np.sqrt(2)
        noise = sigma * (rng.standard_normal(len(tx)) + 1j * rng.standard_normal(len(tx)))
        rx[a] = h * tx * np.exp(2j * np.pi * offset / n * index) + noise
    return rx, lead + repeats * d - 1, lead + repeats * d + guard


def plateau(rx, d, threshold):
    """Repeat correlation and plateau test of every sample from 2D - 1 on, both antennas."""
    product = rx[:, d:] * np.conj(rx[:, :-d])
    energy = np.abs(rx[:, d:]) ** 2
    kernel = np.ones(d)
    p = sum(np.convolve(product[a], kernel)[d - 1:product.shape[1]] for a in range(2))
    r = sum(np.convolve(energy[a], kernel)[d - 1:energy.shape[1]] for a in range(2))
    return p, np.abs(p) ** 2 >= threshold * r ** 2, 2 * d - 1


def first_run(flags, start, value, length):
    run = 0
    for i in range(start, len(flags)):
        run = run + 1 if flags[i] == value else 0
        if run >= length:
            return i
    return None


def one_burst(rng, n, d, case, args):
    fall = int(1.5 * d) if case == "spurious" else args.fall
    offset = rng.uniform(-0.45, 0.45) * n / (2 * d)
    rx, sts_end, s1 = make_burst(rng, n, d, args.repeats, args.snr, offset)
    p, passed, first = plateau(rx, d, args.threshold)
    detection = first_run(passed, 0, True, args.rise)
    if detection is None:
        return None
    end = sts_end - first
    # a pass on the check of the first term past the short training, which needs the check to lie
    # before the fall
    if case == "spurious":
        natural = first_run(passed, detection, False, fall)
        k = (end - detection) // d + 1
        check = detection + (k + 1) * d
        if natural is None or check > natural:
            return "unreached"
        passed[check] = True
    # the plateau test keeps passing for 2D samples into the long training
    if case == "lts_pass":
        passed[end:end + 2 * d + 1] = True
    fall_at = first_run(passed, detection, False, fall)
    if fall_at is None:
        return None
    ages = ok_float_rx.coarse_terms(np.arange(fall_at - detection + 1), passed[detection:fall_at + 1], Rule(d, fall))
    if len(ages) == 0:
        return None
    leaked = bool(np.any(detection + ages > end))
    coarse = np.angle(np.sum(p[detection + ages])) / (2 * np.pi * d)
    rotated = rx * np.exp(-2j * np.pi * coarse * np.arange(rx.shape[1]))
    fine = np.angle(np.sum(rotated[:, s1 + n:s1 + 2 * n] * np.conj(rotated[:, s1:s1 + n]))) / (2 * np.pi * n)
    return leaked, coarse * n - offset, (coarse + fine) * n - offset


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--bursts", type=int, default=300)
    parser.add_argument("--snr", type=float, default=10.0)
    parser.add_argument("--repeats", type=int, default=10)
    parser.add_argument("--threshold", type=float, default=0.3)
    parser.add_argument("--rise", type=int, default=16)
    parser.add_argument("--fall", type=int, default=8)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    for n, d in ((64, 16), (512, 16), (2048, 16), (2048, 64)):
        for case in ("rule", "spurious", "lts_pass"):
            results = [one_burst(rng, n, d, case, args) for _ in range(args.bursts)]
            kept = [r for r in results if isinstance(r, tuple)]
            leaked = sum(r[0] for r in kept)
            coarse = np.array([r[1] for r in kept])
            total = np.array([r[2] for r in kept])
            print(f"N {n:4d} D {d:2d} {case:8s} estimates {len(kept):3d} with leaked terms {leaked:3d}  "
                  f"coarse error RMS {np.sqrt(np.mean(coarse ** 2)):.3f} spacing, past 0.5 {np.mean(np.abs(coarse) > 0.5):.3f}  "
                  f"after fine RMS {np.sqrt(np.mean(np.minimum(np.abs(total), 1.0) ** 2)):.4f}, "
                  f"past 0.05 {np.mean(np.abs(total) > 0.05):.3f}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
