"""Bit-exact model of the channel estimator, written from its chapter of the specification."""

import math

import numpy as np

NMAX_LOG2 = 11
PHASE_BITS = 11
HALF_MAX = 0x7BFF


def round_shift(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def saturate(value, width):
    top = (1 << (width - 1)) - 1
    return max(-top - 1, min(top, value))


def to_half(value, exponent):
    """binary16 bits of value * 2^exponent, nearest even, saturating at the largest finite value."""
    with np.errstate(over="ignore"):
        half = np.float16(math.ldexp(value, exponent))
    bits = int(np.array([half]).view(np.uint16)[0])
    if bits & 0x7C00 == 0x7C00:
        bits = (bits & 0x8000) | HALF_MAX
    return bits


def from_half(bits):
    return float(np.array([bits], dtype=np.uint16).view(np.float16)[0])


COS_TABLE = [math.floor(16384.0 * math.cos(math.pi * r / 1024.0) + 0.5) for r in range(513)]


def phasor(index):
    quadrant, offset = divmod(index % 2048, 512)
    near = COS_TABLE[offset]
    far = COS_TABLE[512 - offset]
    return [(near, far), (-far, near), (-near, -far), (far, -near)][quadrant]


def cmul(a, b, shift, width, conjugate):
    are, aim = a
    bre, bim = b
    if conjugate:
        re = are * bre + aim * bim
        im = aim * bre - are * bim
    else:
        re = are * bre - aim * bim
        im = aim * bre + are * bim
    return (saturate(round_shift(re, shift), width), saturate(round_shift(im, shift), width))


def decode(code):
    return {1: 1, 3: -1}.get(code & 3, 0)


def least_squares(y, code):
    xr = decode(code)
    xi = decode(code >> 2)
    yre, yim = y
    return (xr * yre + xi * yim, xr * yim - xi * yre), xr * xr + xi * xi


def normalize(value):
    lead = value.bit_length() - 1 if value else 0
    if lead >= 15:
        return value >> (lead - 15), lead - 15
    return value << (15 - lead), lead - 15


def seed(index):
    divisor = 257 + 2 * index
    return ((1 << 25) + divisor) // (2 * divisor)


def results(noise_sum, power_sum, used_recip, two_ant):
    mant_n, exp_n = normalize(noise_sum)
    mant_e, exp_e = normalize(power_sum)
    noise_var = to_half(mant_n * used_recip, exp_n - 37 - (1 if two_ant else 0))
    if noise_sum == 0:
        return noise_var, HALF_MAX
    r0 = seed((mant_n >> 8) & 127)
    reciprocal = (r0 * ((1 << 32) - mant_n * r0)) >> 31
    return noise_var, to_half(mant_e * reciprocal, exp_e - exp_n - 26)


class Mode:
    def __init__(self, log2n, two_ant, backoff, smooth_en, coef, lts_used, refresh_period=1, avg_weight=0,
                 change_shift=4):
        self.refresh_period = refresh_period
        self.avg_weight = avg_weight
        self.change_shift = change_shift
        self.log2n = log2n
        self.two_ant = two_ant
        self.backoff = backoff
        self.smooth_en = smooth_en
        self.coef = list(coef)
        self.lts_used = lts_used
        self.recip = (2 * (1 << 24) + lts_used) // (2 * lts_used)


class Estimator:
    """Holds the copy store and the working store as the unit does."""

    def __init__(self):
        self.copy_store = {}
        self.store = {}

    def copy1(self, beats, lts):
        for bin_index, data in beats:
            parts = []
            for antenna in range(2):
                (vre, vim), q = least_squares(data[antenna], lts[bin_index])
                if q == 0:
                    parts += [0, 0]
                else:
                    parts += [to_half(vre, 1 - q), to_half(vim, 1 - q)]
            self.copy_store[bin_index] = parts

    def copy2(self, beats, lts, mode):
        """Returns noise_var, snr and the written bins as {bin: [ant0 re, ant0 im, ant1 re, ant1 im]}."""
        size = 1 << mode.log2n
        antennas = 2 if mode.two_ant else 1
        noise_sum = 0
        power_sum = 0
        used = []
        written = {}
        for bin_index, data in beats:
            copy = self.copy_store[bin_index]
            sums = []
            q = 0
            for antenna in range(2):
                v, q = least_squares(data[antenna], lts[bin_index])
                if q == 0:
                    continue
                r = [saturate(part << 6, 26) for part in v]
                h2 = (r[0] << (2 - q), r[1] << (2 - q))
                h1 = (int(from_half(copy[2 * antenna]) * 128), int(from_half(copy[2 * antenna + 1]) * 128))
                s = (h1[0] + h2[0], h1[1] + h2[1])
                d = (h1[0] - h2[0], h1[1] - h2[1])
                sums.append(s)
                if antenna < antennas:
                    dq = [saturate(round_shift(x, 5), 18) for x in d]
                    hq = [saturate(round_shift(x, 8), 18) for x in s]
                    noise_sum += (dq[0] ** 2 + dq[1] ** 2) * q
                    power_sum += hq[0] ** 2 + hq[1] ** 2
            if q == 0:
                written[bin_index] = [0, 0, 0, 0]
                continue
            phase = ((bin_index * mode.backoff) % size) << (NMAX_LOG2 - mode.log2n) if mode.smooth_en else 0
            flat = [cmul(s, phasor(phase), 14, 28, False) for s in sums]
            used.append((bin_index, phase, flat))
        count = len(used)
        for j, (bin_index, phase, flat) in enumerate(used):
            parts = []
            for antenna in range(2):
                if mode.smooth_en:
                    def tap(i):
                        return used[min(max(i, 0), count - 1)][2][antenna]
                    value = []
                    for part in range(2):
                        total = mode.coef[0] * tap(j)[part]
                        for i in range(1, 4):
                            total += mode.coef[i] * (tap(j - i)[part] + tap(j + i)[part])
                        value.append(saturate(round_shift(total, 8), 28))
                else:
                    value = flat[antenna]
                restored = cmul(tuple(value), phasor(phase), 14, 28, True)
                parts += [to_half(restored[0], -8), to_half(restored[1], -8)]
            written[bin_index] = parts
        self.store.update(written)
        noise_var, snr = results(noise_sum, power_sum, mode.recip, mode.two_ant)
        return noise_var, snr, written


def refresh(store, beats):
    """Adds the refresh bins to the working store, both antennas, every bin."""
    written = {}
    for bin_index, data in beats:
        parts = []
        for antenna in range(2):
            for part in range(2):
                stored = round(from_half(store[bin_index][2 * antenna + part]) * 256)
                parts.append(to_half(stored + data[antenna][part] * 256, -8))
        written[bin_index] = parts
    store.update(written)
    return written


def matrix_term(value, bits):
    exponent = (bits >> 10) & 31
    if exponent == 31:
        return 0
    magnitude = (bits & 1023) | (1024 if exponent else 0)
    mantissa = -magnitude if bits & 0x8000 else magnitude
    exponent = max(exponent, 1)
    product = value * mantissa
    return product << (exponent - 17) if exponent >= 17 else product >> (17 - exponent)


def clamp(value, low, high):
    return max(low, min(high, value))



# atan(2^-i) / (2 pi) x 2^48 from the library chapter, i = 0 to 11
ATAN48 = [0x200000000000, 0x12e4051d9df3, 0x09fb385b5ee4, 0x051111d41dde, 0x028b0d430e59, 0x0145d7e15904,
          0x00a2f61e5c28, 0x00517c5511d4, 0x0028be5346d1, 0x00145f2ebb31, 0x000a2f980092, 0x000517cc14a8]


def cordic_angle(x, y, angle_w=12, iterations=12, xy_guard=2, angle_guard=3):
    if x == 0 and y == 0:
        return 0
    z_w = angle_w + angle_guard
    steps = [(t + (1 << (47 - z_w))) >> (48 - z_w) for t in ATAN48[:iterations]]
    if x < 0:
        big_x, big_y, acc = -x << xy_guard, -y << xy_guard, 1 << (z_w - 1)
    else:
        big_x, big_y, acc = x << xy_guard, y << xy_guard, 0
    for i in range(iterations):
        if big_y >= 0:
            big_x, big_y, acc = big_x + (big_y >> i), big_y - (big_x >> i), acc + steps[i]
        else:
            big_x, big_y, acc = big_x - (big_y >> i), big_y + (big_x >> i), acc - steps[i]
    angle = ((acc + (1 << (angle_guard - 1))) % (1 << z_w)) >> angle_guard
    return angle - (1 << angle_w) if angle >= 1 << (angle_w - 1) else angle


SINE_QUARTER = [math.floor(16384.0 * math.sin(2.0 * math.pi * i / 2048.0) + 0.5) for i in range(513)]


def sincos(phase):
    """ok_sincos with PHASE_BITS = 11 and FRAC = 14, as (cosine, sine)."""
    quadrant, j = divmod(phase % 2048, 512)
    near, far = SINE_QUARTER[j], SINE_QUARTER[512 - j]
    return [(far, near), (-near, far), (-far, -near), (near, -far)][quadrant]


def word_index(cir, sent, previous):
    """Rotation index p of a channel word after the first, and whether the word was measured."""
    x_re = x_im = energy = 0
    for r in range(32):
        for a in range(2):
            h_re, h_im = (saturate(v >> 8, 16) for v in cir[r][2 * a:2 * a + 2])
            p_re, p_im = (saturate(v >> 8, 16) for v in sent[r][2 * a:2 * a + 2])
            x_re += h_re * p_re + h_im * p_im
            x_im += h_im * p_re - h_re * p_im
            energy += p_re * p_re + p_im * p_im
    if energy == 0 or 4 * (abs(x_re) + abs(x_im)) < energy:
        return previous, False
    shift = 0
    while not all(-(1 << 17) <= v >> shift < 1 << 17 for v in (x_re, x_im)):
        shift += 1
    theta = cordic_angle(x_re >> shift, x_im >> shift)
    return ((4096 - theta + 1) >> 1) % 2048, True


def turn(row, index):
    cos, sin = sincos(index)
    result = []
    for a in range(2):
        re, im = row[2 * a:2 * a + 2]
        result.append(saturate((re * cos - im * sin + 8192) >> 14, 32))
        result.append(saturate((re * sin + im * cos + 8192) >> 14, 32))
    return result


class SyncWords:
    """Sync-word CIR averaging and the change sent with each refresh."""

    def __init__(self):
        self.burst = None
        self.countdown = 0
        self.weight = 0
        self.change_shift = 0
        self.channel_words = 0
        self.average = None
        self.sent = None
        self.tracked = None
        self.strongest = 0
        self.held = 0
        self.followed = 0
        self.caught_up = 0
        self.joined = 0
        self.waiting = set()
        self.index = 0
        self.measured = 0
        self.kept = 0

    def close(self, burst):
        """End marker of a burst. Once the last counted word's burst has closed, the next word starts a
        burst whatever its id."""
        if burst == self.burst:
            self.burst = None

    def word(self, burst, taps, matrix, refresh_period, avg_weight, change_shift):
        """taps[c][p] with p = ant0 re, ant0 im, ant1 re, ant1 im. Returns the 32 changes or None."""
        if burst != self.burst:
            self.burst = burst
            self.countdown = refresh_period
            self.weight = avg_weight
            self.change_shift = change_shift
            self.channel_words = 1
            self.tracked = [False] * 32
            self.average = [[0] * 4 for _ in range(32)]
            self.waiting = set()
            self.index = 0
        elif self.countdown == 1:
            self.countdown = refresh_period
            self.channel_words += 1
        else:
            self.countdown -= 1
            return None
        n = self.channel_words
        cir = []
        for r in range(32):
            row = []
            for p in range(4):
                total = sum(matrix_term(taps[c][p], matrix[32 * r + c]) for c in range(32))
                row.append(clamp(total, -(1 << 31), (1 << 31) - 1))
            cir.append(row)

        # the word is turned onto the phase of what has been sent
        if n > 1:
            self.index, measured = word_index(cir, self.sent, self.index)
            self.measured += measured
            self.kept += not measured
            cir = [turn(row, self.index) for row in cir]

        # every tap is averaged, with the weight stepping down to 2^-w over the warm-up
        shift = min(self.weight, n.bit_length() - 1)
        for r in range(32):
            for p in range(4):
                self.average[r][p] += (cir[r][p] - self.average[r][p]) >> shift

        # a tap joins the tracked set once its average reaches an eighth of the strongest
        strength = [sum(abs(v) for v in row) for row in self.average]
        self.strongest = max(strength)
        for r in range(32):
            if 8 * strength[r] >= self.strongest and not self.tracked[r]:
                self.tracked[r] = True
                if n > 1:
                    self.joined += 1

        if n <= 1 << self.weight:
            self.sent = [row[:] for row in self.average]
            return None if n == 1 else [[0] * 4 for _ in range(32)]

        # the tracked taps go together once one of them has moved by 2^-c of the strongest
        sizes = [sum(abs(self.average[r][p] - self.sent[r][p]) for p in range(4)) for r in range(32)]
        moved = self.change_shift == 0 or any(
            self.tracked[r] and (sizes[r] << self.change_shift) >= self.strongest for r in range(32))
        changes = []
        for r in range(32):
            row = []
            significant = self.tracked[r] and moved
            if self.tracked[r]:
                if significant:
                    self.followed += 1
                    if r in self.waiting:
                        self.caught_up += 1
                        self.waiting.discard(r)
                else:
                    self.held += 1
                    self.waiting.add(r)
            for p in range(4):
                if not significant:
                    row.append(0)
                    continue
                delta = clamp(self.average[r][p] - self.sent[r][p] + 128, -(1 << 23), (1 << 23) - 1) >> 8
                self.sent[r][p] += delta << 8
                row.append(delta)
            changes.append(row)
        return changes
