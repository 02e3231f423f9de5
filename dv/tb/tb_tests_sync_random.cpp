#include <algorithm>
#include <cmath>
#include <cstdio>
#include <functional>
#include <map>
#include <string>
#include <utility>
#include <vector>

#include "tb_bench.h"
#include "tb_sync.h"

namespace tb {

namespace {

constexpr long kBurstBudget = 30000;  // samples of one burst, to keep a run within seconds

struct Draw {
  BurstMode mode;
  RxConfig rx;
  int taps = 1;
  double snr = 30.0;
  int bursts = 2;
  int refresh_j = 2;
};

// a drawn value unless the run names it
int pick(Env &env, const std::string &name, int drawn) {
  return env.has_plusarg(name) ? static_cast<int>(env.plusarg(name, 0)) : drawn;
}

Draw draw_mode(Env &env, Rng &rng, Rng &layout_rng) {
  Draw draw;
  BurstMode &mode = draw.mode;
  RxConfig &rx = draw.rx;
  int log2n = pick(env, "log2n", 6 + rng.below(6));
  mode.layout = default_layout(log2n, layout_rng);
  int n = mode.n();
  mode.guard = pick(env, "guard", rng.below(n / 4 + 1));
  std::vector<int> repeats;
  for (int d = 16; d <= 512; d *= 2) {
    if (d + mode.guard < n) repeats.push_back(d);
  }
  mode.repeat = pick(env, "repeat", repeats[rng.below(static_cast<int>(repeats.size()))]);
  mode.two_ant = pick(env, "antennas", 1 + rng.below(2)) == 2;
  mode.constellation = pick(env, "const", rng.below(5));
  mode.sts_repeats = 10;

  // loops, then a back-off that commit rule 16 allows
  rx.freq_loop = pick(env, "freq_loop", rng.below(2)) != 0;
  rx.time_loop = pick(env, "time_loop", rng.below(2)) != 0;
  if (mode.guard == 0) rx.time_loop = true;
  rx.loop_gain = OK_RX_FIELD_PUT(OK_RX_BANK_LOOP_GAIN_FREQ_KP, 3) | OK_RX_FIELD_PUT(OK_RX_BANK_LOOP_GAIN_FREQ_KI, 8) |
                 OK_RX_FIELD_PUT(OK_RX_BANK_LOOP_GAIN_TIME_KP, 3) | OK_RX_FIELD_PUT(OK_RX_BANK_LOOP_GAIN_TIME_KI, 8);
  int lowest = rx.time_loop ? 0 : 1;
  rx.backoff = pick(env, "backoff", lowest + rng.below(mode.guard - lowest + 1));

  // words
  int length = pick(env, "sync_len", 31 + rng.below(225));
  int words = pick(env, "words", 2 + rng.below(3));
  long symbol = n + mode.guard;
  long room = kBurstBudget - mode.sts_repeats * mode.repeat - 3L * n;
  int most = static_cast<int>(std::clamp(room / (symbol * (words + 1) + length), 1L, 64L));
  mode.sync_period = pick(env, "sync_period", 1 + rng.below(most));
  mode.nsym = pick(env, "nsym", mode.sync_period * words + 1 + rng.below(mode.sync_period));
  mode.chip_amplitude = 2.0;
  rx.sync_refresh = pick(env, "refresh", 1 + rng.below(16));
  rx.avg_weight = pick(env, "weight", rng.below(6));
  rx.sync_change_shift = pick(env, "change", rng.below(9));
  rx.sync_quality = 0x0400;
  rx.first_path_ratio_u8 =
      pick(env, "ratio", OK_RX_SYNC_MIN_PATH_RATIO + rng.below(OK_RX_SYNC_MAX_PATH_RATIO + 1 - OK_RX_SYNC_MIN_PATH_RATIO));
  rx.timeout = std::max(rx.timeout, (mode.sts_repeats + 4) * mode.repeat);

  // the channel stays inside the guard left after the back-off
  draw.taps = pick(env, "taps", 1 + rng.below(std::min(4, mode.guard - rx.backoff + 1)));
  draw.snr = env.plusarg_double("snr", 25.0 + rng.below(11));
  draw.bursts = pick(env, "bursts", 2 + rng.below(2));

  SyncWord word = draw_sync_word(env, length, rng);
  mode.sync_chips = word.chips;
  rx.sync_matrix = sync_matrix(word, mode);
  draw.refresh_j = refresh_offset(n, mode.guard, length, mode.sync_period, mode.two_ant);
  return draw;
}

// one burst plan per symbol, built as Bench::build does, with a second jump added at word jump_word
void build_traffic(Bench &bench, const Traffic &traffic, int jump_word, int jump) {
  size_t length = traffic.lead + traffic.tail;
  for (size_t b = 0; b < traffic.modes.size(); b++) {
    const BurstMode &mode = traffic.modes[b];
    length += traffic.gaps[b] + mode.sts_repeats * mode.repeat + mode.guard + 2 * mode.n() +
              mode.nsym * (mode.n() + mode.guard) + mode.sync_words() * mode.sync_chips.size() +
              std::max(0, mode.sync_jump) + std::max(0, jump);
  }
  bench.stream = std::make_unique<Stream>(length, bench.spec);
  size_t position = traffic.lead;
  for (size_t b = 0; b < traffic.modes.size(); b++) {
    position += traffic.gaps[b];
    const BurstMode &mode = traffic.modes[b];
    if (!bench.sts_by_repeat.count(mode.repeat)) bench.sts_by_repeat[mode.repeat] = sts_pattern(mode.repeat, bench.rng);
    PlacedBurst placed;
    placed.start = position;
    placed.burst = make_burst(mode, bench.sts_by_repeat[mode.repeat], bench.rng);
    Burst &burst = placed.burst;
    if (jump > 0 && jump_word >= 0 && jump_word < static_cast<int>(burst.sync_start.size())) {
      // silence before the word, so it and everything after it arrive late
      int at = burst.sync_start[jump_word];
      burst.tx.insert(burst.tx.begin() + at, jump, cd());
      for (size_t w = jump_word; w < burst.sync_start.size(); w++) burst.sync_start[w] += jump;
      for (auto &end : burst.symbol_end) {
        if (end >= at) end += jump;
      }
    }
    bench.stream->add_burst(burst, position, bench.rng);
    position += burst.tx.size();
    bench.bursts.push_back(std::move(placed));
  }
  bench.stream->add_noise(bench.rng);
  bench.env.scoreboard.generated = &bench.bursts;
  bench.env.scoreboard.backoff = bench.rx.backoff;
}

constexpr uint32_t kUnseen = 0xFFFFFFFFu;

struct WordReport {
  uint32_t found_count;
  uint32_t sync_last;
};

// SYNC_LAST each time the word counters move, polled on the block and on the reference model
class WordWatch {
 public:
  explicit WordWatch(Env &env) : env_(env) {}

