#include <algorithm>
#include <cmath>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <string>

#include "Vtb_regs_top.h"
#include "Vtb_regs_top___024root.h"
#include "regs_model.h"
#include "verilated.h"

using regs::ApbIn;
using regs::ApbOut;
using regs::Model;
using regs::StatusIn;

namespace {

constexpr uint64_t kWatchdogCycles = 6000000;
constexpr int kMaxWait = 8;
constexpr int kMaxErrors = 20;

class Rng {
 public:
  // the seed is mixed first, so that nearby seeds do not give shifted copies of one stream
  explicit Rng(uint64_t seed) : state_(seed) { state_ = next(); }
  uint64_t next() {
    uint64_t z = (state_ += 0x9E3779B97F4A7C15ull);
    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
    return z ^ (z >> 31);
  }
  uint32_t u32() { return static_cast<uint32_t>(next()); }
  int below(int limit) { return static_cast<int>(next() % static_cast<uint64_t>(limit)); }
  bool chance(double p) { return (next() >> 11) * (1.0 / 9007199254740992.0) < p; }

 private:
  uint64_t state_;
};

struct Burst {
  int bank;
  uint8_t id;
  uint64_t close_at;
};

struct PortCheck {
  uint64_t due;
  int port;
  uint64_t expected;
  int bank;
  uint32_t addr;
  uint64_t known = ~0ull;
};

// entries of the sync matrix in one word of its read port
constexpr int kSyncLanes = 4;

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng_(seed) {
    context_.randReset(2);
    dut_ = new Vtb_regs_top(&context_);
  }
  ~Bench() {
    dut_->final();
    delete dut_;
  }

  Model model;
  Rng rng_;
  uint64_t cycle = 0;
  int errors = 0;
  std::string test_name;

  // background datapath
  bool auto_datapath = false;
  double detect_rate = 0.0;
  int hold_min = 20;
  int hold_max = 60;
  int close_min = 1;
  int close_max = 100;
  double event_rate = 0.0;
  bool datapath_reads = false;
  std::function<void(StatusIn &)> hook;
  bool manual_busy = false;

  // traffic statistics
  uint64_t stat_activations = 0;
  uint64_t stat_refused_commits = 0;
  uint64_t stat_frees = 0;
  uint64_t stat_pslverr = 0;
  uint64_t stat_soft_reset_cycles = 0;
  uint64_t stat_open_close = 0;
  uint64_t stat_deciding_waits = 0;

  // last completed transfer
  uint32_t last_rdata = 0;
  bool last_error = false;
  int last_waits = 0;

  void fail(const char *fmt, ...) __attribute__((format(printf, 2, 3))) {
    char text[512];
    va_list args;
    va_start(args, fmt);
    vsnprintf(text, sizeof(text), fmt, args);
    va_end(args);
    printf("FAIL [%s] cycle %llu: %s\n", test_name.c_str(), static_cast<unsigned long long>(cycle),
           text);
    if (++errors >= kMaxErrors) finish();
  }

  void expect(bool condition, const char *what) {
    if (!condition) fail("%s", what);
  }

  void expect_eq(uint32_t got, uint32_t want, const char *what) {
    if (got != want) fail("%s: got 0x%08x, expected 0x%08x", what, got, want);
  }

  [[noreturn]] void finish() {
    if (errors == 0) {
      printf("PASS unit.regs after %llu cycles\n", static_cast<unsigned long long>(cycle));
      delete this;
      exit(0);
    }
    printf("FAIL unit.regs: %d errors\n", errors);
    delete this;
    exit(1);
  }

  void hard_reset(int cycles) {
    apb_ = ApbIn();
    reset_cycles(cycles, false);
  }

  // rst_n low for some cycles; with hold the APB pins in apb_ stay driven through the reset, and
  // otherwise the requester drives random pins, so the port is checked to complete nothing
  void reset_cycles(int cycles, bool hold) {
    inflight_.clear();
    port_checks_.clear();
    detector_busy_ = false;
    deciding_ = false;
    dut_->rst_n = 0;
    dut_->lts_rd_en = 0;
    dut_->list_rd_en = 0;
    dut_->sync_rd_en = 0;
    for (int i = 0; i < cycles; i++) {
      if (hold) {
        drive_apb();
      } else {
        drive_idle_noise();
        dut_->psel = rng_.below(2);
        dut_->penable = rng_.below(2);
      }
      clear_status_pins();
      dut_->clk = 0;
      dut_->eval();
      if (dut_->pready || dut_->pslverr) fail("APB response while rst_n is low");
      if (i > 0 && dut_->irq) fail("irq high in reset");
      clock_high();
      stat_reset_checks++;
    }
    model.reset();
    dut_->rst_n = 1;
    soft_reset_before_ = false;
  }

  // an APB transfer cut by a hard reset in its access phase; with hold the requester keeps the
  // access phase through the reset, and the port must take it as a new transfer afterwards
  int transfer_across_reset(bool write, uint32_t addr, uint32_t data, int reset_length, bool hold) {
    apb_.psel = true;
    apb_.penable = false;
    apb_.pwrite = write;
    apb_.paddr = addr;
    apb_.pwdata = data;
    apb_.pstrb = write ? 0xF : 0;
    cycle_once();
    apb_.penable = true;
    reset_cycles(reset_length, hold);
    int cycles = 0;
    if (hold) {
      for (;;) {
        access_done_ = false;
        cycle_once();
        cycles++;
        if (access_done_) break;
        if (cycles > kMaxWait) {
          fail("held transfer to 0x%05x never completed after reset", addr);
          break;
        }
      }
    }
    apb_.psel = false;
    apb_.penable = false;
    return cycles;
  }

  uint64_t stat_reset_checks = 0;

  // one clock cycle with the APB pins in apb_
  void cycle_once() {
    StatusIn status = background_status();
    if (hook) hook(status);
    drive_status(status);
    drive_reads();
    drive_apb();
    dut_->clk = 0;
    dut_->eval();
    check_outputs();
    int before[2] = {model.state[0], model.state[1]};
    model.step(apb_, status);
    for (int b = 0; b < 2; b++) {
      if (model.open[b] > regs::kOpenMax) fail("bank %d has %d bursts open", b, model.open[b]);
    }
    if (model.last_activate) stat_activations++;
    if (model.last_commit_done && model.state[model.commit_bank] == OK_RX_BANK_STATE_STAGED)
      stat_refused_commits++;
    for (int b = 0; b < 2; b++) {
      if (before[b] == OK_RX_BANK_STATE_DRAINING && model.state[b] == OK_RX_BANK_STATE_FREE)
        stat_frees++;
    }
    if (dut_->soft_reset) stat_soft_reset_cycles++;
    if (status.burst_open && status.burst_close) stat_open_close++;
    if (status.detector_deciding && (model.state[0] == OK_RX_BANK_STATE_COMMITTED ||
                                     model.state[1] == OK_RX_BANK_STATE_COMMITTED))
      stat_deciding_waits++;
    soft_reset_before_ = dut_->soft_reset;
    clock_high();
  }

  void idle(int cycles) {
    apb_.psel = false;
    apb_.penable = false;
    for (int i = 0; i < cycles; i++) cycle_once();
  }

  // one APB transfer, returns true on PSLVERR
  bool transfer(bool write, uint32_t addr, uint32_t data, uint8_t strobe) {
    apb_.psel = true;
    apb_.penable = false;
    apb_.pwrite = write;
    apb_.paddr = (addr & ~3u) | (rng_.u32() & 3u);
    apb_.pwdata = write ? data : rng_.u32();
    apb_.pstrb = write ? strobe : 0;
    cycle_once();
    apb_.penable = true;
    last_waits = 0;
    for (;;) {
      access_done_ = false;
      cycle_once();
      if (access_done_) break;
      if (++last_waits > kMaxWait) {
        fail("transfer to 0x%05x never completed", addr);
        break;
      }
    }
    apb_.psel = false;
    apb_.penable = false;
    return last_error;
  }

  bool write(uint32_t addr, uint32_t data, uint8_t strobe = 0xF) {
    return transfer(true, addr, data, strobe);
  }

  uint32_t read(uint32_t addr, bool *error = nullptr) {
    bool refused = transfer(false, addr, 0, 0);
    if (error) *error = refused;
    return last_rdata;
  }

  void write_ok(uint32_t addr, uint32_t data, uint8_t strobe = 0xF) {
    if (write(addr, data, strobe)) fail("write to 0x%05x refused", addr);
  }

  void write_refused(uint32_t addr, uint32_t data, uint8_t strobe = 0xF) {
    if (!write(addr, data, strobe)) fail("write to 0x%05x not refused", addr);
    expect_eq(last_rdata, 0, "prdata of a refused write");
  }

  uint32_t read_ok(uint32_t addr) {
    bool refused = false;
    uint32_t value = read(addr, &refused);
    if (refused) fail("read of 0x%05x refused", addr);
    return value;
  }

  void read_refused(uint32_t addr) {
    bool refused = false;
    uint32_t value = read(addr, &refused);
    if (!refused) fail("read of 0x%05x not refused", addr);
    expect_eq(value, 0, "prdata of a refused read");
  }

  void set_detector_busy(bool busy) { manual_busy = busy; }
  bool active_full() const { return dut_->active_full; }

  // load one running counter of the design, in the order of its counter enumeration
  void preload_counter(int index, uint32_t value) {
    dut_->rootp->tb_regs_top__DOT__u_regs__DOT__u_status__DOT__counter[index] = value;
  }

 private:
  VerilatedContext context_;
  Vtb_regs_top *dut_ = nullptr;
  ApbIn apb_;
  bool access_done_ = false;
  bool detector_busy_ = false;
  bool deciding_ = false;
  int deciding_bank_ = 0;
  uint64_t detector_release_ = 0;
  uint8_t burst_id_ = 0;
  bool soft_reset_before_ = false;
  std::deque<Burst> inflight_;
  std::deque<PortCheck> port_checks_;

  void clock() {
    dut_->clk = 0;
    dut_->eval();
    clock_high();
  }

  void clock_high() {
    dut_->clk = 1;
    dut_->eval();
    context_.timeInc(1);
    cycle++;
    if (cycle > kWatchdogCycles) {
      fail("watchdog");
      finish();
    }
  }

  void drive_idle_noise() {
    dut_->psel = 0;
    dut_->penable = 0;
    dut_->paddr = rng_.u32() & 0x1FFFF;
    dut_->pwrite = rng_.below(2);
    dut_->pwdata = rng_.u32();
    dut_->pstrb = rng_.below(16);
    dut_->pprot = rng_.below(8);
  }

  void clear_status_pins() { drive_status(StatusIn()); }

  void drive_apb() {
    if (!apb_.psel) {
      drive_idle_noise();
      return;
    }
    dut_->psel = 1;
    dut_->penable = apb_.penable;
    dut_->pwrite = apb_.pwrite;
    dut_->paddr = apb_.paddr;
    dut_->pwdata = apb_.pwdata;
    dut_->pstrb = apb_.pstrb;
    dut_->pprot = rng_.below(8);
  }

  void drive_status(const StatusIn &s) {
    dut_->input_error = s.input_error;
    dut_->clip = s.clip;
    dut_->power0 = s.power[0];
    dut_->power1 = s.power[1];
    dut_->gain_index = s.gain_index;
    dut_->gain_freeze = s.gain_freeze;
    dut_->burst_open = s.burst_open;
    dut_->burst_open_bank = s.burst_open_bank;
    dut_->burst_open_id = 0;
    dut_->detector_busy = s.detector_busy;
    dut_->detector_deciding = s.detector_deciding;
    dut_->coarse_valid = s.coarse_valid;
    dut_->coarse_freq = s.coarse_freq;
    dut_->fine_valid = s.fine_valid;
    dut_->fine_freq = s.fine_freq;
    dut_->timing_valid = s.timing_valid;
    dut_->first_path = s.first_path;
    dut_->peak_index = s.peak_index;
    dut_->peak_magnitude = s.peak_magnitude;
    dut_->slip = static_cast<uint8_t>(s.slip) & 3u;
    dut_->sync_valid = s.sync_valid;
    dut_->sync_found = s.sync_found;
    dut_->sync_shift = static_cast<uint8_t>(s.sync_shift);
    dut_->loop_valid = s.loop_valid;
    dut_->loop_freq = s.loop_freq;
    dut_->reject = 0;
    dut_->overrun = s.overrun;
    dut_->snr_valid = s.snr_valid;
    dut_->snr = s.snr;
    dut_->noise_var = s.noise_var;
    dut_->burst_close = s.burst_close;
    dut_->burst_close_bank = s.burst_close_bank;
    dut_->burst_close_id = s.burst_close_id;
    dut_->burst_close_kind = s.burst_close_kind;
    dut_->burst_close_symbols = s.burst_close_symbols;
  }

