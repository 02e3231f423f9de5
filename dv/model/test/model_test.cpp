#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <stdexcept>
#include <string>
#include <vector>

#include "../../../sw/ok_ofdm_rx_regs.h"
#include "../ok_model.h"
#include "../ok_model_units.h"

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

  // sync words
  int sync_len = 0;
  int sync_period = 0;
  int refresh = 1;
  int weight = 0;
  uint32_t sync_quality = 0x0200;

  // second path whose gain moves linearly over the burst, and sampling clock offset
  int echo_delay = 0;
  cd echo_start = 0.0;
  cd echo_end = 0.0;
  double sco_ppm = 0.0;

  // a word whose first chip comes jump samples off its place, a word that cannot be found
  int jump_word = -1;
  int jump = 0;
  int unchecked_first = -1;
  int unchecked_last = -1;
  bool foreign_word = false;

  // frequency step of the carrier from a data symbol on, in subcarrier spacings
  double step = 0.0;
  int step_symbol = 0;

  // short training sent sts_offset spacings off the rest of the burst, so the coarse word leaves that
  // residual, and a phase step of kink turns from sample kink_at of copy 2 on (kink_at < 0: none)
  double sts_offset = 0.0;
  int kink_at = -1;
  double kink = 0.0;

  // pilot loops
  bool freq_loop = false;
  bool time_loop = false;
  uint32_t loop_gain = 0;

  double bound = 0.25;
  int repeats = 1;

  // sample index of the first pair, 0 as after reset
  uint32_t start_index = 0;

  // plateau fall dwell, and the largest coarse error in subcarrier spacings (0 leaves it unchecked)
  int fall_dwell = 8;

  // short training repeats, fall timeout, detections expected over the run (0: one a burst), and a second
  // bank with another D committed at the start of the first data symbol (0: none)
  int sts_repeats = 10;
  int timeout = 4000;
  int detections = 0;
  int next_repeat = 0;
  double coarse_bound = 0.0;

  // loop status at the end of the burst
  double loop_freq_min = 0.0;
  double loop_freq_max = 0.0;
  int early_min = 0;
  int early_max = 0;
  int late_min = 0;
  int late_max = 0;
};

// one stretch of the burst, periodic (bins over period samples from origin) or sampled
struct Segment {
  int start = 0;
  int length = 0;
  int origin = 0;
  std::vector<cd> bins;
  std::vector<cd> samples;
};

cd evaluate(const std::vector<Segment> &segments, double scale, double time) {
  const double pi = std::acos(-1.0);
  long nearest = std::lround(time);
  for (const Segment &segment : segments) {
    if (nearest < segment.start || nearest >= segment.start + segment.length) continue;
    if (segment.bins.empty()) return segment.samples[nearest - segment.start];
    size_t period = segment.bins.size();
    cd sum = 0.0;
    double offset = time - segment.origin;
    for (size_t k = 0; k < period; k++) {
      double freq = k < period / 2 ? double(k) : double(k) - double(period);
      if (segment.bins[k] != 0.0) sum += segment.bins[k] * std::polar(1.0, 2.0 * pi * freq * offset / double(period));
    }
    return sum * scale;
  }
  return 0.0;
}

int bits_of(int constellation) { return constellation == 0 ? 1 : 2 * constellation; }

// the data symbol after a word's own at which its shift and refresh apply: samples from the word's last
// chip to the end of data symbol m + j against the correlation, product, word phase, set and refresh time,
// four lanes
int word_slot(const Setup &setup) {
  int n = 1 << setup.log2n;
  int needed = 273 + setup.sync_len / 4 + (setup.two_ant ? n / 2 : n / 4);
  int reach = 2 * (n + setup.guard) + (setup.sync_period == 1 ? setup.sync_len : 0);
  int j = 2;
  while (reach < needed) {
    reach += n + setup.guard + (j % setup.sync_period == 0 ? setup.sync_len : 0);
    j++;
  }
  return j;
}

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

uint16_t to_binary16(double value) {
  if (value == 0.0) return 0;
  uint16_t sign = value < 0 ? 0x8000 : 0;
  double magnitude = std::fabs(value);
  int exponent;
  std::frexp(magnitude, &exponent);
  int biased = exponent - 1 + 15;
  if (biased < 1) return sign | static_cast<uint16_t>(std::lround(std::ldexp(magnitude, 24)));
  long fraction = std::lround(std::ldexp(magnitude, 11 - exponent)) - 1024;
  if (fraction == 1024) {
    fraction = 0;
    biased++;
  }
  return sign | static_cast<uint16_t>((biased << 10) | fraction);
}

// units / amplitude times the inverse of the aperiodic autocorrelation over 32 lags
std::vector<uint16_t> sync_matrix(const std::vector<int> &chips, double amplitude, double units) {
  int length = static_cast<int>(chips.size());
  double a[32][64] = {};
  for (int t = 0; t < 32; t++) {
    for (int l = 0; l < 32; l++) {
      for (int k = 0; k < length; k++) {
        int j = k + t - l;
        if (j >= 0 && j < length) a[t][l] += chips[k] * chips[j];
      }
    }
    a[t][32 + t] = 1.0;
  }
  for (int c = 0; c < 32; c++) {
    int pivot = c;
    for (int r = c + 1; r < 32; r++) {
      if (std::fabs(a[r][c]) > std::fabs(a[pivot][c])) pivot = r;
    }
    for (int j = 0; j < 64; j++) std::swap(a[c][j], a[pivot][j]);
    double d = a[c][c];
    for (int j = 0; j < 64; j++) a[c][j] /= d;
    for (int r = 0; r < 32; r++) {
      if (r == c) continue;
      double f = a[r][c];
      for (int j = 0; j < 64; j++) a[r][j] -= f * a[c][j];
    }
  }
  std::vector<uint16_t> matrix(1024);
  for (int r = 0; r < 32; r++) {
    for (int c = 0; c < 32; c++) matrix[32 * r + c] = to_binary16(a[r][32 + c] * units / amplitude);
  }
  return matrix;
}

struct Result {
  long beats = 0;
  long bit_errors = 0;
  long zero_llrs = 0;
  long format_errors = 0;
  long symbols = 0;
  double worst_error = 0.0;
  int words = 0;
  uint32_t burst_sync = 0;
  uint32_t sync_last = 0;
  uint32_t found_count = 0;
  uint32_t missed_count = 0;
  uint32_t burst_slips = 0;
  uint32_t late_count = 0;
  uint32_t early_count = 0;
  int32_t loop_freq = 0;
  uint32_t irq = 0;
  double tail_power = 0.0;
  int32_t coarse = 0;
  uint32_t first_path = 0;
  uint32_t peak_index = 0;
  uint32_t fine = 0;
  uint32_t snr = 0;
  uint64_t beat_hash = 0;
  std::vector<uint32_t> plain_status;
  std::vector<uint32_t> resumes;
  std::vector<uint32_t> detect_indices;
  uint32_t restart = 0;
  uint32_t active_bank = 0;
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
  std::vector<Segment> segments;
  int length = 0;
  auto periodic = [&](const std::vector<cd> &bins, int guard, int body, double amplitude) {
    Segment segment;
    segment.start = length;
    segment.length = guard + body;
    segment.origin = length + guard;
    for (const cd &v : bins) segment.bins.push_back(v * amplitude / scale);
    segments.push_back(segment);
    length += guard + body;
  };
  std::vector<cd> short_bins(setup.repeat, 0.0);
  for (int k = 1; k < setup.repeat; k += 2) short_bins[k] = cd(random.sign(), random.sign());
  periodic(short_bins, 0, setup.sts_repeats * setup.repeat, 280.0 / std::sqrt(double(setup.repeat)));
  periodic(lts, setup.guard, 2 * n, scale);
  std::vector<cd> lts_time = inverse_dft(lts);