  void poll() {
    uint32_t count = env_.apb.read(OK_RX_SYNC_FOUND_COUNT) + env_.apb.read(OK_RX_SYNC_MISSED_COUNT);
    // words whose slot lies past the last data symbol are decided together at the end of the burst,
    // so only the last of them is seen
    for (; block_count_ + 1 < count; block_count_++) block.push_back({block_count_ + 1, kUnseen});
    if (count != block_count_) {
      block.push_back({count, env_.apb.read(OK_RX_SYNC_LAST)});
      block_count_ = count;
    }
#ifdef TB_MODEL
    if (env_.model) {
      uint32_t expected = env_.model->apb_read(OK_RX_SYNC_FOUND_COUNT) + env_.model->apb_read(OK_RX_SYNC_MISSED_COUNT);
      // the model can report several words between two polls, and only the last one is then seen
      for (; model_count_ + 1 < expected; model_count_++) model.push_back({model_count_ + 1, kUnseen});
      if (expected != model_count_) {
        model.push_back({expected, env_.model->apb_read(OK_RX_SYNC_LAST)});
        model_count_ = expected;
      }
    }
#endif
  }

  void run(uint64_t cycles) {
    uint64_t end = env_.cycle + cycles;
    while (env_.cycle < end) {
      env_.run(32);
      poll();
    }
  }

