#include <cmath>

#include "ok_model_units.h"

namespace okm {

namespace {

struct SineTable {
  int64_t value[257];
  SineTable() {
    const double pi = std::acos(-1.0);
    for (int i = 0; i <= 256; i++) value[i] = std::lround(32767.0 * std::sin(2.0 * pi * i / 1024.0));
  }
};

}  // namespace

Cint derotate(const Cint &x, uint32_t phase) {
  static const SineTable table;
  uint32_t k = ((phase >> 22) + ((phase >> 21) & 1)) & 1023;
  uint32_t q = k & 255;
  int64_t c, s;
  switch (k >> 8) {
    case 0:
      c = table.value[256 - q];
      s = table.value[q];
      break;
    case 1:
      c = -table.value[q];
      s = table.value[256 - q];
      break;
    case 2:
      c = -table.value[256 - q];
      s = -table.value[q];
      break;
    default:
      c = table.value[q];
      s = -table.value[256 - q];
      break;
  }
  Cint y;
  y.re = saturate(floor_shift(x.re * c + x.im * s + 2048, 12), 16);
  y.im = saturate(floor_shift(x.im * c - x.re * s + 2048, 12), 16);
  return y;
}

int32_t fine_frequency(const Cint &z, int32_t coarse, int log2n) {
  // scale the lag product into the 18-bit cordic input
  uint64_t bits = static_cast<uint64_t>(z.re < 0 ? ~z.re : z.re) | static_cast<uint64_t>(z.im < 0 ? ~z.im : z.im);
  int high = bits ? msb(bits) : 0;
  int shift = high >= 15 ? high - 14 : 0;
  Polar polar = cordic(z.re >> shift, z.im >> shift, 18, 16, 16);

  uint32_t n = 1u << log2n;
  uint32_t rho = static_cast<uint32_t>(polar.angle) * 65536u - static_cast<uint32_t>(coarse) * n;
  uint32_t biased = rho + n / 2;
  int32_t ff = static_cast<int32_t>(biased) >> log2n;
  return ff;
}

}  // namespace okm