  std::vector<std::vector<std::vector<int>>> labels(setup.nsym);
  std::vector<std::vector<cd>> points(setup.nsym);
  std::vector<int> chips(setup.sync_len);
  for (int &c : chips) c = random.sign();
  double chip_amplitude = 600.0;
  int bits = bits_of(setup.constellation);
  int words = 0;
  std::vector<int> symbol_start;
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
    symbol_start.push_back(length);
    periodic(bins, setup.guard, n, scale);
    if (setup.sync_len != 0 && setup.sync_period != 0 && (m + 1) % setup.sync_period == 0 && m < setup.nsym - 1) {
      if (words == setup.jump_word && setup.jump < 0) {
        segments.back().length += setup.jump;
        length += setup.jump;
      } else if (words == setup.jump_word) {
        Segment gap;
        gap.start = length;
        gap.length = setup.jump;
        gap.samples.assign(setup.jump, 0.0);
        segments.push_back(gap);
        length += setup.jump;
      }
      Segment word;
      word.start = length;
      word.length = setup.sync_len;
      for (int c : chips) word.samples.push_back(cd(c * chip_amplitude, 0.0));
      segments.push_back(word);
      length += setup.sync_len;
      words++;
    }
  }
  std::vector<cd> tx;
  for (const Segment &segment : segments) {
    if (segment.bins.empty()) {
      tx.insert(tx.end(), segment.samples.begin(), segment.samples.end());
      continue;
    }
    std::vector<cd> period = inverse_dft(segment.bins);
    int size = static_cast<int>(period.size());
    for (int t = segment.start; t < segment.start + segment.length; t++) {
      tx.push_back(period[((t - segment.origin) % size + size) % size] * scale);
    }
  }

  // register set
  okm::Receiver model;
  uint32_t base = OK_RX_BANK_BASE(0);
  int repeat = setup.repeat;
  auto put = [&](uint32_t offset, uint32_t value) { model.apb_write(base + offset, value); };
  for (int bank = 0; bank < (setup.next_repeat ? 2 : 1); bank++) {
    base = OK_RX_BANK_BASE(bank);
    repeat = bank ? setup.next_repeat : setup.repeat;
    put(OK_RX_BANK_MODE, setup.log2n | (setup.two_ant ? OK_RX_BANK_MODE_TWO_ANT_MASK : 0) |
                             (uint32_t(setup.constellation) << OK_RX_BANK_MODE_CONSTELLATION_SHIFT) |
                             (setup.smooth ? OK_RX_BANK_MODE_SMOOTH_EN_MASK : 0) |
                             (setup.freq_loop ? OK_RX_BANK_MODE_FREQ_LOOP_EN_MASK : 0) |
                             (setup.time_loop ? OK_RX_BANK_MODE_TIME_LOOP_EN_MASK : 0));
    put(OK_RX_BANK_LOOP_GAIN, setup.loop_gain);
    put(OK_RX_BANK_SYNC, setup.sync_len | (uint32_t(setup.sync_period) << OK_RX_BANK_SYNC_K_SHIFT) |
                             (uint32_t(setup.refresh) << OK_RX_BANK_SYNC_R_SHIFT));
    put(OK_RX_BANK_AVG_WEIGHT, setup.weight | (4u << OK_RX_BANK_AVG_WEIGHT_CHANGE_SHIFT));
    put(OK_RX_BANK_SYNC_QUALITY, setup.sync_quality);
    if (setup.sync_len != 0) {
      uint32_t words[8] = {0, 0, 0, 0, 0, 0, 0, 0};
      for (int k = 0; k < setup.sync_len; k++) words[k / 32] |= uint32_t(chips[k] < 0) << (k % 32);
      if (setup.foreign_word) {
        for (int w = 0; w < 8; w++) words[w] = static_cast<uint32_t>(random.next()) & (w == 7 ? 0x7FFFFFFFu : ~0u);
      }
      for (int w = 0; w < 8; w++) put(OK_RX_BANK_SYNC_CHIPS + 4 * w, words[w]);
      std::vector<uint16_t> matrix = sync_matrix(chips, chip_amplitude, scale * n);
      for (int i = 0; i < 1024; i++) put(OK_RX_BANK_SYNC_MATRIX + 4 * i, matrix[i]);
    }
    put(OK_RX_BANK_SMOOTH_COEF, 64 | (48u << 8) | (32u << 16) | (16u << 24));
    put(OK_RX_BANK_GUARD, setup.guard);
    put(OK_RX_BANK_REPEAT, repeat);
    put(OK_RX_BANK_NSYM, setup.nsym);
    put(OK_RX_BANK_NDATA, data.size());
    put(OK_RX_BANK_NPILOT, pilots.size());
    put(OK_RX_BANK_LTS_USED, 2 * used);
    put(OK_RX_BANK_BACKOFF, setup.backoff);
    put(OK_RX_BANK_DET_THRESHOLD, 0x3800);
    put(OK_RX_BANK_DET_DWELL, 8 | (uint32_t(setup.fall_dwell) << 16));
    put(OK_RX_BANK_DET_MIN_POWER, 1000);
    put(OK_RX_BANK_DET_TIMEOUT, setup.timeout);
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
  }
  model.apb_write(OK_RX_COMMIT, 0);

  Result result;
  uint32_t status = model.apb_read(OK_RX_BANK_STATUS);
  if (((status & OK_RX_BANK_STATUS_BANK0_STATE_MASK) >> OK_RX_BANK_STATUS_BANK0_STATE_SHIFT) != OK_RX_BANK_STATE_ACTIVE) {
    std::printf("FAIL bank 0 not active after commit, BANK_STATUS %08x CFG_ERROR %08x\n", status,
                model.apb_read(OK_RX_CFG_ERROR));
    result.format_errors++;
    return result;
  }

  if (setup.start_index != 0) model.preset_sample_index(setup.start_index);

  // channel, frequency and sampling clock offset, quantized at the adc
  // the same burst repeats with the same channel
  for (int pass = 0; pass < setup.repeats; pass++) {
    int lead = 300;
    int total = lead + length + 400;
    int step_start = lead + symbol_start[setup.step_symbol];
    double stretch = 1.0 + setup.sco_ppm * 1e-6;
    for (int t = 0; t < total; t++) {
      if (setup.next_repeat != 0 && pass == 0 && t == lead + symbol_start[0]) model.apb_write(OK_RX_COMMIT, 1);
      int raw[4] = {0, 0, 0, 0};
      double time = (t - lead) * stretch;
      if (time > -1.0 && time < length + setup.echo_delay) {
        double cycles = setup.offset * t / n;
        if (t > step_start) cycles += setup.step * (t - step_start) / n;
        int sts_end = setup.sts_repeats * setup.repeat;
        if (t - lead < sts_end) cycles += setup.sts_offset * (t - lead - sts_end) / n;
        if (setup.kink_at >= 0 && t - lead >= sts_end + setup.guard + n + setup.kink_at) cycles += setup.kink;
        cd rotation = std::polar(1.0, 2.0 * kPi * cycles);
        cd direct = setup.sco_ppm == 0.0 ? (t - lead < length ? tx[t - lead] : 0.0) : evaluate(segments, scale, time);
        cd echo = 0.0;
        if (setup.echo_delay != 0) {
          double progress = std::min(1.0, std::max(0.0, time / length));
          echo = (setup.echo_start + (setup.echo_end - setup.echo_start) * progress) *
                 evaluate(segments, scale, time - setup.echo_delay);
        }
        for (int a = 0; a < 2; a++) {
          cd v = (direct + echo) * setup.gain[a] * rotation;
          raw[2 * a] = static_cast<int>(std::lround(v.real()));
          raw[2 * a + 1] = static_cast<int>(std::lround(v.imag()));
        }
      }
      model.sample(raw[0], raw[1], raw[2], raw[3]);
    }
  }

  // llr signs against the transmitted labels
  for (int pass = 0; pass < setup.repeats; pass++) {
    for (int m = 0; m < setup.nsym; m++) {
      for (size_t i = 0; i < data.size(); i++) {
        okm::Beat beat;
        if (!model.pop_beat(beat)) {
          std::printf("FAIL symbol %d has %zu beats, expected %zu\n", m, i, data.size());
          result.format_errors++;
          return result;
        }
        result.beats++;
        result.beat_hash = (result.beat_hash ^ beat.data ^ (uint64_t(beat.user) << 17)) * 0x100000001B3ull;
        uint32_t burst_id = uint32_t(pass + (setup.detections ? setup.detections - setup.repeats : 0));
        uint32_t user = burst_id | (uint32_t(m) << 8) | (uint32_t(setup.constellation) << 24) |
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
          if (m >= setup.unchecked_first && m <= setup.unchecked_last) continue;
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
      if (m >= setup.nsym - 8) {
        for (size_t i = 0; i < data.size(); i++) result.tail_power += std::norm(equalized[i] - points[m][i]);
      }
      bool unchecked = m >= setup.unchecked_first && m <= setup.unchecked_last;
      for (size_t i = 0; i < data.size() && !unchecked; i++) {
        result.worst_error = std::max(result.worst_error, std::abs(equalized[i] - points[m][i]));
      }
    }
  }
  okm::Beat extra;
  if (model.pop_beat(extra)) {
    std::printf("ERROR beats beyond the burst\n");
    result.format_errors++;
  }
  uint32_t bursts = static_cast<uint32_t>(setup.repeats);
  uint32_t detections = setup.detections ? static_cast<uint32_t>(setup.detections) : bursts;
  if (model.apb_read(OK_RX_DONE_COUNT) != bursts || model.apb_read(OK_RX_DETECT_COUNT) != detections) {
    std::printf("ERROR DETECT_COUNT %u DONE_COUNT %u\n", model.apb_read(OK_RX_DETECT_COUNT),
                model.apb_read(OK_RX_DONE_COUNT));
    result.format_errors++;
  }

  // status of the burst
  result.words = words;
  result.burst_sync = model.apb_read(OK_RX_BURST_SYNC);
  result.sync_last = model.apb_read(OK_RX_SYNC_LAST);
  result.found_count = model.apb_read(OK_RX_SYNC_FOUND_COUNT);
  result.missed_count = model.apb_read(OK_RX_SYNC_MISSED_COUNT);
  result.burst_slips = model.apb_read(OK_RX_BURST_SLIPS);
  result.late_count = model.apb_read(OK_RX_SLIP_LATE_COUNT);
  result.early_count = model.apb_read(OK_RX_SLIP_EARLY_COUNT);
  result.loop_freq = static_cast<int32_t>(model.apb_read(OK_RX_LOOP_FREQ));
  result.irq = model.apb_read(OK_RX_IRQ_STATUS);
  result.coarse = static_cast<int32_t>(model.apb_read(OK_RX_COARSE_CFO));
  result.first_path = model.apb_read(OK_RX_FIRST_PATH);
  result.peak_index = model.apb_read(OK_RX_PEAK_INDEX);
  result.fine = model.apb_read(OK_RX_FINE_CFO);
  result.snr = model.apb_read(OK_RX_SNR);
  for (uint32_t address : {OK_RX_DETECT_COUNT, OK_RX_DONE_COUNT, OK_RX_FINE_CFO, OK_RX_SNR, OK_RX_NOISE_VAR,
                           OK_RX_LAST_BURST, OK_RX_PEAK_MAGNITUDE}) {
    result.plain_status.push_back(model.apb_read(address));
  }
  result.resumes = model.resume_indices();
  result.detect_indices = model.detect_indices();
  result.restart = model.restart_index();
  result.active_bank = (model.apb_read(OK_RX_BANK_STATUS) & OK_RX_BANK_STATUS_ACTIVE_BANK_MASK) >>
                       OK_RX_BANK_STATUS_ACTIVE_BANK_SHIFT;

  // masked status, then a counter clear that keeps every status value
  model.apb_write(OK_RX_IRQ_ENABLE, OK_RX_IRQ_SYNC_MISSED | OK_RX_IRQ_BURST_DONE);
  uint32_t masked = model.apb_read(OK_RX_IRQ_MASKED);
  model.apb_write(OK_RX_CTRL, OK_RX_CTRL_COUNTER_CLEAR_MASK);
  uint32_t counters = 0;
  for (uint32_t address : {OK_RX_DETECT_COUNT, OK_RX_DONE_COUNT, OK_RX_SYNC_FOUND_COUNT, OK_RX_SYNC_MISSED_COUNT,
                           OK_RX_SLIP_LATE_COUNT, OK_RX_SLIP_EARLY_COUNT}) {
    counters |= model.apb_read(address);
  }
  if (masked != (result.irq & (OK_RX_IRQ_SYNC_MISSED | OK_RX_IRQ_BURST_DONE)) || counters != 0 ||
      model.apb_read(OK_RX_CTRL) != 0 || model.apb_read(OK_RX_BURST_SYNC) != result.burst_sync ||
      model.apb_read(OK_RX_IRQ_STATUS) != result.irq) {
    std::printf("ERROR IRQ_MASKED %02x or a counter clear (counters OR %08x, CTRL %08x)\n", masked, counters,
                model.apb_read(OK_RX_CTRL));
    result.format_errors++;
  }
  return result;
}

