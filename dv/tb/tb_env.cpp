#include "tb_env.h"

#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdio>
#include <cstdlib>
#include <cstring>

#include "../../sw/ok_ofdm_rx_regs.h"
#include "Vok_ofdm_rx__Dpi.h"
#include "verilated.h"

namespace tb {

static Env *active_env = nullptr;

uint16_t to_half(double value) {
  uint16_t sign = value < 0 ? 0x8000 : 0;
  double magnitude = std::fabs(value);
  if (magnitude == 0.0) return sign;
  if (magnitude >= 65520.0) return sign | 0x7C00;
  int exponent;
  std::frexp(magnitude, &exponent);
  exponent -= 1;  // magnitude = 1.f * 2^exponent
  if (exponent < -14) exponent = -14;
  double scaled = std::nearbyint(std::ldexp(magnitude, 10 - exponent));  // ties to even
  if (scaled >= 2048.0) {
    scaled /= 2.0;
    exponent++;
  }
  if (scaled < 1024.0) return sign | static_cast<uint16_t>(scaled);
  return sign | static_cast<uint16_t>(((exponent + 15) << 10) | (static_cast<int>(scaled) - 1024));
}

// APB

uint32_t ApbMaster::transfer(uint32_t addr, bool write, uint32_t data, uint32_t strobes, bool *error) {
  Vok_ofdm_rx &top = *env_.top;
  top.paddr = addr;
  top.pwrite = write;
  top.pwdata = write ? data : 0;
  top.pstrb = write ? strobes : 0;
  top.pprot = 0;
  top.psel = 1;
  top.penable = 0;
  env_.tick();

  top.penable = 1;
  env_.apb_active = true;
  env_.apb_done = false;
  int wait = 0;
  while (!env_.apb_done) {
    env_.tick();
    if (++wait > 64) {
      env_.check(false, "APB transfer to 0x" + std::to_string(addr) + " never completed");
      break;
    }
  }
  env_.apb_active = false;
  top.psel = 0;
  top.penable = 0;
  top.pwrite = 0;
  transfers++;
  if (error) *error = env_.apb_error;
  if (env_.apb_error && env_.apb_rdata != 0) env_.check(false, "prdata not zero with pslverr");

  if (write && !env_.apb_error && addr == OK_RX_CTRL && (strobes & 1)) {
    env_.soft_reset = (data & OK_RX_CTRL_SOFT_RESET_MASK) != 0;
  }
#ifdef TB_MODEL
  if (env_.model) {
    bool control = write && !env_.apb_error && addr == OK_RX_CTRL && (strobes & 1);
    if (control) env_.flush_model_input();
    if (control && env_.soft_reset) env_.model_soft_reset_begin();
    if (write && strobes == 0xF) env_.model_write(addr, data);
    if (control && !env_.soft_reset) env_.model_soft_reset_end();
  }
#endif
  return env_.apb_rdata;
}

uint32_t ApbMaster::read(uint32_t addr, bool *error) { return transfer(addr, false, 0, 0, error); }

bool ApbMaster::write(uint32_t addr, uint32_t data, uint32_t strobes) {
  bool error = false;
  transfer(addr, true, data, strobes, &error);
  return !error;
}

// AXI4-Stream sink

void AxisSink::drive(Vok_ofdm_rx &top) {
  switch (policy_) {
    case Backpressure::kNone:
      ready_ = true;
      break;
    case Backpressure::kRandom:
      ready_ = rng_.uniform() < ready_ratio_;
      break;
    case Backpressure::kLong:
      if (run_ <= 0) {
        ready_ = !ready_;
        run_ = ready_ ? 10 + rng_.below(500) : 50 + rng_.below(2000);
      }
      run_--;
      break;
    case Backpressure::kHold:
      ready_ = false;
      break;
    case Backpressure::kStalls:
      // stalls of up to 3,000 cycles, short enough that the ring never overruns
      if (run_ <= 0) {
        ready_ = !ready_;
        run_ = ready_ ? 500 + rng_.below(3500) : 200 + rng_.below(2800);
      }
      run_--;
      break;
  }
  top.m_axis_tready = ready_;
}

void AxisSink::observe(Vok_ofdm_rx &top, uint64_t cycle) {
  bool valid = top.m_axis_tvalid;
  // the output register clears at the first edge with rst_n low
  if (!top.rst_n) {
    if (valid && in_reset_) valid_in_reset++;
    in_reset_ = true;
    pending_ = false;
    return;
  }
  in_reset_ = false;
  OutBeat beat{top.m_axis_tdata, top.m_axis_tkeep, static_cast<bool>(top.m_axis_tlast), top.m_axis_tuser, cycle};
  if (pending_) {
    bool same = valid && beat.data == held_.data && beat.keep == held_.keep && beat.last == held_.last &&
                beat.user == held_.user;
    if (!same) {
      protocol_errors++;
      if (protocol_errors <= 5) {
        std::printf("ERROR stream beat changed while stalled at cycle %llu\n", static_cast<unsigned long long>(cycle));
      }
    }
  }
  if (valid && top.m_axis_tready) {
    beats.push_back(beat);
    pending_ = false;
  } else {
    pending_ = valid;
    held_ = beat;
  }
}

// samples

void SampleSource::drive(Vok_ofdm_rx &top, uint64_t cycle) {
  driven_valid_ = false;
  driven_error_ = false;
  bool strobe = false;
  if (!done() && !hold) {
    if (force_) {
      strobe = true;
      force_ = false;
    } else if (countdown_ <= 0) {
      strobe = true;
    }
  }

  if (strobe) {
    for (int a = 0; a < 2; a++) rf.convert(stream_->at(a, position_), driven_[2 * a], driven_[2 * a + 1]);
    top.ant0_i = driven_[0] & 0xFFF;
    top.ant0_q = driven_[1] & 0xFFF;
    top.ant1_i = driven_[2] & 0xFFF;
    top.ant1_q = driven_[3] & 0xFFF;
    top.ant0_valid = 1;
    top.ant1_valid = 1;
    rf.step();
    strobe_cycle.push_back(cycle);
    position_++;
    countdown_ = period + (jitter > 0 ? env_.misc_rng().below(jitter + 1) : 0);
    driven_valid_ = true;
  } else if (error_rate > 0.0 && countdown_ == period / 2 && env_.misc_rng().uniform() < error_rate) {
    // lone strobe on one antenna, or a pair two cycles after the last
    int kind = env_.misc_rng().below(3);
    top.ant0_valid = kind != 1;
    top.ant1_valid = kind != 0;
    top.ant0_i = env_.misc_rng().below(4096);
    top.ant1_i = env_.misc_rng().below(4096);
    driven_error_ = two_ant || top.ant0_valid;
  } else {
    top.ant0_valid = 0;
    top.ant1_valid = 0;
  }
  countdown_--;
}

void SampleSource::observe(Vok_ofdm_rx &top, uint64_t cycle, bool in_reset) {
  (void)top;
  (void)cycle;
  since_accept_++;
  if (in_reset) {
    accepted = 0;
    since_accept_ = 1000;
    return;
  }
  if (driven_error_) errors_injected++;
  if (!driven_valid_) return;
  if (since_accept_ < 4) {
    errors_injected++;
    return;
  }
  since_accept_ = 0;
  accepted++;
  if (recorder) recorder->add(driven_[0], driven_[1], driven_[2], driven_[3]);
#ifdef TB_MODEL
  env_.model_sample(driven_);
#endif
}

// scoreboard

void Scoreboard::fail(const std::string &message) {
  errors++;
  if (errors <= 20) std::printf("ERROR %s (cycle %llu)\n", message.c_str(), static_cast<unsigned long long>(env_.cycle));
}

void Scoreboard::process(const OutBeat &beat) {
  [[maybe_unused]] int burst_id = beat.user & 0xFF;
  int constellation = (beat.user >> 24) & 0x7;
  bool aborted = (beat.user >> 28) & 1;

#ifdef TB_MODEL
  if (env_.model && !env_.model_paused) {
    okm::Beat expected;
    model_compared++;
    bool have = env_.model->pop_beat(expected);

    // an aborted burst leaves beats in the model that the stream never carries
    int symbol = (beat.user >> 8) & 0xFFFF;
    if (have && allow_model_resync && symbol == 0 && symbol_.empty() && ((expected.user ^ beat.user) & 0xFF)) {
      while (have && ((expected.user ^ beat.user) & 0xFF)) {
        model_dropped++;
        have = env_.model->pop_beat(expected);
      }
    }

    if (!have) {
      model_mismatches++;
      if (model_mismatches <= 10) fail("reference model has no beat for the stream beat");
    } else if (expected.data != beat.data || expected.keep != beat.keep || expected.last != beat.last ||
               expected.user != beat.user) {
      model_mismatches++;
      if (model_mismatches <= 10) {
        char text[256];
        std::snprintf(text, sizeof(text),
                      "LLR beat differs from the model: burst %d symbol %d entry %zu got data %016llx keep %02x "
                      "last %d user %08x, expected %016llx %02x %d %08x",
                      burst_id, (beat.user >> 8) & 0xFFFF, symbol_.size(), static_cast<unsigned long long>(beat.data),
                      beat.keep, beat.last, beat.user, static_cast<unsigned long long>(expected.data), expected.keep,
                      expected.last, expected.user);
        fail(text);
      }
    }
  }
#endif

  if (beat.user >> 29) fail("reserved tuser bits set");
  if (aborted) {
    close_outs++;
    if (!allow_close_out) fail("close-out beat without a soft reset");
    if (beat.keep != 0 || beat.data != 0 || !beat.last) fail("close-out beat must have tkeep and tdata zero and tlast");
    if (symbol_.empty()) {
      fail("close-out beat with no partial symbol before it");
    } else if (beat.user != (symbol_.back().user | (1u << 28))) {
      fail("close-out tuser is not that of the open symbol with ABORTED set");
    }
    if (!results.empty()) results.back().closed_out = true;
    symbol_.clear();
    return;
  }
  if (constellation > 4) {
    fail("constellation code " + std::to_string(constellation));
    constellation = 4;
  }
  int bits = constellation_bits(constellation);
  uint8_t keep = static_cast<uint8_t>((1u << bits) - 1);
  if (beat.keep != keep) fail("tkeep does not match the constellation");
  if (bits < 8 && (beat.data >> (8 * bits)) != 0) fail("LLR bytes above the constellation are not zero");
  if (!symbol_.empty() && symbol_.front().user != beat.user) fail("tuser changed inside a symbol");

  symbol_.push_back(beat);
  if (beat.last) end_symbol();
}

// rst_n empties the output stage, so a partial symbol is dropped
void Scoreboard::reset() {
  symbol_.clear();
  pending_.clear();
}

void Scoreboard::match_burst(BurstResult &result) {
  if (!generated) return;
  if (taken_.size() != generated->size()) taken_.resize(generated->size(), false);
  const std::vector<uint64_t> &first = pending_.front();
  int symbol = result.symbols - static_cast<int>(pending_.size());
  int best = -1;
  double best_ber = 1.0;
  for (size_t g = 0; g < generated->size(); g++) {
    const Burst &burst = (*generated)[g].burst;
    if (taken_[g] || burst.mode.constellation != result.constellation ||
        static_cast<int>(burst.mode.layout.data_bins.size()) != result.ndata || symbol >= burst.mode.nsym) {
      continue;
    }
    int bits = constellation_bits(result.constellation);
    long wrong = 0;
    for (int e = 0; e < result.ndata; e++) {
      for (int b = 0; b < bits; b++) {
        int8_t llr = static_cast<int8_t>(first[e] >> (8 * b));
        int bit = llr > 0 ? 1 : 0;
        wrong += bit != static_cast<int>((burst.labels[symbol][e] >> b) & 1u);
      }
    }
    double ber = static_cast<double>(wrong) / (result.ndata * bits);
    if (ber < best_ber) {
      best_ber = ber;
      best = static_cast<int>(g);
    }
  }
  if (best >= 0 && best_ber < match_ber_limit) {
    result.matched = best;
    taken_[best] = true;
  } else if (quiet_unmatched) {
    unmatched++;
  } else {
    fail("burst " + std::to_string(result.burst_id) + " matches no burst that was sent");
  }
}

void Scoreboard::end_symbol() {
  const OutBeat &head = symbol_.front();
  int burst_id = head.user & 0xFF;
  int symbol = (head.user >> 8) & 0xFFFF;
  int constellation = (head.user >> 24) & 0x7;
  bool last_symbol = (head.user >> 27) & 1;
  int ndata = static_cast<int>(symbol_.size());

  if (results.empty() || results.back().burst_id != burst_id || results.back().last_seen || split_next) {
    if (!results.empty() && results.back().burst_id == burst_id && !split_next) {
      fail("burst id reused right after its last symbol");
    }
    split_next = false;
    BurstResult result;
    result.burst_id = burst_id;
    result.constellation = constellation;
    result.ndata = ndata;
    result.first_cycle = head.cycle;
    results.push_back(result);
    pending_.clear();
    if (symbol != 0) fail("burst " + std::to_string(burst_id) + " starts at symbol " + std::to_string(symbol));
  }
  BurstResult &result = results.back();
  if (symbol != result.symbols) {
    fail("burst " + std::to_string(burst_id) + " symbol " + std::to_string(symbol) + " out of order, expected " +
         std::to_string(result.symbols));
  }
  if (constellation != result.constellation) fail("constellation changed inside a burst");
  if (ndata != result.ndata) fail("symbol length changed inside a burst");
  result.symbols++;
  result.last_seen = last_symbol;

  std::vector<uint64_t> data;
  for (const auto &beat : symbol_) data.push_back(beat.data);
  pending_.push_back(data);
  if (result.matched < 0 && !result.match_tried) {
    result.match_tried = true;
    match_burst(result);
  }

  if (result.matched >= 0) {
    const PlacedBurst &placed = (*generated)[result.matched];
    const Burst &burst = placed.burst;
    for (size_t p = 0; p < pending_.size(); p++) {
      int s = result.symbols - static_cast<int>(pending_.size()) + static_cast<int>(p);
      if (s >= burst.mode.nsym) {
        fail("burst " + std::to_string(burst_id) + " has more symbols than were sent");
        continue;
      }
      if (ndata != static_cast<int>(burst.mode.layout.data_bins.size())) {
        fail("tlast after " + std::to_string(ndata) + " beats, the data list has " +
             std::to_string(burst.mode.layout.data_bins.size()));
      }
      int bits = constellation_bits(constellation);
      long wrong = 0;
      for (int e = 0; e < ndata && e < static_cast<int>(burst.labels[s].size()); e++) {
        for (int b = 0; b < bits; b++) {
          int8_t llr = static_cast<int8_t>(pending_[p][e] >> (8 * b));
          wrong += (llr > 0 ? 1 : 0) != static_cast<int>((burst.labels[s][e] >> b) & 1u);
          result.bits++;
        }
      }
      result.bit_errors += wrong;
      result.symbol_errors.push_back(wrong);
    }
    pending_.clear();

    bool expect_last = symbol == burst.mode.nsym - 1;
    if (last_symbol != expect_last) fail("LAST_SYMBOL flag wrong on symbol " + std::to_string(symbol));

    if (measure_latency && symbol < burst.mode.nsym) {
      // a clock offset resamples the burst from its start, so sent sample i arrives as sample i / (1 + ppm)
      long end = burst.symbol_end[symbol];
      if (sco_ppm != 0.0) end = std::lround(static_cast<double>(end) / (1.0 + sco_ppm * 1e-6));
      size_t index = placed.start + end - backoff;
      const auto &strobes = env_.source.strobe_cycle;
      if (index < strobes.size()) {
        uint64_t cycles = symbol_.back().cycle - strobes[index];
        latency.symbols.push_back({result.matched, symbol, cycles, symbol_.back().cycle});
        latency.count++;
        latency.sum += static_cast<double>(cycles);
        if (cycles > latency.max_cycles) latency.max_cycles = cycles;
        if (symbol == 0 && cycles > latency.max_symbol0) latency.max_symbol0 = cycles;
        if (symbol > 0 && cycles > latency.max_later) latency.max_later = cycles;
      }
    }
  }
  symbol_.clear();
}

// environment

Env::Env(int argc, char **argv, const std::string &test_name)
    : context(new VerilatedContext),
      test(test_name),
      apb(*this),
      sink("sink", 0),
      source(*this),
      scoreboard(*this),
      misc_rng_("misc", 0) {
  context->commandArgs(argc, argv);
  for (int i = 1; i < argc; i++) args_.push_back(argv[i]);
  seed = plusarg("seed", 1);
  sink = AxisSink(test + ".sink", seed);
  misc_rng_ = Rng(test + ".misc", seed);
  top = std::make_unique<Vok_ofdm_rx>(context, "top");
  active_env = this;
  top->clk = 0;
  top->rst_n = 0;
  top->psel = 0;
  top->penable = 0;
  top->pwrite = 0;
  top->paddr = 0;
  top->pwdata = 0;
  top->pstrb = 0;
  top->pprot = 0;
  top->ant0_valid = 0;
  top->ant1_valid = 0;
  top->m_axis_tready = 1;
  std::printf("test %s seed %llu\n", test.c_str(), static_cast<unsigned long long>(seed));
}

Env::~Env() {
  top->final();
  active_env = nullptr;
}

uint64_t Env::plusarg(const std::string &name, uint64_t fallback) const {
  std::string key = "+" + name + "=";
  for (const auto &arg : args_) {
    if (arg.compare(0, key.size(), key) == 0) return std::strtoull(arg.c_str() + key.size(), nullptr, 0);
  }
  return fallback;
}

double Env::plusarg_double(const std::string &name, double fallback) const {
  std::string key = "+" + name + "=";
  for (const auto &arg : args_) {
    if (arg.compare(0, key.size(), key) == 0) return std::strtod(arg.c_str() + key.size(), nullptr);
  }
  return fallback;
}

std::string Env::plusarg_string(const std::string &name, const std::string &fallback) const {
  std::string key = "+" + name + "=";
  for (const auto &arg : args_) {
    if (arg.compare(0, key.size(), key) == 0) return arg.substr(key.size());
  }
  return fallback;
}

bool Env::has_plusarg(const std::string &name) const {
  for (const auto &arg : args_) {
    if (arg == "+" + name || arg.compare(0, name.size() + 2, "+" + name + "=") == 0) return true;
  }
  return false;
}

void Env::check(bool condition, const std::string &message) {
  if (condition) return;
  failures++;
  if (failures <= 30) std::printf("ERROR %s (cycle %llu)\n", message.c_str(), static_cast<unsigned long long>(cycle));
}

void Env::tick() {
  source.drive(*top, cycle);
  sink.drive(*top);
  top->clk = 0;
  context->timeInc(1);
  top->eval();

  if (apb_active && top->psel && top->penable && top->pready) {
    apb_done = true;
    apb_rdata = top->prdata;
    apb_error = top->pslverr;
  }
  source.observe(*top, cycle, in_reset || soft_reset);
  sink.observe(*top, cycle);
  source.rf.set_index(top->gain_index);
  if (top->gain_freeze && !freeze_ && !in_reset && source.position() > 0) freeze_rises.push_back(source.position());
  freeze_ = top->gain_freeze;

  top->clk = 1;
  context->timeInc(1);
  top->eval();
  cycle++;

  while (!sink.beats.empty()) {
    scoreboard.process(sink.beats.front());
    sink.beats.pop_front();
  }
  if (watchdog && cycle > watchdog) {
    std::printf("FAIL watchdog: %llu cycles\n", static_cast<unsigned long long>(cycle));
    top->final();
    std::exit(1);
  }
}

void Env::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; i++) tick();
}

