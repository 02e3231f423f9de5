"""Demapper vectors: a grid across every decision boundary of every constellation.

The expected LLRs come from a brute-force search over all levels of an axis,
using the constants and rounding of the demapper chapter.
"""

import random

AMPLITUDE = [65536, 46341, 20724, 10112, 5026]
AMPLITUDE_SQ = [268435456, 134217728, 26843546, 6391320, 1579032]
AXIS_BITS = [1, 1, 2, 3, 4]
WEIGHTS = [0, 1, 2, 3, 127, 255, 256, 257, 1000, 4096, 32768, 65534, 65535]


def axis_llrs(x, constellation, weight):
    bits = AXIS_BITS[constellation]
    levels = 1 << bits
    proj = 2 * x * AMPLITUDE[constellation]
    result = []
    for j in range(bits):
        best = [None, None]
        for level in range(levels):
            c = 2 * level - (levels - 1)
            bit = ((level ^ (level >> 1)) >> (bits - 1 - j)) & 1
            dist = c * c * AMPLITUDE_SQ[constellation] - c * proj
            if best[bit] is None or dist < best[bit]:
                best[bit] = dist
        metric = (best[0] - best[1]) >> 16
        llr = (weight * metric + (1 << 19)) >> 20
        result.append(max(-128, min(127, llr)))
    return result


def beat_llrs(re, im, constellation, weight):
    lanes = axis_llrs(re, constellation, weight)
    if constellation != 0:
        lanes += axis_llrs(im, constellation, weight)
    return lanes + [0] * (8 - len(lanes))


def grid(constellation, rng):
    bits = AXIS_BITS[constellation]
    top = ((1 << bits) - 1) * AMPLITUDE[constellation] // 16
    values = list(range(-2 * top - 400, 2 * top + 400, 29))
    # both sides of every boundary, exactly where the rounding decides
    for b in range(-(1 << bits) + 2, (1 << bits) - 1, 2):
        centre = b * AMPLITUDE_SQ[constellation] // AMPLITUDE[constellation]
        values += [centre - 1, centre, centre + 1]
    values += [-32768, -32767, 32767, 0, 1, -1]
    rng.shuffle(values)
    return values


def main():
    rng = random.Random(7)
    lines = []
    burst = 0
    for repeat in range(2):
        for constellation in range(5):
            bank = burst & 1
            re_values = grid(constellation, rng)
            im_values = grid(constellation, rng)
            count = max(len(re_values), len(im_values))
            symbol = 0
            position = 0
            symbol_size = rng.randint(1, 64)
            beats = []
            for i in range(count):
                re = re_values[i % len(re_values)]
                im = im_values[i % len(im_values)] if rng.random() < 0.8 else rng.randint(-32768, 32767)
                weight = WEIGHTS[i % len(WEIGHTS)] if i % 3 else rng.randint(0, 65535)
                position += 1
                last = position == symbol_size or i == count - 1
                beats.append([re, im, weight, symbol, int(last)])
                if last:
                    symbol += 1
                    position = 0
                    symbol_size = rng.randint(1, 64)
            for re, im, weight, sym, last in beats:
                final = int(sym == symbol - 1)
                llrs = beat_llrs(re, im, constellation, weight)
                lines.append(f"0 {burst} {bank} {constellation} {sym} {last} {final} {re} {im} {weight} "
                             + " ".join(str(v) for v in llrs))
            lines.append(f"1 {burst} {bank} {constellation} 0 0 0 0 0 0 0 0 0 0 0 0 0 0")
            burst += 1
    with open("demap_vectors.txt", "w") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
