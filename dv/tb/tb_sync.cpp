#include "tb_sync.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <string>
#include <vector>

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

// the channel estimator chapter's recommended w and c for a word length and chip level, the chip
// amplitude given against the RMS amplitude of the data
void recommended(int length, double amplitude, int &weight, int &change) {
  bool above = amplitude > 1.5;
  if (length < 127) {
    weight = 5;
    change = above ? 2 : 1;
  } else if (length < 255) {
    weight = 4;
    change = above ? 3 : 2;
  } else {
    weight = 3;
    change = above ? 3 : 2;
  }
}

// a run names w and c only when it is about them, and takes the recommendation otherwise
SyncSetup read_setup(Env &env, const std::string &suffix) {
  SyncSetup setup;
  setup.length = static_cast<int>(env.plusarg("sync_len" + suffix, 255));
  setup.period = static_cast<int>(env.plusarg("sync_period" + suffix, 1));
  setup.refresh = static_cast<int>(env.plusarg("refresh" + suffix, 1));
  setup.quality = static_cast<uint32_t>(env.plusarg("quality" + suffix, 0x0400));
  setup.amplitude = env.plusarg_double("chip_amp" + suffix, 2.0);
  recommended(setup.length, setup.amplitude, setup.weight, setup.change);
  setup.weight = static_cast<int>(env.plusarg("weight" + suffix, setup.weight));
  setup.change = static_cast<int>(env.plusarg("change" + suffix, setup.change));
  return setup;
}

void apply_setup(Env &env, const std::map<int, SyncWord> &words, const SyncSetup &setup, BurstMode &mode,
                 RxConfig &rx) {
  mode.sync_chips.clear();
  mode.sync_period = setup.period;
  mode.chip_amplitude = setup.amplitude;
  rx.sync_refresh = setup.refresh;
  rx.avg_weight = setup.weight;
  rx.sync_quality = setup.quality;
  rx.sync_change_shift = setup.change;
  rx.sync_matrix.clear();
  if (setup.length == 0) return;
  auto found = words.find(setup.length);
  env.check(found != words.end(), "no sync word of " + std::to_string(setup.length) + " chips in sync_words.txt");
  if (found == words.end()) return;
  check_inverse(env, found->second);
  mode.sync_chips = found->second.chips;
  rx.sync_matrix = sync_matrix(found->second, mode);
}

// first sample of data symbol m within its burst, the words before it included
long symbol_start(const BurstMode &mode, int m) {
  long words = mode.sync_period > 0 && !mode.sync_chips.empty() ? m / mode.sync_period : 0;
  return static_cast<long>(mode.sts_repeats) * mode.repeat + mode.guard + 2L * mode.n() +
         static_cast<long>(m) * (mode.n() + mode.guard) + words * static_cast<long>(mode.sync_chips.size());
}

int found_words(const BurstMode &mode, const RxConfig &rx) {
  if (rx.sync_quality >= 0xFF00) return 0;
  bool blank = mode.sync_blank_word >= 0 && mode.sync_blank_word < mode.sync_words();
  return mode.sync_words() - (blank ? 1 : 0);
}

// a word's measured shift under two samples is taken as no timing information
int applied_shift(int shift) { return shift >= 2 || shift <= -2 ? shift : 0; }

// sync counters against the words sent, and the per-burst fields of the last burst
void check_sync_counts(Env &env, const std::vector<BurstMode> &modes, const std::vector<RxConfig> &configs,
                       int bursts_counted) {
  uint32_t found = 0;
  uint32_t missed = 0;
  for (int b = 0; b < bursts_counted; b++) {
    found += found_words(modes[b], configs[b]);
    missed += modes[b].sync_words() - found_words(modes[b], configs[b]);
  }
  uint32_t found_count = env.apb.read(OK_RX_SYNC_FOUND_COUNT);
  uint32_t missed_count = env.apb.read(OK_RX_SYNC_MISSED_COUNT);
  char text[200];
#ifdef TB_MODEL
  uint32_t model_found = env.model->apb_read(OK_RX_SYNC_FOUND_COUNT);
  uint32_t model_missed = env.model->apb_read(OK_RX_SYNC_MISSED_COUNT);
  std::snprintf(text, sizeof(text), "SYNC_FOUND_COUNT %u SYNC_MISSED_COUNT %u, reference model %u and %u", found_count,
                missed_count, model_found, model_missed);
  env.check(found_count == model_found && missed_count == model_missed, text);
#endif
  std::snprintf(text, sizeof(text), "SYNC_FOUND_COUNT %u SYNC_MISSED_COUNT %u, words sent %u found and %u missed",
                found_count, missed_count, found, missed);
  env.check(found_count == found && missed_count == missed, text);

  const BurstMode &last = modes[bursts_counted - 1];
  uint32_t last_found = found_words(last, configs[bursts_counted - 1]);
  uint32_t last_missed = last.sync_words() - last_found;
  uint32_t burst_sync = env.apb.read(OK_RX_BURST_SYNC);
  std::snprintf(text, sizeof(text), "BURST_SYNC 0x%08x, last burst sent %u found and %u missed", burst_sync, last_found,
                last_missed);
  env.check(field(burst_sync, OK_RX_BURST_SYNC_FOUND_MASK, OK_RX_BURST_SYNC_FOUND_SHIFT) == last_found &&
                field(burst_sync, OK_RX_BURST_SYNC_MISSED_MASK, OK_RX_BURST_SYNC_MISSED_SHIFT) == last_missed,
            text);
  if (last.sync_words() == 0) return;
  // words arrive where the plan puts them, so a found word shifts by nothing unless it was moved
  uint32_t sync_last = env.apb.read(OK_RX_SYNC_LAST);
  bool last_word_found = last_found && last.sync_blank_word != last.sync_words() - 1;
  uint32_t expected = last_word_found ? OK_RX_SYNC_LAST_FOUND_MASK : 0;
  if (last_word_found && last.sync_jump_word == last.sync_words() - 1) {
    expected |= static_cast<uint32_t>(applied_shift(last.sync_jump)) & OK_RX_SYNC_LAST_SHIFT_MASK;
  }
  // a fractional delay leaves the word's shift to its first-path rule, so only the model knows it
  uint32_t compared = last.sync_delay_word >= 0 ? ~OK_RX_SYNC_LAST_SHIFT_MASK : ~0u;
  std::snprintf(text, sizeof(text), "SYNC_LAST 0x%08x, expected 0x%08x", sync_last, expected);
  env.check((sync_last & compared) == (expected & compared), text);
  bool raised = env.apb.read(OK_RX_IRQ_STATUS) & OK_RX_IRQ_SYNC_MISSED;
  env.check(raised == (missed != 0), missed ? "SYNC_MISSED not raised" : "SYNC_MISSED raised with every word found");
}

