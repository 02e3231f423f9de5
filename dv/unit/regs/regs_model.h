#pragma once

#include <cstdint>
#include <vector>

#include "../../../sw/ok_ofdm_rx_regs.h"

namespace regs {

constexpr int kBanks = 2;
constexpr int kBankWords = 48;
constexpr int kTables = 4;
constexpr int kCommitCycles = 28;
constexpr int kRegReadWait = 1;
constexpr int kLtsWriteWait = 2;
constexpr int kTableReadWait = 3;
// the most bursts open on one bank, the largest BANKx_OPEN value
constexpr int kOpenMax = OK_RX_BANK_STATUS_BANK0_OPEN_MASK >> OK_RX_BANK_STATUS_BANK0_OPEN_SHIFT;

enum Table { kLts = 0, kData = 1, kPilot = 2, kSync = 3 };

enum Access { kUnmapped, kGlobal, kBankReg, kBankTable };

struct Decoded {
  Access access = kUnmapped;
  int bank = 0;
  uint32_t offset = 0;
  int table = 0;
  uint32_t index = 0;
};

// one cycle of inputs as the register file samples them
struct StatusIn {
  bool input_error = false;
  bool clip = false;
  uint16_t power[2] = {0, 0};
  uint8_t gain_index = 0;
  bool gain_freeze = false;
  bool burst_open = false;
  int burst_open_bank = 0;
  bool detector_busy = false;
  bool detector_deciding = false;
  bool coarse_valid = false;
  uint32_t coarse_freq = 0;
  bool fine_valid = false;
  uint32_t fine_freq = 0;
  bool timing_valid = false;
  uint32_t first_path = 0;
  uint32_t peak_index = 0;
  uint32_t peak_magnitude = 0;
  bool overrun = false;
  int slip = 0;
  bool sync_valid = false;
  bool sync_found = false;
  int8_t sync_shift = 0;
  bool loop_valid = false;
  uint32_t loop_freq = 0;
  bool snr_valid = false;
  uint16_t snr = 0;
  uint16_t noise_var = 0;
  bool burst_close = false;
  int burst_close_bank = 0;
  uint8_t burst_close_id = 0;
  int burst_close_kind = 0;
  uint16_t burst_close_symbols = 0;
};

struct ApbIn {
  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  uint32_t paddr = 0;
  uint32_t pwdata = 0;
  uint8_t pstrb = 0;
};

struct ApbOut {
  bool pready = false;
  bool pslverr = false;
  bool check_data = false;
  uint32_t prdata = 0;
};

// cycle model of the register file, written from the interface and register file chapters
class Model {
 public:
  Model();
  void reset();

  Decoded decode(uint32_t paddr) const;
  bool writable(int bank) const;

  // wait states of the transfer in progress
  int wait_target() const;
  // response in the current cycle, given this cycle's APB pins
  ApbOut apb_response(const ApbIn &in) const;
  // advance one clock edge
  void step(const ApbIn &apb, const StatusIn &status);

  uint32_t bank_status() const;
  uint32_t read_global(uint32_t offset) const;
  uint32_t read_bank_reg(int bank, uint32_t offset) const;
  static uint32_t bank_rw_mask(uint32_t offset);
  static uint32_t global_rw_mask(uint32_t offset);
  static bool global_mapped(uint32_t offset);
  static bool bank_reg_mapped(uint32_t offset);
  static uint32_t table_mask(int table);
  static uint32_t recip(uint32_t divisor);
  uint32_t rules(int bank) const;
  bool irq() const { return (irq_status & irq_enable) != 0; }
  // the detector holds its detections while this is true
  bool active_full() const { return active_valid && open[active_bank] == kOpenMax; }

  // register state
  uint32_t ctrl = 0;
  uint32_t irq_enable = 0;
  uint32_t dc_cfg = 0;
  uint32_t agc_cfg = 0;
  uint32_t agc_target = 0;
  uint32_t agc_gain = 0;
  uint32_t clip_cfg = 0;
  uint32_t cfg_error = 0;
  uint32_t irq_status = 0;
  uint32_t detect_count = 0;
  uint32_t reject_count = 0;
  uint32_t done_count = 0;
  uint32_t abort_count = 0;
  uint32_t input_error_count = 0;
  uint32_t clip_events = 0;
  uint32_t overrun_count = 0;
  uint32_t slip_late_count = 0;
  uint32_t slip_early_count = 0;
  uint32_t sync_found_count = 0;
  uint32_t sync_missed_count = 0;
  uint32_t burst_slip_late = 0;
  uint32_t burst_slip_early = 0;
  uint32_t burst_sync_found = 0;
  uint32_t burst_sync_missed = 0;
  uint32_t peak_index = 0;
  uint32_t peak_magnitude = 0;
  uint32_t loop_freq = 0;
  uint32_t sync_last = 0;
  uint32_t coarse_cfo = 0;
  uint32_t fine_cfo = 0;
  uint32_t first_path = 0;
  uint32_t snr = 0;
  uint32_t noise_var = 0;
  uint32_t last_burst = 0;
  uint32_t abort_info = 0;
  uint32_t power[2] = {0, 0};
  uint32_t gain = 0;

  uint32_t bank_reg[kBanks][kBankWords];
  uint32_t repeat_recip[kBanks];
  uint32_t lts_used_recip[kBanks];
  std::vector<int32_t> table[kBanks][kTables];  // -1 while undefined

  int state[kBanks];
  int open[kBanks];
  bool active_valid = false;
  int active_bank = 0;
  bool bank_activate = false;

  bool commit_busy = false;
  int commit_bank = 0;
  int commit_cycle = 0;

  // transfer in progress
  bool in_transfer = false;
  bool xfer_write = false;
  bool xfer_error = false;
  Decoded xfer;
  int xfer_wait = 0;
  // register value of the cycle before, which a read returns when it completes
  uint32_t xfer_rdata = 0;

  // events of the last step, for directed checks
  bool last_activate = false;
  bool last_commit_done = false;
};

}  // namespace regs
