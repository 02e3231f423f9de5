#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "Vok_ofdm_rx.h"
#include "tb_record.h"
#include "tb_signal.h"

#ifdef TB_MODEL
#include "../model/ok_model.h"
#endif

namespace tb {

uint16_t to_half(double value);

// receiver settings written to a bank next to the burst mode
struct RxConfig : RxSettings {
  uint32_t min_power = 4096;
  int timeout = 2000;
  uint32_t peak_quality = 0x0400;
  int first_path_ratio_u8 = 128;
  int llr_scale = 0x100;
  int sync_refresh = 1;
  int avg_weight = 0;
  int sync_change_shift = 4;
  uint32_t sync_quality = 0x0400;
  std::vector<uint16_t> sync_matrix;  // binary16, entry 32r + c, written with the chips
  bool freq_loop = false;
  bool time_loop = false;
  uint32_t loop_gain = 0;
  bool smooth = false;
  uint32_t smooth_coef = 0;  // C0 to C3, U0.8 each
};

class Env;

class ApbMaster {
 public:
  explicit ApbMaster(Env &env) : env_(env) {}
  uint32_t read(uint32_t addr, bool *error = nullptr);
  bool write(uint32_t addr, uint32_t data, uint32_t strobes = 0xF);
  long transfers = 0;

 private:
  uint32_t transfer(uint32_t addr, bool write, uint32_t data, uint32_t strobes, bool *error);
  Env &env_;
};

struct OutBeat {
  uint64_t data;
  uint8_t keep;
  bool last;
  uint32_t user;
  uint64_t cycle;
};

enum class Backpressure { kNone, kRandom, kLong, kHold, kStalls };

class AxisSink {
 public:
  AxisSink(const std::string &name, uint64_t seed) : rng_(name, seed) {}
  void set_policy(Backpressure policy, double ready_ratio = 0.5) {
    policy_ = policy;
    ready_ratio_ = ready_ratio;
  }
  void drive(Vok_ofdm_rx &top);
  void observe(Vok_ofdm_rx &top, uint64_t cycle);
  std::deque<OutBeat> beats;
  long protocol_errors = 0;
  long valid_in_reset = 0;

 private:
  Rng rng_;
  Backpressure policy_ = Backpressure::kNone;
  double ready_ratio_ = 0.5;
  int run_ = 0;
  bool ready_ = true;
  bool pending_ = false;
  bool in_reset_ = false;
  OutBeat held_{};
};

// drives the ADC pairs from a Stream through the RF model, one pair per period
class SampleSource {
 public:
  explicit SampleSource(Env &env) : env_(env) {}
  void attach(const Stream *stream) { stream_ = stream; }
  void drive(Vok_ofdm_rx &top, uint64_t cycle);
  void observe(Vok_ofdm_rx &top, uint64_t cycle, bool in_reset);
  size_t position() const { return position_; }
  bool done() const { return stream_ == nullptr || position_ >= stream_->size(); }
  void strobe_next_cycle() { force_ = true; }

  int period = 4;
  int jitter = 0;  // extra cycles drawn per sample, 0 to jitter
  bool hold = false;  // no strobe while set
  // injected faults: a lone strobe on either antenna or an early pair, at this rate per sample
  double error_rate = 0.0;
  long errors_injected = 0;
  long accepted = 0;  // pairs accepted since the last reset, as the DUT counts them
  std::vector<uint64_t> strobe_cycle;
  RfAdc rf;
  std::unique_ptr<SampleRecorder> recorder;
  bool two_ant = true;

 private:
  Env &env_;
  const Stream *stream_ = nullptr;
  size_t position_ = 0;
  int countdown_ = 0;
  bool force_ = false;
  bool driven_valid_ = false;
  bool driven_error_ = false;
  int driven_[4] = {0, 0, 0, 0};
  long since_accept_ = 1000;
};

struct SymbolBeat {
  int burst_id;
  int symbol;
  int re;
  int im;
  bool last;
  uint64_t cycle;
};

// sync-word progress seen inside the block: 0 correlation job first beat, 1 its last beat,
// 2 last tap to the channel estimator, 3 last CIR change to the framer, 4 refresh job into the FFT,
// 5 a tap offered to the channel estimator and held, 6 end marker into the FFT
struct SyncEvent {
  int kind;
  int burst_id;
  int word;
  uint64_t cycle;
};

// acq.rearm pulse with its resume index, late when the live beat of the sample before the index came first
struct Rearm {
  uint32_t index;
  uint64_t cycle;
  bool late;
};

// first sample (antenna 0) of every data job's window
struct DataWindow {
  int burst_id;
  int symbol;
  uint32_t start;
};

struct BurstResult {
  int burst_id = -1;
  int matched = -1;  // index into the generated bursts
  bool match_tried = false;
  int symbols = 0;
  bool last_seen = false;
  int constellation = -1;
  long bit_errors = 0;
  long bits = 0;
  int ndata = 0;
  bool closed_out = false;
  std::vector<long> symbol_errors;
  uint64_t first_cycle = 0;
};

struct SymbolLatency {
  int burst;  // index into the generated bursts
  int symbol;
  uint64_t cycles;
  uint64_t last_cycle;  // cycle of the symbol's last stream beat
};

struct LatencyStats {
  std::vector<SymbolLatency> symbols;
  long count = 0;
  uint64_t max_cycles = 0;
  uint64_t max_symbol0 = 0;
  uint64_t max_later = 0;
  double sum = 0;
};

// checks the stream against the generated bursts (and the reference model when linked)
class Scoreboard {
 public:
  explicit Scoreboard(Env &env) : env_(env) {}
  void process(const OutBeat &beat);
  void fail(const std::string &message);
  bool mid_symbol() const { return !symbol_.empty(); }
  void reset();
  std::vector<PlacedBurst> *generated = nullptr;
  std::vector<BurstResult> results;
  LatencyStats latency;
  bool measure_latency = false;
  int backoff = 0;
  double sco_ppm = 0.0;
  long errors = 0;
  long model_mismatches = 0;
  long model_compared = 0;
  long model_dropped = 0;
  bool allow_model_resync = false;
  long close_outs = 0;
  bool allow_close_out = false;
  double match_ber_limit = 0.25;
  bool quiet_unmatched = false;  // low-SNR runs count payloads instead of failing them
  bool split_next = false;       // the next symbol opens a burst, as a soft reset restarts the ids
  long unmatched = 0;

