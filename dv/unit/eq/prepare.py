"""Equalizer vectors: synthetic bursts with a known channel, phase and slope.

Expected values come from eq_model.py, written from the equalizer chapter. The
model output is also compared with the transmitted points as a sanity check.
"""

import cmath
import math
import os
import random
import sys

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import eq_model as model  # noqa: E402

QAM64 = [complex(2 * i - 7, 2 * q - 7) / math.sqrt(42) for i in range(8) for q in range(8)]

BURSTS = [
    # two_ant, log2n, npilot, ndata, symbols, llr_scale, poisoned symbols, special
    (1, 6, 4, 48, 5, 256, [], None),
    (0, 6, 0, 40, 3, 128, [], None),
    (1, 6, 4, 48, 5, 300, [2], None),
    (1, 7, 8, 96, 3, 65535, [], "edges"),
    (0, 6, 6, 20, 2, 0, [0], None),
    (1, 6, 2, 10, 2, 512, [], "zero_noise"),
    (1, 8, 16, 200, 2, 40, [], None),
    (1, 8, 16, 200, 3, 700, [1], "follow"),
    (0, 6, 0, 40, 2, 100, [], None),
    (0, 6, 0, 40, 2, 5000, [], "follow"),
    # the weight factor of a zero variance with either sign, and with LLR_SCALE zero
    (1, 6, 2, 10, 2, 256, [], "negative_zero_noise"),
    (1, 6, 2, 10, 2, 0, [], "zero_noise"),
    # a poisoned symbol without pilots, so the marker follows the latch by a few cycles
    (1, 6, 0, 3, 1, 256, [0], None),
    # a burst cut short with no marker after poisoned beats only, so the next one latches at once
    (1, 6, 0, 12, 1, 256, [0], "no_marker"),
    (1, 6, 0, 12, 2, 700, [], None),
]

# a burst cut short after poisoned beats, then at once a burst without pilots, whose first beat
# reaches the head at every cycle the bench can reach while the first weight factor is formed
for beats in range(1, 14):
    BURSTS += [
        (1, 6, 0, beats, 1, 256, [0], "cut_at_once"),
        (beats & 1, 6, 0, 8, 2, 300 + 40 * beats, [], "at_once"),
    ]

WINDOW = {"cut_at_once": 1, "at_once": 2}


def fp16c(value):
    return model.fp16_bits(value.real), model.fp16_bits(value.imag)


def fp16_complex(parts):
    return complex(model.fp16_value(parts[0]), model.fp16_value(parts[1]))


def clip18(value):
    return max(-131072, min(131071, int(round(value))))


