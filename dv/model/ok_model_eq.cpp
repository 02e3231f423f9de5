#include <cmath>

#include "ok_model_units.h"

namespace okm {

namespace {

struct QuarterSine {
  int64_t value[257];
  QuarterSine() {
    const double pi = std::acos(-1.0);
    for (int i = 0; i <= 256; i++) value[i] = static_cast<int64_t>(std::floor(16384.0 * std::sin(2.0 * pi * i / 1024.0) + 0.5));
  }
};

int64_t scale_round(int64_t product, int shift, int bits) {
  if (shift > 0) return saturate(floor_shift(product, shift) + ((product >> (shift - 1)) & 1), bits);
  int64_t limit = int64_t(1) << (bits - 1);
  if (-shift >= bits || product >= (limit >> -shift) || product < -(limit >> -shift)) {
    return product > 0 ? limit - 1 : product < 0 ? -limit : 0;
  }
  return product * (int64_t(1) << -shift);
}

}  // namespace

int64_t reciprocal(int64_t value) {
  int64_t index = (value >> 9) & 63;
  int64_t divisor = 129 + 2 * index;
  int64_t seed = ((int64_t(1) << 23) + divisor) / (2 * divisor);
  int64_t t = value * seed;
  int64_t f = floor_shift((int64_t(1) << 31) - t, 15);
  return floor_shift(seed * f, 15);
}

void Equalizer::latch(uint32_t scale, uint16_t variance) {
  llr_scale = scale & 0xFFFF;
  noise_var = variance;
  int field = (variance >> 10) & 0x1F;
  int64_t mantissa = (field ? 1024 : 0) + (variance & 0x3FF);
  int top = mantissa ? msb(static_cast<uint64_t>(mantissa)) : 0;
  int64_t normalized = mantissa << (15 - top);
  int exponent = field ? field - 15 : top - 24;
  uint64_t k = static_cast<uint64_t>(llr_scale) * static_cast<uint64_t>(reciprocal(normalized));
  int k_top = k ? msb(k) : 0;
  k_mantissa = static_cast<int64_t>(floor_shift(static_cast<int64_t>(k), k_top - 15));
  k_shift = k_top - exponent;
  noise_zero = mantissa == 0;
}

void Equalizer::equalize(const Cint y[2], const uint16_t h[4], bool two_ant, Cint &x, uint32_t &weight) const {
  int sign[4], exponent[4];
  int64_t mantissa[4];
  int top = 1;
  for (int i = 0; i < 4; i++) {
    uint16_t part = (i >= 2 && !two_ant) ? 0 : h[i];
    int field = (part >> 10) & 0x1F;
    sign[i] = part >> 15;
    mantissa[i] = (field ? 1024 : 0) + (part & 0x3FF);
    exponent[i] = std::max(field, 1);
    top = std::max(top, exponent[i]);
  }
  int64_t hp[4];
  for (int i = 0; i < 4; i++) {
    int64_t magnitude = (16 * mantissa[i]) >> (top - exponent[i]);
    hp[i] = sign[i] ? -magnitude : magnitude;
  }

  // maximal-ratio combining
  int64_t num_re = 0, num_im = 0;
  uint64_t energy = 0;
  for (int a = 0; a < (two_ant ? 2 : 1); a++) {
    int64_t hre = hp[2 * a], him = hp[2 * a + 1];
    num_re += y[a].re * hre + y[a].im * him;
    num_im += y[a].im * hre - y[a].re * him;
  }
  for (int a = 0; a < 2; a++) energy += static_cast<uint64_t>(hp[2 * a] * hp[2 * a] + hp[2 * a + 1] * hp[2 * a + 1]);

  int position = energy ? msb(energy) : 0;
  int64_t energy_m = position <= 15 ? static_cast<int64_t>(energy << (15 - position))
                                    : static_cast<int64_t>(energy >> (position - 15));
  int64_t r = reciprocal(energy_m);
  int shift = position + top - 26;
  x.re = scale_round(num_re * r, shift, 16);
  x.im = scale_round(num_im * r, shift, 16);

  // channel-state weight
  if (energy_m == 0 || k_mantissa == 0) {
    weight = 0;
  } else if (noise_zero) {
    weight = 65535;
  } else {
    int w = k_shift + position + 2 * top - 111;
    int64_t product = k_mantissa * energy_m;
    int64_t value;
    if (w >= 0) {
      value = w > 30 ? 65535 : product << w;
    } else {
      value = -w > 62 ? 0 : (product + (int64_t(1) << (-w - 1))) >> -w;
    }
    weight = static_cast<uint32_t>(value > 65535 ? 65535 : value);
  }
}

Cint correct_phase(const Cint &x, int freq, const Correction &correction) {
  static const QuarterSine table;
  int64_t a = (int64_t(correction.cpe) * 256 + int64_t(freq) * correction.slope) & 0xFFFFFF;
  int64_t t = ((a + 8192) >> 14) & 1023;
  int64_t q = t >> 8;
  int64_t j = t & 255;
  int64_t c, s;
  switch (q) {
    case 0:
      c = table.value[256 - j];
      s = table.value[j];
      break;
    case 1:
      c = -table.value[j];
      s = table.value[256 - j];
      break;
    case 2:
      c = -table.value[256 - j];
      s = -table.value[j];
      break;
    default:
      c = table.value[j];
      s = -table.value[256 - j];
      break;
  }
  Cint y;
  y.re = saturate(floor_shift(x.re * c + x.im * s + 8192, 14), 16);
  y.im = saturate(floor_shift(x.im * c - x.re * s + 8192, 14), 16);
  return y;
}

}  // namespace okm