void Env::run_until_position(size_t position) {
  while (source.position() < position && !source.done()) tick();
}

void Env::hard_reset(int cycles) {
  top->rst_n = 0;
  in_reset = true;
  soft_reset = false;
  run(cycles);
  top->rst_n = 1;
  in_reset = false;
  scoreboard.reset();
#ifdef TB_MODEL
  compare_symbols_with_model(true);
  model = std::make_unique<okm::Receiver>();
  model_held.clear();
  forget_rearms();
  symbol_beats_model_start = symbol_beats.size();
#endif
}

// rst_n falls in the access phase of a write that the master then holds through the reset,
// returns the cycles with pready high while rst_n was low
int Env::hard_reset_in_access(uint32_t addr, uint32_t data, int cycles) {
  top->paddr = addr;
  top->pwrite = 1;
  top->pwdata = data;
  top->pstrb = 0xF;
  top->psel = 1;
  top->penable = 0;
  tick();
  top->penable = 1;
  top->rst_n = 0;
  in_reset = true;
  soft_reset = false;
  int ready = 0;
  for (int i = 0; i < cycles; i++) {
    top->eval();
    if (top->pready) ready++;
    tick();
  }
  top->psel = 0;
  top->penable = 0;
  top->pwrite = 0;
  top->rst_n = 1;
  in_reset = false;
  scoreboard.reset();
#ifdef TB_MODEL
  compare_symbols_with_model(true);
  model = std::make_unique<okm::Receiver>();
  model_held.clear();
  forget_rearms();
  symbol_beats_model_start = symbol_beats.size();
#endif
  return ready;
}