def main():
    rng = random.Random(2024)
    inputs = []
    pilots = []
    posts = []
    symbols = []
    evm_num = evm_den = 0.0
    for burst_id, (two_ant, log2n, npilot, ndata, nsym, llr_scale, poisoned, special) in enumerate(BURSTS):
        bank = burst_id & 1
        size = 1 << log2n
        follow = special == "follow"
        if not follow:
            used = rng.sample(range(1, size), npilot + ndata)
            pilot_bins = used[:npilot]
            data_bins = used[npilot:]
            pilot_negative = {b: rng.random() < 0.5 for b in pilot_bins}
            scale = 10 ** rng.uniform(1.5, 3.5)
        snr_db = rng.uniform(-5.0, 15.0)
        noise_var = model.fp16_bits(scale * scale * 10 ** (-snr_db / 10) / 256)
        if special == "zero_noise":
            noise_var = 0
        elif special == "negative_zero_noise":
            noise_var = 0x8000
        weight = model.BurstWeight(noise_var, llr_scale)
        if not follow:
            channel = {}
            for b in used:
                parts = []
                for _ in range(2):
                    h = complex(rng.gauss(0, 1), rng.gauss(0, 1)) * scale
                    parts += list(fp16c(h))
                channel[b] = parts
        if special == "edges":
            channel[data_bins[0]] = [0, 0, 0, 0]
            channel[data_bins[1]] = [0x0001, 0x8003, 0x0200, 0x0000]
            channel[data_bins[2]] = [model.fp16_bits(60000.0), 0x0010, 0x3C00, 0x8400]
            channel[data_bins[3]] = [model.fp16_bits(0.02), model.fp16_bits(-0.03), 0, 0]
        # a following burst shares the channel and does not wait for the one before
        wait_for = 0 if follow else len(symbols)
        inputs.append(f"burst {burst_id} {bank} {two_ant} {log2n} {npilot} {ndata} {llr_scale} {noise_var} "
                      f"{wait_for} {int(follow)} {WINDOW.get(special, 0)}")
        if not follow:
            for b in used:
                inputs.append("chan {} {} {} {} {}".format(b, *channel[b]))
        for m in range(nsym):
            poison = int(m in poisoned)
            final = int(m == nsym - 1)
            phase = rng.uniform(-0.5, 0.5)
            slope_turns = rng.uniform(-1.0, 1.0) / (8 * size)
            cpe_code = int(round(phase * 65536))
            cpe_code = (cpe_code + 32768) % 65536 - 32768
            slope_code = int(round(slope_turns * (1 << 24)))
            beats = [(b, 1) for b in pilot_bins] + [(b, 2) for b in data_bins]
            for index, (b, kind) in enumerate(beats):
                k = model.freq_index(b, log2n)
                if kind == 1:
                    x_true = -1 if pilot_negative[b] else 1
                else:
                    x_true = rng.choice(QAM64)
                rotation = cmath.exp(2j * math.pi * (phase + k * slope_turns))
                y = []
                for a in range(2):
                    if a == 1 and not two_ant:
                        y.append((0, 0))
                        continue
                    h = fp16_complex(channel[b][2 * a:2 * a + 2])
                    noise = complex(rng.gauss(0, 1), rng.gauss(0, 1)) * scale * 0.003
                    value = h * x_true * rotation + noise
                    if special == "edges" and index == npilot + 4:
                        value = complex(131071, -131072)
                    y.append((clip18(value.real), clip18(value.imag)))
                neg = int(kind == 1 and pilot_negative[b])
                inputs.append(f"beat 0 {kind} {b} {neg} {poison} {m} {final} 0 "
                              f"{y[0][0]} {y[0][1]} {y[1][0]} {y[1][1]}")
                if poison:
                    continue
                x, d_m, p, e_max = model.equalize(y, channel[b], two_ant)
                if kind == 1:
                    value = model.pilot_value(x, neg)
                    last = int(index == npilot - 1)
                    pilots.append(f"{m} 0 {last} {k} {value[0]} {value[1]}")
                else:
                    out = model.correct(x, k, cpe_code, slope_code)
                    w = weight.weight(d_m, p, e_max)
                    last = int(index == len(beats) - 1)
                    symbols.append(f"0 {burst_id} {m} {final} {last} {out[0]} {out[1]} {w}")
                    if d_m and special in (None, "follow", "at_once"):
                        err = complex(*out) / 4096 - x_true
                        evm_num += abs(err) ** 2
                        evm_den += abs(x_true) ** 2
            if not poison:
                if npilot == 0:
                    pilots.append(f"{m} 1 1 0 0 0")
                posts.append(f"{cpe_code} {slope_code}")
        end_kind = rng.randint(0, 2)
        if special not in ("no_marker", "cut_at_once"):
            inputs.append(f"beat 1 0 0 0 0 0 0 {end_kind} 0 0 0 0")
            symbols.append(f"1 {burst_id} 0 0 0 0 0 0")
    evm_db = 10 * math.log10(evm_num / evm_den)
    print(f"model EVM against the transmitted points: {evm_db:.1f} dB")
    if evm_db > -35:
        sys.exit("model EVM too high, the model does not equalize")
    for name, lines in (("eq_input.txt", inputs), ("eq_pilots.txt", pilots), ("eq_posts.txt", posts),
                        ("eq_symbols.txt", symbols)):
        with open(name, "w") as handle:
            handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
