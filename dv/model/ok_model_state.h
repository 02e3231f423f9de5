#pragma once

#include <array>
#include <deque>

#include "../../sw/ok_ofdm_rx_regs.h"
#include "ok_model.h"
#include "ok_model_units.h"

namespace okm {

enum BankCode { kFree = 0, kStaged = 1, kCommitted = 2, kActive = 3, kDraining = 4 };
enum EndKind { kEndDone = 0, kEndAbort = 1, kEndReject = 2 };

// the most bursts open on one bank, the largest BANKx_OPEN value
constexpr int kOpenMax = OK_RX_BANK_STATUS_BANK0_OPEN_MASK >> OK_RX_BANK_STATUS_BANK0_OPEN_SHIFT;

struct HeldClose {
  int bank;
  uint8_t id;
  int kind;
  int symbols;
};

inline void bump(uint32_t &counter, uint32_t limit = 0xFFFFFFFFu) {
  if (counter < limit) counter++;
}

struct BankStore {
  std::array<uint32_t, 0x54 / 4 + 1> regs{};
  std::array<uint32_t, 4> lts_ref{};
  std::array<uint32_t, 8> sync_chips{};
  std::vector<uint8_t> lts_values = std::vector<uint8_t>(2048, 0);
  std::vector<uint16_t> data_list = std::vector<uint16_t>(2048, 0);
  std::vector<uint16_t> pilot_list = std::vector<uint16_t>(256, 0);
  std::vector<uint16_t> sync_matrix = std::vector<uint16_t>(1024, 0);
  int state = kFree;
  int open = 0;
  BankStore() { regs[OK_RX_BANK_AVG_WEIGHT / 4] = OK_RX_BANK_AVG_WEIGHT_RESET; }
  Mode decode() const;
};

struct Registers {
  uint32_t ctrl = 0;
  uint32_t cfg_error = 0;
  uint32_t irq_status = 0;
  uint32_t irq_enable = 0;
  uint32_t dc_cfg = OK_RX_DC_CFG_RESET;
  uint32_t agc_cfg = OK_RX_AGC_CFG_RESET;
  uint32_t agc_target = OK_RX_AGC_TARGET_RESET;
  uint32_t agc_gain = OK_RX_AGC_GAIN_RESET;
  uint32_t clip_cfg = OK_RX_CLIP_CFG_RESET;
  uint32_t detect_count = 0;
  uint32_t reject_count = 0;
  uint32_t done_count = 0;
  uint32_t abort_count = 0;
  uint32_t clip_events = 0;
  uint32_t coarse_cfo = 0;
  uint32_t fine_cfo = 0;
  uint32_t first_path = 0;
  uint32_t snr = 0;
  uint32_t noise_var = 0;
  uint32_t last_burst = 0;
  uint32_t abort_info = 0;
  uint32_t power[2] = {0, 0};
  uint32_t peak_index = 0;
  uint32_t peak_magnitude = 0;
  uint32_t loop_freq = 0;
  uint32_t burst_late = 0;
  uint32_t burst_early = 0;
  uint32_t burst_found = 0;
  uint32_t burst_missed = 0;
  uint32_t sync_last = 0;
  uint32_t slip_late_count = 0;
  uint32_t slip_early_count = 0;
  uint32_t sync_found_count = 0;
  uint32_t sync_missed_count = 0;
  uint32_t overrun_count = 0;
  BankStore bank[2];
  bool active_valid = false;
  int active_bank = 0;
};

struct Frontend {
  uint32_t index = 0;
  uint64_t accepted = 0;
  int64_t dc[4] = {0, 0, 0, 0};
  uint64_t block_sum[2] = {0, 0};
  uint32_t block_count = 0;
  bool level_pending = false;
  uint32_t pending_level[2] = {0, 0};
  // AGC loop, with the block that ended at the previous sample (stage 1) and the one before (stage 2)
  int gain = -1;
  int settle = 0;
  bool unsettled = true;
  bool settling_seen = false;
  bool dirty_before = false;
  bool block_clean = true;
  int clips = 0;
  int clips_next = 0;
  int clip_count = 0;
  bool stage1_valid = false;
  bool stage1_clean = false;
  bool stage1_clip = false;
  bool stage2_valid = false;
  bool stage2_clean = false;
  bool stage2_clip = false;
  std::vector<Cint> ring[2];
  Frontend() {
    ring[0].assign(kDepth, Cint{});
    ring[1].assign(kDepth, Cint{});
  }
  static constexpr uint32_t kDepth = 1u << 16;
  const Cint &at(int antenna, uint32_t index) const { return ring[antenna][index & (kDepth - 1)]; }
};

enum DetectState { kSearch, kPlateau, kHold };

struct Detector {
  bool restart = true;
  int repeat = -1;
  bool two_ant = false;
  int warm = 0;
  Cint p[2];
  int64_t r[2] = {0, 0};
  int state = kSearch;
  int rise = 0;
  int fall = 0;
  int age = 0;
  uint8_t next_id = 0;

