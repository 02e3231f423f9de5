"""Sample-level model of the burst detector, written from its chapter of the specification."""

import numpy as np

F16 = np.float16


def fp16_of(value, exponent):
    return F16(float(value) * 2.0 ** exponent)


def metric_pass(p_re, p_im, r, threshold_bits):
    threshold = np.array([threshold_bits], dtype=np.uint16).view(np.float16)[0]
    q = r.bit_length() - 1 if r > 0 else 0
    x = 6 - q
    a = fp16_of(p_re, x + 1)
    b = fp16_of(p_im, x + 1)
    rr = fp16_of(r, x)
    with np.errstate(over="ignore", invalid="ignore"):
        lhs = F16(a * a) + F16(b * b)
        rhs = F16(threshold * F16(rr * rr))
    if np.isnan(rhs):
        return False
    if np.signbit(rhs):
        return True
    return bool(lhs >= rhs)


def cmul_conj(a, b):
    return (a[0] * b[0] + a[1] * b[1], a[1] * b[0] - a[0] * b[1])


class Detector:
    def __init__(self, modes):
        self.modes = modes
        self.used = None
        self.warmup = 0
        self.corr = [[0, 0], [0, 0]]
        self.power = [0, 0]
        self.state = "SEARCH"
        self.run = 0
        self.age = 0
        self.next_id = 0

    def rearm(self, resume):
        """The framer's re-arm: nothing is decided before sample `resume`."""
        self.state = "WAIT"
        self.run = 0
        self.resume = resume

    def sample(self, n, repeat, two, current, lag_one, lag_two, active, bank, stale, settling=0):
        """Decide one sample with the settings of the bank it started with. A sample that is
        in flight when the active bank or its valid flag changes is stale and fails. A sample
        taken while the AGC settles never counts towards a rise."""
        restart = self.used != (repeat, two)
        if restart:
            self.used = (repeat, two)
            self.warmup = 0
        w = self.warmup
        for a in range(2):
            energy = current[a][0] ** 2 + current[a][1] ** 2
            if restart:
                self.corr[a] = [0, 0]
                self.power[a] = energy
                continue
            if w >= repeat:
                p = cmul_conj(current[a], lag_one[a])
                self.corr[a][0] += p[0]
                self.corr[a][1] += p[1]
            self.power[a] += energy
            if w >= 2 * repeat:
                p = cmul_conj(lag_one[a], lag_two[a])
                self.corr[a][0] -= p[0]
                self.corr[a][1] -= p[1]
                self.power[a] -= lag_two[a][0] ** 2 + lag_two[a][1] ** 2
        self.warmup = min(w + 1, 2 * repeat)
        antennas = 2 if two else 1
        p_re = sum(self.corr[a][0] for a in range(antennas))
        p_im = sum(self.corr[a][1] for a in range(antennas))
        r = sum(self.power[a] for a in range(antennas))

        if self.state == "WAIT" and n >= self.resume:
            self.state = "SEARCH"
        m = self.modes[bank]
        test = (w >= 2 * repeat and active and not stale and r != 0 and r >= m["min_power"]
                and metric_pass(p_re, p_im, r, m["threshold"]))
        event = None
        rise = max(m["rise_dwell"], 1)
        fall = max(m["fall_dwell"], 1)
        timeout = max(m["fall_timeout"], 1)
        if self.state == "SEARCH":
            rising = test and not settling
            self.run = min(self.run + 1, 1023) if rising else 0
            if rising and self.run >= rise:
                self.state = "PLATEAU"
                self.run = 0
                self.age = 0
                event = ("detect", self.next_id, bank)
                self.next_id = (self.next_id + 1) % 256
        elif self.state == "PLATEAU":
            self.run = min(self.run + 1, 1023) if not test else 0
            self.age = min(self.age + 1, 65535)
            if not test and self.run >= fall:
                self.state = "HOLD"
                event = ("fall",)
            elif self.age >= timeout:
                self.state = "HOLD"
                event = ("timeout",)
        return p_re, p_im, r, test, event