// term 0 at a quarter turn, the others real but for a large term j at minus a quarter turn, D = 16 and
// F = 8: term j enters the sum exactly when jD + F + D <= the age of the fall and its check passed
// pilots on a line of phase and slope, with unequal magnitudes and noise of the given SNR per pilot
std::vector<okm::Pilot> line_pilots(Random &random, const std::vector<int> &freqs, double phase, double slope,
                                    double snr_db, bool unequal, double lowest = 0.3) {
  auto uniform = [&]() { return static_cast<double>(random.next() >> 11) * std::ldexp(1.0, -53); };
  auto normal = [&]() { return std::sqrt(-2.0 * std::log(1.0 - uniform())) * std::cos(2.0 * kPi * uniform()); };
  double sigma = std::sqrt(0.5 * std::pow(10.0, -snr_db / 10.0));
  std::vector<okm::Pilot> pilots;
  for (int k : freqs) {
    double magnitude = unequal ? lowest + (1.5 - lowest) * uniform() : 1.0;
    cd value = std::polar(magnitude, 2.0 * kPi * (phase + slope * k));
    if (snr_db < 100.0) value += cd(sigma * normal(), sigma * normal());
    okm::Pilot pilot;
    pilot.freq = k;
    pilot.value.re = std::lround(std::clamp(value.real() * 4096.0, -32768.0, 32767.0));
    pilot.value.im = std::lround(std::clamp(value.imag() * 4096.0, -32768.0, 32767.0));
    pilots.push_back(pilot);
  }
  return pilots;
}

// the least-squares line of the pilot chapter in long double on the same CORDIC angles and unwrap
// reference: slope in 2^24 per turn before any clamp, cpe in 2^16 per turn at the slope the tracker gave,
// and whether the symbol is reliable
bool exact_line(const std::vector<okm::Pilot> &pilots, int log2n, int32_t given_slope, long double &slope,
                long double &cpe) {
  long double n = 0;
  long double k_sum = 0, k_square = 0, f_sum = 0, kf_sum = 0;
  int64_t first = 0, reference = 0;
  bool steady = true;
  for (const okm::Pilot &pilot : pilots) {
    if (pilot.value.re == 0 && pilot.value.im == 0) continue;
    int64_t angle = okm::cordic(pilot.value.re, pilot.value.im, 16, 16, 16).angle;
    int64_t unwrapped = 0;
    if (n == 0) {
      first = angle;
    } else {
      int64_t error = ((angle - first - reference + 32768) & 0xFFFF) - 32768;
      unwrapped = reference + error;
      reference += log2n >= 8 ? static_cast<int64_t>(std::floor(error / 2.0)) : error;
      steady = steady && std::abs(error) < 3 * 8192;
    }
    n += 1;
    k_sum += pilot.freq;
    k_square += static_cast<long double>(pilot.freq) * pilot.freq;
    f_sum += unwrapped;
    kf_sum += static_cast<long double>(pilot.freq) * unwrapped;
  }
  if (n == 0) {
    slope = cpe = 0;
    return false;
  }
  long double den = n * k_square - k_sum * k_sum;
  slope = den == 0 ? 0.0L : 256.0L * (n * kf_sum - k_sum * f_sum) / den;
  cpe = first + f_sum / n - given_slope * k_sum / (256.0L * n);
  return den != 0 && steady;
}

long double turn_difference(long double a, long double b, long double turn) {
  long double d = std::fmod(a - b, turn);
  if (d > turn / 2) d -= turn;
  if (d < -turn / 2) d += turn;
  return d;
}