 private:
  void end_symbol();
  void match_burst(BurstResult &result);
  Env &env_;
  std::vector<OutBeat> symbol_;
  std::vector<bool> taken_;
  std::vector<std::vector<uint64_t>> pending_;  // symbols of the current burst until it is matched
};

class Env {
 public:
  Env(int argc, char **argv, const std::string &test);
  ~Env();

  void tick();
  void run(uint64_t cycles);
  void run_until_position(size_t position);
  void hard_reset(int cycles);
  int hard_reset_in_access(uint32_t addr, uint32_t data, int cycles);
  void finish_checks();
  void compare_symbols_with_model(bool partial_tail);
  void compare_status_with_model();
  void compare_power_with_model(const std::string &label);
  bool model_has_every_sample(const std::string &label);
  void model_soft_reset_begin();
  void model_soft_reset_end();
  bool model_paused = false;
  int finish();

  void program_globals(const RxConfig &rx);
  void program_bank(int bank, const BurstMode &mode, const RxConfig &rx);
  bool commit(int bank);
  bool wait_bank_state(int bank, uint32_t state, uint64_t timeout);
  void program_held(int bank, const BurstMode &mode, const RxConfig &rx);
  void check(bool condition, const std::string &message);

  uint64_t plusarg(const std::string &name, uint64_t fallback) const;
  double plusarg_double(const std::string &name, double fallback) const;
  bool has_plusarg(const std::string &name) const;
  std::string plusarg_string(const std::string &name, const std::string &fallback) const;
  Rng &misc_rng();

  std::unique_ptr<Vok_ofdm_rx> top;
  VerilatedContext *context;
  uint64_t cycle = 0;
  uint64_t watchdog = 0;
  bool in_reset = false;
  bool soft_reset = false;
  uint64_t seed;
  std::string test;
  ApbMaster apb;
  AxisSink sink;
  SampleSource source;
  Scoreboard scoreboard;
  std::vector<SymbolBeat> symbol_beats;
  std::vector<SymbolBeat> model_symbol_beats;  // the model's equalized symbols, as far as compared
  std::vector<SyncEvent> sync_events;
  std::vector<DataWindow> data_windows;
  std::vector<Rearm> rearms;
  std::deque<std::pair<uint32_t, uint64_t>> live_beats;  // sample index and cycle of the latest live beats

  // The model's input is held from the sample before each re-arm it schedules until acq.rearm shows when the
  // re-arm came, so that a re-arm held back past the live beat of the sample before its index can be given to
  // the model first (burst detector chapter, Re-arm).
  struct ModelInput {
    bool write;
    uint32_t addr;
    uint32_t data;
    int sample[4];
  };
  std::deque<ModelInput> model_held;
  uint32_t model_held_for = 0;

  // Under a held stream the plan end can miss corrections that the model has taken, so a pulse at its plan
  // end may name any index in plan_end_choices, and the model is held from the earliest of them.
  std::vector<uint32_t> plan_end_choices;
  bool rearm_released = false;
  uint32_t released_index = 0;
  size_t rearms_used = 0;
  long late_rearms = 0;
  bool follow_rearm = true;

  // The model has no overrun, so it closes a burst that the block aborted at its plan end. Once a test has
  // seen the abort, the model's re-arm of that burst ends at the first acq.rearm from rearms[from] on,
  // whatever index it names, unless the model has re-armed since `resumes` was counted.
  struct AbortedRearm {
    bool set = false;
    size_t from = 0;
    size_t resumes = 0;
  };
  AbortedRearm aborted_rearm;
  void model_burst_aborted(size_t rearms_from, size_t model_resumes);
  void forget_rearms();
  void model_sample(const int sample[4]);
  void model_write(uint32_t addr, uint32_t data);
  void release_model_input();
  bool take_plan_end_rearm(size_t &found, uint32_t &index);
  void flush_model_input();
  void check_model_beats_carried();
  std::vector<std::pair<int, uint64_t>> poisoned_reads;  // ring port (0 FFT, 1 correlator) and cycle of a forced overrun
  std::vector<size_t> freeze_rises;  // stream position at each rising edge of gain_freeze
  size_t symbol_beats_model_start = 0;
  size_t symbols_compared = 0;
  bool apb_active = false;
  bool freeze_ = false;
  bool apb_done = false;
  uint32_t apb_rdata = 0;
  bool apb_error = false;
  long failures = 0;
  std::vector<std::string> measures;
#ifdef TB_MODEL
  std::unique_ptr<okm::Receiver> model;
#endif

 private:
  std::vector<std::string> args_;
  Rng misc_rng_;
};

}  // namespace tb
