"""Double-precision model of the receive chain, used to bound the RTL's errors."""

import numpy as np


class Mode:
    def __init__(self, record):
        self.log2n = record["log2n"]
        self.n = 1 << self.log2n
        self.guard = record["guard"]
        self.repeat = record["repeat"]
        self.nsym = record["nsym"]
        self.two_ant = bool(record["two_ant"])
        self.backoff = record.get("backoff", 0)
        self.sync_len = record.get("sync_len", 0)
        self.sync_period = record.get("sync_period", 0)
        self.threshold = record.get("threshold", 0.5)
        self.rise = record.get("rise", 16)
        self.fall = record.get("fall", 8)
        self.first_path_ratio = record.get("first_path_ratio", 0.5)
        self.first_path_span = record.get("first_path_span", 8)
        self.data_bins = np.array(record["data_bins"], dtype=int)
        self.pilot_bins = np.array(record["pilot_bins"], dtype=int)
        self.pilot_values = np.where(np.array(record["pilot_negative"], dtype=bool), -1.0, 1.0)
        lts = np.array(record["lts"], dtype=float)
        self.lts = lts[:, 0] + 1j * lts[:, 1]
        scale = 1.0 / np.sqrt(len(self.data_bins) + len(self.pilot_bins))
        self.lts_time = np.fft.ifft(self.lts) * self.n * scale
        self.loops = Loops()

    def freq(self, bins):
        """Signed frequency index of FFT bins."""
        bins = np.asarray(bins)
        return np.where(bins < self.n // 2, bins, bins - self.n)


class Loops:
    """Enables and gain shifts of the pilot loops, off unless set."""

    def __init__(self, freq=False, time=False, freq_kp=3, freq_ki=8, time_kp=3, time_ki=8):
        self.freq = freq
        self.time = time
        self.freq_kp = freq_kp
        self.freq_ki = freq_ki
        self.time_kp = time_kp
        self.time_ki = time_ki


class LoopState:
    """Second-order frequency and timing loops driven by each symbol's cpe and slope, in turns and samples.

    The update of symbol m is applied from symbol m + 2: its frequency step to the derotation with the
    phase kept continuous at the window start, its slip to the window position.
    """

    def __init__(self, loops, n):
        self.loops = loops
        self.n = n
        self.started = False
        self.ref = 0.0
        self.phase = 0.0
        self.integral = 0.0
        self.freq = 0.0
        self.delay = 0.0
        self.rate = 0.0
        self.issued = 0
        self.last_slip = 0
        self.pending = []

    def update(self, cpe, slope, reliable):
        """Take one symbol's cpe (turns) and slope (turns per subcarrier), return (step, slip)."""
        step = 0.0
        slip = 0
        if reliable and self.loops.freq:
            error = 0.0
            if self.started:
                error = (cpe - self.ref + 0.5) % 1.0 - 0.5
            self.phase += error
            self.ref = cpe
            x = self.phase / self.n
            self.integral += x / 2 ** self.loops.freq_ki
            new = self.integral + x / 2 ** self.loops.freq_kp
            step = new - self.freq
            self.freq = new
        if reliable and self.loops.time:
            applied = self.issued - self.last_slip
            delay = -slope * self.n + applied
            if not self.started:
                self.delay = delay
            error = delay - self.delay
            self.rate += error / 2 ** self.loops.time_ki
            self.delay += self.rate + error / 2 ** self.loops.time_kp
            ahead = self.delay + self.rate - self.issued
            if ahead > 0.5:
                slip = 1
            elif ahead < -0.5:
                slip = -1
            self.issued += slip
        self.last_slip = slip
        if reliable:
            self.started = True
        self.pending.append((step, slip))
        return step, slip

    def due(self, m):
        """Frequency step and slip that take effect at symbol m."""
        if m < 2 or m - 2 >= len(self.pending):
            return 0.0, 0
        return self.pending[m - 2]


def combine(h, y, bins):
    """Maximal-ratio combination of the antennas, normalized to the channel gain."""
    numerator = np.sum(np.conj(h[:, bins]) * y[:, bins], axis=0)
    return numerator / np.sum(np.abs(h[:, bins]) ** 2, axis=0)


def detect(rx, mode, start, stop):
    """Delay-and-correlate plateau: detection index, fall index and the coarse terms, or None."""
    d = mode.repeat
    segment = rx[:, start:stop]
    product = segment[:, d:] * np.conj(segment[:, :-d])
    energy = np.abs(segment[:, d:]) ** 2
    kernel = np.ones(d)
    p = sum(np.convolve(product[a], kernel)[d - 1:len(product[a])] for a in range(len(rx)))
    r = sum(np.convolve(energy[a], kernel)[d - 1:len(energy[a])] for a in range(len(rx)))
    metric = np.abs(p) ** 2 / np.maximum(r, 1e-30) ** 2
    above = metric >= mode.threshold
    offset = start + 2 * d - 1

    # a plateau with no kept term is a coarse rejection, and the search resumes 48 samples after its fall
    first = 0
    while True:
        run = 0
        detection = None
        for i in range(first, len(above)):
            run = run + 1 if above[i] else 0
            if run >= mode.rise:
                detection = i
                break
        if detection is None:
            return None
        run = 0
        fall = None
        for i in range(detection, len(above)):
            run = run + 1 if not above[i] else 0
            if run >= mode.fall:
                fall = i
                break
        if fall is None:
            return None
        terms = coarse_terms(p[detection:fall + 1], above[detection:fall + 1], mode)
        if len(terms):
            return detection + offset, fall + offset, terms
        first = fall + 48


def coarse_terms(plateau, passed, mode):
    """Repeat correlations that the coarse estimate sums, from the detection to the fall: every
    term safe by the fall whose plateau test D samples later passed."""
    d = mode.repeat
    margin = max(mode.fall, 1) + d
    fall_age = len(plateau) - 1
    ages = [k * d for k in range(64) if k * d + margin <= fall_age and passed[(k + 1) * d]]
    return plateau[ages]


def unwrap_tracked(angles, log2n):
    """Phases against the first, each unwrapped to the turn nearest a reference that follows them with a
    gain of 1/2 from N = 256 on and is the previous phase below."""
    gain = 0.5 if log2n >= 8 else 1.0
    unwrapped = np.zeros(len(angles))
    reference = 0.0
    for p in range(1, len(angles)):
        error = np.angle(np.exp(1j * (angles[p] - angles[0] - reference)))
        unwrapped[p] = reference + error
        reference += gain * error
    return unwrapped + angles[0]


def receive(rx, mode, search_start, search_stop):
    """Return the equalized data subcarriers of one burst, shape (nsym, ndata)."""
    n, g, d = mode.n, mode.guard, mode.repeat
    antennas = 2 if mode.two_ant else 1
    rx = rx[:antennas]
    found = detect(rx, mode, search_start, search_stop)
    if found is None:
        return None
    _, fall, terms = found

    # coarse frequency, turns per sample
    coarse = np.angle(np.sum(terms)) / (2 * np.pi * d)
    index = np.arange(rx.shape[1])
    rotated = rx * np.exp(-2j * np.pi * coarse * index)

    # LTS timing and first path
    # The window starts a margin before the nominal end of the short training, because the fall comes late more
    # often than early. A first path past the limit comes from a lock on copy 2 or an early fall and rejects the burst.
    margin = min(d, (n - d - g) // 4)
    limit = (g + d + margin + n) // 2
    first = fall - d - mode.fall - margin
    # the correlator reference is sign-quantized, as loaded into LTS_REF
    start = mode.lts_time[np.arange(64) % n]
    reference = np.where(start.real < 0, -1.0, 1.0) + 1j * np.where(start.imag < 0, -1.0, 1.0)
    magnitude = np.zeros(n)
    for c in range(n):
        window = rotated[:, first + c:first + c + 64]
        magnitude[c] = np.sum(np.abs(window @ np.conj(reference)) ** 2)
    peak = int(np.argmax(magnitude))
    s1 = peak
    for c in range(max(0, peak - mode.first_path_span), peak):
        if magnitude[c] >= mode.first_path_ratio * magnitude[peak]:
            s1 = c
            break
    if s1 > limit:
        return None
    s1 += first

    # fine frequency from the lag-N product over copy 2
    copy2 = rotated[:, s1 + n:s1 + 2 * n]
    copy1 = rotated[:, s1:s1 + n]
    fine = np.angle(np.sum(copy2 * np.conj(copy1))) / (2 * np.pi * n)
    rotated = rx * np.exp(-2j * np.pi * (coarse + fine) * index)

    # least squares on each copy, averaged
    used = np.abs(mode.lts) > 0
    start1 = s1 - mode.backoff
    y1 = np.fft.fft(rotated[:, start1:start1 + n], axis=1)
    y2 = np.fft.fft(rotated[:, start1 + n:start1 + 2 * n], axis=1)
    h = np.zeros((antennas, n), dtype=complex)
    h[:, used] = (y1[:, used] + y2[:, used]) / 2 / mode.lts[used]

    loops = LoopState(mode.loops, n)
    shift = 0
    loop_freq = 0.0
    loop_phase = 0.0
    previous_begin = None
    out = []
    for m in range(mode.nsym):
        step, slip = loops.due(m)
        shift += slip
        begin = s1 + 2 * n + m * (n + g) + g - mode.backoff + shift
        if mode.sync_len and mode.sync_period:
            begin += (m // mode.sync_period) * mode.sync_len

        # loop frequency on top of coarse plus fine, continuous in phase from window to window
        if previous_begin is not None:
            loop_phase += loop_freq * (begin - previous_begin)
        previous_begin = begin
        loop_freq += step
        turns = loop_phase + loop_freq * np.arange(n)
        y = np.fft.fft(rotated[:, begin:begin + n] * np.exp(-2j * np.pi * turns), axis=1)

        # common phase and slope from a least-squares line through the pilot phases, weighted equally,
        # each unwrapped against a reference, with pilots of zero value left out
        pilots = combine(h, y, mode.pilot_bins) * mode.pilot_values
        carried = pilots != 0
        pilots = pilots[carried]
        pb = mode.pilot_bins[carried]
        cpe = slope = 0.0
        if len(pb):
            phases = unwrap_tracked(np.angle(pilots), mode.log2n)
            k = mode.freq(pb)
            cpe = np.mean(phases)
            if np.ptp(k) != 0:
                slope, cpe = np.polyfit(k, phases, 1)

        db = mode.data_bins
        out.append(combine(h, y, db) * np.exp(-1j * (cpe + slope * mode.freq(db))))

        reliable = len(pb) >= 2 and np.ptp(mode.freq(pb)) != 0
        loops.update(cpe / (2 * np.pi), slope / (2 * np.pi), reliable)
    return np.array(out)


def evm_db(received, reference):
    error = np.mean(np.abs(received - reference) ** 2)
    return 10 * np.log10(error / np.mean(np.abs(reference) ** 2))
