"""Stimulus and expected results of the detector tests, written into the build folder."""

import numpy as np

from detect_model import Detector

START_INDEX = 0xFFFFF000
REARM_DELAY = 100
# The first sample decided after a re-arm lies this many samples after the re-arm sample. With 16
# the pulse comes ahead of the live beat of the sample before it at every spacing, with 3 it comes
# later at four or five cycles a beat, and with 0 the re-arm sample itself was decided before it.
LEADS = (16, 3, 0)
# live beats are SPACING cycles apart and the testbench applies a beat's bank two cycles ahead
# of it. A decision comes DECISION_CYCLES after the beat, so a bank change in that span reaches
# the samples of the preceding STALE_BEATS beats while they are in flight.
SPACING = 5
SETTINGS_LEAD = 2
DECISION_CYCLES = 33
STALE_BEATS = (DECISION_CYCLES + SETTINGS_LEAD) // SPACING


class Stimulus:
    def __init__(self, seed):
        self.rng = np.random.default_rng(seed)
        self.segments = []

    def noise(self, length, sigma):
        rng = self.rng
        return sigma * (rng.standard_normal((2, length)) + 1j * rng.standard_normal((2, length)))

    def burst(self, repeat, reps, data, amplitude, snr_db, cfo):
        rng = self.rng
        pattern = (rng.choice([-1, 1], (2, repeat)) + 1j * rng.choice([-1, 1], (2, repeat)))
        short = np.tile(pattern, reps)
        payload = rng.choice([-1, 1], (2, data)) + 1j * rng.choice([-1, 1], (2, data))
        clean = np.concatenate([short, payload], axis=1) * amplitude / np.sqrt(2)
        out = np.zeros_like(clean)
        for a in range(2):
            taps = (rng.standard_normal(4) + 1j * rng.standard_normal(4)) * np.array([1, 0.5, 0.3, 0.2])
            taps[0] = 1.0
            out[a] = np.convolve(clean[a], taps)[: clean.shape[1]]
        n = np.arange(out.shape[1])
        out *= np.exp(2j * np.pi * cfo * n)
        sigma = amplitude / np.sqrt(2) / 10 ** (snr_db / 20)
        return out + self.noise(out.shape[1], sigma)

    def add(self, signal, bank, repeat, two, active=1, settling=0):
        self.segments.append((signal, bank, repeat, two, active, settling))

    def write(self, modes, activations=None, rearm_delay=REARM_DELAY):
        """Runs the model over the segments and writes the files the testbench reads. With
        activations, the k-th re-arm makes bank activations[k] active (None keeps the bank),
        as the register file does once the detector's wait ends, and every beat from the first
        sample decided after it carries that bank and its D, whatever its segment says."""
        rng = self.rng
        beats = []
        for signal, bank, repeat, two, active, settling in self.segments:
            for k in range(signal.shape[1]):
                beats.append((bank, repeat, two, active,
                              [(quantize(signal[a, k].real), quantize(signal[a, k].imag)) for a in range(2)],
                              settling))

        detector = Detector(modes)
        history = []
        restart_at = 0
        used = None
        rearm_at = None
        rearms = 0
        override = None
        switch_at = None
        pending = None
        events = {"detect": 0, "fall": 0, "timeout": 0}
        with open("stimulus.txt", "w") as stim, open("expected.txt", "w") as expect:
            for n, (bank, repeat, two, active, current, settling) in enumerate(beats):
                if switch_at == n:
                    override = pending
                if override is not None:
                    bank, repeat, two = override, modes[override]["repeat"], 1
                if not two:
                    current = [current[0], (0, 0)]
                if (repeat, two) != used:
                    used = (repeat, two)
                    restart_at = n
                history.append(current)

                def tap(lag):
                    if n - lag >= restart_at:
                        return history[n - lag]
                    return [(int(rng.integers(-2048, 2048)), int(rng.integers(-2048, 2048))) for _ in range(2)]

                lag_one = tap(repeat)
                lag_two = tap(2 * repeat)
                later = [(b[0], b[3]) for b in beats[n: n + STALE_BEATS + 1]]
                stale = any(setting != later[0] for setting in later)
                p_re, p_im, r, test, event = detector.sample(n, repeat, two, current, lag_one, lag_two,
                                                             active, bank, stale, settling)
                rearm = 0
                resume = 0
                activate = -1
                if rearm_at == n:
                    if activations is not None and activations[rearms] is not None:
                        activate = activations[rearms]
                    # a new bank is in force from the index only when the pulse comes early
                    lead = LEADS[0] if activate >= 0 else LEADS[rearms % len(LEADS)]
                    resume = n + lead
                    detector.rearm(resume)
                    rearm = 1
                    rearm_at = None
                    if activate >= 0:
                        pending = activate
                        switch_at = resume
                    rearms += 1
                flags = [0, 0, 0]
                burst_id = -1
                if event:
                    events[event[0]] += 1
                    if event[0] == "detect":
                        flags[0] = 1
                        burst_id = event[1]
                    else:
                        flags[1 if event[0] == "fall" else 2] = 1
                        rearm_at = n + rearm_delay
                index = (START_INDEX + n) % (1 << 32)
                values = [v for s in (current, lag_one, lag_two) for pair in s for v in pair]
                resume_index = (START_INDEX + resume) % (1 << 32)
                stim.write(f"{index} {bank} {repeat} {two} {active} {rearm} {resume_index} {activate} {settling} "
                           + " ".join(map(str, values)) + "\n")
                expect.write(f"{index} {p_re} {p_im} {flags[0]} {flags[1]} {flags[2]} {burst_id} {bank}\n")

        with open("modes.txt", "w") as handle:
            for mode in modes:
                handle.write(f"{mode['threshold']:04x} {mode['rise_dwell']} {mode['fall_dwell']} "
                             f"{mode['min_power']} {mode['fall_timeout']} {mode.get('repeat', 16)}\n")

        with open("summary.txt", "w") as handle:
            handle.write(f"{len(beats)} {events['detect']} {events['fall']} {events['timeout']}\n")
        print("beats", len(beats), "events", events)


def quantize(value):
    return int(np.clip(np.floor(value + 0.5), -2048, 2047))
