#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <string>
#include <vector>

#include "tb_bench.h"

namespace tb {

namespace {

uint32_t bank_state(uint32_t status, int bank) {
  return field(status, OK_RX_BANK_STATUS_STATE_MASK(bank), OK_RX_BANK_STATUS_STATE_SHIFT(bank));
}

// clipped full-scale input on both antennas from a gain below CLIP_STEP, gain_index held against the model's
// AGC in every cycle, then a burst once the clipping stops
int test_agc_floor(Env &env) {
  Bench bench(env);
  bench.spec.snr_db = env.plusarg_double("snr", 25.0);
  BurstMode mode = bench.base_mode();
  mode.sts_repeats = static_cast<int>(env.plusarg("sts", 24));
  int clipped = static_cast<int>(env.plusarg("clipped", 400));
  Traffic traffic;
  traffic.lead = clipped + static_cast<int>(env.plusarg("quiet", 1200));
  traffic.modes = {mode};
  traffic.gaps = {0};
  bench.build(traffic);

  // far above full scale at gain index 0, with random signs so that the stretch has no repeat to detect
  for (int s = 0; s < clipped; s++) {
    for (int a = 0; a < 2; a++) {
      double re = bench.rng.below(2) ? 1e6 : -1e6;
      double im = bench.rng.below(2) ? 1e6 : -1e6;
      bench.stream->set(a, static_cast<size_t>(s), cd(re, im));
    }
  }

  bool reset_values = env.has_plusarg("reset_values");
  int gain_init = reset_values ? 0 : static_cast<int>(env.plusarg("gain_init", 10));
  int gain_min = reset_values ? 0 : static_cast<int>(env.plusarg("gain_min", 0));
  int clip_step = static_cast<int>(
      field(OK_RX_CLIP_CFG_RESET, OK_RX_CLIP_CFG_CLIP_STEP_MASK, OK_RX_CLIP_CFG_CLIP_STEP_SHIFT));

  env.hard_reset(8);
  env.program_bank(0, mode, bench.rx);
  env.commit(0);
  env.check(env.wait_bank_state(0, OK_RX_BANK_STATE_ACTIVE, 2000), "bank 0 never became ACTIVE");
  if (!reset_values) {
    env.check(env.apb.write(OK_RX_AGC_GAIN, OK_RX_FIELD_PUT(OK_RX_AGC_GAIN_GAIN_INIT, gain_init) |
                                               OK_RX_FIELD_PUT(OK_RX_AGC_GAIN_GAIN_MIN, gain_min) |
                                               OK_RX_FIELD_PUT(OK_RX_AGC_GAIN_GAIN_MAX, 127)),
              "AGC_GAIN write");
  }
  env.check(env.apb.write(OK_RX_AGC_CFG, OK_RX_AGC_CFG_RESET | OK_RX_FIELD_PUT(OK_RX_AGC_CFG_AGC_ENABLE, 1)),
            "AGC_CFG write");
  env.run(16);
  env.check(env.top->gain_index == gain_init, "gain_index " + std::to_string(env.top->gain_index) +
                                                  " before the samples, GAIN_INIT " + std::to_string(gain_init));
  env.source.two_ant = mode.two_ant;
  env.source.attach(bench.stream.get());

#ifdef TB_MODEL
  // the step of a sample whose strobe is in cycle t shows on gain_index from cycle t + 6
  std::deque<std::pair<uint64_t, int>> steps;
  int expected = gain_init;
  long accepted = env.source.accepted;
  long wrong = 0;
  long checked = 0;
  int floor_gain = -1;
  const PlacedBurst &placed = bench.bursts[0];
  size_t training_end = placed.start + placed.burst.lts_start;
  size_t rises = env.freeze_rises.size();
  while (env.freeze_rises.size() == rises && env.source.position() < training_end) {
    env.tick();
    if (env.source.accepted != accepted) {
      accepted = env.source.accepted;
      steps.emplace_back(env.cycle - 1 + 6, env.model->agc_gain());
    }
    while (!steps.empty() && steps.front().first <= env.cycle) {
      expected = steps.front().second;
      steps.pop_front();
    }
    checked++;
    if (env.top->gain_index != expected && ++wrong <= 5) {
      char text[160];
      std::snprintf(text, sizeof(text), "gain_index %u after the strobe of sample %zu, the model's AGC %d",
                    env.top->gain_index, env.source.position() - 1, expected);
      env.check(false, text);
    }
    if (env.source.position() == static_cast<size_t>(clipped)) floor_gain = env.top->gain_index;
  }
  env.check(wrong == 0, "gain_index differs from the model's AGC in " + std::to_string(wrong) + " of " +
                            std::to_string(checked) + " cycles");

  // the rule itself, apart from the model: attacks end on GAIN_MIN and stay there while the input clips
  int floor_rule = std::max(gain_init - clip_step, gain_min);
  env.check(floor_gain == floor_rule, "gain_index " + std::to_string(floor_gain) + " at the end of the clipping, " +
                                          "expected max(GAIN_INIT - CLIP_STEP, GAIN_MIN) = " +
                                          std::to_string(floor_rule));
  env.measures.push_back("agc_floor_gain " + std::to_string(floor_gain));
#else
  env.check(false, "the AGC check needs the reference model");
#endif

  env.check(env.freeze_rises.size() > rises, "the burst after the clipping was not detected during its training");
  bench.drain(6000);
  bench.check_all_received(ber_limit_for(mode.constellation));
  bench.check_last_burst(0, OK_RX_END_KIND_DONE, mode.nsym, 0);
  env.check(bench.read(OK_RX_CLIP_EVENTS) >= static_cast<uint32_t>(clipped), "CLIP_EVENTS below the clipped samples");
  return 0;
}

// rst_n for 3 cycles, 2 cycles after a strobe, in a short training, then bank 0 programmed again while the
// samples go on and two bursts long after; +phase delays the writes against the strobes
int test_restart_after_reset(Env &env) {
  Bench bench(env);
  bench.spec.snr_db = env.plusarg_double("snr", 35.0);
  BurstMode mode = bench.base_mode();
  int phase = static_cast<int>(env.plusarg("phase", 0));
  // The writes start +delay samples after the reset. The short lead leaves the training from before the reset
  // in the low ring words, which the lag taps read in the first samples after it.
  int delay = static_cast<int>(env.plusarg("delay", 100));
  long reset_at = static_cast<long>(mode.sts_repeats * mode.repeat) - static_cast<long>(env.plusarg("before_lts", 20));
  long second = static_cast<long>(env.plusarg("second", 1400));
  long third = static_cast<long>(env.plusarg("third", 2600));

  long length = mode.sts_repeats * mode.repeat + mode.guard + 2 * mode.n() + mode.nsym * (mode.n() + mode.guard);
  Traffic traffic;
  traffic.lead = static_cast<int>(env.plusarg("lead", 40));
  traffic.modes = {mode, mode, mode};
  long reset_position = traffic.lead + reset_at;
  traffic.gaps = {0, static_cast<int>(reset_position + second - (traffic.lead + length)),
                  static_cast<int>(third - second - length)};
  env.check(traffic.gaps[1] > 0 && traffic.gaps[2] > 0, "bursts overlap");
  bench.build(traffic);
  env.check(bench.bursts[1].start == static_cast<size_t>(reset_position + second) &&
                bench.bursts[2].start == static_cast<size_t>(reset_position + third),
            "bursts not placed where the run aims them");
  bench.start(mode);

  env.run_until_position(static_cast<size_t>(reset_position));
  env.check(env.source.strobe_cycle.back() + 1 == env.cycle, "no strobe in the cycle before the reset count");
  env.tick();
  env.hard_reset(3);
  size_t after_reset = env.source.position();
  env.run(4 * static_cast<uint64_t>(delay) + static_cast<uint64_t>(phase));
  uint64_t since_strobe = env.cycle - env.source.strobe_cycle.back();
  std::printf("programming starts %llu cycles after a strobe\n", static_cast<unsigned long long>(since_strobe));
  // +globals writes DC_CFG, AGC_CFG and CLIP_CFG too, which change POWER_LOG2 and CLIP_LEVEL while samples
  // arrive, and +agc_enable then starts the loop with the reset values of AGC_CFG
  if (env.has_plusarg("globals")) {
    env.program_globals(bench.rx);
    if (env.has_plusarg("agc_enable")) {
      env.check(env.apb.write(OK_RX_AGC_CFG, OK_RX_AGC_CFG_RESET | OK_RX_FIELD_PUT(OK_RX_AGC_CFG_AGC_ENABLE, 1)),
                "AGC_CFG write");
    }
  } else {
    env.check(env.apb.write(OK_RX_AGC_GAIN, OK_RX_FIELD_PUT(OK_RX_AGC_GAIN_GAIN_INIT, RfAdc::kUnityIndex) |
                                               OK_RX_FIELD_PUT(OK_RX_AGC_GAIN_GAIN_MAX, 127)),
              "AGC_GAIN write");
  }
  env.program_bank(0, mode, bench.rx);
  env.commit(0);
  env.check(env.wait_bank_state(0, OK_RX_BANK_STATE_ACTIVE, 2000), "bank 0 never became ACTIVE");
  std::printf("reset at sample %zu, bank 0 ACTIVE at sample %zu\n", after_reset, env.source.position());
  env.check(env.source.position() + 300 < bench.bursts[1].start, "programming ran into burst B");

  const char *names[] = {"B", "C"};
  for (int b = 1; b <= 2; b++) {
    const PlacedBurst &placed = bench.bursts[b];
    env.run_until_position(placed.start + placed.burst.tx.size() + 2 * (mode.n() + mode.guard) + 300);
    compare_burst_status(env, std::string("after burst ") + names[b - 1]);
    env.compare_power_with_model(std::string("after burst ") + names[b - 1]);
  }
  bench.drain(4000);

  int complete = 0;
  auto &results = env.scoreboard.results;
  for (const auto &result : results) {
    if (result.matched >= 1 && result.last_seen && result.symbols == mode.nsym) complete++;
  }
  env.check(complete == 2, "bursts B and C received complete: " + std::to_string(complete));
  // a settling loop can raise detections that are rejected, which the model counts with the burst ids
  if (!env.has_plusarg("agc_enable")) {
    env.check(!results.empty() && results.back().burst_id == 1,
              "burst id of C " + std::to_string(results.empty() ? -1 : results.back().burst_id));
  }
  env.check(env.scoreboard.model_compared > 0, "no beat compared with the model");
  return 0;
}

// bursts held open under a held stream: BANK_STATUS at every detection against the bursts the testbench saw
// detected on each bank and the end markers that it saw leave
int test_open_count(Env &env) {
  Bench bench(env);
  bench.spec.snr_db = env.plusarg_double("snr", 35.0);
  bench.spec.taps = 1;
  // the one-tap burst stays well above this quality, and a search on noise mostly fails it
  bench.rx.peak_quality = static_cast<uint32_t>(env.plusarg("peak_quality", 0x1000));
  BurstMode mode = bench.base_mode();
  int trainings = static_cast<int>(env.plusarg("trainings", 24));
  int training_repeats = static_cast<int>(env.plusarg("training_repeats", 5));
  int spacing = static_cast<int>(env.plusarg("spacing", 150));
  int commit_after = static_cast<int>(env.plusarg("commit_after", 1));
  RxConfig rejecting = bench.rx;
  rejecting.peak_quality = 0xFFFF;

  PlacedBurst first;
  first.start = 400;
  first.burst = make_burst(mode, sts_pattern(mode.repeat, bench.rng), bench.rng);
  Burst training;
  training.mode = mode;
  training.mode.sts_repeats = training_repeats;
  auto sts_end = first.burst.tx.begin() + training_repeats * mode.repeat;
  training.tx.assign(first.burst.tx.begin(), sts_end);
  if (env.has_plusarg("late_path")) {
    // Silence before the long training puts its first path past the search limit Z, as in top.rearm, so
    // that the search fails whatever PEAK_QUALITY the bank has. The fall comes about +fall_late samples
    // after the short training.
    int n = mode.n();
    int margin = std::min(mode.repeat, (n - mode.repeat - mode.guard) / 4);
    int limit = (mode.guard + mode.repeat + margin + n) / 2;
    int fall_late = static_cast<int>(env.plusarg("fall_late", 8));
    int silence = (limit + n) / 2 - (mode.guard + mode.repeat + margin + 1) + fall_late;
    training.tx.insert(training.tx.end(), static_cast<size_t>(silence), cd());
    training.tx.insert(training.tx.end(), first.burst.tx.begin() + mode.sts_repeats * mode.repeat,
                       first.burst.tx.begin() + first.burst.lts_start + 2 * n);
  }
  size_t training_length = training.tx.size();
  std::vector<size_t> starts;
  size_t position = first.start + first.burst.tx.size() + 600;
  for (int t = 0; t < trainings; t++) {
    starts.push_back(position);
    position += training_length + static_cast<size_t>(spacing);
  }
  bench.stream = std::make_unique<Stream>(position + 3000, bench.spec);
  bench.stream->add_burst(first.burst, first.start, bench.rng);
  for (size_t start : starts) bench.stream->add_burst(training, start, bench.rng);
  bench.stream->add_noise(bench.rng);
  bench.bursts.push_back(first);
  env.scoreboard.generated = &bench.bursts;

  env.sink.set_policy(Backpressure::kHold);
  bench.start(mode);
#ifdef TB_MODEL
  env.model->hold_end_markers(true);
#endif
  env.program_bank(1, mode, rejecting);

  // bank of every detection seen, in detection order, which is also the order in which end markers leave
  std::vector<int> detection_bank;
  size_t seen = 0;
  int max_open = 0;
  auto closed_count = [&] {
    return bench.read(OK_RX_DONE_COUNT) + bench.read(OK_RX_ABORT_COUNT) + bench.read(OK_RX_REJECT_COUNT);
  };
  // Bank 1 is committed after detection commit_after, or halfway between the training that would make that
  // detection and the next one, since a design may hold detections at a bound of open bursts.
  bool committed = false;
  size_t commit_position = SIZE_MAX;
  if (commit_after >= 2 && commit_after - 2 < trainings) {
    commit_position = starts[commit_after - 2] + training_length + static_cast<size_t>(spacing / 2);
  }
  while (!env.source.done()) {
    env.tick();
    if (!committed && env.source.position() >= commit_position) {
      std::printf("bank 1 committed at sample %zu after %zu detections\n", env.source.position(),
                  detection_bank.size());
      env.commit(1);
      committed = true;
    }
    if (env.freeze_rises.size() == seen) continue;
    seen = env.freeze_rises.size();

    uint32_t status = 0;
    uint32_t closed = 0;
    for (int attempt = 0; attempt < 4; attempt++) {
      closed = closed_count();
      status = bench.read(OK_RX_BANK_STATUS);
      if (closed_count() == closed) break;
    }
    int detections = static_cast<int>(detection_bank.size()) + 1;
    int bank = committed ? 1 : 0;
    int active =
        static_cast<int>(field(status, OK_RX_BANK_STATUS_ACTIVE_BANK_MASK, OK_RX_BANK_STATUS_ACTIVE_BANK_SHIFT));
    char text[200];
    std::snprintf(text, sizeof(text), "detection %d: ACTIVE_BANK %d, expected bank %d (BANK_STATUS 0x%08x)", detections,
                  active, bank, status);
    env.check(active == bank && (status & OK_RX_BANK_STATUS_ACTIVE_VALID_MASK), text);
    detection_bank.push_back(bank);

    int open[2] = {0, 0};
    for (size_t d = 0; d < detection_bank.size(); d++) {
      if (d >= closed) open[detection_bank[d]]++;
    }
    for (int b = 0; b < 2; b++) {
      uint32_t reads = field(status, OK_RX_BANK_STATUS_OPEN_MASK(b), OK_RX_BANK_STATUS_OPEN_SHIFT(b));
      uint32_t state = bank_state(status, b);
      bool free_bit = status & OK_RX_BANK_STATUS_FREE_MASK(b);
      std::snprintf(text, sizeof(text),
                    "detection %d: BANK%d_OPEN %u, %d bursts opened on it and not closed (BANK_STATUS 0x%08x)",
                    detections, b, reads, open[b], status);
      env.check(reads == static_cast<uint32_t>(open[b]), text);
      std::snprintf(text, sizeof(text), "detection %d: bank %d in state %u with FREE %d and %d bursts open", detections,
                    b, state, free_bit, open[b]);
      env.check(open[b] == 0 || (state != OK_RX_BANK_STATE_FREE && state != OK_RX_BANK_STATE_STAGED && !free_bit),
                text);
      max_open = std::max(max_open, open[b]);
    }
    std::printf("detection %d at sample %zu: BANK_STATUS 0x%08x, open %d %d, closed %u\n", detections,
                env.source.position(), status, open[0], open[1], closed);
    std::fflush(stdout);
    if (!committed && detections == commit_after) {
      env.commit(1);
      committed = true;
    }
  }
  env.run(4000);

  // bank 0 still holds its first burst
  uint32_t status = bench.read(OK_RX_BANK_STATUS);
  char text[160];
  std::snprintf(text, sizeof(text), "bank 0 not DRAINING with its first burst open, BANK_STATUS 0x%08x", status);
  env.check(bank_state(status, 0) == OK_RX_BANK_STATE_DRAINING && !(status & OK_RX_BANK_STATUS_BANK0_FREE_MASK), text);
  env.check(!env.apb.write(OK_RX_BANK0_BASE + OK_RX_BANK_LLR_SCALE, static_cast<uint32_t>(bench.rx.llr_scale)),
            "LLR_SCALE write to bank 0 accepted with its bursts open");
  env.measures.push_back("open_count_most_open " + std::to_string(max_open));

  env.sink.set_policy(Backpressure::kNone);
#ifdef TB_MODEL
  env.model->hold_end_markers(false);
#endif
  env.run(20000);
  status = bench.read(OK_RX_BANK_STATUS);
  std::snprintf(text, sizeof(text),
                "BANK_STATUS 0x%08x once the stream drained, expected bank 0 FREE and bank 1 ACTIVE", status);
  env.check(bank_state(status, 0) == OK_RX_BANK_STATE_FREE && bank_state(status, 1) == OK_RX_BANK_STATE_ACTIVE &&
                (status & OK_RX_BANK_STATUS_BANK0_FREE_MASK) && (status & OK_RX_BANK_STATUS_OPEN_MASK(0)) == 0 &&
                (status & OK_RX_BANK_STATUS_OPEN_MASK(1)) == 0,
            text);
  compare_burst_status(env, "after the drain");
  env.check(static_cast<int>(bench.read(OK_RX_DETECT_COUNT)) == static_cast<int>(detection_bank.size()),
            "DETECT_COUNT against the detections seen at gain_freeze");
  bench.check_all_received(ber_limit_for(mode.constellation), false);
  return 0;
}

// banks 0 and 1 take turns as ACTIVE on noise, each with D 2 or 3 below the last, then a burst on the last one
int test_bank_turns(Env &env) {
  Bench bench(env);
  bench.spec.snr_db = env.plusarg_double("snr", 35.0);
  BurstMode mode = bench.base_mode();
  int lowest = static_cast<int>(env.plusarg("repeat_low", 100));
  int fixed_step = static_cast<int>(env.plusarg("step", 0));
  std::vector<int> repeats = {mode.repeat};
  while (true) {
    int step = fixed_step ? fixed_step : repeats.size() % 2 ? 2 : 3;
    if (repeats.back() - step < lowest) break;
    repeats.push_back(repeats.back() - step);
  }
  BurstMode last = mode;
  last.repeat = repeats.back();

  int dwell_max = static_cast<int>(env.plusarg("dwell", 300));
  Traffic traffic;
  traffic.lead = static_cast<int>(repeats.size()) * (dwell_max + 200) + 2000;
  traffic.modes = {last};
  traffic.gaps = {0};
  bench.build(traffic);
  bench.start(mode);

  for (size_t change = 1; change < repeats.size(); change++) {
    int bank = static_cast<int>(change % 2);
    if (change == 1) {
      BurstMode staged = mode;
      staged.repeat = repeats[1];
      env.program_bank(1, staged, bench.rx);
    } else {
      uint32_t value = OK_RX_FIELD_PUT(OK_RX_BANK_REPEAT_D, repeats[change]);
      env.check(env.apb.write(OK_RX_BANK_BASE(bank) + OK_RX_BANK_REPEAT, value),
                "REPEAT write to bank " + std::to_string(bank) + " refused");
    }
    env.commit(bank);
    std::printf("change %zu: COMMIT of bank %d with D %d at cycle %llu, DETECT_COUNT %u, BANK_STATUS 0x%08x\n",
                change, bank, repeats[change], static_cast<unsigned long long>(env.cycle),
                bench.read(OK_RX_DETECT_COUNT), bench.read(OK_RX_BANK_STATUS));
    std::fflush(stdout);
    env.check(env.wait_bank_state(bank, OK_RX_BANK_STATE_ACTIVE, 4000),
              "bank " + std::to_string(bank) + " with D " + std::to_string(repeats[change]) + " never became ACTIVE");
    std::printf("change %zu: bank %d with D %d ACTIVE by cycle %llu\n", change, bank, repeats[change],
                static_cast<unsigned long long>(env.cycle));
    std::fflush(stdout);
    env.run(4 * static_cast<uint64_t>(20 + bench.rng.below(dwell_max)));
    uint32_t status = bench.read(OK_RX_BANK_STATUS);
    env.check(bank_state(status, 1 - bank) == OK_RX_BANK_STATE_FREE,
              "bank replaced on an idle detector not FREE, BANK_STATUS " + std::to_string(status));
  }
  std::printf("%zu changes of D from %d to %d, done at sample %zu, burst at %zu\n", repeats.size() - 1, repeats.front(),
              repeats.back(), env.source.position(), bench.bursts[0].start);
  env.check(env.source.position() + 4 * static_cast<size_t>(last.repeat) < bench.bursts[0].start,
            "the bank changes ran into the burst");

  bench.drain(6000);
  bench.check_all_received(ber_limit_for(mode.constellation));
  bench.check_last_burst(0, OK_RX_END_KIND_DONE, mode.nsym, static_cast<int>((repeats.size() - 1) % 2));
  return 0;
}

// rst_n low for one cycle, or +reset_cycles, while a burst is in its plateau, then the next burst in full
int test_short_reset(Env &env) {
  Bench bench(env);
  bench.spec.snr_db = 35.0;
  bench.spec.taps = 1;
  BurstMode mode = bench.base_mode();
  int after = static_cast<int>(env.plusarg("after", 200));
  int reset_cycles = static_cast<int>(env.plusarg("reset_cycles", 1));
  Traffic traffic = repeat_traffic(mode, 2, 0, 0, bench.rng);
  traffic.gaps[1] = static_cast<int>(env.plusarg("gap", 2000));
  bench.build(traffic);
  bench.start(mode);

  const PlacedBurst &placed = bench.bursts[0];
  bool detected = wait_for(
      env, [&] { return env.top->gain_freeze || env.source.position() > placed.start + placed.burst.lts_start; },
      UINT64_MAX / 2);
  detected = detected && env.top->gain_freeze;
  env.check(detected, "burst 0 not detected");
  // gain_freeze follows the detection by one cycle
  env.run(static_cast<uint64_t>(after - 1));
  env.hard_reset(reset_cycles);

  // first cycle after the reset: a strobe and the setup phase of a read
  size_t reset_position = env.source.position();
  env.source.strobe_next_cycle();
  bool error = false;
  uint32_t id = env.apb.read(OK_RX_ID, &error);
  env.check(id == OK_RX_ID_RESET && !error, "ID read in the first cycle after the reset");
  env.check(env.source.accepted >= 1, "strobe in the first cycle after the reset not counted");
  env.check(env.top->gain_freeze == 0, "gain_freeze high after the reset");
  env.check(bench.read(OK_RX_DETECT_COUNT) == 0, "DETECT_COUNT not cleared by rst_n");
  uint32_t status = bench.read(OK_RX_BANK_STATUS);
  env.check((status & (OK_RX_BANK_STATUS_ACTIVE_VALID_MASK | OK_RX_BANK_STATUS_BANK0_STATE_MASK |
                       OK_RX_BANK_STATUS_BANK1_STATE_MASK)) == 0,
            "BANK_STATUS after rst_n: " + std::to_string(status));

  env.program_held(0, mode, bench.rx);
  env.check(env.source.position() + 200 < bench.bursts[1].start, "the reset ran into burst 1");

  // the rest of the cut training can be detected again, so burst 0 may come through as well
  bench.drain(6000);
  compare_burst_status(env, "after the drain");
  auto &results = env.scoreboard.results;
  bool complete = !results.empty() && results.back().matched == 1 && results.back().last_seen &&
                  results.back().symbols == mode.nsym;
  env.check(complete, "burst 1 not received complete after the reset");
  int last_id = static_cast<int>(results.size()) - 1;
  if (!results.empty()) {
    env.check(results.back().burst_id == last_id, "burst id of burst 1 after rst_n " +
                                                      std::to_string(results.back().burst_id) + ", expected " +
                                                      std::to_string(last_id));
  }
  bench.check_last_burst(last_id, OK_RX_END_KIND_DONE, mode.nsym, 0);
  bench.check_first_path(1, reset_position, 0);
  return 0;
}

const bool registered = [] {
  extra_tests()["agc_floor"] = test_agc_floor;
  extra_tests()["restart_after_reset"] = test_restart_after_reset;
  extra_tests()["open_count"] = test_open_count;
  extra_tests()["bank_turns"] = test_bank_turns;
  extra_tests()["short_reset"] = test_short_reset;
  return true;
}();

}  // namespace

}  // namespace tb