  // acquisition record for the testbench
  uint32_t restart_index = 0;
  uint32_t pass_start = 0;
  bool passing = false;
  uint32_t last_pass_start = 0;
  std::vector<uint32_t> resumes;
  std::vector<uint32_t> detections;
};

struct BurstPlan {
  enum Phase { kWaitFall, kWaitSearch, kRunning };
  Phase phase = kWaitFall;
  uint8_t id = 0;
  int bank = 0;
  Mode mode;
  uint32_t detect_index = 0;
  uint32_t c0 = 0;
  bool collecting = true;
  std::vector<Cint> terms;
  std::vector<bool> checks;
  int32_t coarse = 0;
  uint32_t first_path = 0;
  int search_distance = 0;
  bool fine_done = false;
  int32_t fine = 0;
  int next_job = 0;

  // nco anchor in force for the data jobs
  uint32_t anchor = 0;
  uint32_t anchor_phase = 0;
  uint32_t anchor_freq = 0;
  int32_t slips = 0;
  std::vector<LoopUpdate> updates;
  int applied = 1;

  // sync words by the window they decide: the correction a found word measured and whether a
  // word is waiting there (0 none, 1 missed, 2 found, 3 found with no shift), the refreshes waiting
  // for their data jobs in word order, and the words decided after the last data job
  struct Refresh {
    int before = 0;
    Cint change[2][32];
  };
  std::vector<int> shifts;
  std::vector<int> words;
  int taken_shift = 0;  // SHIFT of a word taken at the last data job, zero when none was
  bool sync_pending = false;
  int sync_symbol = 0;
  int slot = 2;
  std::deque<Refresh> refreshes;
  std::vector<bool> final_words;
  Cint change[2][32];
  LoopState loops;
  PlanCorrections corrections;
};

struct LateRearm {
  bool given = false;
  bool active = false;
  bool decided_reached = false;
  bool restart_reached = false;
  uint32_t index = 0;
  uint32_t decided = 0;
  uint32_t restart = 0;
};

struct State {
  Registers regs;
  Frontend frontend;
  Detector detector;
  bool burst_open = false;
  bool rearm_pending = false;
  uint32_t rearm_sample = 0;
  uint32_t thaw_sample = 0;
  bool rearm_at_plan_end = false;
  PlanCorrections plan_end;
  LateRearm late;
  BurstPlan burst;
  ChannelEstimator chest;
  Equalizer eq;
  std::deque<Beat> beats;
  std::deque<std::vector<std::complex<double>>> symbols;
  std::vector<std::pair<uint8_t, int>> poisoned_words;  // sync words read from an overwritten ring position
  bool markers_held = false;
  std::deque<HeldClose> held_closes;

  // register file
  void write(uint32_t addr, uint32_t data);
  uint32_t read(uint32_t addr);
  bool writable(int bank) const;
  void commit(int bank);
  void try_activate(bool wait_over = false);
  void close_burst(int bank, uint8_t id, int kind, int symbols);
  void soft_reset();
  void agc_step(bool clipped, bool frozen);

  // datapath
  void accept(int i0, int q0, int i1, int q1);
  void front_end(uint32_t n, const int raw[4]);
  void detect(uint32_t n);
  void advance_plan(uint32_t n);
  void rearm();
  void rearm_at(uint32_t index, uint32_t thaw);
  void resume_late(uint32_t next);
  bool stale_at_late_rearm() const;
  uint32_t search_rearm(const BurstPlan &plan) const;
  void run_job(int job, uint32_t window);
  void run_sync(uint32_t start);
  int apply_update(int job);
  void report_word(bool found, int shift);
  void run_refresh();
};

}  // namespace okm
