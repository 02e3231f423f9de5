#include <algorithm>
#include <cstdio>
#include <string>

#include "tb_bench.h"

namespace tb {

namespace {

struct BurstLatency {
  uint64_t symbol0 = 0;
  uint64_t later = 0;
  uint64_t last_cycle = 0;
  int count = 0;
};

BurstLatency latency_of(const LatencyStats &stats, int burst) {
  BurstLatency result;
  for (const auto &entry : stats.symbols) {
    if (entry.burst != burst) continue;
    result.count++;
    if (entry.symbol == 0) result.symbol0 = std::max(result.symbol0, entry.cycles);
    if (entry.symbol > 0) result.later = std::max(result.later, entry.cycles);
    result.last_cycle = std::max(result.last_cycle, entry.last_cycle);
  }
  return result;
}

// every acq.rearm pulse with the sample index of the input at that cycle, against the model's resume indices
void report_rearms(Env &env, const Bench &bench) {
  const auto &strobes = env.source.strobe_cycle;
  for (size_t i = 0; i < env.rearms.size(); i++) {
    const Rearm &rearm = env.rearms[i];
    size_t arrived = std::upper_bound(strobes.begin(), strobes.end(), rearm.cycle) - strobes.begin();
    std::printf("re-arm %zu at cycle %llu: resume index %u, %zu samples arrived, %ld samples past the index%s\n", i,
                static_cast<unsigned long long>(rearm.cycle), rearm.index, arrived,
                static_cast<long>(arrived) - static_cast<long>(rearm.index),
                rearm.late ? ", after the live beat of the sample before it" : "");
  }
#ifdef TB_MODEL
  std::string line;
  for (uint32_t index : env.model->resume_indices()) line += " " + std::to_string(index);
  std::printf("model resume indices:%s\n", line.c_str());
  line.clear();
  for (uint32_t index : env.model->detect_indices()) line += " " + std::to_string(index);
  std::printf("model detection indices:%s\n", line.c_str());
#endif
  for (size_t b = 0; b < bench.bursts.size(); b++) {
    std::printf("burst %zu sent from sample %zu to %zu\n", b, bench.bursts[b].start,
                bench.bursts[b].start + bench.bursts[b].burst.tx.size());
  }
}

// the framer chapter's gap T in cycles after a burst without sync words
long gap_cycles(const BurstMode &previous, const BurstMode &next) {
  long feeder = (static_cast<long>(previous.n()) << (previous.two_ant ? 1 : 0)) +
                (previous.n() != next.n() ? previous.n() + 64 : 0) + 300;
  return std::max(feeder, 4L * previous.n() + 500);
}

// last sample of the fine window, counted from the first sample of the burst
long fine_window_end(const BurstMode &mode) {
  return static_cast<long>(mode.sts_repeats) * mode.repeat + mode.guard + 2L * mode.n();
}

// The gap T of a burst is counted from the last sample of the burst before it, moved later by that burst's own
// wait. A burst waits as many cycles as its fine window ends before the end of its gap, and the first burst
// waits none.
std::vector<long> gap_waits(const Traffic &traffic) {
  std::vector<long> waits(traffic.modes.size(), 0);
  for (size_t b = 1; b < waits.size(); b++) {
    long after = 4L * (traffic.gaps[b] + fine_window_end(traffic.modes[b]));
    waits[b] = std::max(0L, waits[b - 1] + gap_cycles(traffic.modes[b - 1], traffic.modes[b]) - after);
  }
  return waits;
}

// the gap in samples that ends the fine window of a burst of the given mode exactly at the end of its gap
int gap_at_end(const Traffic &traffic, const BurstMode &mode) {
  const BurstMode &previous = traffic.modes.back();
  long cycles = gap_waits(traffic).back() + gap_cycles(previous, mode);
  return static_cast<int>(std::max(0L, (cycles + 3) / 4 - fine_window_end(mode)));
}

// bursts that start +gap samples after the last sample of a burst of another size, staged on the other
// bank while the first one is received; every burst must leave complete and within its own latency target
int test_gap(Env &env) {
  Bench bench(env);
  bench.spec.snr_db = 35.0;
  bench.spec.taps = static_cast<int>(env.plusarg("taps", 1));
  env.source.period = static_cast<int>(env.plusarg("period", 4));
  env.source.jitter = static_cast<int>(env.plusarg("jitter", 0));
  BurstMode first = bench.base_mode();
  first.constellation = 2;
  BurstMode second;
  second.layout = default_layout(static_cast<int>(env.plusarg("second_log2n", 6)), bench.rng);
  second.guard = static_cast<int>(env.plusarg("second_guard", 0));
  second.repeat = static_cast<int>(env.plusarg("second_repeat", 16));
  second.sts_repeats = static_cast<int>(env.plusarg("second_sts", 10));
  second.constellation = 2;
  second.nsym = static_cast<int>(env.plusarg("second_nsym", 6));
  int gap = static_cast<int>(env.plusarg("gap", 0));

  // +at_gap places the second burst at the framer chapter's gap T (the first burst has no sync words), counted
  // from the first burst's last sample to the last sample of the second one's fine window, at four cycles a sample
  Traffic traffic;
  traffic.modes = {first};
  traffic.gaps = {0};
  if (env.has_plusarg("at_gap")) {
    gap = gap_at_end(traffic, second);
    std::printf("gap %d samples, T = %ld cycles\n", gap, gap_cycles(first, second));
  }
  traffic.modes.push_back(second);
  traffic.gaps.push_back(gap);

  // +third_gap adds a burst of the second mode that many samples after the second one, while the second one may
  // still wait at the hand-over, and +third_at_gap places it at the end of its gap, moved by the second one's wait
  if (env.has_plusarg("third_at_gap")) {
    int third_gap = gap_at_end(traffic, second);
    std::printf("third burst %d samples after the second, which waits %ld cycles\n", third_gap,
                gap_waits(traffic).back());
    traffic.modes.push_back(second);
    traffic.gaps.push_back(third_gap);
  } else if (env.has_plusarg("third_gap")) {
    traffic.modes.push_back(second);
    traffic.gaps.push_back(static_cast<int>(env.plusarg("third_gap", 0)));
  }

  // +chain adds that many bursts of the second mode, +chain_gap samples apart
  int chain = static_cast<int>(env.plusarg("chain", 0));
  for (int i = 0; i < chain; i++) {
    traffic.modes.push_back(second);
    traffic.gaps.push_back(static_cast<int>(env.plusarg("chain_gap", 4)));
  }
  int count = static_cast<int>(traffic.modes.size());

  bench.build(traffic);
  env.scoreboard.measure_latency = true;
  uint64_t spacing = static_cast<uint64_t>(env.source.period + env.source.jitter);
  env.watchdog = std::max<uint64_t>(env.watchdog, (bench.stream->size() * spacing + 40000) * 9 / 8);
  bool float_kept = env.has_plusarg("float_kept");
  if (float_kept) env.source.recorder = std::make_unique<SampleRecorder>("samples.i16");
  bench.start(first);

  // staged and committed while the first burst is in flight
  const PlacedBurst &before = bench.bursts[0];
  env.run_until_position(before.start + before.burst.lts_start);
  env.check(env.top->gain_freeze == 1, "burst 0 not detected before the commit");
  env.program_bank(1, second, bench.rx);
  env.commit(1);
  env.check(env.source.position() < bench.bursts[1].start, "bank 1 committed after burst 1 began");

  bench.drain(static_cast<uint64_t>(env.plusarg("drain", 16000)));
  env.source.recorder.reset();
#ifdef TB_MODEL
  // the restart of the sums when D or the antenna count changes at the boundary, against the plan end
  const PlacedBurst &after = bench.bursts[1];
  uint32_t detect_index = 0;
  uint32_t pass_start = 0;
  env.model->last_detection(detect_index, pass_start);
  long end = static_cast<long>(before.start + before.burst.tx.size());
  std::printf("model: sums restarted at %u (first burst ends at %ld, second starts at %zu), detection at %u\n",
              env.model->restart_index(), end, after.start, detect_index);
  if (first.repeat != second.repeat) {
    env.measures.push_back("gap_model_restart_from_end " +
                           std::to_string(static_cast<long>(env.model->restart_index()) - end));
  }
#endif
  bench.check_all_received(ber_limit_for(2));
  if (float_kept) check_float_kept(env, bench);
  bench.check_last_burst(count - 1, OK_RX_END_KIND_DONE, second.nsym, 1);
  uint32_t detections = bench.read(OK_RX_DETECT_COUNT);
  uint32_t done = bench.read(OK_RX_DONE_COUNT);
  env.check(detections == static_cast<uint32_t>(count) && done == static_cast<uint32_t>(count),
            "DETECT_COUNT " + std::to_string(detections) + " and DONE_COUNT " + std::to_string(done) + ", expected " +
                std::to_string(count) + " each");
  env.check_model_beats_carried();
  if (count > 2) report_rearms(env, bench);

  // +rearm_on_time holds every re-arm ahead of the live beat of the sample before its index
  if (env.has_plusarg("rearm_on_time")) {
    for (const Rearm &rearm : env.rearms) {
      env.check(!rearm.late, "acq.rearm at cycle " + std::to_string(rearm.cycle) + " with resume index " +
                                 std::to_string(rearm.index) + " came after the live beat of sample " +
                                 std::to_string(rearm.index - 1));
    }
  }

  std::string tag = "n" + std::to_string(first.n()) + "_g" + std::to_string(first.guard) + "_to_n" +
                    std::to_string(second.n()) + "_g" + std::to_string(second.guard) + "_gap" + std::to_string(gap);
  if (count == 3) tag += "_then_gap" + std::to_string(traffic.gaps[2]);
  if (chain > 0) tag += "_chain" + std::to_string(chain);
  const auto &strobes = env.source.strobe_cycle;
  size_t first_last = before.start + before.burst.tx.size() - 1;
  uint64_t first_end = first_last < strobes.size() ? strobes[first_last] : 0;
  std::vector<long> waits = gap_waits(traffic);
  for (int b = 0; b < count; b++) {
    const BurstMode &mode = traffic.modes[b];
    const PlacedBurst &placed = bench.bursts[b];
    BurstLatency latency = latency_of(env.scoreboard.latency, b);
    uint64_t target = 8 * static_cast<uint64_t>(mode.n() + mode.guard);
    std::string name = "gap_" + tag + "_burst" + std::to_string(b);
    env.measures.push_back(name + "_symbol0_cycles " + std::to_string(latency.symbol0));
    env.measures.push_back(name + "_later_cycles " + std::to_string(latency.later));
    std::printf("burst %d: latency symbol 0 %llu, later symbols %llu cycles, target %llu, bound with its wait %llu\n",
                b, static_cast<unsigned long long>(latency.symbol0), static_cast<unsigned long long>(latency.later),
                static_cast<unsigned long long>(target), static_cast<unsigned long long>(target + waits[b]));
    env.check(latency.count == mode.nsym, "burst " + std::to_string(b) + ": latency of " +
                                              std::to_string(latency.count) + " of " + std::to_string(mode.nsym) +
                                              " symbols measured");

    // cycles counted from the strobe of the first burst's last sample
    if (latency.count > 0) {
      std::printf("burst %d: last LLR at cycle %llu, %lld after burst 0 ends", b,
                  static_cast<unsigned long long>(latency.last_cycle),
                  static_cast<long long>(latency.last_cycle) - static_cast<long long>(first_end));
    } else {
      std::printf("burst %d: no LLR", b);
    }
    if (b > 0) {
      size_t symbol0_end = placed.start + placed.burst.symbol_end[0] - bench.rx.backoff;
      size_t last_end = placed.start + placed.burst.symbol_end.back() - bench.rx.backoff;
      if (last_end < strobes.size()) {
        uint64_t due0 = strobes[symbol0_end] + target;
        uint64_t due = strobes[last_end] + target;
        std::printf(", data symbol 0 due by %llu (%lld after burst 0 ends), last data symbol due by %llu (%lld)",
                    static_cast<unsigned long long>(due0),
                    static_cast<long long>(due0) - static_cast<long long>(first_end),
                    static_cast<unsigned long long>(due),
                    static_cast<long long>(due) - static_cast<long long>(first_end));
      }
    }
    std::printf("\n");

    // a burst that waits is held to the framer chapter's bound on its wait
    env.check(latency.symbol0 <= target + waits[b] && latency.later <= target + waits[b],
              "burst " + std::to_string(b) + " over its " + std::to_string(target) + "-cycle target plus its wait of " +
                  std::to_string(waits[b]) + " cycles");

    // the second burst's latency inside the gap is held by the inside runs, so these runs report it; every later
    // burst is held to the target, and a miss inside its gap is listed
    if (env.has_plusarg("latency_report") && b >= 1) {
      long after_previous = 4L * (traffic.gaps[b] + fine_window_end(mode));
      std::printf("burst %d: fine window ends %ld cycles after burst %d, T = %ld cycles, burst %d waits %ld cycles, "
                  "so burst %d waits %ld\n",
                  b, after_previous, b - 1, gap_cycles(traffic.modes[b - 1], mode), b - 1, waits[b - 1], b, waits[b]);
      if (b == 1 && waits[b] > 0) continue;
    }
    env.check(latency.symbol0 <= target && latency.later <= target,
              "burst " + std::to_string(b) + " over its " + std::to_string(target) + "-cycle latency target");
  }
  return 0;
}

const bool registered = [] {
  extra_tests()["gap"] = test_gap;
  return true;
}();

}  // namespace

}  // namespace tb
