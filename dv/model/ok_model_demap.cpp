#include "ok_model_units.h"

namespace okm {

namespace {

struct Axis {
  int bits;
  int64_t aq;
  int64_t qq;
};

Axis axis_of(int constellation) {
  switch (constellation) {
    case 0:
      return {1, 65536, 268435456};
    case 1:
      return {1, 46341, 134217728};
    case 2:
      return {2, 20724, 26843546};
    case 3:
      return {3, 10112, 6391320};
    default:
      return {4, 5026, 1579032};
  }
}

int64_t floor_div(int64_t a, int64_t b) {
  int64_t q = a / b;
  if ((a % b != 0) && ((a < 0) != (b < 0))) q--;
  return q;
}

int64_t modulo(int64_t a, int64_t b) { return a - floor_div(a, b) * b; }

// llrs of one axis, most significant label bit first
void demap_axis(int64_t x, uint32_t weight, const Axis &axis, int64_t *llr) {
  int k = axis.bits;
  int64_t levels = int64_t(1) << k;
  int64_t p = 2 * x * axis.aq;

  int64_t above = 0;
  for (int64_t b = -(levels - 2); b <= levels - 2; b += 2) {
    if (p > 2 * b * axis.qq) above++;
  }
  int64_t nearest = 2 * above - (levels - 1);

  for (int j = 0; j < k; j++) {
    int64_t other;
    int v;
    if (j == 0) {
      v = nearest > 0 ? 1 : 0;
      other = v ? -1 : 1;
    } else {
      int64_t w = int64_t(1) << (k - j);
      int64_t run = floor_div(nearest + w, 2 * w);
      int64_t left = (2 * run - 1) * w;
      int64_t right = (2 * run + 1) * w;
      bool has_left = (left < 0 ? -left : left) < levels;
      bool has_right = (right < 0 ? -right : right) < levels;
      if (has_left && has_right) {
        other = p > 2 * (2 * run * w) * axis.qq ? right + 1 : left - 1;
      } else if (has_left) {
        other = left - 1;
      } else if (has_right) {
        other = right + 1;
      } else {
        unsupported("demapper run without a boundary");
      }
      v = j == 1 ? 1 - static_cast<int>(modulo(run, 2)) : static_cast<int>(modulo(run, 2));
    }
    int64_t zero = v ? other : nearest;
    int64_t one = v ? nearest : other;
    int64_t diff = one - zero;
    int64_t sum = one + zero;
    int64_t u = p - sum * axis.qq;
    int64_t e = diff * u;
    int64_t e12 = floor_shift(e, 16);
    int64_t value = floor_shift(int64_t(weight) * e12 + (int64_t(1) << 19), 20);
    llr[j] = saturate(value, 8);
  }
}

}  // namespace

int constellation_bits(int constellation) {
  static const int bits[8] = {1, 2, 4, 6, 8, 8, 8, 8};
  return bits[constellation & 7];
}

uint64_t demap(const Cint &symbol, uint32_t weight, int constellation) {
  Axis axis = axis_of(constellation);
  int64_t llr[8] = {0, 0, 0, 0, 0, 0, 0, 0};
  demap_axis(symbol.re, weight, axis, llr);
  if (constellation != 0) demap_axis(symbol.im, weight, axis, llr + axis.bits);
  uint64_t lanes = 0;
  for (int i = 0; i < 8; i++) lanes |= (static_cast<uint64_t>(llr[i]) & 0xFF) << (8 * i);
  return lanes;
}

}  // namespace okm
