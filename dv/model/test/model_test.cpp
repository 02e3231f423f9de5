#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <string>
#include <vector>

#include "../../../sw/ok_ofdm_rx_regs.h"
#include "../ok_model.h"

namespace {

using cd = std::complex<double>;
const double kPi = std::acos(-1.0);

class Random {
 public:
  explicit Random(uint64_t seed) : state_(seed) {}
  uint64_t next() {
    uint64_t z = (state_ += 0x9E3779B97F4A7C15ull);
    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
    return z ^ (z >> 31);
  }
  int sign() { return (next() & 1) ? 1 : -1; }

 private:
  uint64_t state_;
};

struct Setup {
  int log2n = 6;
  bool two_ant = true;
  int constellation = 0;
  int repeat = 16;
  int guard = 16;
  int backoff = 0;
  int nsym = 6;
  double offset = 0.0;  // subcarrier spacings
  bool smooth = false;
  cd gain[2] = {cd(0.9, 0.35), cd(-0.4, 0.7)};
  uint64_t seed = 1;
};

int bits_of(int constellation) { return constellation == 0 ? 1 : 2 * constellation; }

// gray labels to a unit-energy point, first bit of each axis group most significant
cd map_point(int constellation, const std::vector<int> &bits) {
  if (constellation == 0) return cd(2 * bits[0] - 1, 0);
  int k = constellation;
  double scale = std::sqrt(2.0 * (std::pow(4.0, k) - 1) / 3.0);
  double axis[2];
  for (int part = 0; part < 2; part++) {
    int gray = 0;
    for (int j = 0; j < k; j++) gray = (gray << 1) | bits[part * k + j];
    int level = 0;
    for (int g = gray; g; g >>= 1) level ^= g;
    axis[part] = (2.0 * level - ((1 << k) - 1)) / scale;
  }
  return cd(axis[0], axis[1]);
}

std::vector<cd> inverse_dft(const std::vector<cd> &bins) {
  size_t n = bins.size();
  std::vector<cd> out(n);
  for (size_t t = 0; t < n; t++) {
    cd sum = 0;
    for (size_t k = 0; k < n; k++) sum += bins[k] * std::polar(1.0, 2.0 * kPi * double(k * t % n) / n);
    out[t] = sum;
  }
  return out;
}

struct Result {
  long beats = 0;
  long bit_errors = 0;
  long zero_llrs = 0;
  long format_errors = 0;
  long symbols = 0;
  double worst_error = 0.0;
};

Result run_burst(const Setup &setup) {
  Random random(setup.seed);
  int n = 1 << setup.log2n;
  int used = 26 * n / 64;
  std::vector<int> pilots = {-21 * n / 64, -7 * n / 64, 7 * n / 64, 21 * n / 64};
  std::vector<bool> pilot_negative = {false, true, false, false};
  std::vector<int> data;
  for (int k = -used; k <= used; k++) {
    if (k == 0) continue;
    bool pilot = false;
    for (int p : pilots) pilot |= p == k;
    if (!pilot) data.push_back(k);
  }
  auto bin_of = [n](int k) { return k < 0 ? k + n : k; };

  // long training values, ternary with both parts used
  std::vector<cd> lts(n, 0.0);
  std::vector<int> lts_code(n, 0);
  for (int k = -used; k <= used; k++) {
    if (k == 0) continue;
    int re = random.sign();
    int im = (random.next() % 3 == 0) ? random.sign() : 0;
    lts[bin_of(k)] = cd(re, im);
    lts_code[bin_of(k)] = (re > 0 ? 1 : 3) | ((im > 0 ? 1 : im < 0 ? 3 : 0) << 2);
  }

  // burst in the time domain, unit data power per subcarrier
  double scale = 280.0 / std::sqrt(2.0 * used);
  std::vector<cd> tx;
  std::vector<cd> short_bins(setup.repeat, 0.0);
  for (int k = 1; k < setup.repeat; k += 2) short_bins[k] = cd(random.sign(), random.sign());
  std::vector<cd> short_time = inverse_dft(short_bins);
  double short_scale = 280.0 / std::sqrt(double(setup.repeat));
  for (int r = 0; r < 10; r++) {
    for (const cd &v : short_time) tx.push_back(v * short_scale);
  }
  std::vector<cd> lts_time = inverse_dft(lts);
  for (int i = n - setup.guard; i < n; i++) tx.push_back(lts_time[i] * scale);
  for (int copy = 0; copy < 2; copy++) {
    for (int i = 0; i < n; i++) tx.push_back(lts_time[i] * scale);
  }
  std::vector<std::vector<std::vector<int>>> labels(setup.nsym);
  std::vector<std::vector<cd>> points(setup.nsym);
  int bits = bits_of(setup.constellation);
  for (int m = 0; m < setup.nsym; m++) {
    std::vector<cd> bins(n, 0.0);
    for (size_t p = 0; p < pilots.size(); p++) bins[bin_of(pilots[p])] = pilot_negative[p] ? -1.0 : 1.0;
    for (int k : data) {
      std::vector<int> label(bits);
      for (int &b : label) b = random.next() & 1;
      labels[m].push_back(label);
      cd point = map_point(setup.constellation, label);
      points[m].push_back(point);
      bins[bin_of(k)] = point;
    }
    std::vector<cd> time = inverse_dft(bins);
    for (int i = n - setup.guard; i < n; i++) tx.push_back(time[i] * scale);
    for (int i = 0; i < n; i++) tx.push_back(time[i] * scale);
  }

  // register set
  okm::Receiver model;
  uint32_t base = OK_RX_BANK_BASE(0);
  auto put = [&](uint32_t offset, uint32_t value) { model.apb_write(base + offset, value); };
  put(OK_RX_BANK_MODE, setup.log2n | (setup.two_ant ? OK_RX_BANK_MODE_TWO_ANT_MASK : 0) |
                           (uint32_t(setup.constellation) << OK_RX_BANK_MODE_CONSTELLATION_SHIFT) |
                           (setup.smooth ? OK_RX_BANK_MODE_SMOOTH_EN_MASK : 0));
  put(OK_RX_BANK_SMOOTH_COEF, 64 | (48u << 8) | (32u << 16) | (16u << 24));
  put(OK_RX_BANK_GUARD, setup.guard);
  put(OK_RX_BANK_REPEAT, setup.repeat);
  put(OK_RX_BANK_NSYM, setup.nsym);
  put(OK_RX_BANK_NDATA, data.size());
  put(OK_RX_BANK_NPILOT, pilots.size());
  put(OK_RX_BANK_LTS_USED, 2 * used);
  put(OK_RX_BANK_BACKOFF, setup.backoff);
  put(OK_RX_BANK_DET_THRESHOLD, 0x3800);
  put(OK_RX_BANK_DET_DWELL, 8 | (8u << 16));
  put(OK_RX_BANK_DET_MIN_POWER, 1000);
  put(OK_RX_BANK_DET_TIMEOUT, 4000);
  put(OK_RX_BANK_PEAK_QUALITY, 0x0400);
  put(OK_RX_BANK_FIRST_PATH, 128 | (8u << 16));
  put(OK_RX_BANK_LLR_SCALE, 0x0100);
  uint32_t reference[4] = {0, 0, 0, 0};
  for (int k = 0; k < 64; k++) {
    cd v = lts_time[k % n];
    uint32_t code = (v.real() < 0 ? 1u : 0u) | (v.imag() < 0 ? 2u : 0u);
    reference[k / 16] |= code << (2 * (k % 16));
  }
  for (int w = 0; w < 4; w++) put(OK_RX_BANK_LTS_REF + 4 * w, reference[w]);
  for (int k = 0; k < n; k++) put(0x2000 + 4 * k, lts_code[k]);
  for (size_t i = 0; i < data.size(); i++) put(0x4000 + 4 * i, bin_of(data[i]));
  for (size_t i = 0; i < pilots.size(); i++) put(0x6000 + 4 * i, bin_of(pilots[i]) | (pilot_negative[i] ? 0x800 : 0));
  model.apb_write(OK_RX_COMMIT, 0);

  Result result;
  uint32_t status = model.apb_read(OK_RX_BANK_STATUS);
  if (((status & OK_RX_BANK_STATUS_BANK0_STATE_MASK) >> OK_RX_BANK_STATUS_BANK0_STATE_SHIFT) != OK_RX_BANK_STATE_ACTIVE) {
    std::printf("FAIL bank 0 not active after commit, BANK_STATUS %08x CFG_ERROR %08x\n", status,
                model.apb_read(OK_RX_CFG_ERROR));
    result.format_errors++;
    return result;
  }

  // one-tap channel and frequency offset, quantized at the adc
  int lead = 300;
  int total = lead + static_cast<int>(tx.size()) + 400;
  for (int t = 0; t < total; t++) {
    int raw[4] = {0, 0, 0, 0};
    int index = t - lead;
    if (index >= 0 && index < static_cast<int>(tx.size())) {
      cd rotation = std::polar(1.0, 2.0 * kPi * setup.offset * t / n);
      for (int a = 0; a < 2; a++) {
        cd v = tx[index] * setup.gain[a] * rotation;
        raw[2 * a] = static_cast<int>(std::lround(v.real()));
        raw[2 * a + 1] = static_cast<int>(std::lround(v.imag()));
      }
    }
    model.sample(raw[0], raw[1], raw[2], raw[3]);
  }

  // llr signs against the transmitted labels
  for (int m = 0; m < setup.nsym; m++) {
    for (size_t i = 0; i < data.size(); i++) {
      okm::Beat beat;
      if (!model.pop_beat(beat)) {
        std::printf("FAIL symbol %d has %zu beats, expected %zu\n", m, i, data.size());
        result.format_errors++;
        return result;
      }
      result.beats++;
      uint32_t user = 0 | (uint32_t(m) << 8) | (uint32_t(setup.constellation) << 24) |
                      (uint32_t(m == setup.nsym - 1) << 27);
      if (beat.user != user || beat.last != (i == data.size() - 1) || beat.keep != (1u << bits) - 1) {
        if (result.format_errors++ < 5) {
          std::printf("ERROR symbol %d entry %zu user %08x last %d keep %02x\n", m, i, beat.user, beat.last, beat.keep);
        }
      }
      for (int b = 0; b < 8; b++) {
        int llr = static_cast<int8_t>((beat.data >> (8 * b)) & 0xFF);
        if (b >= bits) {
          if (llr != 0) result.format_errors++;
          continue;
        }
        if (llr == 0) result.zero_llrs++;
        if ((llr > 0) != (labels[m][i][b] == 1)) result.bit_errors++;
      }
    }
    std::vector<cd> equalized;
    if (!model.pop_symbol(equalized) || equalized.size() != data.size()) {
      std::printf("FAIL symbol %d has no equalized symbol of %zu entries\n", m, data.size());
      result.format_errors++;
      return result;
    }
    result.symbols++;
    for (size_t i = 0; i < data.size(); i++) {
      result.worst_error = std::max(result.worst_error, std::abs(equalized[i] - points[m][i]));
    }
  }
  okm::Beat extra;
  if (model.pop_beat(extra)) {
    std::printf("ERROR beats beyond the burst\n");
    result.format_errors++;
  }
  if (model.apb_read(OK_RX_DONE_COUNT) != 1 || model.apb_read(OK_RX_DETECT_COUNT) != 1) {
    std::printf("ERROR DETECT_COUNT %u DONE_COUNT %u\n", model.apb_read(OK_RX_DETECT_COUNT),
                model.apb_read(OK_RX_DONE_COUNT));
    result.format_errors++;
  }
  return result;
}

bool check(const Setup &setup, const char *name) {
  Result result = run_burst(setup);
  // the lts copies carry the coarse error as a small frequency shift, which leaves a few percent of
  // inter-carrier interference in the estimate, so the equalized bound is loose
  long expected = static_cast<long>(setup.nsym) * (2 * (26 << setup.log2n) / 64 - 4);
  bool ok = result.bit_errors == 0 && result.zero_llrs == 0 && result.format_errors == 0 && result.beats == expected &&
            result.symbols == setup.nsym && result.worst_error < 0.25;
  std::printf("%s %s N=%d antennas=%d constellation=%d backoff=%d smoothing=%d offset=%.2f: %ld beats, %ld bit errors, %ld zero "
              "llrs, %ld format errors, worst equalized error %.4f\n",
              ok ? "ok  " : "ERROR", name, 1 << setup.log2n, setup.two_ant ? 2 : 1, setup.constellation,
              setup.backoff, setup.smooth, setup.offset, result.beats, result.bit_errors, result.zero_llrs, result.format_errors,
              result.worst_error);
  return ok;
}

}  // namespace

