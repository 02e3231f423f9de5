#include <cstdlib>

#include "ok_model_units.h"

namespace okm {

bool coarse_frequency(const std::vector<Cint> &taken, const std::vector<bool> &checks, uint32_t span,
                      int fall_dwell, int repeat, uint32_t repeat_recip, int32_t &word) {
  if (taken.empty()) unsupported("coarse estimate without terms");

  // every term that lies at least F + D samples before the fall and whose plateau test D samples
  // after it passed
  std::vector<Cint> terms;
  for (size_t k = 0; k < taken.size() && k < 64; k++) {
    bool safe = int64_t(k) * repeat + fall_dwell + repeat <= int64_t(span);
    if (safe && k < checks.size() && checks[k]) terms.push_back(taken[k]);
  }
  if (terms.empty()) return false;

  // block exponent from term 0, kept or not
  int64_t largest = std::max(std::llabs(taken[0].re), std::llabs(taken[0].im));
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
  int64_t x = (int64_t(significand(sum_re)) * 256) >> (top - field(sum_re));
  int64_t y = (int64_t(significand(sum_im)) * 256) >> (top - field(sum_im));
  if (sum_re & 0x8000) x = -x;
  if (sum_im & 0x8000) y = -y;

  Polar polar = cordic(x, y, 20, 18, 18);
  int64_t freq = floor_shift(polar.angle * int64_t(repeat_recip) + 512, 10);
  word = static_cast<int32_t>(freq);
  return true;
}

}  // namespace okm
