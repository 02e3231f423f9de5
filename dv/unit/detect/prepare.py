"""Writes the detector test's stimulus and expected results into the build folder."""

import os
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

try:
    import numpy as np  # noqa: F401
except ImportError:
    subprocess.run([sys.executable, "-m", "pip", "install", "--quiet", "numpy"], check=True)

import numpy as np

from detect_model import Detector

START_INDEX = 0xFFFFF000
REARM_DELAY = 100
MODE = {"threshold": 0x3800, "rise_dwell": 8, "fall_dwell": 8, "min_power": 500,
        "fall_timeout": 600}

rng = np.random.default_rng(7)
segments = []


def noise(length, sigma):
    return sigma * (rng.standard_normal((2, length)) + 1j * rng.standard_normal((2, length)))


def burst(repeat, reps, data, amplitude, snr_db, cfo):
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
    return out + noise(out.shape[1], sigma)


def add(signal, bank, repeat, two, active=1):
    segments.append((signal, bank, repeat, two, active))


SIGMA = 20.0
add(noise(2000, SIGMA), 0, 16, 1)
add(burst(16, 10, 600, 400, 15, 0.004), 0, 16, 1)
add(noise(1500, SIGMA), 0, 16, 1)
add(noise(1000, SIGMA), 1, 64, 1)
add(burst(64, 10, 600, 400, 15, -0.003), 1, 64, 1)
add(noise(1500, SIGMA), 1, 64, 1)
add(noise(800, SIGMA), 0, 16, 1)
add(burst(16, 10, 600, 2 * SIGMA * np.sqrt(2), 6, 0.01), 0, 16, 1)
add(noise(1500, SIGMA), 0, 16, 1)
add(np.zeros((2, 3000)), 0, 16, 1)
add(noise(300, SIGMA), 0, 16, 1, 0)
add(burst(16, 10, 600, 400, 20, 0.0), 0, 16, 1, 0)
add(noise(800, SIGMA), 0, 16, 1, 0)
add(noise(500, SIGMA), 0, 16, 1, 1)
add(burst(16, 120, 0, 400, 20, 0.002), 0, 16, 1)
add(noise(1500, SIGMA), 0, 16, 1)
one = burst(32, 10, 600, 400, 15, 0.005)
one[1] = burst(32, 30, 0, 800, 30, 0.0)[1][: one.shape[1]]
add(noise(800, SIGMA), 1, 32, 0)
add(one, 1, 32, 0)
add(noise(1500, SIGMA), 1, 32, 0)
add(noise(600, SIGMA), 0, 16, 1)


def quantize(value):
    return int(np.clip(np.floor(value + 0.5), -2048, 2047))


beats = []
for signal, bank, repeat, two, active in segments:
    for k in range(signal.shape[1]):
        beats.append((bank, repeat, two, active,
                      [(quantize(signal[a, k].real), quantize(signal[a, k].imag)) for a in range(2)]))

detector = Detector(MODE)
history = []
restart_at = 0
used = None
rearm_at = None
events = {"detect": 0, "fall": 0, "timeout": 0}
with open("stimulus.txt", "w") as stim, open("expected.txt", "w") as expect:
    for n, (bank, repeat, two, active, current) in enumerate(beats):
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
        decide_active = beats[min(n + 2, len(beats) - 1)][3]
        decide_bank = beats[min(n + 2, len(beats) - 1)][0]
        p_re, p_im, r, test, event = detector.sample(n, repeat, two, current, lag_one, lag_two,
                                                     decide_active, decide_bank)
        rearm = 0
        if rearm_at == n:
            detector.rearm()
            rearm = 1
            rearm_at = None
        flags = [0, 0, 0]
        burst_id = -1
        if event:
            events[event[0]] += 1
            if event[0] == "detect":
                flags[0] = 1
                burst_id = event[1]
            else:
                flags[1 if event[0] == "fall" else 2] = 1
                rearm_at = n + REARM_DELAY
        index = (START_INDEX + n) % (1 << 32)
        values = [v for s in (current, lag_one, lag_two) for pair in s for v in pair]
        stim.write(f"{index} {bank} {repeat} {two} {active} {rearm} " + " ".join(map(str, values)) + "\n")
        expect.write(f"{index} {p_re} {p_im} {flags[0]} {flags[1]} {flags[2]} {burst_id} {decide_bank}\n")

with open("summary.txt", "w") as handle:
    handle.write(f"{len(beats)} {events['detect']} {events['fall']} {events['timeout']}\n")
print("beats", len(beats), "events", events)
