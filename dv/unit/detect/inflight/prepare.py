"""Bank and valid-flag changes while samples are in the detector's pipeline.

Bank 0 has a threshold no sample can pass and bank 1 a low one, with the same D and antenna
count, so a change never restarts the sums and only the decisions tell the banks apart. Every
change comes while the detector searches, as the register file allows, and the one-beat changes
come just before the rise count of a plateau is reached.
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

NEVER = {"threshold": 0x7BFF, "rise_dwell": 8, "fall_dwell": 8, "min_power": 500,
         "fall_timeout": 2000}
LOW = {"threshold": 0x3400, "rise_dwell": 8, "fall_dwell": 8, "min_power": 500,
       "fall_timeout": 2000}
SIGMA = 20.0
# a plateau passes from its 22nd sample, so a one-beat change at the 32nd catches the samples
# that would reach the rise count
FLIP = 32

stimulus = Stimulus(11)
add = stimulus.add


def plateau():
    return stimulus.burst(16, 60, 0, 400, 30, 0.003)


add(stimulus.noise(700, SIGMA), 0, 16, 1)

# bank 0 to bank 1 in the middle of a plateau
signal = plateau()
add(signal[:, :300], 0, 16, 1)
add(signal[:, 300:], 1, 16, 1)
add(stimulus.noise(900, SIGMA), 1, 16, 1)

# the valid flag rises in the middle of a plateau
signal = plateau()
add(signal[:, :300], 1, 16, 1, 0)
add(signal[:, 300:], 1, 16, 1, 1)
add(stimulus.noise(900, SIGMA), 1, 16, 1)

# bank 1 to bank 0 and back for one beat
signal = plateau()
add(signal[:, :FLIP], 1, 16, 1)
add(signal[:, FLIP:FLIP + 1], 0, 16, 1)
add(signal[:, FLIP + 1:], 1, 16, 1)
add(stimulus.noise(900, SIGMA), 1, 16, 1)

# the valid flag drops for one beat
signal = plateau()
add(signal[:, :FLIP], 1, 16, 1)
add(signal[:, FLIP:FLIP + 1], 1, 16, 1, 0)
add(signal[:, FLIP + 1:], 1, 16, 1)
add(stimulus.noise(900, SIGMA), 1, 16, 1)

stimulus.write([NEVER, LOW])
