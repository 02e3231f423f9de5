"""Bit-exact model of the equalizer, written from its chapter of the specification."""

import math
import struct


def fp16_bits(value):
    return struct.unpack("<H", struct.pack("<e", value))[0]


def fp16_value(bits):
    return struct.unpack("<e", struct.pack("<H", bits))[0]


def msb(value):
    return value.bit_length() - 1 if value > 0 else 0


def sat(value, bits):
    top = (1 << (bits - 1)) - 1
    return max(-top - 1, min(top, value))


def seed(i):
    return (2 * (1 << 22) // (129 + 2 * i) + 1) // 2


def recip(v):
    r0 = seed((v >> 9) & 63)
    t = v * r0
    f = ((1 << 31) - t) >> 15
    return (r0 * f) >> 15


def unpack(parts):
    """parts: four binary16 words; returns h list and E_max."""
    fields = []
    for word in parts:
        sign = word >> 15
        exponent = (word >> 10) & 31
        fraction = word & 1023
        mantissa = fraction + 1024 if exponent else fraction
        fields.append((sign, mantissa, max(exponent, 1)))
    e_max = max(e for _, _, e in fields)
    h = []
    for sign, mantissa, e in fields:
        magnitude = (16 * mantissa) >> (e_max - e)
        h.append(-magnitude if sign else magnitude)
    return h, e_max


def round_shift(value, shift):
    """floor(value * 2^-shift + 1/2) for any integer shift."""
    if shift <= 0:
        return value << (-shift)
    return (value + (1 << (shift - 1))) >> shift


QUARTER = [int(math.floor(16384 * math.sin(2 * math.pi * i / 1024) + 0.5)) for i in range(257)]


def cos_sin(t):
    q, j = t >> 8, t & 255
    if q == 0:
        return QUARTER[256 - j], QUARTER[j]
    if q == 1:
        return -QUARTER[j], QUARTER[256 - j]
    if q == 2:
        return -QUARTER[256 - j], -QUARTER[j]
    return QUARTER[j], -QUARTER[256 - j]


class BurstWeight:
    def __init__(self, noise_var, llr_scale):
        exponent = (noise_var >> 10) & 31
        fraction = noise_var & 1023
        mantissa = fraction + 1024 if exponent else fraction
        q = msb(mantissa)
        self.v_m = mantissa << (15 - q)
        self.v_e = exponent - 15 if exponent else q - 24
        k = llr_scale * recip(self.v_m)
        self.k_p = msb(k)
        self.k_m = (k << 15) >> self.k_p if k else 0
        self.zero_noise = (noise_var & 0x7FFF) == 0

    def weight(self, d_m, p, e_max):
        if d_m == 0 or self.k_m == 0:
            return 0
        if self.zero_noise:
            return 65535
        w = self.k_p + p + 2 * e_max - self.v_e - 111
        return min(65535, round_shift(self.k_m * d_m, -w))


def freq_index(bin_index, log2n):
    size = 1 << log2n
    return bin_index if bin_index < size // 2 else bin_index - size


def equalize(y, parts, two_ant):
    """y: [(re, im), (re, im)], parts: four binary16 words. Returns x, d_m, p, e_max."""
    if not two_ant:
        parts = [parts[0], parts[1], 0, 0]
        y = [y[0], (0, 0)]
    h, e_max = unpack(parts)
    n_re = n_im = d = 0
    for a in range(2):
        hr, hi = h[2 * a], h[2 * a + 1]
        yr, yi = y[a]
        n_re += yr * hr + yi * hi
        n_im += yi * hr - yr * hi
        d += hr * hr + hi * hi
    p = msb(d)
    d_m = (d << 15) >> p if d else 0
    r = recip(d_m)
    s = p + e_max - 26
    x = (sat(round_shift(n_re * r, s), 16), sat(round_shift(n_im * r, s), 16))
    return x, d_m, p, e_max


def pilot_value(x, negative):
    if not negative:
        return x
    return tuple(32767 if v == -32768 else -v for v in x)


def correct(x, k, cpe, slope):
    a = (cpe * 256 + k * slope) % (1 << 24)
    t = ((a + (1 << 13)) >> 14) % 1024
    c, s = cos_sin(t)
    re = sat((x[0] * c + x[1] * s + (1 << 13)) >> 14, 16)
    im = sat((x[1] * c - x[0] * s + (1 << 13)) >> 14, 16)
    return re, im
