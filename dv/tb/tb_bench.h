#pragma once

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "../../sw/ok_ofdm_rx_regs.h"
#include "tb_env.h"

namespace tb {

inline uint32_t field(uint32_t value, uint32_t mask, uint32_t shift) { return (value & mask) >> shift; }

struct Traffic {
  std::vector<BurstMode> modes;  // one per burst
  std::vector<int> gaps;         // samples of noise before each burst
  int lead = 400;
  int tail = 3000;
};

class Bench {
 public:
  Bench(Env &env) : env(env), rng(env.test + ".traffic", env.seed) {
    spec.cfo = env.plusarg_double("cfo", 0.0);
    spec.sco_ppm = env.plusarg_double("sco", 0.0);
    rx.backoff = static_cast<int>(env.plusarg("backoff", 0));
    // about [1 2 3 2 1] / 9, with c0 + 2 (c1 + c2 + c3) = 256
    rx.smooth = env.has_plusarg("smooth");
    rx.smooth_coef = static_cast<uint32_t>(env.plusarg("smooth_coef", 0x001D3856));
  }

  BurstMode base_mode() {
    BurstMode mode;
    mode.layout = default_layout(static_cast<int>(env.plusarg("log2n", 6)), rng);
    mode.constellation = static_cast<int>(env.plusarg("const", 4));
    mode.guard = static_cast<int>(env.plusarg("guard", 16));
    mode.repeat = static_cast<int>(env.plusarg("repeat", 16));
    mode.nsym = static_cast<int>(env.plusarg("nsym", 8));
    mode.sts_repeats = static_cast<int>(env.plusarg("sts", 10));
    mode.two_ant = env.plusarg("antennas", 2) == 2;
    if (env.has_plusarg("no_pilots")) {
      mode.layout.pilot_bins.clear();
      mode.layout.pilot_negative.clear();
    }
    return mode;
  }

  void build(const Traffic &traffic) {
    size_t length = traffic.lead;
    for (size_t b = 0; b < traffic.modes.size(); b++) {
      length += traffic.gaps[b];
      BurstMode mode = traffic.modes[b];
      length += mode.sts_repeats * mode.repeat + mode.guard + 2 * mode.n() + mode.nsym * (mode.n() + mode.guard) +
                mode.sync_words() * mode.sync_chips.size() + std::max(0, mode.sync_jump);
    }
    length += traffic.tail;
    stream = std::make_unique<Stream>(length, spec);
    sts_by_repeat.clear();
    size_t position = traffic.lead;
    for (size_t b = 0; b < traffic.modes.size(); b++) {
      position += traffic.gaps[b];
      const BurstMode &mode = traffic.modes[b];
      if (!sts_by_repeat.count(mode.repeat)) sts_by_repeat[mode.repeat] = sts_pattern(mode.repeat, rng);
      PlacedBurst placed;
      placed.start = position;
      placed.burst = make_burst(mode, sts_by_repeat[mode.repeat], rng);
      if (!fixed_cfos.empty()) {
        cfos.push_back(fixed_cfos[b % fixed_cfos.size()]);
        stream->add_burst(placed.burst, position, rng, cfos.back());
      } else if (cfo_limit > 0.0) {
        cfos.push_back((2.0 * rng.uniform() - 1.0) * cfo_limit);
        stream->add_burst(placed.burst, position, rng, cfos.back());
      } else {
        stream->add_burst(placed.burst, position, rng);
      }
      position += placed.burst.tx.size();
      bursts.push_back(std::move(placed));
    }
    stream->add_noise(rng);
    env.scoreboard.generated = &bursts;
    env.scoreboard.backoff = rx.backoff;
    env.scoreboard.sco_ppm = spec.sco_ppm;
  }

  // reset, program bank 0 and start the samples
  void start(const BurstMode &mode) {
    env.hard_reset(8);
    uint32_t id = env.apb.read(OK_RX_ID);
    env.check(id == OK_RX_ID_RESET, "ID after reset");
    env.program_globals(rx);
    env.program_bank(0, mode, rx);
    env.commit(0);
    env.check(env.wait_bank_state(0, OK_RX_BANK_STATE_ACTIVE, 2000), "bank 0 never became ACTIVE");
    env.source.two_ant = mode.two_ant;
    env.source.attach(stream.get());
    std::printf("samples start at cycle %llu, bursts at", static_cast<unsigned long long>(env.cycle));
    for (size_t b = 0; b < bursts.size() && b < 12; b++) std::printf(" %zu", bursts[b].start);
    std::printf("\n");
  }