  // fake detector and packer: a burst opens on the active bank and closes once, in order
  StatusIn background_status() {
    StatusIn s;
    s.power[0] = static_cast<uint16_t>(rng_.u32());
    s.power[1] = static_cast<uint16_t>(rng_.u32());
    s.gain_index = static_cast<uint8_t>(rng_.u32() & 0x7f);
    s.gain_freeze = (rng_.u32() & 1) != 0;
    bool held = soft_reset_before_;
    if (held) {
      inflight_.clear();
      detector_busy_ = false;
      deciding_ = false;
    }
    if (!auto_datapath) {
      s.detector_busy = manual_busy;
      return s;
    }
    s.detector_busy = detector_busy_;
    if (!held) {
      // like the detector, decide in one cycle on the bank active then, and open in the next
      if (deciding_) {
        deciding_ = false;
        s.burst_open = true;
        s.burst_open_bank = deciding_bank_;
        s.detector_busy = rng_.below(2);
        detector_busy_ = true;
        detector_release_ = cycle + hold_min + rng_.below(hold_max - hold_min + 1);
        inflight_.push_back(
            {s.burst_open_bank, burst_id_++, cycle + close_min + rng_.below(close_max - close_min + 1)});
      } else if (!detector_busy_ && dut_->active_valid && !dut_->active_full &&
                 rng_.chance(detect_rate)) {
        s.detector_deciding = true;
        deciding_ = true;
        deciding_bank_ = dut_->active_bank;
      } else if (detector_busy_ && cycle >= detector_release_) {
        detector_busy_ = false;
      }
      if (!inflight_.empty() && inflight_.front().close_at <= cycle && !s.burst_open &&
          rng_.chance(0.5)) {
        pop_close(s);
      } else if (!inflight_.empty() && inflight_.front().close_at <= cycle && s.burst_open &&
                 inflight_.front().bank == s.burst_open_bank) {
        pop_close(s);
      }
      s.input_error = rng_.chance(event_rate);
      s.clip = rng_.chance(event_rate);
      if (rng_.chance(event_rate)) {
        s.coarse_valid = true;
        s.coarse_freq = rng_.u32();
      }
      if (rng_.chance(event_rate)) {
        s.fine_valid = true;
        s.fine_freq = rng_.u32();
      }
      if (rng_.chance(event_rate)) {
        s.timing_valid = true;
        s.first_path = rng_.u32();
        s.peak_index = rng_.u32();
        s.peak_magnitude = rng_.u32();
      }
      s.overrun = rng_.chance(event_rate);
      if (rng_.chance(event_rate)) s.slip = rng_.below(2) ? 1 : -1;
      if (rng_.chance(event_rate)) {
        s.sync_valid = true;
        s.sync_found = rng_.below(2);
        s.sync_shift = static_cast<int8_t>(rng_.u32());
      } else if (rng_.chance(0.01)) {
        // fields without their strobe must be ignored
        s.sync_found = true;
        s.sync_shift = static_cast<int8_t>(rng_.u32());
      }
      if (rng_.chance(event_rate)) {
        s.loop_valid = true;
        s.loop_freq = rng_.u32();
      }
      if (rng_.chance(event_rate)) {
        s.snr_valid = true;
        s.snr = static_cast<uint16_t>(rng_.u32());
        s.noise_var = static_cast<uint16_t>(rng_.u32());
      }
    }
    return s;
  }

  void pop_close(StatusIn &s) {
    Burst burst = inflight_.front();
    inflight_.pop_front();
    s.burst_close = true;
    s.burst_close_bank = burst.bank;
    s.burst_close_id = burst.id;
    s.burst_close_kind = rng_.below(3);
    s.burst_close_symbols = static_cast<uint16_t>(rng_.u32());
  }

  // random datapath reads of locked banks, checked two cycles later
  void drive_reads() {
    dut_->lts_rd_en = 0;
    dut_->list_rd_en = 0;
    dut_->sync_rd_en = 0;
    if (!datapath_reads || soft_reset_before_ || dut_->soft_reset) return;
    int locked[2];
    int count = 0;
    for (int b = 0; b < 2; b++) {
      int st = model.state[b];
      if (st == OK_RX_BANK_STATE_COMMITTED || st == OK_RX_BANK_STATE_ACTIVE ||
          st == OK_RX_BANK_STATE_DRAINING)
        locked[count++] = b;
    }
    if (count == 0) return;
    for (int port = 0; port < 3; port++) {
      if (!rng_.chance(0.7)) continue;
      int bank = locked[rng_.below(count)];
      PortCheck check{cycle + 2, port, 0, bank, 0};
      int32_t entry = -1;
      if (port == 0) {
        check.addr = rng_.below(OK_RX_BANK_LTS_VALUES_ENTRIES);
        dut_->lts_rd_en = 1;
        dut_->lts_rd_bank = bank;
        dut_->lts_rd_addr = check.addr;
        entry = model.table[bank][regs::kLts][check.addr];
      } else if (port == 1) {
        bool pilot = rng_.below(2);
        check.addr = rng_.below(pilot ? OK_RX_BANK_PILOT_LIST_ENTRIES : OK_RX_BANK_DATA_LIST_ENTRIES);
        dut_->list_rd_en = 1;
        dut_->list_rd_bank = bank;
        dut_->list_rd_pilot = pilot;
        dut_->list_rd_addr = check.addr;
        entry = model.table[bank][pilot ? regs::kPilot : regs::kData][check.addr];
        check.port = pilot ? 3 : 1;
      } else {
        check.addr = rng_.below(OK_RX_BANK_SYNC_MATRIX_ENTRIES / kSyncLanes);
        dut_->sync_rd_en = 1;
        dut_->sync_rd_bank = bank;
        dut_->sync_rd_addr = check.addr;
        check.known = 0;
        for (int l = 0; l < kSyncLanes; l++) {
          int32_t lane = model.table[bank][regs::kSync][kSyncLanes * check.addr + l];
          if (lane < 0) continue;
          check.expected |= static_cast<uint64_t>(lane) << (16 * l);
          check.known |= 0xFFFFull << (16 * l);
        }
        if (check.known != 0) port_checks_.push_back(check);
        continue;
      }
      if (entry >= 0) {
        check.expected = static_cast<uint32_t>(entry);
        port_checks_.push_back(check);
      }
    }
  }

 public:
  // direct read of one table entry through the datapath port, returns the value two cycles later
  void port_read_check(int port, int bank, uint32_t addr, uint64_t expected) {
    PortCheck check{cycle + 2, port, expected, bank, addr};
    port_checks_.push_back(check);
    forced_port_ = port;
    forced_bank_ = bank;
    forced_addr_ = addr;
  }
  int forced_port_ = -1;
  int forced_bank_ = 0;
  uint32_t forced_addr_ = 0;
  uint64_t port_checks_done = 0;

 private:
  void apply_forced_read() {
    if (forced_port_ < 0) return;
    if (forced_port_ == 0) {
      dut_->lts_rd_en = 1;
      dut_->lts_rd_bank = forced_bank_;
      dut_->lts_rd_addr = forced_addr_;
    } else if (forced_port_ == 1 || forced_port_ == 3) {
      dut_->list_rd_en = 1;
      dut_->list_rd_bank = forced_bank_;
      dut_->list_rd_pilot = forced_port_ == 3;
      dut_->list_rd_addr = forced_addr_;
    } else {
      dut_->sync_rd_en = 1;
      dut_->sync_rd_bank = forced_bank_;
      dut_->sync_rd_addr = forced_addr_;
    }
    forced_port_ = -1;
  }

  void check_outputs() {
    apply_forced_read();
    dut_->eval();

    // APB response
    if (apb_.psel && apb_.penable) {
      ApbOut want = model.apb_response(apb_);
      if (dut_->pready != want.pready) fail("pready %d, expected %d", dut_->pready, want.pready);
      if (want.pready) {
        access_done_ = true;
        last_error = dut_->pslverr;
        stat_pslverr += dut_->pslverr;
        last_rdata = dut_->prdata;
        if (dut_->pslverr != want.pslverr)
          fail("pslverr %d, expected %d at 0x%05x", dut_->pslverr, want.pslverr, apb_.paddr);
        if (want.check_data && dut_->prdata != want.prdata)
          fail("prdata 0x%08x, expected 0x%08x at 0x%05x", dut_->prdata, want.prdata, apb_.paddr);
      }
    }

    // configuration outputs
    if (dut_->irq != model.irq()) fail("irq %d, expected %d", dut_->irq, model.irq());
    if (dut_->active_valid != model.active_valid) fail("active_valid mismatch");
    if (model.active_valid && dut_->active_bank != model.active_bank) fail("active_bank mismatch");
    if (dut_->bank_activate != model.bank_activate) fail("bank_activate mismatch");
    if (dut_->active_full != model.active_full())
      fail("active_full %d, expected %d", dut_->active_full, model.active_full());
    if (dut_->soft_reset != static_cast<bool>(model.ctrl & OK_RX_CTRL_SOFT_RESET_MASK))
      fail("soft_reset mismatch");
    for (int b = 0; b < 2; b++) {
      for (int w = 0; w < regs::kBankWords; w++) {
        uint32_t offset = 4u * w;
        uint32_t want = Model::bank_reg_mapped(offset) ? model.read_bank_reg(b, offset) : 0;
        uint32_t got = dut_->mode_words[b * regs::kBankWords + w];
        if (got != want)
          fail("cfg.mode[%d] word 0x%03x is 0x%08x, expected 0x%08x", b, offset, got, want);
      }
    }
    const uint32_t globals[5] = {model.dc_cfg, model.agc_cfg, model.agc_target, model.agc_gain,
                                 model.clip_cfg};
    for (int i = 0; i < 5; i++) {
      if (dut_->global_words[i] != globals[i]) fail("cfg.global_cfg word %d mismatch", i);
    }

    // datapath read data
    while (!port_checks_.empty() && port_checks_.front().due <= cycle) {
      PortCheck check = port_checks_.front();
      port_checks_.pop_front();
      if (check.due != cycle) continue;
      uint64_t got = check.port == 0   ? dut_->lts_rd_data
                     : check.port == 2 ? dut_->sync_rd_data
                                       : dut_->list_rd_data;
      port_checks_done++;
      if ((got & check.known) != (check.expected & check.known))
        fail("read port %d bank %d word %u: 0x%llx, expected 0x%llx", check.port, check.bank,
             check.addr, static_cast<unsigned long long>(got & check.known),
             static_cast<unsigned long long>(check.expected & check.known));
    }
  }
};

// registers and fields

uint32_t bank_addr(int bank, uint32_t offset) { return OK_RX_BANK_BASE(bank) + offset; }

struct Config {
  uint32_t log2n = 6;
  uint32_t guard = 16;
  uint32_t repeat = 16;
  uint32_t nsym = 4;
  uint32_t ndata = 48;
  uint32_t npilot = 4;
  uint32_t lts_used = 52;
  uint32_t sync_len = 0;
  uint32_t sync_period = 0;
  uint32_t refresh = 0;
  uint32_t backoff = 0;
  uint32_t constellation = OK_RX_CONST_QAM16;
  uint32_t avg_weight = 0;
  uint32_t rise = 8;
  uint32_t fall = 8;
  uint32_t timeout = 600;
  uint32_t path_ratio = OK_RX_SYNC_MIN_PATH_RATIO;
  bool time_loop = false;
  uint32_t change_shift = 0;
};

void write_config(Bench &bench, int bank, const Config &c) {
  bench.write_ok(bank_addr(bank, OK_RX_BANK_MODE),
                 OK_RX_FIELD_PUT(OK_RX_BANK_MODE_LOG2N, c.log2n) |
                     OK_RX_FIELD_PUT(OK_RX_BANK_MODE_TWO_ANT, 1) |
                     OK_RX_FIELD_PUT(OK_RX_BANK_MODE_CONSTELLATION, c.constellation) |
                     OK_RX_FIELD_PUT(OK_RX_BANK_MODE_TIME_LOOP_EN, c.time_loop ? 1u : 0u));
  bench.write_ok(bank_addr(bank, OK_RX_BANK_GUARD), c.guard);
  bench.write_ok(bank_addr(bank, OK_RX_BANK_REPEAT), c.repeat);
  bench.write_ok(bank_addr(bank, OK_RX_BANK_NSYM), c.nsym);
  bench.write_ok(bank_addr(bank, OK_RX_BANK_NDATA), c.ndata);
  bench.write_ok(bank_addr(bank, OK_RX_BANK_NPILOT), c.npilot);
  bench.write_ok(bank_addr(bank, OK_RX_BANK_LTS_USED), c.lts_used);
  bench.write_ok(bank_addr(bank, OK_RX_BANK_SYNC),
                 OK_RX_FIELD_PUT(OK_RX_BANK_SYNC_L, c.sync_len) |
                     OK_RX_FIELD_PUT(OK_RX_BANK_SYNC_K, c.sync_period) |
                     OK_RX_FIELD_PUT(OK_RX_BANK_SYNC_R, c.refresh));
  bench.write_ok(bank_addr(bank, OK_RX_BANK_BACKOFF), c.backoff);
  bench.write_ok(bank_addr(bank, OK_RX_BANK_AVG_WEIGHT),
                 OK_RX_FIELD_PUT(OK_RX_BANK_AVG_WEIGHT_W, c.avg_weight) |
                     OK_RX_FIELD_PUT(OK_RX_BANK_AVG_WEIGHT_CHANGE, c.change_shift));
  bench.write_ok(bank_addr(bank, OK_RX_BANK_FIRST_PATH),
                 OK_RX_FIELD_PUT(OK_RX_BANK_FIRST_PATH_RATIO, c.path_ratio));
  bench.write_ok(bank_addr(bank, OK_RX_BANK_DET_DWELL),
                 OK_RX_FIELD_PUT(OK_RX_BANK_DET_DWELL_RISE, c.rise) |
                     OK_RX_FIELD_PUT(OK_RX_BANK_DET_DWELL_FALL, c.fall));
  bench.write_ok(bank_addr(bank, OK_RX_BANK_DET_TIMEOUT), c.timeout);
}

