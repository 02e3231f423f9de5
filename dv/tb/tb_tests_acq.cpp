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

// a burst that starts +gap samples after the last sample of a burst of another size, staged on the other
// bank while the first one is received; both must leave complete and within their own latency target
int test_gap(Env &env) {
  Bench bench(env);
  bench.spec.snr_db = 35.0;
  bench.spec.taps = static_cast<int>(env.plusarg("taps", 1));
  BurstMode first = bench.base_mode();
  first.constellation = 2;
  BurstMode second;
  second.layout = default_layout(static_cast<int>(env.plusarg("second_log2n", 6)), bench.rng);
  second.guard = static_cast<int>(env.plusarg("second_guard", 0));
  second.repeat = 16;
  second.constellation = 2;
  second.nsym = static_cast<int>(env.plusarg("second_nsym", 6));
  int gap = static_cast<int>(env.plusarg("gap", 0));

  // +at_gap places the second burst at the framer chapter's gap T (the first burst has no sync words), counted
  // from the first burst's last sample to the last sample of the second one's fine window, at four cycles a sample
  if (env.has_plusarg("at_gap")) {
    long feeder = (static_cast<long>(first.n()) << (first.two_ant ? 1 : 0)) +
                  (first.n() != second.n() ? first.n() + 64 : 0) + 300;
    long cycles = std::max(feeder, 4L * first.n() + 500);
    long window_end = static_cast<long>(second.sts_repeats) * second.repeat + second.guard + 2L * second.n();
    gap = static_cast<int>(std::max(0L, (cycles + 3) / 4 - window_end));
    std::printf("gap %d samples, T = %ld cycles\n", gap, cycles);
  }

  Traffic traffic;
  traffic.modes = {first, second};
  traffic.gaps = {0, gap};
  bench.build(traffic);
  env.scoreboard.measure_latency = true;
  bench.start(first);

  // staged and committed while the first burst is in flight
  const PlacedBurst &before = bench.bursts[0];
  env.run_until_position(before.start + before.burst.lts_start);
  env.check(env.top->gain_freeze == 1, "burst 0 not detected before the commit");
  env.program_bank(1, second, bench.rx);
  env.commit(1);
  env.check(env.source.position() < bench.bursts[1].start, "bank 1 committed after burst 1 began");

  bench.drain(static_cast<uint64_t>(env.plusarg("drain", 16000)));
  bench.check_all_received(ber_limit_for(2));
  bench.check_last_burst(1, OK_RX_END_KIND_DONE, second.nsym, 1);

  std::string tag = "n" + std::to_string(first.n()) + "_g" + std::to_string(first.guard) + "_to_n" +
                    std::to_string(second.n()) + "_g" + std::to_string(second.guard) + "_gap" + std::to_string(gap);
  const BurstMode *modes[2] = {&first, &second};
  for (int b = 0; b < 2; b++) {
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
