"""Back-end chain vectors: one burst per constellation at 64 points.

Bits are mapped as the number formats chapter states, sent through a known
channel with a common phase and slope per symbol, and the stream's hard
decisions are checked against them.
"""

import cmath
import math
import random
import struct

BITS = [1, 2, 4, 6, 8]
NPILOT = 4
NDATA = 48
LOG2N = 6
SYMBOLS = 3


def fp16_bits(value):
    return struct.unpack("<H", struct.pack("<e", value))[0]


def fp16_value(bits):
    return struct.unpack("<e", struct.pack("<H", bits))[0]


def gray_decode(bits):
    value = 0
    for b in bits:
        value = (value << 1) | (b ^ (value & 1))
    return value


def axis(bits):
    k = len(bits)
    level = gray_decode(bits)
    return (2 * level - ((1 << k) - 1)) / math.sqrt(2 * (4 ** k - 1) / 3)


def map_bits(bits):
    if len(bits) == 1:
        return complex(2 * bits[0] - 1, 0)
    k = len(bits) // 2
    return complex(axis(bits[:k]), axis(bits[k:]))


def main():
    rng = random.Random(5)
    inputs = []
    expected = []
    outputs_before = 0
    for burst_id in range(len(BITS) + 1):
        constellation = burst_id % len(BITS)
        m = BITS[constellation]
        two_ant = burst_id & 1
        bank = burst_id & 1
        size = 1 << LOG2N
        used = rng.sample(range(1, size), NPILOT + NDATA)
        pilot_bins, data_bins = used[:NPILOT], used[NPILOT:]
        pilot_bins.sort(key=lambda b: b if b < size // 2 else b - size)
        negative = {b: rng.random() < 0.5 for b in pilot_bins}
        scale = 10 ** rng.uniform(2, 3.3)
        noise_var = fp16_bits(scale * scale * 1e-3 / 256)
        channel = {}
        for b in used:
            parts = []
            for _ in range(2):
                h = complex(rng.gauss(0, 1), rng.gauss(0, 1)) * scale
                parts += [fp16_bits(h.real), fp16_bits(h.imag)]
            channel[b] = parts
        poisoned = 1 if burst_id == len(BITS) else -1
        inputs.append(f"burst {burst_id} {bank} {two_ant} {LOG2N} {NPILOT} {NDATA} {constellation} 256 "
                      f"{noise_var} {outputs_before}")
        for b in used:
            inputs.append("chan {} {} {} {} {}".format(b, *channel[b]))
        sent = 0
        for s in range(SYMBOLS):
            phase = rng.uniform(-0.5, 0.5)
            slope = rng.uniform(-1, 1) / (16 * size)
            final = int(s == SYMBOLS - 1)
            poison = int(s == poisoned)
            for kind, bins in ((1, pilot_bins), (2, data_bins)):
                for b in bins:
                    k = b if b < size // 2 else b - size
                    if kind == 1:
                        x = -1 if negative[b] else 1
                    else:
                        bits = [rng.randint(0, 1) for _ in range(m)]
                        x = map_bits(bits)
                    y = []
                    for a in range(2):
                        if a == 1 and not two_ant:
                            y += [0, 0]
                            continue
                        h = complex(fp16_value(channel[b][2 * a]), fp16_value(channel[b][2 * a + 1]))
                        v = h * x * cmath.exp(2j * math.pi * (phase + k * slope))
                        v += complex(rng.gauss(0, 1), rng.gauss(0, 1)) * scale * 0.002
                        y += [int(round(v.real)), int(round(v.imag))]
                    neg = int(kind == 1 and negative[b])
                    inputs.append(f"beat 0 {kind} {b} {neg} {poison} {s} {final} 0 " + " ".join(map(str, y)))
                    if kind == 2 and not poison:
                        expected.append(f"{burst_id} {s} {final} {constellation} " + "".join(map(str, bits)))
            if not poison:
                sent += 1
        end_kind = 1 if poisoned >= 0 else 0
        inputs.append(f"beat 1 0 0 0 0 0 0 {end_kind} 0 0 0 0")
        expected.append(f"close {burst_id} {bank} {end_kind} {sent}")
        outputs_before += sent * NDATA + 1
    with open("chain_input.txt", "w") as handle:
        handle.write("\n".join(inputs) + "\n")
    with open("chain_expected.txt", "w") as handle:
        handle.write("\n".join(expected) + "\n")


if __name__ == "__main__":
    main()