uint32_t bank_state(Bench &bench, int bank) {
  uint32_t status = bench.read_ok(OK_RX_BANK_STATUS);
  return (status & OK_RX_BANK_STATUS_STATE_MASK(bank)) >> OK_RX_BANK_STATUS_STATE_SHIFT(bank);
}

uint32_t open_count(Bench &bench, int bank) {
  uint32_t status = bench.read_ok(OK_RX_BANK_STATUS);
  return (status & OK_RX_BANK_STATUS_OPEN_MASK(bank)) >> OK_RX_BANK_STATUS_OPEN_SHIFT(bank);
}

// returns the cycles COMMIT_BUSY was seen set
int wait_commit(Bench &bench) {
  int polls = 0;
  while (bench.read_ok(OK_RX_BANK_STATUS) & OK_RX_BANK_STATUS_COMMIT_BUSY_MASK) {
    if (++polls > 64) {
      bench.fail("commit never finished");
      break;
    }
  }
  return polls;
}

void commit(Bench &bench, int bank) {
  bench.write_ok(OK_RX_COMMIT, static_cast<uint32_t>(bank));
  wait_commit(bench);
}

void expect_state(Bench &bench, int bank, uint32_t want, const char *what) {
  bench.expect_eq(bank_state(bench, bank), want, what);
}

// the nearest integer to 2^24 / d by floating point, an independent check of the model
uint32_t recip_reference(uint32_t d) {
  return static_cast<uint32_t>(std::floor(16777216.0 / d + 0.5));
}

// tests

void test_reset(Bench &bench) {
  bench.test_name = "reset";
  bench.hard_reset(5);
  // first cycle after reset: setup phase right away
  bench.expect_eq(bench.read_ok(OK_RX_ID), OK_RX_ID_RESET, "ID in the first cycle after reset");
  const uint32_t zero_regs[] = {OK_RX_CTRL,        OK_RX_COMMIT,       OK_RX_CFG_ERROR,
                                OK_RX_IRQ_STATUS,  OK_RX_IRQ_ENABLE,   OK_RX_DETECT_COUNT, OK_RX_REJECT_COUNT,
                                OK_RX_DONE_COUNT,  OK_RX_ABORT_COUNT,  OK_RX_INPUT_ERROR_COUNT,
                                OK_RX_CLIP_EVENTS, OK_RX_COARSE_CFO,   OK_RX_FINE_CFO,
                                OK_RX_FIRST_PATH,  OK_RX_SNR,          OK_RX_NOISE_VAR,
                                OK_RX_LAST_BURST,  OK_RX_ABORT_INFO,   OK_RX_IRQ_MASKED,
                                OK_RX_OVERRUN_COUNT, OK_RX_PEAK_INDEX, OK_RX_PEAK_MAGNITUDE,
                                OK_RX_LOOP_FREQ,   OK_RX_BURST_SLIPS,  OK_RX_BURST_SYNC,
                                OK_RX_SYNC_LAST,   OK_RX_SLIP_LATE_COUNT, OK_RX_SLIP_EARLY_COUNT,
                                OK_RX_SYNC_FOUND_COUNT, OK_RX_SYNC_MISSED_COUNT};
  for (uint32_t addr : zero_regs) bench.expect_eq(bench.read_ok(addr), 0, "reset value");
  const uint32_t front_end_regs[][2] = {{OK_RX_DC_CFG, OK_RX_DC_CFG_RESET},
                                        {OK_RX_AGC_CFG, OK_RX_AGC_CFG_RESET},
                                        {OK_RX_AGC_TARGET, OK_RX_AGC_TARGET_RESET},
                                        {OK_RX_AGC_GAIN, OK_RX_AGC_GAIN_RESET},
                                        {OK_RX_CLIP_CFG, OK_RX_CLIP_CFG_RESET}};
  for (const auto &reg : front_end_regs) bench.expect_eq(bench.read_ok(reg[0]), reg[1], "front-end reset value");
  bench.expect_eq(bench.read_ok(OK_RX_BANK_STATUS), OK_RX_BANK_STATUS_RESET, "BANK_STATUS reset");
  for (int b = 0; b < 2; b++) {
    for (uint32_t offset = 0; offset < 0xC0; offset += 4) {
      if (Model::bank_reg_mapped(offset))
        bench.expect_eq(bench.read_ok(bank_addr(b, offset)),
                        offset == OK_RX_BANK_AVG_WEIGHT ? OK_RX_BANK_AVG_WEIGHT_RESET : OK_RX_BANK_REG_RESET,
                        "bank register reset value");
    }
  }
}

void test_access_types(Bench &bench) {
  bench.test_name = "access";
  const uint32_t rw_regs[] = {OK_RX_IRQ_ENABLE, OK_RX_DC_CFG,   OK_RX_AGC_CFG,
                              OK_RX_AGC_TARGET, OK_RX_AGC_GAIN, OK_RX_CLIP_CFG};
  for (uint32_t addr : rw_regs) {
    bench.write_ok(addr, 0xFFFFFFFFu);
    bench.expect_eq(bench.read_ok(addr), Model::global_rw_mask(addr), "RW register all ones");
    bench.write_ok(addr, 0x5A5A5A5Au);
    bench.expect_eq(bench.read_ok(addr), 0x5A5A5A5Au & Model::global_rw_mask(addr),
                    "RW register pattern");
    bench.write_ok(addr, 0);
    bench.expect_eq(bench.read_ok(addr), 0, "RW register cleared");
  }
  bench.write_ok(OK_RX_CTRL, 0xFFFFFFFEu);
  bench.expect_eq(bench.read_ok(OK_RX_CTRL), 0, "CTRL reserved bits");

  // read-only and write-only registers ignore writes without error
  const uint32_t ro_regs[] = {OK_RX_ID,           OK_RX_BANK_STATUS,  OK_RX_CFG_ERROR,
                              OK_RX_DETECT_COUNT, OK_RX_REJECT_COUNT, OK_RX_DONE_COUNT,
                              OK_RX_ABORT_COUNT,  OK_RX_INPUT_ERROR_COUNT, OK_RX_CLIP_EVENTS,
                              OK_RX_COARSE_CFO,   OK_RX_FINE_CFO,     OK_RX_FIRST_PATH,
                              OK_RX_SNR,          OK_RX_NOISE_VAR,    OK_RX_LAST_BURST,
                              OK_RX_ABORT_INFO,   OK_RX_GAIN,         OK_RX_POWER0,
                              OK_RX_POWER1};
  for (uint32_t addr : ro_regs) {
    uint32_t before = bench.model.read_global(addr);
    bench.write_ok(addr, ~before);
    if (addr != OK_RX_POWER0 && addr != OK_RX_POWER1 && addr != OK_RX_GAIN)
      bench.expect_eq(bench.read_ok(addr), before, "RO register ignores writes");
  }
  bench.expect_eq(bench.read_ok(OK_RX_COMMIT), 0, "COMMIT reads zero");

  // bank registers, on bank 1 while it is FREE
  expect_state(bench, 1, OK_RX_BANK_STATE_FREE, "bank 1 free");
  bench.write_ok(bank_addr(1, OK_RX_BANK_REPEAT_RECIP), 0xFFFFFFFFu);
  bench.write_ok(bank_addr(1, OK_RX_BANK_LTS_USED_RECIP), 0xFFFFFFFFu);
  bench.expect_eq(bench.read_ok(bank_addr(1, OK_RX_BANK_REPEAT_RECIP)), 0, "REPEAT_RECIP is RO");
  expect_state(bench, 1, OK_RX_BANK_STATE_FREE, "RO write does not stage");
  for (uint32_t offset = 0; offset < 0xC0; offset += 4) {
    if (!Model::bank_reg_mapped(offset) || offset == OK_RX_BANK_REPEAT_RECIP ||
        offset == OK_RX_BANK_LTS_USED_RECIP)
      continue;
    bench.write_ok(bank_addr(1, offset), 0xFFFFFFFFu);
    bench.expect_eq(bench.read_ok(bank_addr(1, offset)), Model::bank_rw_mask(offset),
                    "bank RW all ones");
    bench.write_ok(bank_addr(1, offset), 0);
    bench.expect_eq(bench.read_ok(bank_addr(1, offset)), 0, "bank RW cleared");
  }
  expect_state(bench, 1, OK_RX_BANK_STATE_STAGED, "bank write stages");
  bench.expect_eq(Model::bank_rw_mask(OK_RX_BANK_SYNC_CHIPS + 28), 0x7FFFFFFFu,
                  "chip 255 reserved");

  // AVG_WEIGHT holds W in [2:0] and CHANGE in [7:4], bit 3 is reserved
  bench.expect_eq(Model::bank_rw_mask(OK_RX_BANK_AVG_WEIGHT), 0xF7u, "AVG_WEIGHT mask");
  for (uint32_t change = 0; change < 16; change++) {
    uint32_t value = (change << 4) | 0x8u | (change % 6);
    bench.write_ok(bank_addr(1, OK_RX_BANK_AVG_WEIGHT), value | 0xFFFFFF00u);
    bench.expect_eq(bench.read_ok(bank_addr(1, OK_RX_BANK_AVG_WEIGHT)), value & 0xF7u,
                    "AVG_WEIGHT CHANGE read back");
  }
  bench.write_ok(bank_addr(1, OK_RX_BANK_AVG_WEIGHT), 0);
}

void test_strobes(Bench &bench) {
  bench.test_name = "strobes";
  const uint32_t targets[] = {OK_RX_AGC_CFG, bank_addr(0, OK_RX_BANK_DET_MIN_POWER),
                              bank_addr(1, OK_RX_BANK_SMOOTH_COEF)};
  for (uint32_t addr : targets) {
    uint32_t mask = addr < OK_RX_BANK0_BASE ? Model::global_rw_mask(addr)
                                            : Model::bank_rw_mask(addr & 0x7FFF);
    for (uint8_t strobe = 0; strobe < 16; strobe++) {
      uint32_t first = 0x12345678u ^ (strobe * 0x01010101u);
      uint32_t second = ~first;
      bench.write_ok(addr, first, 0xF);
      bench.write_ok(addr, second, strobe);
      uint32_t want = first;
      for (int lane = 0; lane < 4; lane++) {
        if (strobe & (1u << lane)) {
          uint32_t lane_mask = 0xFFu << (8 * lane);
          want = (want & ~lane_mask) | (second & lane_mask);
        }
      }
      bench.expect_eq(bench.read_ok(addr), want & mask, "byte lanes");
    }
  }
  // W1C follows the lanes too
  bench.auto_datapath = false;
  bench.hook = [](StatusIn &s) { s.input_error = true; };
  bench.idle(1);
  bench.hook = nullptr;
  bench.expect(bench.read_ok(OK_RX_IRQ_STATUS) & OK_RX_IRQ_INPUT_ERROR, "input error flagged");
  bench.write_ok(OK_RX_IRQ_STATUS, OK_RX_IRQ_INPUT_ERROR, 0xE);
  bench.expect(bench.read_ok(OK_RX_IRQ_STATUS) & OK_RX_IRQ_INPUT_ERROR, "W1C lane 0 unstrobed");
  bench.write_ok(OK_RX_IRQ_STATUS, OK_RX_IRQ_INPUT_ERROR, 0x1);
  bench.expect_eq(bench.read_ok(OK_RX_IRQ_STATUS) & OK_RX_IRQ_INPUT_ERROR, 0, "W1C cleared");
}

void test_slverr(Bench &bench) {
  bench.test_name = "pslverr";
  const uint32_t unmapped[] = {0x00034, 0x0003C, 0x0005C, 0x000B0, 0x000FC,
                               0x00100, 0x07FFC, 0x08058, 0x0807C, 0x08090, 0x0809C,
                               0x080C0, 0x08100, 0x09FFC, 0x0E400, 0x0EFFC, 0x10058,
                               0x16400, 0x18000, 0x1C000, 0x1FFFC};
  for (uint32_t addr : unmapped) {
    bench.read_refused(addr);
    bench.write_refused(addr, 0xFFFFFFFFu);
  }
  // table strobes
  bench.expect(bench.model.writable(0), "bank 0 writable");
  for (uint8_t strobe = 0; strobe < 15; strobe++)
    bench.write_refused(bank_addr(0, OK_RX_BANK_DATA_LIST_ENTRY(5)), 0x123, strobe);
  bench.write_ok(bank_addr(0, OK_RX_BANK_DATA_LIST_ENTRY(5)), 0x123, 0xF);
  bench.expect_eq(bench.read_ok(bank_addr(0, OK_RX_BANK_DATA_LIST_ENTRY(5))), 0x123,
                  "table entry");
}