// the tracker's fit against the exact line, the bias of unequal magnitudes, the degenerate lists,
// and the slope error at 10 dB per pilot with 128 pilots at N = 2,048, of magnitude 1 and from 0.5 to 1.5
bool check_pilot_fit() {
  Random random(77);
  bool ok = true;
  long double worst_slope = 0, worst_cpe = 0;
  long tried = 0;
  auto uniform = [&]() { return static_cast<double>(random.next() >> 11) * std::ldexp(1.0, -53); };
  const int sizes[4] = {4, 16, 128, 256};
  for (int size : sizes) {
    for (int log2n = 6; log2n <= 11; log2n++) {
      int n = 1 << log2n;
      if (size > n / 2) continue;
      std::vector<int> freqs;
      for (int p = 0; p < size; p++) freqs.push_back(-n / 2 + (p * n) / size + (p >= size / 2 ? 1 : 0));
      if (size == 4 && log2n == 6) freqs = {-20, -7, 7, 20};
      for (int trial = 0; trial < 40; trial++) {
        double reach = (log2n >= 8 ? 0.15 : 0.3) / (static_cast<double>(n) / size);
        double slope = (2.0 * uniform() - 1.0) * reach;
        double phase = uniform();
        std::vector<okm::Pilot> pilots = line_pilots(random, freqs, phase, slope, trial % 2 ? 10.0 : 200.0, trial % 4 >= 2);
        if (trial % 8 == 5) pilots[pilots.size() / 2].value = okm::Cint{};
        okm::Correction got = okm::track_pilots(pilots, log2n);
        long double exact_slope, exact_cpe;
        bool reliable = exact_line(pilots, log2n, got.slope, exact_slope, exact_cpe);
        long double limit = (1 << 19) - 1;
        long double clamped = std::max(-limit, std::min(limit, exact_slope));
        worst_slope = std::max(worst_slope, std::fabs(got.slope - clamped));
        worst_cpe = std::max(worst_cpe, std::fabs(turn_difference(got.cpe, exact_cpe, 65536.0L)));
        ok &= got.reliable == reliable;
        tried++;
      }
    }
  }
  bool exact = worst_slope < 2.0L && worst_cpe < 2.0L && ok;
  std::printf("%s pilot_fit: %ld lists of 4 to 256 pilots, some with a zero pilot, slope within %.2Lf and cpe within "
              "%.2Lf LSB of the exact line (limits 2 and 2), reliability as the chapter gives it\n",
              exact ? "ok  " : "ERROR", tried, worst_slope, worst_cpe);

  // the same line with equal and with unequal magnitudes, no noise
  long double bias_slope = 0, bias_cpe = 0;
  std::vector<int> freqs;
  for (int p = 0; p < 128; p++) freqs.push_back(-1024 + 16 * p + (p >= 64 ? 1 : 0));
  for (int trial = 0; trial < 40; trial++) {
    double slope = (2.0 * uniform() - 1.0) * 0.02;
    double phase = uniform();
    Random first(1000 + trial), second(1000 + trial);
    okm::Correction equal = okm::track_pilots(line_pilots(first, freqs, phase, slope, 200.0, false), 11);
    okm::Correction unequal = okm::track_pilots(line_pilots(second, freqs, phase, slope, 200.0, true), 11);
    bias_slope = std::max(bias_slope, static_cast<long double>(std::abs(equal.slope - unequal.slope)));
    bias_cpe = std::max(bias_cpe, std::fabs(turn_difference(equal.cpe, unequal.cpe, 65536.0L)));
  }
  bool unbiased = bias_slope <= 4 && bias_cpe <= 4;
  std::printf("%s pilot_fit: magnitudes 0.3 to 1.5 move the slope by at most %.0Lf and the cpe by at most %.0Lf LSB "
              "(limits 4 and 4)\n",
              unbiased ? "ok  " : "ERROR", bias_slope, bias_cpe);

  // one pilot, one shared frequency, zero pilots: no slope and an unreliable symbol where den is 0
  std::vector<okm::Pilot> one = line_pilots(random, {9}, 0.1, 0.0, 200.0, false);
  std::vector<okm::Pilot> shared = line_pilots(random, {5, 5, 5}, 0.2, 0.0, 200.0, false);
  std::vector<okm::Pilot> zeros = line_pilots(random, {-3, 3}, 0.0, 0.0, 200.0, false);
  for (auto &pilot : zeros) pilot.value = okm::Cint{};
  okm::Correction c_one = okm::track_pilots(one, 6);
  okm::Correction c_shared = okm::track_pilots(shared, 6);
  okm::Correction c_zeros = okm::track_pilots(zeros, 6);
  okm::Correction c_none = okm::track_pilots({}, 6);
  int64_t angle_one = okm::cordic(one[0].value.re, one[0].value.im, 16, 16, 16).angle;
  bool degenerate = c_one.slope == 0 && !c_one.reliable && ((c_one.cpe - angle_one) & 0xFFFF) == 0 &&
                    c_shared.slope == 0 && !c_shared.reliable && !c_zeros.reliable && c_zeros.cpe == 0 &&
                    c_none.cpe == 0 && c_none.slope == 0 && !c_none.reliable;
  std::printf("%s pilot_fit: one pilot, a shared frequency, zero pilots and no pilots\n", degenerate ? "ok  " : "ERROR");

  // slope error in samples at 10 dB per pilot, N = 2,048, 128 evenly spaced pilots of magnitude 1 and of
  // magnitudes from 0.5 to 1.5 (SNR given at magnitude 1)
  bool accurate = true;
  for (bool unequal : {false, true}) {
    double square = 0;
    double mean = 0;
    const int symbols = 2000;
    for (int trial = 0; trial < symbols; trial++) {
      double delay = 2.0 * uniform() - 1.0;
      double slope = -delay / 2048.0;
      okm::Correction got = okm::track_pilots(line_pilots(random, freqs, uniform(), slope, 10.0, unequal, 0.5), 11);
      double error = (std::ldexp(static_cast<double>(got.slope), -24) - slope) * 2048.0;
      square += error * error;
      mean += error;
    }
    double rms = std::sqrt(square / symbols);
    const char *tag = unequal ? "unequal" : "equal";
    std::printf("MEASURE pilot_slope_rms_samples_10db_n2048_p128_%s %.4f mean %.4f\n", tag, rms, mean / symbols);
    std::printf("%s pilot_fit: slope error %.4f sample RMS at 10 dB per pilot, 128 pilots of %s magnitudes at "
                "N = 2,048 (limit 0.02)\n",
                rms < 0.02 ? "ok  " : "ERROR", rms, tag);
    accurate &= rms < 0.02;
  }
  return exact && unbiased && degenerate && accurate;
}

// a word's samples over the 64 lags of its job, with paths at the given lags and gains
std::vector<okm::Cint> word_samples(const std::vector<int> &chips, const std::vector<std::pair<int, double>> &paths) {
  std::vector<okm::Cint> samples(chips.size() + 63);
  for (const auto &path : paths) {
    for (size_t k = 0; k < chips.size(); k++) {
      size_t at = static_cast<size_t>(path.first) + k;
      if (at < samples.size()) samples[at].re += std::lround(chips[k] * path.second);
    }
  }
  return samples;
}

