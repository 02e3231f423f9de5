"""Writes the coarse CFO test's bursts, with the estimate a model of the chapter predicts."""

import subprocess
import sys

try:
    import numpy as np  # noqa: F401
except ImportError:
    subprocess.run([sys.executable, "-m", "pip", "install", "--quiet", "numpy"], check=True)

import numpy as np

rng = np.random.default_rng(11)
TERMS_MAX = 64


def f16_bits(value):
    return int(np.array([value], dtype=np.float16).view(np.uint16)[0])


def align(bits, top):
    exponent = (bits >> 10) & 31
    significand = (bits & 1023) | (1024 if exponent else 0)
    exponent = exponent or 1
    value = (significand << 4) >> (top - exponent)
    return -value if bits >> 15 else value


def model_angle(terms):
    """Angle in turns of the binary16 sum, after the alignment of the chapter."""
    first = terms[0]
    largest = max(abs(first[0]), abs(first[1]))
    x = 0 if largest == 0 else 6 - (largest.bit_length() - 1)
    s_re = np.float16(0.0)
    s_im = np.float16(0.0)
    for re, im in terms[:TERMS_MAX]:
        s_re = np.float16(s_re + np.float16(float(re) * 2.0 ** x))
        s_im = np.float16(s_im + np.float16(float(im) * 2.0 ** x))
    bits_re = f16_bits(s_re)
    bits_im = f16_bits(s_im)
    e_re = ((bits_re >> 10) & 31) or 1
    e_im = ((bits_im >> 10) & 31) or 1
    top = max(e_re, e_im)
    return np.arctan2(align(bits_im, top), align(bits_re, top)) / (2 * np.pi)


def correlation(signal, repeat):
    """P(n) of both antennas combined, exact integers."""
    total = None
    for a in range(signal.shape[0]):
        r = signal[a]
        product = np.zeros(len(r), dtype=np.int64), np.zeros(len(r), dtype=np.int64)
        re, im = r.real.astype(np.int64), r.imag.astype(np.int64)
        pre = np.zeros(len(r), dtype=np.int64)
        pim = np.zeros(len(r), dtype=np.int64)
        pre[repeat:] = re[repeat:] * re[:-repeat] + im[repeat:] * im[:-repeat]
        pim[repeat:] = im[repeat:] * re[:-repeat] - re[repeat:] * im[:-repeat]
        cre = np.cumsum(pre)
        cim = np.cumsum(pim)
        wre = cre.copy()
        wim = cim.copy()
        wre[repeat:] -= cre[:-repeat]
        wim[repeat:] -= cim[:-repeat]
        total = (wre, wim) if total is None else (total[0] + wre, total[1] + wim)
        del product
    return total


def make_burst(repeat, cfo, snr_db, length, cfo_after=None):
    n = np.arange(length)
    pattern = rng.choice([-1, 1], (2, repeat)) + 1j * rng.choice([-1, 1], (2, repeat))
    clean = np.tile(pattern, length // repeat + 1)[:, :length] * 500
    phase = 2 * np.pi * cfo * n
    if cfo_after is not None:
        switch = 40 + TERMS_MAX * repeat + repeat
        phase[switch:] = phase[switch] + 2 * np.pi * cfo_after * (n[switch:] - switch)
    signal = clean * np.exp(1j * phase)
    sigma = 500 / 10 ** (snr_db / 20)
    signal = signal + sigma * (rng.standard_normal((2, length)) + 1j * rng.standard_normal((2, length)))
    return np.clip(np.floor(signal.real + 0.5), -2048, 2047) + 1j * np.clip(
        np.floor(signal.imag + 0.5), -2048, 2047)


bursts = []
for repeat in (16, 32, 64):
    limit = 1.0 / (2 * repeat)
    for cfo in list(np.linspace(-0.97, 0.97, 9) * limit) + [limit - 1e-5, -limit + 1e-5]:
        bursts.append((repeat, cfo, 25, "fall", None))
    bursts.append((repeat, limit, 30, "fall", None))
    bursts.append((repeat, -limit, 30, "fall", None))
for cfo in (0.01, -0.02):
    bursts.append((16, cfo, 6, "fall", None))
bursts.append((16, 0.005, 30, "long", -0.02))
bursts.append((32, 0.004, 25, "timeout", None))
bursts.append((16, 0.002, 25, "rearm", None))
bursts.append((64, -0.003, 25, "fall", None))

index = 0xFFFFFF00
with open("bursts.txt", "w") as handle:
    handle.write(f"{len(bursts)}\n")
    for number, (repeat, cfo, snr, end, cfo_after) in enumerate(bursts):
        plateau = 70 * repeat if end == "long" else 8 * repeat + int(rng.integers(0, repeat))
        length = plateau + 200 + repeat
        signal = make_burst(repeat, cfo, snr, length, cfo_after)
        corr_re, corr_im = correlation(signal, repeat)
        detect = 2 * repeat + 10
        last = detect + plateau
        terms = [(int(corr_re[k]), int(corr_im[k])) for k in range(detect, last + 1, repeat)]
        angle = model_angle(terms)
        recip = int(np.floor(2 ** 24 / repeat + 0.5))
        bank = number % 2
        handle.write(f"{repeat} {recip} {bank} {number % 256} {end} {detect} {last} "
                     f"{angle:.12f} {cfo:.12f} {index}\n")
        for k in range(detect - 3, last + 4):
            handle.write(f"{int(corr_re[k])} {int(corr_im[k])}\n")
        index = (index + length) % (1 << 32)
print("bursts", len(bursts))