void Env::program_globals(const RxConfig &rx) {
  (void)rx;
  check(apb.write(OK_RX_DC_CFG, 0), "DC_CFG write");
  check(apb.write(OK_RX_AGC_CFG, 0), "AGC_CFG write");
  check(apb.write(OK_RX_AGC_GAIN, OK_RX_FIELD_PUT(OK_RX_AGC_GAIN_GAIN_INIT, RfAdc::kUnityIndex) |
                                      OK_RX_FIELD_PUT(OK_RX_AGC_GAIN_GAIN_MIN, 0) |
                                      OK_RX_FIELD_PUT(OK_RX_AGC_GAIN_GAIN_MAX, 127)),
        "AGC_GAIN write");
  check(apb.write(OK_RX_CLIP_CFG, 0), "CLIP_CFG write");
  check(apb.write(OK_RX_IRQ_ENABLE, OK_RX_IRQ_ALL), "IRQ_ENABLE write");
}

void Env::program_bank(int bank, const BurstMode &mode, const RxConfig &rx) {
  uint32_t base = OK_RX_BANK_BASE(bank);
  const Layout &layout = mode.layout;
  int n = mode.n();
  auto put = [&](uint32_t offset, uint32_t value, const char *name) {
    check(apb.write(base + offset, value), std::string("bank write refused: ") + name);
  };

  put(OK_RX_BANK_MODE,
      OK_RX_FIELD_PUT(OK_RX_BANK_MODE_LOG2N, layout.log2n) | OK_RX_FIELD_PUT(OK_RX_BANK_MODE_TWO_ANT, mode.two_ant) |
          OK_RX_FIELD_PUT(OK_RX_BANK_MODE_CONSTELLATION, mode.constellation) |
          OK_RX_FIELD_PUT(OK_RX_BANK_MODE_FREQ_LOOP_EN, rx.freq_loop) |
          OK_RX_FIELD_PUT(OK_RX_BANK_MODE_TIME_LOOP_EN, rx.time_loop) |
          OK_RX_FIELD_PUT(OK_RX_BANK_MODE_SMOOTH_EN, rx.smooth),
      "MODE");
  put(OK_RX_BANK_GUARD, OK_RX_FIELD_PUT(OK_RX_BANK_GUARD_G, mode.guard), "GUARD");
  put(OK_RX_BANK_REPEAT, OK_RX_FIELD_PUT(OK_RX_BANK_REPEAT_D, mode.repeat), "REPEAT");
  put(OK_RX_BANK_NSYM, OK_RX_FIELD_PUT(OK_RX_BANK_NSYM_NSYM, mode.nsym), "NSYM");
  put(OK_RX_BANK_NDATA, OK_RX_FIELD_PUT(OK_RX_BANK_NDATA_NDATA, layout.data_bins.size()), "NDATA");
  put(OK_RX_BANK_NPILOT, OK_RX_FIELD_PUT(OK_RX_BANK_NPILOT_NPILOT, layout.pilot_bins.size()), "NPILOT");
  put(OK_RX_BANK_LTS_USED, OK_RX_FIELD_PUT(OK_RX_BANK_LTS_USED_COUNT, layout.lts_used()), "LTS_USED");
  put(OK_RX_BANK_SYNC,
      OK_RX_FIELD_PUT(OK_RX_BANK_SYNC_L, mode.sync_chips.size()) |
          OK_RX_FIELD_PUT(OK_RX_BANK_SYNC_K, mode.sync_period) | OK_RX_FIELD_PUT(OK_RX_BANK_SYNC_R, mode.sync_chips.empty() ? 0 : rx.sync_refresh),
      "SYNC");
  put(OK_RX_BANK_BACKOFF, OK_RX_FIELD_PUT(OK_RX_BANK_BACKOFF_BACKOFF, rx.backoff), "BACKOFF");
  put(OK_RX_BANK_DET_THRESHOLD, OK_RX_FIELD_PUT(OK_RX_BANK_DET_THRESHOLD_VALUE, to_half(rx.threshold)),
      "DET_THRESHOLD");
  put(OK_RX_BANK_DET_DWELL,
      OK_RX_FIELD_PUT(OK_RX_BANK_DET_DWELL_RISE, rx.rise) | OK_RX_FIELD_PUT(OK_RX_BANK_DET_DWELL_FALL, rx.fall),
      "DET_DWELL");
  put(OK_RX_BANK_DET_MIN_POWER, rx.min_power, "DET_MIN_POWER");
  put(OK_RX_BANK_DET_TIMEOUT, OK_RX_FIELD_PUT(OK_RX_BANK_DET_TIMEOUT_VALUE, rx.timeout), "DET_TIMEOUT");
  put(OK_RX_BANK_PEAK_QUALITY, OK_RX_FIELD_PUT(OK_RX_BANK_PEAK_QUALITY_VALUE, rx.peak_quality), "PEAK_QUALITY");
  put(OK_RX_BANK_FIRST_PATH,
      OK_RX_FIELD_PUT(OK_RX_BANK_FIRST_PATH_RATIO, rx.first_path_ratio_u8) |
          OK_RX_FIELD_PUT(OK_RX_BANK_FIRST_PATH_SPAN, rx.first_path_span),
      "FIRST_PATH");
  put(OK_RX_BANK_SMOOTH_COEF, rx.smooth_coef, "SMOOTH_COEF");
  put(OK_RX_BANK_AVG_WEIGHT,
      OK_RX_FIELD_PUT(OK_RX_BANK_AVG_WEIGHT_W, rx.avg_weight) |
          OK_RX_FIELD_PUT(OK_RX_BANK_AVG_WEIGHT_CHANGE, rx.sync_change_shift),
      "AVG_WEIGHT");
  put(OK_RX_BANK_LLR_SCALE, OK_RX_FIELD_PUT(OK_RX_BANK_LLR_SCALE_VALUE, rx.llr_scale), "LLR_SCALE");
  put(OK_RX_BANK_LOOP_GAIN, rx.loop_gain, "LOOP_GAIN");

  // correlator reference from the signs of the first 64 LTS samples
  std::vector<cd> lts = lts_time(layout);
  uint32_t words[OK_RX_BANK_LTS_REF_WORDS] = {0, 0, 0, 0};
  for (uint32_t k = 0; k < OK_RX_BANK_LTS_REF_ENTRIES; k++) {
    const cd &v = lts[k % lts.size()];
    uint32_t code = (v.real() < 0 ? OK_RX_LTS_REF_NEG_RE : 0) | (v.imag() < 0 ? OK_RX_LTS_REF_NEG_IM : 0);
    words[k / 16] |= code << OK_RX_BANK_LTS_REF_SHIFT(k);
  }
  for (uint32_t w = 0; w < OK_RX_BANK_LTS_REF_WORDS; w++) put(OK_RX_BANK_LTS_REF_WORD(16 * w), words[w], "LTS_REF");

  if (!mode.sync_chips.empty()) {
    uint32_t chips[OK_RX_BANK_SYNC_CHIPS_WORDS] = {};
    for (size_t k = 0; k < mode.sync_chips.size(); k++) {
      if (mode.sync_chips[k] < 0) chips[k / 32] |= 1u << OK_RX_BANK_SYNC_CHIPS_SHIFT(k);
    }
    for (uint32_t w = 0; w < OK_RX_BANK_SYNC_CHIPS_WORDS; w++) {
      put(OK_RX_BANK_SYNC_CHIPS_WORD(32 * w), chips[w], "SYNC_CHIPS");
    }
    put(OK_RX_BANK_SYNC_QUALITY, OK_RX_FIELD_PUT(OK_RX_BANK_SYNC_QUALITY_VALUE, rx.sync_quality), "SYNC_QUALITY");
    check(rx.sync_matrix.size() == OK_RX_BANK_SYNC_MATRIX_ENTRIES, "sync words programmed without their matrix");
    for (size_t i = 0; i < rx.sync_matrix.size() && i < OK_RX_BANK_SYNC_MATRIX_ENTRIES; i++) {
      put(OK_RX_BANK_SYNC_MATRIX + 4 * static_cast<uint32_t>(i), rx.sync_matrix[i], "SYNC_MATRIX");
    }
  }

  auto code = [](int part) { return part > 0 ? OK_RX_LTS_CODE_PLUS : part < 0 ? OK_RX_LTS_CODE_MINUS : OK_RX_LTS_CODE_ZERO; };
  for (int k = 0; k < n; k++) {
    uint32_t value = OK_RX_FIELD_PUT(OK_RX_LTS_VALUE_RE, code(layout.lts[k].re)) |
                     OK_RX_FIELD_PUT(OK_RX_LTS_VALUE_IM, code(layout.lts[k].im));
    put(OK_RX_BANK_LTS_VALUES_ENTRY(k), value, "LTS_VALUES");
  }
  for (size_t i = 0; i < layout.data_bins.size(); i++) {
    put(OK_RX_BANK_DATA_LIST_ENTRY(i), OK_RX_FIELD_PUT(OK_RX_DATA_LIST_BIN, layout.data_bins[i]), "DATA_LIST");
  }
  for (size_t i = 0; i < layout.pilot_bins.size(); i++) {
    put(OK_RX_BANK_PILOT_LIST_ENTRY(i),
        OK_RX_FIELD_PUT(OK_RX_PILOT_LIST_BIN, layout.pilot_bins[i]) |
            OK_RX_FIELD_PUT(OK_RX_PILOT_LIST_NEGATIVE, layout.pilot_negative[i] ? 1 : 0),
        "PILOT_LIST");
  }
}

