#include <cmath>

#include "ok_model_units.h"

namespace okm {

namespace {

// two's complement value of the low bits of value
int64_t wrap(int64_t value, int bits) {
  uint64_t mask = (uint64_t(1) << bits) - 1;
  uint64_t low = static_cast<uint64_t>(value) & mask;
  return (low >> (bits - 1)) ? static_cast<int64_t>(low | ~mask) : static_cast<int64_t>(low);
}

int64_t clamp(int64_t value, int64_t limit) { return value > limit ? limit : value < -limit ? -limit : value; }

// the equalizer's table, round(2^14 sin(2 pi i / 1024)) over a quarter turn
struct SineTable {
  int64_t quarter[257];
  SineTable() {
    const double pi = std::acos(-1.0);
    for (int i = 0; i <= 256; i++) quarter[i] = static_cast<int64_t>(std::floor(16384.0 * std::sin(2.0 * pi * i / 1024.0) + 0.5));
  }
  int64_t sine(int phase) const {
    int index = phase & 255;
    switch (phase >> 8) {
      case 0: return quarter[index];
      case 1: return quarter[256 - index];
      case 2: return -quarter[index];
      default: return -quarter[256 - index];
    }
  }
  int64_t cosine(int phase) const { return sine((phase + 256) & 1023); }
};

}  // namespace

Correction track_pilots(const std::vector<Pilot> &pilots, int log2n) {
  Correction correction;
  if (pilots.empty()) return correction;

  // plain sum, band sums, offset sum and neighbour products
  const int bands = 8;
  int band_shift = log2n - 3;
  int64_t count = static_cast<int64_t>(pilots.size());
  Cint sum;
  Cint band_sum[bands];
  Cint lag;
  int64_t offset_sum = 0;
  for (size_t p = 0; p < pilots.size(); p++) {
    const Cint &v = pilots[p].value;
    int bin = pilots[p].freq + (1 << (log2n - 1));
    int band = bin >> band_shift;
    sum.re += v.re;
    sum.im += v.im;
    band_sum[band].re += v.re;
    band_sum[band].im += v.im;
    offset_sum += (bin & ((1 << band_shift) - 1)) - (1 << (band_shift - 1));
    if (p >= 1) {
      const Cint &u = pilots[p - 1].value;
      lag.re += floor_shift(v.re * u.re + v.im * u.im + 2048, 12);
      lag.im += floor_shift(v.im * u.re - v.re * u.im + 2048, 12);
    }
  }
  int64_t spread = pilots.back().freq - pilots.front().freq;
  if (count < 2 || spread == 0) {
    correction.cpe = static_cast<int32_t>(cordic(sum.re, sum.im, 30, 16, 16).angle);
    return correction;
  }

  // slope
  int64_t gain = (count - 1) * (int64_t(1) << 24) / spread;
  int64_t angle_lag = cordic(lag.re, lag.im, 30, 16, 16).angle;
  int64_t slope = clamp(angle_lag * gain / (int64_t(1) << 16), (int64_t(1) << 19) - 1);

  // bands 4 + p and 3 - p turned to k = 0 together
  static const SineTable table;
  Cint turned;
  for (int p = 0; p < bands / 2; p++) {
    int64_t turn = wrap(slope * (2 * p + 1), 24) * (int64_t(1) << (log2n - 4));
    int phase = static_cast<int>(((turn + (1 << 13)) >> 14) & 1023);
    int64_t c = table.cosine(phase);
    int64_t s = table.sine(phase);
    const Cint &upper = band_sum[bands / 2 + p];
    const Cint &lower = band_sum[bands / 2 - 1 - p];
    Cint fold{upper.re + lower.re, upper.im + lower.im};
    Cint difference{upper.re - lower.re, upper.im - lower.im};
    turned.re += floor_shift(fold.re * c + difference.im * s + (1 << 13), 14);
    turned.im += floor_shift(fold.im * c - difference.re * s + (1 << 13), 14);
  }

  int64_t angle_turned = cordic(turned.re, turned.im, 30, 16, 16).angle;
  correction.reliable = (turned.re != 0 || turned.im != 0) && (lag.re != 0 || lag.im != 0);
  int64_t shift = slope * offset_sum / (256 * count);
  correction.slope = static_cast<int32_t>(slope);
  correction.cpe = static_cast<int16_t>(static_cast<uint16_t>((angle_turned - shift) & 0xFFFF));
  return correction;
}

LoopUpdate LoopState::update(const Correction &correction, const Mode &mode) {
  LoopUpdate result;
  if (!correction.reliable) {
    last_slip = 0;
    return result;
  }
  int log2n = mode.log2n;

  // frequency loop
  if (mode.freq_loop_en) {
    int64_t e = started ? wrap(correction.cpe - ref, 16) : 0;
    phase = wrap(phase + e, 32);
    ref = wrap(correction.cpe, 16);
    int64_t x = wrap(phase * (int64_t(1) << (24 - log2n)), 56);
    integral = wrap(integral + (x >> mode.loop_gain[1]), 56);
    int64_t next = wrap((integral >> 8) + ((x >> 8) >> mode.loop_gain[0]), 32);
    result.step = static_cast<uint32_t>(next - freq);
    freq = next;
  }

  // timing loop
  if (mode.time_loop_en) {
    int64_t sigma = wrap(issued - last_slip, 16);
    int64_t d = wrap(-(int64_t(correction.slope) * (int64_t(1) << log2n)) + sigma * (int64_t(1) << 24), 48);
    if (!started) delay = d;
    int64_t e = wrap(d - delay, 48);
    rate = wrap(rate + (e >> mode.loop_gain[3]), 48);
    delay = wrap(delay + rate + (e >> mode.loop_gain[2]), 48);
    int64_t a = wrap(delay + rate - issued * (int64_t(1) << 24), 48);
    result.slip = a > (int64_t(1) << 23) ? 1 : a < -(int64_t(1) << 23) ? -1 : 0;
    issued = wrap(issued + result.slip, 16);
  }
  last_slip = result.slip;
  started = true;
  return result;
}

}  // namespace okm
