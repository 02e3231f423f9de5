#include <algorithm>
#include <cmath>
#include <cstdio>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "tb_bench.h"
#include "tb_sync.h"

namespace tb {

namespace {

// a main path and three weaker ones, each of random phase and at most the given share of it
std::vector<cd> weak_echoes(Rng &rng) {
  const double largest[] = {0.25, 0.17, 0.13};
  std::vector<cd> taps = {cd(1.0, 0.0)};
  for (double most : largest) taps.push_back(std::polar(most * rng.uniform(), 2.0 * M_PI * rng.uniform()));
  double energy = 0.0;
  for (const cd &tap : taps) energy += std::norm(tap);
  for (cd &tap : taps) tap /= std::sqrt(energy);
  return taps;
}

struct BitErrors {
  long wrong = 0;
  long bits = 0;
  int first_symbol = -1;
  std::string by_symbol;
};

BitErrors bit_errors(const Env &env, int g) {
  BitErrors errors;
  for (const auto &result : env.scoreboard.results) {
    if (result.matched != g) continue;
    errors.wrong += result.bit_errors;
    errors.bits += result.bits;
    for (size_t m = 0; m < result.symbol_errors.size(); m++) {
      if (result.symbol_errors[m] != 0 && errors.first_symbol < 0) errors.first_symbol = static_cast<int>(m);
      errors.by_symbol += " " + std::to_string(result.symbol_errors[m]);
    }
  }
  return errors;
}

// one burst over a static channel, received with its words and again from the same samples with every word
// missed, with a carrier left over from data symbol 0 on that the long training cannot see
int test_sync_static_residual(Env &env) {
  Bench bench(env);
  bench.spec.snr_db = env.plusarg_double("snr", 35.0);
  Rng channel_rng(env.test + ".channel", env.seed);
  bench.spec.fixed_taps = weak_echoes(channel_rng);
  bench.rx.first_path_span = static_cast<int>(env.plusarg("span", 8));
  BurstMode mode = bench.base_mode();

  // words at the recommended w and c unless the run names them
  SyncSetup setup = read_setup(env);
  Rng word_rng(env.test + ".word", env.seed);
  std::map<int, SyncWord> words;
  words[setup.length] = draw_sync_word(env, setup.length, word_rng);
  RxConfig refresh_rx = bench.rx;
  refresh_rx.time_loop = true;
  refresh_rx.freq_loop = env.has_plusarg("freq_loop");
  refresh_rx.loop_gain =
      OK_RX_FIELD_PUT(OK_RX_BANK_LOOP_GAIN_FREQ_KP, 3) | OK_RX_FIELD_PUT(OK_RX_BANK_LOOP_GAIN_FREQ_KI, 8) |
      OK_RX_FIELD_PUT(OK_RX_BANK_LOOP_GAIN_TIME_KP, 3) | OK_RX_FIELD_PUT(OK_RX_BANK_LOOP_GAIN_TIME_KI, 8);
  apply_setup(env, words, setup, mode, refresh_rx);
  RxConfig lts_rx = refresh_rx;
  lts_rx.sync_quality = 0xFFFF;
  bench.rx = refresh_rx;

  bench.spec.cfo_step = env.plusarg_double("residual_spacing", 0.0);
  bench.spec.cfo_step_at = symbol_start(mode, 0);
  std::printf("L = %d, w = %d, c = %d, carrier %.4f and from data symbol 0 a further %+.4f subcarrier, "
              "frequency loop %s\n",
              setup.length, setup.weight, setup.change, bench.spec.cfo, bench.spec.cfo_step,
              refresh_rx.freq_loop ? "on" : "off");

  // the second burst repeats the received samples of the first, noise included
  constexpr size_t kBefore = 1500;
  constexpr size_t kAfter = 400;
  Traffic traffic = repeat_traffic(mode, 2, 2000, 2000, bench.rng);
  traffic.lead = 2000;
  bench.build(traffic);
  const PlacedBurst &source = bench.bursts[0];
  PlacedBurst &copy = bench.bursts[1];
  bench.stream->repeat(source.start - kBefore, copy.start - kBefore, kBefore + source.burst.tx.size() + kAfter);
  copy.burst = source.burst;

  bench.start(mode);
  env.run_until_position(source.start + source.burst.lts_start + mode.n());
  env.check(env.wait_bank_state(1, OK_RX_BANK_STATE_FREE, 400000), "bank 1 never FREE");
  env.program_bank(1, mode, lts_rx);
  env.commit(1);
  env.check(env.source.position() < copy.start, "bank for burst 1 committed late");
  bench.drain(static_cast<uint64_t>(env.plusarg("drain", 12000)));

  compare_burst_status(env, "after the last burst");
  bench.check_all_received(ber_limit_for(mode.constellation));
  std::vector<BurstMode> modes(2, mode);
  std::vector<RxConfig> configs = {refresh_rx, lts_rx};
  check_sync_counts(env, modes, configs, 2);
  check_refresh_jobs(env, modes, configs);
  check_refresh_slots(env, bench, modes, configs);
  env.check(env.scoreboard.model_compared > 0, "no LLR beat compared with the reference model");

  // EVM of the symbols after the first refresh, which follows the warm-up of 2^w channel words
  int first_refresh = (1 << setup.weight) * std::max(1, setup.refresh);
  int first = (first_refresh + 1) * mode.sync_period - 1 + refresh_offset(mode);
  env.check(first < mode.nsym, "no symbol left after the first refresh at symbol " + std::to_string(first));
  Evm refreshed;
  Evm lts_only;
  add_evm(env, bench, 0, first, refreshed);
  add_evm(env, bench, 1, first, lts_only);
  env.check(refreshed.count > 0 && lts_only.count > 0, "no equalized subcarriers to measure");
  double difference = refreshed.db() - lts_only.db();
  std::string tag = env.plusarg_string("tag", "l" + std::to_string(setup.length));
  char text[240];
  std::printf("EVM from symbol %d: %.2f dB with refreshes, %.2f dB with the long training alone, %+.2f dB\n", first,
              refreshed.db(), lts_only.db(), difference);
  std::snprintf(text, sizeof(text), "sync_static_residual_evm_db_%s %.2f %.2f %.2f", tag.c_str(), refreshed.db(),
                lts_only.db(), difference);
  env.measures.push_back(text);
  std::snprintf(text, sizeof(text),
                "EVM with refreshes %.2f dB, long training alone %.2f dB, apart by more than 0.5 dB", refreshed.db(),
                lts_only.db());
  env.check(std::fabs(difference) <= 0.5, text);

#ifdef TB_MODEL
  long sent = env.model->sync_changes_sent();
  std::printf("tap changes sent by the reference model: %ld\n", sent);
  env.measures.push_back("sync_static_residual_changes_sent_" + tag + " " + std::to_string(sent));
  env.check(sent == 0, std::to_string(sent) + " tap changes sent on a static channel");
#else
  env.check(false, "the changes sent are counted by the reference model, which is not built in");
#endif

  // both bursts decode the same samples, so the refreshes may add no bit error
  BitErrors with = bit_errors(env, 0);
  BitErrors without = bit_errors(env, 1);
  std::printf("bit errors: %ld of %ld with refreshes, %ld with the long training alone\n", with.wrong, with.bits,
              without.wrong);
  if (with.wrong > 0) std::printf("first bit error with refreshes in data symbol %d\n", with.first_symbol);
  if (without.wrong > 0) {
    std::printf("first bit error with the long training alone in data symbol %d\n", without.first_symbol);
  }
  std::snprintf(text, sizeof(text), "sync_static_residual_bit_errors_%s %ld %ld %ld", tag.c_str(), with.wrong,
                without.wrong, with.bits);
  env.measures.push_back(text);
  if (with.wrong > without.wrong) std::printf("bit errors by symbol with refreshes:%s\n", with.by_symbol.c_str());
  env.check(with.wrong <= without.wrong,
            std::to_string(with.wrong) + " bit errors with refreshes from data symbol " +
                std::to_string(with.first_symbol) + ", " + std::to_string(without.wrong) +
                " with the long training alone");
  if (env.failures) bench.report();
  return 0;
}

const bool registered = [] {
  extra_tests()["sync_static_residual"] = test_sync_static_residual;
  return true;
}();

}  // namespace

}  // namespace tb
