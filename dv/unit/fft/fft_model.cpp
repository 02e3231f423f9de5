// Bit-exact model of the FFT unit arithmetic and a double-precision reference.
#include <cmath>
#include <cstdint>
#include <vector>

namespace {

constexpr int kOutW = 18;
constexpr int kTwiddleFrac = 14;

int64_t saturate(int64_t value, int width) {
  const int64_t high = (int64_t{1} << (width - 1)) - 1;
  const int64_t low = -(int64_t{1} << (width - 1));
  return value > high ? high : (value < low ? low : value);
}

int64_t nearest(double value) {
  return static_cast<int64_t>(std::copysign(std::floor(std::fabs(value) + 0.5), value));
}

// W = exp(-j 2 pi e / M) in units of 2^-14
void twiddle(int64_t e, int64_t span, int64_t& w_re, int64_t& w_im) {
  const double angle = 2.0 * M_PI * static_cast<double>(e) / static_cast<double>(span);
  w_re = nearest(16384.0 * std::cos(angle));
  w_im = -nearest(16384.0 * std::sin(angle));
}

int64_t round_shift(int64_t value, int shift) {
  if (shift == 0) return value;
  return (value + (int64_t{1} << (shift - 1))) >> shift;
}

int floor_log2(int64_t v) {
  int r = 0;
  while ((int64_t{1} << (r + 1)) <= v) r++;
  return r;
}

}  // namespace

extern "C" void fft_model(int log2n, const int* in_re, const int* in_im, int* out_re, int* out_im) {
  const int n = 1 << log2n;
  std::vector<int64_t> re(in_re, in_re + n);
  std::vector<int64_t> im(in_im, in_im + n);
  int64_t span = n;

  // radix-2^2 pairs
  while (span >= 4) {
    const int64_t quarter = span / 4;
    const int width = 29 - 2 * (floor_log2(span) / 2);
    for (int64_t base = 0; base < n; base += span) {
      for (int64_t n3 = 0; n3 < quarter; n3++) {
        const int64_t a = base + n3, b = a + quarter, c = b + quarter, d = c + quarter;
        const int64_t s0r = re[a] + re[c], s0i = im[a] + im[c];
        const int64_t s1r = re[b] + re[d], s1i = im[b] + im[d];
        const int64_t d0r = re[a] - re[c], d0i = im[a] - im[c];
        // (x_b - x_d) times -j
        const int64_t d1r = im[b] - im[d], d1i = -(re[b] - re[d]);
        int64_t hr[4] = {s0r + s1r, s0r - s1r, d0r + d1r, d0r - d1r};
        int64_t hi[4] = {s0i + s1i, s0i - s1i, d0i + d1i, d0i - d1i};
        // hr index is 2 k1 + k2, placed at k1 span/2 + k2 span/4 + n3
        for (int k1 = 0; k1 < 2; k1++) {
          for (int k2 = 0; k2 < 2; k2++) {
            int64_t vr = hr[2 * k1 + k2], vi = hi[2 * k1 + k2];
            if (span > 4) {
              int64_t wr, wi;
              twiddle(n3 * (k1 + 2 * k2), span, wr, wi);
              const int64_t pr = vr * wr - vi * wi;
              const int64_t pi = vr * wi + vi * wr;
              vr = saturate(round_shift(pr, kTwiddleFrac), width);
              vi = saturate(round_shift(pi, kTwiddleFrac), width);
            }
            const int64_t at = base + k1 * (span / 2) + k2 * (span / 4) + n3;
            re[at] = vr;
            im[at] = vi;
          }
        }
      }
    }
    span /= 4;
  }

  // trailing radix-2 stage
  if (span == 2) {
    for (int64_t base = 0; base < n; base += 2) {
      const int64_t r0 = re[base], i0 = im[base], r1 = re[base + 1], i1 = im[base + 1];
      re[base] = r0 + r1;
      im[base] = i0 + i1;
      re[base + 1] = r0 - r1;
      im[base + 1] = i0 - i1;
    }
  }

  const int shift = log2n / 2;
  for (int t = 0; t < n; t++) {
    int k = 0;
    for (int bit = 0; bit < log2n; bit++) {
      if (t & (1 << bit)) k |= 1 << (log2n - 1 - bit);
    }
    out_re[k] = static_cast<int>(saturate(round_shift(re[t], shift), kOutW));
    out_im[k] = static_cast<int>(saturate(round_shift(im[t], shift), kOutW));
  }
}

// direct DFT in long double, scaled by 2^-floor(log2n / 2)
extern "C" void fft_reference(int log2n, const int* in_re, const int* in_im, double* out_re,
                              double* out_im) {
  static int table_n = 0;
  static std::vector<long double> cosine, sine;
  const int n = 1 << log2n;
  if (table_n != n) {
    table_n = n;
    cosine.resize(n);
    sine.resize(n);
    for (int i = 0; i < n; i++) {
      const long double angle = -2.0L * static_cast<long double>(M_PI) * i / n;
      cosine[i] = cosl(angle);
      sine[i] = sinl(angle);
    }
  }
  const double scale = 1.0 / static_cast<double>(1 << (log2n / 2));
  for (int k = 0; k < n; k++) {
    long double acc_re = 0.0, acc_im = 0.0;
    for (int i = 0; i < n; i++) {
      const int turn = static_cast<int>((static_cast<int64_t>(i) * k) % n);
      acc_re += in_re[i] * cosine[turn] - in_im[i] * sine[turn];
      acc_im += in_re[i] * sine[turn] + in_im[i] * cosine[turn];
    }
    out_re[k] = static_cast<double>(acc_re) * scale;
    out_im[k] = static_cast<double>(acc_im) * scale;
  }
}
