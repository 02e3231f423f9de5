#include <algorithm>
#include <chrono>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <functional>
#include <map>

#include "tb_bench.h"
#include "verilated.h"

using namespace tb;

namespace {

std::string pymodel_folder() {
  std::ifstream in("pymodel_path");
  std::string path;
  std::getline(in, path);
  return path;
}

// the files evm_check.py reads next to samples.i16
void write_float_inputs(Env &env, const Bench &bench) {
  write_bursts_json("bursts.json", bench.bursts, bench.rx);
  std::ofstream out("rtl_symbols.txt");
  std::map<std::pair<int, int>, int> entries;
  for (const auto &beat : env.symbol_beats) {
    int entry = entries[{beat.burst_id, beat.symbol}]++;
    out << beat.burst_id << " " << beat.symbol << " " << entry << " " << beat.re << " " << beat.im << "\n";
  }
}

// equalized symbols of the run against the double-precision model on the recorded samples
void check_float_evm(Env &env, const Bench &bench, double gap_db) {
  write_float_inputs(env, bench);

  std::string folder = pymodel_folder();
  env.check(!folder.empty(), "pymodel_path missing, prepare.py did not run");
  if (folder.empty()) return;
  std::string command = "python3 " + folder + "/evm_check.py . --gap-db " + std::to_string(gap_db) + " 2>&1";
  FILE *pipe = popen(command.c_str(), "r");
  char line[512];
  bool passed = false;
  while (pipe && std::fgets(line, sizeof(line), pipe)) {
    std::string text(line);
    if (text.rfind("MEASURE ", 0) == 0) {
      text.erase(0, 8);
      if (!text.empty() && text.back() == '\n') text.pop_back();
      env.measures.push_back(text);
      continue;
    }
    if (text.rfind("PASS", 0) == 0) {
      passed = true;
      continue;
    }
    std::printf("  %s", line);
  }
  int status = pipe ? pclose(pipe) : -1;
  env.check(passed && status == 0, "EVM check against the float model failed");
}

}  // namespace

namespace tb {

// every burst the float model keeps on the recorded samples must leave the RTL complete
void check_float_kept(Env &env, const Bench &bench) {
  auto started = std::chrono::steady_clock::now();
  write_float_inputs(env, bench);
  std::string folder = pymodel_folder();
  env.check(!folder.empty(), "pymodel_path missing, prepare.py did not run");
  if (folder.empty()) return;
  std::string command = "python3 " + folder + "/evm_check.py . --kept 2>&1";
  FILE *pipe = popen(command.c_str(), "r");
  char line[512];
  int listed = 0;
  int float_lost = 0;
  int rtl_lost = 0;
  int both_lost = 0;
  std::string missing;
  while (pipe && std::fgets(line, sizeof(line), pipe)) {
    char verdict[8] = {0};
    int number = -1;
    double rate = 1.0;
    if (std::sscanf(line, "%7s %d %lf", verdict, &number, &rate) != 3 || number < 0 ||
        number >= static_cast<int>(bench.bursts.size())) {
      std::printf("  %s", line);
      continue;
    }
    listed++;
    bool float_kept = std::string(verdict) == "KEPT";
    bool rtl_kept = false;
    for (const auto &result : env.scoreboard.results) {
      if (result.matched == number && result.last_seen && result.symbols == bench.bursts[number].burst.mode.nsym) {
        rtl_kept = true;
      }
    }
    if (!float_kept) float_lost++;
    if (!rtl_kept) rtl_lost++;
    if (!float_kept && !rtl_kept) both_lost++;
    if (!float_kept || !rtl_kept) {
      std::printf("  burst %d: float model %s (sign error rate %.4f), RTL %s\n", number, verdict, rate,
                  rtl_kept ? "kept" : "lost");
    }
    if (float_kept && !rtl_kept) missing += " " + std::to_string(number);
  }
  int status = pipe ? pclose(pipe) : -1;
  env.check(status == 0 && listed == static_cast<int>(bench.bursts.size()),
            "float model listed " + std::to_string(listed) + " of " + std::to_string(bench.bursts.size()) + " bursts");
  env.measures.push_back("float_lost_bursts " + std::to_string(float_lost));
  env.measures.push_back("rtl_lost_bursts " + std::to_string(rtl_lost));
  env.measures.push_back("both_lost_bursts " + std::to_string(both_lost));
  env.check(missing.empty(), "bursts the float model keeps and the RTL loses:" + missing);
  std::chrono::duration<double> spent = std::chrono::steady_clock::now() - started;
  std::printf("float model: %d bursts listed in %.2f s\n", listed, spent.count());
}

}  // namespace tb