// the peak confirmation of a word's shift, a poisoned job, and the averaging, warm-up, tracked set and
// threshold of the channel words, each against the fine timing and channel estimator chapters
bool check_sync_rules() {
  bool ok = true;
  Random random(91);
  okm::Mode mode;
  mode.sync_len = 127;
  mode.two_ant = false;
  mode.sync_quality = 0x0400;
  mode.first_path_ratio = 80;
  mode.first_path_span = 8;
  std::vector<int> chips(mode.sync_len);
  for (int k = 0; k < mode.sync_len; k++) {
    chips[k] = random.sign();
    if (chips[k] < 0) mode.sync_chips[k / 32] |= 1u << (k % 32);
  }
  struct Case {
    const char *name;
    std::vector<std::pair<int, double>> paths;
    int distance;
    bool poisoned;
    bool found;
    int shift;
  };
  const Case cases[] = {
      {"path moved 3 late", {{19, 800.0}}, 0, false, true, 3},
      {"path moved 2 early", {{14, 800.0}}, 0, false, true, -2},
      {"path moved 1 late", {{17, 800.0}}, 0, false, true, 0},
      {"weak early path the search did not see", {{13, 400.0}, {16, 800.0}}, 0, false, true, 0},
      {"early path 3 before a peak the search saw 3 after its first path", {{13, 400.0}, {16, 800.0}}, 3, false, true, -3},
      {"first path 2 early with the peak in place one sample early", {{14, 600.0}, {16, 800.0}}, 1, false, true, 0},
      {"peak 2 after the first path, as in the search", {{16, 600.0}, {18, 800.0}}, 2, false, true, 0},
      {"poisoned", {{19, 800.0}}, 0, true, false, 0},
  };
  for (const Case &test : cases) {
    std::vector<okm::Cint> samples[2] = {word_samples(chips, test.paths), std::vector<okm::Cint>(chips.size() + 63)};
    okm::SyncResult result = okm::sync_search(samples, mode, test.distance, test.poisoned);
    bool right = result.found == test.found && result.shift == test.shift;
    // the reference lag is the median of 16, the first path and the peak less the search's distance
    int median = std::max(std::min(16, result.first), std::min(std::max(16, result.first), result.peak_lag - test.distance));
    if (result.found) right &= result.reference == median;
    std::printf("%s sync_rules: %s, found %d shift %d first %d peak %d (expected found %d shift %d)\n",
                right ? "ok  " : "ERROR", test.name, result.found, result.shift, result.first, result.peak_lag,
                test.found, test.shift);
    ok &= right;
  }

  // channel words through a unit matrix, so h is the taps, with w = 2 and c = 3
  okm::ChannelEstimator chest;
  mode.sync_refresh = 1;
  mode.avg_weight = 2;
  mode.sync_change_shift = 3;
  mode.sync_matrix.assign(1024, 0);
  for (int r = 0; r < 32; r++) mode.sync_matrix[33 * r] = 0x3C00;
  int64_t average[32] = {};
  int64_t level[32] = {};
  bool tracked[32] = {};
  for (int n = 1; n <= 9; n++) {
    okm::Cint taps[2][32] = {};
    // tap 2 strong, tap 9 rising from under a sixth of it to above it, tap 20 below an eighth throughout
    int64_t values[32] = {};
    values[2] = 4096 + static_cast<int64_t>(random.next() % 64);
    values[9] = 400 * n - 100;
    values[20] = 300 + static_cast<int64_t>(random.next() % 100);
    for (int r = 0; r < 32; r++) taps[0][r].re = values[r];
    okm::Cint change[2][32];
    bool sent = chest.sync_word(taps, 3, mode, change);

    // the chapter's steps on the real part of antenna 0 alone, since every other part is zero, and h is
    // the tap with 8 fraction bits
    int v = std::min(2, n >= 4 ? 2 : n >= 2 ? 1 : 0);
    int64_t strongest = 0;
    for (int r = 0; r < 32; r++) {
      int64_t diff = 256 * values[r] - average[r];
      average[r] += diff >= 0 ? diff >> v : -((-diff + (1 << v) - 1) >> v);
      strongest = std::max<int64_t>(strongest, std::llabs(average[r]));
    }
    for (int r = 0; r < 32; r++) {
      if (n == 1) tracked[r] = false;
      if (8 * std::llabs(average[r]) >= strongest) tracked[r] = true;
    }
    bool warm = n <= 4;
    bool right = sent == (n >= 2);
    bool moves = false;
    for (int r = 0; r < 32; r++) moves = moves || (tracked[r] && 8 * std::llabs(average[r] - level[r]) >= strongest);
    for (int r = 0; r < 32; r++) {
      int64_t expected = 0;
      if (warm) {
        level[r] = average[r];
      } else if (tracked[r] && moves) {
        expected = static_cast<int64_t>(std::floor((average[r] - level[r] + 128) / 256.0));
        level[r] += 256 * expected;
      }
      right &= change[0][r].re == expected && change[0][r].im == 0 && change[1][r].re == 0;
    }
    std::printf("%s sync_rules: channel word %d %s, tap 9 %s, changes of taps 2, 9 and 20: %lld %lld %lld\n",
                right ? "ok  " : "ERROR", n, warm ? "in the warm-up" : "refreshes", tracked[9] ? "tracked" : "not tracked",
                static_cast<long long>(change[0][2].re), static_cast<long long>(change[0][9].re),
                static_cast<long long>(change[0][20].re));
    ok &= right;
  }
  return ok;
}

// channel words of one static channel whose taps turn by 0.35 rad a word, through a unit matrix with w = 2
// and c = 3: each word's rotation index must undo its turn against the level already sent, to within the
// CORDIC's error, no change may be sent, and a word that shares no tap with that level keeps the rotation
bool check_word_phase() {
  bool ok = true;
  okm::Mode mode;
  mode.sync_refresh = 1;
  mode.avg_weight = 2;
  mode.sync_change_shift = 3;
  mode.sync_matrix.assign(1024, 0);
  for (int r = 0; r < 32; r++) mode.sync_matrix[33 * r] = 0x3C00;
  const double pi = std::acos(-1.0);
  const std::complex<double> paths[3] = {std::polar(3000.0, 0.0), std::polar(1500.0, 1.0), std::polar(800.0, -2.0)};
  const int lags[3] = {2, 5, 9};
  okm::ChannelEstimator chest;
  int previous = 0;
  for (int n = 1; n <= 14; n++) {
    double turn = 0.35 * (n - 1);
    okm::Cint taps[2][32] = {};
    for (int i = 0; i < 3; i++) {
      for (int a = 0; a < 2; a++) {
        std::complex<double> value = paths[i] * std::polar(a ? 0.7 : 1.0, turn + a * 0.5);
        taps[a][lags[i]] = {std::lround(value.real()), std::lround(value.imag())};
      }
    }
    // the last two words carry a lone path where the level is zero, and nothing at all
    bool unrelated = n >= 13;
    if (unrelated) {
      for (auto &antenna : taps) {
        for (auto &tap : antenna) tap = {};
      }
      if (n == 13) taps[0][20] = {2500, -700};
    }
    okm::Cint change[2][32];
    chest.sync_word(taps, 5, mode, change);
    long moved = 0;
    for (const auto &antenna : change) {
      for (const auto &tap : antenna) moved += tap.re != 0 || tap.im != 0;
    }
    bool right;
    char expected_text[80];
    if (unrelated) {
      right = chest.word_phase == previous;
      std::snprintf(expected_text, sizeof(expected_text), "kept %d", previous);
    } else {
      // -turn in 2^-11 turn, and the CORDIC's 12-bit angle is within two of its LSB of the float angle
      double wanted = std::fmod(-turn / (2.0 * pi) * 2048.0 + 8 * 2048.0, 2048.0);
      double apart = std::fabs(chest.word_phase - wanted);
      apart = std::min(apart, 2048.0 - apart);
      right = apart <= 1.5 && moved == 0;
      std::snprintf(expected_text, sizeof(expected_text), "%.1f", wanted);
    }
    std::printf("%s word_phase: channel word %d turned by %.2f rad, rotation index %d (expected %s), %ld taps changed\n",
                right ? "ok  " : "ERROR", n, turn, chest.word_phase, expected_text, moved);
    ok &= right;
    previous = chest.word_phase;
  }
  return ok;
}

