"""Expected cosine and sine of every table phase, from the quadrant rule of the equalizer chapter."""

import numpy as np

CONFIGURATIONS = [(10, 16, 14), (8, 12, 10)]


def table(phase_bits, frac):
    quarter = 1 << (phase_bits - 2)
    steps = np.arange(quarter + 1)
    rising = np.floor((1 << frac) * np.sin(2 * np.pi * steps / (4 * quarter)) + 0.5).astype(np.int64)
    phase = np.arange(1 << phase_bits)
    quadrant = phase // quarter
    index = phase % quarter
    cosine = np.select([quadrant == 0, quadrant == 1, quadrant == 2, quadrant == 3],
                       [rising[quarter - index], -rising[index], -rising[quarter - index], rising[index]])
    sine = np.select([quadrant == 0, quadrant == 1, quadrant == 2, quadrant == 3],
                     [rising[index], rising[quarter - index], -rising[index], -rising[quarter - index]])
    return cosine, sine


def main():
    for phase_bits, out_w, frac in CONFIGURATIONS:
        cosine, sine = table(phase_bits, frac)
        assert np.all(np.abs(cosine) < (1 << (out_w - 1))) and np.all(np.abs(sine) < (1 << (out_w - 1)))
        reference = np.exp(2j * np.pi * np.arange(1 << phase_bits) / (1 << phase_bits)) * (1 << frac)
        assert np.max(np.abs(cosine - reference.real)) <= 0.5 and np.max(np.abs(sine - reference.imag)) <= 0.5
        with open(f"sincos_{phase_bits}_{out_w}_{frac}.txt", "w") as handle:
            for c, s in zip(cosine, sine):
                handle.write(f"{c} {s}\n")


if __name__ == "__main__":
    main()
