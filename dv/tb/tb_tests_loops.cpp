#include <unistd.h>

#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <map>
#include <string>
#include <vector>

#include "tb_bench.h"

namespace tb {

LoopSettings loop_settings(Env &env) {
  LoopSettings loops;
  bool on = env.plusarg("loops", 1) != 0;
  loops.freq = on && env.plusarg("freq_loop", 1) != 0;
  loops.time = on && env.plusarg("time_loop", 1) != 0;
  loops.freq_kp = static_cast<int>(env.plusarg("freq_kp", loops.freq_kp));
  loops.freq_ki = static_cast<int>(env.plusarg("freq_ki", loops.freq_ki));
  loops.time_kp = static_cast<int>(env.plusarg("time_kp", loops.time_kp));
  loops.time_ki = static_cast<int>(env.plusarg("time_ki", loops.time_ki));
  return loops;
}

// MODE and LOOP_GAIN rewritten after the bank is staged, before its commit
void program_loops(Env &env, int bank, const BurstMode &mode, const LoopSettings &loops) {
  uint32_t base = OK_RX_BANK_BASE(bank);
  uint32_t value = OK_RX_FIELD_PUT(OK_RX_BANK_MODE_LOG2N, mode.layout.log2n) |
                   OK_RX_FIELD_PUT(OK_RX_BANK_MODE_TWO_ANT, mode.two_ant) |
                   OK_RX_FIELD_PUT(OK_RX_BANK_MODE_CONSTELLATION, mode.constellation) |
                   OK_RX_FIELD_PUT(OK_RX_BANK_MODE_FREQ_LOOP_EN, loops.freq) |
                   OK_RX_FIELD_PUT(OK_RX_BANK_MODE_TIME_LOOP_EN, loops.time);
  env.check(env.apb.write(base + OK_RX_BANK_MODE, value), "bank write refused: MODE");
  uint32_t gains = OK_RX_FIELD_PUT(OK_RX_BANK_LOOP_GAIN_FREQ_KP, loops.freq_kp) |
                   OK_RX_FIELD_PUT(OK_RX_BANK_LOOP_GAIN_FREQ_KI, loops.freq_ki) |
                   OK_RX_FIELD_PUT(OK_RX_BANK_LOOP_GAIN_TIME_KP, loops.time_kp) |
                   OK_RX_FIELD_PUT(OK_RX_BANK_LOOP_GAIN_TIME_KI, loops.time_ki);
  env.check(env.apb.write(base + OK_RX_BANK_LOOP_GAIN, gains), "bank write refused: LOOP_GAIN");
  env.check(env.apb.read(base + OK_RX_BANK_LOOP_GAIN) == gains, "LOOP_GAIN does not read back");
}

namespace {

void start_with_loops(Bench &bench, const BurstMode &mode, const LoopSettings &loops) {
  Env &env = bench.env;
  env.hard_reset(8);
  env.check(env.apb.read(OK_RX_ID) == OK_RX_ID_RESET, "ID after reset");
  env.program_globals(bench.rx);
  env.program_bank(0, mode, bench.rx);
  program_loops(env, 0, mode, loops);
  env.commit(0);
  env.check(env.wait_bank_state(0, OK_RX_BANK_STATE_ACTIVE, 2000), "bank 0 never became ACTIVE");
  env.source.two_ant = mode.two_ant;
  env.source.attach(bench.stream.get());
  std::printf("samples start at cycle %llu, bursts at", static_cast<unsigned long long>(env.cycle));
  for (const auto &placed : bench.bursts) std::printf(" %zu", placed.start);
  std::printf("\n");
}

std::string pymodel_folder() {
  std::ifstream in("pymodel_path");
  std::string path;
  std::getline(in, path);
  return path;
}

// samples of a stream as the ADC model converts them at the unity gain index
void record_stream(const Stream &stream, const std::string &path) {
  SampleRecorder recorder(path);
  RfAdc adc;
  for (size_t n = 0; n < stream.size(); n++) {
    int values[4];
    adc.convert(stream.at(0, n), values[0], values[1]);
    adc.convert(stream.at(1, n), values[2], values[3]);
    recorder.add(values[0], values[1], values[2], values[3]);
  }
}

struct EvmResult {
  double rtl_db = 0.0;
  double settled_db = 0.0;  // from symbol settle on
  long subcarriers = 0;
  bool complete = false;
};

// equalized RTL symbols against the sent points, burst ids in stream order
EvmResult rtl_evm(Env &env, const std::vector<PlacedBurst> &bursts, int settle) {
  EvmResult result;
  double settled_error = 0.0;
  double settled_energy = 0.0;
  std::map<std::pair<int, int>, std::vector<cd>> symbols;
  std::vector<int> order;
  for (const auto &beat : env.symbol_beats) {
    auto key = std::make_pair(beat.burst_id, beat.symbol);
    if (beat.symbol == 0 && symbols[key].empty()) order.push_back(beat.burst_id);
    symbols[key].push_back(cd(beat.re / 4096.0, beat.im / 4096.0));
  }
  double error = 0.0;
  double energy = 0.0;
  result.complete = order.size() == bursts.size();
  for (size_t b = 0; b < bursts.size() && b < order.size(); b++) {
    const Burst &burst = bursts[b].burst;
    for (int s = 0; s < burst.mode.nsym; s++) {
      const std::vector<cd> &got = symbols[{order[b], s}];
      if (got.size() != burst.points[s].size()) {
        result.complete = false;
        continue;
      }
      double symbol_error = 0.0;
      double symbol_energy = 0.0;
      for (size_t e = 0; e < got.size(); e++) {
        symbol_error += std::norm(got[e] - burst.points[s][e]);
        symbol_energy += std::norm(burst.points[s][e]);
        result.subcarriers++;
      }
      error += symbol_error;
      energy += symbol_energy;
      if (s >= settle) {
        settled_error += symbol_error;
        settled_energy += symbol_energy;
      }
      if (env.has_plusarg("trace")) {
        std::printf("  burst %zu symbol %d: EVM %.2f dB\n", b, s, 10.0 * std::log10(symbol_error / symbol_energy));
      }
    }
  }
  result.rtl_db = energy > 0.0 ? 10.0 * std::log10(std::max(error, 1e-30) / energy) : 0.0;
  result.settled_db =
      settled_energy > 0.0 ? 10.0 * std::log10(std::max(settled_error, 1e-30) / settled_energy) : result.rtl_db;
  return result;
}

// the double-precision model with its own pilot loops on the same samples, returns its EVM in dB or NAN
// when it could not run
double float_evm(Env &env, const Bench &bench, const LoopSettings &loops) {
  // runs share the build folder, so each writes its files to a folder of its own
  char folder_template[] = "evm_XXXXXX";
  const char *made = mkdtemp(folder_template);
  env.check(made != nullptr, "no folder for the float model files");
  if (!made) return NAN;
  std::string files = made;
  record_stream(*bench.stream, files + "/samples.i16");
  write_bursts_json(files + "/bursts.json", bench.bursts, bench.rx);
  std::ofstream out(files + "/rtl_symbols.txt");
  std::map<std::pair<int, int>, int> entries;
  for (const auto &beat : env.symbol_beats) {
    int entry = entries[{beat.burst_id, beat.symbol}]++;
    out << beat.burst_id << " " << beat.symbol << " " << entry << " " << beat.re << " " << beat.im << "\n";
  }
  out.close();

  std::string folder = pymodel_folder();
  env.check(!folder.empty(), "pymodel_path missing, prepare.py did not run");
  if (folder.empty()) return NAN;
  std::string command = "python3 " + folder + "/evm_check.py " + files + " --gap-db 1000";
  if (loops.freq) command += " --freq-loop";
  if (loops.time) command += " --time-loop";
  command += " --loop-gains " + std::to_string(loops.freq_kp) + "," + std::to_string(loops.freq_ki) + "," +
             std::to_string(loops.time_kp) + "," + std::to_string(loops.time_ki) + " 2>&1";
  FILE *pipe = popen(command.c_str(), "r");
  char line[512];
  bool passed = false;
  double model_db = NAN;
  while (pipe && std::fgets(line, sizeof(line), pipe)) {
    std::string text(line);
    if (text.rfind("MEASURE ", 0) == 0) {
      text.erase(0, 8);
      if (text.rfind("evm_float_db ", 0) == 0) model_db = std::strtod(text.c_str() + 13, nullptr);
      if (!text.empty() && text.back() == '\n') text.pop_back();
      env.measures.push_back("loops_" + text);
      continue;
    }
    if (text.rfind("PASS", 0) == 0) {
      passed = true;
      continue;
    }
    std::printf("  %s", line);
  }
  int status = pipe ? pclose(pipe) : -1;
  if (!passed || status != 0) return NAN;
  if (env.has_plusarg("keep_files")) return model_db;
  for (const char *name : {"/samples.i16", "/bursts.json", "/rtl_symbols.txt"}) std::remove((files + name).c_str());
  rmdir(files.c_str());
  return model_db;
}

// samples from the LTS of a burst to the end of its last data symbol, where timing drift builds up
long drift_span(const Burst &burst) { return burst.symbol_end.back() - burst.lts_start + 1; }

// sampling-clock offset and a frequency step after the long training, with the pilot loops on or off
int test_loops(Env &env) {
  Bench bench(env);
  bench.spec.snr_db = env.plusarg_double("snr", 30.0);
  bench.spec.cfo_step = env.plusarg_double("cfo_step", 0.0);
  LoopSettings loops = loop_settings(env);

  // an early path of power echo against a stronger one delay samples later
  bool pre_echo = env.has_plusarg("echo");
  double echo = env.plusarg_double("echo", 0.0);
  int delay = static_cast<int>(env.plusarg("delay", 3));
  if (pre_echo) {
    bench.spec.fixed_taps.assign(delay + 1, cd());
    bench.spec.fixed_taps[0] = std::sqrt(echo);
    bench.spec.fixed_taps[delay] = 1.0;
  }
  bench.rx.first_path_span = static_cast<int>(env.plusarg("span", bench.rx.first_path_span));
  bool early_found = echo >= bench.rx.first_path_ratio_u8 / 256.0 && delay <= bench.rx.first_path_span;
  int expected_tap = early_found ? 0 : delay;
  BurstMode mode = bench.base_mode();
  int count = static_cast<int>(env.plusarg("bursts", 2));
  int gap = 2 * (mode.n() + mode.guard) + 1200;
  Traffic traffic;
  for (int b = 0; b < count; b++) {
    traffic.modes.push_back(mode);
    traffic.gaps.push_back(b == 0 ? 0 : gap);
  }
  traffic.tail = 4 * (mode.n() + mode.guard) + 2000;

  bool reference = env.has_plusarg("float_ref");
  bench.build(traffic);

  std::printf("N %d G %d nsym %d sco %.1f ppm frequency step %.4f subcarrier, frequency loop %d timing loop %d\n",
              mode.n(), mode.guard, mode.nsym, bench.spec.sco_ppm, bench.spec.cfo_step, loops.freq, loops.time);
  start_with_loops(bench, mode, loops);

  // slips against the drift over each burst, read once the burst has left
  auto &results = env.scoreboard.results;
  long slips_late = 0;
  long slips_early = 0;
  int slip_checks = 0;
  for (int b = 0; b < count; b++) {
    const PlacedBurst &placed = bench.bursts[b];
    if (!wait_until_left(env, bench, b, gap)) continue;
    compare_burst_status(env, "after burst " + std::to_string(b));
    uint32_t slips = bench.read(OK_RX_BURST_SLIPS);
    long late = field(slips, OK_RX_BURST_SLIPS_LATE_MASK, OK_RX_BURST_SLIPS_LATE_SHIFT);
    long early = field(slips, OK_RX_BURST_SLIPS_EARLY_MASK, OK_RX_BURST_SLIPS_EARLY_SHIFT);
    slips_late += late;
    slips_early += early;

    // a positive offset compresses the signal in time, so the windows must move earlier
    double drift = static_cast<double>(drift_span(placed.burst)) * bench.spec.sco_ppm * 1e-6;
    double per_symbol = static_cast<double>(mode.n() + mode.guard) * std::fabs(bench.spec.sco_ppm) * 1e-6;
    long net = early - late;
    char text[200];
    std::snprintf(text, sizeof(text), "burst %d: BURST_SLIPS late %ld early %ld, drift %.2f samples", b, late, early,
                  drift);
    std::printf("%s\n", text);
    if (loops.time) {
      // the loop trails a drift of r samples per symbol by about 6 r
      double tolerance = 1.0 + 6.0 * per_symbol;
      env.check(std::fabs(static_cast<double>(net) - drift) <= tolerance && (drift >= 0 ? late : early) == 0,
                std::string(text) + ", net slips off by more than " + std::to_string(tolerance));
    } else {
      env.check(late == 0 && early == 0, std::string(text) + ", slips with the timing loop off");
    }
    slip_checks++;

    // the rule works on correlation magnitudes, whose sidelobes can move it off the path powers
    if (pre_echo) {
      long offset = static_cast<long>(bench.read(OK_RX_FIRST_PATH)) -
                    static_cast<long>(placed.start + placed.burst.lts_start);
      double margin = 0.0;
      int rule = rule_first_path(bench, placed, -8, delay + 8, &margin);
      std::snprintf(text, sizeof(text),
                    "burst %d: FIRST_PATH %ld samples after the early path, rule on the correlation %d (closest "
                    "candidate %.3f of the peak from the ratio), path powers %d",
                    b, offset, rule, margin, expected_tap);
      std::printf("%s\n", text);
      env.check(offset == rule, text);
    }

    // the frequency loop ends near the step, within 1% after about 130 symbols at the recommended gains
    uint32_t word = bench.read(OK_RX_LOOP_FREQ);
    double loop_freq = static_cast<double>(static_cast<int32_t>(word)) / 4294967296.0 * mode.n();
    std::snprintf(text, sizeof(text), "burst %d: LOOP_FREQ 0x%08x = %.5f subcarrier, frequency step %.5f", b, word,
                  loop_freq, bench.spec.cfo_step);
    std::printf("%s\n", text);
    uint32_t coarse = bench.read(OK_RX_COARSE_CFO);
    uint32_t fine = bench.read(OK_RX_FINE_CFO);
    std::printf("burst %d: COARSE_CFO %.5f, FINE_CFO %.5f subcarrier, sent %.5f\n", b,
                static_cast<double>(static_cast<int32_t>(coarse)) / 4294967296.0 * mode.n(),
                static_cast<double>(static_cast<int32_t>(fine)) / 4294967296.0 * mode.n(), bench.spec.cfo);
    if (!loops.freq) {
      env.check(word == 0, std::string(text) + ", not zero with the frequency loop off");
    } else if (bench.spec.cfo_step != 0.0 && mode.nsym >= 130) {
      env.check(std::fabs(loop_freq - bench.spec.cfo_step) <= 0.05 * std::fabs(bench.spec.cfo_step),
                std::string(text) + ", more than 5% from the step");
    }
  }
  bench.drain(4000);
  bench.check_all_received(env.plusarg_double("ber", ber_limit_for(mode.constellation)));
  env.check(slip_checks == count, "slips checked on " + std::to_string(slip_checks) + " of " + std::to_string(count) +
                                      " bursts");
  env.check(bench.read(OK_RX_SLIP_LATE_COUNT) == static_cast<uint32_t>(slips_late) &&
                bench.read(OK_RX_SLIP_EARLY_COUNT) == static_cast<uint32_t>(slips_early),
            "SLIP_LATE_COUNT or SLIP_EARLY_COUNT differs from the sum of BURST_SLIPS");

  long bits = 0;
  long wrong = 0;
  for (const auto &result : results) {
    bits += result.bits;
    wrong += result.bit_errors;
  }
  int settle = static_cast<int>(env.plusarg("settle", 0));
  EvmResult evm = rtl_evm(env, bench.bursts, settle);
  env.check(evm.complete, "equalized symbols incomplete at the symbol tap");
  char text[200];
  std::snprintf(text, sizeof(text), "loops_evm_sent_points_db %.2f", evm.rtl_db);
  env.measures.push_back(text);
  if (settle > 0) {
    std::snprintf(text, sizeof(text), "loops_evm_sent_points_from_symbol_%d_db %.2f", settle, evm.settled_db);
    env.measures.push_back(text);
  }
  env.measures.push_back("loops_bit_errors " + std::to_string(wrong));
  env.measures.push_back("loops_bits " + std::to_string(bits));
  env.measures.push_back("loops_slips_late " + std::to_string(slips_late));
  env.measures.push_back("loops_slips_early " + std::to_string(slips_early));
  // runs without +evm_gap only measure the gap, for the loops-off figures
  if (!reference) return 0;
  double model_db = float_evm(env, bench, loops);
  env.check(!std::isnan(model_db), "float model EVM not measured");
  if (std::isnan(model_db)) return 0;
  if (env.has_plusarg("evm_gap")) {
    double gap_db = env.plusarg_double("evm_gap", 0.5);
    std::snprintf(text, sizeof(text), "EVM %.2f dB, more than %.2f dB above the float model's %.2f dB with its own loops",
                  evm.rtl_db, gap_db, model_db);
    env.check(evm.rtl_db <= model_db + gap_db, text);
  }
  return 0;
}

const bool registered = [] {
  extra_tests()["loops"] = test_loops;
  return true;
}();

}  // namespace

}  // namespace tb