bool check_term_edge() {
  const int repeat = 16;
  const int dwell = 8;
  const uint32_t recip = (1u << 24) / repeat;
  const double quarter = std::ldexp(1.0, 30) / repeat;
  bool ok = true;
  for (int j : {1, 5, 63}) {
    std::vector<okm::Cint> terms(64, okm::Cint{1000, 0});
    std::vector<bool> checks(64, true);
    terms[0] = okm::Cint{0, 1000};
    terms[j] = okm::Cint{0, -50000};
    uint32_t edge = static_cast<uint32_t>(j * repeat + dwell + repeat);
    int32_t before = 0;
    int32_t at = 0;
    int32_t failed = 0;
    bool made = okm::coarse_frequency(terms, checks, edge - 1, dwell, repeat, recip, before);
    made &= okm::coarse_frequency(terms, checks, edge, dwell, repeat, recip, at);
    checks[j] = false;
    made &= okm::coarse_frequency(terms, checks, edge, dwell, repeat, recip, failed);

    double scale = std::ldexp(1.0, 32) / (2.0 * kPi * repeat);
    double expected_before = std::atan2(1000.0, 1000.0 * (j - 1)) * scale;
    double expected_at = std::atan2(1000.0 - 50000.0, 1000.0 * (j - 1)) * scale;
    bool edge_ok = made && std::abs(before - expected_before) < 0.002 * quarter &&
                   std::abs(at - expected_at) < 0.002 * quarter && std::abs(failed - expected_before) < 0.002 * quarter;
    std::printf("%s coarse_terms edge term %d: word %d one sample before its release (expected %.0f), %d at it "
                "(expected %.0f), %d with its check failed\n",
                edge_ok ? "ok  " : "ERROR", j, before, expected_before, at, expected_at, failed);
    ok &= edge_ok;
  }

  // term 0 alone once it is safe, and no estimate a sample earlier or when its check failed
  std::vector<okm::Cint> terms(64, okm::Cint{1000, 0});
  std::vector<bool> checks(64, true);
  terms[0] = okm::Cint{0, 1000};
  int32_t alone = 0;
  int32_t unused = 0;
  bool alone_made = okm::coarse_frequency(terms, checks, dwell + repeat, dwell, repeat, recip, alone);
  bool early = okm::coarse_frequency(terms, checks, dwell + repeat - 1, dwell, repeat, recip, unused);
  checks[0] = false;
  bool failed = okm::coarse_frequency(terms, checks, dwell + repeat, dwell, repeat, recip, unused);
  bool alone_ok = alone_made && !early && !failed && std::abs(alone - quarter) < 0.002 * quarter;
  std::printf("%s coarse_terms term 0 alone: word %d (expected %.0f), estimate a sample earlier %d, with its check "
              "failed %d (expected none)\n",
              alone_ok ? "ok  " : "ERROR", alone, quarter, early, failed);
  return ok && alone_ok;
}

double binary16_value(uint32_t bits) {
  int exponent = (bits >> 10) & 31;
  double fraction = bits & 1023;
  double magnitude = exponent == 0 ? std::ldexp(fraction, -24) : std::ldexp(1024.0 + fraction, exponent - 25);
  return (bits & 0x8000) ? -magnitude : magnitude;
}

// W of the fine window against the framer chapter's table at 2,048 points, and N below it
bool check_fine_window_table() {
  struct Row {
    int log2n;
    bool two_ant;
    int backoff;
    uint32_t window;
  };
  const Row rows[] = {{11, true, 0, 768},    {11, true, 256, 512},  {11, true, 512, 256}, {11, false, 0, 1280},
                      {11, false, 256, 1024}, {11, false, 512, 768}, {10, true, 256, 1024}, {6, true, 0, 64}};
  bool ok = true;
  for (const Row &row : rows) {
    okm::Mode mode;
    mode.log2n = row.log2n;
    mode.two_ant = row.two_ant;
    mode.backoff = row.backoff;
    uint32_t window = okm::fine_window(mode);
    bool row_ok = window == row.window;
    std::printf("%s fine_window N=%d antennas=%d B=%d: W %u (expected %u)\n", row_ok ? "ok  " : "ERROR", mode.n(),
                row.two_ant ? 2 : 1, row.backoff, window, row.window);
    ok &= row_ok;
  }
  return ok;
}

// a phase step in copy 2 changes FINE_CFO only when it lies inside the first W samples
bool check_fine_window_edge(Setup setup, uint32_t window) {
  Result clean = run_burst(setup);
  setup.kink = 0.25;
  setup.kink_at = static_cast<int>(window);
  Result outside = run_burst(setup);
  setup.kink_at = static_cast<int>(window) - 1;
  Result inside = run_burst(setup);
  bool ok = clean.fine == outside.fine && inside.fine != clean.fine;
  std::printf("%s fine_window edge N=%d B=%d: FINE_CFO %08x clean, %08x with a step at copy 2 sample %u, %08x at %u\n",
              ok ? "ok  " : "ERROR", 1 << setup.log2n, setup.backoff, clean.fine, outside.fine, window, inside.fine,
              window - 1);
  return ok;
}

// fall timeouts on a long short training and the plan end: a timeout at sample T resumes the search at T + 17
// and the plan end E at E + 16, the rise count starts again there while the plateau still passes, and a bank
// committed during the burst is in force from E + 16, where a new D restarts the sums
bool check_rearm(const Setup &setup, const char *name) {
  Result result = run_burst(setup);
  int n = 1 << setup.log2n;
  const int rise_dwell = 8;
  size_t count = result.detect_indices.size();
  bool ok = result.bit_errors == 0 && result.format_errors == 0 && result.symbols == setup.nsym &&
            count == static_cast<size_t>(setup.detections) && result.resumes.size() == count;
  for (size_t k = 0; ok && k + 1 < count; k++) {
    uint32_t resume = result.detect_indices[k] + static_cast<uint32_t>(setup.timeout) + 17;
    bool step = result.resumes[k] == resume && result.detect_indices[k + 1] == resume + rise_dwell - 1;
    std::printf("%s %s timeout of detection %u: resumed at %u (expected %u), next detection at %u (expected %u)\n",
                step ? "ok  " : "ERROR", name, result.detect_indices[k], result.resumes[k], resume,
                result.detect_indices[k + 1], resume + rise_dwell - 1);
    ok &= step;
  }
  uint32_t end = result.first_path + 2 * n + setup.nsym * (n + setup.guard);
  bool at_end = ok && result.resumes.back() == end + 16;
  if (setup.next_repeat != 0) at_end &= result.restart == end + 16 && result.active_bank == 1;
  std::printf("%s %s N=%d D=%d: %zu detections (expected %d), plan end %u, resumed at %u (expected %u), sums "
              "restarted at %u, active bank %u\n",
              at_end ? "ok  " : "ERROR", name, n, setup.repeat, count, setup.detections, end,
              result.resumes.empty() ? 0 : result.resumes.back(), end + 16, result.restart, result.active_bank);
  return ok && at_end;
}

// short trainings on bank 0 whose end markers wait behind a stalled output: detections stop at the
// bound of open bursts and resume once the markers are released
bool check_open_bound() {
  const uint32_t bound = OK_RX_BANK_STATUS_BANK0_OPEN_MASK >> OK_RX_BANK_STATUS_BANK0_OPEN_SHIFT;
  okm::Receiver model;
  auto put = [&](uint32_t offset, uint32_t value) { model.apb_write(OK_RX_BANK_BASE(0) + offset, value); };
  put(OK_RX_BANK_MODE, OK_RX_FIELD_PUT(OK_RX_BANK_MODE_LOG2N, 6) | OK_RX_FIELD_PUT(OK_RX_BANK_MODE_TWO_ANT, 1));
  put(OK_RX_BANK_GUARD, 16);
  put(OK_RX_BANK_REPEAT, 16);
  put(OK_RX_BANK_NSYM, 1);
  put(OK_RX_BANK_NDATA, 48);
  put(OK_RX_BANK_NPILOT, 4);
  put(OK_RX_BANK_LTS_USED, 52);
  put(OK_RX_BANK_DET_THRESHOLD, 0x3800);
  put(OK_RX_BANK_DET_DWELL, 8 | (8u << 16));
  put(OK_RX_BANK_DET_MIN_POWER, 1000);
  put(OK_RX_BANK_DET_TIMEOUT, 20);
  model.apb_write(OK_RX_COMMIT, 0);

  // four repeats of D = 16, rejected by the fall timeout, which resumes after the plateau
  Random random(7);
  int pattern[16][2];
  for (auto &value : pattern) {
    value[0] = 300 * random.sign();
    value[1] = 300 * random.sign();
  }
  auto training = [&]() {
    for (int t = 0; t < 64; t++) model.sample(pattern[t % 16][0], pattern[t % 16][1], pattern[t % 16][0], pattern[t % 16][1]);
    for (int t = 0; t < 200; t++) model.sample(0, 0, 0, 0);
  };
  auto open_count = [&]() {
    return (model.apb_read(OK_RX_BANK_STATUS) & OK_RX_BANK_STATUS_BANK0_OPEN_MASK) >> OK_RX_BANK_STATUS_BANK0_OPEN_SHIFT;
  };

  bool ok = true;
  model.hold_end_markers(true);
  for (uint32_t k = 1; k <= 24; k++) {
    training();
    uint32_t want = std::min(k, bound);
    uint32_t detections = static_cast<uint32_t>(model.detect_indices().size());
    uint32_t open = open_count();
    if (detections != want || open != want) {
      std::printf("ERROR open_bound training %u: %u detections and BANK0_OPEN %u, expected %u\n", k, detections, open,
                  want);
      ok = false;
    }
  }
  model.hold_end_markers(false);
  uint32_t released = open_count();
  uint32_t rejected = model.apb_read(OK_RX_REJECT_COUNT);
  training();
  training();
  uint32_t total = static_cast<uint32_t>(model.detect_indices().size());
  bool after = released == 0 && rejected == bound && total == bound + 2;
  std::printf("%s open_bound: %u detections held at the bound, BANK0_OPEN %u and REJECT_COUNT %u after the release "
              "(expected 0 and %u), %u detections after two more trainings (expected %u)\n",
              ok && after ? "ok  " : "ERROR", bound, released, rejected, bound, total, bound + 2);
  return ok && after;
}

