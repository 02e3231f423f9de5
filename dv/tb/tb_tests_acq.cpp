#include <algorithm>
#include <cstdio>
#include <string>

#include "tb_bench.h"

namespace tb {

namespace {

struct BurstLatency {
  uint64_t symbol0 = 0;
  uint64_t later = 0;
  int count = 0;
};

BurstLatency latency_of(const LatencyStats &stats, int burst) {
  BurstLatency result;
  for (const auto &entry : stats.symbols) {
    if (entry.burst != burst) continue;
    result.count++;
    if (entry.symbol == 0) result.symbol0 = std::max(result.symbol0, entry.cycles);
    if (entry.symbol > 0) result.later = std::max(result.later, entry.cycles);
  }
  return result;
}

// every acq.rearm pulse with the sample index of the input at that cycle, against the model's resume indices
void report_rearms(Env &env, const Bench &bench) {
  const auto &strobes = env.source.strobe_cycle;
  for (size_t i = 0; i < env.rearms.size(); i++) {
    const Rearm &rearm = env.rearms[i];
    size_t arrived = std::upper_bound(strobes.begin(), strobes.end(), rearm.cycle) - strobes.begin();
    std::printf("re-arm %zu at cycle %llu: resume index %u, %zu samples arrived, %ld samples past the index\n", i,
                static_cast<unsigned long long>(rearm.cycle), rearm.index, arrived,
                static_cast<long>(arrived) - static_cast<long>(rearm.index));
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

// a burst that starts +gap samples after the last sample of a burst of another size, staged on the other
// bank while the first one is received; both must leave complete and within their own latency target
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
  second.constellation = 2;
  second.nsym = static_cast<int>(env.plusarg("second_nsym", 6));
  int gap = static_cast<int>(env.plusarg("gap", 0));

  // +at_gap places the second burst at the framer chapter's gap T (the first burst has no sync words), counted
  // from the first burst's last sample to the last sample of the second one's fine window, at four cycles a sample
  if (env.has_plusarg("at_gap")) {
    long cycles = gap_cycles(first, second);
    gap = static_cast<int>(std::max(0L, (cycles + 3) / 4 - fine_window_end(second)));
    std::printf("gap %d samples, T = %ld cycles\n", gap, cycles);
  }

  Traffic traffic;
  traffic.modes = {first, second};
  traffic.gaps = {0, gap};
  // +third_gap adds a burst of the second mode that many samples after the second one, while the
  // second one's re-arm may still wait for the plan half
  bool third = env.has_plusarg("third_gap");
  if (third) {
    traffic.modes.push_back(second);
    traffic.gaps.push_back(static_cast<int>(env.plusarg("third_gap", 0)));
  }
  bench.build(traffic);
  env.scoreboard.measure_latency = true;
  uint64_t spacing = static_cast<uint64_t>(env.source.period + env.source.jitter);
  env.watchdog = std::max<uint64_t>(env.watchdog, (bench.stream->size() * spacing + 40000) * 9 / 8);
  bench.start(first);

  // staged and committed while the first burst is in flight
  const PlacedBurst &before = bench.bursts[0];
  env.run_until_position(before.start + before.burst.lts_start);
  env.check(env.top->gain_freeze == 1, "burst 0 not detected before the commit");
  env.program_bank(1, second, bench.rx);
  env.commit(1);
  env.check(env.source.position() < bench.bursts[1].start, "bank 1 committed after burst 1 began");

  bench.drain(static_cast<uint64_t>(env.plusarg("drain", 16000)));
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
  int count = static_cast<int>(traffic.modes.size());
  bench.check_last_burst(count - 1, OK_RX_END_KIND_DONE, second.nsym, 1);
  if (third) report_rearms(env, bench);

  std::string tag = "n" + std::to_string(first.n()) + "_g" + std::to_string(first.guard) + "_to_n" +
                    std::to_string(second.n()) + "_g" + std::to_string(second.guard) + "_gap" + std::to_string(gap);
  if (third) tag += "_then_gap" + std::to_string(traffic.gaps[2]);
  const BurstMode *modes[3] = {&first, &second, &second};
  for (int b = 0; b < count; b++) {
    BurstLatency latency = latency_of(env.scoreboard.latency, b);
    uint64_t target = 8 * static_cast<uint64_t>(modes[b]->n() + modes[b]->guard);
    std::string name = "gap_" + tag + "_burst" + std::to_string(b);
    env.measures.push_back(name + "_symbol0_cycles " + std::to_string(latency.symbol0));
    env.measures.push_back(name + "_later_cycles " + std::to_string(latency.later));
    std::printf("burst %d: latency symbol 0 %llu, later symbols %llu cycles, target %llu\n", b,
                static_cast<unsigned long long>(latency.symbol0), static_cast<unsigned long long>(latency.later),
                static_cast<unsigned long long>(target));
    env.check(latency.count == modes[b]->nsym, "burst " + std::to_string(b) + ": latency of " +
                                                   std::to_string(latency.count) + " of " +
                                                   std::to_string(modes[b]->nsym) + " symbols measured");
    // runs aimed at the restart of the sums report the latency inside the gap, which the inside runs hold,
    // and a burst whose fine window ends T or more after the burst before it is held to the target
    if (env.has_plusarg("latency_report") && b >= 1) {
      long after = 4L * (traffic.gaps[b] + fine_window_end(*modes[b]));
      long cycles = gap_cycles(*modes[b - 1], *modes[b]);
      std::printf("burst %d: fine window ends %ld cycles after burst %d, T = %ld cycles\n", b, after, b - 1, cycles);
      if (after < cycles) continue;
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
