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

from stimulus import Stimulus

MODE = {"threshold": 0x3800, "rise_dwell": 8, "fall_dwell": 8, "min_power": 500,
        "fall_timeout": 600}

stimulus = Stimulus(7)
noise = stimulus.noise
burst = stimulus.burst
add = stimulus.add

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

# AGC settling through a whole training, ending in the middle of one, and rising in a plateau
add(noise(800, SIGMA), 0, 16, 1, 1, 1)
add(burst(16, 10, 600, 400, 20, 0.001), 0, 16, 1, 1, 1)
add(noise(1500, SIGMA), 0, 16, 1, 1, 1)
two_parts = burst(16, 12, 600, 400, 20, -0.002)
add(two_parts[:, :90], 0, 16, 1, 1, 1)
add(two_parts[:, 90:], 0, 16, 1, 1, 0)
add(noise(1500, SIGMA), 0, 16, 1)
two_parts = burst(16, 12, 600, 400, 20, 0.002)
add(two_parts[:, :100], 0, 16, 1)
add(two_parts[:, 100:], 0, 16, 1, 1, 1)
add(noise(1500, SIGMA), 0, 16, 1, 1, 1)
add(noise(600, SIGMA), 0, 16, 1)

stimulus.write([MODE, MODE])
