"""A change of D that takes effect in the cycle of a live beat, from D = 0 after reset.

Bank 0 holds REPEAT 0 from reset, as it does before software writes it, and its D becomes 43
with the beat that starts the second segment. That beat is the restart sample and must add no
lag term, although the detector still holds the old D in that cycle. Two bursts of D = 43 follow,
and the testbench replays the stimulus once more from a reset taken in mid-stream.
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

MODE = {"threshold": 0x3800, "rise_dwell": 8, "fall_dwell": 8, "min_power": 500,
        "fall_timeout": 1200, "repeat": 43}
SIGMA = 20.0

stimulus = Stimulus(29)
noise = stimulus.noise
burst = stimulus.burst
add = stimulus.add

add(noise(300, SIGMA), 0, 0, 1)
add(noise(400, SIGMA), 0, 43, 1)
add(burst(43, 10, 500, 400, 20, 0.002), 0, 43, 1)
add(noise(600, SIGMA), 0, 43, 1)
add(burst(43, 10, 500, 400, 20, -0.003), 0, 43, 1)
add(noise(400, SIGMA), 0, 43, 1)

stimulus.write([MODE, MODE])