bool check(const Setup &setup, const char *name) {
  Result result = run_burst(setup);
  // the lts copies carry the coarse error as a small frequency shift, which leaves a few percent of
  // inter-carrier interference in the estimate, so the equalized bound is loose
  long expected = static_cast<long>(setup.repeats * setup.nsym) * (2 * (26 << setup.log2n) / 64 - 4);
  bool ok = result.bit_errors == 0 && result.zero_llrs == 0 && result.format_errors == 0 && result.beats == expected &&
            result.symbols == setup.repeats * setup.nsym && result.worst_error < setup.bound;
  std::printf("%s %s N=%d antennas=%d constellation=%d backoff=%d smoothing=%d offset=%.2f: %ld beats, %ld bit errors, %ld zero "
              "llrs, %ld format errors, worst equalized error %.4f\n",
              ok ? "ok  " : "ERROR", name, 1 << setup.log2n, setup.two_ant ? 2 : 1, setup.constellation,
              setup.backoff, setup.smooth, setup.offset, result.beats, result.bit_errors, result.zero_llrs, result.format_errors,
              result.worst_error);

  // coarse word against the carrier offset
  if (setup.coarse_bound > 0.0) {
    double coarse = std::ldexp(static_cast<double>(result.coarse), setup.log2n - 32);
    bool coarse_ok = std::abs(coarse - setup.offset) <= setup.coarse_bound;
    std::printf("%s %s N=%d D=%d fall dwell %d: COARSE_CFO %.4f subcarrier, offset %.4f (within %.3f)\n",
                coarse_ok ? "ok  " : "ERROR", name, 1 << setup.log2n, setup.repeat, setup.fall_dwell, coarse,
                setup.offset, setup.coarse_bound);
    ok &= coarse_ok;
  }

  // sync words, found or missed, and the correction of the last one
  if (setup.sync_len != 0) {
    uint32_t words = static_cast<uint32_t>(result.words);
    uint32_t found = setup.foreign_word ? 0 : words;
    // the last word reported is the last word of the burst, and it shifts only when a data symbol
    // follows its slot and it measured two samples or more
    int last_symbol = static_cast<int>(words) * setup.sync_period - 1;
    bool decided = last_symbol + word_slot(setup) <= setup.nsym - 1;
    bool shifted = setup.jump_word == result.words - 1 && decided && std::abs(setup.jump) >= 2;
    uint32_t last_shift = shifted ? static_cast<uint32_t>(setup.jump) & 0xFF : 0;
    uint32_t sync_last = setup.foreign_word ? 0 : last_shift | 0x100;
    bool missed_irq = (result.irq & OK_RX_IRQ_SYNC_MISSED) != 0;
    uint32_t bursts = static_cast<uint32_t>(setup.repeats);
    bool sync_ok = result.burst_sync == (found | ((words - found) << 16)) && result.found_count == bursts * found &&
                   result.missed_count == bursts * (words - found) && result.sync_last == sync_last &&
                   missed_irq == (found != words) && words == static_cast<uint32_t>((setup.nsym - 1) / setup.sync_period);
    std::printf("%s %s L=%d K=%d R=%d w=%d: %u words, BURST_SYNC %08x SYNC_LAST %03x (expected %03x), found %u missed %u, "
                "IRQ_STATUS %02x\n",
                sync_ok ? "ok  " : "ERROR", name, setup.sync_len, setup.sync_period, setup.refresh, setup.weight, words,
                result.burst_sync, result.sync_last, sync_last, result.found_count, result.missed_count, result.irq);
    ok &= sync_ok;
  }

  // loop frequency in subcarrier spacings, and slips of both directions
  double loop_freq = std::ldexp(static_cast<double>(result.loop_freq), setup.log2n - 32);
  int late = static_cast<int>(result.burst_slips & 0xFFFF);
  int early = static_cast<int>(result.burst_slips >> 16);
  bool loop_ok = loop_freq >= setup.loop_freq_min && loop_freq <= setup.loop_freq_max && late >= setup.late_min &&
                 late <= setup.late_max && early >= setup.early_min && early <= setup.early_max &&
                 result.late_count == static_cast<uint32_t>(setup.repeats * late) &&
                 result.early_count == static_cast<uint32_t>(setup.repeats * early);
  if (setup.freq_loop || setup.time_loop || !loop_ok) {
    std::printf("%s %s loops %d%d gains %04x: LOOP_FREQ %.5f subcarrier (expected %.5f to %.5f), slips late %d early %d, "
                "counters %u %u\n",
                loop_ok ? "ok  " : "ERROR", name, setup.freq_loop, setup.time_loop, setup.loop_gain, loop_freq,
                setup.loop_freq_min, setup.loop_freq_max, late, early, result.late_count, result.early_count);
  }
  return ok && loop_ok;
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
      } else if (which == "sync") {
        // the late taps of a short word see the next symbol's data, so short words only set the
        // baseline (R = 16) and refreshing runs carry QPSK
        const int lengths[5] = {31, 127, 255, 63, 200};
        const int periods[5] = {1, 2, 3, 1, 4};
        const int refreshes[5] = {16, 2, 1, 16, 1};
        const int weights[5] = {5, 3, 2, 4, 1};
        setup.constellation = constellation == 0 ? 0 : 1;
        setup.nsym = 13;
        setup.sync_len = lengths[constellation];
        setup.sync_period = periods[constellation];
        setup.refresh = refreshes[constellation];
        setup.weight = weights[constellation];
        setup.echo_delay = 3;
        setup.echo_start = cd(0.1, -0.15);
        setup.echo_end = cd(-0.05, 0.1);
        // a burst with sync words and the timing loop off needs a back-off
        setup.backoff = constellation % 3 == 0 ? 2 : 4 * (constellation % 3);
        setup.smooth = constellation == 3;
        setup.two_ant = constellation != 4;
        setup.bound = 0.6;
        ok &= check(setup, "sync");
        runs++;
        if (constellation == 4) {
          // the largest size, at a back-off of half the guard
          setup.log2n = 11;
          setup.guard = 512;
          setup.backoff = 256;
          setup.repeat = 64;
          setup.nsym = 7;
          setup.sync_period = 2;
          setup.sync_len = 255;
          setup.two_ant = true;
          ok &= check(setup, "sync");
          runs++;
        }
      } else if (which == "loops") {
        // a carrier step after the long training, then a sampling clock offset, loops on and off
        setup.constellation = constellation < 3 ? constellation : 2;
        setup.nsym = 160;
        setup.loop_gain = 0x8383;
        setup.bound = 0.5;
        if (constellation < 2) {
          setup.step = 0.012;
          setup.step_symbol = 8;
          setup.freq_loop = constellation == 0;
          if (setup.freq_loop) {
            setup.loop_freq_min = 0.009;
            setup.loop_freq_max = 0.015;
          }
        } else {
          setup.sco_ppm = constellation == 3 ? 250.0 : -250.0;
          setup.backoff = 4;
          setup.repeats = constellation == 2 ? 1 : 2;
          setup.time_loop = constellation != 2;
          setup.freq_loop = constellation == 4;
          setup.loop_freq_min = constellation == 4 ? -0.002 : 0.0;
          setup.loop_freq_max = constellation == 4 ? 0.002 : 0.0;
          if (constellation == 3) setup.early_min = setup.early_max = 3;
          if (constellation == 4) setup.late_min = setup.late_max = 3;
          if (constellation == 2) setup.nsym = 40;
        }
        ok &= check(setup, "loops");
        runs++;
      } else if (which == "sync_tracking") {
        // a path that drifts across a long burst, tracked by refreshes and left alone without them
        if (constellation > 1) continue;
        setup.constellation = 1;
        setup.nsym = 30;
        setup.sync_len = 255;
        setup.sync_period = 2;
        setup.weight = constellation;
        setup.echo_delay = 3;
        setup.echo_start = cd(0.3, 0.0);
        setup.echo_end = cd(-0.3, 0.0);
        setup.backoff = 2;
        setup.bound = 1.0;
        setup.refresh = 16;
        Result fixed = run_burst(setup);
        setup.refresh = 1;
        Result tracked = run_burst(setup);
        double gain = 10.0 * std::log10(fixed.tail_power / tracked.tail_power);
        bool better = gain >= 6.0 && tracked.bit_errors == 0;
        std::printf("%s sync_tracking w=%d: error power of the last 8 symbols %.1f dB lower with a refresh after every "
                    "word than with the baseline only (at least 6 dB), %ld bit errors\n",
                    better ? "ok  " : "ERROR", setup.weight, gain, tracked.bit_errors);
        ok &= better;
        runs++;
      } else if (which == "coarse_terms") {
        // terms whose windows reach the long training must stay out of the coarse sum at every fall dwell
        if (constellation == 0) ok &= check_term_edge();
        const int dwells[5] = {1, 4, 8, 16, 32};
        for (int log2n = 10; log2n <= 11; log2n++) {
          setup.log2n = log2n;
          setup.guard = (1 << log2n) / 4;
          setup.nsym = 2;
          setup.fall_dwell = dwells[constellation];
          setup.offset = (constellation % 2 ? 1.0 : -1.0) * (0.13 + 0.9 * constellation) * (log2n - 9);
          setup.seed = 40 * log2n + constellation;
          setup.coarse_bound = 0.02;
          ok &= check(setup, "coarse_terms");
          runs++;
        }
      } else if (which == "rearm") {
        // two timeouts on each short training, then a fall and a completed burst, with a second bank of
        // another D committed during the burst in the odd cases
        const int sizes[5] = {6, 11, 6, 8, 11};
        const int repeats[5] = {16, 16, 32, 64, 64};
        const int next[5] = {0, 64, 16, 0, 16};
        setup.log2n = sizes[constellation];
        setup.guard = (1 << setup.log2n) / 4;
        setup.repeat = repeats[constellation];
        setup.next_repeat = next[constellation];
        setup.nsym = 3;
        setup.timeout = 8 * setup.repeat;
        setup.sts_repeats = (41 * setup.repeat / 2 + 54 + setup.repeat - 1) / setup.repeat;
        setup.detections = 3;
        setup.offset = 0.1 * (constellation - 2);
        setup.seed = 500 + constellation;
        ok &= check_rearm(setup, "rearm");
        runs++;
      } else if (which == "open_bound") {
        if (constellation == 0) ok &= check_open_bound();
        runs++;
      } else if (which == "sync_rules") {
        if (constellation == 0) ok &= check_sync_rules();
        runs++;
      } else if (which == "word_phase") {
        if (constellation == 0) ok &= check_word_phase();
        runs++;
      } else if (which == "pilot_fit") {
        if (constellation == 0) ok &= check_pilot_fit();
        runs++;
      } else if (which == "index_preset") {
        // a count started near its wrap moves the index status by the start and nothing else
        setup.log2n = constellation < 3 ? 6 : 11;
        setup.guard = (1 << setup.log2n) / 4;
        setup.repeat = constellation < 3 ? 16 : 64;
        setup.nsym = constellation < 3 ? 6 : 2;
        setup.offset = 0.11 * (constellation - 2);
        setup.backoff = 4;
        setup.repeats = 2;
        Result plain = run_burst(setup);
        const uint32_t starts[5] = {0xFFFFFE20u, 0xFFFFFFFCu, 0x7FFFFF00u, 0xFFFFF000u, 0xFFFFE000u};
        setup.start_index = starts[constellation];
        Result moved = run_burst(setup);
        bool same = moved.first_path == plain.first_path + setup.start_index &&
                    moved.peak_index == plain.peak_index + setup.start_index && moved.beat_hash == plain.beat_hash &&
                    moved.beats == plain.beats && moved.plain_status == plain.plain_status && plain.beats > 0;
        std::printf("%s index_preset N=%d start 0x%08x: FIRST_PATH 0x%08x from 0x%08x, PEAK_INDEX 0x%08x from 0x%08x, "
                    "%ld beats, stream and other status %s\n",
                    same ? "ok  " : "ERROR", 1 << setup.log2n, setup.start_index, moved.first_path, plain.first_path,
                    moved.peak_index, plain.peak_index, moved.beats,
                    moved.beat_hash == plain.beat_hash && moved.plain_status == plain.plain_status ? "equal" : "differ");
        ok &= same;
        runs++;

        // the preset is refused after the first sample and off a multiple of 4
        if (constellation == 0) {
          int refused = 0;
          okm::Receiver late;
          late.sample(0, 0, 0, 0);
          try {
            late.preset_sample_index(0xFFFFFF00u);
          } catch (const std::runtime_error &) {
            refused++;
          }
          okm::Receiver odd;
          try {
            odd.preset_sample_index(0xFFFFFF02u);
          } catch (const std::runtime_error &) {
            refused++;
          }
          std::printf("%s index_preset refused %d of 2 misplaced presets\n", refused == 2 ? "ok  " : "ERROR", refused);
          ok &= refused == 2;
        }
      } else if (which == "fine_window") {
        // W from the framer chapter's table, two antennas for even cases and one for odd ones
        if (constellation == 0) ok &= check_fine_window_table();
        const int backoffs[5] = {0, 256, 512, 256, 0};
        const uint32_t windows[5] = {768, 1024, 256, 1024, 768};
        setup.log2n = 11;
        setup.guard = 512;
        setup.repeat = 64;
        setup.nsym = 2;
        setup.two_ant = constellation % 2 == 0;
        setup.backoff = backoffs[constellation];
        setup.offset = 0.1 * (constellation - 2);
        setup.seed = 300 + constellation;
        ok &= check_fine_window_edge(setup, windows[constellation]);
        runs++;
      } else if (which == "copies_fine") {
        // a coarse residual near 0.2 spacing at N / D = 128 must leave the copies on one phase reference
        setup.log2n = 11;
        setup.guard = 512;
        setup.repeat = 16;
        setup.nsym = 3;
        setup.backoff = constellation % 2 ? 256 : 0;
        setup.sts_offset = constellation % 2 ? -0.2 : 0.2;
        setup.seed = 400 + constellation;
        ok &= check(setup, "copies_fine");
        Result result = run_burst(setup);
        double snr_db = 10.0 * std::log10(std::max(binary16_value(result.snr), 1e-30));
        bool snr_ok = snr_db >= 20.0;
        std::printf("%s copies_fine N=2048 D=16 residual %.1f spacing: SNR %.1f dB (at least 20 dB)\n",
                    snr_ok ? "ok  " : "ERROR", -setup.sts_offset, snr_db);
        ok &= snr_ok;
        runs++;
      } else if (which == "sync_events") {
        // a word that is never found, and words that arrive late or early
        setup.constellation = constellation == 4 ? 2 : constellation;
        setup.nsym = 16;
        setup.sync_len = 127;
        setup.sync_period = constellation % 2 ? 4 : 2;
        setup.refresh = 16;
        setup.backoff = 4;
        setup.bound = 0.6;
        setup.foreign_word = constellation == 0;
        int words = (setup.nsym - 1) / setup.sync_period;
        const int jumps[5] = {0, 2, -1, 5, -3};
        setup.jump = jumps[constellation];
        setup.jump_word = constellation == 0 ? -1 : constellation < 3 ? words - 1 : 1;
        setup.sync_quality = 0x0800;
        setup.repeats = 2;

        // the correction starts J symbols after the word, so the symbols between see the whole jump
        // as a phase slope beyond the reach of the four test pilots, and a jump of one sample is
        // left alone
        if (setup.jump_word >= 0 && std::abs(setup.jump) >= 2) {
          setup.unchecked_first = (setup.jump_word + 1) * setup.sync_period;
          setup.unchecked_last = setup.unchecked_first + word_slot(setup) - 2;
        }
        ok &= check(setup, "sync_events");
        runs++;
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
