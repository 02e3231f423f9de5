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

}  // namespace

Correction track_pilots(const std::vector<Pilot> &pilots) {
  Correction correction;
  if (pilots.empty()) return correction;

  int64_t count = static_cast<int64_t>(pilots.size());
  Cint sum;
  Cint lag;
  int64_t freq_sum = 0;
  for (size_t p = 0; p < pilots.size(); p++) {
    const Cint &v = pilots[p].value;
    sum.re += v.re;
    sum.im += v.im;
    freq_sum += pilots[p].freq;
    if (p >= 1) {
      const Cint &u = pilots[p - 1].value;
      lag.re += floor_shift(v.re * u.re + v.im * u.im + 2048, 12);
      lag.im += floor_shift(v.im * u.re - v.re * u.im + 2048, 12);
    }
  }
  int64_t spread = pilots.back().freq - pilots.front().freq;

  int64_t angle_sum = cordic(sum.re, sum.im, 30, 16, 16).angle;
  bool nonzero = (sum.re != 0 || sum.im != 0) && (lag.re != 0 || lag.im != 0);
  correction.reliable = count >= 2 && spread != 0 && nonzero;
  if (count >= 2 && spread != 0) {
    int64_t angle_lag = cordic(lag.re, lag.im, 30, 16, 16).angle;
    int64_t slope = clamp(angle_lag * (count - 1) * 256 / spread, (int64_t(1) << 19) - 1);
    int64_t shift = slope * freq_sum / (256 * count);
    correction.slope = static_cast<int32_t>(slope);
    correction.cpe = static_cast<int16_t>(static_cast<uint16_t>((angle_sum - shift) & 0xFFFF));
  } else {
    correction.cpe = static_cast<int32_t>(angle_sum);
  }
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
