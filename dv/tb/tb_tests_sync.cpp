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

namespace tb {

namespace {

constexpr int kLags = 32;

struct SyncWord {
  std::vector<int> chips;
  std::vector<double> inverse;  // kLags x kLags, row-major
};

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
      env.check(words[length].inverse.size() == kLags * kLags, "sync_words.txt: inverse size");
    } else if (!kind.empty()) {
      env.check(false, "sync_words.txt: unparsed line " + kind);
    }
  }
  env.check(!words.empty(), "sync_words.txt missing, prepare.py did not run");
  return words;
}

// aperiodic autocorrelation of the chips against the NumPy inverse, as a guard on the file
void check_inverse(Env &env, const SyncWord &word) {
  int length = static_cast<int>(word.chips.size());
  double worst = 0.0;
  for (int r = 0; r < kLags; r++) {
    for (int c = 0; c < kLags; c++) {
      double sum = 0.0;
      for (int j = 0; j < kLags; j++) {
        int lag = std::abs(r - j);
        double rho = 0.0;
        for (int k = 0; k + lag < length; k++) rho += word.chips[k] * word.chips[k + lag];
        sum += rho * word.inverse[kLags * j + c];
      }
      worst = std::max(worst, std::fabs(sum - (r == c ? 1.0 : 0.0)));
    }
  }
  env.check(worst < 1e-9, "sync word inverse does not invert the autocorrelation of its chips");
}

// the CIR is wanted in FFT input units for a unit LTS entry, and the LTS sample scale is
// 1 / sqrt(used bins) on an unscaled inverse DFT, so M = N scale / amplitude times the inverse
std::vector<uint16_t> sync_matrix(const SyncWord &word, const BurstMode &mode) {
  double used = static_cast<double>(mode.layout.data_bins.size() + mode.layout.pilot_bins.size());
  double factor = mode.n() / std::sqrt(used) / mode.chip_amplitude;
  std::vector<uint16_t> matrix(kLags * kLags);
  for (int i = 0; i < kLags * kLags; i++) matrix[i] = to_half(word.inverse[i] * factor);
  return matrix;
}

struct SyncSetup {
  int length = 255;
  int period = 1;
  int refresh = 1;
  int weight = 0;
  uint32_t quality = 0x0400;
  double amplitude = 2.0;
};

SyncSetup read_setup(Env &env, const std::string &suffix = "") {
  SyncSetup setup;
  setup.length = static_cast<int>(env.plusarg("sync_len" + suffix, 255));
  setup.period = static_cast<int>(env.plusarg("sync_period" + suffix, 1));
  setup.refresh = static_cast<int>(env.plusarg("refresh" + suffix, 1));
  setup.weight = static_cast<int>(env.plusarg("weight" + suffix, 0));
  setup.quality = static_cast<uint32_t>(env.plusarg("quality" + suffix, 0x0400));
  setup.amplitude = env.plusarg_double("chip_amp" + suffix, 2.0);
  return setup;
}

void apply_setup(Env &env, const std::map<int, SyncWord> &words, const SyncSetup &setup, BurstMode &mode,
                 RxConfig &rx) {
  mode.sync_chips.clear();
  mode.sync_period = setup.period;
  mode.chip_amplitude = setup.amplitude;
  rx.sync_refresh = setup.refresh;
  rx.avg_weight = setup.weight;
  rx.sync_quality = setup.quality;
  rx.sync_matrix.clear();
  if (setup.length == 0) return;
  auto found = words.find(setup.length);
  env.check(found != words.end(), "no sync word of " + std::to_string(setup.length) + " chips in sync_words.txt");
  if (found == words.end()) return;
  check_inverse(env, found->second);
  mode.sync_chips = found->second.chips;
  rx.sync_matrix = sync_matrix(found->second, mode);
}

// first sample of data symbol m within its burst, the words before it included
long symbol_start(const BurstMode &mode, int m) {
  long words = mode.sync_period > 0 && !mode.sync_chips.empty() ? m / mode.sync_period : 0;
  return static_cast<long>(mode.sts_repeats) * mode.repeat + mode.guard + 2L * mode.n() +
         static_cast<long>(m) * (mode.n() + mode.guard) + words * static_cast<long>(mode.sync_chips.size());
}

