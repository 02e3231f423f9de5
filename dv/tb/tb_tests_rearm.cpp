#include <algorithm>
#include <cstdio>
#include <string>

#include "tb_bench.h"

namespace tb {

namespace {

long signed_plusarg(Env &env, const std::string &name, long fallback) {
  std::string text = env.plusarg_string(name, "");
  return text.empty() ? fallback : std::stol(text, nullptr, 0);
}

// samples of copy 1 kept after its start in the burst that the search rejects
constexpr int kHead = 256;

// a burst whose search finds copy 1 past the limit Z, so that the detector resumes at r = c0 + N + 111, then a
// burst of the same mode placed at r + offset once the model knows c0; the silence in the rejected burst puts
// copy 1 halfway between Z and the end of the search window
int test_rearm_reject(Env &env) {
  Bench bench(env);
  bench.spec.snr_db = env.plusarg_double("snr", 35.0);
  bench.spec.taps = static_cast<int>(env.plusarg("taps", 1));
  env.source.period = static_cast<int>(env.plusarg("period", 4));
  env.source.jitter = static_cast<int>(env.plusarg("jitter", 0));
  BurstMode mode = bench.base_mode();
  mode.nsym = static_cast<int>(env.plusarg("nsym", 3));
  long offset = signed_plusarg(env, "offset", 0);
  int n = mode.n();
  int margin = std::min(mode.repeat, (n - mode.repeat - mode.guard) / 4);
  int limit = (mode.guard + mode.repeat + margin + n) / 2;
  int silence = (limit + n) / 2 - (mode.guard + mode.repeat + margin + 1);

  // rejected burst
  std::vector<cd> sts = sts_pattern(mode.repeat, bench.rng);
  Burst full = make_burst(mode, sts, bench.rng);
  Burst rejected;
  rejected.mode = mode;
  int sts_length = mode.sts_repeats * mode.repeat;
  rejected.tx.assign(full.tx.begin(), full.tx.begin() + sts_length);
  rejected.tx.insert(rejected.tx.end(), silence, cd());
  rejected.tx.insert(rejected.tx.end(), full.tx.begin() + sts_length, full.tx.begin() + full.lts_start + kHead);

  PlacedBurst next;
  next.burst = make_burst(mode, sts, bench.rng);
  size_t lead = 400;
  size_t length = lead + rejected.tx.size() + n + 400 + next.burst.tx.size() + 4 * (n + mode.guard) + 3000;
  bench.stream = std::make_unique<Stream>(length, bench.spec);
  bench.stream->add_burst(rejected, lead, bench.rng);
  bench.stream->add_noise(bench.rng);
  env.scoreboard.generated = &bench.bursts;
  env.scoreboard.backoff = bench.rx.backoff;
  std::printf("rejected burst at %zu, silence %d samples, copy 1 at %zu, limit Z %d\n", lead, silence,
              lead + sts_length + silence + mode.guard, limit);

  uint64_t spacing = static_cast<uint64_t>(env.source.period + env.source.jitter);
  env.watchdog = std::max<uint64_t>(env.watchdog, (length * spacing + 20000) * 9 / 8);
  bench.start(mode);

  // the next burst goes in once the model has the search start of the rejected one
  uint32_t c0 = 0;
  uint32_t resume = 0;
  bool known = false;
#ifdef TB_MODEL
  known = wait_for(
      env, [&] { return env.model->pending_search(c0, resume) || env.source.position() > lead + rejected.tx.size(); },
      UINT64_MAX / 2);
  known = known && env.model->pending_search(c0, resume);
#endif
  env.check(known, "the reference model never waited for the search of the rejected burst");
  if (!known) return 0;
  long start = static_cast<long>(resume) + offset;
  std::printf("c0 %u, resume index r %u, next burst at r %+ld = %ld, input at %zu\n", c0, resume, offset, start,
              env.source.position());
  env.check(start >= static_cast<long>(env.source.position()) + 4,
            "next burst at " + std::to_string(start) + " lies before the input position " +
                std::to_string(env.source.position()));
  env.check(start >= static_cast<long>(lead + rejected.tx.size()), "next burst overlaps the rejected one");
  next.start = static_cast<size_t>(start);
  bench.stream->add_burst(next.burst, next.start, bench.rng);
  bench.bursts.push_back(next);

  const PlacedBurst &placed = bench.bursts[0];
  env.run_until_position(placed.start + placed.burst.tx.size() + 2 * (n + mode.guard) + 300);
  compare_burst_status(env, "after the next burst");
  env.check(bench.read(OK_RX_REJECT_COUNT) == 1, "REJECT_COUNT not 1");
  env.check(bench.read(OK_RX_DETECT_COUNT) == 2, "DETECT_COUNT not 2");

#ifdef TB_MODEL
  // where the model resumed and detected, against r
  uint32_t detect_index = 0;
  uint32_t pass_start = 0;
  env.model->last_detection(detect_index, pass_start);
  std::vector<uint32_t> resumes = env.model->resume_indices();
  long resumed = resumes.empty() ? -1L : static_cast<int32_t>(resumes.front() - resume);
  long detected = static_cast<int32_t>(detect_index - resume);
  long passed = static_cast<int32_t>(pass_start - resume);
  std::printf("model: resumed at r %+ld, plateau passing from r %+ld, detection at r %+ld\n", resumed, passed,
              detected);
  env.check(resumed == 0, "the model resumed " + std::to_string(resumed) + " samples from r");
  env.measures.push_back("rearm_model_pass_from_r " + std::to_string(passed));
  env.measures.push_back("rearm_model_detect_from_r " + std::to_string(detected));
  if (env.has_plusarg("pass_at")) {
    long wanted = signed_plusarg(env, "pass_at", 0);
    env.check(passed == wanted, "plateau passes from r " + std::to_string(passed) + ", the run aims at r " +
                                    std::to_string(wanted));
  }
#endif

  bench.drain(4000);
  bench.check_all_received(ber_limit_for(mode.constellation));
  bench.check_last_burst(1, OK_RX_END_KIND_DONE, mode.nsym, 0);
  return 0;
}

// a short training longer than the fall timeout, so that the plateau still passes at every resume index
// r = T + 17 and the detector times out twice before the fall of its third detection
int test_rearm_timeout(Env &env) {
  Bench bench(env);
  bench.spec.snr_db = env.plusarg_double("snr", 35.0);
  bench.spec.taps = static_cast<int>(env.plusarg("taps", 1));
  env.source.period = static_cast<int>(env.plusarg("period", 4));
  env.source.jitter = static_cast<int>(env.plusarg("jitter", 0));
  BurstMode mode = bench.base_mode();
  mode.nsym = static_cast<int>(env.plusarg("nsym", 3));
  mode.sts_repeats = static_cast<int>(env.plusarg("sts", 25));
  bench.rx.timeout = static_cast<int>(env.plusarg("timeout", 8 * mode.repeat));
  int timeouts = static_cast<int>(env.plusarg("timeouts", 2));
  Traffic traffic;
  traffic.modes = {mode};
  traffic.gaps = {0};
  bench.build(traffic);
  uint64_t spacing = static_cast<uint64_t>(env.source.period + env.source.jitter);
  env.watchdog = std::max<uint64_t>(env.watchdog, (bench.stream->size() * spacing + 20000) * 9 / 8);
  bench.start(mode);

  const PlacedBurst &placed = bench.bursts[0];
  env.run_until_position(placed.start + placed.burst.tx.size() + 2 * (mode.n() + mode.guard) + 300);
  compare_burst_status(env, "after the burst");
  env.check(bench.read(OK_RX_REJECT_COUNT) == static_cast<uint32_t>(timeouts),
            "REJECT_COUNT " + std::to_string(bench.read(OK_RX_REJECT_COUNT)) + ", expected " +
                std::to_string(timeouts));

#ifdef TB_MODEL
  // the model's detections and resumes, as the stimulus aims them
  std::vector<uint32_t> detections = env.model->detect_indices();
  std::vector<uint32_t> resumes = env.model->resume_indices();
  bool aimed = detections.size() == static_cast<size_t>(timeouts + 1) && resumes.size() > static_cast<size_t>(timeouts);
  for (int k = 0; aimed && k < timeouts; k++) {
    uint32_t resume = detections[k] + static_cast<uint32_t>(bench.rx.timeout) + 17;
    std::printf("model: detection %d at %u, timeout resumed at %u, next detection at r %+d\n", k, detections[k],
                resumes[k], static_cast<int32_t>(detections[k + 1] - resumes[k]));
    aimed &= resumes[k] == resume && detections[k + 1] == resume + static_cast<uint32_t>(bench.rx.rise) - 1;
  }
  env.check(aimed, "the model's detections do not follow each timeout's resume index on a passing plateau");
#endif

  bench.drain(4000);
  bench.check_all_received(ber_limit_for(mode.constellation));
  bench.check_last_burst(timeouts, OK_RX_END_KIND_DONE, mode.nsym, 0);
  return 0;
}

const bool registered = [] {
  extra_tests()["rearm_reject"] = test_rearm_reject;
  extra_tests()["rearm_timeout"] = test_rearm_timeout;
  return true;
}();

}  // namespace

}  // namespace tb
