#include <algorithm>
#include <cmath>
#include <cstdio>
#include <string>
#include <vector>

#include "tb_bench.h"
#include "tb_sync.h"

namespace tb {

namespace {

constexpr int kTrainingRepeats = 5;

void add_time_loop(RxConfig &rx) {
  rx.time_loop = true;
  rx.loop_gain |= OK_RX_FIELD_PUT(OK_RX_BANK_LOOP_GAIN_TIME_KP, 3) | OK_RX_FIELD_PUT(OK_RX_BANK_LOOP_GAIN_TIME_KI, 8);
}

// the word is drawn from its length alone, so every run of one length sends the same chips
void add_words(Env &env, BurstMode &mode, RxConfig &rx, int length, int period) {
  Rng rng("alias.word", static_cast<uint64_t>(length));
  SyncWord word = draw_sync_word(env, length, rng);
  mode.sync_chips = word.chips;
  mode.sync_period = period;
  mode.chip_amplitude = env.plusarg_double("chip_amp", 2.0);
  rx.sync_matrix = sync_matrix(word, mode);
  rx.sync_refresh = static_cast<int>(env.plusarg("refresh", 1));
  rx.avg_weight = static_cast<int>(env.plusarg("weight", 0));
  rx.sync_change_shift = static_cast<int>(env.plusarg("change", 0));
}

uint32_t open_count(uint32_t status) {
  return field(status, OK_RX_BANK_STATUS_BANK0_OPEN_MASK, OK_RX_BANK_STATUS_BANK0_OPEN_SHIFT) +
         field(status, OK_RX_BANK_STATUS_BANK1_OPEN_MASK, OK_RX_BANK_STATUS_BANK1_OPEN_SHIFT);
}

// polls a counter every 32 cycles until it reaches a value or the cycle limit passes
bool wait_count(Env &env, uint32_t addr, uint32_t value, uint64_t cycles) {
  uint64_t end = env.cycle + cycles;
  while (env.cycle < end) {
    if (env.apb.read(addr) >= value) return true;
    env.run(32);
  }
  return env.apb.read(addr) >= value;
}

// model beats never carried by the stream
long model_beats_left(Env &env) {
  long left = 0;
#ifdef TB_MODEL
  okm::Beat beat;
  while (env.model && env.model->pop_beat(beat)) {
    if (left++ == 0) {
      std::printf("first model beat never carried: burst %u symbol %u data %016llx user %08x\n", beat.user & 0xFF,
                  (beat.user >> 8) & 0xFFFF, static_cast<unsigned long long>(beat.data), beat.user);
    }
  }
#else
  (void)env;
#endif
  return left;
}

void compare_sync_counts(Env &env) {
#ifdef TB_MODEL
  for (uint32_t addr : {OK_RX_SYNC_FOUND_COUNT, OK_RX_SYNC_MISSED_COUNT, OK_RX_BURST_SYNC}) {
    uint32_t got = env.apb.read(addr);
    uint32_t expected = env.model->apb_read(addr);
    char text[128];
    std::snprintf(text, sizeof(text), "sync register 0x%03x reads 0x%08x, reference model 0x%08x", addr, got, expected);
    env.check(got == expected, text);
  }
#else
  (void)env;
#endif
}

// burst 1 on bank 0, then short trainings that bank 1 rejects until the burst id has wrapped, so that
// burst 2, again on bank 0, carries the id of burst 1, and burst 3 of the same mode after noise
int test_id_wrap(Env &env) {
  Bench bench(env);
  bench.spec.snr_db = env.plusarg_double("snr", 35.0);
  bench.spec.taps = static_cast<int>(env.plusarg("taps", 4));
  BurstMode mode = bench.base_mode();
  mode.nsym = static_cast<int>(env.plusarg("nsym", 9));
  bench.rx.backoff = static_cast<int>(env.plusarg("backoff", 2));
  add_time_loop(bench.rx);
  int length = static_cast<int>(env.plusarg("sync_len", 0));
  if (length > 0) add_words(env, mode, bench.rx, length, static_cast<int>(env.plusarg("sync_period", 1)));

  // bursts 2 and 3 with other smoothing and back-off, written to bank 0 while it is FREE
  bool restage = env.has_plusarg("restage");
  RxConfig later_rx = bench.rx;
  if (restage) {
    later_rx.smooth = !bench.rx.smooth;
    later_rx.smooth_coef = static_cast<uint32_t>(env.plusarg("smooth_coef_b", 0x08102880));
    later_rx.backoff = static_cast<int>(env.plusarg("backoff_b", 6));
  }

  // bank 1 rejects every detection, by its search or, with +timeout, by a fall dwell past DET_TIMEOUT
  BurstMode training_mode = mode;
  RxConfig training_rx = bench.rx;
  training_rx.peak_quality = 0xFFFF;
  if (!env.has_plusarg("bank1_words")) {
    training_mode.sync_chips.clear();
    training_mode.sync_period = 0;
    training_rx.sync_matrix.clear();
  }
  bool timeout = env.has_plusarg("timeout");
  if (timeout) {
    training_rx.timeout = static_cast<int>(env.plusarg("timeout", 96));
    training_rx.fall = 400;
  }

  // stream
  int trainings = static_cast<int>(env.plusarg("trainings", 255));
  size_t spacing = static_cast<size_t>(env.plusarg("training_gap", 300));
  size_t lead = 3000;
  size_t gap = 2000;
  size_t noise = static_cast<size_t>(env.plusarg("noise", 6000));
  std::vector<cd> sts = sts_pattern(mode.repeat, bench.rng);
  Burst training = make_burst(training_mode, sts, bench.rng);
  training.tx.resize(static_cast<size_t>(kTrainingRepeats * mode.repeat));
  std::vector<Burst> bursts;
  for (int b = 0; b < 3; b++) bursts.push_back(make_burst(mode, sts, bench.rng));
  if (restage) {
    // burst 2 at a lower SNR, so its own smoothing matters
    double scale = std::pow(10.0, (env.plusarg_double("snr_b", 18.0) - bench.spec.snr_db) / 20.0);
    for (auto &sample : bursts[1].tx) sample *= scale;
  }
  size_t total = lead + 3 * bursts[0].tx.size() + 2 * gap + trainings * (training.tx.size() + spacing) + noise + 4000;
  bench.stream = std::make_unique<Stream>(total, bench.spec);
  size_t position = lead;
  auto place = [&](const Burst &burst) {
    PlacedBurst placed;
    placed.start = position;
    placed.burst = burst;
    bench.stream->add_burst(burst, position, bench.rng);
    position += burst.tx.size();
    bench.bursts.push_back(placed);
  };
  place(bursts[0]);
  position += gap;
  size_t trainings_start = position;
  for (int t = 0; t < trainings; t++) {
    bench.stream->add_burst(training, position, bench.rng);
    position += training.tx.size() + spacing;
  }
  position += gap;
  place(bursts[1]);
  position += noise;
  place(bursts[2]);
  bench.stream->add_noise(bench.rng);
  env.scoreboard.generated = &bench.bursts;
  env.scoreboard.backoff = bench.rx.backoff;
  std::printf("bursts at %zu, %zu and %zu, %d trainings from %zu every %zu samples\n", bench.bursts[0].start,
              bench.bursts[1].start, bench.bursts[2].start, trainings, trainings_start, training.tx.size() + spacing);

  uint64_t bound = 4ull * total * 9 / 8 + 200000;
  env.watchdog = std::max(env.watchdog, bound);
  bench.start(mode);
  env.program_bank(1, training_mode, training_rx);

  // bank 1 committed once burst 1 is detected, in force from its re-arm
  const PlacedBurst &first = bench.bursts[0];
  env.run_until_position(first.start + first.burst.lts_start);
  env.check(env.top->gain_freeze == 1, "burst 1 not detected before bank 1 is committed");
  env.commit(1);
  env.check(env.wait_bank_state(0, OK_RX_BANK_STATE_FREE, 100000), "bank 0 never FREE after burst 1");
  if (restage) env.program_bank(0, mode, later_rx);
  env.check(env.source.position() < trainings_start, "bank 0 restaged after the trainings began");

  // bank 0 committed again after the last training's detection
  uint32_t detections = 1 + static_cast<uint32_t>(trainings);
  bool detected = wait_count(env, OK_RX_DETECT_COUNT, detections, 4ull * (bench.bursts[1].start - env.source.position()));
  env.check(detected, "DETECT_COUNT never reached " + std::to_string(detections) + " before burst 2");
  env.commit(0);
  env.check(env.source.position() + 200 < bench.bursts[1].start, "bank 0 committed too close to burst 2");
  env.scoreboard.split_next = (1 + trainings) % 256 == 0;

  // a receiver that hangs never counts three bursts done, and the wait ends at its cycle limit
  env.run_until_position(bench.stream->size());
  bool done = wait_count(env, OK_RX_DONE_COUNT, 3, 40000);
  env.run(2000);
  env.check(done, "DONE_COUNT " + std::to_string(bench.read(OK_RX_DONE_COUNT)) + " of 3, 40,000 cycles after the input ended");
  env.compare_status_with_model();
  compare_burst_status(env, "after burst 3");
  compare_sync_counts(env);

  bench.check_all_received(env.plusarg_double("ber", ber_limit_for(mode.constellation)));
  uint32_t rejected = bench.read(OK_RX_REJECT_COUNT);
  env.check(rejected == static_cast<uint32_t>(trainings),
            "REJECT_COUNT " + std::to_string(rejected) + ", trainings sent " + std::to_string(trainings));
  env.check(bench.read(OK_RX_DETECT_COUNT) == detections + 2, "DETECT_COUNT not trainings + 3");
  env.check(bench.read(OK_RX_OVERRUN_COUNT) == 0, "OVERRUN_COUNT not zero");
#ifdef TB_MODEL
  if (timeout) {
    // a timeout at sample T resumes at T + 17, a search rejection at c0 + N + 111
    std::vector<uint32_t> found = env.model->detect_indices();
    std::vector<uint32_t> resumes = env.model->resume_indices();
    int timed_out = 0;
    for (uint32_t detection : found) {
      uint32_t resume = detection + static_cast<uint32_t>(training_rx.timeout) + 17;
      timed_out += std::count(resumes.begin(), resumes.end(), resume) > 0;
    }
    env.check(timed_out == trainings, "trainings rejected by DET_TIMEOUT in the model: " + std::to_string(timed_out));
  }
#endif
  uint32_t status = bench.read(OK_RX_BANK_STATUS);
  char text[96];
  std::snprintf(text, sizeof(text), "bursts still open at the end, BANK_STATUS 0x%08x", status);
  env.check(open_count(status) == 0, text);

  // the run is only about the wrap when burst 2 carries the id of burst 1
  std::vector<int> ids;
  for (const auto &result : env.scoreboard.results) ids.push_back(result.burst_id);
  int wrapped = (1 + trainings) & 0xFF;
  std::vector<int> expected = {0, wrapped, (wrapped + 1) & 0xFF};
  std::string line = "burst ids on the stream:";
  for (int id : ids) line += " " + std::to_string(id);
  std::printf("%s\n", line.c_str());
  env.check(ids == expected, line + ", expected 0 " + std::to_string(expected[1]) + " " + std::to_string(expected[2]));
  bench.check_last_burst(expected[2], OK_RX_END_KIND_DONE, mode.nsym, 0);
  long left = model_beats_left(env);
  env.check(left == 0, std::to_string(left) + " model beats never left the stream");
  if (env.failures) bench.report();
  return 0;
}

// burst A, burst B a few samples after it and burst C later, with the stream held from A's data on
// until the ring overruns in B, before its first symbol
int test_stall_abort(Env &env) {
  Bench bench(env);
  bench.spec.snr_db = env.plusarg_double("snr", 35.0);
  bench.spec.taps = static_cast<int>(env.plusarg("taps", 4));
  BurstMode mode = bench.base_mode();
  mode.nsym = static_cast<int>(env.plusarg("nsym", 3));
  bench.rx.backoff = static_cast<int>(env.plusarg("backoff", 2));
  add_words(env, mode, bench.rx, static_cast<int>(env.plusarg("sync_len", 63)),
            static_cast<int>(env.plusarg("sync_period", 1)));

  Traffic traffic;
  traffic.modes = {mode, mode, mode};
  traffic.gaps = {0, static_cast<int>(env.plusarg("gap", 0)), static_cast<int>(env.plusarg("gap_c", 2000))};
  traffic.tail = 9000;
  bench.build(traffic);
  env.watchdog = std::max<uint64_t>(env.watchdog, 4ull * bench.stream->size() * 9 / 8 + 200000);
  env.scoreboard.allow_model_resync = true;
  bench.start(mode);

  const PlacedBurst &a = bench.bursts[0];
  env.run_until_position(a.start + a.burst.lts_start + 2 * mode.n());
  uint64_t hold = env.plusarg("hold", 27000);
  std::printf("stream held from cycle %llu for %llu cycles\n", static_cast<unsigned long long>(env.cycle),
              static_cast<unsigned long long>(hold));
  env.sink.set_policy(Backpressure::kHold);
  uint64_t release = env.cycle + hold;
  uint32_t overruns = 0;
  uint32_t detections = bench.read(OK_RX_DETECT_COUNT);
  while (env.cycle < release + 4000) {
    env.run(32);
    if (env.cycle >= release) env.sink.set_policy(Backpressure::kNone);
    uint32_t now = bench.read(OK_RX_OVERRUN_COUNT);
    uint32_t detected = bench.read(OK_RX_DETECT_COUNT);
    if (now != overruns || detected != detections) {
      std::printf("cycle %llu, sample %zu: OVERRUN_COUNT %u DETECT_COUNT %u\n", static_cast<unsigned long long>(env.cycle),
                  env.source.position(), now, detected);
    }
    overruns = now;
    detections = detected;
  }

  env.run_until_position(bench.stream->size());
  bool done = wait_count(env, OK_RX_DONE_COUNT, 2, 40000);
  env.run(2000);
  env.check(done, "DONE_COUNT " + std::to_string(bench.read(OK_RX_DONE_COUNT)) + " of 2, 40,000 cycles after the input ended");

  auto &results = env.scoreboard.results;
  env.check(bench.read(OK_RX_OVERRUN_COUNT) == 1, "OVERRUN_COUNT not 1");
  env.check(bench.read(OK_RX_ABORT_COUNT) == 1, "ABORT_COUNT not 1");
  uint32_t info = bench.read(OK_RX_ABORT_INFO);
  char text[96];
  std::snprintf(text, sizeof(text), "ABORT_INFO 0x%08x, expected burst B (id 1) with no symbol delivered", info);
  env.check(info == OK_RX_FIELD_PUT(OK_RX_ABORT_INFO_BURST_ID, 1), text);
  bool shape = results.size() == 2 && results[0].matched == 0 && results[1].matched == 2;
  for (const auto &result : results) shape = shape && result.last_seen && result.symbols == mode.nsym;
  env.check(shape, "the stream did not carry bursts A and C whole and nothing of B");

  // the model has no overrun, so B's beats are the ones it drops, all of them
  long beats = static_cast<long>(mode.nsym) * static_cast<long>(mode.layout.data_bins.size());
  env.check(env.scoreboard.model_dropped == beats, "model beats skipped " + std::to_string(env.scoreboard.model_dropped) +
                                                       ", burst B has " + std::to_string(beats));
  long left = model_beats_left(env);
  env.check(left == 0, std::to_string(left) + " model beats never left the stream");
  bench.check_last_burst(2, OK_RX_END_KIND_DONE, mode.nsym, 0);
  if (env.failures) bench.report();
  return 0;
}

// the whole channel moves at a word with the time loop on, so the windows move at that word's slot
int test_window_step(Env &env) {
  Bench bench(env);
  bench.spec.snr_db = env.plusarg_double("snr", 35.0);
  bench.spec.taps = static_cast<int>(env.plusarg("taps", 4));
  BurstMode mode = bench.base_mode();
  add_time_loop(bench.rx);
  add_words(env, mode, bench.rx, static_cast<int>(env.plusarg("sync_len", 42)),
            static_cast<int>(env.plusarg("sync_period", 2)));
  mode.sync_jump = static_cast<int>(static_cast<int64_t>(env.plusarg("jump", static_cast<uint64_t>(-3))));
  mode.sync_jump_word = static_cast<int>(env.plusarg("jump_word", 2));
  int count = static_cast<int>(env.plusarg("bursts", 2));
  Traffic traffic = repeat_traffic(mode, count, 300, 600, bench.rng);
  bench.build(traffic);
  env.watchdog = std::max<uint64_t>(env.watchdog, 4ull * bench.stream->size() * 9 / 8 + 200000);
  bench.start(mode);
  std::printf("N %d G %d L %zu K %d J %d, word %d moved by %d samples\n", mode.n(), mode.guard, mode.sync_chips.size(),
              mode.sync_period, refresh_offset(mode), mode.sync_jump_word, mode.sync_jump);

  // stream held for +stall cycles from data symbol stall_at of burst 0
  uint64_t stall = env.plusarg("stall", 0);
  if (stall > 0) {
    const PlacedBurst &placed = bench.bursts[0];
    int symbol = static_cast<int>(env.plusarg("stall_at", 6));
    env.run_until_position(placed.start + placed.burst.symbol_end[symbol]);
    env.sink.set_policy(Backpressure::kHold);
    env.run(stall);
    env.sink.set_policy(Backpressure::kNone);
    std::printf("stream held for %llu cycles from data symbol %d\n", static_cast<unsigned long long>(stall), symbol);
    env.check(bench.read(OK_RX_OVERRUN_COUNT) == 0, "the stall overran the ring");
  }

  env.run_until_position(bench.stream->size());
  bool done = wait_count(env, OK_RX_DONE_COUNT, static_cast<uint32_t>(count), 40000);
  env.run(2000);
  env.check(done, "DONE_COUNT " + std::to_string(bench.read(OK_RX_DONE_COUNT)) + " of " + std::to_string(count) +
                      ", 40,000 cycles after the input ended");
  env.compare_status_with_model();
  compare_burst_status(env, "after the last burst");
  compare_sync_counts(env);
  // window starts against the sent symbols, and the bit errors of each symbol
  for (size_t b = 0; b < bench.bursts.size(); b++) {
    const PlacedBurst &placed = bench.bursts[b];
    std::string line;
    for (const auto &window : env.data_windows) {
      if (window.burst_id != static_cast<int>(b) || window.symbol >= mode.nsym) continue;
      size_t truth = placed.start + static_cast<size_t>(placed.burst.symbol_end[window.symbol]) + 1 - mode.n();
      line += " " + std::to_string(static_cast<int32_t>(window.start + bench.rx.backoff - truth));
    }
    std::printf("burst %zu window offsets by data symbol:%s\n", b, line.c_str());
  }
  for (const auto &result : env.scoreboard.results) {
    std::printf("burst id %d bit errors by symbol:", result.burst_id);
    for (long errors : result.symbol_errors) std::printf(" %ld", errors);
    std::printf("\n");
  }

  // symbols read between the move and its correction carry errors, so the model alone decides the values
  bench.check_all_received(env.plusarg_double("ber", 0.3));
  long left = model_beats_left(env);
  env.check(left == 0, std::to_string(left) + " model beats never left the stream");
  if (env.failures) bench.report();
  return 0;
}

const bool registered = [] {
  extra_tests()["id_wrap"] = test_id_wrap;
  extra_tests()["stall_abort"] = test_stall_abort;
  extra_tests()["window_step"] = test_window_step;
  return true;
}();

}  // namespace

}  // namespace tb
