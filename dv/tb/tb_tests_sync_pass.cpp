#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "tb_bench.h"
#include "tb_sync.h"

namespace tb {

namespace {

constexpr int kTail = 3000;

uint32_t bank_state(uint32_t status, int bank) {
  return field(status, OK_RX_BANK_STATUS_STATE_MASK(bank), OK_RX_BANK_STATUS_STATE_SHIFT(bank));
}

// the rate rule of sync-word mode at 20 MSps, per group of K data symbols and one word
void rate_rule(const BurstMode &mode, long &fft, long &input) {
  long n = mode.n();
  fft = 2 * n * mode.sync_period + 2 * n;
  input = 4 * (static_cast<long>(mode.sync_period) * (n + mode.guard) + static_cast<long>(mode.sync_chips.size()));
}

// a value drawn from the seed unless the run names it
int pick(Env &env, const std::string &name, int drawn, bool sweep) {
  return sweep && !env.has_plusarg(name) ? drawn : static_cast<int>(env.plusarg(name, static_cast<uint64_t>(drawn)));
}

struct Moment {
  uint64_t cycle = 0;
  size_t position = 0;
  bool seen = false;
};

void note(Env &env, Moment &moment) {
  if (moment.seen) return;
  moment.seen = true;
  moment.cycle = env.cycle;
  moment.position = env.source.position();
}

void print_moment(const char *name, const Moment &moment) {
  if (!moment.seen) {
    std::printf("  %s: never\n", name);
    return;
  }
  std::printf("  %s: cycle %llu, %zu samples accepted\n", name, static_cast<unsigned long long>(moment.cycle),
              moment.position);
}

// The first read of OVERRUN_COUNT that moves gives the overrun to within the polling interval, and the
// reads change nothing in the block. A missed word is only noted, since the model decides which words count.
struct OverrunWatch {
  Moment first;
  Moment missed;
  uint32_t count = 0;
  void poll(Env &env) {
    uint32_t now = env.apb.read(OK_RX_OVERRUN_COUNT);
    if (now != count) {
      note(env, first);
      env.check(false, "OVERRUN_COUNT moved to " + std::to_string(now) + " with " +
                           std::to_string(env.source.position()) + " samples accepted");
    }
    count = now;
    if (!missed.seen && env.apb.read(OK_RX_SYNC_MISSED_COUNT) != 0) note(env, missed);
  }
  void run(Env &env, uint64_t cycles) {
    uint64_t end = env.cycle + cycles;
    while (env.cycle < end) {
      env.run(29);
      poll(env);
    }
  }
};

// A 2,048-point burst A on bank 0, a sync-word burst Y on bank 1 right behind it, committed during A's
// long training, then bank 0 committed again in A's mode once it reads FREE and a burst W in that mode.
// Every burst must be received in full and equal to the model, with no overrun.
int test_sync_pass(Env &env) {
  Bench bench(env);
  bench.spec.snr_db = env.plusarg_double("snr", 35.0);
  bench.spec.taps = static_cast<int>(env.plusarg("taps", 1));
  bool sweep = env.has_plusarg("sweep");
  Rng draw("sync_pass.sweep", env.seed);

  // A and W
  BurstMode large;
  large.layout = default_layout(11, bench.rng);
  large.guard = 512;
  large.repeat = 16;
  large.sts_repeats = 6;
  large.nsym = 2;
  large.constellation = 0;
  large.two_ant = true;

  // Y
  BurstMode small;
  small.layout = default_layout(6, bench.rng);
  small.guard = static_cast<int>(env.plusarg("guard", 0));
  small.repeat = 16;
  small.sts_repeats = 10;
  small.constellation = static_cast<int>(env.plusarg("const", 2));
  small.two_ant = env.plusarg("antennas", 2) == 2;
  small.sts_repeats = static_cast<int>(env.plusarg("y_repeats", static_cast<uint64_t>(small.sts_repeats)));
  small.sync_period = pick(env, "sync_period", sweep ? 1 + draw.below(8) : 3, sweep);
  int length = pick(env, "sync_len", sweep ? 31 + draw.below(225) : 31, sweep);
  int offset = pick(env, "w_after_active", sweep ? 15 + draw.below(101) : -1, sweep);
  small.chip_amplitude = 2.0;

  // a drawn mode keeps Y short enough to end before bank 0 can return, so that W's acquisition pass can
  // meet Y's last words
  constexpr int kShortY = 1900;
  auto y_length = [&](int nsym) {
    return small.sts_repeats * small.repeat + small.guard + 2 * small.n() + nsym * (small.n() + small.guard) +
           (nsym - 1) / small.sync_period * length;
  };
  int nsym = 18;
  while (sweep && nsym > small.sync_period + 2 && y_length(nsym) > kShortY) nsym--;
  small.nsym = pick(env, "nsym", nsym, true);
  Rng word_rng("sync_pass.word", env.seed);
  SyncWord word = draw_sync_word(env, length, word_rng);
  small.sync_chips = word.chips;

  RxConfig small_rx = bench.rx;
  small_rx.first_path_ratio_u8 = static_cast<int>(env.plusarg("ratio", 127));
  small_rx.backoff = 0;
  small_rx.time_loop = true;
  small_rx.freq_loop = false;
  small_rx.loop_gain =
      OK_RX_FIELD_PUT(OK_RX_BANK_LOOP_GAIN_TIME_KP, 3) | OK_RX_FIELD_PUT(OK_RX_BANK_LOOP_GAIN_TIME_KI, 8);
  small_rx.sync_refresh = static_cast<int>(env.plusarg("refresh", 2));
  recommended(length, small.chip_amplitude, small_rx.avg_weight, small_rx.sync_change_shift);
  small_rx.sync_quality = 0x0400;
  small_rx.sync_matrix = sync_matrix(word, small);

  // W in A's mode unless the run names its guard or antennas, and X, a second burst in Y's mode between Y and W
  BurstMode late = large;
  late.guard = static_cast<int>(env.plusarg("w_guard", static_cast<uint64_t>(large.guard)));
  late.two_ant = env.plusarg("w_antennas", 2) == 2;
  bool late_differs = late.guard != large.guard || late.two_ant != large.two_ant;
  bool with_x = env.has_plusarg("x_gap");
  bool after_previous = env.has_plusarg("w_after");
  int count = with_x ? 4 : 3;
  int w_index = count - 1;

  long fft = 0;
  long input = 0;
  rate_rule(small, fft, input);
  int slot = refresh_offset(small);
  std::printf("Y: N %d G %d L %d K %d R %d antennas %d nsym %d words %d J %d, rate rule %ld FFT cycles against %ld "
              "cycles of input\n",
              small.n(), small.guard, length, small.sync_period, small_rx.sync_refresh, small.two_ant ? 2 : 1,
              small.nsym, small.sync_words(), slot, fft, input);
  env.check(fft <= input, "Y breaks the rate rule of sync-word mode, so an overrun would be allowed");

  // W sits either a fixed number of noise samples after Y, or offset samples after the first read of
  // BANK_STATUS that shows bank 0 ACTIVE again, added to the stream once that read is made
  bool placed_late = offset >= 0;
  Traffic traffic;
  traffic.lead = static_cast<int>(env.plusarg("lead", 300));
  traffic.modes = {large, small};
  traffic.gaps = {0, static_cast<int>(env.plusarg("y_gap", 1))};
  if (with_x) {
    traffic.modes.push_back(small);
    traffic.gaps.push_back(static_cast<int>(env.plusarg("x_gap", 16)));
  }
  if (!placed_late) {
    traffic.modes.push_back(late);
    traffic.gaps.push_back(static_cast<int>(after_previous ? env.plusarg("w_after", 0) : env.plusarg("w_gap", 453)));
  }
  size_t large_length = static_cast<size_t>(large.sts_repeats * large.repeat + large.guard + 2 * large.n() +
                                           large.nsym * (large.n() + large.guard));
  traffic.tail = placed_late ? static_cast<int>(large_length) + kTail + 12000 : kTail;
  bench.build(traffic);
  Burst late_burst;
  if (placed_late) late_burst = make_burst(late, bench.sts_by_repeat[late.repeat], bench.rng);
  std::vector<BurstMode> modes = {large, small, late};
  std::vector<RxConfig> configs = {bench.rx, small_rx, bench.rx};
  if (with_x) {
    modes.insert(modes.begin() + 2, small);
    configs.insert(configs.begin() + 2, small_rx);
  }

  env.scoreboard.measure_latency = true;
  bench.start(large);

  // bank 1 staged and committed during A's long training
  size_t a_start = bench.bursts[0].start;
  size_t a_lts = a_start + bench.bursts[0].burst.lts_start;
  size_t y_start = bench.bursts[1].start;
  size_t y_end = y_start + bench.bursts[1].burst.tx.size();
  env.run_until_position(a_lts);
  env.check(env.top->gain_freeze == 1, "burst A not detected before bank 1 was staged");
  env.program_bank(1, small, small_rx);
  env.commit(1);
  Moment committed;
  note(env, committed);
  uint32_t status = env.apb.read(OK_RX_BANK_STATUS);
  env.check(bank_state(status, 1) == OK_RX_BANK_STATE_COMMITTED,
            "bank 1 not COMMITTED during A, BANK_STATUS " + std::to_string(status));
  env.check(env.source.position() < a_lts + 2 * static_cast<size_t>(large.n()),
            "COMMIT 1 completed after A's long training");

  // bank 1 ACTIVE at A's boundary, then bank 0 FREE once A's end marker has left, then COMMIT 0 at once
  Moment bank1_active;
  Moment bank0_free;
  Moment bank0_committed;
  Moment bank0_active;
  OverrunWatch overruns;
  size_t give_up = y_end + 20000;
  while (!bank0_free.seen && env.source.position() < give_up && !env.source.done()) {
    overruns.poll(env);
    status = env.apb.read(OK_RX_BANK_STATUS);
    if (bank_state(status, 1) == OK_RX_BANK_STATE_ACTIVE) note(env, bank1_active);
    if (bank_state(status, 0) == OK_RX_BANK_STATE_FREE) note(env, bank0_free);
  }
  env.check(bank1_active.seen, "bank 1 never read ACTIVE after A");
  env.check(bank0_free.seen, "bank 0 never read FREE after A, by sample " + std::to_string(env.source.position()));
  // bank 0 still holds A's registers and tables, and a commit of a FREE bank is carried out like that of a
  // STAGED one, so COMMIT 0 alone brings A's mode back
  if (bank0_free.seen) {
    // only GUARD and MODE differ from A's bank, and the writes stage the FREE bank
    if (late_differs) {
      uint32_t base = OK_RX_BANK_BASE(0);
      env.check(env.apb.write(base + OK_RX_BANK_GUARD, OK_RX_FIELD_PUT(OK_RX_BANK_GUARD_G, late.guard)),
                "bank 0 GUARD write refused");
      env.check(env.apb.write(base + OK_RX_BANK_MODE,
                              OK_RX_FIELD_PUT(OK_RX_BANK_MODE_LOG2N, late.layout.log2n) |
                                  OK_RX_FIELD_PUT(OK_RX_BANK_MODE_TWO_ANT, late.two_ant) |
                                  OK_RX_FIELD_PUT(OK_RX_BANK_MODE_CONSTELLATION, late.constellation) |
                                  OK_RX_FIELD_PUT(OK_RX_BANK_MODE_FREQ_LOOP_EN, bench.rx.freq_loop) |
                                  OK_RX_FIELD_PUT(OK_RX_BANK_MODE_TIME_LOOP_EN, bench.rx.time_loop) |
                                  OK_RX_FIELD_PUT(OK_RX_BANK_MODE_SMOOTH_EN, bench.rx.smooth)),
                "bank 0 MODE write refused");
    }
    env.commit(0);
    note(env, bank0_committed);
    while (!bank0_active.seen && env.source.position() < give_up && !env.source.done()) {
      overruns.poll(env);
      if (bank_state(env.apb.read(OK_RX_BANK_STATUS), 0) == OK_RX_BANK_STATE_ACTIVE) note(env, bank0_active);
    }
    env.check(bank0_active.seen, "bank 0 never read ACTIVE after its commit");
  }

  // W
  size_t w_start = 0;
  if (placed_late) {
    w_start = (bank0_active.seen ? bank0_active.position : env.source.position()) + static_cast<size_t>(offset);
    env.check(w_start + late_burst.tx.size() + kTail <= bench.stream->size(),
              "W at sample " + std::to_string(w_start) + " does not fit the stream");
    w_start = std::min(w_start, bench.stream->size() - late_burst.tx.size() - kTail);
    Rng channel_rng("sync_pass.w_channel", env.seed);
    bench.stream->add_burst(late_burst, w_start, channel_rng);
    PlacedBurst placed;
    placed.start = w_start;
    placed.burst = late_burst;
    bench.bursts.push_back(std::move(placed));
    std::printf("W placed at sample %zu, %d samples after bank 0 read ACTIVE\n", w_start, offset);
  } else if (after_previous) {
    // bank 0 turns ACTIVE at the re-arm of the burst before W, which can fall inside W's short training, so
    // it must only be read ACTIVE before that training ends
    w_start = bench.bursts[w_index].start;
    size_t training_end = w_start + static_cast<size_t>(late.sts_repeats * late.repeat);
    env.check(bank0_active.seen && bank0_active.position < training_end,
              "bank 0 not ACTIVE again before W's short training ended at sample " + std::to_string(training_end));
  } else {
    w_start = bench.bursts[w_index].start;
    env.check(bank0_active.seen && bank0_active.position < w_start,
              "bank 0 ACTIVE again only after W began at sample " + std::to_string(w_start));
  }
  if (with_x) {
    size_t x_training_end = bench.bursts[2].start + static_cast<size_t>(small.sts_repeats * small.repeat);
    env.check(bank0_active.seen && bank0_active.position >= x_training_end,
              "bank 0 ACTIVE again before X's short training ended at sample " + std::to_string(x_training_end) +
                  ", so X is not in Y's mode");
  }
  size_t w_end = w_start + bench.bursts[w_index].burst.tx.size();
  size_t previous_end = bench.bursts[w_index - 1].start + bench.bursts[w_index - 1].burst.tx.size();
  int w_gap = static_cast<int>(w_start) - static_cast<int>(previous_end);

  // run to the end with the overrun counter watched; a late W stops the input kTail samples after it
  if (placed_late) {
    while (env.source.position() < w_end + kTail) overruns.run(env, 64);
    env.source.hold = true;
  } else {
    while (!env.source.done()) overruns.run(env, 64);
  }
  overruns.run(env, env.plusarg("drain", 16000));

  // timeline
  const auto &strobes = env.source.strobe_cycle;
  auto strobe = [&](size_t index) { return index < strobes.size() ? static_cast<long long>(strobes[index]) : -1LL; };
  std::printf("timeline:\n");
  std::vector<const char *> names = {"A", "Y", "W"};
  if (with_x) names.insert(names.begin() + 2, "X");
  for (int b = 0; b < count; b++) {
    const PlacedBurst &placed = bench.bursts[b];
    size_t last = placed.start + placed.burst.tx.size() - 1;
    std::printf("  burst %s: samples %zu to %zu, strobes at cycles %lld to %lld\n", names[b], placed.start, last,
                strobe(placed.start), strobe(last));
  }
  std::printf("  %d noise samples between %s and W\n", w_gap, names[w_index - 1]);
  print_moment("COMMIT 1 done", committed);
  print_moment("bank 1 read ACTIVE", bank1_active);
  print_moment("bank 0 read FREE", bank0_free);
  print_moment("COMMIT 0 done", bank0_committed);
  print_moment("bank 0 read ACTIVE", bank0_active);
  print_moment("OVERRUN_COUNT first moved", overruns.first);
  print_moment("SYNC_MISSED_COUNT first moved", overruns.missed);

  // words of Y whose correlation job began after W's detection, the only ones that can meet W's pass
  uint64_t w_detected = 0;
  for (size_t rise : env.freeze_rises) {
    if (rise > w_start && w_detected == 0) w_detected = static_cast<uint64_t>(strobe(rise - 1));
  }
  std::string inside;
  int inside_count = 0;
  for (const auto &event : env.sync_events) {
    if (event.burst_id == 1 && event.kind == 0 && w_detected > 0 && event.cycle > w_detected) {
      inside += " " + std::to_string(event.word);
      inside_count++;
    }
  }
  std::printf("  W detected by cycle %llu, words of Y read after it:%s\n", static_cast<unsigned long long>(w_detected),
              inside.empty() ? " none" : inside.c_str());
  for (size_t rise : env.freeze_rises) std::printf("  gain_freeze rose with %zu samples accepted\n", rise);
  for (const Rearm &rearm : env.rearms) {
    std::printf("  acq.rearm at cycle %llu, resume index %u%s\n", static_cast<unsigned long long>(rearm.cycle),
                rearm.index, rearm.late ? ", after the live beat of the sample before it" : "");
  }
  for (const auto &event : env.sync_events) {
    bool small_burst = event.burst_id == 1 || (with_x && event.burst_id == 2);
    if (!small_burst || (event.kind != 0 && event.kind != 1 && event.kind != 4)) continue;
    const char *kind = event.kind == 0 ? "correlation job first beat" : event.kind == 1 ? "correlation job last beat"
                                                                                        : "refresh job";
    std::printf("  cycle %llu: %s word %d %s\n", static_cast<unsigned long long>(event.cycle), names[event.burst_id],
                event.word, kind);
  }
  for (int w = 0; w < small.sync_words(); w++) {
    size_t chip = y_start + bench.bursts[1].burst.sync_start[w];
    size_t due = chip - 16 + length + 62;
    std::printf("  Y word %d: first chip sample %zu, last read sample %zu arrives at cycle %lld\n", w, chip, due,
                strobe(due));
  }

  // counts, stream and model
  compare_burst_status(env, "after the last burst");
  bench.check_all_received(ber_limit_for(2));
  uint32_t detections = bench.read(OK_RX_DETECT_COUNT);
  uint32_t done = bench.read(OK_RX_DONE_COUNT);
  uint32_t aborts = bench.read(OK_RX_ABORT_COUNT);
  uint32_t overrun_count = bench.read(OK_RX_OVERRUN_COUNT);
  uint32_t irq = bench.read(OK_RX_IRQ_STATUS);
  uint32_t bursts_sent = static_cast<uint32_t>(count);
  env.check(detections == bursts_sent && done == bursts_sent && aborts == 0,
            "DETECT_COUNT " + std::to_string(detections) + ", DONE_COUNT " + std::to_string(done) + ", ABORT_COUNT " +
                std::to_string(aborts) + ", expected " + std::to_string(count) + ", " + std::to_string(count) +
                " and 0");
  env.check(overrun_count == 0 && !(irq & OK_RX_IRQ_OVERRUN),
            "OVERRUN_COUNT " + std::to_string(overrun_count) + " and IRQ_STATUS OVERRUN " +
                std::to_string((irq & OK_RX_IRQ_OVERRUN) ? 1 : 0) + ", expected no overrun");
  bench.check_last_burst(w_index, OK_RX_END_KIND_DONE, late.nsym, 0);
  const auto &results = env.scoreboard.results;
  for (size_t r = 0; r < results.size() && r < static_cast<size_t>(count); r++) {
    env.check(results[r].matched == static_cast<int>(r) && results[r].constellation == modes[r].constellation &&
                  results[r].symbols == modes[r].nsym,
              std::string("burst ") + names[r] + " left with " + std::to_string(results[r].symbols) + " symbols of " +
                  std::to_string(modes[r].nsym) + " in constellation " + std::to_string(results[r].constellation));
  }
  env.check_model_beats_carried();
  check_sync_counts(env, modes, configs, count);
  check_refresh_jobs(env, modes, configs);
  check_refresh_slots(env, bench, modes, configs);

  // latency, held to the target for A alone, since Y and W wait behind A inside its gap
  std::string tag = "k" + std::to_string(small.sync_period) + "_l" + std::to_string(length) + "_g" +
                    std::to_string(small.guard) + "_w" + std::to_string(w_gap);
  for (int b = 0; b < count; b++) {
    const BurstMode &mode = modes[b];
    uint64_t target = 8 * static_cast<uint64_t>(mode.n() + mode.guard);
    uint64_t symbol0 = 0;
    uint64_t later = 0;
    int count = 0;
    for (const auto &entry : env.scoreboard.latency.symbols) {
      if (entry.burst != b) continue;
      count++;
      if (entry.symbol == 0) symbol0 = std::max(symbol0, entry.cycles);
      if (entry.symbol > 0) later = std::max(later, entry.cycles);
    }
    std::printf("burst %s: latency symbol 0 %llu, later symbols %llu cycles over %d symbols, target %llu\n", names[b],
                static_cast<unsigned long long>(symbol0), static_cast<unsigned long long>(later), count,
                static_cast<unsigned long long>(target));
    std::string name = "sync_pass_" + tag + "_burst_" + names[b];
    env.measures.push_back(name + "_symbol0_cycles " + std::to_string(symbol0));
    env.measures.push_back(name + "_later_cycles " + std::to_string(later));
    if (b == 1) env.measures.push_back(name + "_words_read_after_w_detected " + std::to_string(inside_count));
    if (b == 0 || !env.has_plusarg("latency_report")) {
      env.check(symbol0 <= target && later <= target,
                std::string("burst ") + names[b] + " over its " + std::to_string(target) + "-cycle latency target");
    }
  }
  if (env.failures || env.scoreboard.errors) bench.report();
  return 0;
}

const bool registered = [] {
  extra_tests()["sync_pass"] = test_sync_pass;
  return true;
}();

}  // namespace

}  // namespace tb
