#include <cmath>

#include "ok_model_units.h"

namespace okm {

namespace {

struct CosineTable {
  int64_t value[513];
  CosineTable() {
    const double pi = std::acos(-1.0);
    for (int r = 0; r <= 512; r++) value[r] = static_cast<int64_t>(std::floor(16384.0 * std::cos(pi * r / 1024.0) + 0.5));
  }
};

int lts_part(int code) { return code == 1 ? 1 : code == 3 ? -1 : 0; }

Cint multiply_round(const Cint &a, const Cint &t, bool conjugate, int shift) {
  int64_t tim = conjugate ? -t.im : t.im;
  Cint p;
  p.re = floor_shift(a.re * t.re - a.im * tim + (int64_t(1) << (shift - 1)), shift);
  p.im = floor_shift(a.re * tim + a.im * t.re + (int64_t(1) << (shift - 1)), shift);
  return p;
}

struct Normalized {
  int64_t mantissa = 0;
  int exponent = 0;
};

Normalized normalize(uint64_t sum) {
  Normalized result;
  if (sum == 0) return result;
  int top = msb(sum);
  result.exponent = top - 15;
  result.mantissa = result.exponent > 0 ? static_cast<int64_t>(sum >> result.exponent)
                                        : static_cast<int64_t>(sum << -result.exponent);
  return result;
}

}  // namespace

Cint phasor(int index) {
  static const CosineTable table;
  int u = (index >> 9) & 3;
  int r = index & 511;
  int64_t c = table.value[r];
  int64_t s = table.value[512 - r];
  switch (u) {
    case 0:
      return {c, s};
    case 1:
      return {-s, c};
    case 2:
      return {-c, -s};
    default:
      return {s, -c};
  }
}

void ChannelEstimator::copy1(const std::vector<Cint> bins[2], const Mode &mode) {
  int n = mode.n();
  for (int k = 0; k < n; k++) {
    int xr = lts_part(mode.lts_values[k] & 3);
    int xi = lts_part((mode.lts_values[k] >> 2) & 3);
    int q = xr * xr + xi * xi;
    for (int a = 0; a < 2; a++) {
      uint32_t word = 0;
      if (q) {
        const Cint &y = bins[a][k];
        int64_t vre = xr * y.re + xi * y.im;
        int64_t vim = xr * y.im - xi * y.re;
        uint16_t hre = fp16_saturate(fp16_from_fixed(vre, 1 - q));
        uint16_t him = fp16_saturate(fp16_from_fixed(vim, 1 - q));
        word = (uint32_t(hre) << 16) | him;
      }
      copy_store[2 * k + a] = word;
    }
  }
}

void ChannelEstimator::copy2(const std::vector<Cint> bins[2], uint32_t copy_phase, const Mode &mode) {
  int n = mode.n();
  Cint rotation = phasor(static_cast<int>(((copy_phase + (1u << 20)) >> 21) & 2047));

  // frequency order of the fft readout
  std::vector<int> used;
  for (int i = 0; i < n; i++) {
    int k = (i + n / 2) % n;
    int xr = lts_part(mode.lts_values[k] & 3);
    int xi = lts_part((mode.lts_values[k] >> 2) & 3);
    if (xr || xi) used.push_back(k);
  }

  uint64_t noise_sum = 0;
  uint64_t energy_sum = 0;
  std::vector<Cint> combined[2];
  for (int a = 0; a < 2; a++) combined[a].resize(used.size());

  for (size_t j = 0; j < used.size(); j++) {
    int k = used[j];
    int xr = lts_part(mode.lts_values[k] & 3);
    int xi = lts_part((mode.lts_values[k] >> 2) & 3);
    int q = xr * xr + xi * xi;
    for (int a = 0; a < 2; a++) {
      const Cint &y = bins[a][k];
      Cint v{xr * y.re + xi * y.im, xr * y.im - xi * y.re};
      Cint r = multiply_round(v, rotation, true, 8);
      r.re = saturate(r.re, 26);
      r.im = saturate(r.im, 26);

      uint32_t word = copy_store[2 * k + a];
      int64_t h1re = std::llround(fp16_value(word >> 16) * 128.0);
      int64_t h1im = std::llround(fp16_value(word & 0xFFFF) * 128.0);
      int64_t h2re = q == 1 ? 2 * r.re : r.re;
      int64_t h2im = q == 1 ? 2 * r.im : r.im;
      Cint sum{h1re + h2re, h1im + h2im};
      Cint diff{h1re - h2re, h1im - h2im};
      combined[a][j] = sum;

      if (a == 0 || mode.two_ant) {
        int64_t dre = saturate(floor_shift(diff.re + 16, 5), 18);
        int64_t dim = saturate(floor_shift(diff.im + 16, 5), 18);
        int64_t hre = saturate(floor_shift(sum.re + 128, 8), 18);
        int64_t him = saturate(floor_shift(sum.im + 128, 8), 18);
        noise_sum += static_cast<uint64_t>((dre * dre + dim * dim) * q);
        energy_sum += static_cast<uint64_t>(hre * hre + him * him);
      }
    }
  }

  // noise variance and snr
  int two = mode.two_ant ? 1 : 0;
  Normalized noise = normalize(noise_sum);
  Normalized energy = normalize(energy_sum);
  noise_var = fp16_saturate(fp16_round(std::ldexp(static_cast<double>(noise.mantissa * int64_t(mode.lts_used_recip)),
                                                  noise.exponent - 37 - two)));
  if (noise_sum == 0) {
    snr = 0x7BFF;
  } else {
    int64_t index = (noise.mantissa >> 8) & 127;
    int64_t divisor = 257 + 2 * index;
    int64_t seed = ((int64_t(1) << 25) + divisor) / (2 * divisor);
    int64_t recip = (seed * ((int64_t(1) << 32) - noise.mantissa * seed)) >> 31;
    snr = fp16_saturate(
        fp16_round(std::ldexp(static_cast<double>(energy.mantissa * recip), energy.exponent - noise.exponent - 26)));
  }

  // smoothing with the window ramp removed
  for (int a = 0; a < 2; a++) {
    size_t count = used.size();
    std::vector<Cint> ramped(count);
    std::vector<Cint> ramp(count);
    for (size_t j = 0; j < count; j++) {
      int k = used[j];
      int index = mode.smooth_en ? static_cast<int>((int64_t(k) * mode.backoff % mode.n()) << (11 - mode.log2n)) : 0;
      ramp[j] = phasor(index);
      Cint g = multiply_round(combined[a][j], ramp[j], false, 14);
      ramped[j] = {saturate(g.re, 28), saturate(g.im, 28)};
    }
    for (size_t j = 0; j < count; j++) {
      Cint f = ramped[j];
      if (mode.smooth_en) {
        auto at = [&](long i) { return ramped[i < 0 ? 0 : i >= static_cast<long>(count) ? count - 1 : i]; };
        int64_t re = int64_t(mode.smooth_coef[0]) * ramped[j].re;
        int64_t im = int64_t(mode.smooth_coef[0]) * ramped[j].im;
        for (int i = 1; i <= 3; i++) {
          Cint left = at(static_cast<long>(j) - i);
          Cint right = at(static_cast<long>(j) + i);
          re += int64_t(mode.smooth_coef[i]) * (left.re + right.re);
          im += int64_t(mode.smooth_coef[i]) * (left.im + right.im);
        }
        f = {saturate(floor_shift(re + 128, 8), 28), saturate(floor_shift(im + 128, 8), 28)};
      }
      Cint h = multiply_round(f, ramp[j], true, 14);
      h.re = saturate(h.re, 28);
      h.im = saturate(h.im, 28);
      int k = used[j];

      // the stored estimate saturates at 65,504 like copy 1 instead of overflowing to infinity
      working[4 * k + 2 * a] = fp16_saturate(fp16_from_fixed(h.re, -8));
      working[4 * k + 2 * a + 1] = fp16_saturate(fp16_from_fixed(h.im, -8));
    }
  }
}

}  // namespace okm
