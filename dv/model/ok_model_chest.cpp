#include <algorithm>
#include <cmath>
#include <cstdlib>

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

// both copies come derotated from one anchor, so copy 2 is combined as it is
void ChannelEstimator::copy2(const std::vector<Cint> bins[2], const Mode &mode) {
  int n = mode.n();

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
      Cint r{saturate(v.re * 64, 26), saturate(v.im * 64, 26)};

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

namespace {

// one matrix element times a correlation, truncated to 8 fraction bits
int64_t matrix_term(int64_t z, uint16_t element) {
  int exponent = (element >> 10) & 31;
  if (exponent == 31) return 0;
  int64_t magnitude = element & 1023;
  if (exponent != 0) magnitude |= 1024;
  int64_t product = z * magnitude;
  if (element & 0x8000) product = -product;
  int shift = std::max(exponent, 1) - 17;
  return shift >= 0 ? product * (int64_t(1) << shift) : floor_shift(product, -shift);
}

int64_t wrap32(int64_t value) { return static_cast<int32_t>(static_cast<uint32_t>(value)); }

}  // namespace

bool ChannelEstimator::sync_word(const Cint taps[2][32], uint8_t burst_id, const Mode &mode, Cint change[2][32]) {
  if (!word_seen || burst_id != word_burst) {
    word_seen = true;
    word_burst = burst_id;
    word_count = 0;
    refresh_period = mode.sync_refresh;
    average_shift = mode.avg_weight;
    change_shift = mode.sync_change_shift;
  }
  word_count++;
  if ((word_count - 1) % refresh_period != 0) return false;

  // cir through the inverse autocorrelation matrix
  int64_t h[2][32][2];
  for (int a = 0; a < 2; a++) {
    for (int r = 0; r < 32; r++) {
      int64_t sum[2] = {0, 0};
      for (int c = 0; c < 32; c++) {
        uint16_t element = mode.sync_matrix[32 * r + c];
        sum[0] += matrix_term(taps[a][c].re, element);
        sum[1] += matrix_term(taps[a][c].im, element);
      }
      for (int part = 0; part < 2; part++) h[a][r][part] = saturate(sum[part], 32);
    }
  }

  // every word after the first turned onto the phase of the level already sent, with the previous word's
  // rotation kept when the reference sum is too small to give an angle
  int n = (word_count - 1) / refresh_period + 1;
  if (n == 1) {
    word_phase = 0;
  } else {
    int64_t x_re = 0;
    int64_t x_im = 0;
    int64_t energy = 0;
    for (int a = 0; a < 2; a++) {
      for (int r = 0; r < 32; r++) {
        int64_t hr = saturate(floor_shift(h[a][r][0], 8), 16);
        int64_t hi = saturate(floor_shift(h[a][r][1], 8), 16);
        int64_t pr = saturate(floor_shift(sent[a][r][0], 8), 16);
        int64_t pi = saturate(floor_shift(sent[a][r][1], 8), 16);
        x_re += hr * pr + hi * pi;
        x_im += hi * pr - hr * pi;
        energy += pr * pr + pi * pi;
      }
    }
    if (energy > 0 && 4 * (std::llabs(x_re) + std::llabs(x_im)) >= energy) {
      int shift = 0;
      auto fits = [](int64_t value) { return value >= -(int64_t(1) << 17) && value < (int64_t(1) << 17); };
      while (!fits(x_re >> shift) || !fits(x_im >> shift)) shift++;
      int64_t theta = cordic(x_re >> shift, x_im >> shift, 18, 12, 12, 2, 3).angle;
      word_phase = static_cast<int>(((4096 - theta + 1) >> 1) & 2047);
    }
  }
  Cint turn = phasor(word_phase);
  for (int a = 0; a < 2; a++) {
    for (int r = 0; r < 32; r++) {
      int64_t re = h[a][r][0];
      int64_t im = h[a][r][1];
      h[a][r][0] = saturate(floor_shift(re * turn.re - im * turn.im + 8192, 14), 32);
      h[a][r][1] = saturate(floor_shift(re * turn.im + im * turn.re + 8192, 14), 32);
    }
  }

  // every tap averaged, with weights 1, 1/2, 1/2, 1/4 and so on up to 2^-w
  int v = std::min(average_shift, msb(static_cast<uint64_t>(n)));
  for (int a = 0; a < 2; a++) {
    for (int r = 0; r < 32; r++) {
      for (int part = 0; part < 2; part++) {
        int64_t &avg = average[a][r][part];
        avg = wrap32(avg + floor_shift(h[a][r][part] - avg, v));
      }
    }
  }

  // strengths of the averaged taps, and the tracked set grows with every tap within an eighth of the strongest
  int64_t strength[32];
  int64_t strongest = 0;
  for (int r = 0; r < 32; r++) {
    strength[r] = 0;
    for (int a = 0; a < 2; a++) {
      for (int part = 0; part < 2; part++) strength[r] += std::llabs(average[a][r][part]);
    }
    strongest = std::max(strongest, strength[r]);
  }
  for (int r = 0; r < 32; r++) {
    if (n == 1) tracked[r] = false;
    if (8 * strength[r] >= strongest) tracked[r] = true;
  }

  // the warm-up sets the level and sends zeros from its second word on
  if (n <= (1 << average_shift)) {
    for (int a = 0; a < 2; a++) {
      for (int r = 0; r < 32; r++) {
        for (int part = 0; part < 2; part++) sent[a][r][part] = average[a][r][part];
        change[a][r] = Cint{};
      }
    }
    return n >= 2;
  }

  // once one tracked tap's change reaches 2^-c of the strongest tap, or at once when c is zero, every
  // tracked tap sends its change together
  bool moves = change_shift == 0;
  for (int r = 0; r < 32; r++) {
    int64_t size = 0;
    for (int a = 0; a < 2; a++) {
      for (int part = 0; part < 2; part++) size += std::llabs(average[a][r][part] - sent[a][r][part]);
    }
    if (tracked[r] && (size << change_shift) >= strongest) moves = true;
  }
  for (int r = 0; r < 32; r++) {
    bool send = tracked[r] && moves;
    for (int a = 0; a < 2; a++) {
      int64_t d[2];
      for (int part = 0; part < 2; part++) {
        int64_t &level = sent[a][r][part];
        int64_t step = average[a][r][part] - level + 128;
        step = std::min(std::max(step, -(int64_t(1) << 23)), (int64_t(1) << 23) - 1);
        d[part] = send ? floor_shift(step, 8) : 0;
        level = wrap32(level + 256 * d[part]);
      }
      change[a][r] = {d[0], d[1]};
      if (d[0] != 0 || d[1] != 0) changes_sent++;
    }
  }
  return true;
}

void ChannelEstimator::refresh(const std::vector<Cint> bins[2]) {
  int n = static_cast<int>(bins[0].size());
  for (int k = 0; k < n; k++) {
    for (int a = 0; a < 2; a++) {
      int64_t y[2] = {bins[a][k].re, bins[a][k].im};
      for (int part = 0; part < 2; part++) {
        uint16_t &stored = working[4 * k + 2 * a + part];
        int64_t fixed = fp16_to_fixed(stored, 8, 40);
        stored = fp16_saturate(fp16_from_fixed(fixed + 256 * y[part], -8));
      }
    }
  }
}

}  // namespace okm