int found_words(const BurstMode &mode, const RxConfig &rx) {
  if (rx.sync_quality >= 0xFF00) return 0;
  bool blank = mode.sync_blank_word >= 0 && mode.sync_blank_word < mode.sync_words();
  return mode.sync_words() - (blank ? 1 : 0);
}

// sync counters against the words sent, and the per-burst fields of the last burst
void check_sync_counts(Env &env, const std::vector<BurstMode> &modes, const std::vector<RxConfig> &configs,
                       int bursts_counted) {
  uint32_t found = 0;
  uint32_t missed = 0;
  for (int b = 0; b < bursts_counted; b++) {
    found += found_words(modes[b], configs[b]);
    missed += modes[b].sync_words() - found_words(modes[b], configs[b]);
  }
  uint32_t found_count = env.apb.read(OK_RX_SYNC_FOUND_COUNT);
  uint32_t missed_count = env.apb.read(OK_RX_SYNC_MISSED_COUNT);
  char text[160];
  std::snprintf(text, sizeof(text), "SYNC_FOUND_COUNT %u SYNC_MISSED_COUNT %u, words sent %u found and %u missed",
                found_count, missed_count, found, missed);
  env.check(found_count == found && missed_count == missed, text);

  const BurstMode &last = modes[bursts_counted - 1];
  uint32_t last_found = found_words(last, configs[bursts_counted - 1]);
  uint32_t last_missed = last.sync_words() - last_found;
  uint32_t burst_sync = env.apb.read(OK_RX_BURST_SYNC);
  std::snprintf(text, sizeof(text), "BURST_SYNC 0x%08x, last burst sent %u found and %u missed", burst_sync, last_found,
                last_missed);
  env.check(field(burst_sync, OK_RX_BURST_SYNC_FOUND_MASK, OK_RX_BURST_SYNC_FOUND_SHIFT) == last_found &&
                field(burst_sync, OK_RX_BURST_SYNC_MISSED_MASK, OK_RX_BURST_SYNC_MISSED_SHIFT) == last_missed,
            text);
  if (last.sync_words() == 0) return;
  // words arrive where the plan puts them, so a found word shifts by nothing unless it was moved
  uint32_t sync_last = env.apb.read(OK_RX_SYNC_LAST);
  bool last_word_found = last_found && last.sync_blank_word != last.sync_words() - 1;
  uint32_t expected = last_word_found ? OK_RX_SYNC_LAST_FOUND_MASK : 0;
  if (last_word_found && last.sync_jump_word == last.sync_words() - 1) {
    expected |= static_cast<uint32_t>(last.sync_jump) & OK_RX_SYNC_LAST_SHIFT_MASK;
  }
  std::snprintf(text, sizeof(text), "SYNC_LAST 0x%08x, expected 0x%08x", sync_last, expected);
  env.check(sync_last == expected, text);
  bool raised = env.apb.read(OK_RX_IRQ_STATUS) & OK_RX_IRQ_SYNC_MISSED;
  env.check(raised == (missed != 0), missed ? "SYNC_MISSED not raised" : "SYNC_MISSED raised with every word found");
}

// refresh jobs into the FFT: every found channel word but a burst's first, counted over found words
void check_refresh_jobs(Env &env, const std::vector<BurstMode> &modes, const std::vector<RxConfig> &configs) {
  for (size_t b = 0; b < modes.size(); b++) {
    std::vector<int> expected;
    int found = 0;
    int period = std::max(1, configs[b].sync_refresh);
    for (int w = 0; w < modes[b].sync_words(); w++) {
      if (configs[b].sync_quality >= 0xFF00 || w == modes[b].sync_blank_word) continue;
      found++;
      if ((found - 1) % period == 0 && found > 1) expected.push_back(w);
    }
    std::vector<int> seen;
    for (const auto &event : env.sync_events) {
      if (event.kind == 4 && event.burst_id == static_cast<int>(b & 0xFF)) seen.push_back(event.word);
    }
    std::string text = "burst " + std::to_string(b) + " refresh jobs for words";
    for (int w : seen) text += " " + std::to_string(w);
    text += ", expected";
    for (int w : expected) text += " " + std::to_string(w);
    env.check(seen == expected, text);
    std::printf("burst %zu: %zu refresh jobs\n", b, seen.size());
  }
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
    if (event.kind == 0) state = SyncState{true, false};
    if (event.kind == 1) state.correlating = false;
    if (event.kind == 2) state.product = true;
    if (event.kind == 3) state.product = false;
  }
  return state;
}