namespace {

// single bursts of one constellation at high SNR
int test_single(Env &env) {
  Bench bench(env);
  bench.spec.snr_db = env.plusarg_double("snr", 35.0);
  bench.spec.taps = static_cast<int>(env.plusarg("taps", 4));
  BurstMode mode = bench.base_mode();
  int count = static_cast<int>(env.plusarg("bursts", 3));
  bench.build(repeat_traffic(mode, count, 300, 600, bench.rng));
  bool float_ref = env.has_plusarg("float_ref");
  if (float_ref) env.source.recorder = std::make_unique<SampleRecorder>("samples.i16");
  bench.start(mode);
  bench.drain(6000);
  env.source.recorder.reset();

  // With back-off 0 the first-path rule can start the windows up to taps - 1 samples after the first tap
  // (check_first_path below allows it), and then the next symbol leaks into every window in any receiver.
  // Such runs are held to the float model on the same samples, and their rate bound only catches a wrong map.
  bench.check_all_received(float_ref ? 0.1 : ber_limit_for(mode.constellation));
  if (float_ref) check_float_evm(env, bench, 0.5);

  bench.check_last_burst(count - 1, OK_RX_END_KIND_DONE, mode.nsym, 0);
  bench.check_first_path(count - 1, 0, bench.spec.taps - 1);
  uint32_t irq_status = bench.read(OK_RX_IRQ_STATUS);
  env.check((irq_status & (OK_RX_IRQ_BURST_DONE | OK_RX_IRQ_COMMIT_APPLIED)) ==
                (OK_RX_IRQ_BURST_DONE | OK_RX_IRQ_COMMIT_APPLIED),
            "IRQ_STATUS lacks BURST_DONE or COMMIT_APPLIED");
  env.check(env.top->irq == 1, "irq low with enabled status bits set");
  env.check(bench.read(OK_RX_REJECT_COUNT) == 0, "REJECT_COUNT not zero");

  // W1C, then the pin follows
  env.apb.write(OK_RX_IRQ_STATUS, OK_RX_IRQ_ALL);
  env.check(bench.read(OK_RX_IRQ_STATUS) == 0, "IRQ_STATUS not cleared by W1C");
  env.run(2);
  env.check(env.top->irq == 0, "irq high after clearing IRQ_STATUS");

  // gain status mirrors the port
  if (!env.has_plusarg("gain")) return 0;
  uint32_t gain = bench.read(OK_RX_GAIN);
  char text[96];
  std::snprintf(text, sizeof(text), "GAIN 0x%08x, port gain_index %u freeze %u", gain, env.top->gain_index,
                env.top->gain_freeze);
  env.check(field(gain, OK_RX_GAIN_INDEX_MASK, OK_RX_GAIN_INDEX_SHIFT) == env.top->gain_index &&
                field(gain, OK_RX_GAIN_FREEZE_MASK, OK_RX_GAIN_FREEZE_SHIFT) == env.top->gain_freeze,
            text);
  return 0;
}

// back-to-back bursts, or each new burst starting in the tail of the last
int test_back_to_back(Env &env) {
  Bench bench(env);
  bench.spec.snr_db = 35.0;
  BurstMode mode = bench.base_mode();
  bool tail = env.has_plusarg("tail");
  int count = static_cast<int>(env.plusarg("bursts", 8));
  bench.build(tail ? repeat_traffic(mode, count, 0, 0, bench.rng) : repeat_traffic(mode, count, 0, 120, bench.rng));
  bench.start(mode);
  bench.drain(8000);
  bench.check_all_received(ber_limit_for(mode.constellation));
  bench.check_last_burst(count - 1, OK_RX_END_KIND_DONE, mode.nsym, 0);
  return 0;
}

int test_backpressure(Env &env) {
  Bench bench(env);
  bench.spec.snr_db = 35.0;
  BurstMode mode = bench.base_mode();
  bool long_holds = env.has_plusarg("long");
  env.sink.set_policy(long_holds ? Backpressure::kLong : Backpressure::kRandom,
                      env.plusarg_double("ready", 0.5));
  int count = static_cast<int>(env.plusarg("bursts", 6));
  bench.build(repeat_traffic(mode, count, 100, 400, bench.rng));
  bench.start(mode);
  while (!env.source.done()) env.tick();
  env.run(6000);
  env.sink.set_policy(Backpressure::kNone);
  env.run(6000);
  bench.check_all_received(ber_limit_for(mode.constellation));
  return 0;
}

// tready held low long enough that the ring overruns inside the first burst
int test_overrun(Env &env) {
  Bench bench(env);
  bench.spec.snr_db = 35.0;
  BurstMode mode = bench.base_mode();
  mode.nsym = static_cast<int>(env.plusarg("nsym", 40));
  int hold = static_cast<int>(env.plusarg("hold", 30000));
  Traffic traffic = repeat_traffic(mode, 2, 0, 0, bench.rng);
  traffic.gaps[1] = hold / 4 + 3000;
  bench.build(traffic);
  bench.start(mode);
  env.scoreboard.allow_model_resync = true;

  auto &results = env.scoreboard.results;
  uint64_t limit = env.cycle + 200000;
  while (results.empty() || results[0].symbols < 2) {
    env.tick();
    if (env.cycle > limit) break;
  }
  env.check(!results.empty(), "no output before the hold");
  env.sink.set_policy(Backpressure::kHold);
  env.run(hold);
  env.sink.set_policy(Backpressure::kNone);
  bench.drain(8000);

  env.check(results.size() == 2, "bursts on the stream: " + std::to_string(results.size()) + ", expected 2");
  if (results.size() >= 1) {
    const BurstResult &aborted = results[0];
    env.check(!aborted.last_seen && aborted.symbols < mode.nsym, "first burst was not cut short");
    for (size_t s = 0; s < aborted.symbol_errors.size(); s++) {
      // a poisoned symbol decodes to about half its bits wrong, a faded one to a few
      env.check(aborted.symbol_errors[s] * 20 <= aborted.ndata * constellation_bits(mode.constellation),
                "aborted burst symbol " + std::to_string(s) + " left with " + std::to_string(aborted.symbol_errors[s]) +
                    " bit errors");
    }
    uint32_t info = bench.read(OK_RX_ABORT_INFO);
    char text[128];
    std::snprintf(text, sizeof(text), "ABORT_INFO 0x%08x, stream delivered %d symbols of burst %d", info,
                  aborted.symbols, aborted.burst_id);
    env.check(field(info, OK_RX_ABORT_INFO_BURST_ID_MASK, OK_RX_ABORT_INFO_BURST_ID_SHIFT) ==
                      static_cast<uint32_t>(aborted.burst_id) &&
                  field(info, OK_RX_ABORT_INFO_SYMBOLS_MASK, OK_RX_ABORT_INFO_SYMBOLS_SHIFT) ==
                      static_cast<uint32_t>(aborted.symbols),
              text);
    env.measures.push_back("overrun_symbols_delivered " + std::to_string(aborted.symbols));
  }
  if (results.size() >= 2) {
    env.check(results[1].last_seen && results[1].symbols == mode.nsym && results[1].matched == 1,
              "burst after the abort incomplete");
    env.check(results[1].bit_errors * 100 <= results[1].bits, "bit errors in the burst after the abort");
  }
  env.check(bench.read(OK_RX_ABORT_COUNT) == 1, "ABORT_COUNT not 1");
  env.check(bench.read(OK_RX_DONE_COUNT) == 1, "DONE_COUNT not 1");
  uint32_t irq_status = bench.read(OK_RX_IRQ_STATUS);
  env.check(irq_status & OK_RX_IRQ_BURST_ABORTED, "BURST_ABORTED not set");
  env.check(env.top->irq == 1, "irq low after an abort");
  if (results.size() >= 2) bench.check_last_burst(results[1].burst_id, OK_RX_END_KIND_DONE, mode.nsym, 0);
  return 0;
}

// rst_n or the soft reset in mid-traffic, then an access and a strobe in the first cycle after
int test_reset(Env &env) {
  Bench bench(env);
  bench.spec.snr_db = 35.0;
  bench.spec.taps = 1;
  BurstMode mode = bench.base_mode();
  bool soft = env.has_plusarg("soft");
  Traffic traffic = repeat_traffic(mode, 4, 300, 300, bench.rng);
  traffic.gaps[2] = 3000;
  bench.build(traffic);
  if (soft) env.sink.set_policy(Backpressure::kRandom, 0.3);
  bench.start(mode);
  env.scoreboard.allow_close_out = soft;

  // wait for burst 1 to be part way out
  auto &results = env.scoreboard.results;
  uint64_t limit = env.cycle + 100000;
  while (!(results.size() >= 2 && results[1].symbols >= 2 && env.scoreboard.mid_symbol()) && env.cycle < limit) {
    env.tick();
  }
  env.check(env.cycle < limit, "burst 1 never reached the stream");
  uint32_t detections = bench.read(OK_RX_DETECT_COUNT);

  size_t reset_position;
  if (soft) {
    env.sink.set_policy(Backpressure::kHold);
    env.check(env.apb.write(OK_RX_CTRL, OK_RX_CTRL_SOFT_RESET_MASK), "CTRL write");
    env.run(40);
    env.check(env.top->gain_freeze == 0, "gain_freeze high during the soft reset");
    env.sink.set_policy(Backpressure::kNone);
    env.run(60);
    env.check(env.apb.write(OK_RX_CTRL, 0), "CTRL write");
    env.check(!env.scoreboard.mid_symbol(), "partial symbol left open after the soft reset");
  } else if (env.has_plusarg("apb_in_reset")) {
    // a stream beat stalled as well when rst_n falls
    env.sink.set_policy(Backpressure::kHold);
    env.run(20);
    env.check(env.top->m_axis_tvalid, "no stream beat waiting when rst_n falls");
    int ready = env.hard_reset_in_access(OK_RX_CLIP_CFG, 0x0F0F07FF, 5);
    env.check(ready == 0, "pready high in " + std::to_string(ready) + " cycles of rst_n with an access held");
    env.sink.set_policy(Backpressure::kNone);
  } else {
    env.hard_reset(5);
  }
  // first cycle after the reset: a strobe and the setup phase of a read
  reset_position = env.source.position();
  env.source.strobe_next_cycle();
  bool error = false;
  uint32_t id = env.apb.read(OK_RX_ID, &error);
  env.check(id == OK_RX_ID_RESET && !error, "ID read in the first cycle after the reset");
  env.check(env.source.accepted >= 1, "strobe in the first cycle after the reset not counted");

  uint32_t status = bench.read(OK_RX_BANK_STATUS);
  if (soft) {
    env.check(bench.read(OK_RX_DETECT_COUNT) == detections, "DETECT_COUNT changed by the soft reset");
    env.check(field(status, OK_RX_BANK_STATUS_BANK0_STATE_MASK, OK_RX_BANK_STATUS_BANK0_STATE_SHIFT) ==
                      OK_RX_BANK_STATE_ACTIVE &&
                  (status & OK_RX_BANK_STATUS_ACTIVE_VALID_MASK) &&
                  field(status, OK_RX_BANK_STATUS_BANK0_OPEN_MASK, OK_RX_BANK_STATUS_BANK0_OPEN_SHIFT) == 0,
              "BANK_STATUS after the soft reset: " + std::to_string(status));
    env.check(env.scoreboard.close_outs <= 1, "more than one close-out beat");
  } else {
    env.check(bench.read(OK_RX_DETECT_COUNT) == 0, "DETECT_COUNT not cleared by rst_n");
    env.check(bench.read(OK_RX_CLIP_CFG) == OK_RX_CLIP_CFG_RESET, "CLIP_CFG changed by a write held through rst_n");
    env.check((status & (OK_RX_BANK_STATUS_ACTIVE_VALID_MASK | OK_RX_BANK_STATUS_BANK0_STATE_MASK |
                         OK_RX_BANK_STATUS_BANK1_STATE_MASK)) == 0,
              "BANK_STATUS after rst_n: " + std::to_string(status));
    env.program_held(0, mode, bench.rx);
  }
  env.check(env.source.position() < bench.bursts[2].start, "reprogramming ran into burst 2");

  // bursts 2 and 3 must come through whole
  bench.drain(6000);
  int complete_after = 0;
  for (const auto &result : results) {
    if (result.matched >= 2 && result.last_seen && result.symbols == mode.nsym) complete_after++;
  }
  env.check(complete_after == 2, "bursts after the reset received: " + std::to_string(complete_after));
  env.check(results.size() >= 4 && results[0].last_seen, "burst 0 incomplete");
  // the soft reset may restart the burst count or not, rst_n must
  if (!soft && !results.empty()) {
    env.check(results.back().burst_id == 1, "burst id after rst_n " + std::to_string(results.back().burst_id));
  }
  bench.check_first_path(3, reset_position, 0);
  return 0;
}

// bank 1 staged and committed while a burst runs on bank 0
int test_mode_change(Env &env) {
  Bench bench(env);
  bench.spec.snr_db = 35.0;
  BurstMode first = bench.base_mode();
  first.constellation = 2;
  first.nsym = 12;
  BurstMode second = first;
  second.constellation = 1;
  second.nsym = 6;
  std::reverse(second.layout.data_bins.begin(), second.layout.data_bins.end());
  second.layout.data_bins.resize(second.layout.data_bins.size() - 8);

  Traffic traffic;
  traffic.modes = {first, second, second};
  traffic.gaps = {0, 400, 400};
  bench.build(traffic);
  bench.start(first);

  // stage and commit during burst 0
  env.run_until_position(bench.bursts[0].start + bench.bursts[0].burst.lts_start);
  env.check(env.top->gain_freeze == 1, "burst 0 not detected before the commit");
  env.program_bank(1, second, bench.rx);
  env.commit(1);
  env.check(env.source.position() < bench.bursts[0].start + bench.bursts[0].burst.tx.size() - 200,
            "commit finished too late to land inside burst 0");
  uint32_t status = bench.read(OK_RX_BANK_STATUS);
  env.check(field(status, OK_RX_BANK_STATUS_BANK1_STATE_MASK, OK_RX_BANK_STATUS_BANK1_STATE_SHIFT) ==
                OK_RX_BANK_STATE_COMMITTED,
            "bank 1 not COMMITTED during burst 0, BANK_STATUS " + std::to_string(status));
  bool error = false;
  env.apb.read(OK_RX_BANK1_BASE + OK_RX_BANK_NSYM, &error);
  env.check(!error, "register read of a committed bank refused");
  env.check(!env.apb.write(OK_RX_BANK1_BASE + OK_RX_BANK_NSYM, 99), "write to a committed bank accepted");
  env.apb.read(OK_RX_BANK1_BASE + OK_RX_BANK_DATA_LIST_ENTRY(0), &error);
  env.check(error, "table read of a committed bank accepted");

  bench.drain(8000);
  bench.check_all_received(1e-3);
  auto &results = env.scoreboard.results;
  if (results.size() == 3) {
    env.check(results[0].constellation == first.constellation && results[0].symbols == first.nsym,
              "burst 0 did not keep the mode it started with");
    env.check(results[1].constellation == second.constellation && results[1].symbols == second.nsym,
              "burst 1 did not take the committed mode");
  }
  status = bench.read(OK_RX_BANK_STATUS);
  env.check(field(status, OK_RX_BANK_STATUS_BANK1_STATE_MASK, OK_RX_BANK_STATUS_BANK1_STATE_SHIFT) ==
                    OK_RX_BANK_STATE_ACTIVE &&
                field(status, OK_RX_BANK_STATUS_BANK0_STATE_MASK, OK_RX_BANK_STATUS_BANK0_STATE_SHIFT) ==
                    OK_RX_BANK_STATE_FREE &&
                field(status, OK_RX_BANK_STATUS_ACTIVE_BANK_MASK, OK_RX_BANK_STATUS_ACTIVE_BANK_SHIFT) == 1,
            "BANK_STATUS at the end " + std::to_string(status));
  bench.check_last_burst(results.empty() ? 0 : results.back().burst_id, OK_RX_END_KIND_DONE, second.nsym, 1);
  env.check(bench.read(OK_RX_IRQ_STATUS) & OK_RX_IRQ_COMMIT_APPLIED, "COMMIT_APPLIED not set");
  return 0;
}

// lone and early strobes between the real ones are dropped and counted
int test_input_errors(Env &env) {
  Bench bench(env);
  bench.spec.snr_db = 35.0;
  BurstMode mode = bench.base_mode();
  bench.build(repeat_traffic(mode, 4, 200, 400, bench.rng));
  env.source.error_rate = env.plusarg_double("rate", 0.05);
  bench.start(mode);
  bench.drain(6000);
  env.source.error_rate = 0.0;
  env.run(20);
  bench.check_all_received(ber_limit_for(mode.constellation));
  uint32_t counted = bench.read(OK_RX_INPUT_ERROR_COUNT);
  env.check(counted == static_cast<uint32_t>(env.source.errors_injected),
            "INPUT_ERROR_COUNT " + std::to_string(counted) + ", injected " + std::to_string(env.source.errors_injected));
  env.check(env.source.errors_injected > 0, "no input errors injected");
  env.check(bench.read(OK_RX_IRQ_STATUS) & OK_RX_IRQ_INPUT_ERROR, "INPUT_ERROR not set");
  env.measures.push_back("input_errors_injected " + std::to_string(env.source.errors_injected));
  return 0;
}

// last sample of a symbol to its last LLR, no backpressure
int test_latency(Env &env) {
  Bench bench(env);
  bench.spec.snr_db = 35.0;
  bench.spec.taps = static_cast<int>(env.plusarg("taps", 4));
  BurstMode mode = bench.base_mode();
  bench.build(repeat_traffic(mode, static_cast<int>(env.plusarg("bursts", 6)), 100, 400, bench.rng));
  env.scoreboard.measure_latency = true;
  bench.start(mode);
  bench.drain(6000);
  bench.check_all_received(ber_limit_for(mode.constellation));

  uint64_t target = 2 * 4 * static_cast<uint64_t>(mode.n() + mode.guard);
  const LatencyStats &latency = env.scoreboard.latency;
  std::string tag = (mode.n() == 64 ? "" : "n" + std::to_string(mode.n()) + "_") + "g" + std::to_string(mode.guard);
  env.measures.push_back("latency_max_cycles_" + tag + " " + std::to_string(latency.max_cycles));
  env.measures.push_back("latency_symbol0_max_cycles_" + tag + " " + std::to_string(latency.max_symbol0));
  env.measures.push_back("latency_later_symbols_max_cycles_" + tag + " " + std::to_string(latency.max_later));
  if (latency.count) {
    env.measures.push_back("latency_mean_cycles_" + tag + " " +
                           std::to_string(static_cast<long>(latency.sum / latency.count)));
  }
  env.check(latency.count > 0, "no latency measured");
  env.check(latency.max_cycles <= target, "latency " + std::to_string(latency.max_cycles) + " cycles over the " +
                                              std::to_string(target) + "-cycle target");
  return 0;
}

// equalized EVM against the double-precision model on the same samples
int test_evm(Env &env) {
  Bench bench(env);
  bench.spec.snr_db = env.plusarg_double("snr", 30.0);
  BurstMode mode = bench.base_mode();
  bench.build(repeat_traffic(mode, static_cast<int>(env.plusarg("bursts", 8)), 200, 400, bench.rng));
  env.source.recorder = std::make_unique<SampleRecorder>("samples.i16");
  bench.start(mode);
  bench.drain(6000);
  env.source.recorder.reset();
  bench.check_all_received(ber_limit_for(mode.constellation));
  check_float_evm(env, bench, 0.5);
  return 0;
}

// detection rate at low SNR over four taps
int test_detection(Env &env) {
  Bench bench(env);
  bench.spec.snr_db = env.plusarg_double("snr", 6.0);
  BurstMode mode = bench.base_mode();
  mode.constellation = 1;
  mode.nsym = static_cast<int>(env.plusarg("nsym", 2));
  int count = static_cast<int>(env.plusarg("bursts", 40));
  bench.build(repeat_traffic(mode, count, 300, 800, bench.rng));
  env.scoreboard.match_ber_limit = 0.3;
  env.scoreboard.quiet_unmatched = true;
  if (env.has_plusarg("record")) env.source.recorder = std::make_unique<SampleRecorder>("samples.i16");
  bench.start(mode);
  bench.drain(6000);
  env.source.recorder.reset();
  if (env.has_plusarg("record")) write_bursts_json("bursts.json", bench.bursts, bench.rx);

  // a burst is detected when gain_freeze rises during its training
  int detected = 0;
  int stray = 0;
  std::vector<bool> hit(count, false);
  for (size_t position : env.freeze_rises) {
    bool inside = false;
    for (int b = 0; b < count; b++) {
      const PlacedBurst &placed = bench.bursts[b];
      if (position >= placed.start && position <= placed.start + placed.burst.lts_start + 2 * mode.n()) {
        inside = true;
        if (!hit[b]) detected++;
        hit[b] = true;
      }
    }
    if (!inside) stray++;
  }
  int accepted = 0;
  for (const auto &result : env.scoreboard.results) {
    if (result.matched >= 0 && result.last_seen) accepted++;
  }
  for (int b = 0; b < count; b++) {
    if (!hit[b]) std::printf("  burst %d at sample %zu not detected\n", b, bench.bursts[b].start);
  }
  double rate = 100.0 * detected / count;
  char text[64];
  std::snprintf(text, sizeof(text), "detection_rate_percent %.2f", rate);
  env.measures.push_back(text);
  env.measures.push_back("detection_bursts " + std::to_string(count));
  env.measures.push_back("detection_missed " + std::to_string(count - detected));
  env.measures.push_back("detection_outside_bursts " + std::to_string(stray));
  env.measures.push_back("detection_payload_received " + std::to_string(accepted));
  uint32_t detections = bench.read(OK_RX_DETECT_COUNT);
  uint32_t rejects = bench.read(OK_RX_REJECT_COUNT);
  env.measures.push_back("detection_detect_count " + std::to_string(detections));
  env.measures.push_back("detection_reject_count " + std::to_string(rejects));
  // at least 99%, so at most floor(count / 100) misses
  env.check(count - detected <= count / 100, std::string("detection rate ") + text);
  return 0;
}

// false detections on noise only
int test_noise(Env &env) {
  Bench bench(env);
  bench.spec.snr_db = 6.0;
  BurstMode mode = bench.base_mode();
  Traffic traffic;
  traffic.lead = 0;
  traffic.tail = static_cast<int>(env.plusarg("samples", 100000));
  bench.build(traffic);
  bench.start(mode);
  bench.drain(2000);
  uint32_t detections = bench.read(OK_RX_DETECT_COUNT);
  uint32_t rejects = bench.read(OK_RX_REJECT_COUNT);
  env.measures.push_back("false_detections " + std::to_string(detections));
  env.measures.push_back("false_detection_samples " + std::to_string(env.source.position()));
  env.measures.push_back("false_rejects " + std::to_string(rejects));
  env.check(env.scoreboard.results.empty(), "stream output on noise only");
  // two per million samples, prorated and rounded up
  uint32_t allowed = static_cast<uint32_t>(std::ceil(2.0 * env.source.position() / 1e6));
  env.check(detections <= allowed, "false detections " + std::to_string(detections) + ", allowed " +
                                       std::to_string(allowed));
  return 0;
}

// carrier offset left after the long training, from COARSE_CFO + FINE_CFO of every burst
int test_residual_cfo(Env &env) {
  Bench bench(env);
  bench.spec.snr_db = env.plusarg_double("snr", 10.0);
  BurstMode mode = bench.base_mode();
  mode.constellation = 1;
  mode.nsym = 2;
  int count = static_cast<int>(env.plusarg("bursts", 30));
  // the coarse estimator is unambiguous to +-fs/(2D), which is N/(2D) subcarriers
  bench.cfo_limit = env.plusarg_double("span", 0.95) * mode.n() / (2.0 * mode.repeat);
  bench.build(repeat_traffic(mode, count, 600, 900, bench.rng));
  // a burst the RTL loses is held against the float model on the same samples below
  env.scoreboard.quiet_unmatched = true;
  env.source.recorder = std::make_unique<SampleRecorder>("samples.i16");
  bench.start(mode);

  double sum = 0.0;
  int measured = 0;
  bool freeze = false;
  size_t rise = 0;
  while (!env.source.done()) {
    env.tick();
    bool now = env.top->gain_freeze;
    if (now && !freeze) rise = env.source.position();
    if (!now && freeze) {
      uint32_t coarse = bench.read(OK_RX_COARSE_CFO);
      uint32_t fine = bench.read(OK_RX_FINE_CFO);
      uint32_t last = bench.read(OK_RX_LAST_BURST);
      for (int b = 0; b < count; b++) {
        const PlacedBurst &placed = bench.bursts[b];
        if (rise < placed.start || rise > placed.start + placed.burst.lts_start) continue;
        if (field(last, OK_RX_LAST_BURST_END_KIND_MASK, OK_RX_LAST_BURST_END_KIND_SHIFT) != OK_RX_END_KIND_DONE) break;
        double word = static_cast<double>(static_cast<int32_t>(coarse + fine));
        double estimate = word / 4294967296.0 * mode.n();
        double error = estimate - bench.cfos[b];
        sum += error * error;
        measured++;
        if (std::fabs(error) > 0.05) {
          std::printf("  burst %d offset %.4f estimate %.4f (coarse 0x%08x fine 0x%08x)\n", b, bench.cfos[b],
                      estimate, coarse, fine);
        }
      }
    }
    freeze = now;
  }
  env.run(4000);
  env.source.recorder.reset();
  check_float_kept(env, bench);

  double rms = measured ? std::sqrt(sum / measured) : 1.0;
  char text[96];
  std::snprintf(text, sizeof(text), "residual_cfo_rms_percent_n%d %.3f", mode.n(), 100.0 * rms);
  env.measures.push_back(text);
  env.measures.push_back("residual_cfo_bursts " + std::to_string(measured));
  env.check(measured >= count * 9 / 10, "bursts measured " + std::to_string(measured) + " of " + std::to_string(count));
  env.check(rms < 0.01, std::string("residual frequency error ") + text);
  return 0;
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  std::string name = "single";
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.rfind("+test=", 0) == 0) name = arg.substr(6);
  }
  std::map<std::string, std::function<int(Env &)>> tests = {
      {"single", test_single},         {"back_to_back", test_back_to_back}, {"backpressure", test_backpressure},
      {"overrun", test_overrun},       {"reset", test_reset},               {"mode_change", test_mode_change},
      {"input_errors", test_input_errors}, {"latency", test_latency},       {"evm", test_evm},
      {"detection", test_detection},   {"noise", test_noise},               {"residual_cfo", test_residual_cfo},
  };
  add_range_tests(tests);
  add_regs_tests(tests);
  add_sync_tests(tests);
  for (const auto &extra : extra_tests()) tests.insert(extra);
  auto found = tests.find(name);
  if (found == tests.end()) {
    std::printf("FAIL unknown test %s\n", name.c_str());
    return 1;
  }
  Env env(argc, argv, name);
  env.watchdog = env.plusarg("watchdog", 2000000);
  env.follow_rearm = !env.has_plusarg("model_rearm_on_time");
  found->second(env);
  int code = env.finish();
  std::fflush(stdout);
  return code;
}