bool Env::commit(int bank) {
  check(apb.write(OK_RX_COMMIT, OK_RX_FIELD_PUT(OK_RX_COMMIT_BANK, bank)), "COMMIT write refused");
  uint32_t status = 0;
  for (int i = 0; i < 200; i++) {
    status = apb.read(OK_RX_BANK_STATUS);
    if (!(status & OK_RX_BANK_STATUS_COMMIT_BUSY_MASK)) break;
  }
  uint32_t state = (status & OK_RX_BANK_STATUS_STATE_MASK(bank)) >> OK_RX_BANK_STATUS_STATE_SHIFT(bank);
  bool ok = state == OK_RX_BANK_STATE_COMMITTED || state == OK_RX_BANK_STATE_ACTIVE;
  if (!ok) {
    char text[128];
    std::snprintf(text, sizeof(text), "commit of bank %d refused, state %u, CFG_ERROR 0x%08x", bank, state,
                  apb.read(OK_RX_CFG_ERROR));
    check(false, text);
  }
  return ok;
}

bool Env::wait_bank_state(int bank, uint32_t state, uint64_t timeout) {
  uint64_t end = cycle + timeout;
  while (cycle < end) {
    uint32_t status = apb.read(OK_RX_BANK_STATUS);
    if (((status & OK_RX_BANK_STATUS_STATE_MASK(bank)) >> OK_RX_BANK_STATUS_STATE_SHIFT(bank)) == state) return true;
    run(16);
  }
  return false;
}

