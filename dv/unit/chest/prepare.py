"""Writes the stimulus and expected results of every channel-estimator run into the build folder."""

import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
from chest_model import Estimator, Mode, SyncWords, matrix_term, refresh  # noqa: E402

JOB_LTS1 = 1
JOB_LTS2 = 2
JOB_DATA = 3
JOB_SYNC_REFRESH = 5
JOB_END = 7
END_ABORT = 1
END_REJECT = 2
BIN_ALL = 0
BIN_PILOT = 1
BIN_DATA = 2
BIN_MAX = (1 << 17) - 1

SMOOTH_COEF = [128, 56, 8, 0]


def frequency_order(size):
    return list(range(size // 2, size)) + list(range(size // 2))


def used_bins(size):
    edge = size * 26 // 64
    return list(range(1, edge + 1)) + list(range(size - edge, size))


def pilot_bins(size):
    used = used_bins(size)
    return [used[i * len(used) // 4 + len(used) // 8] for i in range(4)]


def lts_codes(rng, size):
    codes = [0] * size
    choices = [0x1, 0x3, 0x4, 0xC, 0x5, 0x7, 0xD, 0xF]
    for k in used_bins(size):
        codes[k] = int(rng.choice(choices))
    return codes


def code_value(code):
    part = {1: 1, 3: -1}
    return complex(part.get(code & 3, 0), part.get((code >> 2) & 3, 0))


def channel(rng, size, backoff, power):
    delays = np.array([0, 1, 2, 3]) + backoff
    profile = np.exp(-np.arange(4) / 1.5)
    profile /= profile.sum()
    taps = (rng.normal(size=4) + 1j * rng.normal(size=4)) * np.sqrt(profile / 2)
    k = np.arange(size)
    response = (taps[None, :] * np.exp(-2j * np.pi * np.outer(k, delays) / size)).sum(axis=1)
    return response * math.sqrt(power)


def quantize(value):
    return (max(-BIN_MAX - 1, min(BIN_MAX, int(round(value.real)))),
            max(-BIN_MAX - 1, min(BIN_MAX, int(round(value.imag)))))


class Scenario:
    def __init__(self, name, seed, log2n=6):
        self.log2n = log2n
        self.size = 1 << log2n
        self.used = used_bins(self.size)
        self.pilots = pilot_bins(self.size)
        self.name = name
        self.rng = np.random.default_rng(seed)
        self.stim = []
        self.expect = []
        self.lts = {}
        self.model = Estimator()
        self.modes = {}
        self.sync = SyncWords()
        self.matrix = {}
        self.autocorrelation = {}
        self.cir_words = 0

    def select_size(self, log2n):
        self.log2n = log2n
        self.size = 1 << log2n
        self.used = used_bins(self.size)
        self.pilots = pilot_bins(self.size)

    def set_mode(self, bank, mode, codes):
        self.modes[bank] = mode
        self.lts[bank] = codes
        self.mode_line(bank, mode)
        for k, code in enumerate(codes):
            self.stim.append(f"L {bank} {k} {code}")

    def beat(self, burst, bank, job, kind, bin_index, data, first, last, two_ant, marker=0, poison=0,
             negative=0, symbol=0, end_kind=0):
        d = [data[0][0], data[0][1], data[1][0], data[1][1]]
        self.stim.append(f"B {burst} {bank} {job} {symbol} {marker} {kind} {bin_index} {negative} {int(first)} "
                         f"{int(last)} {poison} {int(two_ant)} {end_kind} {self.log2n} " + " ".join(str(x) for x in d))

    def marker(self, burst, bank, two_ant, end_kind=0):
        self.beat(burst, bank, JOB_END, BIN_ALL, 0, [(0, 0), (0, 0)], True, True, two_ant, marker=1,
                  end_kind=end_kind)
        self.sync.close(burst)

    def wrap_ids(self, burst, bank, two_ant):
        """End markers of the 255 rejected bursts after burst, so that the next burst has its id again."""
        for step in range(1, 256):
            self.marker((burst + step) % 256, bank, two_ant, end_kind=END_REJECT)

    def mode_line(self, bank, mode):
        self.stim.append(f"M {bank} {mode.log2n} {int(mode.two_ant)} {mode.backoff} {int(mode.smooth_en)} "
                         + " ".join(str(c) for c in mode.coef) + f" {mode.lts_used} {mode.recip} "
                         f"{mode.refresh_period} {mode.avg_weight} {mode.change_shift}")

    def set_matrix(self, bank, chips, amplitude):
        """Inverse of the words's aperiodic autocorrelation over 32 lags, scaled by 1 / amplitude."""
        length = len(chips)
        rho = [sum(chips[n + d] * chips[n] for n in range(length - d)) for d in range(32)]
        autocorrelation = np.array([[rho[abs(i - j)] for j in range(32)] for i in range(32)], float)
        inverse = np.linalg.inv(autocorrelation) / amplitude
        halves = inverse.astype(np.float16).view(np.uint16).reshape(-1)
        self.matrix[bank] = [int(h) for h in halves]
        self.autocorrelation[bank] = autocorrelation
        for address, bits in enumerate(self.matrix[bank]):
            self.stim.append(f"Y {bank} {address} {bits}")

    def sync_word(self, burst, bank, symbol, mode, cir, expect=True, wait=True):
        """Sends a word's 32 correlations. cir[a][r] is the CIR at the word in FFT input units."""
        amplitude = 4.0
        taps = []
        for t in range(32):
            row = []
            for a in range(2):
                value = amplitude * sum(self.autocorrelation[bank][t][r] * cir[a][r] for r in range(32))
                value += (self.rng.normal() + 1j * self.rng.normal()) * 20.0 if a < (2 if mode.two_ant else 1) else 0
                row += [int(round(value.real)), int(round(value.imag))]
            taps.append(row)
        for t, row in enumerate(taps):
            self.stim.append(f"Z {burst} {bank} {symbol} {t} " + " ".join(str(v) for v in row) + f" {int(t == 31)}")
        # the matrix must give back the CIR in FFT input units, 8 fraction bits
        error = 0.0
        power = 0.0
        for r in range(32):
            estimate = complex(sum(matrix_term(taps[c][0], self.matrix[bank][32 * r + c]) for c in range(32)),
                               sum(matrix_term(taps[c][1], self.matrix[bank][32 * r + c]) for c in range(32)))
            error += abs(estimate / 256.0 - cir[0][r]) ** 2
            power += abs(cir[0][r]) ** 2
        if error / power > 0.01:
            sys.exit(f"{self.name}: sync-word CIR error {error / power:.4f}")
        changes = self.sync.word(burst, taps, self.matrix[bank], mode.refresh_period, mode.avg_weight,
                                 mode.change_shift)
        if changes is not None and expect:
            for r, row in enumerate(changes):
                self.expect.append(f"C {burst} {r} " + " ".join(str(v) for v in row))
            self.cir_words += 1
            if wait:
                self.stim.append(f"W {32 * self.cir_words}")
        return changes

    def refresh_job(self, burst, bank, mode, changes):
        size = 1 << mode.log2n
        shift = mode.log2n // 2
        beats = []
        spectra = []
        for a in range(2):
            impulse = np.zeros(size, complex)
            for r in range(32):
                impulse[(mode.backoff + r) % size] = complex(changes[r][2 * a], changes[r][2 * a + 1])
            spectra.append(np.fft.fft(impulse) / 2 ** shift)
        for i, k in enumerate(frequency_order(size)):
            data = [quantize(spectra[a][k]) for a in range(2)]
            beats.append((k, data))
            self.beat(burst, bank, JOB_SYNC_REFRESH, BIN_ALL, k, data, i == 0, i == size - 1, mode.two_ant)
        written = refresh(self.model.store, beats)
        self.stim.append("I")
        self.expect.append(f"U {burst} {size}")
        for k in range(size):
            self.expect.append(f"S {k} " + " ".join(str(p) for p in self.model.store[k]))

    def burst(self, burst, bank, snr_db, symbols=2, poison=False,
              refresh=False, power=3000.0 ** 2, reset_at=None, tamper=False,
              check_truth=True, words=0, reset_after_word=None, tail_word=False,
              spike_last=False, refresh_early=False, end_kind=0):
        mode = self.modes[bank]
        codes = self.lts[bank]
        self.select_size(mode.log2n)
        antennas = 2 if mode.two_ant else 1
        size = self.size
        response = [channel(self.rng, size, mode.backoff, power) for _ in range(antennas)]
        response += [np.zeros(size, complex)] * (2 - antennas)
        mean_power = np.mean([abs(response[a][k]) ** 2 for a in range(antennas) for k in self.used])
        sigma2 = mean_power / 10 ** (snr_db / 10) if snr_db is not None else 0.0
        order = frequency_order(size)

        def received():
            beats = []
            for k in order:
                x = code_value(codes[k])
                data = []
                for a in range(2):
                    if a < antennas:
                        noise = (self.rng.normal() + 1j * self.rng.normal()) * math.sqrt(sigma2 / 2)
                        data.append(quantize(response[a][k] * x + noise))
                    else:
                        data.append((0, 0))
                beats.append((k, data))
            return beats

        # both copies reach the unit on one phase reference
        copy1 = received()
        copy2 = received()
        if spike_last:
            # a full-scale last bin moves the leading one of both sums with the last term
            k, data = copy2[-1]
            copy2[-1] = (k, [(BIN_MAX, -BIN_MAX - 1) if a < antennas else (0, 0) for a in range(2)])
        for i, (k, data) in enumerate(copy1):
            self.beat(burst, bank, JOB_LTS1, BIN_ALL, k, data, i == 0, i == size - 1, mode.two_ant)
            if reset_at == ("lts1", i):
                self.stim.append("X 5")
                return
        self.model.copy1(copy1, codes)
        if tamper:
            # settings written after the burst started must not reach it
            other = Mode(mode.log2n, not mode.two_ant, 3, not mode.smooth_en, [200, 28, 0, 0], 7)
            self.mode_line(bank, other)
        for i, (k, data) in enumerate(copy2):
            self.beat(burst, bank, JOB_LTS2, BIN_ALL, k, data, i == 0, i == size - 1, mode.two_ant,
                      poison=int(poison))
            if reset_at == ("lts2", i):
                self.stim.append("X 3")
                return
        noise_var, snr, written = self.model.copy2(copy2, codes, mode)
        true_snr = mean_power / sigma2 if sigma2 > 0 else math.inf
        # the averaged copies keep sigma^2 / (2 |X|^2) of noise in the estimate
        weights = [abs(code_value(codes[k])) ** 2 for k in self.used]
        snr_bias = np.mean([1.0 / (2.0 * q) for q in weights])
        bound = 4.0 / math.sqrt(len(self.used) * antennas)
        if poison or sigma2 == 0 or not check_truth:
            bound = -1.0
        # a full read of the store would meet a refresh offered at once, so the refreshed store is
        # checked by the data reads instead
        points = 0 if refresh_early else size
        self.expect.append(f"R {burst} {noise_var} {snr} {sigma2 / 256.0:.6f} {min(true_snr, 1e6) + snr_bias:.6f} "
                           f"{bound:.6f} {antennas} {points}")
        for k in range(size):
            parts = written[k]
            self.expect.append(f"S {k} " + " ".join(str(p) for p in parts))
        # the channel as the combined copies see it: copy 1's phase reference
        for k in range(size):
            h = [response[a][k] for a in range(2)]
            self.expect.append(f"T {k} {int(k in self.used)} {h[0].real:.4f} {h[0].imag:.4f} {h[1].real:.4f} "
                               f"{h[1].imag:.4f}")
        # twice the noise of the averaged copies, plus room for the smoothing bias
        noise_nmse = snr_bias / true_snr
        if mode.smooth_en:
            noise_nmse *= (mode.coef[0] ** 2 + 2 * sum(c * c for c in mode.coef[1:])) / 256.0 ** 2
        nmse_max = -1.0 if poison or not check_truth else 2.0 * noise_nmse + 0.005
        # the power ratio varies with the noise left in the estimate, about sqrt(2 nmse / bins)
        gain = 1.0 + noise_nmse
        spread = 0.1 + 4.0 * math.sqrt(2.0 * noise_nmse / (len(self.used) * antennas))
        self.expect.append(f"G {nmse_max:.6f} {(1 - spread) * gain:.6f} {(1 + spread) * gain:.6f}")
        self.check_sensitivity(mode, response, antennas, nmse_max)
        cir = [[0j] * 32 for _ in range(2)]
        for a in range(antennas):
            for r in range(4):
                cir[a][r] = complex(*self.rng.normal(size=2)) * 300.0 / (r + 1)
        if refresh_early:
            # refresh jobs straight after copy 2 and after each other, with no data job between
            first = [[5, -3, 2, 0], [0, 1, -1, 4]] + [[0, 0, 0, 0]] * 30
            second = [[-2, 4, 0, 1]] + [[0, 0, 0, 0]] * 30 + [[1, 1, -1, -1]]
            self.refresh_job(burst, bank, mode, first)
            self.refresh_job(burst, bank, mode, second)
        pending = None
        for symbol in range(symbols):
            if refresh and symbol == 1:
                # a refresh job with no sync word before it still updates the store
                changes = [[5, -3, 2, 0]] + [[0, 0, 0, 0]] * 31
                self.refresh_job(burst, bank, mode, changes)
            entries = [(BIN_PILOT, k) for k in self.pilots]
            entries += [(BIN_DATA, k) for k in self.used if k not in self.pilots]
            for i, (kind, k) in enumerate(entries):
                data = [quantize(complex(*self.rng.integers(-4000, 4000, 2))) for _ in range(antennas)]
                data += [(0, 0)] * (2 - antennas)
                self.beat(burst, bank, JOB_DATA, kind, k, data, i == 0, i == len(entries) - 1, mode.two_ant,
                          negative=int(kind == BIN_PILOT and k % 2), symbol=symbol)
                if reset_at == ("data", i):
                    self.stim.append("X 1")
                    return
            if pending is not None:
                self.refresh_job(burst, bank, mode, pending)
                pending = None
            if symbol < words:
                for a in range(antennas):
                    for r in range(6):
                        cir[a][r] += complex(*self.rng.normal(size=2)) * 30.0
                cut = reset_after_word == symbol + 1
                pending = self.sync_word(burst, bank, symbol, mode, cir, expect=not cut)
                if cut:
                    # the matrix product of the word is cut short
                    self.stim.append("X 4")
                    self.sync = SyncWords()
                    return
        changes = None
        if tail_word:
            # the end marker follows the taps at once and must wait for the running product
            changes = self.sync_word(burst, bank, symbols, mode, cir, wait=False)
        self.marker(burst, bank, mode.two_ant, end_kind=end_kind)
        if changes is not None:
            self.stim.append(f"W {32 * self.cir_words}")
        if tamper:
            self.mode_line(bank, mode)

    def check_sensitivity(self, mode, response, antennas, nmse_max):
        """The smoothing check must fail for a filter that ignores the window ramp."""
        if not mode.smooth_en or mode.backoff == 0 or nmse_max > 0.02:
            return
        error = 0.0
        total = 0.0
        size = self.size
        for a in range(antennas):
            h = np.array([response[a][k] for k in sorted(self.used, key=lambda k: (k - size // 2) % size)])
            smoothed = np.convolve(np.concatenate([[h[0]] * 3, h, [h[-1]] * 3]),
                                   np.array(mode.coef[:0:-1] + mode.coef) / 256.0, mode="valid")
            error += np.sum(abs(smoothed - h) ** 2)
            total += np.sum(abs(h) ** 2)
        if error / total < nmse_max:
            sys.exit(f"{self.name}: a smoother without ramp removal would pass the NMSE bound")
        print(f"{self.name}: without ramp removal the NMSE would be {10 * math.log10(error / total):.1f} dB")

    def write(self, folder):
        (folder / f"{self.name}_stim.txt").write_text("\n".join(self.stim) + "\nE\n")
        (folder / f"{self.name}_expect.txt").write_text("\n".join(self.expect) + "\nE\n")


def standard_modes(scenario, two_ant, smooth, backoff):
    size = scenario.size
    used = len(scenario.used)
    scenario.set_mode(0, Mode(scenario.log2n, two_ant, backoff, smooth, SMOOTH_COEF, used),
                      lts_codes(scenario.rng, size))
    scenario.set_mode(1, Mode(scenario.log2n, not two_ant, size // 8, not smooth, SMOOTH_COEF, used),
                      lts_codes(scenario.rng, size))


def main():
    folder = Path.cwd()
    scenarios = []

    s = Scenario("two_ant", 11)
    standard_modes(s, True, False, 0)
    s.burst(0, 0, 25)
    s.burst(1, 0, 15)
    s.burst(2, 0, 30)
    scenarios.append(s)

    s = Scenario("one_ant", 12)
    standard_modes(s, False, False, 0)
    s.burst(3, 0, 20)
    s.burst(4, 0, 10)
    scenarios.append(s)

    s = Scenario("smooth", 13)
    standard_modes(s, True, True, 8)
    s.burst(5, 0, 25)
    s.burst(6, 0, 30, refresh=True)
    s.burst(7, 1, 25)
    scenarios.append(s)

    s = Scenario("modes", 14)
    standard_modes(s, True, False, 0)
    s.burst(8, 0, 25, tamper=True)
    s.burst(9, 1, 25, tamper=True)
    s.marker(10, 1, True, end_kind=2)
    s.burst(11, 0, 25, poison=True)
    s.burst(12, 1, 20)
    scenarios.append(s)

    s = Scenario("reset", 15)
    standard_modes(s, True, True, 8)
    s.burst(13, 0, 25)
    s.burst(14, 0, 25, reset_at=("lts1", 20))
    s.burst(15, 1, 25, reset_at=("lts2", 63))
    s.burst(23, 1, 25, reset_at=("data", 10))
    s.burst(24, 0, 25, reset_at=("lts2", 30))
    s.burst(16, 0, 25)
    scenarios.append(s)

    s = Scenario("large", 16, log2n=11)
    standard_modes(s, True, True, 256)
    s.burst(17, 0, 25, symbols=1)
    s.burst(18, 1, 20, symbols=1)
    scenarios.append(s)

    s = Scenario("sizes", 18)
    for burst, log2n in enumerate([7, 8, 9, 10, 6, 11]):
        size = 1 << log2n
        used = len(used_bins(size))
        bank = burst % 2
        coef = [int(c) for c in s.rng.integers(0, 40, 3)]
        mode = Mode(log2n, burst % 3 != 0, int(s.rng.integers(0, size // 4 + 1)), burst % 2 == 0,
                    [256 - 2 * sum(coef)] + coef, used)
        s.set_mode(bank, mode, lts_codes(s.rng, size))
        s.burst(30 + burst, bank, 25, symbols=1)
    scenarios.append(s)

    s = Scenario("sync", 19)
    standard_modes(s, True, False, 0)
    chips = [int(c) for c in s.rng.choice([-1, 1], 31)]
    s.set_matrix(0, chips, 4.0)
    s.set_matrix(1, [int(c) for c in s.rng.choice([-1, 1], 63)], 4.0)
    s.modes[0].refresh_period = 1
    s.modes[0].avg_weight = 1
    s.mode_line(0, s.modes[0])
    s.modes[1].refresh_period = 2
    s.modes[1].avg_weight = 0
    s.modes[1].change_shift = 0
    s.mode_line(1, s.modes[1])
    s.burst(40, 0, 25, symbols=6, words=4)
    s.burst(41, 1, 25, symbols=7, words=5)
    s.burst(42, 0, 25, symbols=4, words=2)
    s.burst(43, 0, 25, symbols=4, words=2, reset_after_word=2)
    s.burst(44, 1, 25, symbols=6, words=4)
    s.burst(45, 0, 25, symbols=3, words=2, tail_word=True)
    s.burst(46, 0, 25, symbols=2, words=1)
    s.burst(47, 0, 25, symbols=4, words=2)
    scenarios.append(s)

    # the last bin in frequency order is used, so the noise sum takes its last term with the last beat
    s = Scenario("edge_bin", 23)
    standard_modes(s, True, False, 0)
    for bank in range(2):
        codes = list(s.lts[bank])
        codes[s.size // 2 - 1] = 0x5
        mode = s.modes[bank]
        s.set_mode(bank, Mode(mode.log2n, mode.two_ant, mode.backoff, mode.smooth_en, mode.coef,
                              sum(1 for c in codes if c)), codes)
    s.burst(50, 0, 25, check_truth=False)
    s.burst(51, 1, 20, check_truth=False)
    s.burst(52, 0, 30, check_truth=False, symbols=1)
    s.burst(53, 0, 30, check_truth=False, symbols=1, spike_last=True)
    s.burst(54, 1, 10, check_truth=False, symbols=1, spike_last=True)
    scenarios.append(s)

    s = Scenario("store_jobs", 24)
    standard_modes(s, True, True, 8)
    s.burst(60, 0, 25, refresh_early=True)
    s.burst(61, 1, 25, refresh_early=True, symbols=1)
    scenarios.append(s)

    # aborted bursts end straight after a store update, so the end marker meets the update's last writes
    s = Scenario("abort", 25)
    standard_modes(s, True, True, 8)
    s.burst(70, 0, 25, symbols=0, end_kind=END_ABORT)
    s.burst(71, 1, 25, symbols=0, end_kind=END_ABORT)
    s.burst(72, 0, 25, refresh_early=True, symbols=0, end_kind=END_ABORT)
    s.burst(73, 1, 25)
    scenarios.append(s)

    # two bursts with one id, 255 rejected detections apart: the second counts its words from word 1
    s = Scenario("wrap_sync", 26)
    standard_modes(s, True, False, 0)
    s.set_matrix(0, [int(c) for c in s.rng.choice([-1, 1], 31)], 4.0)
    s.modes[0].refresh_period = 1
    s.modes[0].avg_weight = 1
    s.modes[0].change_shift = 0
    s.mode_line(0, s.modes[0])
    s.burst(80, 0, 25, symbols=6, words=4)
    s.wrap_ids(80, 1, True)
    s.burst(80, 0, 25, symbols=6, words=4)
    scenarios.append(s)

    # the same with no words, and bank 0 staged again between the bursts
    s = Scenario("wrap_settings", 27)
    standard_modes(s, True, True, 8)
    s.burst(81, 0, 25)
    s.wrap_ids(81, 1, True)
    mode = s.modes[0]
    s.set_mode(0, Mode(mode.log2n, mode.two_ant, 3, not mode.smooth_en, [200, 28, 0, 0], mode.lts_used),
               s.lts[0])
    s.burst(81, 0, 18)
    scenarios.append(s)

    s = Scenario("extreme", 17)
    standard_modes(s, True, False, 0)
    s.burst(19, 0, 60, power=60000.0 ** 2, check_truth=False)
    s.burst(20, 0, None, power=300.0 ** 2)
    s.burst(21, 1, 0, power=2000.0 ** 2)
    s.burst(22, 0, 25, power=5.0 ** 2, check_truth=False, refresh=True)
    scenarios.append(s)

    for scenario in scenarios:
        scenario.write(folder)
    print("vectors written")


if __name__ == "__main__":
    main()
