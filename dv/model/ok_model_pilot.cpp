#include "ok_model_units.h"

namespace okm {

namespace {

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

LoopUpdate LoopState::update(const Correction &correction, bool has_pilots, const Mode &mode) {
  (void)correction;
  (void)has_pilots;
  (void)mode;
  return LoopUpdate{};
}

}  // namespace okm