// the stream output stage finishes the waiting beat and a close-out beat on its own, so the
// model is not compared from the SOFT_RESET write until the write that clears it
void Env::model_soft_reset_begin() {
#ifdef TB_MODEL
  compare_symbols_with_model(true);
  model_paused = true;
  forget_rearms();
#endif
}

void Env::model_soft_reset_end() {
#ifdef TB_MODEL
  if (!model_paused) return;
  okm::Beat beat;
  while (model->pop_beat(beat)) scoreboard.model_dropped++;
  std::vector<std::complex<double>> symbol;
  while (model->pop_symbol(symbol)) {
  }
  symbol_beats_model_start = symbol_beats.size();
  model_paused = false;
  forget_rearms();
#endif
}

// every reset restarts the sample index at zero, so pulses and live beats from before it name other samples
void Env::forget_rearms() {
  rearms_used = rearms.size();
  rearm_released = false;
  plan_end_choices.clear();
  live_beats.clear();
  aborted_rearm = AbortedRearm();
}

void Env::model_burst_aborted(size_t rearms_from, size_t model_resumes) {
#ifdef TB_MODEL
  aborted_rearm.set = true;
  aborted_rearm.from = rearms_from;
  aborted_rearm.resumes = model_resumes;
  if (!model_held.empty()) release_model_input();
#else
  (void)rearms_from;
  (void)model_resumes;
#endif
}