int main(int argc, char **argv) {
  std::string which = "n64";
  for (int i = 1; i < argc; i++) {
    if (std::strncmp(argv[i], "+case=", 6) == 0) which = argv[i] + 6;
  }

  bool ok = true;
  int runs = 0;
  try {
    for (int constellation = 0; constellation <= 4; constellation++) {
      Setup setup;
      setup.constellation = constellation;
      setup.seed = 11 + constellation;
      if (which == "n64") {
        ok &= check(setup, "n64");
        setup.backoff = 4;
        ok &= check(setup, "n64");
        runs += 2;
      } else if (which == "n64_offset") {
        setup.offset = constellation % 2 ? 0.37 : -0.81;
        setup.backoff = 8;
        ok &= check(setup, "n64_offset");
        setup.smooth = true;
        ok &= check(setup, "n64_offset");
        runs += 2;
      } else if (which == "sizes") {
        for (int log2n = 7; log2n <= 11; log2n++) {
          setup.log2n = log2n;
          setup.guard = (1 << log2n) / 4;
          setup.repeat = 16 << (log2n % 3);
          setup.nsym = 3;
          setup.backoff = setup.guard / 2;
          setup.smooth = log2n & 1;
          setup.seed = 100 * log2n + constellation;
          ok &= check(setup, "sizes");
          runs++;
        }
      } else if (which == "one_antenna") {
        setup.two_ant = false;
        for (int log2n = 6; log2n <= 8; log2n++) {
          setup.log2n = log2n;
          setup.guard = (1 << log2n) / 4;
          setup.offset = 0.2;
          ok &= check(setup, "one_antenna");
          runs++;
        }
      }
    }
  } catch (const std::exception &error) {
    std::printf("FAIL %s\n", error.what());
    return 1;
  }
  if (runs == 0) {
    std::printf("FAIL unknown case %s\n", which.c_str());
    return 1;
  }
  std::printf("%s %s, %d bursts\n", ok ? "PASS" : "FAIL", which.c_str(), runs);
  return ok ? 0 : 1;
}
