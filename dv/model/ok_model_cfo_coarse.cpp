#include <cstdlib>

#include "ok_model_units.h"

namespace okm {

int32_t coarse_frequency(const std::vector<Cint> &taken, uint32_t span, int fall_dwell, int repeat,
                         uint32_t repeat_recip) {
  if (taken.empty()) unsupported("coarse estimate without terms");

  // term 0, and every later term that lies at least F + D samples before the fall
  std::vector<Cint> terms;
  for (size_t k = 0; k < taken.size() && k < 64; k++) {
    if (k == 0 || int64_t(k) * repeat + fall_dwell + repeat <= int64_t(span)) terms.push_back(taken[k]);
  }

  // block exponent from the first term
  int64_t largest = std::max(std::llabs(terms[0].re), std::llabs(terms[0].im));
  int exponent = largest == 0 ? 0 : 6 - msb(static_cast<uint64_t>(largest));

  uint16_t sum_re = 0;
  uint16_t sum_im = 0;
  for (const Cint &term : terms) {
    sum_re = fp16_add(sum_re, fp16_from_fixed(term.re, exponent));
    sum_im = fp16_add(sum_im, fp16_from_fixed(term.im, exponent));
  }

  // common fixed-point scale for the cordic
  auto field = [](uint16_t v) { return std::max<int>((v >> 10) & 0x1F, 1); };
  auto significand = [](uint16_t v) { return (((v >> 10) & 0x1F) ? 1024 : 0) + (v & 0x3FF); };
  int top = std::max(field(sum_re), field(sum_im));
  int64_t x = (int64_t(significand(sum_re)) * 16) >> (top - field(sum_re));
  int64_t y = (int64_t(significand(sum_im)) * 16) >> (top - field(sum_im));
  if (sum_re & 0x8000) x = -x;
  if (sum_im & 0x8000) y = -y;

  Polar polar = cordic(x, y, 16, 18, 18);
  int64_t freq = floor_shift(polar.angle * int64_t(repeat_recip) + 512, 10);
  return static_cast<int32_t>(freq);
}

}  // namespace okm
