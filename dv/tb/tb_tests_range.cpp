#include <algorithm>
#include <cmath>
#include <cstdio>
#include <functional>
#include <map>
#include <sstream>
#include <string>
#include <vector>

#include "tb_bench.h"

namespace tb {

namespace {

std::vector<int> int_list(Env &env, const std::string &name, const std::vector<int> &fallback) {
  std::string text = env.plusarg_string(name, "");
  if (text.empty()) return fallback;
  std::vector<int> values;
  std::stringstream stream(text);
  std::string item;
  while (std::getline(stream, item, ',')) {
    if (!item.empty()) values.push_back(std::stoi(item, nullptr, 0));
  }
  return values.empty() ? fallback : values;
}

// de Bruijn order of k symbols taken two at a time, so every ordered pair follows once
std::vector<int> every_pair(int k) {
  std::vector<int> sequence;
  std::vector<int> a(2 * k + 2, 0);
  std::function<void(int, int)> step = [&](int t, int p) {
    if (t > 2) {
      if (2 % p == 0) {
        for (int j = 1; j <= p; j++) sequence.push_back(a[j]);
      }
      return;
    }
    a[t] = a[t - p];
    step(t + 1, p);
    for (int j = a[t - p] + 1; j < k; j++) {
      a[t] = j;
      step(t + 1, t);
    }
  };
  step(1, 1);
  sequence.push_back(sequence.front());
  return sequence;
}

// settings drawn for each burst, G given as a divisor of N (0 for no guard)
struct ModeChoices {
  std::vector<int> log2n{6};
  std::vector<int> guard_divisor{4};
  std::vector<int> repeat{16};
  std::vector<int> antennas{2};
  std::vector<int> constellation{4};
  bool cycle = false;
  bool lts_full = false;
  int nsym = 6;
  int sts_repeats = 10;
  std::vector<int> pair_order;

  explicit ModeChoices(Env &env) {
    log2n = int_list(env, "log2n", log2n);
    guard_divisor = int_list(env, "gdiv", guard_divisor);
    repeat = int_list(env, "repeat", repeat);
    antennas = int_list(env, "antennas", antennas);
    constellation = int_list(env, "const", constellation);
    cycle = env.has_plusarg("cycle");
    lts_full = env.has_plusarg("lts_full");
    nsym = static_cast<int>(env.plusarg("nsym", nsym));
    sts_repeats = static_cast<int>(env.plusarg("sts", sts_repeats));
    if (env.has_plusarg("pairs")) pair_order = every_pair(static_cast<int>(log2n.size()));
  }

  template <typename T>
  static T pick(const std::vector<T> &list, Rng &rng) {
    return list[rng.below(static_cast<int>(list.size()))];
  }

