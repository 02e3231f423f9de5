#include <algorithm>
#include <cstdlib>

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

SyncResult sync_search(const std::vector<Cint> samples[2], const Mode &mode, int distance, bool poisoned) {
  int length = mode.sync_len;
  if (static_cast<int>(samples[0].size()) != length + 63) unsupported("sync job length");

  // lag bank
  Cint z[2][64];
  uint64_t magnitude[64];
  uint64_t sum = 0;
  uint64_t peak = 0;
  int peak_lag = 0;
  for (int l = 0; l < 64; l++) {
    uint64_t m = 0;
    for (int a = 0; a < 2; a++) {
      Cint acc;
      if (a == 0 || mode.two_ant) {
        for (int k = 0; k < length; k++) {
          bool negative = (mode.sync_chips[k / 32] >> (k % 32)) & 1;
          const Cint &x = samples[a][l + k];
          acc.re += negative ? -x.re : x.re;
          acc.im += negative ? -x.im : x.im;
        }
      }
      z[a][l] = acc;
      int64_t qre = acc.re >> 8;
      int64_t qim = acc.im >> 8;
      m += static_cast<uint64_t>(qre * qre + qim * qim);
    }
    magnitude[l] = m;
    sum += m;
    if (m > peak) {
      peak = m;
      peak_lag = l;
    }
  }

  SyncResult result;
  uint64_t mean = sum >> 6;
  uint64_t quality = mode.sync_quality & 0xFFFF;
  result.found = !poisoned && peak != 0 && 256 * peak >= quality * mean;
  result.peak_lag = peak_lag;
  result.peak_magnitude = peak;
  if (!result.found) return result;

  // first path and the taps from it on
  int first = peak_lag;
  for (int l = std::max(0, peak_lag - mode.first_path_span); l <= peak_lag; l++) {
    if (256 * magnitude[l] >= static_cast<uint64_t>(mode.first_path_ratio) * peak) {
      first = l;
      break;
    }
  }
  // a shift under two samples is reported as none, and the taps start two lags before the reference lag
  result.first = first;

  // the reference lag is the median of the nominal lag, the first path and the peak's place for the
  // search's first path, so one of them moving alone moves nothing
  int placed = peak_lag - distance;
  int reference = std::max(std::min(16, first), std::min(std::max(16, first), placed));
  result.reference = reference;
  result.shift = std::abs(reference - 16) >= kSyncDeadZone ? reference - 16 : 0;
  int start = reference - kSyncPreTaps;
  for (int a = 0; a < 2; a++) {
    for (int t = 0; t < 32; t++) {
      int lag = start + t;
      result.taps[a][t] = lag >= 0 && lag <= 63 ? z[a][lag] : Cint{};
    }
  }
  return result;
}

}  // namespace okm
