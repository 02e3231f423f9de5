#include <algorithm>
#include <cmath>
#include <cstdio>
#include <fstream>
#include <functional>
#include <map>
#include <sstream>
#include <string>
#include <vector>

#include "tb_bench.h"
#include "tb_sync.h"
#ifdef TB_MODEL
#include "../model/ok_model_units.h"
#endif

namespace tb {

namespace {


// chips and inverse autocorrelations written by prepare.py
std::map<int, SyncWord> read_sync_words(Env &env) {
  std::map<int, SyncWord> words;
  std::ifstream in("sync_words.txt");
  std::string line;
  int length = 0;
  while (std::getline(in, line)) {
    std::istringstream fields(line);
    std::string kind;
    fields >> kind;
    if (kind == "word") {
      fields >> length;
      int chip;
      while (fields >> chip) words[length].chips.push_back(chip);
      env.check(static_cast<int>(words[length].chips.size()) == length, "sync_words.txt: chip count");
    } else if (kind == "inverse") {
      double value;
      while (fields >> value) words[length].inverse.push_back(value);
      env.check(words[length].inverse.size() == kSyncLags * kSyncLags, "sync_words.txt: inverse size");
    } else if (!kind.empty()) {
      env.check(false, "sync_words.txt: unparsed line " + kind);
    }
  }
  env.check(!words.empty(), "sync_words.txt missing, prepare.py did not run");
  return words;
}

// SYNC_LAST of every decided word in order, kMissedWord for a missed one
constexpr int kMissedWord = 1000;

struct WordLog {
  uint32_t decided = 0;
  std::vector<int> shifts;
  void poll(uint32_t count, const std::function<uint32_t()> &sync_last) {
    if (count == decided) return;
    uint32_t value = sync_last();
    int shift = static_cast<int8_t>(field(value, OK_RX_SYNC_LAST_SHIFT_MASK, OK_RX_SYNC_LAST_SHIFT_SHIFT));
    for (; decided < count; decided++) shifts.push_back(value & OK_RX_SYNC_LAST_FOUND_MASK ? shift : kMissedWord);
  }
  std::string text() const {
    std::string line;
    for (int shift : shifts) line += shift == kMissedWord ? " missed" : " " + std::to_string(shift);
    return line.empty() ? " none" : line;
  }
};

// applied shifts word by word against the model, and against the sent timing: a word moved by a whole
// jump applies it outside the dead zone and every other word applies nothing, while a fractional
// delay may be applied once, by a whole sample next to it, and never swings back
void check_word_shifts(Env &env, const std::vector<BurstMode> &modes, const std::vector<RxConfig> &configs,
                       const WordLog &port, const WordLog &model) {
  std::printf("applied shifts by word, port:%s\n", port.text().c_str());
  std::printf("applied shifts by word, model:%s\n", model.text().c_str());
#ifdef TB_MODEL
  env.check(port.shifts == model.shifts, "applied shifts by word differ from the reference model");
#endif
  std::vector<int> expected;
  bool fractional = false;
  for (size_t b = 0; b < modes.size(); b++) {
    const BurstMode &mode = modes[b];
    fractional = fractional || mode.sync_delay_word >= 0;
    for (int w = 0; w < mode.sync_words(); w++) {
      bool missed = configs[b].sync_quality >= 0xFF00 || w == mode.sync_blank_word;
      expected.push_back(missed ? kMissedWord : w == mode.sync_jump_word ? applied_shift(mode.sync_jump) : 0);
    }
  }
  // with the time loop on, a word only applies what the loop's slips have not already taken, so the
  // model alone knows the split
  bool time_loop = std::any_of(configs.begin(), configs.end(), [](const RxConfig &rx) { return rx.time_loop; });
  if (time_loop && !fractional) return;
  // a moved word's own first-path rule may place the path one sample off the move, which its peak confirms
  for (size_t i = 0; i < expected.size() && i < model.shifts.size(); i++) {
    bool moved = expected[i] != 0 && expected[i] != kMissedWord && model.shifts[i] != kMissedWord;
    if (moved && std::abs(model.shifts[i] - expected[i]) <= 1 && applied_shift(model.shifts[i]) == model.shifts[i]) {
      expected[i] = model.shifts[i];
    }
  }
  if (!fractional) {
    WordLog sent;
    sent.shifts = expected;
    env.check(port.shifts == expected, "applied shifts by word, expected" + sent.text());
    return;
  }
  env.check(port.shifts.size() == expected.size(), "words decided " + std::to_string(port.shifts.size()) +
                                                       ", sent " + std::to_string(expected.size()));
  // every burst carries its own delay from word late_from on, so each burst may move once
  double delay = modes[0].sync_delay;
  int most = 0;
  bool allowed = true;
  size_t next = 0;
  for (const BurstMode &mode : modes) {
    int moves = 0;
    for (int w = 0; w < mode.sync_words() && next < port.shifts.size(); w++, next++) {
      int shift = port.shifts[next];
      if (shift == 0 || shift == kMissedWord) continue;
      moves++;
      allowed = allowed && std::abs(shift) >= 2 &&
                (shift == static_cast<int>(std::floor(delay)) || shift == static_cast<int>(std::ceil(delay)));
    }
    most = std::max(most, moves);
  }
  env.check(most <= 1 && allowed, "windows moved more than once in a burst, or by other than a whole sample next "
                                  "to the " + std::to_string(delay) + "-sample delay");
}

// data windows against the sent timing, symbol by symbol, each against the offset of data symbol 0 of its
// burst: no window may move before the moved word, and from the word's slot on every window must lie within
// one sample of the path and never further from it than the window before, so neither the word nor the time
// loop may move a window away from a path that did not move again
void check_windows(Env &env, const Bench &bench, const std::vector<BurstMode> &modes, const RxConfig &rx) {
  int wrong = 0;
  int checked = 0;
  for (size_t b = 0; b < modes.size() && b < bench.bursts.size(); b++) {
    const BurstMode &mode = modes[b];
    const Burst &burst = bench.bursts[b].burst;
    int before = mode.sync_jump != 0 && mode.sync_jump_word >= 0 ? (mode.sync_jump_word + 1) * mode.sync_period - 1
                                                                 : mode.nsym;
    int slot = before + refresh_offset(mode);
    std::map<int, long> offsets;
    for (const auto &window : env.data_windows) {
      if (window.burst_id != static_cast<int>(b & 0xFF) || window.symbol >= mode.nsym) continue;
      // the first sample of the symbol's useful part as sent, a moved word's jump included
      size_t truth = bench.bursts[b].start + static_cast<size_t>(burst.symbol_end[window.symbol]) + 1 - mode.n();
      offsets[window.symbol] = static_cast<int32_t>(window.start + static_cast<uint32_t>(rx.backoff) -
                                                    static_cast<uint32_t>(truth));
    }
    std::string line;
    for (const auto &entry : offsets) line += " " + std::to_string(entry.second);
    std::printf("burst %zu first path of each data window against the sent path, samples:%s\n", b, line.c_str());
    env.check(static_cast<int>(offsets.size()) == mode.nsym,
              "burst " + std::to_string(b) + ": " + std::to_string(offsets.size()) + " data windows seen of " +
                  std::to_string(mode.nsym));
    if (offsets.empty()) continue;
    long reference = offsets.begin()->second;
    long closest = -1;
    for (const auto &entry : offsets) {
      int m = entry.first;
      if (m > before && m < slot) continue;
      long off = std::labs(entry.second - reference);
      bool bad = m <= before ? off != 0 : off > 1 || (closest >= 0 && off > closest);
      if (m >= slot) closest = off;
      checked++;
      if (!bad) continue;
      wrong++;
      if (wrong <= 4) {
        env.check(false, "burst " + std::to_string(b) + " data symbol " + std::to_string(m) + " window " +
                             std::to_string(entry.second - reference) + " samples off the path (slot " +
                             std::to_string(slot) + ")");
      }
    }
  }
  env.measures.push_back("sync_windows_off " + std::to_string(wrong) + " " + std::to_string(checked));
  std::printf("data windows moved away from the path: %d of %d\n", wrong, checked);
}

// where the sync path of the block stood in a given cycle
struct SyncState {
  bool correlating = false;  // a correlation job between its first and last beat
  bool product = false;      // taps taken, CIR set not yet sent
};

SyncState sync_state(const Env &env, uint64_t cycle) {
  SyncState state;
  for (const auto &event : env.sync_events) {
    if (event.cycle > cycle) break;
    // a word's job can start while the previous word's product runs, since its result was given with its last tap
    if (event.kind == 0) state.correlating = true;
    if (event.kind == 1) state.correlating = false;
    if (event.kind == 2) state.product = true;
    if (event.kind == 3) state.product = false;
  }
  return state;
}

void print_sync_events(const Env &env) {
  static const char *names[] = {"job first beat", "job last beat", "last tap", "last CIR change", "refresh job",
                                "tap held",       "end marker"};
  for (const auto &event : env.sync_events) {
    std::printf("  cycle %llu: %s", static_cast<unsigned long long>(event.cycle), names[event.kind]);
    if (event.kind == 0 || event.kind == 1 || event.kind == 4) std::printf(", burst %d word %d", event.burst_id, event.word);
    std::printf("\n");
  }
}

// cycles in which the fine timing unit offered a tap that the channel estimator held, by word; with
// +stall_word the taps of that word must be held in every burst, and longer than those of any other word
void check_taps_held(Env &env, int bursts) {
  std::map<std::pair<int, int>, long> held;
  std::pair<int, int> word(-1, -1);
  for (const auto &event : env.sync_events) {
    if (event.kind == 1) word = {event.burst_id, event.word};
    if (event.kind == 5) held[word]++;
  }
  std::string line;
  for (const auto &entry : held) {
    line += " " + std::to_string(entry.first.first) + "/" + std::to_string(entry.first.second) + ":" +
            std::to_string(entry.second);
  }
  std::printf("sync taps held by the channel estimator, cycles by burst/word:%s\n", line.empty() ? " none" : line.c_str());
  env.check(!held.empty(), "sync_taps never held by the channel estimator");
  if (!env.has_plusarg("stall_word")) return;
  int stalled = static_cast<int>(env.plusarg("stall_word", 0));
  for (int b = 0; b < bursts; b++) {
    long at = 0;
    long others = 0;
    for (const auto &entry : held) {
      if (entry.first.first != (b & 0xFF)) continue;
      if (entry.first.second == stalled) {
        at = entry.second;
      } else {
        others = std::max(others, entry.second);
      }
    }
    std::printf("burst %d: word %d held %ld cycles, other words at most %ld\n", b, stalled, at, others);
    env.measures.push_back("sync_taps_held_word_cycles_burst" + std::to_string(b) + " " + std::to_string(at));
    env.check(at > 0 && at > others, "burst " + std::to_string(b) + ": the taps of word " + std::to_string(stalled) +
                                         " were not the longest held, the stall after the lag fall was not reached");
  }
}

// channel, mode and receiver settings of a sync run, drawn in the same order for every use
BurstMode sync_mode(Env &env, const std::map<int, SyncWord> &words, Bench &bench, SyncSetup &setup) {
  bench.spec.snr_db = env.plusarg_double("snr", 35.0);
  bench.spec.taps = static_cast<int>(env.plusarg("taps", 4));
  bench.rx.first_path_ratio_u8 = static_cast<int>(env.plusarg("ratio", 128));
  BurstMode mode = bench.base_mode();
  setup = read_setup(env);
  apply_setup(env, words, setup, mode, bench.rx);
  mode.sync_jump = static_cast<int>(static_cast<int64_t>(env.plusarg("jump", 0)));
  mode.sync_jump_word = static_cast<int>(env.plusarg("jump_word", 0));
  mode.sync_blank_word = static_cast<int>(static_cast<int64_t>(env.plusarg("blank_word", static_cast<uint64_t>(-1))));
  mode.sync_return_word = static_cast<int>(static_cast<int64_t>(env.plusarg("return_word", static_cast<uint64_t>(-1))));
  mode.sync_delay = env.plusarg_double("late_by", 0.0);
  mode.sync_delay_word = mode.sync_delay > 0.0 ? static_cast<int>(env.plusarg("late_from", 1)) : -1;
  if (env.has_plusarg("loops")) {
    bench.rx.freq_loop = true;
    bench.rx.loop_gain = OK_RX_FIELD_PUT(OK_RX_BANK_LOOP_GAIN_FREQ_KP, 3) | OK_RX_FIELD_PUT(OK_RX_BANK_LOOP_GAIN_FREQ_KI, 8);
  }
  if (env.has_plusarg("time_loop")) {
    bench.rx.time_loop = true;
    bench.rx.loop_gain |=
        OK_RX_FIELD_PUT(OK_RX_BANK_LOOP_GAIN_TIME_KP, 3) | OK_RX_FIELD_PUT(OK_RX_BANK_LOOP_GAIN_TIME_KI, 8);
  }
  if (env.has_plusarg("cfo_step")) {
    // the first word follows data symbol K - 1, so the step starts data symbol K + step_after
    int after = static_cast<int>(env.plusarg("step_after", 40));
    bench.spec.cfo_step = env.plusarg_double("cfo_step", 0.01);
    bench.spec.cfo_step_at = symbol_start(mode, mode.sync_period + after);
  }
  return mode;
}


// sync words end to end: runs, word misses, resets and aborts in a sync job, commits in a burst
int test_sync(Env &env) {
  std::map<int, SyncWord> words = read_sync_words(env);
  Bench bench(env);
  SyncSetup setup;
  BurstMode mode = sync_mode(env, words, bench, setup);

  std::string event = env.plusarg_string("event", "");
  int count = static_cast<int>(env.plusarg("bursts", 2));
  Traffic traffic = repeat_traffic(mode, count, 300, 600, bench.rng);
  BurstMode second = mode;
  RxConfig second_rx = bench.rx;
  if (event == "commit" || event == "free_in_product") {
    second.constellation = static_cast<int>(env.plusarg("const_b", 1));
    second.nsym = static_cast<int>(env.plusarg("nsym_b", mode.nsym));
    apply_setup(env, words, read_setup(env, "_b"), second, second_rx);
    for (int b = 1; b < count; b++) traffic.modes[b] = second;
  }
  bool resets = event == "soft_reset" || event == "hard_reset" || event == "abort" || event == "poison_data";
  if (resets) traffic.gaps[std::min(2, count - 1)] = 6000;
  if (event == "free_in_product") traffic.lead = 2000;  // room to stage bank 1 first
  bench.build(traffic);
  env.scoreboard.measure_latency = env.has_plusarg("latency");
  bench.start(mode);

  // bank 1 is untouched since rst_n, and its AVG_WEIGHT must hold the setting for 255-chip words at the data level
  int reset_weight = 0;
  int reset_change = 0;
  recommended(255, 1.0, reset_weight, reset_change);
  uint32_t avg_weight = env.apb.read(OK_RX_BANK_BASE(1) + OK_RX_BANK_AVG_WEIGHT);
  uint32_t expected_weight = OK_RX_FIELD_PUT(OK_RX_BANK_AVG_WEIGHT_W, reset_weight) |
                             OK_RX_FIELD_PUT(OK_RX_BANK_AVG_WEIGHT_CHANGE, reset_change);
  env.check(avg_weight == expected_weight && avg_weight == OK_RX_BANK_AVG_WEIGHT_RESET,
            "bank 1 AVG_WEIGHT after reset " + std::to_string(avg_weight) + ", expected " + std::to_string(expected_weight));
#ifdef TB_MODEL
  env.check(env.model->apb_read(OK_RX_BANK_BASE(1) + OK_RX_BANK_AVG_WEIGHT) == avg_weight,
            "bank 1 AVG_WEIGHT after reset differs from the reference model");
#endif
  for (size_t a = 0; a < bench.stream->last_taps.size(); a++) {
    std::printf("channel of the last burst, antenna %zu tap powers:", a);
    for (const cd &tap : bench.stream->last_taps[a]) std::printf(" %.3f", std::norm(tap));
    std::printf("\n");
  }

  std::vector<BurstMode> modes = traffic.modes;
  std::vector<RxConfig> configs(count, bench.rx);
  if (event == "free_in_product") {
    // bank 1 is staged ahead and committed during burst 0, whose last word's matrix product is
    // still running when its end marker frees bank 0, and bank 0 is then written at once
    for (int b = 1; b < count; b++) configs[b] = second_rx;
    env.program_bank(1, second, second_rx);
    env.check(env.source.position() < bench.bursts[0].start, "bank 1 staged after burst 0 began");
    env.run_until_position(bench.bursts[0].start + bench.bursts[0].burst.lts_start);
    env.check(env.top->gain_freeze == 1, "burst 0 not detected before the commit");
    env.commit(1);
    auto bank0 = [&]() {
      uint32_t status = env.apb.read(OK_RX_BANK_STATUS);
      return field(status, OK_RX_BANK_STATUS_BANK0_STATE_MASK, OK_RX_BANK_STATUS_BANK0_STATE_SHIFT);
    };
    uint64_t limit = env.cycle + 40000;
    uint32_t previous = 99;
    for (uint32_t state = bank0(); state != OK_RX_BANK_STATE_FREE && env.cycle < limit; state = bank0()) {
      if (state != previous && env.has_plusarg("trace")) {
        std::printf("  cycle %llu: BANK_STATUS 0x%08x\n", static_cast<unsigned long long>(env.cycle),
                    env.apb.read(OK_RX_BANK_STATUS));
        std::fflush(stdout);
      }
      previous = state;
    }
    env.check(env.cycle < limit, "bank 0 never FREE after burst 0");
    uint64_t freed = env.cycle;
    std::printf("bank 0 FREE at cycle %llu\n", static_cast<unsigned long long>(freed));
    if (env.has_plusarg("trace")) print_sync_events(env);
    std::fflush(stdout);
    std::vector<uint16_t> saved = bench.rx.sync_matrix;
    for (auto &element : bench.rx.sync_matrix) element = static_cast<uint16_t>(element ^ 0x8000);
    env.program_bank(0, mode, bench.rx);
    bench.rx.sync_matrix = saved;
    uint64_t last_tap = 0;
    for (const auto &sync : env.sync_events) {
      if (sync.kind == 2 && sync.cycle < freed) last_tap = sync.cycle;
    }
    env.check(last_tap > 0, "no word of burst 0 reached the channel estimator before bank 0 was freed");
    long margin = static_cast<long>(last_tap + 1032) - static_cast<long>(freed);
    std::printf("bank 0 FREE at cycle %llu, %ld cycles before a 1,032-cycle product of the last word ends\n",
                static_cast<unsigned long long>(freed), margin);
    env.measures.push_back("sync_bank_free_before_product_end_cycles " + std::to_string(margin));
  } else if (event == "commit") {
    for (int b = 1; b < count; b++) configs[b] = second_rx;
    // stage and commit once burst 0 is detected, before its first word
    env.run_until_position(bench.bursts[0].start + bench.bursts[0].burst.lts_start);
    env.check(env.top->gain_freeze == 1, "burst 0 not detected before the commit");
    env.program_bank(1, second, second_rx);
    env.commit(1);
    size_t word = bench.bursts[0].start + (bench.bursts[0].burst.sync_start.empty()
                                               ? bench.bursts[0].burst.tx.size()
                                               : bench.bursts[0].burst.sync_start.back());
    env.check(env.source.position() < word, "commit finished after the last word of burst 0");
    uint32_t status = bench.read(OK_RX_BANK_STATUS);
    env.check(field(status, OK_RX_BANK_STATUS_BANK1_STATE_MASK, OK_RX_BANK_STATUS_BANK1_STATE_SHIFT) ==
                  OK_RX_BANK_STATE_COMMITTED,
              "bank 1 not COMMITTED during burst 0, BANK_STATUS " + std::to_string(status));
  } else if (event == "refuse") {
    // a sync mode that breaks one commit rule is refused during burst 0 and leaves bank 1 STAGED,
    // then the same mode at the rule's limit is taken from burst 1 on
    std::string rule = env.plusarg_string("refuse", "ratio");
    RxConfig refused = bench.rx;
    RxConfig limit = bench.rx;
    uint32_t expected_rule = OK_RX_RULE_SYNC_PATH_RATIO;
    if (rule == "ratio") {
      refused.first_path_ratio_u8 = static_cast<int>(OK_RX_SYNC_MIN_PATH_RATIO) - 1;
      limit.first_path_ratio_u8 = static_cast<int>(OK_RX_SYNC_MIN_PATH_RATIO);
    } else if (rule == "ratio_high") {
      refused.first_path_ratio_u8 = static_cast<int>(OK_RX_SYNC_MAX_PATH_RATIO) + 1;
      limit.first_path_ratio_u8 = static_cast<int>(OK_RX_SYNC_MAX_PATH_RATIO);
    } else {
      expected_rule = OK_RX_RULE_SYNC_BACKOFF;
      refused.backoff = 0;
      refused.time_loop = false;
      limit.backoff = 1;
      limit.time_loop = false;
    }
    env.run_until_position(bench.bursts[0].start + bench.bursts[0].burst.lts_start);
    env.check(env.top->gain_freeze == 1, "burst 0 not detected before the commit");
    env.check(env.apb.write(OK_RX_IRQ_STATUS, OK_RX_IRQ_ALL), "IRQ_STATUS write");
    env.program_bank(1, mode, refused);
    env.check(env.apb.write(OK_RX_COMMIT, OK_RX_FIELD_PUT(OK_RX_COMMIT_BANK, 1)), "COMMIT write refused");
    uint32_t status = 0;
    for (int i = 0; i < 200; i++) {
      status = env.apb.read(OK_RX_BANK_STATUS);
      if (!(status & OK_RX_BANK_STATUS_COMMIT_BUSY_MASK)) break;
    }
    uint32_t cfg_error = env.apb.read(OK_RX_CFG_ERROR);
    uint32_t irq = env.apb.read(OK_RX_IRQ_STATUS);
    char text[200];
    std::snprintf(text, sizeof(text), "CFG_ERROR 0x%08x after a %s commit, expected 0x%08x", cfg_error, rule.c_str(),
                  expected_rule | OK_RX_CFG_ERROR_BANK_MASK);
    env.check(cfg_error == (expected_rule | OK_RX_CFG_ERROR_BANK_MASK), text);
    std::snprintf(text, sizeof(text), "BANK_STATUS 0x%08x, bank 1 not STAGED after the refused commit", status);
    env.check(field(status, OK_RX_BANK_STATUS_BANK1_STATE_MASK, OK_RX_BANK_STATUS_BANK1_STATE_SHIFT) ==
                  OK_RX_BANK_STATE_STAGED,
              text);
    env.check((irq & OK_RX_IRQ_COMMIT_REFUSED) && !(irq & OK_RX_IRQ_COMMIT_APPLIED),
              "IRQ_STATUS 0x" + std::to_string(irq) + " without COMMIT_REFUSED alone");
#ifdef TB_MODEL
    uint32_t model_status = env.model->apb_read(OK_RX_BANK_STATUS);
    uint32_t model_error = env.model->apb_read(OK_RX_CFG_ERROR);
    // the model runs ahead of the port, so only the commit events are compared
    uint32_t commit_events = OK_RX_IRQ_COMMIT_REFUSED | OK_RX_IRQ_COMMIT_APPLIED;
    uint32_t model_irq = env.model->apb_read(OK_RX_IRQ_STATUS) & commit_events;
    irq &= commit_events;
    std::snprintf(text, sizeof(text),
                  "BANK_STATUS 0x%08x CFG_ERROR 0x%08x IRQ_STATUS 0x%08x, reference model 0x%08x 0x%08x 0x%08x", status,
                  cfg_error, irq, model_status, model_error, model_irq);
    std::printf("%s\n", text);
    env.check(status == model_status && cfg_error == model_error && irq == model_irq, text);
#endif
    env.program_bank(1, mode, limit);
    env.commit(1);
    for (int b = 1; b < count; b++) configs[b] = limit;
  } else if (event == "poison_sync") {
    // one read of burst 1's word is overwritten, delay cycles into its job, and the word counts as missed
    const PlacedBurst &placed = bench.bursts[1];
    int word = static_cast<int>(env.plusarg("word", 1));
    env.check(word < static_cast<int>(placed.burst.sync_start.size()), "burst 1 has no such word");
    env.run_until_position(placed.start + placed.burst.sync_start[word]);
    int length = static_cast<int>(mode.sync_chips.size());
    arm_ring_poison(env, 1, length + 63, static_cast<int>(env.plusarg("delay", 0)));
#ifdef TB_MODEL
    env.model->poison_sync_word(1, word);
#endif
    modes[1].sync_blank_word = word;
    auto last_beat = [&]() {
      for (const auto &sync : env.sync_events) {
        if (sync.kind == 1 && sync.burst_id == 1 && sync.word == word) return true;
      }
      return false;
    };
    env.check(wait_for(env, last_beat, 4000), "correlation job of burst 1 word " + std::to_string(word) + " never ended");
    uint64_t ended = env.cycle;
    bool inside = !env.poisoned_reads.empty() && env.poisoned_reads.front().first == 1 &&
                  env.poisoned_reads.front().second <= ended;
    std::printf("word %d read overwritten at cycle %llu, its job ended by %llu\n", word,
                static_cast<unsigned long long>(env.poisoned_reads.empty() ? 0 : env.poisoned_reads.front().second),
                static_cast<unsigned long long>(ended));
    env.check(inside, "the forced overrun did not fall in the word's correlation job");
  } else if (resets) {
    // burst 1: a word's correlation job is issued once its last sample plus 47 has arrived
    const PlacedBurst &placed = bench.bursts[1];
    int word = static_cast<int>(env.plusarg("word", 1));
    env.check(word < static_cast<int>(placed.burst.sync_start.size()), "burst 1 has no such word");
    size_t issue = placed.start + placed.burst.sync_start[word] + mode.sync_chips.size() + 47;
    env.run_until_position(issue - 16);
    auto issued = [&]() {
      for (const auto &sync : env.sync_events) {
        if (sync.kind == 0 && sync.burst_id == 1 && sync.word == word) return true;
      }
      return false;
    };
    env.check(wait_for(env, issued, 4000), "correlation job of burst 1 word " + std::to_string(word) + " never issued");
    if (event != "poison_data") {
      env.run(env.plusarg("delay", 40));
      env.check(env.top->gain_freeze == 1, "burst 1 not in progress at the sync job");
      SyncState state = sync_state(env, env.cycle);
      std::string expect = env.plusarg_string("expect", "correlation");
      env.check(expect == "correlation" ? state.correlating : state.product,
                event + " not placed in the " + expect + " of a word");
    }
    if (event == "poison_data") {
      // the next data job's read is overwritten once the framer holds a CIR set of burst 1 and the
      // channel estimator has taken the next word's taps
      env.scoreboard.allow_model_resync = true;
      auto held = [&]() {
        int sets = 0;
        int refreshes = 0;
        uint64_t begin = 0;
        for (const auto &sync : env.sync_events) {
          if (sync.kind == 0 && sync.burst_id == 1 && begin == 0) begin = sync.cycle;
          if (begin == 0) continue;
          if (sync.kind == 3) sets++;
          if (sync.kind == 4 && sync.burst_id == 1) refreshes++;
        }
        return begin != 0 && sets > refreshes && sync_state(env, env.cycle).product;
      };
      env.check(wait_for(env, held, 20000), "burst 1 never held a CIR set with the next word's taps taken");
      std::printf("set held and the next taps taken by cycle %llu\n", static_cast<unsigned long long>(env.cycle));
      arm_ring_poison(env, 0, 0, static_cast<int>(env.plusarg("delay", 0)));
      uint32_t overruns = bench.read(OK_RX_OVERRUN_COUNT);
      bool seen = false;
      uint64_t limit = env.cycle + 20000;
      while (env.cycle < limit && !seen) {
        env.run(8);
        seen = bench.read(OK_RX_OVERRUN_COUNT) != overruns;
      }
      env.check(seen, "no overrun within 20,000 cycles of the forced read");
      env.check(!env.poisoned_reads.empty(), "the forced read never came");
      if (!env.poisoned_reads.empty()) {
        uint64_t at = env.poisoned_reads.front().second;
        SyncState state = sync_state(env, at);
        int sets = 0;
        int refreshes = 0;
        for (const auto &sync : env.sync_events) {
          if (sync.cycle > at) break;
          if (sync.kind == 3) sets++;
          if (sync.kind == 4 && sync.burst_id == 1) refreshes++;
        }
        std::printf("data read overwritten at cycle %llu, overrun seen by %llu, %s\n",
                    static_cast<unsigned long long>(at), static_cast<unsigned long long>(env.cycle),
                    state.product ? "the next word's taps taken and its set not sent" : "no set waiting");
        env.check(state.product, "the forced read came after the next word's set was sent");
      }
    } else if (event == "soft_reset") {
      env.scoreboard.allow_close_out = true;
      env.check(env.apb.write(OK_RX_CTRL, OK_RX_CTRL_SOFT_RESET_MASK), "CTRL write");
      env.run(60);
      env.check(env.top->gain_freeze == 0, "gain_freeze high during the soft reset");
      env.check(env.apb.write(OK_RX_CTRL, 0), "CTRL write");
      env.check(!env.scoreboard.mid_symbol(), "partial symbol left open after the soft reset");
    } else if (event == "hard_reset") {
      // tables are undefined after rst_n, so the bank is written again
      env.hard_reset(5);
      env.program_globals(bench.rx);
      env.program_bank(0, mode, bench.rx);
      env.commit(0);
      env.check(env.wait_bank_state(0, OK_RX_BANK_STATE_ACTIVE, 2000), "bank 0 never became ACTIVE after rst_n");
    } else {
      // hold the stream until the ring overruns, the model has no overrun
      env.scoreboard.allow_model_resync = true;
      env.sink.set_policy(Backpressure::kHold);
      uint64_t hold_end = env.cycle + env.plusarg("hold", 24000);
      uint32_t overruns = bench.read(OK_RX_OVERRUN_COUNT);
      bool seen = false;
      // the overrun is decided at a job start, which can come after the stream is released
      while (env.cycle < hold_end + 20000 && !seen) {
        env.run(32);
        if (env.cycle >= hold_end) env.sink.set_policy(Backpressure::kNone);
        if (bench.read(OK_RX_OVERRUN_COUNT) == overruns) continue;
        seen = true;
        SyncState at = sync_state(env, env.cycle);
        std::printf("overrun by cycle %llu, %s\n", static_cast<unsigned long long>(env.cycle),
                    at.correlating ? "in a correlation job"
                    : at.product   ? "with taps taken and no CIR set sent"
                                   : "with no correlation or product under way");
        // a CIR set sent in burst 1 with no refresh job after it is one the framer holds
        uint64_t burst_begin = 0;
        for (const auto &sync : env.sync_events) {
          if (sync.kind == 0 && sync.burst_id == 1) {
            burst_begin = sync.cycle;
            break;
          }
        }
        int sets = 0;
        int refreshes = 0;
        int owed = 0;
        for (const auto &sync : env.sync_events) {
          if (sync.cycle < burst_begin || sync.cycle > env.cycle) continue;
          if (sync.kind == 3) sets++;
          if (sync.kind == 4 && sync.burst_id == 1) refreshes++;
          // a job's result follows its last tap, and no job starts after the abort
          if (sync.kind == 0 && sync.burst_id == 1) owed++;
          if (sync.kind == 2 && owed > 0) owed--;
        }
        std::printf("burst 1 by then: %d CIR sets sent, %d refresh jobs, %d word result owed\n", sets, refreshes,
                    owed);
        if (env.has_plusarg("expect_held")) {
          env.check(sets > refreshes && at.product, "overrun without a CIR set held and the next one in the product");
        }
        if (env.has_plusarg("expect_owed")) {
          env.check(owed > 0, "overrun with no word result owed by the fine timing unit");
        }
      }
      env.check(seen, "no overrun within 20,000 cycles of the hold");
      env.run(hold_end > env.cycle ? hold_end - env.cycle : 0);
      env.sink.set_policy(Backpressure::kNone);
    }
    env.check(env.source.position() < bench.bursts[2].start, "burst 2 began before the reset or abort was over");
  }
  if (env.has_plusarg("trace")) {
    // sync results as the reference model reports them
    uint32_t last_count = 0;
    while (!env.source.done()) {
      env.tick();
#ifdef TB_MODEL
      uint32_t count = env.model->apb_read(OK_RX_SYNC_FOUND_COUNT) + env.model->apb_read(OK_RX_SYNC_MISSED_COUNT);
      if (count != last_count) {
        std::printf("  sample %zu: model SYNC_LAST 0x%03x BURST_SYNC 0x%08x\n", env.source.position(),
                    env.model->apb_read(OK_RX_SYNC_LAST), env.model->apb_read(OK_RX_BURST_SYNC));
        last_count = count;
      }
#endif
    }
  }
  WordLog port_words;
  WordLog model_words;
  uint64_t drain = env.plusarg("drain", 8000);
  if (env.has_plusarg("word_shifts")) {
    // SYNC_LAST after every word decision, from the port and from the model
    auto poll = [&]() {
      port_words.poll(env.apb.read(OK_RX_SYNC_FOUND_COUNT) + env.apb.read(OK_RX_SYNC_MISSED_COUNT),
                      [&]() { return env.apb.read(OK_RX_SYNC_LAST); });
#ifdef TB_MODEL
      model_words.poll(env.model->apb_read(OK_RX_SYNC_FOUND_COUNT) + env.model->apb_read(OK_RX_SYNC_MISSED_COUNT),
                       [&]() { return env.model->apb_read(OK_RX_SYNC_LAST); });
#endif
    };
    while (!env.source.done()) {
      env.run(64);
      poll();
    }
    for (uint64_t waited = 0; waited < drain; waited += 64) {
      env.run(64);
      poll();
    }
    drain = 0;
  }
  bench.drain(drain);

  if (env.has_plusarg("min_slips")) {
    // a positive clock offset compresses the signal, so the windows must slip early
    uint32_t late = bench.read(OK_RX_SLIP_LATE_COUNT);
    uint32_t early = bench.read(OK_RX_SLIP_EARLY_COUNT);
    uint32_t wanted = static_cast<uint32_t>(env.plusarg("min_slips", 1));
    uint32_t along = bench.spec.sco_ppm > 0.0 ? early : late;
    std::printf("slips: late %u, early %u at %.1f ppm\n", late, early, bench.spec.sco_ppm);
    env.measures.push_back("sync_slips_late " + std::to_string(late));
    env.measures.push_back("sync_slips_early " + std::to_string(early));
    env.check(along >= wanted, std::to_string(along) + " slips along the clock offset, fewer than " +
                                   std::to_string(wanted));
  }

  if (env.has_plusarg("expect_stall")) check_taps_held(env, count);
  if (env.has_plusarg("word_shifts")) check_word_shifts(env, modes, configs, port_words, model_words);
  if (env.has_plusarg("windows")) check_windows(env, bench, modes, bench.rx);

  auto &results = env.scoreboard.results;
  double ber_limit = env.plusarg_double("ber", ber_limit_for(mode.constellation));
  if (mode.sync_jump != 0 && mode.sync_jump_word >= 0) {
    // a real move is corrected from the slot m + J on, so symbols m + 1 to m + J - 1 are read with it
    // (framer chapter, Sync words) and one cut short loses its tail, while a move inside the dead zone
    // is never corrected and left to the back-off
    int before = (mode.sync_jump_word + 1) * mode.sync_period - 1;
    int corrected = applied_shift(mode.sync_jump) != 0 ? before + refresh_offset(mode) : before + 1;
    long bits = 0;
    long wrong = 0;
    for (const auto &result : results) {
      for (size_t m = 0; m < result.symbol_errors.size(); m++) {
        int symbol = static_cast<int>(m);
        if ((symbol > before && symbol < corrected) || (mode.sync_jump < 0 && symbol == before)) continue;
        wrong += result.symbol_errors[m];
        bits += result.ndata * constellation_bits(result.constellation);
      }
    }
    double ber = bits ? static_cast<double>(wrong) / bits : 1.0;
    char text[200];
    std::string span = corrected > before + 1
                           ? "symbols " + std::to_string(before + 1) + " to " + std::to_string(corrected - 1)
                           : std::string("no symbol after the word");
    std::snprintf(text, sizeof(text), "bit error rate %.3g over %ld bits, %s%s left out", ber, bits, span.c_str(),
                  mode.sync_jump < 0 ? " and the one cut short" : "");
    std::printf("%s\n", text);
    env.check(ber <= ber_limit, text);
    ber_limit = 1.0;
  }
  if (event == "poison_sync") {
    env.check(bench.read(OK_RX_OVERRUN_COUNT) == 0 && bench.read(OK_RX_ABORT_COUNT) == 0,
              "an overwritten sync-word read aborted the burst or counted an overrun");
  }
  if (!resets) {
    bench.check_all_received(ber_limit);
    check_sync_counts(env, modes, configs, count);
    check_refresh_jobs(env, modes, configs);
    check_refresh_slots(env, bench, modes, configs);
    bool committed = event == "commit" || event == "free_in_product" || event == "refuse";
    bench.check_last_burst(count - 1, OK_RX_END_KIND_DONE, modes[count - 1].nsym, committed ? 1 : 0);
    if (committed && results.size() >= 2) {
      env.check(results[0].constellation == mode.constellation && results[0].symbols == mode.nsym,
                "burst 0 did not keep the mode it started with");
      env.check(results[1].constellation == second.constellation && results[1].symbols == second.nsym,
                "burst 1 did not take the committed mode");
    }
  } else {
    int complete_after = 0;
    for (const auto &result : results) {
      if (result.matched >= 2 && result.last_seen && result.symbols == mode.nsym) {
        complete_after++;
        env.check(result.bit_errors <= ber_limit * result.bits, "bit errors in burst " + std::to_string(result.matched));
      }
    }
    env.check(complete_after == count - 2, "bursts after the " + event + " received whole: " +
                                               std::to_string(complete_after) + " of " + std::to_string(count - 2));
    env.check(!results.empty() && results[0].matched == 0 && results[0].last_seen, "burst 0 incomplete");
    if (event == "abort") {
      env.check(bench.read(OK_RX_ABORT_COUNT) == 1, "ABORT_COUNT not 1");
      // every word of burst 1 has sent its last tap when its end marker leaves the framer
      int owed = 0;
      bool begun = false;
      bool closed = false;
      for (const auto &sync : env.sync_events) {
        if (sync.kind == 0 && sync.burst_id == 1) begun = true;
        if (!begun) continue;
        if (sync.kind == 6 && sync.burst_id == 1) {
          closed = true;
          break;
        }
        if (sync.kind == 0 && sync.burst_id == 1) owed++;
        if (sync.kind == 2 && owed > 0) owed--;
      }
      env.check(closed, "no end marker of burst 1 after its words");
      env.check(owed == 0, "end marker of burst 1 sent with " + std::to_string(owed) + " word result owed");
      env.check(bench.read(OK_RX_DONE_COUNT) == static_cast<uint32_t>(count - 1), "DONE_COUNT not bursts - 1");
      env.check(results.size() >= 2 && results[1].matched == 1 && !results[1].last_seen, "burst 1 was not cut short");
    } else {
      env.check(env.scoreboard.close_outs <= 1, "more than one close-out beat");
    }
    bench.check_last_burst(results.empty() ? 0 : results.back().burst_id, OK_RX_END_KIND_DONE, mode.nsym, 0);
  }

  if (!env.scoreboard.allow_model_resync) compare_burst_status(env, "after the last burst");

  if (env.has_plusarg("cfo_step") && bench.rx.freq_loop) {
    // the carrier the NCO follows at the end, against the offset sent (the pilot tracker chapter
    // has the loop within 1% of a step about 130 symbols after it, the rest is the fine estimate's error)
    uint32_t word = bench.read(OK_RX_COARSE_CFO) + bench.read(OK_RX_FINE_CFO) + bench.read(OK_RX_LOOP_FREQ);
    double followed = static_cast<double>(static_cast<int32_t>(word)) / 4294967296.0 * mode.n();
    double sent = bench.spec.cfo + bench.spec.cfo_step;
    char text[160];
    std::snprintf(text, sizeof(text), "sync_cfo_step_followed_subcarriers %.5f", followed);
    env.measures.push_back(text);
    std::snprintf(text, sizeof(text), "carrier followed at the end %.5f subcarrier, sent %.5f", followed, sent);
    env.check(std::fabs(followed - sent) <= 0.15 * std::fabs(bench.spec.cfo_step), text);
  }

  if (env.scoreboard.measure_latency) {
    // every data symbol, and those whose estimate a refresh has just changed
    uint64_t target = 2 * 4 * static_cast<uint64_t>(mode.n() + mode.guard);
    const LatencyStats &latency = env.scoreboard.latency;
    // the slot m + J of a refreshed word, whose data job follows the refresh job, and only for a word
    // whose slot is a data symbol, as a later slot gets no refresh
    uint64_t after_refresh = 0;
    uint64_t later = 0;
    int period = std::max(1, mode.sync_period);
    int delay = refresh_offset(mode);
    int refreshed = 0;
    for (int word = 1; word < mode.sync_words(); word++) {
      int slot = (word + 1) * period - 1 + delay;
      if (word % std::max(1, setup.refresh) == 0 && slot <= mode.nsym - 1) refreshed++;
    }
    for (const auto &entry : latency.symbols) {
      int m = entry.symbol;
      if (m > 0) later = std::max(later, entry.cycles);
      for (int word = 1; word < mode.sync_words(); word++) {
        int slot = (word + 1) * period - 1 + delay;
        if (word % std::max(1, setup.refresh) == 0 && m == slot) after_refresh = std::max(after_refresh, entry.cycles);
      }
    }
    if (env.has_plusarg("trace")) {
      for (const auto &entry : latency.symbols) {
        std::printf("  burst %d symbol %d latency %llu cycles\n", entry.burst, entry.symbol,
                    static_cast<unsigned long long>(entry.cycles));
      }
    }
    std::string tag = "n" + std::to_string(mode.n()) + "_g" + std::to_string(mode.guard) + "_l" +
                      std::to_string(mode.sync_chips.size()) + "_k" + std::to_string(mode.sync_period);
    env.measures.push_back("sync_latency_max_cycles_" + tag + " " + std::to_string(latency.max_cycles));
    env.measures.push_back("sync_latency_symbol0_cycles_" + tag + " " + std::to_string(latency.max_symbol0));
    env.measures.push_back("sync_latency_later_cycles_" + tag + " " + std::to_string(latency.max_later));
    env.measures.push_back("sync_latency_after_refresh_cycles_" + tag + " " + std::to_string(after_refresh));
    std::printf("latency: symbol 0 %llu, later symbols %llu, slot m + %d of %d refreshed words %llu cycles\n",
                static_cast<unsigned long long>(latency.max_symbol0), static_cast<unsigned long long>(later), delay,
                refreshed, static_cast<unsigned long long>(after_refresh));
    long symbols = 0;
    for (const auto &placed : bench.bursts) symbols += placed.burst.mode.nsym;
    env.check(latency.count == symbols, "latency measured on " + std::to_string(latency.count) + " of " +
                                            std::to_string(symbols) + " data symbols");
    // a mode without words has no refresh to measure after
    bool words = mode.sync_words() > 0;
    env.check(latency.count > 0 && (!words || (refreshed > 0 && after_refresh > 0)),
              "no latency measured after a refresh");
    std::string first_over;
    for (const auto &entry : latency.symbols) {
      if (entry.symbol == 0 || entry.cycles <= target) continue;
      first_over = ", first over it burst " + std::to_string(entry.burst) + " symbol " + std::to_string(entry.symbol) +
                   " at " + std::to_string(entry.cycles) + " cycles";
      std::printf("first later symbol over the %llu-cycle target: burst %d symbol %d, %llu cycles\n",
                  static_cast<unsigned long long>(target), entry.burst, entry.symbol,
                  static_cast<unsigned long long>(entry.cycles));
      break;
    }
    env.check(later <= target, "latency of the symbols after symbol 0 " + std::to_string(later) + " cycles over the " +
                                   std::to_string(target) + "-cycle target" + first_over);
    env.check(latency.max_symbol0 <= target, "latency of data symbol 0 " + std::to_string(latency.max_symbol0) +
                                                 " cycles over the " + std::to_string(target) + "-cycle target");
  }
  if (env.has_plusarg("trace")) print_sync_events(env);
  if (env.failures) {
    bench.report();
    for (const auto &result : results) {
      std::printf("  burst id %d bit errors by symbol:", result.burst_id);
      for (long errors : result.symbol_errors) std::printf(" %ld", errors);
      std::printf("\n");
    }
  }
  return 0;
}

// EVM with the burst's words used against the same words all missed (the long-training estimate
// alone), on alternate bursts through the two banks
int test_sync_evm(Env &env) {
  std::map<int, SyncWord> words = read_sync_words(env);
  Bench bench(env);
  bench.spec.snr_db = env.plusarg_double("snr", 30.0);
  bench.spec.taps = static_cast<int>(env.plusarg("taps", 4));
  bench.spec.drift = env.plusarg_double("drift", 0.0);
  bench.spec.rise_from = env.plusarg_double("rise_from", -1.0);
  bench.spec.rise_start = env.plusarg_double("rise_start", 0.0);
  bench.rx.first_path_span = static_cast<int>(env.plusarg("span", 8));
  if (env.has_plusarg("loops")) {
    bench.rx.freq_loop = true;
    bench.rx.loop_gain = OK_RX_FIELD_PUT(OK_RX_BANK_LOOP_GAIN_FREQ_KP, 3) | OK_RX_FIELD_PUT(OK_RX_BANK_LOOP_GAIN_FREQ_KI, 8);
  }
  int echo = static_cast<int>(env.plusarg("echo", 0));
  if (echo > 0) {
    bench.spec.fixed_taps.assign(echo + 1, cd(0.0, 0.0));
    bench.spec.fixed_taps[0] = cd(std::sqrt(0.5), 0.0);
    bench.spec.fixed_taps[echo] = cd(std::sqrt(0.5), 0.0);
  }
  BurstMode mode = bench.base_mode();
  SyncSetup setup = read_setup(env);
  RxConfig refresh_rx = bench.rx;
  apply_setup(env, words, setup, mode, refresh_rx);
  RxConfig lts_rx = refresh_rx;

  // a carrier offset from the end of the long training on, which the fine estimate cannot see, given as
  // the turn it adds over the data symbols and words of one burst
  double residual = env.plusarg_double("residual", 0.0);
  if (residual != 0.0) {
    long span = static_cast<long>(mode.nsym) * (mode.n() + mode.guard) +
                static_cast<long>(mode.sync_words()) * static_cast<long>(mode.sync_chips.size());
    bench.spec.cfo_step = residual * mode.n() / static_cast<double>(span);
    std::printf("residual carrier %.6f subcarrier from the end of the long training, %.3f turn over %ld samples\n",
                bench.spec.cfo_step, residual, span);
  }
  if (env.has_plusarg("residual_spacing")) bench.spec.cfo_step = env.plusarg_double("residual_spacing", 0.01);
  lts_rx.sync_quality = 0xFFFF;  // 256 P >= Q mean can never hold, as P is at most 64 mean
  bench.rx = refresh_rx;

  int count = static_cast<int>(env.plusarg("bursts", 2));
  bool paired = env.has_plusarg("paired");
  // with +sts_offset both bursts of a pair use the words, and the first one's short training is sent that many
  // spacings off the rest of the burst, so its coarse word leaves that residual for the fine estimate
  double sts_offset = env.plusarg_double("sts_offset", 0.0);
  if (sts_offset != 0.0) lts_rx = refresh_rx;
  Traffic traffic = repeat_traffic(mode, count, 2000, 2000, bench.rng);
  if (paired) traffic.lead = 2000;
  bench.build(traffic);
  if (paired) {
    // each odd burst repeats the received samples of the one before, noise included, so a pair
    // differs only in its bank's SYNC_QUALITY
    constexpr size_t kBefore = 1500;
    constexpr size_t kAfter = 400;
    for (int b = 1; b < count; b += 2) {
      const PlacedBurst &source = bench.bursts[b - 1];
      PlacedBurst &copy = bench.bursts[b];
      bench.stream->repeat(source.start - kBefore, copy.start - kBefore,
                           kBefore + source.burst.tx.size() + kAfter);
      copy.burst = source.burst;
      if (sts_offset != 0.0) {
        size_t training_end = source.start + source.burst.lts_start - mode.guard;
        bench.stream->turn(source.start - kBefore, training_end, sts_offset / mode.n());
      }
    }
  }
  bench.start(mode);
  std::vector<RxConfig> configs;
  for (int b = 0; b < count; b++) configs.push_back(b % 2 == 0 ? refresh_rx : lts_rx);
  for (int b = 1; b < count; b++) {
    const PlacedBurst &previous = bench.bursts[b - 1];
    env.run_until_position(previous.start + previous.burst.lts_start + mode.n());
    env.check(env.wait_bank_state(b % 2, OK_RX_BANK_STATE_FREE, 400000), "bank " + std::to_string(b % 2) + " never FREE");
    env.program_bank(b % 2, mode, configs[b]);
    env.commit(b % 2);
    env.check(env.source.position() < bench.bursts[b].start, "bank for burst " + std::to_string(b) + " committed late");
  }
  bench.drain(static_cast<uint64_t>(env.plusarg("drain", 12000)));
  // the model's own equalized symbols, to measure a rule before the design has it
  if (env.has_plusarg("model_evm")) env.compare_symbols_with_model(false);
  compare_burst_status(env, "after the last burst");
  bench.check_all_received(env.plusarg_double("ber", ber_limit_for(mode.constellation)));
  std::vector<BurstMode> modes(count, mode);
  check_sync_counts(env, modes, configs, count);
  check_refresh_jobs(env, modes, configs);
  check_refresh_slots(env, bench, modes, configs);

  // symbols whose estimate has had the first refresh after the warm-up of 2^w channel words, unless given
  int first_refresh = (1 << setup.weight) * std::max(1, setup.refresh);
  int first = static_cast<int>(
      env.plusarg("evm_from", (first_refresh + 1) * mode.sync_period - 1 + refresh_offset(mode)));
  env.check(first < mode.nsym, "no symbol left after the first refresh at symbol " + std::to_string(first));
  Evm refreshed;
  Evm lts_only;
  for (int b = 0; b < count; b++) add_evm(env, bench, b, first, b % 2 == 0 ? refreshed : lts_only);
  std::string tag = env.plusarg_string("tag", "n" + std::to_string(mode.n()));
  char text[200];
  if (paired) {
    for (int b = 1; b < count; b += 2) {
      Evm with;
      Evm without;
      add_evm(env, bench, b - 1, first, with);
      add_evm(env, bench, b, first, without);
      std::snprintf(text, sizeof(text), "sync_evm_pair_db_%s_burst%d %.2f %.2f %.2f", tag.c_str(), b - 1, with.db(),
                    without.db(), with.db() - without.db());
      env.measures.push_back(text);
      std::printf("pair %d: EVM %.2f dB with refreshes, %.2f dB without, difference %+.2f dB\n", b / 2, with.db(),
                  without.db(), with.db() - without.db());
    }
  }
  std::snprintf(text, sizeof(text), "sync_evm_refresh_db_%s %.2f", tag.c_str(), refreshed.db());
  env.measures.push_back(text);
  std::snprintf(text, sizeof(text), "sync_evm_lts_only_db_%s %.2f", tag.c_str(), lts_only.db());
  env.measures.push_back(text);
  env.measures.push_back("sync_evm_subcarriers_" + tag + " " + std::to_string(refreshed.count) + " " +
                         std::to_string(lts_only.count));
  env.check(refreshed.count > 0 && lts_only.count > 0, "no equalized subcarriers to measure");
  double difference = refreshed.db() - lts_only.db();
  if (env.has_plusarg("within")) {
    double within = env.plusarg_double("within", 0.2);
    const char *format = sts_offset != 0.0
                             ? "EVM with the coarse residual %.2f dB, without it %.2f dB, apart by more than %.2f dB"
                             : "EVM with refresh %.2f dB, long training only %.2f dB, apart by more than %.2f dB";
    std::snprintf(text, sizeof(text), format, refreshed.db(), lts_only.db(), within);
    env.check(std::fabs(difference) <= within, text);
  }
  if (env.has_plusarg("not_worse")) {
    double limit = env.plusarg_double("not_worse", 0.5);
    std::snprintf(text, sizeof(text), "EVM with refresh %.2f dB is more than %.2f dB above long training only %.2f dB",
                  refreshed.db(), limit, lts_only.db());
    env.check(difference <= limit, text);
  }
#ifdef TB_MODEL
  // a static channel must send no change at all, so the store keeps the long-training estimate
  long sent = env.model->sync_changes_sent();
  env.measures.push_back("sync_changes_sent_" + tag + " " + std::to_string(sent));
  std::printf("tap changes sent by the reference model: %ld\n", sent);
  if (env.has_plusarg("no_changes")) env.check(sent == 0, std::to_string(sent) + " tap changes sent on a static channel");
#endif
  if (env.has_plusarg("better")) {
    double better = env.plusarg_double("better", 1.0);
    std::snprintf(text, sizeof(text), "EVM with refresh %.2f dB is not %.2f dB below long training only %.2f dB",
                  refreshed.db(), better, lts_only.db());
    env.check(difference <= -better, text);
  }
  if (env.failures) bench.report();
  return 0;
}

#ifdef TB_MODEL
// largest difference between a word's first path and the LTS search's, over every word at one ratio
struct PathSpread {
  int largest = 0;
  long words = 0;
  long one = 0;
  long more = 0;
  long moved = 0;  // words whose shift moves the windows
  long missed = 0;  // words below the quality
  int largest_shift = 0;
};

// both searches of the reference model on the ADC samples at unity gain, with no derotation, since
// these channels carry no carrier offset before a step; each word is read where the plan puts it
// from the LTS first path, so the difference is the word's first path against the search's, and a
// word marked * moves the windows
void measure_first_paths(Env &env, const Bench &bench, const BurstMode &mode, const RxConfig &rx,
                         const std::vector<int> &ratios, std::map<int, PathSpread> &spread) {
  okm::Mode model;
  model.log2n = mode.layout.log2n;
  model.two_ant = mode.two_ant;
  model.peak_quality = rx.peak_quality;
  model.first_path_span = rx.first_path_span;
  model.sync_len = static_cast<int>(mode.sync_chips.size());
  model.sync_quality = rx.sync_quality;
  for (size_t k = 0; k < mode.sync_chips.size(); k++) {
    if (mode.sync_chips[k] < 0) model.sync_chips[k / 32] |= 1u << (k % 32);
  }
  std::vector<cd> lts = lts_time(mode.layout);
  for (uint32_t k = 0; k < 64; k++) {
    const cd &v = lts[k % lts.size()];
    uint32_t code = (v.real() < 0 ? OK_RX_LTS_REF_NEG_RE : 0) | (v.imag() < 0 ? OK_RX_LTS_REF_NEG_IM : 0);
    model.lts_ref[k / 16] |= code << OK_RX_BANK_LTS_REF_SHIFT(k);
  }
  RfAdc adc;
  auto samples = [&](size_t from, size_t count, std::vector<okm::Cint> out[2]) {
    for (int a = 0; a < 2; a++) {
      out[a].assign(count, okm::Cint{});
      if (a == 1 && !mode.two_ant) continue;
      for (size_t i = 0; i < count; i++) {
        int re = 0;
        int im = 0;
        adc.convert(bench.stream->at(a, from + i), re, im);
        out[a][i] = okm::derotate(okm::Cint{re, im}, 0);
      }
    }
  };
  constexpr size_t kBeforeLts = 32;
  for (size_t b = 0; b < bench.bursts.size(); b++) {
    const PlacedBurst &placed = bench.bursts[b];
    size_t c0 = placed.start + placed.burst.lts_start - kBeforeLts;
    std::vector<okm::Cint> search[2];
    samples(c0, mode.n() + 63, search);
    std::string line = "seed " + std::to_string(env.seed) + " burst " + std::to_string(b) + ":";
    for (int ratio : ratios) {
      model.first_path_ratio = ratio;
      okm::SearchResult lts_result = okm::lts_search(search, static_cast<uint32_t>(c0), model);
      long offset = static_cast<long>(lts_result.first_path) - static_cast<long>(placed.start + placed.burst.lts_start);
      line += " ratio " + std::to_string(ratio) + " LTS " + std::to_string(offset) + " words";
      for (int start : placed.burst.sync_start) {
        std::vector<okm::Cint> word[2];
        samples(static_cast<size_t>(static_cast<long>(placed.start + start) + offset - 16), model.sync_len + 63, word);
        int distance = static_cast<int>(lts_result.peak_index - lts_result.first_path);
        okm::SyncResult result = okm::sync_search(word, model, distance);
        PathSpread &entry = spread[ratio];
        if (!result.found) {
          line += " missed";
          entry.missed++;
          continue;
        }
        int apart = result.first - 16;
        line += " " + std::to_string(apart) + (result.shift != 0 ? "*" : "");
        entry.words++;
        entry.largest = std::max(entry.largest, std::abs(apart));
        if (std::abs(apart) == 1) entry.one++;
        if (std::abs(apart) > 1) entry.more++;
        if (result.shift != 0) entry.moved++;
        entry.largest_shift = std::max(entry.largest_shift, std::abs(result.shift));
      }
      line += ",";
    }
    std::printf("%s\n", line.c_str());
  }
}

// the word's and the LTS search's first paths on static channels, seed to seed_last, at each ratio
int test_sync_paths(Env &env) {
  std::map<int, SyncWord> words = read_sync_words(env);
  std::vector<int> ratios;
  std::istringstream list(env.plusarg_string("path_ratios", "16,32,48,64,96,128,192"));
  for (std::string item; std::getline(list, item, ',');) ratios.push_back(std::stoi(item));
  uint64_t last = env.plusarg("seed_last", env.seed);
  std::map<int, PathSpread> spread;
  std::string name = env.test;
  env.test = "sync";  // the bursts of +test=sync on the same seed
  for (uint64_t seed = env.seed; seed <= last; seed++) {
    uint64_t kept = env.seed;
    env.seed = seed;
    {
      Bench bench(env);
      SyncSetup setup;
      BurstMode mode = sync_mode(env, words, bench, setup);
      int count = static_cast<int>(env.plusarg("bursts", 2));
      bench.build(repeat_traffic(mode, count, 300, 600, bench.rng));
      measure_first_paths(env, bench, mode, bench.rx, ratios, spread);
      env.scoreboard.generated = nullptr;
    }
    env.seed = kept;
  }
  env.test = name;
  for (int ratio : ratios) {
    const PathSpread &entry = spread[ratio];
    std::printf("ratio %3d/256: %ld words found and %ld missed, first paths %ld one sample apart and %ld more "
                "(largest %d), %ld words shift the windows (largest %d)\n",
                ratio, entry.words, entry.missed, entry.one, entry.more, entry.largest, entry.moved, entry.largest_shift);
    env.measures.push_back("sync_static_words_missed_ratio" + std::to_string(ratio) + " " +
                           std::to_string(entry.missed) + " of " + std::to_string(entry.missed + entry.words));
    env.measures.push_back("sync_first_path_spread_ratio" + std::to_string(ratio) + " " +
                           std::to_string(entry.largest));
    env.measures.push_back("sync_static_words_moving_windows_ratio" + std::to_string(ratio) + " " +
                           std::to_string(entry.moved) + " of " + std::to_string(entry.words));
    // commit rule 15 lets words run at this ratio, and a static channel must never move the windows
    if (ratio >= static_cast<int>(OK_RX_SYNC_MIN_PATH_RATIO) && ratio <= static_cast<int>(OK_RX_SYNC_MAX_PATH_RATIO)) {
      env.check(entry.words > 0, "no word found at ratio " + std::to_string(ratio));
      env.check(entry.moved == 0, std::to_string(entry.moved) + " words of a static channel shift the windows at ratio " +
                                      std::to_string(ratio) + ", by up to " + std::to_string(entry.largest_shift));
    }
  }
  return 0;
}
#endif

}  // namespace

void add_sync_tests(std::map<std::string, std::function<int(Env &)>> &tests) {
  tests["sync"] = test_sync;
  tests["sync_evm"] = test_sync_evm;
#ifdef TB_MODEL
  tests["sync_paths"] = test_sync_paths;
#endif
}

}  // namespace tb
