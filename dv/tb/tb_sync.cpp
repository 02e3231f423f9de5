#include "tb_sync.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <string>

#include "Vok_ofdm_rx__Dpi.h"
#include "svdpi.h"

namespace tb {

namespace {

constexpr int kSyncLanes = 4;  // ok_pkg::SYNC_LANES

}  // namespace

// Toeplitz matrix of the aperiodic autocorrelation at lags 0 to 31
std::vector<double> sync_autocorrelation(const std::vector<int> &chips) {
  int length = static_cast<int>(chips.size());
  std::vector<double> rho(kSyncLags, 0.0);
  for (int lag = 0; lag < kSyncLags; lag++) {
    for (int k = 0; k + lag < length; k++) rho[lag] += chips[k] * chips[k + lag];
  }
  std::vector<double> matrix(kSyncLags * kSyncLags);
  for (int r = 0; r < kSyncLags; r++) {
    for (int c = 0; c < kSyncLags; c++) matrix[kSyncLags * r + c] = rho[std::abs(r - c)];
  }
  return matrix;
}

// the autocorrelation of the chips times the word's inverse, as a guard on the inverse
void check_inverse(Env &env, const SyncWord &word) {
  std::vector<double> matrix = sync_autocorrelation(word.chips);
  double worst = 0.0;
  for (int r = 0; r < kSyncLags; r++) {
    for (int c = 0; c < kSyncLags; c++) {
      double sum = 0.0;
      for (int j = 0; j < kSyncLags; j++) sum += matrix[kSyncLags * r + j] * word.inverse[kSyncLags * j + c];
      worst = std::max(worst, std::fabs(sum - (r == c ? 1.0 : 0.0)));
    }
  }
  env.check(worst < 1e-9,
            "sync word inverse does not invert the autocorrelation of its chips, off by " + std::to_string(worst));
}

// the CIR is wanted in FFT input units for a unit LTS entry, and the LTS sample scale is
// 1 / sqrt(used bins) on an unscaled inverse DFT, so M = N scale / amplitude times the inverse
std::vector<uint16_t> sync_matrix(const SyncWord &word, const BurstMode &mode) {
  double used = static_cast<double>(mode.layout.data_bins.size() + mode.layout.pilot_bins.size());
  double factor = mode.n() / std::sqrt(used) / mode.chip_amplitude;
  std::vector<uint16_t> matrix(kSyncLags * kSyncLags);
  for (int i = 0; i < kSyncLags * kSyncLags; i++) matrix[i] = to_half(word.inverse[i] * factor);
  return matrix;
}

// slot offset J of the framer chapter: word w takes effect at data symbol m_w + J, J the smallest
// j >= 2 with j (N + G) + floor((j - 1) / K) L >= T_R
int refresh_offset(int n, int guard, int length, int period, bool two_ant) {
  period = std::max(1, period);
  long ready = 182 + (1024 / kSyncLanes + 110) / 4 + length / 4 + (two_ant ? 2L : 1L) * n / 4;
  for (int j = 2;; j++) {
    long arrival = static_cast<long>(j) * (n + guard) + static_cast<long>((j - 1) / period) * length;
    if (arrival >= ready) return j;
  }
}

int refresh_offset(const BurstMode &mode) {
  return refresh_offset(mode.n(), mode.guard, static_cast<int>(mode.sync_chips.size()), mode.sync_period,
                        mode.two_ant);
}

namespace {

constexpr int kWordDraws = 16;

// Gauss-Jordan with partial pivoting
bool invert_lags(std::vector<double> matrix, std::vector<double> &inverse) {
  inverse.assign(kSyncLags * kSyncLags, 0.0);
  for (int i = 0; i < kSyncLags; i++) inverse[kSyncLags * i + i] = 1.0;
  for (int col = 0; col < kSyncLags; col++) {
    int pivot = col;
    for (int r = col + 1; r < kSyncLags; r++) {
      if (std::fabs(matrix[kSyncLags * r + col]) > std::fabs(matrix[kSyncLags * pivot + col])) pivot = r;
    }
    if (std::fabs(matrix[kSyncLags * pivot + col]) < 1e-9) return false;
    for (int c = 0; c < kSyncLags; c++) {
      std::swap(matrix[kSyncLags * col + c], matrix[kSyncLags * pivot + c]);
      std::swap(inverse[kSyncLags * col + c], inverse[kSyncLags * pivot + c]);
    }
    double scale = 1.0 / matrix[kSyncLags * col + col];
    for (int c = 0; c < kSyncLags; c++) {
      matrix[kSyncLags * col + c] *= scale;
      inverse[kSyncLags * col + c] *= scale;
    }
    for (int r = 0; r < kSyncLags; r++) {
      if (r == col) continue;
      double factor = matrix[kSyncLags * r + col];
      if (factor == 0.0) continue;
      for (int c = 0; c < kSyncLags; c++) {
        matrix[kSyncLags * r + c] -= factor * matrix[kSyncLags * col + c];
        inverse[kSyncLags * r + c] -= factor * inverse[kSyncLags * col + c];
      }
    }
  }
  return true;
}

}  // namespace

// the draw with the lowest noise gain (trace of the inverse) of a few, as short words can be ill-conditioned
SyncWord draw_sync_word(Env &env, int length, Rng &rng) {
  SyncWord best;
  double best_gain = 0.0;
  for (int d = 0; d < kWordDraws; d++) {
    SyncWord word;
    word.chips = random_chips(length, rng);
    if (!invert_lags(sync_autocorrelation(word.chips), word.inverse)) continue;
    double gain = 0.0;
    for (int i = 0; i < kSyncLags; i++) gain += word.inverse[kSyncLags * i + i];
    if (best.chips.empty() || gain < best_gain) {
      best = word;
      best_gain = gain;
    }
  }
  env.check(!best.chips.empty(), "no invertible sync word of " + std::to_string(length) + " chips");
  if (best.chips.empty()) return best;
  check_inverse(env, best);
  return best;
}

bool arm_ring_poison(Env &env, int port, int count, int delay) {
  std::string path = std::string(env.top->name()) + ".ok_ofdm_rx.u_frontend.u_tb_ring_poison";
  svScope scope = svGetScopeFromName(path.c_str());
  env.check(scope != nullptr, "no scope " + path + " for the ring overrun");
  if (!scope) return false;
  svSetScope(scope);
  tb_poison_read(port, count, delay);
  return true;
}

// refresh jobs into the FFT: every found channel word but a burst's first, counted over found words,
// and only when the word's slot m + J is a data symbol, since the framer drops the CIR set otherwise
void check_refresh_jobs(Env &env, const std::vector<BurstMode> &modes, const std::vector<RxConfig> &configs) {
  for (size_t b = 0; b < modes.size(); b++) {
    std::vector<int> expected;
    int found = 0;
    int period = std::max(1, configs[b].sync_refresh);
    int delay = refresh_offset(modes[b]);
    for (int w = 0; w < modes[b].sync_words(); w++) {
      if (configs[b].sync_quality >= 0xFF00 || w == modes[b].sync_blank_word) continue;
      found++;
      int slot = (w + 1) * modes[b].sync_period - 1 + delay;
      if ((found - 1) % period == 0 && found > 1 && slot <= modes[b].nsym - 1) expected.push_back(w);
    }
    std::vector<int> seen;
    for (const auto &event : env.sync_events) {
      if (event.kind == 4 && event.burst_id == static_cast<int>(b & 0xFF)) seen.push_back(event.word);
    }
    std::string text = "burst " + std::to_string(b) + " refresh jobs for words";
    for (int w : seen) text += " " + std::to_string(w);
    text += ", expected";
    for (int w : expected) text += " " + std::to_string(w);
    env.check(seen == expected, text);
    std::printf("burst %zu: %zu refresh jobs\n", b, seen.size());
  }
}

}  // namespace tb