void test_commit_rules(Bench &bench) {
  bench.test_name = "commit_rules";
  bench.set_detector_busy(false);
  struct Case {
    const char *name;
    std::function<void(Config &)> change;
    uint32_t broken;
  };
  const Case cases[] = {
      {"log2n 12", [](Config &c) { c.log2n = 12; }, OK_RX_RULE_LOG2N},
      {"log2n 5",
       [](Config &c) {
         c.log2n = 5;
         c.guard = 8;
         c.ndata = 20;
         c.lts_used = 20;
       },
       OK_RX_RULE_LOG2N},
      {"guard", [](Config &c) { c.guard = 17; }, OK_RX_RULE_GUARD},
      {"repeat 15", [](Config &c) { c.repeat = 15; }, OK_RX_RULE_REPEAT},
      {"repeat 0", [](Config &c) { c.repeat = 0; }, OK_RX_RULE_REPEAT},
      {"repeat 513",
       [](Config &c) {
         c.log2n = 11;
         c.repeat = 513;
       },
       OK_RX_RULE_REPEAT},
      {"preamble fit", [](Config &c) { c.repeat = 48; }, OK_RX_RULE_PREAMBLE_FIT},
      {"backoff", [](Config &c) { c.backoff = 17; }, OK_RX_RULE_BACKOFF},
      {"sync 30",
       [](Config &c) {
         c.sync_len = 30;
         c.sync_period = 1;
         c.refresh = 1;
         c.backoff = 1;
       },
       OK_RX_RULE_SYNC_LEN},
      {"period 65", [](Config &c) { c.sync_period = 65; }, OK_RX_RULE_SYNC_PERIOD},
      {"period 0",
       [](Config &c) {
         c.sync_len = 31;
         c.sync_period = 0;
         c.refresh = 1;
         c.backoff = 1;
       },
       OK_RX_RULE_SYNC_PERIOD},
      {"refresh 0",
       [](Config &c) {
         c.sync_len = 255;
         c.sync_period = 64;
         c.refresh = 0;
         c.backoff = 1;
       },
       OK_RX_RULE_REFRESH},
      {"refresh 17",
       [](Config &c) {
         c.sync_len = 31;
         c.sync_period = 1;
         c.refresh = 17;
         c.backoff = 1;
       },
       OK_RX_RULE_REFRESH},
      {"ndata 0", [](Config &c) { c.ndata = 0; }, OK_RX_RULE_NDATA},
      {"ndata 65", [](Config &c) { c.ndata = 65; }, OK_RX_RULE_NDATA | OK_RX_RULE_NPILOT},
      {"npilot 257",
       [](Config &c) {
         c.log2n = 11;
         c.npilot = 257;
       },
       OK_RX_RULE_NPILOT},
      {"npilot sum", [](Config &c) { c.ndata = 61; }, OK_RX_RULE_NPILOT},
      {"constellation", [](Config &c) { c.constellation = 5; }, OK_RX_RULE_CONSTELLATION},
      {"nsym", [](Config &c) { c.nsym = 0; }, OK_RX_RULE_NSYM},
      {"weight", [](Config &c) { c.avg_weight = 6; }, OK_RX_RULE_AVG_WEIGHT},
      {"lts_used 0", [](Config &c) { c.lts_used = 0; }, OK_RX_RULE_LTS_USED},
      {"lts_used 65", [](Config &c) { c.lts_used = 65; }, OK_RX_RULE_LTS_USED},
      {"rise", [](Config &c) { c.rise = 0; }, OK_RX_RULE_DWELL},
      {"fall", [](Config &c) { c.fall = 0; }, OK_RX_RULE_DWELL},
      {"timeout", [](Config &c) { c.timeout = 0; }, OK_RX_RULE_DWELL},
      {"path ratio one below the minimum",
       [](Config &c) {
         c.sync_len = 31;
         c.sync_period = 1;
         c.refresh = 1;
         c.backoff = 1;
         c.path_ratio = OK_RX_SYNC_MIN_PATH_RATIO - 1;
       },
       OK_RX_RULE_SYNC_PATH_RATIO},
      {"path ratio 0 with time loop",
       [](Config &c) {
         c.sync_len = 255;
         c.sync_period = 64;
         c.refresh = 16;
         c.time_loop = true;
         c.path_ratio = 0;
       },
       OK_RX_RULE_SYNC_PATH_RATIO},
      {"path ratio one above the maximum",
       [](Config &c) {
         c.sync_len = 127;
         c.sync_period = 2;
         c.refresh = 1;
         c.backoff = 1;
         c.path_ratio = OK_RX_SYNC_MAX_PATH_RATIO + 1;
       },
       OK_RX_RULE_SYNC_PATH_RATIO},
      {"sync backoff 0",
       [](Config &c) {
         c.sync_len = 31;
         c.sync_period = 1;
         c.refresh = 1;
         c.path_ratio = OK_RX_SYNC_MAX_PATH_RATIO;
       },
       OK_RX_RULE_SYNC_BACKOFF},
      {"sync backoff 0 and ratio one below the minimum",
       [](Config &c) {
         c.sync_len = 127;
         c.sync_period = 4;
         c.refresh = 2;
         c.path_ratio = OK_RX_SYNC_MIN_PATH_RATIO - 1;
       },
       OK_RX_RULE_SYNC_PATH_RATIO | OK_RX_RULE_SYNC_BACKOFF},
      {"sync 30 with ratio and backoff",
       [](Config &c) {
         c.sync_len = 30;
         c.sync_period = 1;
         c.refresh = 1;
         c.path_ratio = 0;
       },
       OK_RX_RULE_SYNC_LEN | OK_RX_RULE_SYNC_PATH_RATIO | OK_RX_RULE_SYNC_BACKOFF},
  };
  int bank = 1;
  for (const Case &test : cases) {
    bench.test_name = std::string("commit_rules ") + test.name;
    if (!bench.model.writable(bank)) bank ^= 1;
    Config config;
    test.change(config);
    write_config(bench, bank, config);
    bench.write_ok(OK_RX_IRQ_STATUS, OK_RX_IRQ_ALL);
    uint32_t recip_before = bench.read_ok(bank_addr(bank, OK_RX_BANK_REPEAT_RECIP));
    bench.write_ok(OK_RX_COMMIT, static_cast<uint32_t>(bank));
    wait_commit(bench);
    bench.expect_eq(bench.read_ok(OK_RX_CFG_ERROR),
                    test.broken | (static_cast<uint32_t>(bank) << OK_RX_CFG_ERROR_BANK_SHIFT),
                    "CFG_ERROR");
    expect_state(bench, bank, OK_RX_BANK_STATE_STAGED, "refused bank stays STAGED");
    bench.expect(bench.read_ok(OK_RX_IRQ_STATUS) & OK_RX_IRQ_COMMIT_REFUSED, "COMMIT_REFUSED");
    bench.expect_eq(bench.read_ok(bank_addr(bank, OK_RX_BANK_REPEAT_RECIP)), recip_before,
                    "refused commit keeps REPEAT_RECIP");
  }

  // the sync-word rules on their boundaries, and with L = 0 where they do not apply
  const Case accepted[] = {
      {"path ratio at the minimum",
       [](Config &c) {
         c.sync_len = 31;
         c.sync_period = 1;
         c.refresh = 1;
         c.backoff = 1;
       },
       0},
      {"sync backoff 0 with time loop and the ratio at the maximum",
       [](Config &c) {
         c.sync_len = 255;
         c.sync_period = 1;
         c.refresh = 1;
         c.time_loop = true;
         c.path_ratio = OK_RX_SYNC_MAX_PATH_RATIO;
       },
       0},
      {"no sync words",
       [](Config &c) {
         c.path_ratio = 0;
         c.sync_period = 0;
       },
       0},
      {"no sync words with a period",
       [](Config &c) {
         c.path_ratio = OK_RX_SYNC_MIN_PATH_RATIO - 1;
         c.sync_period = 64;
         c.refresh = 16;
       },
       0},
  };
  for (const Case &test : accepted) {
    bench.test_name = std::string("commit_rules accepted ") + test.name;
    if (!bench.model.writable(bank)) bank ^= 1;
    uint32_t error_before = bench.read_ok(OK_RX_CFG_ERROR);
    Config config;
    test.change(config);
    write_config(bench, bank, config);
    bench.write_ok(OK_RX_IRQ_STATUS, OK_RX_IRQ_ALL);
    commit(bench, bank);
    bench.expect_eq(bench.read_ok(OK_RX_CFG_ERROR), error_before, "CFG_ERROR kept");
    expect_state(bench, bank, OK_RX_BANK_STATE_ACTIVE, "accepted bank active at once");
    bench.expect_eq(bench.read_ok(OK_RX_IRQ_STATUS), OK_RX_IRQ_COMMIT_APPLIED,
                    "COMMIT_APPLIED only");
  }

  // an accepted commit leaves CFG_ERROR as it was
  bench.test_name = "commit_rules accepted";
  if (!bench.model.writable(bank)) bank ^= 1;
  uint32_t error_before = bench.read_ok(OK_RX_CFG_ERROR);
  Config good;
  write_config(bench, bank, good);
  bench.write_ok(OK_RX_IRQ_STATUS, OK_RX_IRQ_ALL);
  commit(bench, bank);
  bench.expect_eq(bench.read_ok(OK_RX_CFG_ERROR), error_before, "CFG_ERROR kept");
  expect_state(bench, bank, OK_RX_BANK_STATE_ACTIVE, "accepted bank active at once");
  bench.expect_eq(bench.read_ok(OK_RX_IRQ_STATUS), OK_RX_IRQ_COMMIT_APPLIED, "COMMIT_APPLIED only");
  bench.expect_eq(bench.read_ok(bank_addr(bank, OK_RX_BANK_REPEAT_RECIP)), 1048576,
                  "REPEAT_RECIP of D = 16");
  bench.expect_eq(bench.read_ok(bank_addr(bank, OK_RX_BANK_LTS_USED_RECIP)), 322639,
                  "LTS_USED_RECIP of 52");
}

void test_commit_timing(Bench &bench) {
  bench.test_name = "commit_timing";
  // find a writable bank and time COMMIT_BUSY from the cycle model's view of the DUT
  int bank = bench.model.writable(0) ? 0 : 1;
  write_config(bench, bank, Config());
  bench.write_ok(OK_RX_COMMIT, static_cast<uint32_t>(bank));
  uint64_t start = bench.cycle;
  int busy_reads = 0;
  while (bench.read_ok(OK_RX_BANK_STATUS) & OK_RX_BANK_STATUS_COMMIT_BUSY_MASK) busy_reads++;
  uint64_t elapsed = bench.cycle - start;
  bench.expect(elapsed <= OK_RX_COMMIT_MAX_CYCLES + 4, "commit within 64 cycles");
  // a register read takes a setup cycle, its wait states and the completing cycle
  bench.expect(busy_reads >= regs::kCommitCycles / (2 + regs::kRegReadWait),
               "COMMIT_BUSY seen for about 28 cycles");
  expect_state(bench, bank, OK_RX_BANK_STATE_ACTIVE, "committed bank active");
}

void test_recip(Bench &bench) {
  bench.test_name = "recip";
  Config base;
  base.log2n = 11;
  base.ndata = 1000;
  base.npilot = 16;
  int bank = bench.model.writable(0) ? 0 : 1;
  write_config(bench, bank, base);
  commit(bench, bank);
  write_config(bench, bank ^ 1, base);
  int checked = 0;
  for (uint32_t step = 0; step < 2048; step++) {
    uint32_t d = 16 + step % 497;
    uint32_t used = step + 1;
    if (!bench.model.writable(bank)) bank ^= 1;
    bench.write_ok(bank_addr(bank, OK_RX_BANK_REPEAT), d);
    bench.write_ok(bank_addr(bank, OK_RX_BANK_LTS_USED), used);
    commit(bench, bank);
    uint32_t repeat_recip = bench.read_ok(bank_addr(bank, OK_RX_BANK_REPEAT_RECIP));
    uint32_t used_recip = bench.read_ok(bank_addr(bank, OK_RX_BANK_LTS_USED_RECIP));
    bench.expect_eq(repeat_recip, recip_reference(d), "REPEAT_RECIP");
    bench.expect_eq(used_recip, recip_reference(used), "LTS_USED_RECIP");
    bench.expect_eq(recip_reference(d), Model::recip(d), "reference models agree");
    checked++;
  }
  bench.expect(checked == 2048, "every step checked");
}