  void until_source_done() {
    while (!env_.source.done()) {
      env_.run(32);
      poll();
    }
  }

  std::vector<WordReport> block;
  std::vector<WordReport> model;

 private:
  Env &env_;
  uint32_t block_count_ = 0;
  uint32_t model_count_ = 0;
};

int shift_of(uint32_t sync_last) {
  return static_cast<int8_t>(field(sync_last, OK_RX_SYNC_LAST_SHIFT_MASK, OK_RX_SYNC_LAST_SHIFT_SHIFT));
}

bool found_of(uint32_t sync_last) { return (sync_last & OK_RX_SYNC_LAST_FOUND_MASK) != 0; }

void print_mode(Env &env, const Draw &draw) {
  const BurstMode &mode = draw.mode;
  const RxConfig &rx = draw.rx;
  std::printf("mode: N %d G %d D %d B %d L %zu K %d R %d w %d CHANGE %d ratio %d ant %d const %d freq_loop %d "
              "time_loop %d Nsym %d words %d J %d taps %d snr %.0f bursts %d\n",
              mode.n(), mode.guard, mode.repeat, rx.backoff, mode.sync_chips.size(), mode.sync_period, rx.sync_refresh,
              rx.avg_weight, rx.sync_change_shift, rx.first_path_ratio_u8, mode.two_ant ? 2 : 1, mode.constellation,
              rx.freq_loop, rx.time_loop, mode.nsym, mode.sync_words(), draw.refresh_j, draw.taps, draw.snr, draw.bursts);
  // the rate rule of sync-word mode at 20 MSps, with a refresh after every word
  long fft = (mode.two_ant ? 2L : 1L) * mode.n() * (mode.sync_period + 1);
  long input = 4L * (static_cast<long>(mode.sync_period) * (mode.n() + mode.guard) + mode.sync_chips.size());
  std::printf("rate rule: %ld FFT cycles per group against %ld cycles of input\n", fft, input);
  env.check(fft <= input, "the drawn mode breaks the rate rule of sync-word mode");
}

// legal sync-word modes drawn from the seed, bursts back to back, every beat and status against the model
int test_sync_random(Env &env) {
  Bench bench(env);
  Rng draw_rng("sync_random.mode", env.seed);
  Draw draw = draw_mode(env, draw_rng, bench.rng);
  const BurstMode &mode = draw.mode;
  bench.rx = draw.rx;
  bench.spec.snr_db = draw.snr;
  bench.spec.taps = draw.taps;
  print_mode(env, draw);

  // hunts: a second, real jump after a word in the dead zone, or an abort with a refresh pending
  draw.mode.sync_jump = static_cast<int>(static_cast<int64_t>(env.plusarg("jump", 0)));
  draw.mode.sync_jump_word = static_cast<int>(static_cast<int64_t>(env.plusarg("jump_word", static_cast<uint64_t>(-1))));
  int jump_word = static_cast<int>(env.plusarg("jump2_word", 0));
  int jump = static_cast<int>(env.plusarg("jump2", 0));
  std::string event = env.plusarg_string("event", "");

  Traffic traffic = repeat_traffic(draw.mode, draw.bursts, 0, 200, bench.rng);
  if (event == "abort") traffic.gaps[std::min(2, draw.bursts - 1)] = 6000;
  traffic.tail = 4 * (mode.n() + mode.guard) + 2000;
  build_traffic(bench, traffic, jump_word, jump);
  env.scoreboard.measure_latency = event.empty();
  bench.start(draw.mode);
  for (size_t a = 0; a < bench.stream->last_taps.size(); a++) {
    std::printf("channel of the last burst, antenna %zu tap powers:", a);
    for (const cd &tap : bench.stream->last_taps[a]) std::printf(" %.3f", std::norm(tap));
    std::printf("\n");
  }
  WordWatch watch(env);

  if (event == "abort") {
    // hold the stream once a CIR set of burst 1 waits for its refresh slot, until the ring overruns
    env.scoreboard.allow_model_resync = true;
    // the CIR events carry no burst id, so they count from burst 1's first correlation job
    auto pending = [&]() {
      bool in_burst = false;
      bool waiting = false;
      for (const auto &sync : env.sync_events) {
        if (sync.kind == 0 && sync.burst_id == 1) in_burst = true;
        if (!in_burst) continue;
        if (sync.kind == 3) waiting = true;
        if (sync.kind == 4) waiting = false;
      }
      return waiting;
    };
    bool found = wait_for(env, pending, 4 * bench.bursts[1].burst.tx.size() + 20000);
    env.check(found, "no refresh of burst 1 pending");
    if (found) {
      std::printf("refresh pending at cycle %llu\n", static_cast<unsigned long long>(env.cycle));
      env.sink.set_policy(Backpressure::kHold);
      uint32_t overruns = bench.read(OK_RX_OVERRUN_COUNT);
      uint64_t hold_end = env.cycle + env.plusarg("hold", 24000);
      bool seen = false;
      while (env.cycle < hold_end + 20000 && !seen) {
        env.run(32);
        if (env.cycle >= hold_end) env.sink.set_policy(Backpressure::kNone);
        seen = bench.read(OK_RX_OVERRUN_COUNT) != overruns;
      }
      env.check(seen, "no overrun within 20,000 cycles of the hold");
      env.run(hold_end > env.cycle ? hold_end - env.cycle : 0);
      env.sink.set_policy(Backpressure::kNone);
      env.check(env.source.position() < bench.bursts[2].start, "burst 2 began before the abort was over");
    }
  }
  watch.until_source_done();
  watch.run(8000 + 8L * (mode.n() + mode.guard));
  env.compare_status_with_model();

  auto &results = env.scoreboard.results;
  if (event == "abort") {
    env.check(bench.read(OK_RX_ABORT_COUNT) == 1, "ABORT_COUNT not 1");
    env.check(bench.read(OK_RX_DONE_COUNT) == static_cast<uint32_t>(draw.bursts - 1), "DONE_COUNT not bursts - 1");
    env.check(results.size() >= 2 && results[1].matched == 1 && !results[1].last_seen, "burst 1 was not cut short");
    int complete_after = 0;
    for (const auto &result : results) {
      if (result.matched >= 2 && result.last_seen && result.symbols == mode.nsym) complete_after++;
    }
    env.check(complete_after == draw.bursts - 2, "bursts after the abort received whole: " +
                                                     std::to_string(complete_after) + " of " +
                                                     std::to_string(draw.bursts - 2));
    bench.check_last_burst(draw.bursts - 1, OK_RX_END_KIND_DONE, mode.nsym, 0);
    if (env.failures) bench.report();
    return 0;
  }

  // the model decides every value, so the bound only catches a wrong map or order (about 0.5)
  bench.check_all_received(0.1);
  for (size_t r = 0; r < results.size(); r++) {
    env.check(results[r].constellation == mode.constellation && results[r].symbols == mode.nsym &&
                  results[r].ndata == static_cast<int>(mode.layout.data_bins.size()),
              "burst " + std::to_string(r) + " left in another mode");
  }
  compare_burst_status(env, "after the last burst");
  bench.check_last_burst(draw.bursts - 1, OK_RX_END_KIND_DONE, mode.nsym, 0);

  // every word sent is counted once, found or missed
  int words = mode.sync_words();
  uint32_t found_count = bench.read(OK_RX_SYNC_FOUND_COUNT);
  uint32_t missed_count = bench.read(OK_RX_SYNC_MISSED_COUNT);
  env.check(found_count + missed_count == static_cast<uint32_t>(words * draw.bursts),
            "SYNC_FOUND_COUNT " + std::to_string(found_count) + " + SYNC_MISSED_COUNT " + std::to_string(missed_count) +
                ", words sent " + std::to_string(words * draw.bursts));
  uint32_t burst_sync = bench.read(OK_RX_BURST_SYNC);
  env.check(field(burst_sync, OK_RX_BURST_SYNC_FOUND_MASK, OK_RX_BURST_SYNC_FOUND_SHIFT) +
                    field(burst_sync, OK_RX_BURST_SYNC_MISSED_MASK, OK_RX_BURST_SYNC_MISSED_SHIFT) ==
                static_cast<uint32_t>(words),
            "BURST_SYNC " + std::to_string(burst_sync) + ", words in the last burst " + std::to_string(words));

  // SYNC_LAST of every word, block against model, in order
  std::printf("SYNC_LAST by word:");
  for (const auto &report : watch.block) {
    if (report.sync_last == kUnseen) {
      std::printf(" unseen");
      continue;
    }
    std::printf(" %s%+d", found_of(report.sync_last) ? "" : "missed", shift_of(report.sync_last));
  }
  std::printf("\n");
  std::printf("SYNC_LAST by word, reference model:");
  for (const auto &report : watch.model) {
    if (report.sync_last == kUnseen) {
      std::printf(" unseen");
      continue;
    }
    std::printf(" %s%+d", found_of(report.sync_last) ? "" : "missed", shift_of(report.sync_last));
  }
  std::printf("\n");
  env.check(watch.block.size() == static_cast<size_t>(words * draw.bursts),
            "SYNC_LAST seen for " + std::to_string(watch.block.size()) + " words of " +
                std::to_string(words * draw.bursts));
#ifdef TB_MODEL
  for (size_t i = 0; i < watch.block.size() && i < watch.model.size(); i++) {
    if (watch.model[i].sync_last == kUnseen || watch.block[i].sync_last == kUnseen) continue;
    char text[160];
    std::snprintf(text, sizeof(text), "word %zu of the run: SYNC_LAST 0x%03x, reference model 0x%03x", i,
                  watch.block[i].sync_last, watch.model[i].sync_last);
    env.check(watch.block[i].sync_last == watch.model[i].sync_last, text);
  }
  long compared = 0;
  for (size_t i = 0; i < watch.block.size() && i < watch.model.size(); i++) {
    if (watch.model[i].sync_last != kUnseen && watch.block[i].sync_last != kUnseen) compared++;
  }
  std::printf("SYNC_LAST compared with the model for %ld of %zu words\n", compared, watch.block.size());
  env.check(watch.model.size() == watch.block.size(), "the model reported " + std::to_string(watch.model.size()) +
                                                          " words, the block " + std::to_string(watch.block.size()));
#endif

  // words on a static channel inside the dead zone correct nothing, a jump of two or more is applied;
  // after an applied jump the next word must lie past m_w + J to see the corrected windows, and a
  // word may rightly undo the timing loop's slips
  uint32_t late = bench.read(OK_RX_SLIP_LATE_COUNT);
  uint32_t early = bench.read(OK_RX_SLIP_EARLY_COUNT);
  std::printf("slips: %u late, %u early\n", late, early);
  bool settled = (mode.sync_period >= draw.refresh_j || (draw.mode.sync_jump == 0 && jump == 0)) && late + early == 0;
  if (!settled) std::printf("shift check left out: a jump with K below J, or loop slips\n");
  int disagreements = 0;
  if (found_count == static_cast<uint32_t>(words * draw.bursts) && settled) {
    for (size_t i = 0; i < watch.block.size(); i++) {
      int burst = static_cast<int>(i) / std::max(1, words);
      int word = static_cast<int>(i) % std::max(1, words);
      int expected = 0;
      if (word == draw.mode.sync_jump_word && std::abs(draw.mode.sync_jump) >= 2) expected = draw.mode.sync_jump;
      if (word == jump_word && jump > 0) {
        bool first_kept = draw.mode.sync_jump_word >= 0 && draw.mode.sync_jump_word < jump_word &&
                          std::abs(draw.mode.sync_jump) < 2;
        int total = jump + (first_kept ? draw.mode.sync_jump : 0);
        expected = std::abs(total) >= 2 ? total : 0;
      }
      // the two first-path rules can still differ by two or more on a static channel (interface
      // chapter, rule 15), so such a shift is counted, but one inside the dead zone never passes
      if (watch.block[i].sync_last == kUnseen) continue;
      int shift = shift_of(watch.block[i].sync_last);
      char text[128];
      std::snprintf(text, sizeof(text), "burst %d word %d SYNC_LAST shift %d, expected %d", burst, word, shift,
                    expected);
      if (expected == 0 && std::abs(shift) >= 2) {
        std::printf("%s, a first-path disagreement the dead zone does not cover\n", text);
        disagreements++;
        continue;
      }
      env.check(shift == expected, text);
    }
  }
  env.measures.push_back("sync_random_first_path_disagreements " + std::to_string(disagreements));
  if (found_count == static_cast<uint32_t>(words * draw.bursts)) {
    std::vector<BurstMode> modes;
    for (const auto &placed : bench.bursts) modes.push_back(placed.burst.mode);
    check_refresh_jobs(env, modes, std::vector<RxConfig>(modes.size(), draw.rx));
  } else {
    std::printf("shift and refresh-job checks left out: %u of %d words missed\n", missed_count, words * draw.bursts);
  }

  // every symbol against two symbol periods at 20 MSps, no backpressure
  uint64_t target = 2 * 4 * static_cast<uint64_t>(mode.n() + mode.guard);
  const LatencyStats &latency = env.scoreboard.latency;
  std::string tag = "n" + std::to_string(mode.n()) + "_g" + std::to_string(mode.guard) + "_l" +
                    std::to_string(mode.sync_chips.size()) + "_k" + std::to_string(mode.sync_period);
  env.measures.push_back("sync_random_latency_max_cycles_" + tag + " " + std::to_string(latency.max_cycles));
  env.measures.push_back("sync_random_latency_symbol0_cycles_" + tag + " " + std::to_string(latency.max_symbol0));
  env.measures.push_back("sync_random_latency_later_cycles_" + tag + " " + std::to_string(latency.max_later));
  env.check(latency.count > 0, "no latency measured");
  for (const auto &entry : latency.symbols) {
    if (entry.cycles <= target) continue;
    env.check(false, "burst " + std::to_string(entry.burst) + " symbol " + std::to_string(entry.symbol) + " latency " +
                         std::to_string(entry.cycles) + " cycles over the " + std::to_string(target) + "-cycle target");
  }
  if (env.has_plusarg("trace")) {
    static const char *names[] = {"job first beat", "job last beat", "last tap", "last CIR change", "refresh job",
                                  "tap held"};
    for (const auto &sync : env.sync_events) {
      std::printf("  cycle %llu: %s, burst %d word %d\n", static_cast<unsigned long long>(sync.cycle), names[sync.kind],
                  sync.burst_id, sync.word);
    }
  }
  if (env.failures) bench.report();
  return 0;
}

const bool registered = [] {
  extra_tests()["sync_random"] = test_sync_random;
  return true;
}();

}  // namespace

}  // namespace tb
