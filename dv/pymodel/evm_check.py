#!/usr/bin/env python3
"""Compare the RTL's equalized EVM with the double-precision model on the same samples.

The run folder holds bursts.json (burst placement, mode and transmitted points),
samples.i16 (accepted ADC sample pairs, i0 q0 i1 q1 as int16) and rtl_symbols.txt
(burst id, symbol, entry, I, Q of every equalized data subcarrier, 1.0 = 4096).
"""

import argparse
import json
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import ok_float_rx  # noqa: E402

EQ_ONE = 4096.0


def load(folder):
    bursts = json.loads((folder / "bursts.json").read_text())
    raw = np.fromfile(folder / "samples.i16", dtype=np.int16).reshape(-1, 4).astype(float)
    rx = np.stack([raw[:, 0] + 1j * raw[:, 1], raw[:, 2] + 1j * raw[:, 3]])
    rtl = {}
    order = []
    text = (folder / "rtl_symbols.txt").read_text().split("\n")
    for line in text:
        if not line.strip():
            continue
        burst_id, symbol, entry, re, im = (int(v) for v in line.split())
        if burst_id not in rtl:
            rtl[burst_id] = {}
            order.append(burst_id)
        rtl[burst_id].setdefault(symbol, {})[entry] = (re + 1j * im) / EQ_ONE
    return bursts, rx, rtl, order


def search_end(start, sts_length, mode):
    """Last sample of the plateau search. It reaches past the short training by 2D, the fall dwell and a
    margin of 256 samples, as a late path (a pre-echo channel) holds the plateau for its delay."""
    return start + sts_length + 2 * mode.repeat + mode.fall + 256


def receive_burst(rx, record, loops):
    """The sent points of one burst and the float model's equalized symbols, or None if it misses it."""
    mode = ok_float_rx.Mode(record)
    mode.loops = loops
    points = np.array(record["points_re"]) + 1j * np.array(record["points_im"])
    start = record["start"]
    sts_length = mode.repeat * record["sts_repeats"]
    return points, ok_float_rx.receive(rx, mode, max(0, start - 64), search_end(start, sts_length, mode))


def kept(folder, loops):
    """Print KEPT or LOST and the sign error rate of every burst. The signs of I and Q are the
    bits of BPSK and Gray QPSK and the sign bits of the larger constellations, so a burst is kept
    below the testbench's match limit of 0.25."""
    bursts = json.loads((folder / "bursts.json").read_text())
    raw = np.fromfile(folder / "samples.i16", dtype=np.int16).reshape(-1, 4).astype(float)
    rx = np.stack([raw[:, 0] + 1j * raw[:, 1], raw[:, 2] + 1j * raw[:, 3]])
    for number, record in enumerate(bursts):
        points, result = receive_burst(rx, record, loops)
        rate = 1.0
        if result is not None:
            wrong = np.sign(result.real) != np.sign(points.real)
            dimensions = 1
            if np.any(points.imag != 0):
                wrong = wrong.astype(int) + (np.sign(result.imag) != np.sign(points.imag))
                dimensions = 2
            rate = float(np.sum(wrong)) / (points.size * dimensions)
        print(f"{'KEPT' if rate < 0.25 else 'LOST'} {number} {rate:.4f}")
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder", type=Path)
    parser.add_argument("--gap-db", type=float, default=0.5)
    parser.add_argument("--freq-loop", action="store_true")
    parser.add_argument("--time-loop", action="store_true")
    parser.add_argument("--kept", action="store_true",
                        help="only list the bursts the float model keeps, by the sign errors of its decisions")
    parser.add_argument("--loop-gains", default="3,8,3,8",
                        help="freq_kp,freq_ki,time_kp,time_ki shifts")
    args = parser.parse_args()
    gains = [int(v) for v in args.loop_gains.split(",")]
    loops = ok_float_rx.Loops(args.freq_loop, args.time_loop, *gains)

    if args.kept:
        return kept(args.folder, loops)

    bursts, rx, rtl, order = load(args.folder)
    if len(order) != len(bursts):
        print(f"FAIL evm: {len(bursts)} bursts sent, RTL equalized {len(order)}")
        return 1

    float_error = rtl_error = energy = 0.0
    count = 0
    for number, record in enumerate(bursts):
        points, result = receive_burst(rx, record, loops)
        if result is None:
            print(f"FAIL evm: float model missed burst {number}")
            return 1
        symbols = rtl[order[number]]
        got = np.zeros_like(points)
        for m in range(points.shape[0]):
            if m not in symbols or len(symbols[m]) != points.shape[1]:
                print(f"FAIL evm: burst {number} symbol {m} incomplete at the equalizer")
                return 1
            got[m] = [symbols[m][e] for e in range(points.shape[1])]
        burst_float = np.sum(np.abs(result - points) ** 2)
        burst_rtl = np.sum(np.abs(got - points) ** 2)
        burst_energy = np.sum(np.abs(points) ** 2)
        print(f"burst {number}: float {10 * np.log10(burst_float / burst_energy):.2f} dB, "
              f"RTL {10 * np.log10(burst_rtl / burst_energy):.2f} dB")
        float_error += burst_float
        rtl_error += burst_rtl
        energy += burst_energy
        count += points.size

    float_db = 10 * np.log10(float_error / energy)
    rtl_db = 10 * np.log10(rtl_error / energy)
    print(f"MEASURE evm_float_db {float_db:.2f}")
    print(f"MEASURE evm_rtl_db {rtl_db:.2f}")
    print(f"MEASURE evm_gap_db {rtl_db - float_db:.2f}")
    print(f"evm over {len(bursts)} bursts, {count} subcarriers")
    if rtl_db > float_db + args.gap_db:
        print(f"FAIL evm: RTL {rtl_db:.2f} dB is more than {args.gap_db} dB above the model's {float_db:.2f} dB")
        return 1
    print("PASS evm")
    return 0


if __name__ == "__main__":
    sys.exit(main())