void test_bank_sequence(Bench &bench) {
  bench.test_name = "bank_sequence";
  bench.auto_datapath = false;
  bench.set_detector_busy(false);
  bench.hard_reset(3);

  // bank 0 active at once while the detector is idle
  write_config(bench, 0, Config());
  commit(bench, 0);
  expect_state(bench, 0, OK_RX_BANK_STATE_ACTIVE, "bank 0 active");

  // detection on bank 0, then bank 1 committed while the detector is busy
  bench.hook = [&bench](StatusIn &s) {
    s.burst_open = true;
    s.burst_open_bank = 0;
  };
  bench.idle(1);
  bench.hook = nullptr;
  bench.set_detector_busy(true);
  write_config(bench, 1, Config());
  commit(bench, 1);
  expect_state(bench, 1, OK_RX_BANK_STATE_COMMITTED, "bank 1 waits for the boundary");
  bench.expect_eq(open_count(bench, 0), 1, "one burst open on bank 0");
  bench.write_refused(bank_addr(1, OK_RX_BANK_GUARD), 3);
  bench.read_refused(bank_addr(1, OK_RX_BANK_LTS_VALUES_ENTRY(0)));

  // the detection is rejected: re-arm, then its end marker
  bench.write_ok(OK_RX_IRQ_STATUS, OK_RX_IRQ_ALL);
  bench.set_detector_busy(false);
  bench.idle(1);
  expect_state(bench, 1, OK_RX_BANK_STATE_ACTIVE, "bank 1 active at re-arm");
  expect_state(bench, 0, OK_RX_BANK_STATE_DRAINING, "bank 0 draining");
  bench.expect(bench.read_ok(OK_RX_IRQ_STATUS) & OK_RX_IRQ_COMMIT_APPLIED, "COMMIT_APPLIED");
  bench.write_refused(bank_addr(0, OK_RX_BANK_GUARD), 3);
  bench.hook = [](StatusIn &s) {
    s.burst_close = true;
    s.burst_close_bank = 0;
    s.burst_close_kind = OK_RX_END_KIND_REJECT;
    s.burst_close_id = 0;
  };
  bench.idle(1);
  bench.hook = nullptr;
  expect_state(bench, 0, OK_RX_BANK_STATE_FREE, "bank 0 free after the rejected burst");
  bench.expect_eq(bench.read_ok(OK_RX_REJECT_COUNT), 1, "REJECT_COUNT");
  bench.expect(bench.read_ok(OK_RX_IRQ_STATUS) & OK_RX_IRQ_BURST_REJECTED, "BURST_REJECTED");
  bench.expect_eq(bench.read_ok(OK_RX_LAST_BURST),
                  OK_RX_FIELD_PUT(OK_RX_LAST_BURST_END_KIND, OK_RX_END_KIND_REJECT),
                  "LAST_BURST of the rejection");
  bench.write_ok(bank_addr(0, OK_RX_BANK_GUARD), 12);
  expect_state(bench, 0, OK_RX_BANK_STATE_STAGED, "bank 0 staged again");
  bench.write_ok(bank_addr(0, OK_RX_BANK_GUARD), 16);

  // end marker before the re-arm: the replaced bank goes straight to FREE
  bench.test_name = "bank_sequence close first";
  bench.hook = [](StatusIn &s) {
    s.burst_open = true;
    s.burst_open_bank = 1;
  };
  bench.idle(1);
  bench.hook = nullptr;
  bench.set_detector_busy(true);
  commit(bench, 0);
  expect_state(bench, 0, OK_RX_BANK_STATE_COMMITTED, "bank 0 waits");
  bench.hook = [](StatusIn &s) {
    s.burst_close = true;
    s.burst_close_bank = 1;
    s.burst_close_kind = OK_RX_END_KIND_DONE;
  };
  bench.idle(1);
  bench.hook = nullptr;
  expect_state(bench, 1, OK_RX_BANK_STATE_ACTIVE, "bank 1 still active");
  bench.set_detector_busy(false);
  bench.idle(1);
  expect_state(bench, 0, OK_RX_BANK_STATE_ACTIVE, "bank 0 active");
  expect_state(bench, 1, OK_RX_BANK_STATE_FREE, "bank 1 free at once");

  // commit completing in the cycle of a detection waits for the next boundary
  bench.test_name = "bank_sequence commit meets detection";
  write_config(bench, 1, Config());
  bool injected = false;
  bench.hook = [&bench, &injected](StatusIn &s) {
    if (bench.model.commit_busy && bench.model.commit_cycle == regs::kCommitCycles) {
      s.burst_open = true;
      s.burst_open_bank = bench.model.active_bank;
      bench.manual_busy = true;
      injected = true;
    }
  };
  bench.write_ok(OK_RX_COMMIT, 1);
  bench.idle(40);
  bench.hook = nullptr;
  bench.expect(injected, "detection injected in the last commit cycle");
  bench.expect(bench.model.state[1] != OK_RX_BANK_STATE_FREE, "model consistent");
  bench.set_detector_busy(true);
  expect_state(bench, 1, OK_RX_BANK_STATE_COMMITTED, "bank 1 waits after the detection");
  bench.expect_eq(open_count(bench, 0), 1, "burst opened on bank 0");

  // end marker and detection on one bank in one cycle
  bench.test_name = "bank_sequence open and close";
  bench.hook = [](StatusIn &s) {
    s.burst_open = true;
    s.burst_open_bank = 0;
    s.burst_close = true;
    s.burst_close_bank = 0;
    s.burst_close_kind = OK_RX_END_KIND_DONE;
  };
  bench.idle(1);
  bench.hook = nullptr;
  bench.expect_eq(open_count(bench, 0), 1, "count unchanged");
  bench.hook = [](StatusIn &s) {
    s.burst_close = true;
    s.burst_close_bank = 0;
    s.burst_close_kind = OK_RX_END_KIND_ABORT;
    s.burst_close_id = 0x42;
    s.burst_close_symbols = 7;
  };
  bench.idle(1);
  bench.hook = nullptr;
  bench.expect_eq(bench.read_ok(OK_RX_ABORT_INFO),
                  OK_RX_FIELD_PUT(OK_RX_ABORT_INFO_BURST_ID, 0x42) |
                      OK_RX_FIELD_PUT(OK_RX_ABORT_INFO_SYMBOLS, 7),
                  "ABORT_INFO");
  bench.set_detector_busy(false);
  bench.idle(2);
  expect_state(bench, 1, OK_RX_BANK_STATE_ACTIVE, "bank 1 active");
  expect_state(bench, 0, OK_RX_BANK_STATE_FREE, "bank 0 free");
}

// the detector latches the active bank in its deciding cycle, one cycle ahead of burst_open
void test_deciding(Bench &bench) {
  bench.test_name = "deciding commit";
  bench.auto_datapath = false;
  bench.set_detector_busy(false);
  bench.hard_reset(2);
  write_config(bench, 0, Config());
  commit(bench, 0);
  expect_state(bench, 0, OK_RX_BANK_STATE_ACTIVE, "bank 0 active");
  Config other;
  other.repeat = 32;
  write_config(bench, 1, other);

  // commit of bank 1 completes in the deciding cycle
  int step = 0;
  bool commit_state_ok = false;
  bench.hook = [&bench, &step, &commit_state_ok](StatusIn &s) {
    if (step == 0 && bench.model.commit_busy && bench.model.commit_cycle == regs::kCommitCycles) {
      s.detector_deciding = true;
      step = 1;
    } else if (step == 1) {
      commit_state_ok = bench.model.state[1] == OK_RX_BANK_STATE_COMMITTED &&
                        bench.model.active_bank == 0;
      s.burst_open = true;
      s.burst_open_bank = 0;
      s.detector_busy = true;
      bench.manual_busy = true;
      step = 2;
    }
  };
  bench.write_ok(OK_RX_COMMIT, 1);
  bench.idle(40);
  bench.hook = nullptr;
  bench.expect(step == 2, "commit met the deciding cycle");
  bench.expect(commit_state_ok, "bank 1 still COMMITTED when the burst opens on bank 0");
  expect_state(bench, 0, OK_RX_BANK_STATE_ACTIVE, "bank 0 stays active through the burst");
  expect_state(bench, 1, OK_RX_BANK_STATE_COMMITTED, "bank 1 waits for the re-arm");
  bench.expect_eq(open_count(bench, 0), 1, "burst open on bank 0");

  // re-arm, then the end marker frees bank 0
  bench.set_detector_busy(false);
  bench.idle(1);
  expect_state(bench, 1, OK_RX_BANK_STATE_ACTIVE, "bank 1 active after the re-arm");
  expect_state(bench, 0, OK_RX_BANK_STATE_DRAINING, "bank 0 draining");
  bench.hook = [](StatusIn &s) {
    s.burst_close = true;
    s.burst_close_bank = 0;
    s.burst_close_kind = OK_RX_END_KIND_DONE;
  };
  bench.idle(1);
  bench.hook = nullptr;
  expect_state(bench, 0, OK_RX_BANK_STATE_FREE, "bank 0 free");

  // bank 0 committed during a burst on bank 1, and the next plateau is decided in the first
  // cycle after the re-arm
  bench.test_name = "deciding at re-arm";
  step = 0;
  bench.hook = [&step](StatusIn &s) {
    if (step == 0) {
      s.detector_deciding = true;
    } else if (step == 1) {
      s.burst_open = true;
      s.burst_open_bank = 1;
      s.detector_busy = true;
    }
    step++;
  };
  bench.idle(2);
  bench.hook = nullptr;
  bench.set_detector_busy(true);
  write_config(bench, 0, Config());
  commit(bench, 0);
  expect_state(bench, 0, OK_RX_BANK_STATE_COMMITTED, "bank 0 waits");
  bench.set_detector_busy(false);
  step = 0;
  bool rearm_state_ok = false;
  bench.hook = [&bench, &step, &rearm_state_ok](StatusIn &s) {
    if (step == 0) {
      s.detector_deciding = true;
    } else if (step == 1) {
      rearm_state_ok = bench.model.state[0] == OK_RX_BANK_STATE_COMMITTED &&
                       bench.model.active_bank == 1;
      s.burst_open = true;
      s.burst_open_bank = 1;
      s.detector_busy = true;
      bench.manual_busy = true;
    }
    step++;
  };
  bench.idle(2);
  bench.hook = nullptr;
  bench.expect(rearm_state_ok, "no activation in the deciding cycle after the re-arm");
  expect_state(bench, 1, OK_RX_BANK_STATE_ACTIVE, "bank 1 stays active");
  expect_state(bench, 0, OK_RX_BANK_STATE_COMMITTED, "bank 0 waits for the next re-arm");
  bench.expect_eq(open_count(bench, 1), 2, "both bursts open on bank 1");
  bench.set_detector_busy(false);
  bench.idle(1);
  expect_state(bench, 0, OK_RX_BANK_STATE_ACTIVE, "bank 0 active at the next re-arm");
  expect_state(bench, 1, OK_RX_BANK_STATE_DRAINING, "bank 1 draining");
  for (int burst = 0; burst < 2; burst++) {
    bench.hook = [](StatusIn &s) {
      s.burst_close = true;
      s.burst_close_bank = 1;
      s.burst_close_kind = OK_RX_END_KIND_DONE;
    };
    bench.idle(1);
  }
  bench.hook = nullptr;
  expect_state(bench, 1, OK_RX_BANK_STATE_FREE, "bank 1 free");
}

// a detection as the detector makes it: a deciding cycle unless the ACTIVE bank is full, then the
// open on that bank
bool offer_detection(Bench &bench) {
  if (bench.active_full()) {
    bench.idle(1);
    return false;
  }
  int bank = bench.model.active_bank;
  bench.hook = [](StatusIn &s) { s.detector_deciding = true; };
  bench.idle(1);
  bench.hook = [bank](StatusIn &s) {
    s.burst_open = true;
    s.burst_open_bank = bank;
  };
  bench.idle(1);
  bench.hook = nullptr;
  return true;
}

void close_one(Bench &bench, int bank) {
  bench.hook = [bank](StatusIn &s) {
    s.burst_close = true;
    s.burst_close_bank = bank;
    s.burst_close_kind = OK_RX_END_KIND_REJECT;
  };
  bench.idle(1);
  bench.hook = nullptr;
}

// more detections offered on one bank than BANKx_OPEN can count, with no end marker
void test_open_bound(Bench &bench) {
  bench.test_name = "open bound";
  bench.auto_datapath = false;
  bench.set_detector_busy(false);
  bench.hard_reset(3);
  write_config(bench, 0, Config());
  commit(bench, 0);

  uint32_t opened = 0;
  for (int offer = 0; offer < 24; offer++) {
    if (offer_detection(bench)) opened++;
    uint32_t want = std::min<uint32_t>(offer + 1, regs::kOpenMax);
    bench.expect_eq(opened, want, "detections taken");
    bench.expect_eq(open_count(bench, 0), want, "BANK0_OPEN");
  }
  bench.expect_eq(bench.read_ok(OK_RX_DETECT_COUNT), regs::kOpenMax, "DETECT_COUNT");
  expect_state(bench, 0, OK_RX_BANK_STATE_ACTIVE, "bank 0 active at the bound");

  // the other bank takes over, and bank 0 drains with every burst still open
  bench.test_name = "open bound commit";
  write_config(bench, 1, Config());
  commit(bench, 1);
  expect_state(bench, 1, OK_RX_BANK_STATE_ACTIVE, "bank 1 active");
  expect_state(bench, 0, OK_RX_BANK_STATE_DRAINING, "bank 0 draining at the bound");
  bench.write_refused(bank_addr(0, OK_RX_BANK_LLR_SCALE), 0x1234);
  for (int offer = 0; offer < 3; offer++) {
    bench.expect(offer_detection(bench), "detection on bank 1 taken");
  }
  bench.expect_eq(open_count(bench, 1), 3, "BANK1_OPEN");

  bench.test_name = "open bound drain";
  for (uint32_t left = regs::kOpenMax; left > 0; left--) {
    expect_state(bench, 0, OK_RX_BANK_STATE_DRAINING, "bank 0 draining");
    bench.write_refused(bank_addr(0, OK_RX_BANK_LLR_SCALE), 0x1234);
    close_one(bench, 0);
    bench.expect_eq(open_count(bench, 0), left - 1, "BANK0_OPEN while draining");
  }
  expect_state(bench, 0, OK_RX_BANK_STATE_FREE, "bank 0 free after its last end marker");
  bench.write_ok(bank_addr(0, OK_RX_BANK_LLR_SCALE), 0x1234);
  for (int close = 0; close < 3; close++) close_one(bench, 1);
  bench.expect_eq(open_count(bench, 1), 0, "BANK1_OPEN after its end markers");
}

