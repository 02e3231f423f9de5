"""Writes the coarse CFO test's bursts, with the estimate a model of the chapter predicts."""

import math
import sys

import numpy as np

rng = np.random.default_rng(11)
TERMS_MAX = 64
ANGLE_LSB = 2.0 ** -18
# an included or dropped term must move the angle by more than this, or the case proves nothing
MARGIN_LSB = 8


def f16_bits(value):
    return int(np.array([value], dtype=np.float16).view(np.uint16)[0])


def align(bits, top):
    exponent = (bits >> 10) & 31
    significand = (bits & 1023) | (1024 if exponent else 0)
    exponent = exponent or 1
    value = (significand << 8) >> (top - exponent)
    return -value if bits >> 15 else value


def cordic_angle(x, y, in_w=20, angle_w=18, iterations=18, xy_guard=4, angle_guard=4):
    """Vectoring CORDIC of the library chapter, its step table formed here from atan."""
    z_w = angle_w + angle_guard
    x, y, z = x << xy_guard, y << xy_guard, 0
    if x < 0:
        x, y, z = -x, -y, 1 << (z_w - 1)
    for i in range(iterations):
        table = round(math.atan(2.0 ** -i) / (2 * math.pi) * 2.0 ** 48)
        step = (table + (1 << (47 - z_w))) >> (48 - z_w)
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + step
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - step
        z &= (1 << z_w) - 1
    angle = ((z + (1 << (angle_guard - 1))) & ((1 << z_w) - 1)) >> angle_guard
    return angle - (1 << angle_w) if angle >> (angle_w - 1) else angle


def model_sum(terms, first):
    """Binary16 parts of the sum, with the block exponent of term 0, kept or not."""
    largest = max(abs(first[0]), abs(first[1]))
    x = 0 if largest == 0 else 6 - (largest.bit_length() - 1)
    s_re = np.float16(0.0)
    s_im = np.float16(0.0)
    for re, im in terms:
        s_re = np.float16(s_re + np.float16(float(re) * 2.0 ** x))
        s_im = np.float16(s_im + np.float16(float(im) * 2.0 ** x))
    bits_re = f16_bits(s_re)
    bits_im = f16_bits(s_im)
    e_re = ((bits_re >> 10) & 31) or 1
    e_im = ((bits_im >> 10) & 31) or 1
    top = max(e_re, e_im)
    return align(bits_re, top), align(bits_im, top)


def model_angle(terms, first):
    """Angle in turns of the aligned sum."""
    x, y = model_sum(terms, first)
    return np.arctan2(y, x) / (2 * np.pi)


def model_word(terms, first, recip):
    """Frequency word of the chapter, bit for bit."""
    x, y = model_sum(terms, first)
    angle = 0 if x == 0 and y == 0 else cordic_angle(x, y)
    return (angle * recip + 512) >> 10


def included(repeat, dwell, fall_age, passed):
    """Term numbers the sum holds: every k <= 63 safe by the fall whose check, the plateau test
    D samples after it, passed. passed(age) gives the test of the sample of that age."""
    dwell = max(dwell, 1)
    return [k for k in range(TERMS_MAX)
            if k * repeat + dwell + repeat <= fall_age and passed((k + 1) * repeat)]


def correlation(signal, repeat):
    """P(n) of both antennas combined, exact integers."""
    total = None
    for a in range(signal.shape[0]):
        re = signal[a].real.astype(np.int64)
        im = signal[a].imag.astype(np.int64)
        pre = np.zeros(len(re), dtype=np.int64)
        pim = np.zeros(len(re), dtype=np.int64)
        pre[repeat:] = re[repeat:] * re[:-repeat] + im[repeat:] * im[:-repeat]
        pim[repeat:] = im[repeat:] * re[:-repeat] - re[repeat:] * im[:-repeat]
        cre = np.cumsum(pre)
        cim = np.cumsum(pim)
        wre = cre.copy()
        wim = cim.copy()
        wre[repeat:] -= cre[:-repeat]
        wim[repeat:] -= cim[:-repeat]
        total = (wre, wim) if total is None else (total[0] + wre, total[1] + wim)
    return total