// a refresh job runs after data job m + J - 1, which starts only once its window is complete, and
// ahead of data job m + J in the FFT, so before the first equalized subcarrier of symbol m + J
void check_refresh_slots(Env &env, const Bench &bench, const std::vector<BurstMode> &modes,
                         const std::vector<RxConfig> &configs) {
  // windows can sit a few samples off the layout after a jump or a fractional delay
  constexpr long kMargin = 4;
  const auto &strobes = env.source.strobe_cycle;
  int checked = 0;
  for (const auto &event : env.sync_events) {
    if (event.kind != 4) continue;
    size_t b = 0;
    while (b < modes.size() && static_cast<int>(b & 0xFF) != event.burst_id) b++;
    if (b >= modes.size() || b >= bench.bursts.size()) continue;
    const BurstMode &mode = modes[b];
    int slot = (event.word + 1) * mode.sync_period - 1 + refresh_offset(mode);
    std::string name = "burst " + std::to_string(b) + " word " + std::to_string(event.word) + " refresh job (slot " +
                       std::to_string(slot) + ")";
    const Burst &burst = bench.bursts[b].burst;
    if (slot < 1 || slot >= static_cast<int>(burst.symbol_end.size())) {
      env.check(false, name + " for a slot past the last data symbol");
      continue;
    }
    long window_end = static_cast<long>(bench.bursts[b].start) + burst.symbol_end[slot - 1] - configs[b].backoff - kMargin;
    if (window_end >= 0 && static_cast<size_t>(window_end) < strobes.size()) {
      env.check(event.cycle > strobes[window_end], name + " at cycle " + std::to_string(event.cycle) +
                                                       ", before the window of symbol " + std::to_string(slot - 1) +
                                                       " was complete");
    }
    uint64_t slot_out = 0;
    for (const auto &beat : env.symbol_beats) {
      if (beat.burst_id == event.burst_id && beat.symbol == slot) {
        slot_out = beat.cycle;
        break;
      }
    }
    if (slot_out) {
      env.check(event.cycle < slot_out, name + " at cycle " + std::to_string(event.cycle) +
                                            ", after symbol " + std::to_string(slot) + " left at " +
                                            std::to_string(slot_out));
    }
    checked++;
  }
  std::printf("refresh jobs checked against their slots: %d\n", checked);
}

// equalized subcarriers of generated burst g, symbols first to nsym - 1, against the sent points
void add_evm(Env &env, const Bench &bench, int g, int first, Evm &evm) {
  const std::vector<SymbolBeat> &beats = env.has_plusarg("model_evm") ? env.model_symbol_beats : env.symbol_beats;
  int burst_id = -1;
  for (const auto &result : env.scoreboard.results) {
    if (result.matched == g) burst_id = result.burst_id;
  }
  if (burst_id < 0) return;
  const Burst &burst = bench.bursts[g].burst;
  std::map<int, int> entries;
  for (const auto &beat : beats) {
    if (beat.burst_id != burst_id || beat.symbol < first || beat.symbol >= burst.mode.nsym) continue;
    int entry = entries[beat.symbol]++;
    if (entry >= static_cast<int>(burst.points[beat.symbol].size())) continue;
    cd sent = burst.points[beat.symbol][entry];
    cd got(beat.re / 4096.0, beat.im / 4096.0);
    evm.error += std::norm(got - sent);
    evm.power += std::norm(sent);
    evm.count++;
  }
}

}  // namespace tb