void test_write_after_commit(Bench &bench) {
  bench.test_name = "write_after_commit";
  bench.auto_datapath = false;
  bench.set_detector_busy(false);
  int bank = bench.model.writable(0) ? 0 : 1;
  Config config;
  config.repeat = 32;
  config.guard = 8;
  write_config(bench, bank, config);
  bench.write_ok(OK_RX_COMMIT, static_cast<uint32_t>(bank));
  // while the commit runs
  bench.write_refused(bank_addr(bank, OK_RX_BANK_REPEAT), 16);
  bench.write_refused(bank_addr(bank, OK_RX_BANK_SYNC_MATRIX_ENTRY(0, 0)), 0x3C00);
  bench.read_refused(bank_addr(bank, OK_RX_BANK_PILOT_LIST_ENTRY(0)));
  bench.write_refused(OK_RX_COMMIT, static_cast<uint32_t>(bank ^ 1));
  bench.write_refused(OK_RX_COMMIT, static_cast<uint32_t>(bank));
  bench.expect(bench.read_ok(OK_RX_BANK_STATUS) & OK_RX_BANK_STATUS_COMMIT_BUSY_MASK,
               "still busy");
  bench.expect_eq(bench.read_ok(OK_RX_BANK_STATUS) & OK_RX_BANK_STATUS_FREE_MASK(bank), 0,
                  "FREE bit clear while committing");
  wait_commit(bench);
  // locked afterwards
  bench.write_refused(bank_addr(bank, OK_RX_BANK_REPEAT), 16);
  bench.write_refused(bank_addr(bank, OK_RX_BANK_REPEAT_RECIP), 16);
  bench.write_refused(bank_addr(bank, OK_RX_BANK_LTS_VALUES_ENTRY(3)), 1);
  bench.write_refused(OK_RX_COMMIT, static_cast<uint32_t>(bank));
  bench.expect_eq(bench.read_ok(bank_addr(bank, OK_RX_BANK_REPEAT)), 32, "REPEAT unchanged");
  bench.expect_eq(bench.read_ok(bank_addr(bank, OK_RX_BANK_REPEAT_RECIP)), 524288,
                  "REPEAT_RECIP of 32");
}

void test_soft_reset(Bench &bench) {
  bench.test_name = "soft_reset";
  bench.auto_datapath = false;
  bench.set_detector_busy(false);
  bench.hard_reset(2);
  write_config(bench, 0, Config());
  commit(bench, 0);
  // burst on bank 0, switch to bank 1, burst on bank 1
  bench.hook = [](StatusIn &s) {
    s.burst_open = true;
    s.burst_open_bank = 0;
  };
  bench.idle(1);
  bench.set_detector_busy(true);
  bench.hook = nullptr;
  write_config(bench, 1, Config());
  bench.write_ok(bank_addr(1, OK_RX_BANK_LTS_VALUES_ENTRY(9)), 0x5);
  commit(bench, 1);
  bench.set_detector_busy(false);
  bench.idle(1);
  bench.hook = [](StatusIn &s) {
    s.burst_open = true;
    s.burst_open_bank = 1;
    s.input_error = true;
  };
  bench.idle(1);
  bench.hook = nullptr;
  bench.set_detector_busy(true);
  expect_state(bench, 0, OK_RX_BANK_STATE_DRAINING, "bank 0 draining");
  bench.expect_eq(open_count(bench, 1), 1, "burst open on bank 1");
  uint32_t detections = bench.read_ok(OK_RX_DETECT_COUNT);
  uint32_t irq_before = bench.read_ok(OK_RX_IRQ_STATUS);

  bench.write_ok(OK_RX_CTRL, OK_RX_CTRL_SOFT_RESET_MASK);
  bench.set_detector_busy(false);
  bench.idle(2);
  expect_state(bench, 0, OK_RX_BANK_STATE_FREE, "bank 0 freed");
  expect_state(bench, 1, OK_RX_BANK_STATE_ACTIVE, "bank 1 stays active");
  bench.expect_eq(open_count(bench, 0) + open_count(bench, 1), 0, "counts cleared");
  bench.expect_eq(bench.read_ok(OK_RX_DETECT_COUNT), detections, "counters kept");
  bench.expect_eq(bench.read_ok(OK_RX_IRQ_STATUS), irq_before, "IRQ_STATUS kept");
  bench.expect_eq(bench.read_ok(bank_addr(1, OK_RX_BANK_REPEAT)), 16, "registers kept");

  // staging during the soft reset leaves the bank FREE, a commit is carried out
  bench.write_ok(bank_addr(0, OK_RX_BANK_NSYM), 9);
  expect_state(bench, 0, OK_RX_BANK_STATE_FREE, "bank 0 free during soft reset");
  commit(bench, 0);
  expect_state(bench, 0, OK_RX_BANK_STATE_ACTIVE, "commit during soft reset activates");
  expect_state(bench, 1, OK_RX_BANK_STATE_FREE, "bank 1 free");

  // first cycle after the soft reset ends: back-to-back transfer
  bench.write_ok(OK_RX_CTRL, 0);
  bench.write_ok(bank_addr(1, OK_RX_BANK_NSYM), 3);
  expect_state(bench, 1, OK_RX_BANK_STATE_STAGED, "staging again after soft reset");
  bench.expect_eq(bench.read_ok(bank_addr(1, OK_RX_BANK_LTS_VALUES_ENTRY(9))), 0x5,
                  "table kept through soft reset");
  commit(bench, 1);
  expect_state(bench, 1, OK_RX_BANK_STATE_ACTIVE, "bank 1 active again");
}

void test_tables(Bench &bench) {
  bench.test_name = "tables";
  bench.auto_datapath = false;
  bench.set_detector_busy(false);
  bench.hard_reset(2);
  struct Region {
    uint32_t base;
    uint32_t entries;
    uint32_t mask;
    int port;
  };
  const Region regions[] = {
      {OK_RX_BANK_LTS_VALUES, OK_RX_BANK_LTS_VALUES_ENTRIES, 0xF, 0},
      {OK_RX_BANK_DATA_LIST, OK_RX_BANK_DATA_LIST_ENTRIES, OK_RX_DATA_LIST_BIN_MASK, 1},
      {OK_RX_BANK_PILOT_LIST, OK_RX_BANK_PILOT_LIST_ENTRIES,
       OK_RX_PILOT_LIST_BIN_MASK | OK_RX_PILOT_LIST_NEGATIVE_MASK, 3},
      {OK_RX_BANK_SYNC_MATRIX, OK_RX_BANK_SYNC_MATRIX_ENTRIES, OK_RX_SYNC_MATRIX_VALUE_MASK, 2},
  };
  auto value_of = [](int bank, int region, uint32_t i) {
    uint32_t x = (i + 1) * 2654435761u ^ (bank * 0x9E37u) ^ (region * 0x51u);
    return x ^ (x >> 13);
  };
  for (int b = 0; b < 2; b++) {
    for (int r = 0; r < 4; r++) {
      for (uint32_t i = 0; i < regions[r].entries; i++)
        bench.write_ok(bank_addr(b, regions[r].base + 4 * i), value_of(b, r, i));
    }
  }
  for (int b = 0; b < 2; b++) {
    for (int r = 0; r < 4; r++) {
      for (uint32_t i = 0; i < regions[r].entries; i += 7) {
        bench.expect_eq(bench.read_ok(bank_addr(b, regions[r].base + 4 * i)),
                        value_of(b, r, i) & regions[r].mask, "table read-back");
        bench.expect_eq(bench.last_waits, regs::kTableReadWait, "table read wait states");
      }
    }
  }
  // lock both banks: bank 0 active, bank 1 committed behind a busy detector
  write_config(bench, 0, Config());
  commit(bench, 0);
  bench.set_detector_busy(true);
  write_config(bench, 1, Config());
  commit(bench, 1);
  expect_state(bench, 1, OK_RX_BANK_STATE_COMMITTED, "bank 1 committed");
  // every entry of both banks through the ports, one read per cycle, banks interleaved
  uint64_t before = bench.port_checks_done;
  for (int r = 0; r < 4; r++) {
    uint32_t lanes = regions[r].port == 2 ? kSyncLanes : 1;
    for (uint32_t i = 0; i < regions[r].entries; i += lanes) {
      for (int b = 0; b < 2; b++) {
        uint64_t word = 0;
        for (uint32_t l = 0; l < lanes; l++)
          word |= static_cast<uint64_t>(value_of(b, r, i + l) & regions[r].mask) << (16 * l);
        bench.port_read_check(regions[r].port, b, i / lanes, word);
        bench.idle(1);
      }
    }
  }
  bench.idle(3);
  bench.expect(bench.port_checks_done - before == 2 * (2048 + 2048 + 256 + 1024 / kSyncLanes),
               "every port read checked");
  bench.set_detector_busy(false);
  bench.idle(1);
}

void test_interrupts(Bench &bench) {
  bench.test_name = "interrupts";
  bench.auto_datapath = false;
  bench.set_detector_busy(false);
  bench.write_ok(OK_RX_IRQ_STATUS, OK_RX_IRQ_ALL);
  bench.write_ok(OK_RX_IRQ_ENABLE, 0);
  struct Event {
    uint32_t bit;
    std::function<void(StatusIn &)> raise;
  };
  int active = bench.model.active_bank;
  const Event events[] = {
      {OK_RX_IRQ_BURST_DONE,
       [active](StatusIn &s) {
         s.burst_open = true;
         s.burst_open_bank = active;
         s.burst_close = true;
         s.burst_close_bank = active;
         s.burst_close_kind = OK_RX_END_KIND_DONE;
       }},
      {OK_RX_IRQ_BURST_ABORTED,
       [active](StatusIn &s) {
         s.burst_open = true;
         s.burst_open_bank = active;
         s.burst_close = true;
         s.burst_close_bank = active;
         s.burst_close_kind = OK_RX_END_KIND_ABORT;
       }},
      {OK_RX_IRQ_BURST_REJECTED,
       [active](StatusIn &s) {
         s.burst_open = true;
         s.burst_open_bank = active;
         s.burst_close = true;
         s.burst_close_bank = active;
         s.burst_close_kind = OK_RX_END_KIND_REJECT;
       }},
      {OK_RX_IRQ_INPUT_ERROR, [](StatusIn &s) { s.input_error = true; }},
      {OK_RX_IRQ_SYNC_MISSED,
       [](StatusIn &s) {
         s.sync_valid = true;
         s.sync_found = false;
       }},
      {OK_RX_IRQ_OVERRUN, [](StatusIn &s) { s.overrun = true; }},
  };
  for (const Event &event : events) {
    bench.hook = event.raise;
    bench.idle(1);
    bench.hook = nullptr;
    bench.expect_eq(bench.read_ok(OK_RX_IRQ_STATUS), event.bit, "event sets its bit only");
    bench.expect(!bench.model.irq(), "irq low while disabled");
    bench.expect_eq(bench.read_ok(OK_RX_IRQ_MASKED), 0, "masked status while disabled");
    bench.write_ok(OK_RX_IRQ_ENABLE, event.bit);
    bench.expect(bench.model.irq(), "irq high when enabled");
    bench.expect_eq(bench.read_ok(OK_RX_IRQ_MASKED), event.bit, "masked status when enabled");
    bench.write_ok(OK_RX_IRQ_ENABLE, OK_RX_IRQ_ALL & ~event.bit);
    bench.expect(!bench.model.irq(), "irq follows the enable");
    bench.write_ok(OK_RX_IRQ_STATUS, event.bit);
    bench.expect_eq(bench.read_ok(OK_RX_IRQ_STATUS), 0, "cleared");
    bench.write_ok(OK_RX_IRQ_ENABLE, 0);
  }
  // an event in the cycle of a clearing write wins
  bench.write_ok(OK_RX_IRQ_ENABLE, OK_RX_IRQ_ALL);
  bench.hook = [](StatusIn &s) { s.input_error = true; };
  bench.idle(1);
  bench.hook = nullptr;
  bool raised = false;
  bench.hook = [&bench, &raised](StatusIn &s) {
    if (bench.model.in_transfer && bench.model.xfer.access == regs::kGlobal &&
        bench.model.xfer.offset == OK_RX_IRQ_STATUS && bench.model.xfer_write) {
      s.input_error = true;
      s.burst_open = false;
      raised = true;
    }
  };
  bench.write_ok(OK_RX_IRQ_STATUS, OK_RX_IRQ_ALL);
  bench.hook = nullptr;
  bench.expect(raised, "event raised in the clearing cycle");
  bench.expect_eq(bench.read_ok(OK_RX_IRQ_STATUS), OK_RX_IRQ_INPUT_ERROR, "event beats the clear");
  bench.expect(bench.model.irq(), "irq still high");
  bench.write_ok(OK_RX_IRQ_STATUS, OK_RX_IRQ_ALL);
  bench.expect(!bench.model.irq(), "irq low after the clear");
}