  void drain(uint64_t cycles) {
    while (!env.source.done()) env.tick();
    env.run(cycles);
    env.compare_status_with_model();
  }

  uint32_t read(uint32_t addr) { return env.apb.read(addr); }

  // every sent burst complete, in order, with few bit errors
  void check_all_received(double ber_limit, bool check_counters = true) {
    auto &results = env.scoreboard.results;
    size_t complete = 0;
    long bits = 0, wrong = 0;
    for (const auto &result : results) {
      if (result.matched >= 0 && result.last_seen &&
          result.symbols == bursts[result.matched].burst.mode.nsym) {
        complete++;
      }
      bits += result.bits;
      wrong += result.bit_errors;
    }
    env.check(complete == bursts.size(),
              "bursts received complete: " + std::to_string(complete) + " of " + std::to_string(bursts.size()));
    if (complete != bursts.size()) report();
    double ber = bits ? static_cast<double>(wrong) / bits : 1.0;
    char text[96];
    std::snprintf(text, sizeof(text), "ber %.3g over %ld bits", ber, bits);
    std::printf("%s\n", text);
    env.check(ber <= ber_limit, std::string("hard-decision ") + text);
    for (size_t i = 1; i < results.size(); i++) {
      if (results[i].matched >= 0 && results[i - 1].matched >= 0) {
        env.check(results[i].matched > results[i - 1].matched, "bursts left out of order");
      }
    }
    if (!check_counters) return;
    uint32_t detect = read(OK_RX_DETECT_COUNT);
    uint32_t done = read(OK_RX_DONE_COUNT);
    env.check(done == complete, "DONE_COUNT " + std::to_string(done) + ", stream completed " + std::to_string(complete));
    env.check(read(OK_RX_ABORT_COUNT) == 0, "ABORT_COUNT not zero");
    if (detect == bursts.size()) {
      for (size_t i = 0; i < results.size(); i++) {
        env.check(results[i].burst_id == static_cast<int>(i & 0xFF), "burst id of burst " + std::to_string(i));
      }
    }
  }

  void report() {
    for (const auto &result : env.scoreboard.results) {
      std::printf("  burst id %d matched %d symbols %d last %d constellation %d bit errors %ld of %ld\n",
                  result.burst_id, result.matched, result.symbols, result.last_seen, result.constellation,
                  result.bit_errors, result.bits);
    }
    std::printf("  DETECT_COUNT %u REJECT_COUNT %u DONE_COUNT %u ABORT_COUNT %u LAST_BURST 0x%08x\n",
                read(OK_RX_DETECT_COUNT), read(OK_RX_REJECT_COUNT), read(OK_RX_DONE_COUNT), read(OK_RX_ABORT_COUNT),
                read(OK_RX_LAST_BURST));
  }

  void check_last_burst(int burst_id, uint32_t end_kind, int symbols, int bank) {
    uint32_t last = read(OK_RX_LAST_BURST);
    char text[160];
    std::snprintf(text, sizeof(text), "LAST_BURST 0x%08x, expected id %d kind %u symbols %d bank %d", last, burst_id,
                  end_kind, symbols, bank);
    env.check(field(last, OK_RX_LAST_BURST_BURST_ID_MASK, OK_RX_LAST_BURST_BURST_ID_SHIFT) ==
                      static_cast<uint32_t>(burst_id) &&
                  field(last, OK_RX_LAST_BURST_END_KIND_MASK, OK_RX_LAST_BURST_END_KIND_SHIFT) == end_kind &&
                  field(last, OK_RX_LAST_BURST_SYMBOLS_MASK, OK_RX_LAST_BURST_SYMBOLS_SHIFT) ==
                      static_cast<uint32_t>(symbols) &&
                  field(last, OK_RX_LAST_BURST_BANK_MASK, OK_RX_LAST_BURST_BANK_SHIFT) == static_cast<uint32_t>(bank),
              text);
  }

  // S1 is the first sample of LTS copy 1, counted from the first sample accepted after the last reset
  void check_first_path(size_t burst, size_t reset_position, int tolerance) {
    uint32_t first_path = read(OK_RX_FIRST_PATH);
    long expected = static_cast<long>(bursts[burst].start + bursts[burst].burst.lts_start - reset_position);
    long delta = static_cast<int32_t>(first_path - static_cast<uint32_t>(expected));
    long model_value = -1;
#ifdef TB_MODEL
    if (env.model) model_value = env.model->apb_read(OK_RX_FIRST_PATH);
#endif
    char text[160];
    std::snprintf(text, sizeof(text), "FIRST_PATH %u, expected %ld (+%d), reference model %ld", first_path, expected,
                  tolerance, model_value);
    env.check(delta >= 0 && delta <= tolerance, text);
  }