// equalized symbols at the symbols interface against the model, 1.0 = 4096
void Env::compare_symbols_with_model(bool partial_tail) {
#ifdef TB_MODEL
  // equalized symbols carry no burst id, so they cannot be realigned after an abort
  if (!model || scoreboard.allow_model_resync) return;
  long mismatches = 0;
  size_t i = symbol_beats_model_start;
  while (i < symbol_beats.size()) {
    size_t end = i;
    while (end < symbol_beats.size() && symbol_beats[end].burst_id == symbol_beats[i].burst_id &&
           symbol_beats[end].symbol == symbol_beats[i].symbol) {
      end++;
    }
    std::vector<std::complex<double>> expected;
    if (!model->pop_symbol(expected)) {
      check(false, "reference model has no equalized symbol for burst " + std::to_string(symbol_beats[i].burst_id) +
                       " symbol " + std::to_string(symbol_beats[i].symbol));
      break;
    }
    bool tail = end == symbol_beats.size() && end - i < expected.size();
    if (expected.size() != end - i && !(partial_tail && tail)) {
      check(false, "equalized symbol length " + std::to_string(end - i) + ", model " + std::to_string(expected.size()));
    }
    for (size_t k = 0; k < expected.size() && i + k < end; k++) {
      const SymbolBeat &beat = symbol_beats[i + k];
      symbols_compared++;
      std::complex<double> got(beat.re / 4096.0, beat.im / 4096.0);
      model_symbol_beats.push_back({beat.burst_id, beat.symbol, static_cast<int>(std::lround(expected[k].real() * 4096.0)),
                                    static_cast<int>(std::lround(expected[k].imag() * 4096.0)), beat.last, beat.cycle});
      if (std::abs(got - expected[k]) > 1e-9 && ++mismatches <= 5) {
        char text[200];
        std::snprintf(text, sizeof(text), "equalized burst %d symbol %d entry %zu is (%d, %d), model (%.1f, %.1f)",
                      beat.burst_id, beat.symbol, k, beat.re, beat.im, expected[k].real() * 4096.0,
                      expected[k].imag() * 4096.0);
        check(false, text);
      }
    }
    i = end;
  }
  symbol_beats_model_start = symbol_beats.size();
#endif
}

// status registers against the model once the traffic has drained
void Env::compare_status_with_model() {
#ifdef TB_MODEL
  if (!model || scoreboard.allow_model_resync) return;
  compare_power_with_model("status");
  static const std::pair<uint32_t, const char *> registers[] = {
      {OK_RX_DETECT_COUNT, "DETECT_COUNT"}, {OK_RX_REJECT_COUNT, "REJECT_COUNT"}, {OK_RX_DONE_COUNT, "DONE_COUNT"},
      {OK_RX_ABORT_COUNT, "ABORT_COUNT"},   {OK_RX_COARSE_CFO, "COARSE_CFO"},     {OK_RX_FINE_CFO, "FINE_CFO"},
      {OK_RX_FIRST_PATH, "FIRST_PATH"},     {OK_RX_SNR, "SNR"},                   {OK_RX_NOISE_VAR, "NOISE_VAR"},
      {OK_RX_LAST_BURST, "LAST_BURST"},     {OK_RX_ABORT_INFO, "ABORT_INFO"},
  };
  for (const auto &reg : registers) {
    uint32_t got = apb.read(reg.first);
    uint32_t expected = model->apb_read(reg.first);
    char text[128];
    std::snprintf(text, sizeof(text), "%s reads 0x%08x, reference model 0x%08x", reg.second, got, expected);
    check(got == expected, text);
  }
#endif
}

// Input held for a re-arm whose index no pulse has named leaves the model behind the block, and a level
// that moves with every sample cannot be compared then.
bool Env::model_has_every_sample(const std::string &label) {
#ifdef TB_MODEL
  if (model_held.empty()) return true;
  std::string named = rearms.empty() ? "none" : std::to_string(rearms.back().index);
  check(false, label + ": the model's input is held from sample " + std::to_string(model->next_sample_index()) +
                   " for a re-arm at " + std::to_string(model_held_for) + ", the last acq.rearm named " + named +
                   ", so POWER0 and POWER1 cannot be compared");
  return false;
#else
  (void)label;
  return true;
#endif
}

// The model applies each write between two samples, but the detector restarts at the activation some
// cycles after the COMMIT write, so the input waits while the block is programmed.
void Env::program_held(int bank, const BurstMode &mode, const RxConfig &rx) {
  bool hold = source.hold;
  source.hold = true;
  program_globals(rx);
  program_bank(bank, mode, rx);
  commit(bank);
  check(wait_bank_state(bank, OK_RX_BANK_STATE_ACTIVE, 2000), "bank " + std::to_string(bank) + " never became ACTIVE");
  source.hold = hold;
}