// addresses of the running counters, in the order of the design's counter enumeration
const uint32_t kCounters[] = {OK_RX_DETECT_COUNT,     OK_RX_REJECT_COUNT,     OK_RX_DONE_COUNT,
                              OK_RX_ABORT_COUNT,      OK_RX_INPUT_ERROR_COUNT, OK_RX_CLIP_EVENTS,
                              OK_RX_OVERRUN_COUNT,    OK_RX_SLIP_LATE_COUNT,  OK_RX_SLIP_EARLY_COUNT,
                              OK_RX_SYNC_FOUND_COUNT, OK_RX_SYNC_MISSED_COUNT};
constexpr int kCounterCount = sizeof(kCounters) / sizeof(kCounters[0]);

// one event of every running counter in one cycle
void raise_all_counted(StatusIn &s, int bank) {
  s.burst_open = false;
  s.burst_close = true;
  s.burst_close_bank = bank;
  s.burst_close_kind = OK_RX_END_KIND_DONE;
  s.input_error = true;
  s.clip = true;
  s.overrun = true;
  s.slip = 1;
  s.sync_valid = true;
  s.sync_found = true;
}

uint32_t *model_counter(Model &m, int index) {
  uint32_t *counters[] = {&m.detect_count,      &m.reject_count,     &m.done_count,
                          &m.abort_count,       &m.input_error_count, &m.clip_events,
                          &m.overrun_count,     &m.slip_late_count,  &m.slip_early_count,
                          &m.sync_found_count,  &m.sync_missed_count};
  return counters[index];
}

void test_status_values(Bench &bench) {
  bench.test_name = "status";
  bench.auto_datapath = false;
  bench.set_detector_busy(false);
  bench.hard_reset(2);

  // hand-over loads the peak and restarts the per-burst counts
  bench.hook = [](StatusIn &s) {
    s.timing_valid = true;
    s.first_path = 0x1000;
    s.peak_index = 0x1003;
    s.peak_magnitude = 0xABCDE;
  };
  bench.idle(1);
  bench.hook = nullptr;
  bench.expect_eq(bench.read_ok(OK_RX_PEAK_INDEX), 0x1003, "PEAK_INDEX at the hand-over");
  bench.expect_eq(bench.read_ok(OK_RX_PEAK_MAGNITUDE), 0xABCDE, "PEAK_MAGNITUDE");
  bench.expect_eq(bench.read_ok(OK_RX_FIRST_PATH), 0x1000, "FIRST_PATH");

  // slips of both signs, sync words found and missed, loop updates
  const int late = 5, early = 3, found = 4, missed = 2;
  for (int i = 0; i < late; i++) {
    bench.hook = [](StatusIn &s) { s.slip = 1; };
    bench.idle(1);
  }
  for (int i = 0; i < early; i++) {
    bench.hook = [](StatusIn &s) { s.slip = -1; };
    bench.idle(1);
    bench.hook = nullptr;
    bench.idle(1);
  }
  for (int i = 0; i < found; i++) {
    bench.hook = [i](StatusIn &s) {
      s.sync_valid = true;
      s.sync_found = true;
      s.sync_shift = static_cast<int8_t>(-2 - i);
    };
    bench.idle(1);
  }
  bench.hook = nullptr;
  bench.expect_eq(bench.read_ok(OK_RX_SYNC_LAST),
                  OK_RX_FIELD_PUT(OK_RX_SYNC_LAST_SHIFT, 0xFBu) | OK_RX_SYNC_LAST_FOUND_MASK,
                  "SYNC_LAST of a found word, shift -5");
  for (int i = 0; i < missed; i++) {
    bench.hook = [](StatusIn &s) {
      s.sync_valid = true;
      s.sync_found = false;
      s.sync_shift = 7;
    };
    bench.idle(1);
  }
  bench.hook = [](StatusIn &s) {
    s.loop_valid = true;
    s.loop_freq = 0xFFFFF123u;
  };
  bench.idle(1);
  bench.hook = nullptr;
  bench.expect_eq(bench.read_ok(OK_RX_SYNC_LAST), 0, "SYNC_LAST of a missed word");
  bench.expect_eq(bench.read_ok(OK_RX_LOOP_FREQ), 0xFFFFF123u, "LOOP_FREQ");
  bench.expect_eq(bench.read_ok(OK_RX_BURST_SLIPS),
                  OK_RX_FIELD_PUT(OK_RX_BURST_SLIPS_LATE, late) |
                      OK_RX_FIELD_PUT(OK_RX_BURST_SLIPS_EARLY, early),
                  "BURST_SLIPS");
  bench.expect_eq(bench.read_ok(OK_RX_BURST_SYNC),
                  OK_RX_FIELD_PUT(OK_RX_BURST_SYNC_FOUND, found) |
                      OK_RX_FIELD_PUT(OK_RX_BURST_SYNC_MISSED, missed),
                  "BURST_SYNC");
  bench.expect_eq(bench.read_ok(OK_RX_SLIP_LATE_COUNT), late, "SLIP_LATE_COUNT");
  bench.expect_eq(bench.read_ok(OK_RX_SLIP_EARLY_COUNT), early, "SLIP_EARLY_COUNT");
  bench.expect_eq(bench.read_ok(OK_RX_SYNC_FOUND_COUNT), found, "SYNC_FOUND_COUNT");
  bench.expect_eq(bench.read_ok(OK_RX_SYNC_MISSED_COUNT), missed, "SYNC_MISSED_COUNT");
  bench.expect_eq(bench.read_ok(OK_RX_IRQ_STATUS), OK_RX_IRQ_SYNC_MISSED, "SYNC_MISSED raised");

  // the next hand-over with a slip in the same cycle: the new burst counts it
  bench.hook = [](StatusIn &s) {
    s.timing_valid = true;
    s.peak_index = 7;
    s.slip = -1;
    s.sync_valid = true;
    s.sync_found = false;
  };
  bench.idle(1);
  bench.hook = nullptr;
  bench.expect_eq(bench.read_ok(OK_RX_BURST_SLIPS), OK_RX_FIELD_PUT(OK_RX_BURST_SLIPS_EARLY, 1),
                  "per-burst slips restart and count the event of the hand-over");
  bench.expect_eq(bench.read_ok(OK_RX_BURST_SYNC), OK_RX_FIELD_PUT(OK_RX_BURST_SYNC_MISSED, 1),
                  "per-burst sync restart and count the event of the hand-over");
  bench.expect_eq(bench.read_ok(OK_RX_SLIP_EARLY_COUNT), early + 1, "running count goes on");

  // a read samples in its first access cycle, the one before pready, and returns the value
  // before an event of that cycle
  bool raised = false;
  int event_wait = 0;
  bench.hook = [&bench, &raised, &event_wait](StatusIn &s) {
    if (bench.model.in_transfer && !bench.model.xfer_write &&
        bench.model.xfer.offset == OK_RX_SLIP_LATE_COUNT && bench.model.xfer_wait == event_wait) {
      s.slip = 1;
      raised = true;
    }
  };
  uint32_t before = bench.read_ok(OK_RX_SLIP_LATE_COUNT);
  bench.expect(raised, "slip raised in the sampling cycle");
  bench.expect_eq(before, late, "read returns the value before the event");

  // an event in the completing cycle is not seen by that read
  raised = false;
  event_wait = regs::kRegReadWait;
  uint32_t sampled = bench.read_ok(OK_RX_SLIP_LATE_COUNT);
  bench.hook = nullptr;
  bench.expect(raised, "slip raised in the completing cycle");
  bench.expect_eq(bench.last_waits, regs::kRegReadWait, "register read wait states");
  bench.expect_eq(sampled, late + 1, "read returns the value of the cycle before pready");
  bench.expect_eq(bench.read_ok(OK_RX_SLIP_LATE_COUNT), late + 2, "then the event");

  // per-burst fields stop at 0xFFFF
  bench.hook = [](StatusIn &s) { s.timing_valid = true; };
  bench.idle(1);
  bench.hook = [](StatusIn &s) {
    s.slip = 1;
    s.sync_valid = true;
    s.sync_found = true;
  };
  bench.idle(OK_RX_BURST_FIELD_MAX + 5);
  bench.hook = nullptr;
  uint32_t slips = bench.read_ok(OK_RX_BURST_SLIPS);
  bench.expect_eq(OK_RX_FIELD_GET(slips, OK_RX_BURST_SLIPS_LATE), OK_RX_BURST_FIELD_MAX,
                  "BURST_SLIPS.LATE saturates");
  bench.expect_eq(OK_RX_FIELD_GET(bench.read_ok(OK_RX_BURST_SYNC), OK_RX_BURST_SYNC_FOUND),
                  OK_RX_BURST_FIELD_MAX, "BURST_SYNC.FOUND saturates");
  bench.expect_eq(bench.read_ok(OK_RX_SLIP_LATE_COUNT), late + 2 + OK_RX_BURST_FIELD_MAX + 5,
                  "running count does not stop at 0xFFFF");
}

void test_counters(Bench &bench) {
  bench.test_name = "counters";
  bench.auto_datapath = false;
  bench.set_detector_busy(false);
  bench.hard_reset(2);
  write_config(bench, 0, Config());
  commit(bench, 0);

  // every counter once, then a clear with events in the clearing cycle
  bench.hook = [](StatusIn &s) {
    raise_all_counted(s, 0);
    s.burst_open = true;
    s.burst_open_bank = 0;
  };
  bench.idle(1);
  bench.hook = [](StatusIn &s) {
    s.sync_valid = true;
    s.sync_found = false;
    s.slip = -1;
    s.burst_open = true;
    s.burst_open_bank = 0;
    s.burst_close = true;
    s.burst_close_bank = 0;
    s.burst_close_kind = OK_RX_END_KIND_ABORT;
  };
  bench.idle(1);
  bench.hook = [](StatusIn &s) {
    s.burst_open = true;
    s.burst_open_bank = 0;
    s.burst_close = true;
    s.burst_close_bank = 0;
    s.burst_close_kind = OK_RX_END_KIND_REJECT;
  };
  bench.idle(1);
  bench.hook = nullptr;
  for (int c = 0; c < kCounterCount; c++) {
    uint32_t want = kCounters[c] == OK_RX_DETECT_COUNT ? 3 : 1;
    bench.expect_eq(bench.read_ok(kCounters[c]), want, "counter counts its events");
  }
  bench.write_ok(OK_RX_CTRL, OK_RX_CTRL_COUNTER_CLEAR_MASK);
  for (int c = 0; c < kCounterCount; c++)
    bench.expect_eq(bench.read_ok(kCounters[c]), 0, "counter cleared");
  bench.expect_eq(bench.read_ok(OK_RX_CTRL), 0, "COUNTER_CLEAR reads zero");

  // a clear written with the byte strobe low does nothing
  bench.hook = [](StatusIn &s) { s.clip = true; };
  bench.idle(1);
  bench.hook = nullptr;
  bench.write_ok(OK_RX_CTRL, OK_RX_CTRL_COUNTER_CLEAR_MASK, 0xE);
  bench.expect_eq(bench.read_ok(OK_RX_CLIP_EVENTS), 1, "clear needs its byte strobe");

  bool raised = false;
  bench.hook = [&bench, &raised](StatusIn &s) {
    if (bench.model.in_transfer && bench.model.xfer_write &&
        bench.model.xfer.offset == OK_RX_CTRL) {
      raise_all_counted(s, 0);
      s.burst_open = true;
      s.burst_open_bank = 0;
      raised = true;
    }
  };
  bench.write_ok(OK_RX_CTRL, OK_RX_CTRL_COUNTER_CLEAR_MASK);
  bench.hook = nullptr;
  bench.expect(raised, "events raised in the clearing cycle");
  for (int c = 0; c < kCounterCount; c++) {
    uint32_t want = (kCounters[c] == OK_RX_SLIP_EARLY_COUNT ||
                     kCounters[c] == OK_RX_SYNC_MISSED_COUNT || kCounters[c] == OK_RX_ABORT_COUNT ||
                     kCounters[c] == OK_RX_REJECT_COUNT)
                        ? 0
                        : 1;
    bench.expect_eq(bench.read_ok(kCounters[c]), want, "an event in the clearing cycle counts");
  }

  // saturation: each counter preloaded two below its limit in design and model
  for (int c = 0; c < kCounterCount; c++) {
    bench.preload_counter(c, OK_RX_COUNTER_MAX - 2);
    *model_counter(bench.model, c) = OK_RX_COUNTER_MAX - 2;
  }
  bench.hook = [](StatusIn &s) {
    raise_all_counted(s, 0);
    s.burst_open = true;
    s.burst_open_bank = 0;
  };
  bench.idle(2);
  bench.hook = [](StatusIn &s) {
    s.burst_open = true;
    s.burst_open_bank = 0;
    s.burst_close = true;
    s.burst_close_bank = 0;
    s.burst_close_kind = OK_RX_END_KIND_ABORT;
    s.slip = -1;
    s.sync_valid = true;
  };
  bench.idle(3);
  bench.hook = [](StatusIn &s) {
    s.burst_open = true;
    s.burst_open_bank = 0;
    s.burst_close = true;
    s.burst_close_bank = 0;
    s.burst_close_kind = OK_RX_END_KIND_REJECT;
  };
  bench.idle(3);
  bench.hook = [](StatusIn &s) {
    raise_all_counted(s, 0);
    s.burst_open = true;
    s.burst_open_bank = 0;
  };
  bench.idle(3);
  bench.hook = nullptr;
  for (int c = 0; c < kCounterCount; c++)
    bench.expect_eq(bench.read_ok(kCounters[c]), OK_RX_COUNTER_MAX, "counter saturates");
  bench.write_ok(OK_RX_CTRL, OK_RX_CTRL_COUNTER_CLEAR_MASK);
  for (int c = 0; c < kCounterCount; c++)
    bench.expect_eq(bench.read_ok(kCounters[c]), 0, "saturated counter cleared");
  bench.hard_reset(2);
}

