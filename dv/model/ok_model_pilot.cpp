#include <cmath>
#include <cstdlib>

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

// z(x) puts x 2^z in [2^36, 2^37), and R(x) = floor(2^61 / (x 2^z))
int normal_shift(int64_t value) { return 36 - msb(static_cast<uint64_t>(value)); }

int64_t reciprocal61(int64_t value) {
  return static_cast<int64_t>((static_cast<unsigned __int128>(1) << 61) /
                              (static_cast<unsigned __int128>(value) << normal_shift(value)));
}

int64_t shift_product(int64_t a, int64_t b, int shift) {
  __int128 product = static_cast<__int128>(a) * b;
  return static_cast<int64_t>(product >> shift);
}

}  // namespace

Correction track_pilots(const std::vector<Pilot> &pilots, int log2n) {
  Correction correction;

  // pilots of zero value carry no phase and are left out; each phase is unwrapped against a reference
  // that follows with a gain of 1/2 from N = 256 on and is the previous phase below
  int64_t count = 0;
  int64_t first_angle = 0;
  int64_t reference = 0;
  int64_t k_sum = 0;
  int64_t k_square = 0;
  int64_t f_sum = 0;
  int64_t kf_sum = 0;
  bool steady = true;
  for (const Pilot &pilot : pilots) {
    const Cint &v = pilot.value;
    if (v.re == 0 && v.im == 0) continue;
    int64_t angle = cordic(v.re, v.im, 16, 16, 16).angle;
    int64_t unwrapped = 0;
    if (count == 0) {
      first_angle = angle;
    } else {
      int64_t error = wrap(angle - first_angle - reference, 16);
      unwrapped = reference + error;
      reference += log2n >= 8 ? floor_shift(error, 1) : error;
      steady = steady && std::llabs(error) < 3 * (int64_t(1) << 13);
    }
    count++;
    int64_t k = pilot.freq;
    k_sum += k;
    k_square += k * k;
    f_sum += unwrapped;
    kf_sum += k * unwrapped;
  }
  if (count == 0) return correction;
  int64_t den = count * k_square - k_sum * k_sum;
  int64_t num = count * kf_sum - k_sum * f_sum;

  // slope from num / den, common phase from the fitted line at k = 0
  int64_t slope = 0;
  if (den != 0) {
    slope = clamp(shift_product(num, reciprocal61(den), 53 - normal_shift(den)), (int64_t(1) << 19) - 1);
  }
  int64_t intercept = f_sum * 256 - slope * k_sum;
  int64_t c = shift_product(intercept, reciprocal61(count), 69 - normal_shift(count));
  correction.slope = static_cast<int32_t>(slope);
  correction.cpe = static_cast<int16_t>(static_cast<uint16_t>((first_angle + c) & 0xFFFF));
  correction.reliable = den != 0 && steady;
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
