#include <cmath>

#include "ok_model_units.h"

namespace okm {

namespace {

struct Twiddles {
  int64_t re[2048];
  int64_t im[2048];
  Twiddles() {
    const double pi = std::acos(-1.0);
    for (int i = 0; i < 2048; i++) {
      re[i] = std::lround(16384.0 * std::cos(2.0 * pi * i / 2048.0));
      im[i] = -std::lround(16384.0 * std::sin(2.0 * pi * i / 2048.0));
    }
  }
};

const Twiddles &twiddles() {
  static const Twiddles table;
  return table;
}

int twiddle_width(int m) {
  if (m >= 1024) return 19;
  if (m >= 256) return 21;
  if (m >= 64) return 23;
  if (m >= 16) return 25;
  return 27;
}

}  // namespace

std::vector<Cint> fft_transform(const std::vector<Cint> &input, int log2n) {
  if (log2n < 6 || log2n > 11) unsupported("FFT size 2^" + std::to_string(log2n));
  int n = 1 << log2n;
  std::vector<Cint> v(input);
  v.resize(n);
  const Twiddles &table = twiddles();

  // radix-2^2 pairs
  for (int m = n; m >= 4; m /= 4) {
    int quarter = m / 4;
    int width = twiddle_width(m);
    for (int block = 0; block < n; block += m) {
      for (int n3 = 0; n3 < quarter; n3++) {
        Cint a = v[block + n3];
        Cint b = v[block + n3 + quarter];
        Cint c = v[block + n3 + 2 * quarter];
        Cint d = v[block + n3 + 3 * quarter];
        Cint s0{a.re + c.re, a.im + c.im};
        Cint d0{a.re - c.re, a.im - c.im};
        Cint s1{b.re + d.re, b.im + d.im};
        Cint d1{b.im - d.im, -(b.re - d.re)};
        Cint h[2][2];
        h[0][0] = {s0.re + s1.re, s0.im + s1.im};
        h[0][1] = {s0.re - s1.re, s0.im - s1.im};
        h[1][0] = {d0.re + d1.re, d0.im + d1.im};
        h[1][1] = {d0.re - d1.re, d0.im - d1.im};
        for (int k1 = 0; k1 < 2; k1++) {
          for (int k2 = 0; k2 < 2; k2++) {
            Cint value = h[k1][k2];
            if (m > 4) {
              int index = n3 * (k1 + 2 * k2) * (2048 / m);
              int64_t wr = table.re[index];
              int64_t wi = table.im[index];
              int64_t pr = value.re * wr - value.im * wi;
              int64_t pi = value.re * wi + value.im * wr;
              value.re = saturate((pr + 8192) >> 14, width);
              value.im = saturate((pi + 8192) >> 14, width);
            }
            v[block + k1 * 2 * quarter + k2 * quarter + n3] = value;
          }
        }
      }
    }
  }

  // trailing radix-2 stage for odd sizes
  if (log2n & 1) {
    for (int i = 0; i < n; i += 2) {
      Cint a = v[i];
      Cint b = v[i + 1];
      v[i] = {a.re + b.re, a.im + b.im};
      v[i + 1] = {a.re - b.re, a.im - b.im};
    }
  }

  // bit reversal and output scaling
  int shift = log2n / 2;
  std::vector<Cint> bins(n);
  for (int t = 0; t < n; t++) {
    int k = 0;
    for (int bit = 0; bit < log2n; bit++) {
      if (t & (1 << bit)) k |= 1 << (log2n - 1 - bit);
    }
    bins[k].re = saturate((v[t].re + (int64_t(1) << (shift - 1))) >> shift, 18);
    bins[k].im = saturate((v[t].im + (int64_t(1) << (shift - 1))) >> shift, 18);
  }
  return bins;
}

}  // namespace okm