  Env &env;
  Rng rng;
  RxConfig rx;
  ChannelSpec spec;
  std::vector<PlacedBurst> bursts;
  std::unique_ptr<Stream> stream;
  std::map<int, std::vector<cd>> sts_by_repeat;
  double cfo_limit = 0.0;  // per-burst offsets drawn from +-cfo_limit subcarriers when set
  std::vector<double> fixed_cfos;  // per-burst offsets in subcarriers, in turn, when set
  std::vector<double> cfos;
};

// first path by the rule of the fine timing chapter, on a double-precision correlation of the received samples
// with the sign reference, candidates counted from the first sample of LTS copy 1
inline int rule_first_path(const Bench &bench, const PlacedBurst &placed, int first, int last, double *margin) {
  const BurstMode &mode = placed.burst.mode;
  std::vector<cd> lts = lts_time(mode.layout);
  std::vector<cd> reference(64);
  for (int k = 0; k < 64; k++) {
    const cd &v = lts[k % lts.size()];
    reference[k] = cd(v.real() < 0 ? -1.0 : 1.0, v.imag() < 0 ? -1.0 : 1.0);
  }
  std::vector<double> magnitude;
  for (int t = first; t <= last; t++) {
    double sum = 0.0;
    for (int a = 0; a < (mode.two_ant ? 2 : 1); a++) {
      cd acc;
      size_t base = placed.start + placed.burst.lts_start + t;
      for (int k = 0; k < 64; k++) acc += bench.stream->at(a, base + k) * std::conj(reference[k]);
      sum += std::norm(acc);
    }
    magnitude.push_back(sum);
  }
  int peak = 0;
  for (int i = 1; i < static_cast<int>(magnitude.size()); i++) {
    if (magnitude[i] > magnitude[peak]) peak = i;
  }
  double ratio = bench.rx.first_path_ratio_u8 / 256.0;
  int found = peak;
  for (int i = std::max(0, peak - bench.rx.first_path_span); i < peak; i++) {
    if (magnitude[i] >= ratio * magnitude[peak]) {
      found = i;
      break;
    }
  }
  // distance of the closest candidate in the span from the threshold, as a share of the peak
  *margin = 1.0;
  for (int i = std::max(0, peak - bench.rx.first_path_span); i < peak; i++) {
    *margin = std::min(*margin, std::fabs(magnitude[i] / magnitude[peak] - ratio));
  }
  return found + first;
}

inline Traffic repeat_traffic(const BurstMode &mode, int count, int gap_min, int gap_max, Rng &rng) {
  Traffic traffic;
  for (int i = 0; i < count; i++) {
    traffic.modes.push_back(mode);
    traffic.gaps.push_back(i == 0 ? 0 : gap_min + rng.below(gap_max - gap_min + 1));
  }
  return traffic;
}

// coarse bound for faded subcarriers at high SNR, a wrong map or order gives about 0.5
inline double ber_limit_for(int constellation) { return constellation >= 4 ? 5e-2 : constellation == 3 ? 1e-2 : 2e-3; }

// status registers against the model at a quiet point, and GAIN against the port
void compare_burst_status(Env &env, const std::string &label);
bool wait_for(Env &env, const std::function<bool()> &done, uint64_t cycles);
// waits until burst index has left the stream or the input has passed its end by gap samples
bool wait_until_left(Env &env, const Bench &bench, int index, size_t gap);

// the float model's detection and reception of every sent burst on samples.i16, against the bursts the RTL kept
void check_float_kept(Env &env, const Bench &bench);

// tests kept in their own files, added to the dispatcher by name
void add_range_tests(std::map<std::string, std::function<int(Env &)>> &tests);
void add_regs_tests(std::map<std::string, std::function<int(Env &)>> &tests);
void add_sync_tests(std::map<std::string, std::function<int(Env &)>> &tests);

// pilot loop enables and gain shifts, from +loops, +freq_loop, +time_loop and the shift plusargs
struct LoopSettings {
  bool freq = false;
  bool time = false;
  int freq_kp = 3;
  int freq_ki = 8;
  int time_kp = 3;
  int time_ki = 8;
};
LoopSettings loop_settings(Env &env);
void program_loops(Env &env, int bank, const BurstMode &mode, const LoopSettings &loops);

// tests that register themselves, linked only into the folders that list their file
inline std::map<std::string, std::function<int(Env &)>> &extra_tests() {
  static std::map<std::string, std::function<int(Env &)>> tests;
  return tests;
}

}  // namespace tb
