#include "tb_signal.h"

#include <algorithm>
#include <cmath>

namespace tb {

Rng::Rng(const std::string &name, uint64_t seed) {
  uint64_t hash = 1469598103934665603ull;
  for (char c : name) {
    hash = (hash ^ static_cast<uint8_t>(c)) * 1099511628211ull;
  }
  state_ = hash ^ (seed * 0x9e3779b97f4a7c15ull);
}

uint64_t Rng::next() {
  uint64_t z = (state_ += 0x9e3779b97f4a7c15ull);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
  return z ^ (z >> 31);
}

double Rng::uniform() { return (next() >> 11) * (1.0 / 9007199254740992.0); }

int Rng::below(int limit) { return static_cast<int>(next() % static_cast<uint64_t>(limit)); }

double Rng::normal() {
  if (have_spare_) {
    have_spare_ = false;
    return spare_;
  }
  double u1 = uniform();
  double u2 = uniform();
  if (u1 < 1e-300) u1 = 1e-300;
  double radius = std::sqrt(-2.0 * std::log(u1));
  spare_ = radius * std::sin(2.0 * M_PI * u2);
  have_spare_ = true;
  return radius * std::cos(2.0 * M_PI * u2);
}

cd Rng::complex_normal(double variance) {
  double sigma = std::sqrt(variance / 2.0);
  double re = normal() * sigma;
  return {re, normal() * sigma};
}

void fft(std::vector<cd> &data, bool inverse) {
  size_t n = data.size();
  for (size_t i = 1, j = 0; i < n; i++) {
    size_t bit = n >> 1;
    for (; j & bit; bit >>= 1) j ^= bit;
    j ^= bit;
    if (i < j) std::swap(data[i], data[j]);
  }
  for (size_t len = 2; len <= n; len <<= 1) {
    double angle = 2.0 * M_PI / static_cast<double>(len) * (inverse ? 1.0 : -1.0);
    for (size_t i = 0; i < n; i += len) {
      for (size_t k = 0; k < len / 2; k++) {
        cd w = std::polar(1.0, angle * static_cast<double>(k));
        cd u = data[i + k];
        cd v = data[i + k + len / 2] * w;
        data[i + k] = u + v;
        data[i + k + len / 2] = u - v;
      }
    }
  }
}

int constellation_bits(int constellation) {
  static const int bits[] = {1, 2, 4, 6, 8};
  return bits[constellation];
}

static double axis_value(uint32_t gray, int k) {
  uint32_t binary = 0;
  for (int i = k - 1; i >= 0; i--) {
    uint32_t g = (gray >> i) & 1u;
    uint32_t previous = (binary >> (i + 1)) & 1u;
    binary |= (g ^ previous) << i;
  }
  double levels = static_cast<double>((1u << k) - 1);
  double norm = std::sqrt(2.0 * (std::pow(4.0, k) - 1.0) / 3.0);
  return (2.0 * binary - levels) / norm;
}

// label bit i is b(i), and b0 is the most significant bit of the I group
cd map_point(int constellation, uint32_t label) {
  int m = constellation_bits(constellation);
  if (m == 1) return {(label & 1u) ? 1.0 : -1.0, 0.0};
  int k = m / 2;
  uint32_t gray_i = 0;
  uint32_t gray_q = 0;
  for (int i = 0; i < k; i++) {
    gray_i = (gray_i << 1) | ((label >> i) & 1u);
    gray_q = (gray_q << 1) | ((label >> (k + i)) & 1u);
  }
  return {axis_value(gray_i, k), axis_value(gray_q, k)};
}

int Layout::lts_used() const {
  int used = 0;
  for (const auto &v : lts) used += (v.re != 0 || v.im != 0) ? 1 : 0;
  return used;
}

Layout default_layout(int log2n, Rng &rng) {
  Layout layout;
  layout.log2n = log2n;
  int n = 1 << log2n;
  int half = (n * 13) / 32;
  int pilots_per_side = std::max(2, n / 32);

  std::vector<int> pilot_offsets;
  for (int j = 0; j < pilots_per_side; j++) {
    pilot_offsets.push_back(static_cast<int>(std::lround((j + 0.5) * half / pilots_per_side)));
  }

  layout.lts.assign(n, LtsValue{});
  static const LtsValue units[4] = {{1, 0}, {-1, 0}, {0, 1}, {0, -1}};
  for (int f = -half; f <= half; f++) {
    if (f == 0) continue;
    int bin = (f + n) % n;
    layout.lts[bin] = units[rng.below(4)];
    bool pilot = std::find(pilot_offsets.begin(), pilot_offsets.end(), std::abs(f)) != pilot_offsets.end();
    if (pilot) {
      layout.pilot_bins.push_back(bin);
      layout.pilot_negative.push_back(rng.below(2) == 1);
    } else {
      layout.data_bins.push_back(bin);
    }
  }
  return layout;
}

void fill_lts(Layout &layout, Rng &rng) {
  static const LtsValue units[4] = {{1, 0}, {-1, 0}, {0, 1}, {0, -1}};
  for (auto &value : layout.lts) {
    if (value.re == 0 && value.im == 0) value = units[rng.below(4)];
  }
}

std::vector<cd> sts_pattern(int repeat, Rng &rng) {
  std::vector<cd> freq(repeat);
  int half = std::max(2, (repeat * 6) / 16);
  static const cd qpsk[4] = {{1, 1}, {1, -1}, {-1, 1}, {-1, -1}};
  for (int f = -half; f <= half; f++) {
    if (f != 0) freq[(f + repeat) % repeat] = qpsk[rng.below(4)];
  }
  if ((repeat & (repeat - 1)) == 0) {
    fft(freq, true);
  } else {
    // fft() takes powers of two only
    std::vector<cd> time(repeat);
    for (int n = 0; n < repeat; n++) {
      for (int k = 0; k < repeat; k++) time[n] += freq[k] * std::polar(1.0, 2.0 * M_PI * k * n / repeat);
    }
    freq = time;
  }
  double power = 0;
  for (auto &v : freq) power += std::norm(v);
  double scale = 1.0 / std::sqrt(power / repeat);
  for (auto &v : freq) v *= scale;
  return freq;
}

static double symbol_scale(const Layout &layout) {
  return 1.0 / std::sqrt(static_cast<double>(layout.data_bins.size() + layout.pilot_bins.size()));
}

std::vector<cd> lts_time(const Layout &layout) {
  int n = 1 << layout.log2n;
  std::vector<cd> freq(n);
  for (int k = 0; k < n; k++) freq[k] = cd(layout.lts[k].re, layout.lts[k].im);
  fft(freq, true);
  double scale = symbol_scale(layout);
  for (auto &v : freq) v *= scale;
  return freq;
}

// Hann-windowed sinc interpolation, so the late part keeps its band and the chips their shape
static void delay_tail(Burst &burst, int from, double delay) {
  constexpr int kHalf = 8;
  const std::vector<cd> &sent = burst.tx;
  int length = static_cast<int>(sent.size());
  int extra = static_cast<int>(std::ceil(delay));
  std::vector<cd> moved(sent.begin(), sent.begin() + from);
  for (int n = from; n < length + extra; n++) {
    double at = n - delay;
    cd sum(0.0, 0.0);
    for (int j = static_cast<int>(std::floor(at)) - kHalf; j <= static_cast<int>(std::ceil(at)) + kHalf; j++) {
      if (j < 0 || j >= length) continue;
      double t = at - j;
      if (std::fabs(t) > kHalf) continue;
      double sinc = std::fabs(t) < 1e-12 ? 1.0 : std::sin(M_PI * t) / (M_PI * t);
      sum += sent[j] * sinc * 0.5 * (1.0 + std::cos(M_PI * t / (kHalf + 1)));
    }
    moved.push_back(sum);
  }
  burst.tx = std::move(moved);
  int whole = static_cast<int>(std::lround(delay));
  for (auto &end : burst.symbol_end) {
    if (end >= from) end += whole;
  }
  for (auto &start : burst.sync_start) {
    if (start >= from) start += whole;
  }
}

Burst make_burst(const BurstMode &mode, const std::vector<cd> &sts, Rng &rng) {
  Burst burst;
  burst.mode = mode;
  const Layout &layout = mode.layout;
  int n = mode.n();
  int g = mode.guard;
  int bits = constellation_bits(mode.constellation);

  for (int r = 0; r < mode.sts_repeats; r++) {
    burst.tx.insert(burst.tx.end(), sts.begin(), sts.end());
  }

  std::vector<cd> lts = lts_time(layout);
  burst.tx.insert(burst.tx.end(), lts.end() - g, lts.end());
  burst.lts_start = static_cast<int>(burst.tx.size());
  burst.tx.insert(burst.tx.end(), lts.begin(), lts.end());
  burst.tx.insert(burst.tx.end(), lts.begin(), lts.end());

  double scale = symbol_scale(layout);
  for (int s = 0; s < mode.nsym; s++) {
    std::vector<cd> freq(n);
    std::vector<uint32_t> labels;
    std::vector<cd> points;
    for (size_t p = 0; p < layout.pilot_bins.size(); p++) {
      freq[layout.pilot_bins[p]] = layout.pilot_negative[p] ? -1.0 : 1.0;
    }
    for (int bin : layout.data_bins) {
      uint32_t label = static_cast<uint32_t>(rng.next() & ((1u << bits) - 1));
      cd point = map_point(mode.constellation, label);
      freq[bin] = point;
      labels.push_back(label);
      points.push_back(point);
    }
    fft(freq, true);
    for (auto &v : freq) v *= scale;
    burst.tx.insert(burst.tx.end(), freq.end() - g, freq.end());
    burst.tx.insert(burst.tx.end(), freq.begin(), freq.end());
    burst.symbol_end.push_back(static_cast<int>(burst.tx.size()) - 1);
    burst.labels.push_back(labels);
    burst.points.push_back(points);

    if (mode.sync_period > 0 && !mode.sync_chips.empty() && (s + 1) % mode.sync_period == 0 && s < mode.nsym - 1) {
      if (static_cast<int>(burst.sync_start.size()) == mode.sync_jump_word) {
        if (mode.sync_jump > 0) burst.tx.insert(burst.tx.end(), mode.sync_jump, cd());
        if (mode.sync_jump < 0) burst.tx.resize(burst.tx.size() + mode.sync_jump);
      }
      if (static_cast<int>(burst.sync_start.size()) == mode.sync_return_word && mode.sync_jump > 0) {
        burst.tx.resize(burst.tx.size() - mode.sync_jump);
      }
      double amplitude = static_cast<int>(burst.sync_start.size()) == mode.sync_blank_word ? 0.0 : mode.chip_amplitude;
      burst.sync_start.push_back(static_cast<int>(burst.tx.size()));
      for (int chip : mode.sync_chips) burst.tx.push_back(cd(chip * amplitude, 0.0));
    }
  }
  if (mode.sync_delay > 0.0 && mode.sync_delay_word >= 0 &&
      mode.sync_delay_word < static_cast<int>(burst.sync_start.size())) {
    delay_tail(burst, burst.sync_start[mode.sync_delay_word], mode.sync_delay);
  }
  return burst;
}

std::vector<int> random_chips(int length, Rng &rng) {
  std::vector<int> chips(length);
  for (auto &chip : chips) chip = rng.below(2) ? -1 : 1;
  return chips;
}

Stream::Stream(size_t length, const ChannelSpec &spec) : spec_(spec) {
  antenna_[0].assign(length, cd());
  antenna_[1].assign(length, cd());
}

static std::vector<cd> resample(const std::vector<cd> &in, double ppm) {
  if (ppm == 0.0) return in;
  const int half = 8;
  double ratio = 1.0 + ppm * 1e-6;
  size_t length = static_cast<size_t>(static_cast<double>(in.size()) / ratio);
  std::vector<cd> out(length);
  for (size_t n = 0; n < length; n++) {
    double t = static_cast<double>(n) * ratio;
    long base = static_cast<long>(std::floor(t));
    cd sum;
    for (long k = base - half + 1; k <= base + half; k++) {
      if (k < 0 || k >= static_cast<long>(in.size())) continue;
      double x = t - static_cast<double>(k);
      double sinc = (std::fabs(x) < 1e-12) ? 1.0 : std::sin(M_PI * x) / (M_PI * x);
      double window = 0.5 + 0.5 * std::cos(M_PI * x / half);
      sum += in[k] * sinc * window;
    }
    out[n] = sum;
  }
  return out;
}

void Stream::add_burst(const Burst &burst, size_t start, Rng &rng) { add_burst(burst, start, rng, spec_.cfo); }

void Stream::add_burst(const Burst &burst, size_t start, Rng &rng, double cfo) {
  int n = burst.mode.n();
  double phase0 = 2.0 * M_PI * rng.uniform();
  last_taps.clear();
  // the channel is kept within the guard, so a short guard gets a short channel
  int length = std::max(1, std::min(spec_.taps, burst.mode.guard + 1));
  if (!spec_.fixed_taps.empty()) length = static_cast<int>(spec_.fixed_taps.size());
  auto draw = [&]() {
    if (!spec_.fixed_taps.empty()) {
      std::vector<cd> taps = spec_.fixed_taps;
      cd turn = std::polar(1.0, 2.0 * M_PI * rng.uniform());
      for (auto &t : taps) t *= turn;
      return taps;
    }
    // exponential profile over sample-spaced taps, scaled to unit energy
    std::vector<cd> taps(length);
    double energy = 0;
    for (int t = 0; t < length; t++) {
      taps[t] = rng.complex_normal(std::pow(0.5, t));
      energy += std::norm(taps[t]);
    }
    for (auto &t : taps) t /= std::sqrt(energy);
    return taps;
  };
  for (int a = 0; a < 2; a++) {
    std::vector<cd> taps = draw();
    last_taps.push_back(taps);

    // a drifting channel turns from the first draw towards a second one, keeping the mean power
    std::vector<cd> target;
    if (spec_.drift != 0.0) target = draw();
    std::vector<cd> rx(burst.tx.size() + length - 1);
    double span = static_cast<double>(std::max<size_t>(1, burst.tx.size()));
    bool rising = spec_.rise_from >= 0.0 && length > 1;
    for (size_t i = 0; i < burst.tx.size(); i++) {
      if (rising) {
        double progress = (static_cast<double>(i) / span - spec_.rise_start) / (1.0 - spec_.rise_start);
        double share = spec_.rise_from + (1.0 - spec_.rise_from) * std::clamp(progress, 0.0, 1.0);
        for (int t = 0; t < length - 1; t++) rx[i + t] += burst.tx[i] * taps[t];
        rx[i + length - 1] += burst.tx[i] * taps[length - 1] * share;
        continue;
      }
      if (spec_.drift == 0.0) {
        for (int t = 0; t < length; t++) rx[i + t] += burst.tx[i] * taps[t];
        continue;
      }
      double angle = spec_.drift * static_cast<double>(i) / span;
      for (int t = 0; t < length; t++) {
        rx[i + t] += burst.tx[i] * (taps[t] * std::cos(angle) + target[t] * std::sin(angle));
      }
    }
    long step_from = spec_.cfo_step_at >= 0 ? spec_.cfo_step_at : burst.lts_start + 2 * n;
    for (size_t i = 0; i < rx.size(); i++) {
      double cycles = cfo * static_cast<double>(i);
      if (spec_.cfo_step != 0.0 && static_cast<long>(i) > step_from) {
        cycles += spec_.cfo_step * static_cast<double>(static_cast<long>(i) - step_from);
      }
      double phase = phase0 + 2.0 * M_PI * cycles / n;
      rx[i] *= std::polar(spec_.amplitude, phase);
    }
    rx = resample(rx, spec_.sco_ppm);
    for (size_t i = 0; i < rx.size() && start + i < antenna_[a].size(); i++) {
      antenna_[a][start + i] += rx[i];
    }
  }
}

void Stream::add_noise(Rng &rng) {
  double variance = spec_.amplitude * spec_.amplitude / std::pow(10.0, spec_.snr_db / 10.0);
  for (int a = 0; a < 2; a++) {
    for (auto &v : antenna_[a]) v += rng.complex_normal(variance);
  }
}

void Stream::repeat(size_t from, size_t to, size_t length) {
  for (int a = 0; a < 2; a++) {
    for (size_t i = 0; i < length && from + i < antenna_[a].size() && to + i < antenna_[a].size(); i++) {
      antenna_[a][to + i] = antenna_[a][from + i];
    }
  }
}

void Stream::turn(size_t from, size_t to, double cycles_per_sample) {
  for (int a = 0; a < 2; a++) {
    for (size_t i = from; i < to && i < antenna_[a].size(); i++) {
      double offset = static_cast<double>(i) - static_cast<double>(to);
      antenna_[a][i] *= std::polar(1.0, 2.0 * M_PI * cycles_per_sample * offset);
    }
  }
}

void RfAdc::set_index(int index) {
  if (index != pending_) {
    pending_ = index;
    countdown_ = settle_;
    if (countdown_ == 0) index_ = index;
  }
}

void RfAdc::step() {
  if (countdown_ > 0 && --countdown_ == 0) index_ = pending_;
}

static int quantize(double value, long &clips) {
  long v = std::lround(value);
  if (v > 2047 || v < -2048) {
    clips++;
    v = std::clamp(v, -2048L, 2047L);
  }
  return static_cast<int>(v);
}

void RfAdc::convert(const cd &in, int &i, int &q) {
  double gain = std::pow(10.0, (index_ - kUnityIndex) / 20.0);
  i = quantize(in.real() * gain, clips);
  q = quantize(in.imag() * gain, clips);
}

}  // namespace tb
