"""Re-arms that name the first sample decided, at 20, 5 and 1.25 MSps.

The expected results are the same at every spacing. Each short training is already running
when the detector resumes, so the rise count starts at the first sample decided, and after a
re-arm that brings in a bank with another D it starts 2D samples after it. A pulse that comes
after the live beat of the sample before the index (lead 3 at four cycles a beat) must still
give the same decisions.
"""

import os
import subprocess
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

try:
    import numpy as np  # noqa: F401
except ImportError:
    subprocess.run([sys.executable, "-m", "pip", "install", "--quiet", "numpy"], check=True)

from stimulus import Stimulus  # noqa: E402

SHORT = {"threshold": 0x3800, "rise_dwell": 8, "fall_dwell": 8, "min_power": 500,
         "fall_timeout": 600, "repeat": 16}
LONG = {"threshold": 0x3800, "rise_dwell": 8, "fall_dwell": 8, "min_power": 500,
        "fall_timeout": 2400, "repeat": 64}
SIGMA = 20.0

stimulus = Stimulus(13)
noise = stimulus.noise
burst = stimulus.burst
add = stimulus.add

add(noise(600, SIGMA), 0, 16, 1)
# re-arm 0 brings in D = 64 while the next training runs
add(burst(16, 10, 0, 400, 20, 0.003), 0, 16, 1)
add(burst(64, 30, 0, 400, 20, -0.002), 0, 16, 1)
# re-arm 1 keeps the bank, with its pulse late at four cycles a beat
add(burst(64, 30, 0, 400, 20, 0.001), 0, 16, 1)
# re-arm 2 brings back D = 16
add(burst(16, 40, 40, 400, 20, 0.002), 0, 16, 1)
# a plateau longer than the timeout, whose re-arm brings in D = 64 inside the same training
add(burst(16, 90, 40, 400, 20, -0.001), 0, 16, 1)
add(noise(1200, SIGMA), 0, 16, 1)

stimulus.write([SHORT, LONG], activations=[1, None, 0, None, 1, None, None, None], rearm_delay=150)
