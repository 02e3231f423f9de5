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


def turned(taps, angle):
    """taps[r] = (ant0 re, ant0 im, ant1 re, ant1 im) turned by angle radians."""
    result = np.array(taps, dtype=float)
    for a in range(2):
        z = (result[:, 2 * a] + 1j * result[:, 2 * a + 1]) * np.exp(1j * angle)
        result[:, 2 * a] = z.real
        result[:, 2 * a + 1] = z.imag
    return result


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
        # burst, bank, refresh period, weight, change threshold shift, words, tap scale, and the
        # tap that rises from nothing to the strongest over the burst (-1 for none)
        (1, 0, 1, 0, 4, 4, 2.0 ** 14, -1),
        (2, 0, 1, 5, 0, 36, 2.0 ** 14, -1),
        (3, 1, 2, 3, 2, 22, 2.0 ** 10, -1),
        (4, 0, 3, 1, 15, 10, 2.0 ** 22, -1),
        (5, 1, 1, 2, 6, 7, 2.0 ** 23, -1),
        (6, 0, 16, 0, 4, 18, 2.0 ** 12, -1),
        (7, 1, 1, 0, 3, 5, 2.0 ** 16, -1),
        (8, 0, 1, 1, 3, 12, 2.0 ** 16, 9),
    ]
    count = 0
    held = 0
    followed = 0
    caught_up = 0
    joined = 0
    for burst, bank, period, weight, change, words, scale, rising in plans:
        if settings.get(bank) != (period, weight, change):
            settings[bank] = (period, weight, change)
            stim.append(f"P {bank} {period} {weight} {change}")
        base = rng.normal(size=(32, 4)) * scale / 4.0
        if rising >= 0:
            base[rising] = 0.0
        angle = 0.0
        step = rng.uniform(-0.6, 0.6)
        for symbol in range(words):
            if rising >= 0:
                base[rising] = np.full(4, scale * symbol / words)
            taps = turned(base, angle) + rng.normal(size=(32, 4)) * scale / 16.0
            taps = np.clip(np.round(taps), -TAP_LIMIT - 1, TAP_LIMIT)
            angle += step
            taps = [[int(v) for v in row] for row in taps]
            baseline = burst != model.burst
            before = (model.held, model.followed, model.caught_up, model.joined)
            changes = model.word(burst, taps, matrices[bank], period, weight, change)
            held += model.held - before[0]
            followed += model.followed - before[1]
            caught_up += model.caught_up - before[2]
            joined += model.joined - before[3]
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
    # both sides of the change threshold and a tap joining the tracked set must be reached, or the
    # run proves nothing about them. A held change sent later is worked by hand in the threshold run.
    if held == 0 or followed == 0 or joined == 0:
        sys.exit(f"{name}: {held} tracked-tap changes held, {followed} sent and {joined} taps joined after "
                 "word 1, all must occur")
    Path(f"{name}_stim.txt").write_text("\n".join(stim) + "\n")
    Path(f"{name}_expect.txt").write_text("\n".join(expect) + "\n")
    print(f"{name}: {len(plans)} bursts, {len(expect) // 32} refresh sets, "
          f"{followed} tracked-tap changes sent, {held} held, {caught_up} sent after a hold, "
          f"{joined} taps joined after word 1")