// The level of a sample reaches POWER0 and POWER1 seven cycles after its strobe, and the model has it from the
// strobe on, so the input is paused for the reads.
void Env::compare_power_with_model(const std::string &label) {
#ifdef TB_MODEL
  if (!model || scoreboard.allow_model_resync || model_paused) return;
  bool hold = source.hold;
  source.hold = true;
  run(8);
  if (model_has_every_sample(label)) {
    static const std::pair<uint32_t, const char *> registers[] = {{OK_RX_POWER0, "POWER0"}, {OK_RX_POWER1, "POWER1"}};
    for (const auto &reg : registers) {
      uint32_t got = apb.read(reg.first);
      uint32_t expected = model->apb_read(reg.first);
      char text[160];
      std::snprintf(text, sizeof(text), "%s: %s reads 0x%08x, reference model 0x%08x", label.c_str(), reg.second, got,
                    expected);
      check(got == expected, text);
    }
  }
  source.hold = hold;
#else
  (void)label;
#endif
}

#ifdef TB_MODEL
// E + 16 for every correction the framer can have decided when sample E - 1 arrives (framer chapter, Timing
// plan). The decisions come in data symbol order, and a word's result is taken after the data job before it
// and before the decision at its slot.
static std::vector<uint32_t> resume_choices(const okm::PlanCorrections &corrections) {
  const auto &words = corrections.words;
  int symbols = static_cast<int>(corrections.decided.size());
  std::vector<uint32_t> choices;
  int decided = 0;
  for (int d = 0; d <= symbols; d++) {
    if (d > 0) decided += corrections.decided[d - 1];
    int shifts = 0;
    for (size_t k = 0; k <= words.size(); k++) {
      if (k > 0) shifts += words[k - 1].shift;
      bool taken = k == 0 || words[k - 1].after < d;
      bool pending = k == words.size() || words[k].slot >= d;
      uint32_t index = corrections.layout_end + 16 + static_cast<uint32_t>(decided + shifts);
      if (taken && pending && std::find(choices.begin(), choices.end(), index) == choices.end()) {
        choices.push_back(index);
      }
    }
  }
  uint32_t end = corrections.layout_end;
  std::sort(choices.begin(), choices.end(),
            [end](uint32_t a, uint32_t b) { return static_cast<int32_t>(a - end) < static_cast<int32_t>(b - end); });
  return choices;
}
#endif

void Env::model_sample(const int sample[4]) {
#ifdef TB_MODEL
  if (!model) return;
  bool follow = follow_rearm && !scoreboard.allow_model_resync && !model_paused;
  ModelInput input{false, 0, 0, {sample[0], sample[1], sample[2], sample[3]}};
  if (!model_held.empty()) {
    model_held.push_back(input);
    if (follow) {
      release_model_input();
    } else {
      flush_model_input();
    }
    return;
  }
  uint32_t index = 0;
  bool scheduled = model->rearm_scheduled(index);
  if (!scheduled) rearm_released = false;
  if (!follow || !scheduled || (rearm_released && index == released_index)) {
    model->sample(sample[0], sample[1], sample[2], sample[3]);
    return;
  }
  okm::PlanCorrections corrections;
  plan_end_choices.clear();
  if (model->plan_end_corrections(corrections)) plan_end_choices = resume_choices(corrections);
  uint32_t first = plan_end_choices.empty() ? index : plan_end_choices.front();
  if (static_cast<int32_t>(first - index) > 0) first = index;
  if (static_cast<int32_t>(model->next_sample_index() - (first - 1)) >= 0) {
    model_held_for = index;
    model_held.push_back(input);
    release_model_input();
    return;
  }
  model->sample(sample[0], sample[1], sample[2], sample[3]);
#else
  (void)sample;
#endif
}

void Env::model_write(uint32_t addr, uint32_t data) {
#ifdef TB_MODEL
  if (model_held.empty()) {
    model->apb_write(addr, data);
    return;
  }
  ModelInput input{true, addr, data, {0, 0, 0, 0}};
  model_held.push_back(input);
#else
  (void)addr;
  (void)data;
#endif
}

// every beat the model gives must have been carried by the stream
void Env::check_model_beats_carried() {
#ifdef TB_MODEL
  flush_model_input();
  okm::Beat beat;
  okm::Beat missing{};
  long left = 0;
  while (model->pop_beat(beat)) {
    if (left++ == 0) missing = beat;
  }
  if (left > 0) {
    char text[200];
    std::snprintf(text, sizeof(text),
                  "the stream never carried %ld beats of the model, the first is burst %u symbol %u with data %016llx "
                  "keep %02x last %d user %08x",
                  left, missing.user & 0xFF, (missing.user >> 8) & 0xFFFF,
                  static_cast<unsigned long long>(missing.data), missing.keep, missing.last, missing.user);
    check(false, text);
  }
#endif
}

void Env::flush_model_input() {
#ifdef TB_MODEL
  while (!model_held.empty()) {
    ModelInput input = model_held.front();
    model_held.pop_front();
    if (input.write) {
      model->apb_write(input.addr, input.data);
    } else {
      model->sample(input.sample[0], input.sample[1], input.sample[2], input.sample[3]);
    }
  }
#endif
}