void test_reset_access(Bench &bench) {
  bench.test_name = "reset_access";
  bench.auto_datapath = false;
  bench.set_detector_busy(false);
  bench.hard_reset(2);

  // a write cut by the reset in its access phase never completes and changes nothing
  bench.write_ok(OK_RX_DC_CFG, 0x31);
  bench.transfer_across_reset(true, OK_RX_DC_CFG, 0x51, 3, false);
  bench.expect_eq(bench.read_ok(OK_RX_DC_CFG), OK_RX_DC_CFG_RESET, "DC_CFG after reset");

  // the same with a one-cycle reset and a table read
  bench.write_ok(bank_addr(0, OK_RX_BANK_DATA_LIST_ENTRY(3)), 0x12);
  bench.transfer_across_reset(false, bank_addr(0, OK_RX_BANK_DATA_LIST_ENTRY(3)), 0, 1, false);
  bench.expect_eq(bench.read_ok(OK_RX_BANK_STATUS), OK_RX_BANK_STATUS_RESET, "BANK_STATUS");

  // an access phase held through the reset is a new transfer after it: a setup cycle, then
  // completion in the next cycle for a register write and in the one after for a read
  int cycles = bench.transfer_across_reset(true, OK_RX_DC_CFG, 0x51, 2, true);
  bench.expect_eq(cycles, 2, "held register write completes in the second cycle after reset");
  bench.expect_eq(bench.read_ok(OK_RX_DC_CFG), 0x51, "held write carried out after reset");
  cycles = bench.transfer_across_reset(false, OK_RX_ID, 0, 4, true);
  bench.expect_eq(cycles, 3, "held read completes in the third cycle after reset");
  bench.expect_eq(bench.last_rdata, OK_RX_ID_RESET, "held read data");
  cycles = bench.transfer_across_reset(true, bank_addr(1, OK_RX_BANK_NSYM), 5, 1, true);
  bench.expect_eq(bench.read_ok(bank_addr(1, OK_RX_BANK_NSYM)), 5, "held bank write");
  cycles = bench.transfer_across_reset(true, OK_RX_CTRL, OK_RX_CTRL_SOFT_RESET_MASK, 2, true);
  bench.expect(bench.model.ctrl == OK_RX_CTRL_SOFT_RESET_MASK, "held CTRL write");

  // soft reset: transfers go on, and the first one after it ends is served at once
  bench.write_ok(OK_RX_DC_CFG, 0x21);
  bench.write_ok(bank_addr(0, OK_RX_BANK_NSYM), 6);
  bench.write_ok(OK_RX_CTRL, 0);
  bench.expect_eq(bench.read_ok(OK_RX_DC_CFG), 0x21, "access in the first cycle after soft reset");
  bench.hard_reset(2);
  bench.expect_eq(bench.read_ok(OK_RX_ID), OK_RX_ID_RESET, "access in the first cycle after reset");
}

void test_random(Bench &bench, uint64_t cycles) {
  bench.test_name = "random";
  bench.auto_datapath = true;
  bench.datapath_reads = true;
  bench.detect_rate = 0.02;
  bench.event_rate = 0.05;
  Rng &rng = bench.rng_;
  uint64_t end = bench.cycle + cycles;
  printf("random traffic from cycle %llu after %llu activations and %llu refused commits\n",
         static_cast<unsigned long long>(bench.cycle),
         static_cast<unsigned long long>(bench.stat_activations),
         static_cast<unsigned long long>(bench.stat_refused_commits));
  bool did_hard_reset = false;
  while (bench.cycle < end) {
    int pick = rng.below(100);
    int bank = rng.below(2);
    if (pick < 25) {
      const uint32_t offsets[] = {OK_RX_BANK_MODE,   OK_RX_BANK_GUARD,  OK_RX_BANK_REPEAT,
                                  OK_RX_BANK_NSYM,   OK_RX_BANK_NDATA,  OK_RX_BANK_NPILOT,
                                  OK_RX_BANK_LTS_USED, OK_RX_BANK_SYNC, OK_RX_BANK_BACKOFF,
                                  OK_RX_BANK_DET_DWELL, OK_RX_BANK_DET_TIMEOUT,
                                  OK_RX_BANK_LTS_REF + 8, OK_RX_BANK_SYNC_CHIPS + 28,
                                  OK_RX_BANK_REPEAT_RECIP};
      uint32_t offset = offsets[rng.below(14)];
      uint32_t value = rng.u32();
      // mostly legal values so that some commits pass
      if (offset == OK_RX_BANK_MODE && rng.below(4)) value = 6 + rng.below(6);
      if (offset == OK_RX_BANK_GUARD && rng.below(4)) value = rng.below(17);
      if (offset == OK_RX_BANK_REPEAT && rng.below(4)) value = 16 + rng.below(32);
      if ((offset == OK_RX_BANK_NSYM || offset == OK_RX_BANK_NDATA ||
           offset == OK_RX_BANK_LTS_USED) && rng.below(4))
        value = 1 + rng.below(60);
      if (offset == OK_RX_BANK_NPILOT && rng.below(4)) value = rng.below(4);
      if ((offset == OK_RX_BANK_SYNC || offset == OK_RX_BANK_BACKOFF) && rng.below(4)) value = 0;
      if (offset == OK_RX_BANK_DET_DWELL && rng.below(4)) value = 0x00010001;
      if (offset == OK_RX_BANK_DET_TIMEOUT && rng.below(4)) value = 1 + rng.below(4);
      bench.write(bank_addr(bank, offset), value, rng.below(8) ? 0xF : rng.below(16));
    } else if (pick < 40) {
      const uint32_t bases[] = {OK_RX_BANK_LTS_VALUES, OK_RX_BANK_DATA_LIST,
                                OK_RX_BANK_PILOT_LIST, OK_RX_BANK_SYNC_MATRIX};
      const uint32_t sizes[] = {2048, 2048, 256, 1024};
      int t = rng.below(4);
      uint32_t addr = bank_addr(bank, bases[t] + 4 * rng.below(sizes[t]));
      if (rng.below(2))
        bench.write(addr, rng.u32(), rng.below(8) ? 0xF : rng.below(16));
      else
        bench.read(addr);
    } else if (pick < 48) {
      bench.write(OK_RX_COMMIT, rng.u32());
    } else if (pick < 70) {
      const uint32_t globals[] = {OK_RX_BANK_STATUS, OK_RX_CFG_ERROR,  OK_RX_IRQ_STATUS,
                                  OK_RX_DETECT_COUNT, OK_RX_DONE_COUNT, OK_RX_REJECT_COUNT,
                                  OK_RX_ABORT_COUNT, OK_RX_INPUT_ERROR_COUNT, OK_RX_CLIP_EVENTS,
                                  OK_RX_COARSE_CFO,  OK_RX_FINE_CFO,   OK_RX_FIRST_PATH,
                                  OK_RX_SNR,         OK_RX_NOISE_VAR,  OK_RX_LAST_BURST,
                                  OK_RX_ABORT_INFO,  OK_RX_POWER0,     OK_RX_POWER1,
                                  OK_RX_IRQ_MASKED,  OK_RX_OVERRUN_COUNT, OK_RX_PEAK_INDEX,
                                  OK_RX_PEAK_MAGNITUDE, OK_RX_LOOP_FREQ, OK_RX_BURST_SLIPS,
                                  OK_RX_BURST_SYNC,  OK_RX_SYNC_LAST,  OK_RX_SLIP_LATE_COUNT,
                                  OK_RX_SLIP_EARLY_COUNT, OK_RX_SYNC_FOUND_COUNT,
                                  OK_RX_SYNC_MISSED_COUNT, OK_RX_GAIN};
      bench.read(globals[rng.below(sizeof(globals) / sizeof(globals[0]))]);
    } else if (pick < 78) {
      bench.read(bank_addr(bank, 4 * rng.below(48)));
    } else if (pick < 84) {
      bench.write(rng.below(2) ? OK_RX_IRQ_STATUS : OK_RX_IRQ_ENABLE, rng.u32(), rng.below(16));
    } else if (pick < 86) {
      bench.write(OK_RX_CTRL, (rng.below(5) == 0 ? 1u : 0u) | (rng.below(4) == 0 ? 2u : 0u),
                  rng.below(8) ? 0xF : rng.below(16));
    } else if (pick < 88) {
      bench.read(rng.u32() & 0x1FFFF);
    } else if (pick < 92) {
      bench.write(rng.below(2) ? OK_RX_AGC_CFG : OK_RX_CLIP_CFG, rng.u32(), rng.below(16));
    } else {
      bench.idle(1 + rng.below(30));
    }
    if (rng.below(3) == 0) bench.idle(rng.below(3));
    if (!did_hard_reset && bench.cycle > end - cycles / 2) {
      // hard reset in mid-traffic, then an access in the first cycle after it
      did_hard_reset = true;
      bench.reset_cycles(3, false);
      bench.expect_eq(bench.read_ok(OK_RX_BANK_STATUS), OK_RX_BANK_STATUS_RESET,
                      "BANK_STATUS after a hard reset in traffic");
    }
  }
  bench.datapath_reads = false;
  bench.auto_datapath = false;
  bench.write_ok(OK_RX_CTRL, 0);
}

void report_traffic(Bench &bench) {
  bench.test_name = "coverage";
  printf("activations %llu, refused commits %llu, drained banks freed %llu, refusals %llu, "
         "soft reset cycles %llu, open and close in one cycle %llu, port reads checked %llu\n",
         static_cast<unsigned long long>(bench.stat_activations),
         static_cast<unsigned long long>(bench.stat_refused_commits),
         static_cast<unsigned long long>(bench.stat_frees),
         static_cast<unsigned long long>(bench.stat_pslverr),
         static_cast<unsigned long long>(bench.stat_soft_reset_cycles),
         static_cast<unsigned long long>(bench.stat_open_close),
         static_cast<unsigned long long>(bench.port_checks_done));
  bench.expect(bench.stat_activations > 2100, "activations exercised");
  bench.expect(bench.stat_refused_commits > 24, "refused commits exercised");
  bench.expect(bench.stat_frees > 4, "draining banks freed");
  bench.expect(bench.stat_soft_reset_cycles > 100, "soft reset exercised");
  bench.expect(bench.port_checks_done > 20000, "datapath reads checked");
  bench.expect(bench.stat_reset_checks > 10, "APB checked in reset");
  printf("activations held off by a deciding cycle %llu\n",
         static_cast<unsigned long long>(bench.stat_deciding_waits));
  bench.expect(bench.stat_deciding_waits > 0, "activation held off by a deciding cycle");
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  const char *arg = Verilated::commandArgsPlusMatch("seed=");
  if (arg && std::strlen(arg) > 6) seed = std::strtoull(arg + 6, nullptr, 10);
  uint64_t random_cycles = 150000;
  arg = Verilated::commandArgsPlusMatch("cycles=");
  if (arg && std::strlen(arg) > 8) random_cycles = std::strtoull(arg + 8, nullptr, 10);
  printf("unit.regs seed %llu\n", static_cast<unsigned long long>(seed));

  Bench *bench = new Bench(seed);
  test_reset(*bench);
  test_access_types(*bench);
  test_strobes(*bench);
  test_slverr(*bench);
  test_commit_rules(*bench);
  test_commit_timing(*bench);
  test_write_after_commit(*bench);
  test_recip(*bench);
  test_bank_sequence(*bench);
  test_deciding(*bench);
  test_open_bound(*bench);
  test_soft_reset(*bench);
  test_interrupts(*bench);
  test_status_values(*bench);
  test_counters(*bench);
  test_reset_access(*bench);
  test_tables(*bench);
  test_random(*bench, random_cycles);
  report_traffic(*bench);
  bench->finish();
}