void print_sync_events(const Env &env) {
  static const char *names[] = {"job first beat", "job last beat", "last tap", "last CIR change", "refresh job"};
  for (const auto &event : env.sync_events) {
    std::printf("  cycle %llu: %s", static_cast<unsigned long long>(event.cycle), names[event.kind]);
    if (event.kind == 0 || event.kind == 1 || event.kind == 4) std::printf(", burst %d word %d", event.burst_id, event.word);
    std::printf("\n");
  }
}

struct Evm {
  double error = 0.0;
  double power = 0.0;
  long count = 0;
  double db() const { return count && power > 0.0 ? 10.0 * std::log10(error / power) : 0.0; }
};

// equalized subcarriers of generated burst g, symbols first to nsym - 1, against the sent points
void add_evm(Env &env, const Bench &bench, int g, int first, Evm &evm) {
  int burst_id = -1;
  for (const auto &result : env.scoreboard.results) {
    if (result.matched == g) burst_id = result.burst_id;
  }
  if (burst_id < 0) return;
  const Burst &burst = bench.bursts[g].burst;
  std::map<int, int> entries;
  for (const auto &beat : env.symbol_beats) {
    if (beat.burst_id != burst_id || beat.symbol < first || beat.symbol >= burst.mode.nsym) continue;
    int entry = entries[beat.symbol]++;
    if (entry >= static_cast<int>(burst.points[beat.symbol].size())) continue;
    cd sent = burst.points[beat.symbol][entry];
    cd got(beat.re / 4096.0, beat.im / 4096.0);
    evm.error += std::norm(got - sent);
    evm.power += std::norm(sent);
    evm.count++;
  }
}

