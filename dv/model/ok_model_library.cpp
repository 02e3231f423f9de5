#include <cmath>
#include <cstdio>
#include <cstdlib>

#include "ok_model_units.h"

namespace okm {

void unsupported(const std::string &what) {
  std::fprintf(stderr, "okm: not modelled: %s\n", what.c_str());
  std::fflush(stderr);
  throw std::runtime_error("okm: not modelled: " + what);
}

int64_t floor_shift(int64_t value, int shift) {
  if (shift <= 0) return value * (int64_t(1) << -shift);
  if (shift >= 63) return value < 0 ? -1 : 0;
  return value >> shift;
}

int64_t round_shift(int64_t value, int shift) {
  if (shift <= 0) return floor_shift(value, shift);
  return floor_shift(value + (int64_t(1) << (shift - 1)), shift);
}

int64_t saturate(int64_t value, int bits) {
  int64_t high = (int64_t(1) << (bits - 1)) - 1;
  int64_t low = -(int64_t(1) << (bits - 1));
  return value > high ? high : value < low ? low : value;
}

int msb(uint64_t value) {
  int position = 0;
  while (value >>= 1) position++;
  return position;
}

// binary16

bool fp16_is_nan(uint16_t a) { return (a & 0x7C00) == 0x7C00 && (a & 0x03FF) != 0; }

static bool fp16_is_inf(uint16_t a) { return (a & 0x7FFF) == 0x7C00; }

double fp16_value(uint16_t a) {
  int exponent = (a >> 10) & 0x1F;
  int fraction = a & 0x3FF;
  double sign = (a & 0x8000) ? -1.0 : 1.0;
  if (exponent == 31) return fraction ? std::nan("") : sign * INFINITY;
  if (exponent == 0) return sign * std::ldexp(fraction, -24);
  return sign * std::ldexp(1024 + fraction, exponent - 25);
}

// the argument must be exact in double, so that this is the only rounding
uint16_t fp16_round(double exact) {
  if (std::isnan(exact)) return 0x7E00;
  uint16_t sign = std::signbit(exact) ? 0x8000 : 0;
  double magnitude = std::fabs(exact);
  if (std::isinf(magnitude)) return sign | 0x7C00;
  if (magnitude == 0.0) return sign;

  int exponent;
  std::frexp(magnitude, &exponent);
  int ulp = std::max(exponent - 1, -14) - 10;
  double scaled = std::ldexp(magnitude, -ulp);
  double whole = std::floor(scaled);
  double rest = scaled - whole;
  uint64_t mantissa = static_cast<uint64_t>(whole);
  if (rest > 0.5 || (rest == 0.5 && (mantissa & 1))) mantissa++;
  if (mantissa == 2048) {
    mantissa = 1024;
    ulp++;
  }
  if (mantissa < 1024) return sign | static_cast<uint16_t>(mantissa);
  int biased = ulp + 25;
  if (biased >= 31) return sign | 0x7C00;
  return sign | static_cast<uint16_t>((biased << 10) | (mantissa - 1024));
}

uint16_t fp16_add(uint16_t a, uint16_t b) {
  if (fp16_is_nan(a) || fp16_is_nan(b)) return 0x7E00;
  if (fp16_is_inf(a) && fp16_is_inf(b) && ((a ^ b) & 0x8000)) return 0x7E00;
  return fp16_round(fp16_value(a) + fp16_value(b));
}

uint16_t fp16_mul(uint16_t a, uint16_t b) {
  if (fp16_is_nan(a) || fp16_is_nan(b)) return 0x7E00;
  bool zero_a = (a & 0x7FFF) == 0;
  bool zero_b = (b & 0x7FFF) == 0;
  if ((fp16_is_inf(a) && zero_b) || (fp16_is_inf(b) && zero_a)) return 0x7E00;
  return fp16_round(fp16_value(a) * fp16_value(b));
}

uint16_t fp16_from_fixed(int64_t value, int exponent) {
  if (value == 0) return 0x0000;
  if (value >= (int64_t(1) << 53) || value <= -(int64_t(1) << 53)) unsupported("fp16_from_fixed beyond 53 bits");
  return fp16_round(std::ldexp(static_cast<double>(value), exponent));
}

// nearest integer to a 2^frac, ties to even, saturated to width bits
int64_t fp16_to_fixed(uint16_t a, int frac, int width) {
  if (fp16_is_nan(a)) return 0;
  int64_t limit = (int64_t(1) << (width - 1)) - 1;
  if ((a & 0x7FFF) == 0x7C00) return (a & 0x8000) ? -limit - 1 : limit;
  double scaled = std::ldexp(fp16_value(a), frac);
  double rounded = std::nearbyint(scaled);
  if (rounded > static_cast<double>(limit)) return limit;
  if (rounded < -static_cast<double>(limit) - 1) return -limit - 1;
  return static_cast<int64_t>(rounded);
}

// clamp an overflowed result to the largest finite value
uint16_t fp16_saturate(uint16_t a) {
  if (fp16_is_inf(a)) return (a & 0x8000) | 0x7BFF;
  return a;
}

// cordic

static const uint64_t kAtan48[40] = {
    0x200000000000, 0x12e4051d9df3, 0x09fb385b5ee4, 0x051111d41dde, 0x028b0d430e59, 0x0145d7e15904,
    0x00a2f61e5c28, 0x00517c5511d4, 0x0028be5346d1, 0x00145f2ebb31, 0x000a2f980092, 0x000517cc14a8,
    0x00028be60ce0, 0x000145f306c1, 0x0000a2f9836b, 0x0000517cc1b7, 0x000028be60dc, 0x0000145f306e,
    0x00000a2f9837, 0x00000517cc1b, 0x0000028be60e, 0x00000145f307, 0x000000a2f983, 0x000000517cc2,
    0x00000028be61, 0x000000145f30, 0x0000000a2f98, 0x0000000517cc, 0x000000028be6, 0x0000000145f3,
    0x00000000a2fa, 0x00000000517d, 0x0000000028be, 0x00000000145f, 0x000000000a30, 0x000000000518,
    0x00000000028c, 0x000000000146, 0x0000000000a3, 0x000000000051};

Polar cordic(int64_t x, int64_t y, int in_width, int angle_width, int iterations, int xy_guard, int angle_guard) {
  int z_width = angle_width + angle_guard;
  uint64_t z_mask = z_width >= 64 ? ~uint64_t(0) : (uint64_t(1) << z_width) - 1;
  (void)in_width;

  int64_t cx, cy;
  uint64_t angle;
  if (x < 0) {
    cx = -x * (int64_t(1) << xy_guard);
    cy = -y * (int64_t(1) << xy_guard);
    angle = uint64_t(1) << (z_width - 1);
  } else {
    cx = x * (int64_t(1) << xy_guard);
    cy = y * (int64_t(1) << xy_guard);
    angle = 0;
  }

  for (int i = 0; i < iterations; i++) {
    uint64_t step = z_width == 48 ? kAtan48[i]
                                  : (kAtan48[i] + (uint64_t(1) << (47 - z_width))) >> (48 - z_width);
    int64_t shifted_x = cx >> i;
    int64_t shifted_y = cy >> i;
    if (cy >= 0) {
      cx += shifted_y;
      cy -= shifted_x;
      angle += step;
    } else {
      cx -= shifted_y;
      cy += shifted_x;
      angle -= step;
    }
    angle &= z_mask;
  }

  Polar result;
  if (x == 0 && y == 0) {
    result.angle = 0;
  } else {
    uint64_t rounded = (angle + (angle_guard ? uint64_t(1) << (angle_guard - 1) : 0)) & z_mask;
    uint64_t code = rounded >> angle_guard;
    int64_t value = static_cast<int64_t>(code);
    if (code & (uint64_t(1) << (angle_width - 1))) value -= int64_t(1) << angle_width;
    result.angle = value;
  }
  result.mag = (cx + (xy_guard ? int64_t(1) << (xy_guard - 1) : 0)) >> xy_guard;
  return result;
}

}  // namespace okm