def threshold_scenario(name):
    """Changes placed exactly on both sides of the threshold, with a matrix that passes the taps through."""
    identity = [0x1C00 if address // 32 == address % 32 else 0 for address in range(1024)]
    stim = [f"Y {bank} {address} {bits}" for bank in range(2) for address, bits in enumerate(identity)]
    expect = []
    strongest = (1 << 22) + 1
    quarter = 1 << 20

    def baseline_taps():
        taps = [[0, 0, 0, 0] for _ in range(32)]
        taps[0] = [strongest, 0, 0, 0]
        for t in (1, 2, 5, 6, 7):
            taps[t] = [quarter, 0, 0, 0]
        # every stored tap is real and every imaginary move is matched on the other antenna, so the
        # reference sum stays real and no word is turned
        taps[3] = [quarter // 2, 0, quarter // 2, 0]
        taps[4] = [quarter // 4, 0, quarter // 4, 0]
        # tap 10 misses the tracking test by one and tap 11 passes it by one
        taps[10] = [strongest // 8, 0, 0, 0]
        taps[11] = [strongest // 8 + 1, 0, 0, 0]
        return taps

    def moved(word, limit):
        """Taps of word 2, 3 or 4 of a burst, moved by limit, limit - 1 or their sum across parts."""
        taps = baseline_taps()
        half = (limit - 1) // 2
        quarter_limit = limit // 4
        taps[1][0] += limit
        if word == 2:
            taps[2][0] += limit - 1
        taps[3][0] += half // 2
        taps[3][2] += half // 2
        taps[3][1] -= half // 2 + (limit // 2 if word >= 4 else 0)
        taps[3][3] += half // 2 + (limit // 2 if word >= 4 else 0)
        for p, move in enumerate((quarter_limit, -quarter_limit, limit - 3 * quarter_limit, quarter_limit)):
            taps[4][p] += move
        taps[6][0] += limit - 1 + (1 if word >= 3 else 0)
        if word >= 5:
            taps[5][0] += limit
        taps[7][0] -= limit
        # tap 10 moves down while it is not tracked, then up past the tracking test
        taps[10][0] += -limit if word == 2 else 4 * limit
        taps[11][0] += limit
        return taps

    def rounded(value):
        return (value + 128) >> 8

    # burst, bank, change threshold shift, words with a held value for the threshold
    plans = [(1, 0, 4), (2, 1, 9), (3, 0, 0)]
    model = SyncWords()
    for burst, bank, change in plans:
        stim.append(f"P {bank} 1 0 {change}")
        limit = -(-strongest // (1 << max(change, 4)))
        for word in range(1, 6):
            taps = baseline_taps() if word == 1 else moved(word, limit)
            if burst == 3 and word == 3:
                # a new setting in the bank does not reach a burst that has latched its own
                stim.append(f"P {bank} 1 0 15")
            changes = model.word(burst, taps, identity, 1, 0, change)
            if model.index != 0:
                sys.exit(f"{name}: burst {burst} word {word} is turned by index {model.index}")
            stim.append(f"K {2 if changes is not None else 1}")
            for t, row in enumerate(taps):
                stim.append(f"Z {burst} {bank} {word - 1} {t} " + " ".join(str(v) for v in row) + f" {int(t == 31)}")
            if changes is None:
                continue
            for t, row in enumerate(changes):
                expect.append(f"C {burst} {word - 1} {t} " + " ".join(str(v) for v in row))

            # the chapter's rule worked by hand, which the model must agree with
            sent = {t for t, row in enumerate(changes) if any(row)}
            # one tracked tap past the threshold sends every tracked tap's change
            if change == 0:
                wanted = {2: {1, 2, 3, 4, 6, 7, 11}, 3: {2, 10}, 4: {3}, 5: {5}}[word]
            else:
                wanted = {2: {1, 2, 3, 4, 6, 7, 11}, 3: {2, 10}, 4: set(), 5: {3, 5}}[word]
            if wanted is not None and sent != wanted:
                sys.exit(f"{name}: burst {burst} word {word} sends taps {sorted(sent)}, the rule gives {sorted(wanted)}")
            if change != 0 and word == 2 and (changes[1][0] != rounded(limit) or changes[7][0] != rounded(-limit)):
                sys.exit(f"{name}: burst {burst} word 2 sends {changes[1][0]} and {changes[7][0]}")
            # tap 3's change of word 4, held alone, goes with tap 5's in word 5
            if change != 0 and word == 5 and changes[3][1] != rounded(-(limit // 2)):
                sys.exit(f"{name}: burst {burst} word 5 sends {changes[3][1]} for a held change of {-(limit // 2)}")
            if word == 3 and changes[10][0] != rounded(4 * limit):
                sys.exit(f"{name}: burst {burst} word 3 sends {changes[10][0]} for a tap that joined with {4 * limit}")
    Path(f"{name}_stim.txt").write_text("\n".join(stim) + "\n")
    Path(f"{name}_expect.txt").write_text("\n".join(expect) + "\n")
    print(f"{name}: {len(plans)} bursts, {len(expect) // 32} refresh sets on the threshold")


def phase_scenario(seed, name):
    """Static channels whose words turn across the burst, words with no reference and faded words."""
    rng = np.random.default_rng(seed)
    identity = [0x1C00 if address // 32 == address % 32 else 0 for address in range(1024)]
    stim = [f"Y {bank} {address} {bits}" for bank in range(2) for address, bits in enumerate(identity)]
    expect = []
    model = SyncWords()
    channel = np.zeros((32, 4))
    for tap, power in ((2, 1.0), (3, 0.3), (5, 0.25), (9, 0.12)):
        channel[tap] = rng.normal(size=4) * np.sqrt(power / 2.0)
    scale = 2.0 ** 18
    # burst, weight, change shift, words, turn per word in radians, noise against the strongest tap,
    # and the words that are blank (no taps at all) or faded (the strong taps gone)
    plans = [
        (1, 3, 2, 40, 0.17, 2.0 ** -6, (), ()),
        (2, 2, 3, 30, -2.9, 2.0 ** -7, (), (12,)),
        (3, 1, 2, 12, 0.4, 2.0 ** -6, (0,), (5, 6)),
        (4, 0, 0, 8, 1.1, 2.0 ** -5, (), ()),
    ]
    for burst, weight, change, words, step, noise, blank, faded in plans:
        stim.append(f"P 0 1 {weight} {change}")
        measured, kept = model.measured, model.kept
        sent = 0
        for word in range(words):
            taps = turned(channel * scale, step * word) + rng.normal(size=(32, 4)) * scale * noise
            if word in blank:
                taps[:] = 0.0
            if word in faded:
                taps[[2, 3, 5, 9]] = 0.0
            taps = [[int(v) for v in row] for row in np.round(taps)]
            changes = model.word(burst, taps, identity, 1, weight, change)
            stim.append(f"K {2 if changes is not None else 1}")
            for t, row in enumerate(taps):
                stim.append(f"Z {burst} 0 {word} {t} " + " ".join(str(v) for v in row) + f" {int(t == 31)}")
            if changes is None:
                continue
            sent += sum(1 for row in changes if any(row))
            for t, row in enumerate(changes):
                expect.append(f"C {burst} {word} {t} " + " ".join(str(v) for v in row))
        # a static channel that only turns sends nothing once its words are turned back, unless every
        # change is sent (c = 0) or a faded word was averaged in
        if change != 0 and not faded and sent:
            sys.exit(f"{name}: burst {burst} turning {step} rad a word sent {sent} tap changes")
        if blank or faded:
            if model.kept == kept:
                sys.exit(f"{name}: burst {burst} kept no earlier rotation for its blank or faded words")
        if model.measured == measured:
            sys.exit(f"{name}: burst {burst} measured no word")
    Path(f"{name}_stim.txt").write_text("\n".join(stim) + "\n")
    Path(f"{name}_expect.txt").write_text("\n".join(expect) + "\n")
    print(f"{name}: {len(plans)} bursts, {len(expect) // 32} refresh sets, {model.measured} words measured, "
          f"{model.kept} kept the previous rotation")


def main():
    scenario(2027, "sync")
    threshold_scenario("threshold")
    phase_scenario(2029, "phase")
    # one reset in a baseline word's product and two in refresh words' products
    scenario(2028, "sync_reset", reset_words=(3, 5, 12))


if __name__ == "__main__":
    main()