  BurstMode draw(Rng &rng, int index) const {
    BurstMode mode;
    int size_log2 = !pair_order.empty() ? log2n[pair_order[index % pair_order.size()]]
                    : cycle             ? log2n[index % log2n.size()]
                                        : pick(log2n, rng);
    mode.layout = default_layout(size_log2, rng);
    if (lts_full) fill_lts(mode.layout, rng);
    int n = mode.n();
    int divisor = cycle ? guard_divisor[index % guard_divisor.size()] : pick(guard_divisor, rng);
    mode.guard = divisor == 0 ? 0 : n / divisor;
    std::vector<int> allowed;
    for (int d : repeat) {
      if (d + mode.guard < n) allowed.push_back(d);
    }
    if (allowed.empty()) allowed.push_back(16);
    mode.repeat = cycle ? allowed[index % allowed.size()] : pick(allowed, rng);
    mode.two_ant = (cycle ? antennas[index % antennas.size()] : pick(antennas, rng)) == 2;
    mode.constellation = cycle ? constellation[index % constellation.size()] : pick(constellation, rng);
    mode.nsym = nsym;
    mode.sts_repeats = sts_repeats;
    return mode;
  }
};

// the plateau lasts about the whole short training, so the fall timeout follows it
RxConfig rx_for(const RxConfig &rx, const BurstMode &mode) {
  RxConfig config = rx;
  config.timeout = std::max(rx.timeout, (mode.sts_repeats + 4) * mode.repeat);
  return config;
}

int burst_length(const BurstMode &mode) {
  return mode.sts_repeats * mode.repeat + mode.guard + 2 * mode.n() + mode.nsym * (mode.n() + mode.guard);
}

// cycles to stage one bank: registers take two cycles, table entries up to five
long staging_cycles(const BurstMode &mode) {
  const Layout &layout = mode.layout;
  return 2 * 40 + 5 * static_cast<long>(mode.n() + layout.data_bins.size() + layout.pilot_bins.size()) + 400;
}

// first paths that the rule can give on a float64 correlation, allowing for the rounding of M(c): the derotator
// scales a sample by 8 and each part of C is floored after a shift by 256, so M(c) moves by less than the sum of
// 2 |y| + 1 over its parts y = Re C / 32 and Im C / 32; a candidate whose ratio to the peak can fall on either
// side of the first-path ratio within that bound may be taken or passed over, and a peak may be any candidate
// that can match it
struct RuleSpread {
  std::vector<int> allowed;
  double closest = 1.0;   // nearest candidate's distance from the ratio, as a share of the peak
  double rounding = 0.0;  // bound of the ratio's rounding at that candidate
};

RuleSpread rule_first_paths(const Bench &bench, const PlacedBurst &placed, int first, int last) {
  const BurstMode &mode = placed.burst.mode;
  std::vector<cd> lts = lts_time(mode.layout);
  std::vector<cd> reference(64);
  for (int k = 0; k < 64; k++) {
    const cd &v = lts[k % lts.size()];
    reference[k] = cd(v.real() < 0 ? -1.0 : 1.0, v.imag() < 0 ? -1.0 : 1.0);
  }
  std::vector<double> magnitude;
  std::vector<double> spread;
  for (int t = first; t <= last; t++) {
    double sum = 0.0;
    double bound = 0.0;
    for (int a = 0; a < (mode.two_ant ? 2 : 1); a++) {
      cd acc;
      size_t base = placed.start + placed.burst.lts_start + t;
      for (int k = 0; k < 64; k++) acc += bench.stream->at(a, base + k) * std::conj(reference[k]);
      cd scaled = acc / 32.0;
      sum += std::norm(scaled);
      bound += 2.0 * (std::fabs(scaled.real()) + std::fabs(scaled.imag())) + 2.0;
    }
    magnitude.push_back(sum);
    spread.push_back(bound);
  }

  int count = static_cast<int>(magnitude.size());
  int peak = 0;
  for (int i = 1; i < count; i++) {
    if (magnitude[i] > magnitude[peak]) peak = i;
  }
  double ratio = bench.rx.first_path_ratio_u8 / 256.0;
  RuleSpread result;
  std::vector<bool> allowed(count, false);
  for (int q = 0; q < count; q++) {
    if (magnitude[q] + spread[q] < magnitude[peak] - spread[peak]) continue;
    double top_low = magnitude[q] - spread[q];
    double top_high = magnitude[q] + spread[q];
    for (int i = std::max(0, q - bench.rx.first_path_span); i <= q; i++) {
      double low = (magnitude[i] - spread[i]) / top_high;
      double high = (magnitude[i] + spread[i]) / std::max(top_low, 1e-9);
      if (i == q || low >= ratio) {
        allowed[i] = true;
        break;
      }
      if (high >= ratio) allowed[i] = true;
      if (q == peak) {
        double distance = std::fabs(magnitude[i] / magnitude[peak] - ratio);
        if (distance < result.closest) {
          result.closest = distance;
          result.rounding = std::max(high - magnitude[i] / magnitude[peak], magnitude[i] / magnitude[peak] - low);
        }
      }
    }
  }
  for (int i = 0; i < count; i++) {
    if (allowed[i]) result.allowed.push_back(i + first);
  }
  return result;
}

// modes drawn per burst on a fixed seed, each staged on the free bank while the burst before it runs
int test_range(Env &env) {
  Bench bench(env);
  bench.spec.snr_db = env.plusarg_double("snr", 35.0);
  bench.spec.taps = static_cast<int>(env.plusarg("taps", 4));
  env.source.period = static_cast<int>(env.plusarg("period", 4));
  env.source.jitter = static_cast<int>(env.plusarg("jitter", 0));
  if (env.has_plusarg("ready")) env.sink.set_policy(Backpressure::kRandom, env.plusarg_double("ready", 0.5));
  ModeChoices choices(env);
  int count = static_cast<int>(env.plusarg("bursts", 6));
  int gap_min = static_cast<int>(env.plusarg("gap_min", 300));
  int gap_max = static_cast<int>(env.plusarg("gap_max", 600));
  bool strict_gaps = env.has_plusarg("strict_gaps");

  Traffic traffic;
  int widened = 0;
  for (int b = 0; b < count; b++) {
    BurstMode mode = choices.draw(bench.rng, b);
    int gap = b == 0 ? 0 : gap_min + bench.rng.below(gap_max - gap_min + 1);
    if (b > 0 && !strict_gaps) {
      // room for the last symbols of the burst before to leave, so its status can be read in the gap
      const BurstMode &before = traffic.modes[b - 1];
      gap = std::max(gap, 2 * (before.n() + before.guard) + 300);
    }
    if (b > 0) {
      // staging starts at the LTS of the burst before and may wait for the bank of the one before that
      const BurstMode &before = traffic.modes[b - 1];
      long need = staging_cycles(mode) / env.source.period;
      if (b > 1) need += 2 * (traffic.modes[b - 2].n() + traffic.modes[b - 2].guard) + 64;
      need -= burst_length(before) - before.sts_repeats * before.repeat;
      if (need > gap) {
        gap = static_cast<int>(need);
        widened++;
      }
    }
    traffic.modes.push_back(mode);
    traffic.gaps.push_back(gap);
  }
  traffic.tail = 4 * (traffic.modes.back().n() + traffic.modes.back().guard) + 2000;
  bench.build(traffic);

  // At 1.25 MSps the samples alone outlast the default watchdog, so it is raised to the run's own length: every
  // sample at the widest spacing, bank 0 staged before the first one and the drain, with an eighth more as margin.
  // The later stagings overlap the samples.
  uint64_t spacing = static_cast<uint64_t>(env.source.period + env.source.jitter);
  uint64_t need = bench.stream->size() * spacing + static_cast<uint64_t>(staging_cycles(traffic.modes[0])) + 8000;
  need += need / 8;
  env.watchdog = std::max(env.watchdog, env.cycle + need);
  std::printf("modes:");
  for (int b = 0; b < count; b++) {
    const BurstMode &mode = traffic.modes[b];
    std::printf(" [N %d G %d D %d ant %d const %d lts %d gap %d]", mode.n(), mode.guard, mode.repeat,
                mode.two_ant ? 2 : 1, mode.constellation, mode.layout.lts_used(), traffic.gaps[b]);
  }
  std::printf("\n");
  env.check(!strict_gaps || widened == 0, "gaps widened for staging in a run that fixes them: " + std::to_string(widened));

  RxConfig base = bench.rx;
  bench.rx = rx_for(base, traffic.modes[0]);
  bench.start(traffic.modes[0]);
  bench.rx = base;
  auto &results = env.scoreboard.results;
  int status_checked = 0;
  for (int b = 1; b <= count; b++) {
    const PlacedBurst &before = bench.bursts[b - 1];
    size_t detect_by = before.start + before.burst.lts_start + 2 * before.burst.mode.n();
    bool detected = wait_for(
        env,
        [&] { return static_cast<int>(env.freeze_rises.size()) >= b || env.source.position() > detect_by; },
        UINT64_MAX / 2);
    detected = detected && static_cast<int>(env.freeze_rises.size()) >= b;
    env.check(detected, "burst " + std::to_string(b - 1) + " not detected");
    if (!detected) break;

    if (b < count) {
      int bank = b % 2;
      bool free = env.wait_bank_state(bank, OK_RX_BANK_STATE_FREE, 4000000);
      env.check(free, "bank " + std::to_string(bank) + " never became FREE for burst " + std::to_string(b));
      if (!free) break;
      env.program_bank(bank, traffic.modes[b], rx_for(bench.rx, traffic.modes[b]));
      env.commit(bank);
      env.check(env.source.position() < bench.bursts[b].start,
                "staging of burst " + std::to_string(b) + " ended at sample " +
                    std::to_string(env.source.position()) + ", after the burst started at " +
                    std::to_string(bench.bursts[b].start));
    }

    // status once the burst before has left, if the next burst has not begun
    size_t next_start = b < count ? bench.bursts[b].start : SIZE_MAX;
    bool left = wait_for(
        env,
        [&] {
          return (static_cast<int>(results.size()) >= b && results[b - 1].last_seen) ||
                 env.source.position() + 16 >= next_start || env.source.done();
        },
        UINT64_MAX / 2);
    if (left && static_cast<int>(results.size()) >= b && results[b - 1].last_seen) {
      env.run(40);
      if (env.source.position() + 8 < next_start) {
        compare_burst_status(env, "after burst " + std::to_string(b - 1));
        // a correlation sidelobe before the earliest path can pass the ratio, so the rule decides
        const PlacedBurst &placed = bench.bursts[b - 1];
        int channel = std::min(bench.spec.taps, placed.burst.mode.guard + 1);
        RuleSpread rule = rule_first_paths(bench, placed, -bench.rx.first_path_span - 2, channel + 8);
        uint32_t first_path = bench.read(OK_RX_FIRST_PATH);
        long offset = static_cast<int32_t>(first_path - static_cast<uint32_t>(placed.start + placed.burst.lts_start));
        std::string allowed;
        for (int candidate : rule.allowed) allowed += (allowed.empty() ? "" : " or ") + std::to_string(candidate);
        char text[240];
        std::snprintf(text, sizeof(text),
                      "burst %d: FIRST_PATH %u, %ld samples after the earliest path, rule on the correlation %s "
                      "(closest candidate %.4f of the peak from the ratio, rounding of M up to %.4f)",
                      b - 1, first_path, offset, allowed.c_str(), rule.closest, rule.rounding);
        std::printf("%s\n", text);
        bool taken = std::find(rule.allowed.begin(), rule.allowed.end(), offset) != rule.allowed.end();
        env.check(taken, text);
        status_checked++;
      }
    }
  }
  bench.drain(8000);
  bench.check_all_received(0.1);
  for (size_t r = 0; r < results.size(); r++) {
    if (results[r].matched < 0) continue;
    const BurstMode &mode = bench.bursts[results[r].matched].burst.mode;
    env.check(static_cast<int>(r) == results[r].matched, "burst " + std::to_string(r) + " matched sent burst " +
                                                              std::to_string(results[r].matched));
    env.check(results[r].constellation == mode.constellation && results[r].symbols == mode.nsym &&
                  results[r].ndata == static_cast<int>(mode.layout.data_bins.size()),
              "burst " + std::to_string(r) + " left in another mode");
    // the model decides the values, so the bound only catches a wrong map or order (about 0.5)
    double ber = results[r].bits ? static_cast<double>(results[r].bit_errors) / results[r].bits : 1.0;
    env.check(ber <= 0.1,
              "burst " + std::to_string(r) + " bit error rate " + std::to_string(ber));
  }
  env.measures.push_back("range_bursts " + std::to_string(count));
  env.measures.push_back("range_status_checked_bursts " + std::to_string(status_checked));
  env.measures.push_back("range_gaps_widened " + std::to_string(widened));
  return 0;
}

// a commit staged while a long burst is in flight applies to the next burst only
int test_mode_change_size(Env &env) {
  Bench bench(env);
  bench.spec.snr_db = 35.0;
  BurstMode first;
  first.layout = default_layout(static_cast<int>(env.plusarg("log2n", 11)), bench.rng);
  first.constellation = 2;
  first.guard = first.n() / 8;
  first.repeat = 64;
  first.nsym = static_cast<int>(env.plusarg("nsym", 4));
  BurstMode second;
  second.layout = default_layout(static_cast<int>(env.plusarg("second_log2n", 8)), bench.rng);
  second.constellation = 4;
  second.guard = second.n() / 4;
  second.repeat = 16;
  second.two_ant = false;
  second.nsym = 5;

  Traffic traffic;
  traffic.modes = {first, second, second};
  traffic.gaps = {0, 600, 600};
  bench.build(traffic);
  bench.start(first);

  // stage and commit once the first data symbol is in flight
  env.run_until_position(bench.bursts[0].start + bench.bursts[0].burst.symbol_end[0]);
  env.check(env.top->gain_freeze == 1, "burst 0 not in flight before the commit");
  env.program_bank(1, second, bench.rx);
  env.commit(1);
  size_t end = bench.bursts[0].start + bench.bursts[0].burst.tx.size();
  env.check(env.source.position() + 200 < end, "commit finished after burst 0 ended");
  uint32_t status = bench.read(OK_RX_BANK_STATUS);
  env.check(field(status, OK_RX_BANK_STATUS_BANK1_STATE_MASK, OK_RX_BANK_STATUS_BANK1_STATE_SHIFT) ==
                    OK_RX_BANK_STATE_COMMITTED &&
                field(status, OK_RX_BANK_STATUS_ACTIVE_BANK_MASK, OK_RX_BANK_STATUS_ACTIVE_BANK_SHIFT) == 0,
            "BANK_STATUS during burst 0 " + std::to_string(status));

  bench.drain(10000);
  bench.check_all_received(0.05);
  auto &results = env.scoreboard.results;
  if (results.size() == 3) {
    env.check(results[0].constellation == first.constellation && results[0].symbols == first.nsym &&
                  results[0].ndata == static_cast<int>(first.layout.data_bins.size()),
              "burst 0 did not keep its own mode");
    for (int b = 1; b < 3; b++) {
      env.check(results[b].constellation == second.constellation && results[b].symbols == second.nsym &&
                    results[b].ndata == static_cast<int>(second.layout.data_bins.size()),
                "burst " + std::to_string(b) + " did not take the committed mode");
    }
  }
  bench.check_last_burst(2, OK_RX_END_KIND_DONE, second.nsym, 1);
  return 0;
}

// bursts far above full scale over a noise floor the AGC has raised, so the ADC clips while the loop settles
int test_agc_clip(Env &env) {
  Bench bench(env);
  double excess_db = env.plusarg_double("excess", 12.0);
  bench.spec.snr_db = env.plusarg_double("snr", 35.0);
  bench.spec.amplitude = 300.0 * std::pow(10.0, excess_db / 20.0);
  BurstMode mode = bench.base_mode();
  mode.sts_repeats = static_cast<int>(env.plusarg("sts", 24));
  int count = static_cast<int>(env.plusarg("bursts", 3));
  bench.build(repeat_traffic(mode, count, 1500, 2000, bench.rng));
  bench.start(mode);

  // +reset_values writes only the enable and the gain range and keeps the reset values of the other DC, AGC
  // and clip fields. Without it the loop aims the mean power at 300 LSB RMS, about 49.5 dB.
  int gain_max = static_cast<int>(env.plusarg("gain_max", 70));
  env.check(env.apb.write(OK_RX_AGC_GAIN, OK_RX_FIELD_PUT(OK_RX_AGC_GAIN_GAIN_INIT, RfAdc::kUnityIndex) |
                                             OK_RX_FIELD_PUT(OK_RX_AGC_GAIN_GAIN_MIN, 0) |
                                             OK_RX_FIELD_PUT(OK_RX_AGC_GAIN_GAIN_MAX, gain_max)),
            "AGC_GAIN write");
  if (env.has_plusarg("reset_values")) {
    env.check(env.apb.write(OK_RX_DC_CFG, OK_RX_DC_CFG_RESET), "DC_CFG write");
    env.check(env.apb.write(OK_RX_CLIP_CFG, OK_RX_CLIP_CFG_RESET), "CLIP_CFG write");
    env.check(env.apb.write(OK_RX_AGC_CFG, OK_RX_AGC_CFG_RESET | OK_RX_FIELD_PUT(OK_RX_AGC_CFG_AGC_ENABLE, 1)),
              "AGC_CFG write");
    env.check(env.apb.read(OK_RX_AGC_TARGET) == OK_RX_AGC_TARGET_RESET, "AGC_TARGET not at its reset value");
  } else {
    int target = static_cast<int>(std::lround(512.0 * 10.0 * std::log10(2.0 * 300.0 * 300.0)));
    env.check(env.apb.write(OK_RX_AGC_TARGET, OK_RX_FIELD_PUT(OK_RX_AGC_TARGET_TARGET, target)), "AGC_TARGET write");
    // loop settings, by default those of a long training
    uint32_t clip_count = static_cast<uint32_t>(env.plusarg("clip_count", 2));
    uint32_t clip_step = static_cast<uint32_t>(env.plusarg("clip_step", 8));
    uint32_t power_log2 = static_cast<uint32_t>(env.plusarg("power_log2", 4));
    uint32_t deadband = static_cast<uint32_t>(env.plusarg("deadband", 1));
    uint32_t step_max = static_cast<uint32_t>(env.plusarg("step_max", 6));
    uint32_t settle = static_cast<uint32_t>(env.plusarg("settle", 24));
    env.check(env.apb.write(OK_RX_CLIP_CFG, OK_RX_FIELD_PUT(OK_RX_CLIP_CFG_CLIP_LEVEL, 2000) |
                                               OK_RX_FIELD_PUT(OK_RX_CLIP_CFG_CLIP_COUNT, clip_count) |
                                               OK_RX_FIELD_PUT(OK_RX_CLIP_CFG_CLIP_STEP, clip_step)),
              "CLIP_CFG write");
    env.check(env.apb.write(OK_RX_AGC_CFG, OK_RX_FIELD_PUT(OK_RX_AGC_CFG_AGC_ENABLE, 1) |
                                              OK_RX_FIELD_PUT(OK_RX_AGC_CFG_POWER_LOG2, power_log2) |
                                              OK_RX_FIELD_PUT(OK_RX_AGC_CFG_DEADBAND, deadband) |
                                              OK_RX_FIELD_PUT(OK_RX_AGC_CFG_STEP_MAX, step_max) |
                                              OK_RX_FIELD_PUT(OK_RX_AGC_CFG_SETTLE, settle)),
              "AGC_CFG write");
  }

  // clips between each burst's start and its detection
  long clips_settling = 0;
  long clips_after = 0;
  int max_gain_seen = 0;
  for (int b = 0; b < count; b++) {
    const PlacedBurst &placed = bench.bursts[b];
    env.run_until_position(placed.start);
    max_gain_seen = std::max(max_gain_seen, static_cast<int>(env.top->gain_index));
    long before = env.source.rf.clips;
    size_t rises = env.freeze_rises.size();
    wait_for(env, [&] { return env.freeze_rises.size() > rises || env.source.position() > placed.start + placed.burst.lts_start; },
             UINT64_MAX / 2);
    env.check(env.freeze_rises.size() > rises, "burst " + std::to_string(b) + " not detected during its training");
    clips_settling += env.source.rf.clips - before;
    long at_detection = env.source.rf.clips;
    int gain = env.top->gain_index;
    env.run_until_position(placed.start + placed.burst.tx.size());
    long after = env.source.rf.clips - at_detection;
    clips_after += after;
    std::printf("burst %d: %ld clipped samples before the detection, %ld after it, gain index %d at the detection\n", b,
                at_detection - before, after, gain);
  }
  bench.drain(6000);
  bench.check_all_received(ber_limit_for(mode.constellation));
  env.check(clips_settling > 0, "no ADC clipping while the AGC settled");
  env.check(max_gain_seen > RfAdc::kUnityIndex, "the loop never raised the gain on noise");
  uint32_t clip_events = bench.read(OK_RX_CLIP_EVENTS);
  env.check(clip_events > 0, "CLIP_EVENTS zero");
  env.measures.push_back("agc_clipped_samples_settling " + std::to_string(clips_settling));
  env.measures.push_back("agc_clipped_samples_after_detection " + std::to_string(clips_after));
  env.measures.push_back("agc_gain_before_burst_max " + std::to_string(max_gain_seen));
  env.measures.push_back("agc_clip_events " + std::to_string(clip_events));
  return 0;
}

// offsets a little inside or outside the coarse estimator's limit N / (2D), both signs
int test_cfo_wrap(Env &env) {
  Bench bench(env);
  bench.spec.snr_db = env.plusarg_double("snr", 35.0);
  BurstMode mode = bench.base_mode();
  mode.nsym = static_cast<int>(env.plusarg("nsym", 3));
  double limit = mode.n() / (2.0 * mode.repeat);
  double fraction = env.plusarg_double("fraction", 0.97);
  bool outside = fraction > 1.0;
  bench.fixed_cfos = {fraction * limit, -fraction * limit};
  int count = static_cast<int>(env.plusarg("bursts", 4));

  // an aliased coarse word can put the first path up to an LTS period late (the second copy), so the
  // gaps and the tail leave room for a plan that ends N samples after the burst
  int gap = 2 * (mode.n() + mode.guard) + mode.n() + 1500;
  Traffic traffic = repeat_traffic(mode, count, gap, gap + 200, bench.rng);
  traffic.tail = gap;
  bench.build(traffic);
  bench.rx = rx_for(bench.rx, mode);
  env.scoreboard.quiet_unmatched = outside;
  bench.start(mode);

  // the coarse word against the offset, or against its alias one full range away
  double tolerance = env.plusarg_double("tolerance", 0.05) * limit;
  int checked = 0;
  for (int b = 0; b < count; b++) {
    const PlacedBurst &placed = bench.bursts[b];
    size_t burst_end = placed.start + placed.burst.tx.size();
    env.run_until_position(burst_end);

    // the burst closes by two symbol periods after its plan end E = S1 + 2N + Nsym(N + G), with S1 the
    // model's first path, or after its last sample when the plan ends inside the burst
    size_t plan_end = burst_end;
#ifdef TB_MODEL
    uint32_t first_path = env.model->apb_read(OK_RX_FIRST_PATH);
    plan_end = std::max(plan_end, static_cast<size_t>(first_path) + 2 * mode.n() + mode.nsym * (mode.n() + mode.guard));
#else
    env.check(false, "the close of a burst is placed from the reference model, which is not linked");
#endif
    size_t close_by = plan_end + 2 * (mode.n() + mode.guard) + 400;
    size_t next_start = b + 1 < count ? bench.bursts[b + 1].start : bench.stream->size();
    std::printf("burst %d: last sample at %zu, plan end at %zu, status read at %zu, next burst or end at %zu\n", b,
                burst_end - 1, plan_end, close_by, next_start);
    env.check(close_by < next_start, "burst " + std::to_string(b) + " status read at sample " +
                                         std::to_string(close_by) + " is not before sample " +
                                         std::to_string(next_start));
    env.run_until_position(close_by);
    double offset = bench.cfos[b];
    double expected = outside ? offset - (offset > 0 ? 2.0 : -2.0) * limit : offset;
    uint32_t coarse = bench.read(OK_RX_COARSE_CFO);
    double word = static_cast<double>(static_cast<int32_t>(coarse)) / 4294967296.0 * mode.n();
    char text[200];
    std::snprintf(text, sizeof(text), "burst %d: offset %.3f subcarriers, COARSE_CFO 0x%08x = %.3f, expected %.3f +- %.3f",
                  b, offset, coarse, word, expected, tolerance);
    std::printf("%s\n", text);
    env.check(std::fabs(word - expected) <= tolerance, text);
    compare_burst_status(env, "after burst " + std::to_string(b));
    uint32_t last = bench.read(OK_RX_LAST_BURST);
    std::printf("burst %d ends with END_KIND %u\n", b,
                field(last, OK_RX_LAST_BURST_END_KIND_MASK, OK_RX_LAST_BURST_END_KIND_SHIFT));
    checked++;
  }
  bench.drain(4000);
  if (!outside) bench.check_all_received(ber_limit_for(mode.constellation));
  env.measures.push_back("cfo_wrap_bursts_checked " + std::to_string(checked));
  return 0;
}

// an earlier path above or below the first-path ratio of a stronger later one
int test_pre_echo(Env &env) {
  Bench bench(env);
  bench.spec.snr_db = env.plusarg_double("snr", 35.0);
  double echo = env.plusarg_double("echo", 0.6);  // power of the early path against the strong one
  int delay = static_cast<int>(env.plusarg("delay", 3));
  bench.spec.fixed_taps.assign(delay + 1, cd());
  bench.spec.fixed_taps[0] = std::sqrt(echo);
  bench.spec.fixed_taps[delay] = 1.0;
  env.source.period = static_cast<int>(env.plusarg("period", 4));
  env.source.jitter = static_cast<int>(env.plusarg("jitter", 0));
  BurstMode mode = bench.base_mode();
  int count = static_cast<int>(env.plusarg("bursts", 4));
  int gap = 2 * (mode.n() + mode.guard) + 600;
  bench.build(repeat_traffic(mode, count, gap, gap + 200, bench.rng));
  uint64_t spacing = static_cast<uint64_t>(env.source.period + env.source.jitter);
  env.watchdog = std::max<uint64_t>(env.watchdog, (bench.stream->size() * spacing + 20000) * 9 / 8);
  bench.start(mode);

  // the first path is the early path when it reaches the ratio, the strong one otherwise
  double ratio = bench.rx.first_path_ratio_u8 / 256.0;
  int expected_tap = echo >= ratio ? 0 : delay;
  for (int b = 0; b < count; b++) {
    const PlacedBurst &placed = bench.bursts[b];
    env.run_until_position(placed.start + placed.burst.tx.size() + 2 * (mode.n() + mode.guard) + 300);
    compare_burst_status(env, "after burst " + std::to_string(b));
    uint32_t first_path = bench.read(OK_RX_FIRST_PATH);
    long offset = static_cast<long>(first_path) - static_cast<long>(placed.start + placed.burst.lts_start);
    std::printf("burst %d: FIRST_PATH %u, %ld samples after the early path, expected %d\n", b, first_path, offset,
                expected_tap);
    env.check(offset == expected_tap, "burst " + std::to_string(b) + " first path at tap " + std::to_string(offset) +
                                          ", expected tap " + std::to_string(expected_tap));
  }
  bench.drain(4000);
  bench.check_all_received(ber_limit_for(mode.constellation));
  return 0;
}

}  // namespace

// per-burst status against the model, read while the line carries noise only
void compare_burst_status(Env &env, const std::string &label) {
#ifdef TB_MODEL
  if (!env.model) return;
  static const std::pair<uint32_t, const char *> registers[] = {
      {OK_RX_DETECT_COUNT, "DETECT_COUNT"}, {OK_RX_REJECT_COUNT, "REJECT_COUNT"}, {OK_RX_DONE_COUNT, "DONE_COUNT"},
      {OK_RX_ABORT_COUNT, "ABORT_COUNT"},   {OK_RX_COARSE_CFO, "COARSE_CFO"},     {OK_RX_FINE_CFO, "FINE_CFO"},
      {OK_RX_FIRST_PATH, "FIRST_PATH"},     {OK_RX_SNR, "SNR"},                   {OK_RX_NOISE_VAR, "NOISE_VAR"},
      {OK_RX_LAST_BURST, "LAST_BURST"},     {OK_RX_ABORT_INFO, "ABORT_INFO"},     {OK_RX_BANK_STATUS, "BANK_STATUS"},
      {OK_RX_IRQ_STATUS, "IRQ_STATUS"},     {OK_RX_IRQ_MASKED, "IRQ_MASKED"},     {OK_RX_OVERRUN_COUNT, "OVERRUN_COUNT"},
  };
  // peak, loop, slip and sync status, compared in the runs given +status_all
  static const std::pair<uint32_t, const char *> datapath_status[] = {
      {OK_RX_PEAK_INDEX, "PEAK_INDEX"},     {OK_RX_PEAK_MAGNITUDE, "PEAK_MAGNITUDE"}, {OK_RX_LOOP_FREQ, "LOOP_FREQ"},
      {OK_RX_BURST_SLIPS, "BURST_SLIPS"},   {OK_RX_BURST_SYNC, "BURST_SYNC"},     {OK_RX_SYNC_LAST, "SYNC_LAST"},
      {OK_RX_SLIP_LATE_COUNT, "SLIP_LATE_COUNT"}, {OK_RX_SLIP_EARLY_COUNT, "SLIP_EARLY_COUNT"},
      {OK_RX_SYNC_FOUND_COUNT, "SYNC_FOUND_COUNT"}, {OK_RX_SYNC_MISSED_COUNT, "SYNC_MISSED_COUNT"},
  };
  std::vector<std::pair<uint32_t, const char *>> selected(std::begin(registers), std::end(registers));
  if (env.has_plusarg("status_all")) selected.insert(selected.end(), std::begin(datapath_status), std::end(datapath_status));
  for (const auto &reg : selected) {
    uint32_t got = env.apb.read(reg.first);
    uint32_t expected = env.model->apb_read(reg.first);
    char text[160];
    std::snprintf(text, sizeof(text), "%s: %s reads 0x%08x, reference model 0x%08x", label.c_str(), reg.second, got,
                  expected);
    env.check(got == expected, text);
  }
#else
  (void)label;
#endif
  uint32_t gain = env.apb.read(OK_RX_GAIN);
  char text[128];
  std::snprintf(text, sizeof(text), "%s: GAIN 0x%08x, port gain_index %u freeze %u", label.c_str(), gain,
                env.top->gain_index, env.top->gain_freeze);
  env.check(field(gain, OK_RX_GAIN_INDEX_MASK, OK_RX_GAIN_INDEX_SHIFT) == env.top->gain_index &&
                field(gain, OK_RX_GAIN_FREEZE_MASK, OK_RX_GAIN_FREEZE_SHIFT) == env.top->gain_freeze,
            text);
}

bool wait_for(Env &env, const std::function<bool()> &done, uint64_t cycles) {
  uint64_t end = env.cycle + cycles;
  while (!done()) {
    if (env.cycle >= end) return false;
    env.tick();
  }
  return true;
}

bool wait_until_left(Env &env, const Bench &bench, int index, size_t gap) {
  auto &results = env.scoreboard.results;
  const PlacedBurst &placed = bench.bursts[index];
  size_t limit = placed.start + placed.burst.tx.size() + gap;
  auto left = [&] { return static_cast<int>(results.size()) > index && results[index].last_seen; };
  wait_for(env, [&] { return left() || env.source.position() >= limit || env.source.done(); }, UINT64_MAX / 2);
  env.run(200);
  env.check(left(), "burst " + std::to_string(index) + " has not left by sample " + std::to_string(limit));
  return left();
}

// APB transfers that the register map refuses, with bursts in flight
int test_apb_refusals(Env &env) {
  Bench bench(env);
  bench.spec.snr_db = 35.0;
  BurstMode mode = bench.base_mode();
  bench.build(repeat_traffic(mode, 2, 600, 800, bench.rng));
  bench.start(mode);

  // bank 1 committed during burst 0
  env.run_until_position(bench.bursts[0].start + bench.bursts[0].burst.lts_start);
  env.check(env.top->gain_freeze == 1, "burst 0 not detected before the commit");
  env.program_bank(1, mode, bench.rx);
  env.commit(1);
  uint32_t base = OK_RX_BANK1_BASE;
  env.check(!env.apb.write(base + OK_RX_BANK_DATA_LIST_ENTRY(0), 5), "table write to a committed bank accepted");
  env.check(!env.apb.write(OK_RX_COMMIT, 1), "COMMIT of a committed bank accepted");
  bool error = false;
  env.apb.read(base + OK_RX_BANK_DATA_LIST_ENTRY(0), &error);
  env.check(error, "table read of a committed bank accepted");

  // addresses outside the map
  for (uint32_t addr : {0x0B0u, 0x7FFCu, 0x18000u, 0x1FFFCu}) {
    char text[80];
    std::snprintf(text, sizeof(text), "unmapped address 0x%05x", addr);
    uint32_t value = env.apb.read(addr, &error);
    env.check(error && value == 0, std::string(text) + ": read not refused or not zero");
    env.check(!env.apb.write(addr, 0xFFFFFFFFu), std::string(text) + ": write accepted");
  }

  bench.drain(8000);
  bench.check_all_received(1e-3);
  compare_burst_status(env, "after the bursts");

  // a table write without all four strobes, to the bank left FREE
  uint32_t status = bench.read(OK_RX_BANK_STATUS);
  int bank = field(status, OK_RX_BANK_STATUS_BANK0_FREE_MASK, OK_RX_BANK_STATUS_BANK0_FREE_SHIFT) ? 0 : 1;
  env.check(field(status, OK_RX_BANK_STATUS_FREE_MASK(bank), OK_RX_BANK_STATUS_FREE_SHIFT(bank)) == 1,
            "no bank FREE after the bursts");
  uint32_t entry = OK_RX_BANK_BASE(bank) + OK_RX_BANK_DATA_LIST_ENTRY(1);
  for (uint32_t strobes : {0x1u, 0x3u, 0x7u, 0xEu}) {
    env.check(!env.apb.write(entry, 0x7FFu, strobes), "table write with strobes " + std::to_string(strobes) + " accepted");
  }
  status = bench.read(OK_RX_BANK_STATUS);
  env.check(field(status, OK_RX_BANK_STATUS_STATE_MASK(bank), OK_RX_BANK_STATUS_STATE_SHIFT(bank)) ==
                OK_RX_BANK_STATE_FREE,
            "a refused table write staged bank " + std::to_string(bank));
  return 0;
}

void add_range_tests(std::map<std::string, std::function<int(Env &)>> &tests) {
  tests["range"] = test_range;
  tests["mode_change_size"] = test_mode_change_size;
  tests["agc_clip"] = test_agc_clip;
  tests["cfo_wrap"] = test_cfo_wrap;
  tests["pre_echo"] = test_pre_echo;
  tests["apb_refusals"] = test_apb_refusals;
}

}  // namespace tb
