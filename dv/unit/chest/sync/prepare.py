"""Writes the sync-word stimulus and the expected CIR changes for the matrix-product testbench."""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
from chest_model import SyncWords  # noqa: E402

TAP_LIMIT = (1 << 23) - 1


def random_matrix(rng, style):
    """binary16 bits of 1,024 elements. Styles mix normal values, subnormals, large exponents and infinities."""
    if style == "normal":
        values = rng.normal(size=1024) * 2.0 ** rng.integers(-12, 2, size=1024)
        return [int(v) for v in values.astype(np.float16).view(np.uint16)]
    bits = []
    for _ in range(1024):
        sign = int(rng.integers(0, 2)) << 15
        choice = rng.integers(0, 8)
        if choice == 0:
            exponent = 0
        elif choice == 1:
            exponent = 31
        elif choice == 2:
            exponent = int(rng.integers(17, 31))
        else:
            exponent = int(rng.integers(1, 17))
        bits.append(sign | (exponent << 10) | int(rng.integers(0, 1024)))
    return bits


def scenario(seed, name, reset_words=()):
    """reset_words lists words (counted over the run) in whose matrix product the unit is reset."""
    rng = np.random.default_rng(seed)
    stim = []
    expect = []
    model = SyncWords()
    matrices = {}
    settings = {}
    for bank, style in ((0, "normal"), (1, "wild")):
        matrices[bank] = random_matrix(rng, style)
        for address, bits in enumerate(matrices[bank]):
            stim.append(f"Y {bank} {address} {bits}")
    plans = [
        # burst, bank, refresh period, weight, words, tap scale
        (1, 0, 1, 0, 4, 2.0 ** 14),
        (2, 0, 1, 5, 5, 2.0 ** 14),
        (3, 1, 2, 3, 6, 2.0 ** 10),
        (4, 0, 3, 1, 7, 2.0 ** 22),
        (5, 1, 1, 2, 3, 2.0 ** 23),
        (6, 0, 16, 0, 18, 2.0 ** 12),
    ]
    count = 0
    held = 0
    followed = 0
    caught_up = 0
    for burst, bank, period, weight, words, scale in plans:
        if settings.get(bank) != (period, weight):
            settings[bank] = (period, weight)
            stim.append(f"P {bank} {period} {weight}")
        base = rng.normal(size=(32, 4)) * scale / 4.0
        for symbol in range(words):
            taps = np.clip(np.round(base + rng.normal(size=(32, 4)) * scale / 16.0), -TAP_LIMIT - 1, TAP_LIMIT)
            taps = [[int(v) for v in row] for row in taps]
            baseline = burst != model.burst
            before = (model.held, model.followed, model.caught_up)
            changes = model.word(burst, taps, matrices[bank], period, weight)
            held += model.held - before[0]
            followed += model.followed - before[1]
            caught_up += model.caught_up - before[2]
            kind = 2 if changes is not None else int(baseline)
            stim.append(f"K {kind}")
            for t, row in enumerate(taps):
                stim.append(f"Z {burst} {bank} {symbol} {t} " + " ".join(str(v) for v in row) + f" {int(t == 31)}")
            count += 1
            if count in reset_words:
                if kind == 0:
                    sys.exit(f"{name}: word {count} has no matrix product to cut")
                # the reset forgets the burst, so the next word is a baseline again
                stim.append("X")
                model = SyncWords()
                continue
            if changes is not None:
                for t, row in enumerate(changes):
                    expect.append(f"C {burst} {symbol} {t} " + " ".join(str(v) for v in row))
    # both sides of the change threshold must be reached, or the run proves nothing about it
    if held == 0 or followed == 0 or caught_up == 0:
        sys.exit(f"{name}: {held} kept-tap changes held, {followed} sent and {caught_up} sent after a hold, "
                 "all must occur")
    Path(f"{name}_stim.txt").write_text("\n".join(stim) + "\n")
    Path(f"{name}_expect.txt").write_text("\n".join(expect) + "\n")
    print(f"{name}: {len(plans)} bursts, {len(expect) // 32} refresh sets, "
          f"{followed} kept-tap changes sent, {held} held and {caught_up} sent after a hold")


def main():
    scenario(2027, "sync")
    # one reset in a baseline word's product and two in refresh words' products
    scenario(2028, "sync_reset", reset_words=(3, 5, 12))


if __name__ == "__main__":
    main()
