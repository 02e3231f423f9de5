#!/usr/bin/env python3
import subprocess
import sys

try:
    import numpy as np
except ImportError:
    subprocess.run([sys.executable, "-m", "pip", "install", "--quiet", "numpy"], check=True)
    import numpy as np

LAGS = 32
LENGTHS = (31, 63, 127, 255)
CANDIDATES = 64


def autocorrelation(chips):
    length = len(chips)
    rho = np.array([np.dot(chips[d:], chips[:length - d]) if d < length else 0.0 for d in range(LAGS)])
    index = np.arange(LAGS)
    return rho[np.abs(index[:, None] - index[None, :])]


def pick_word(length):
    # the best-conditioned of a fixed set of draws, so short words keep the noise gain low
    rng = np.random.default_rng(1000 + length)
    best = None
    for _ in range(CANDIDATES):
        chips = rng.choice(np.array([-1.0, 1.0]), size=length)
        condition = np.linalg.cond(autocorrelation(chips))
        if best is None or condition < best[0]:
            best = (condition, chips)
    return best[1]


# the run scales each inverse to FFT input units and rounds it to binary16 itself
def main():
    lines = []
    for length in LENGTHS:
        chips = pick_word(length)
        matrix = autocorrelation(chips)
        inverse = np.linalg.inv(matrix)
        residual = np.max(np.abs(matrix @ inverse - np.eye(LAGS)))
        if residual > 1e-9:
            sys.exit(f"inverse of the {length}-chip word is off by {residual}")
        lines.append(f"word {length} " + " ".join(str(int(c)) for c in chips))
        lines.append("inverse " + " ".join(f"{v:.17e}" for v in inverse.reshape(-1)))
        print(f"word {length}: condition {np.linalg.cond(matrix):.2f}, inverse residual {residual:.1e}")
    with open("sync_words.txt", "w") as out:
        out.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