def make_signal(repeat, cfo, snr_db, training, length):
    """Repeated short training, then random symbols at the same power as a long training."""
    n = np.arange(length)
    pattern = rng.choice([-1, 1], (2, repeat)) + 1j * rng.choice([-1, 1], (2, repeat))
    clean = np.tile(pattern, length // repeat + 1)[:, :length]
    tail = rng.choice([-1, 1], (2, length)) + 1j * rng.choice([-1, 1], (2, length))
    clean[:, training:] = tail[:, training:]
    signal = 500 * clean * np.exp(2j * np.pi * cfo * n)
    sigma = 500 / 10 ** (snr_db / 20)
    signal = signal + sigma * (rng.standard_normal((2, length)) + 1j * rng.standard_normal((2, length)))
    return np.clip(np.floor(signal.real + 0.5), -2048, 2047) + 1j * np.clip(
        np.floor(signal.imag + 0.5), -2048, 2047)


def turns_apart(a, b):
    d = a - b
    return abs(d - np.floor(d + 0.5))


# (D, fall_dwell, cfo as a share of the limit, SNR, repeats, end, end age or None, spacing, label,
# ages that fail, ages that pass)
# end: fall, timeout, rearm, or cut (a new detection while collecting); an end age of None puts
# the fall where a detector would, half a repeat after the training plus the dwell. The plateau
# test passes up to half a repeat after the training, except at the listed ages from the detection.
CASES = []
NONE = ((), ())
for repeat in (16, 64, 512):
    for share in (-0.97, -0.5, 0.0, 0.5, 0.97, 0.9999):
        CASES.append((repeat, 8, share, 25, 10, "fall", None, 4, "range") + NONE)
for dwell in (1, 8, 1023):
    for repeat in (16, 64, 512):
        CASES.append((repeat, dwell, 0.3, 20, 70 if dwell == 1023 and repeat == 16 else 12, "fall",
                      None, 4, "dwell") + NONE)
CASES += [
    # only term 0 qualifies, at the smallest fall and one sample short of term 1
    (16, 1, 0.2, 25, 10, "fall", 1, 4, "only term 0") + NONE,
    (16, 8, -0.4, 25, 10, "fall", 8 + 2 * 16 - 1, 4, "only term 0") + NONE,
    (64, 30, 0.6, 25, 10, "fall", 30 + 2 * 64 - 1, 4, "only term 0") + NONE,
    # term 3 safe in the fall sample, and one sample before it
    (16, 4, 0.1, 25, 10, "fall", 3 * 16 + 4 + 16, 4, "safe at fall") + NONE,
    (16, 4, 0.1, 25, 10, "fall", 3 * 16 + 4 + 16 - 1, 4, "one short") + NONE,
    (64, 13, -0.7, 25, 10, "fall", 5 * 64 + 13 + 64, 4, "safe at fall") + NONE,
    # a fall one sample after a term is taken, with that term still in its conversion
    (16, 8, 0.2, 25, 10, "fall", 5 * 16 + 1, 4, "term in flight") + NONE,
    # terms pending at a timeout (one still in its conversion), a re-arm and a new detection,
    # each followed by a burst whose own terms would sit behind any stale entry
    (16, 32, 0.4, 25, 10, "timeout", 6 * 16 + 1, 4, "timeout") + NONE,
    (16, 8, -0.3, 25, 10, "fall", 8 + 3 * 16, 4, "after timeout") + NONE,
    (16, 32, 0.4, 25, 10, "rearm", 100, 4, "rearm") + NONE,
    (16, 8, -0.3, 25, 10, "fall", 8 + 3 * 16, 4, "after rearm") + NONE,
    (16, 40, -0.2, 25, 10, "cut", 120, 4, "cut") + NONE,
    (16, 8, 0.3, 25, 10, "fall", 8 + 2 * 16, 4, "after cut") + NONE,
    # more than 64 terms safe: the first 64 are summed
    (16, 8, 0.05, 8, 80, "fall", 66 * 16 + 8 + 16, 4, "cap") + NONE,
    (16, 1023, -0.05, 8, 140, "fall", 64 * 16 + 1023 + 16 + 40, 4, "cap") + NONE,
    # sample strobes every 64 cycles
    (16, 8, 0.8, 25, 10, "fall", None, 64, "slow") + NONE,
    (64, 1, -0.8, 25, 6, "fall", None, 64, "slow") + NONE,
    # a reset in mid-collection, the burst then owes nothing
    (32, 8, 0.1, 25, 10, "reset", None, 4, "reset") + NONE,
    # a mid-plateau check fails (term 2 out, the later terms kept), and term 0's check fails
    (16, 8, 0.3, 25, 10, "fall", None, 4, "check fails", (3 * 16,), ()),
    (16, 8, -0.3, 25, 10, "fall", None, 4, "term 0 check fails", (16,), ()),
    # one spurious pass inside a long fall dwell moves the fall, and the terms past the training
    # are kept out by their own checks
    (16, 32, 0.2, 30, 10, "fall", 171 + 32, 4, "spurious pass", (), (171,)),
    # rejections: a detection late in the training, term 0 failing its check with no other term
    # safe, and the fall too early for term 0
    (16, 8, 0.1, 25, 2, "fall", None, 4, "late detection", (), ()),
    (16, 8, -0.2, 25, 10, "fall", 8 + 16 + 5, 4, "term 0 fails", (16,), ()),
    (64, 8, 0.2, 25, 10, "fall", 8 + 64 - 1, 4, "fall before term 0", (), ()),
]

index = 0xFFFFF000
lines = []
for number, (repeat, dwell, share, snr, repeats, end, end_age, spacing, label, fails,
             passes) in enumerate(CASES):
    cfo = share / (2 * repeat)
    training = repeats * repeat
    detect = 2 * repeat + 5
    if end_age is None:
        end_age = training - 1 - detect + repeat // 2 + max(dwell, 1)
    last = detect + end_age
    length = last + 8

    def passed(age, fails=fails, passes=passes, training=training, repeat=repeat, detect=detect):
        if age in fails:
            return False
        return age in passes or detect + age <= training - 1 + repeat // 2

    # a wrong set must be told apart: one term more (as far as the sum could reach) or one fewer,
    # so a draw where either lands too close to the expected angle is replaced
    for attempt in range(8):
        signal = make_signal(repeat, cfo, snr, training, length)
        corr_re, corr_im = correlation(signal, repeat)
        term = [(int(corr_re[detect + k * repeat]), int(corr_im[detect + k * repeat]))
                for k in range(0, end_age // repeat + 1)]
        kept = included(repeat, dwell, end_age, passed)
        if end != "fall" or not kept:
            angle = 0.0
            break
        angle = model_angle([term[k] for k in kept], term[0])
        # the neighbours of the kept set: one term more, the last one out, each failed check in
        margins = []
        extra = kept[-1] + 1
        if extra < len(term) and extra < TERMS_MAX:
            margins.append(turns_apart(model_angle([term[k] for k in kept + [extra]], term[0]), angle))
        if len(kept) > 1:
            margins.append(turns_apart(model_angle([term[k] for k in kept[:-1]], term[0]), angle))
        for k in range(kept[-1]):
            if k not in kept:
                with_k = sorted(kept + [k])
                margins.append(turns_apart(model_angle([term[j] for j in with_k], term[0]), angle))
        if not margins or min(margins) >= MARGIN_LSB * ANGLE_LSB:
            break
    else:
        sys.exit(f"case {number} ({label}) cannot tell its terms apart")
    # the true offset is checked only where every kept window lies inside the training
    clean = int(end == "fall" and bool(kept) and detect + kept[-1] * repeat <= training - 1
                and snr >= 20)
    recip = int(np.floor(2 ** 24 / repeat + 0.5))
    word = model_word([term[k] for k in kept], term[0], recip) if end == "fall" and kept else 0
    bank = number % 2
    lines.append(f"{repeat} {recip} {dwell} {bank} {number % 256} {end} {detect} {last} {spacing} "
                 f"{angle:.12f} {cfo:.12f} {clean} {len(kept)} {index} {word}")
    for k in range(detect - 3, last + 4):
        lines.append(f"{int(corr_re[k])} {int(corr_im[k])} {int(passed(k - detect))}")
    index = (index + length) % (1 << 32)

with open("bursts.txt", "w") as handle:
    handle.write(f"{len(CASES)}\n")
    handle.write("\n".join(lines) + "\n")
print("bursts", len(CASES))