// sync words end to end: runs, word misses, resets and aborts in a sync job, commits in a burst
int test_sync(Env &env) {
  std::map<int, SyncWord> words = read_sync_words(env);
  Bench bench(env);
  bench.spec.snr_db = env.plusarg_double("snr", 35.0);
  bench.spec.taps = static_cast<int>(env.plusarg("taps", 4));
  bench.rx.first_path_ratio_u8 = static_cast<int>(env.plusarg("ratio", 128));
  BurstMode mode = bench.base_mode();
  SyncSetup setup = read_setup(env);
  apply_setup(env, words, setup, mode, bench.rx);
  mode.sync_jump = static_cast<int>(static_cast<int64_t>(env.plusarg("jump", 0)));
  mode.sync_jump_word = static_cast<int>(env.plusarg("jump_word", 0));
  mode.sync_blank_word = static_cast<int>(static_cast<int64_t>(env.plusarg("blank_word", static_cast<uint64_t>(-1))));
  if (env.has_plusarg("loops")) {
    bench.rx.freq_loop = true;
    bench.rx.loop_gain = OK_RX_FIELD_PUT(OK_RX_BANK_LOOP_GAIN_FREQ_KP, 3) | OK_RX_FIELD_PUT(OK_RX_BANK_LOOP_GAIN_FREQ_KI, 8);
  }
  if (env.has_plusarg("cfo_step")) {
    // the first word follows data symbol K - 1, so the step starts data symbol K + step_after
    int after = static_cast<int>(env.plusarg("step_after", 40));
    bench.spec.cfo_step = env.plusarg_double("cfo_step", 0.01);
    bench.spec.cfo_step_at = symbol_start(mode, mode.sync_period + after);
  }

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
  bool resets = event == "soft_reset" || event == "hard_reset" || event == "abort";
  if (resets) traffic.gaps[std::min(2, count - 1)] = 6000;
  if (event == "free_in_product") traffic.lead = 2000;  // room to stage bank 1 first
  bench.build(traffic);
  env.scoreboard.measure_latency = env.has_plusarg("latency");
  bench.start(mode);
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
    env.run(env.plusarg("delay", 40));
    env.check(env.top->gain_freeze == 1, "burst 1 not in progress at the sync job");
    SyncState state = sync_state(env, env.cycle);
    std::string expect = env.plusarg_string("expect", "correlation");
    env.check(expect == "correlation" ? state.correlating : state.product,
              event + " not placed in the " + expect + " of a word");
    if (event == "soft_reset") {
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
  bench.drain(static_cast<uint64_t>(env.plusarg("drain", 8000)));

  auto &results = env.scoreboard.results;
  double ber_limit = env.plusarg_double("ber", ber_limit_for(mode.constellation));
  if (mode.sync_jump != 0 && mode.sync_jump_word >= 0) {
    // the symbol after a moved word is read before the word corrects it, and one cut short loses its tail
    int before = (mode.sync_jump_word + 1) * mode.sync_period - 1;
    long bits = 0;
    long wrong = 0;
    for (const auto &result : results) {
      for (size_t m = 0; m < result.symbol_errors.size(); m++) {
        int symbol = static_cast<int>(m);
        if (symbol == before + 1 || (mode.sync_jump < 0 && symbol == before)) continue;
        wrong += result.symbol_errors[m];
        bits += result.ndata * constellation_bits(result.constellation);
      }
    }
    double ber = bits ? static_cast<double>(wrong) / bits : 1.0;
    char text[160];
    std::snprintf(text, sizeof(text), "bit error rate %.3g over %ld bits, symbol %d%s left out", ber, bits, before + 1,
                  mode.sync_jump < 0 ? " and the one before" : "");
    std::printf("%s\n", text);
    env.check(ber <= ber_limit, text);
    ber_limit = 1.0;
  }
  if (!resets) {
    bench.check_all_received(ber_limit);
    check_sync_counts(env, modes, configs, count);
    check_refresh_jobs(env, modes, configs);
    bench.check_last_burst(count - 1, OK_RX_END_KIND_DONE, modes[count - 1].nsym, event.empty() ? 0 : 1);
    if (!event.empty() && results.size() >= 2) {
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
    uint64_t after_refresh = 0;
    for (const auto &entry : latency.symbols) {
      int m = entry.symbol;
      int word = (m - 1) / std::max(1, mode.sync_period) - 1;  // word whose refresh lands before symbol m
      bool refreshed = mode.sync_period > 0 && (m - 1) % mode.sync_period == 0 && word >= 1 &&
                       word % std::max(1, setup.refresh) == 0;
      if (refreshed) after_refresh = std::max(after_refresh, entry.cycles);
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
    env.check(latency.count > 0 && after_refresh > 0, "no latency measured after a refresh");
    env.check(latency.max_cycles <= target, "latency " + std::to_string(latency.max_cycles) + " cycles over the " +
                                                std::to_string(target) + "-cycle target");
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
  bench.rx.first_path_span = static_cast<int>(env.plusarg("span", 8));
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
  lts_rx.sync_quality = 0xFFFF;  // 256 P >= Q mean can never hold, as P is at most 64 mean
  bench.rx = refresh_rx;

  int count = static_cast<int>(env.plusarg("bursts", 2));
  bench.build(repeat_traffic(mode, count, 2000, 2000, bench.rng));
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
  compare_burst_status(env, "after the last burst");
  bench.check_all_received(env.plusarg_double("ber", ber_limit_for(mode.constellation)));
  std::vector<BurstMode> modes(count, mode);
  check_sync_counts(env, modes, configs, count);
  check_refresh_jobs(env, modes, configs);

  // symbols whose estimate has had its first refresh, unless given
  int first = static_cast<int>(env.plusarg("evm_from", 2 * mode.sync_period + 1));
  Evm refreshed;
  Evm lts_only;
  for (int b = 0; b < count; b++) add_evm(env, bench, b, first, b % 2 == 0 ? refreshed : lts_only);
  std::string tag = env.plusarg_string("tag", "n" + std::to_string(mode.n()));
  char text[200];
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
    std::snprintf(text, sizeof(text), "EVM with refresh %.2f dB, long training only %.2f dB, apart by more than %.2f dB",
                  refreshed.db(), lts_only.db(), within);
    env.check(std::fabs(difference) <= within, text);
  }
  if (env.has_plusarg("better")) {
    double better = env.plusarg_double("better", 1.0);
    std::snprintf(text, sizeof(text), "EVM with refresh %.2f dB is not %.2f dB below long training only %.2f dB",
                  refreshed.db(), better, lts_only.db());
    env.check(difference <= -better, text);
  }
  if (env.failures) bench.report();
  return 0;
}

}  // namespace

void add_sync_tests(std::map<std::string, std::function<int(Env &)>> &tests) {
  tests["sync"] = test_sync;
  tests["sync_evm"] = test_sync_evm;
}

}  // namespace tb
