#include "ok_model_units.h"

namespace okm {

SearchResult lts_search(const std::vector<Cint> samples[2], uint32_t c0, const Mode &mode) {
  int n = mode.n();
  if (static_cast<int>(samples[0].size()) < n + 63) unsupported("short LTS search job");

  int ref_re[64], ref_im[64];
  for (int k = 0; k < 64; k++) {
    uint32_t code = (mode.lts_ref[k / 16] >> (2 * (k % 16))) & 3;
    ref_re[k] = (code & 1) ? -1 : 1;
    ref_im[k] = (code & 2) ? -1 : 1;
  }

  std::vector<uint64_t> magnitude(n);
  uint64_t sum = 0;
  uint64_t peak = 0;
  int peak_at = 0;
  for (int c = 0; c < n; c++) {
    uint64_t m = 0;
    for (int a = 0; a < 2; a++) {
      int64_t re = 0, im = 0;
      if (a == 0 || mode.two_ant) {
        for (int k = 0; k < 64; k++) {
          const Cint &x = samples[a][c + k];
          re += x.re * ref_re[k] + x.im * ref_im[k];
          im += x.im * ref_re[k] - x.re * ref_im[k];
        }
      }
      int64_t qre = re >> 8;
      int64_t qim = im >> 8;
      m += static_cast<uint64_t>(qre * qre + qim * qim);
    }
    magnitude[c] = m;
    sum += m;
    if (m > peak) {
      peak = m;
      peak_at = c;
    }
  }

  SearchResult result;
  uint64_t mean = sum >> mode.log2n;
  uint64_t quality = mode.peak_quality & 0xFFFF;
  result.accept = peak != 0 && 256 * peak >= quality * mean;
  result.peak_magnitude = peak;
  result.peak_index = c0 + static_cast<uint32_t>(peak_at);

  // first path
  int first = peak_at;
  if (result.accept) {
    int start = std::max(0, peak_at - mode.first_path_span);
    for (int c = start; c <= peak_at; c++) {
      if (256 * magnitude[c] >= static_cast<uint64_t>(mode.first_path_ratio) * peak) {
        first = c;
        break;
      }
    }
  }
  result.first_path = c0 + static_cast<uint32_t>(first);
  return result;
}

}  // namespace okm