// the wait of a re-arm that comes after the live beat of the sample before its index r ends at the pulse, the
// first sample decided is the first from r on whose decision, 33 cycles after its live beat, comes after the
// pulse, and a bank activated there is in force for the first live beat from two cycles after the pulse on
void Env::release_model_input() {
#ifdef TB_MODEL
  if (model_held.empty()) return;
  uint32_t index = model_held_for;
  size_t found = rearms_used;
  bool aborted = aborted_rearm.set && model->resume_indices().size() == aborted_rearm.resumes;
  aborted_rearm.set = aborted;
  if (aborted) {
    found = std::max(found, aborted_rearm.from);
  } else {
    while (found < rearms.size() && rearms[found].index != index) found++;
  }
  if (found == rearms.size() && !aborted && !take_plan_end_rearm(found, index)) return;
  if (found == rearms.size()) {
    if (model_held.size() > 65536) {
      check(false, "no acq.rearm with the model's resume index " + std::to_string(index) + " within 65,536 samples");
      flush_model_input();
    }
    return;
  }

  // an aborted burst's pulse names wr_index + 16 (framer chapter, End of a burst), which is back-end timing that
  // the model lacks, so its index is taken from the pulse like the time of a late one
  uint64_t pulse = rearms[found].cycle;
  uint32_t resume = rearms[found].index;
  bool late = false;
  for (const auto &beat : live_beats) {
    if (beat.first == resume - 1) late = beat.second <= pulse;
  }
  uint32_t decided = resume;
  uint32_t restart = resume;
  if (late) {
    if (live_beats.empty() || live_beats.back().second < pulse + 2) return;
    bool have_decided = false;
    bool have_restart = false;
    for (const auto &beat : live_beats) {
      bool from_index = static_cast<int32_t>(beat.first - resume) >= 0;
      if (!have_decided && from_index && beat.second + 33 > pulse) {
        decided = beat.first;
        have_decided = true;
      }
      if (!have_restart && beat.second >= pulse + 2) {
        restart = beat.first;
        have_restart = true;
      }
    }
  }

  // the model is still in the aborted burst up to its own index and decides nothing before it
  if (aborted) {
    if (static_cast<int32_t>(decided - index) < 0) decided = index;
    if (static_cast<int32_t>(restart - index) < 0) restart = index;
    std::printf("re-arm of the aborted burst at cycle %llu: resume index %u, the model's %u\n",
                static_cast<unsigned long long>(pulse), resume, index);
    aborted_rearm.set = false;
  }
  if (late || decided != index || restart != index) {
    late_rearms++;
    std::printf("late re-arm at cycle %llu: resume index %u, first decided %u, bank in force from %u\n",
                static_cast<unsigned long long>(pulse), index, decided, restart);
    model->late_rearm(index, decided, restart);
  }
  rearms_used = found + 1;
  rearm_released = true;
  released_index = index;
  flush_model_input();
#endif
}

// The next pulse is taken for the model's plan end when its index is one of the choices, and the model then
// resumes there. Any other index fails, and the model goes on with its own.
bool Env::take_plan_end_rearm(size_t &found, uint32_t &index) {
#ifdef TB_MODEL
  if (plan_end_choices.size() < 2 || rearms_used >= rearms.size()) return true;
  uint32_t named = rearms[rearms_used].index;
  bool allowed = std::find(plan_end_choices.begin(), plan_end_choices.end(), named) != plan_end_choices.end();
  bool reachable = static_cast<int32_t>(named - 1 - model->next_sample_index()) >= 0;
  if (!allowed || !reachable) {
    std::string choices;
    for (uint32_t choice : plan_end_choices) choices += " " + std::to_string(choice);
    std::string text = "acq.rearm at the plan end names " + std::to_string(named) + ", the model resumes at " +
                       std::to_string(index) + " and its corrections allow" + choices;
    if (allowed) text += ", but the model has passed sample " + std::to_string(named - 1);
    check(false, text);
    rearms_used++;
    rearm_released = true;
    released_index = index;
    plan_end_choices.clear();
    flush_model_input();
    return false;
  }
  std::printf("plan end re-arm at cycle %llu: resume index %u, the model's %u with every correction\n",
              static_cast<unsigned long long>(rearms[rearms_used].cycle), named, index);
  model->move_rearm(named);
  found = rearms_used;
  index = named;
  model_held_for = named;
  plan_end_choices.clear();
#else
  (void)found;
  (void)index;
#endif
  return true;
}

void Env::finish_checks() {
  flush_model_input();
  compare_symbols_with_model(false);
  check(sink.protocol_errors == 0, "stream protocol errors: " + std::to_string(sink.protocol_errors));
  check(sink.valid_in_reset == 0, "m_axis_tvalid high during rst_n: " + std::to_string(sink.valid_in_reset));
}

int Env::finish() {
  finish_checks();
  for (const auto &line : measures) std::printf("MEASURE %s\n", line.c_str());
#ifdef TB_MODEL
  std::printf("reference model: %ld beats compared, %ld differ, %ld model beats skipped, %zu equalized subcarriers compared\n",
              scoreboard.model_compared, scoreboard.model_mismatches, scoreboard.model_dropped, symbols_compared);
#endif
  long total = failures + scoreboard.errors;
  std::printf("cycles %llu, APB transfers %ld, accepted samples %zu\n", static_cast<unsigned long long>(cycle),
              apb.transfers, source.position());
  if (total == 0) {
    std::printf("PASS %s\n", test.c_str());
    return 0;
  }
  std::printf("FAIL %s: %ld errors\n", test.c_str(), total);
  return 1;
}

Rng &Env::misc_rng() { return misc_rng_; }

}  // namespace tb

extern "C" void tb_symbol_beat(int burst_id, int symbol_index, int re, int im, int last) {
  if (!tb::active_env) return;
  tb::active_env->symbol_beats.push_back(
      {burst_id, symbol_index, re, im, last != 0, tb::active_env->cycle});
}

extern "C" void tb_sync_event(int kind, int burst_id, int word) {
  if (!tb::active_env) return;
  tb::active_env->sync_events.push_back({kind, burst_id, word, tb::active_env->cycle});
}

extern "C" void tb_rearm(int resume_index) {
  if (!tb::active_env) return;
  uint32_t index = static_cast<uint32_t>(resume_index);
  const auto &beats = tb::active_env->live_beats;
  bool late = !beats.empty() && static_cast<int32_t>(beats.back().first - (index - 1)) >= 0;
  tb::active_env->rearms.push_back({index, tb::active_env->cycle, late});
  if (!tb::active_env->model_held.empty()) tb::active_env->release_model_input();
}

extern "C" void tb_live_beat(int sample_index) {
  if (!tb::active_env) return;
  auto &beats = tb::active_env->live_beats;
  beats.emplace_back(static_cast<uint32_t>(sample_index), tb::active_env->cycle);
  if (beats.size() > 8192) beats.pop_front();
  if (!tb::active_env->model_held.empty()) tb::active_env->release_model_input();
}

extern "C" void tb_data_window(int burst_id, int symbol_index, int start) {
  if (!tb::active_env) return;
  tb::active_env->data_windows.push_back({burst_id, symbol_index, static_cast<uint32_t>(start)});
}

extern "C" void tb_poison_applied(int port) {
  if (!tb::active_env) return;
  tb::active_env->poisoned_reads.push_back({port, tb::active_env->cycle});
}
