#include "regs_model.h"

#include <cstring>

namespace regs {

namespace {

uint32_t byte_mask(uint8_t strobe) {
  uint32_t mask = 0;
  for (int i = 0; i < 4; i++) {
    if (strobe & (1u << i)) mask |= 0xFFu << (8 * i);
  }
  return mask;
}

bool stageable(int state) {
  return state == OK_RX_BANK_STATE_FREE || state == OK_RX_BANK_STATE_STAGED;
}

}  // namespace

Model::Model() { reset(); }

void Model::reset() {
  ctrl = irq_enable = 0;
  dc_cfg = OK_RX_DC_CFG_RESET;
  agc_cfg = OK_RX_AGC_CFG_RESET;
  agc_target = OK_RX_AGC_TARGET_RESET;
  agc_gain = OK_RX_AGC_GAIN_RESET;
  clip_cfg = OK_RX_CLIP_CFG_RESET;
  cfg_error = irq_status = 0;
  detect_count = reject_count = done_count = abort_count = 0;
  input_error_count = clip_events = 0;
  overrun_count = slip_late_count = slip_early_count = sync_found_count = sync_missed_count = 0;
  burst_slip_late = burst_slip_early = burst_sync_found = burst_sync_missed = 0;
  peak_index = peak_magnitude = loop_freq = sync_last = 0;
  coarse_cfo = fine_cfo = first_path = snr = noise_var = last_burst = abort_info = 0;
  power[0] = power[1] = 0;
  gain = 0;
  std::memset(bank_reg, 0, sizeof(bank_reg));
  for (int b = 0; b < kBanks; b++) bank_reg[b][OK_RX_BANK_AVG_WEIGHT / 4] = OK_RX_BANK_AVG_WEIGHT_RESET;
  for (int b = 0; b < kBanks; b++) {
    repeat_recip[b] = lts_used_recip[b] = 0;
    table[b][kLts].assign(OK_RX_BANK_LTS_VALUES_ENTRIES, -1);
    table[b][kData].assign(OK_RX_BANK_DATA_LIST_ENTRIES, -1);
    table[b][kPilot].assign(OK_RX_BANK_PILOT_LIST_ENTRIES, -1);
    table[b][kSync].assign(OK_RX_BANK_SYNC_MATRIX_ENTRIES, -1);
    state[b] = OK_RX_BANK_STATE_FREE;
    open[b] = 0;
  }
  active_valid = false;
  active_bank = 0;
  bank_activate = false;
  commit_busy = false;
  commit_bank = 0;
  commit_cycle = 0;
  in_transfer = false;
  xfer_write = false;
  xfer_error = false;
  xfer_wait = 0;
  xfer_rdata = 0;
  last_activate = false;
  last_commit_done = false;
}

bool Model::global_mapped(uint32_t offset) {
  switch (offset) {
    case OK_RX_ID:
    case OK_RX_CTRL:
    case OK_RX_COMMIT:
    case OK_RX_BANK_STATUS:
    case OK_RX_CFG_ERROR:
    case OK_RX_IRQ_STATUS:
    case OK_RX_IRQ_ENABLE:
    case OK_RX_DC_CFG:
    case OK_RX_AGC_CFG:
    case OK_RX_AGC_TARGET:
    case OK_RX_AGC_GAIN:
    case OK_RX_CLIP_CFG:
    case OK_RX_DETECT_COUNT:
    case OK_RX_REJECT_COUNT:
    case OK_RX_DONE_COUNT:
    case OK_RX_ABORT_COUNT:
    case OK_RX_INPUT_ERROR_COUNT:
    case OK_RX_CLIP_EVENTS:
    case OK_RX_COARSE_CFO:
    case OK_RX_FINE_CFO:
    case OK_RX_FIRST_PATH:
    case OK_RX_SNR:
    case OK_RX_NOISE_VAR:
    case OK_RX_LAST_BURST:
    case OK_RX_ABORT_INFO:
    case OK_RX_GAIN:
    case OK_RX_POWER0:
    case OK_RX_POWER1:
    case OK_RX_IRQ_MASKED:
    case OK_RX_OVERRUN_COUNT:
    case OK_RX_PEAK_INDEX:
    case OK_RX_PEAK_MAGNITUDE:
    case OK_RX_LOOP_FREQ:
    case OK_RX_BURST_SLIPS:
    case OK_RX_BURST_SYNC:
    case OK_RX_SYNC_LAST:
    case OK_RX_SLIP_LATE_COUNT:
    case OK_RX_SLIP_EARLY_COUNT:
    case OK_RX_SYNC_FOUND_COUNT:
    case OK_RX_SYNC_MISSED_COUNT:
      return true;
    default:
      return false;
  }
}

uint32_t Model::global_rw_mask(uint32_t offset) {
  switch (offset) {
    case OK_RX_CTRL:
      return OK_RX_CTRL_SOFT_RESET_MASK;
    case OK_RX_IRQ_ENABLE:
      return OK_RX_IRQ_ALL;
    case OK_RX_DC_CFG:
      return OK_RX_DC_CFG_DC_ENABLE_MASK | OK_RX_DC_CFG_DC_SHIFT_MASK;
    case OK_RX_AGC_CFG:
      return OK_RX_AGC_CFG_AGC_ENABLE_MASK | OK_RX_AGC_CFG_POWER_LOG2_MASK |
             OK_RX_AGC_CFG_DEADBAND_MASK | OK_RX_AGC_CFG_STEP_MAX_MASK | OK_RX_AGC_CFG_SETTLE_MASK |
             OK_RX_AGC_CFG_HYSTERESIS_MASK;
    case OK_RX_AGC_TARGET:
      return OK_RX_AGC_TARGET_TARGET_MASK;
    case OK_RX_AGC_GAIN:
      return OK_RX_AGC_GAIN_GAIN_INIT_MASK | OK_RX_AGC_GAIN_GAIN_MIN_MASK |
             OK_RX_AGC_GAIN_GAIN_MAX_MASK;
    case OK_RX_CLIP_CFG:
      return OK_RX_CLIP_CFG_CLIP_LEVEL_MASK | OK_RX_CLIP_CFG_CLIP_COUNT_MASK |
             OK_RX_CLIP_CFG_CLIP_STEP_MASK;
    default:
      return 0;
  }
}

bool Model::bank_reg_mapped(uint32_t offset) {
  if (offset <= OK_RX_BANK_SYNC_QUALITY) return true;
  if (offset >= OK_RX_BANK_LTS_REF && offset < OK_RX_BANK_LTS_REF + 4 * OK_RX_BANK_LTS_REF_WORDS)
    return true;
  if (offset >= OK_RX_BANK_SYNC_CHIPS &&
      offset < OK_RX_BANK_SYNC_CHIPS + 4 * OK_RX_BANK_SYNC_CHIPS_WORDS)
    return true;
  return false;
}

uint32_t Model::bank_rw_mask(uint32_t offset) {
  switch (offset) {
    case OK_RX_BANK_MODE:
      return OK_RX_BANK_MODE_LOG2N_MASK | OK_RX_BANK_MODE_TWO_ANT_MASK |
             OK_RX_BANK_MODE_CONSTELLATION_MASK | OK_RX_BANK_MODE_SMOOTH_EN_MASK |
             OK_RX_BANK_MODE_FREQ_LOOP_EN_MASK | OK_RX_BANK_MODE_TIME_LOOP_EN_MASK;
    case OK_RX_BANK_GUARD:
      return OK_RX_BANK_GUARD_G_MASK;
    case OK_RX_BANK_REPEAT:
      return OK_RX_BANK_REPEAT_D_MASK;
    case OK_RX_BANK_NSYM:
      return OK_RX_BANK_NSYM_NSYM_MASK;
    case OK_RX_BANK_NDATA:
      return OK_RX_BANK_NDATA_NDATA_MASK;
    case OK_RX_BANK_NPILOT:
      return OK_RX_BANK_NPILOT_NPILOT_MASK;
    case OK_RX_BANK_LTS_USED:
      return OK_RX_BANK_LTS_USED_COUNT_MASK;
    case OK_RX_BANK_SYNC:
      return OK_RX_BANK_SYNC_L_MASK | OK_RX_BANK_SYNC_K_MASK | OK_RX_BANK_SYNC_R_MASK;
    case OK_RX_BANK_BACKOFF:
      return OK_RX_BANK_BACKOFF_BACKOFF_MASK;
    case OK_RX_BANK_DET_THRESHOLD:
      return OK_RX_BANK_DET_THRESHOLD_VALUE_MASK;
    case OK_RX_BANK_DET_DWELL:
      return OK_RX_BANK_DET_DWELL_RISE_MASK | OK_RX_BANK_DET_DWELL_FALL_MASK;
    case OK_RX_BANK_DET_MIN_POWER:
      return 0xFFFFFFFFu;
    case OK_RX_BANK_DET_TIMEOUT:
      return OK_RX_BANK_DET_TIMEOUT_VALUE_MASK;
    case OK_RX_BANK_PEAK_QUALITY:
      return OK_RX_BANK_PEAK_QUALITY_VALUE_MASK;
    case OK_RX_BANK_FIRST_PATH:
      return OK_RX_BANK_FIRST_PATH_RATIO_MASK | OK_RX_BANK_FIRST_PATH_SPAN_MASK;
    case OK_RX_BANK_SMOOTH_COEF:
      return OK_RX_BANK_SMOOTH_COEF_C0_MASK | OK_RX_BANK_SMOOTH_COEF_C1_MASK |
             OK_RX_BANK_SMOOTH_COEF_C2_MASK | OK_RX_BANK_SMOOTH_COEF_C3_MASK;
    case OK_RX_BANK_AVG_WEIGHT:
      return OK_RX_BANK_AVG_WEIGHT_W_MASK | OK_RX_BANK_AVG_WEIGHT_CHANGE_MASK;
    case OK_RX_BANK_LLR_SCALE:
      return OK_RX_BANK_LLR_SCALE_VALUE_MASK;
    case OK_RX_BANK_SYNC_QUALITY:
      return OK_RX_BANK_SYNC_QUALITY_VALUE_MASK;
    case OK_RX_BANK_LOOP_GAIN:
      return OK_RX_BANK_LOOP_GAIN_FREQ_KP_MASK | OK_RX_BANK_LOOP_GAIN_FREQ_KI_MASK |
             OK_RX_BANK_LOOP_GAIN_TIME_KP_MASK | OK_RX_BANK_LOOP_GAIN_TIME_KI_MASK;
    default:
      break;
  }
  if (offset >= OK_RX_BANK_LTS_REF && offset < OK_RX_BANK_LTS_REF + 4 * OK_RX_BANK_LTS_REF_WORDS)
    return 0xFFFFFFFFu;
  if (offset >= OK_RX_BANK_SYNC_CHIPS &&
      offset < OK_RX_BANK_SYNC_CHIPS + 4 * OK_RX_BANK_SYNC_CHIPS_WORDS) {
    // chips 0 to 254 exist, the top bit of the last word is reserved
    uint32_t mask = 0;
    for (uint32_t bit = 0; bit < 32; bit++) {
      uint32_t chip = (offset - OK_RX_BANK_SYNC_CHIPS) / 4 * 32 + bit;
      if (chip < 255) mask |= 1u << bit;
    }
    return mask;
  }
  return 0;
}

uint32_t Model::table_mask(int t) {
  switch (t) {
    case kLts:
      return OK_RX_LTS_VALUE_RE_MASK | OK_RX_LTS_VALUE_IM_MASK;
    case kData:
      return OK_RX_DATA_LIST_BIN_MASK;
    case kPilot:
      return OK_RX_PILOT_LIST_BIN_MASK | OK_RX_PILOT_LIST_NEGATIVE_MASK;
    default:
      return OK_RX_SYNC_MATRIX_VALUE_MASK;
  }
}

Decoded Model::decode(uint32_t paddr) const {
  Decoded d;
  uint32_t address = paddr & 0x1FFFCu;
  uint32_t region = address >> 15;
  if (region == 0) {
    d.offset = address;
    d.access = global_mapped(address) ? kGlobal : kUnmapped;
    return d;
  }
  if (region > 2) return d;
  d.bank = static_cast<int>(region) - 1;
  uint32_t offset = address - OK_RX_BANK_BASE(d.bank);
  d.offset = offset;
  struct Region {
    uint32_t base;
    uint32_t entries;
    int table;
  };
  const Region tables[] = {
      {OK_RX_BANK_LTS_VALUES, OK_RX_BANK_LTS_VALUES_ENTRIES, kLts},
      {OK_RX_BANK_DATA_LIST, OK_RX_BANK_DATA_LIST_ENTRIES, kData},
      {OK_RX_BANK_PILOT_LIST, OK_RX_BANK_PILOT_LIST_ENTRIES, kPilot},
      {OK_RX_BANK_SYNC_MATRIX, OK_RX_BANK_SYNC_MATRIX_ENTRIES, kSync},
  };
  for (const Region &r : tables) {
    if (offset >= r.base && offset < r.base + 4 * r.entries) {
      d.access = kBankTable;
      d.table = r.table;
      d.index = (offset - r.base) / 4;
      return d;
    }
  }
  if (bank_reg_mapped(offset)) d.access = kBankReg;
  return d;
}

bool Model::writable(int bank) const {
  return stageable(state[bank]) && !(commit_busy && commit_bank == bank);
}

uint32_t Model::bank_status() const {
  uint32_t value = 0;
  for (int b = 0; b < kBanks; b++) {
    value |= static_cast<uint32_t>(state[b]) << OK_RX_BANK_STATUS_STATE_SHIFT(b);
    if (writable(b)) value |= OK_RX_BANK_STATUS_FREE_MASK(b);
    value |= static_cast<uint32_t>(open[b]) << OK_RX_BANK_STATUS_OPEN_SHIFT(b);
  }
  if (active_bank) value |= OK_RX_BANK_STATUS_ACTIVE_BANK_MASK;
  if (active_valid) value |= OK_RX_BANK_STATUS_ACTIVE_VALID_MASK;
  if (commit_busy) value |= OK_RX_BANK_STATUS_COMMIT_BUSY_MASK;
  return value;
}

uint32_t Model::read_global(uint32_t offset) const {
  switch (offset) {
    case OK_RX_ID:
      return OK_RX_ID_RESET;
    case OK_RX_CTRL:
      return ctrl;
    case OK_RX_BANK_STATUS:
      return bank_status();
    case OK_RX_CFG_ERROR:
      return cfg_error;
    case OK_RX_IRQ_STATUS:
      return irq_status;
    case OK_RX_IRQ_ENABLE:
      return irq_enable;
    case OK_RX_DC_CFG:
      return dc_cfg;
    case OK_RX_AGC_CFG:
      return agc_cfg;
    case OK_RX_AGC_TARGET:
      return agc_target;
    case OK_RX_AGC_GAIN:
      return agc_gain;
    case OK_RX_CLIP_CFG:
      return clip_cfg;
    case OK_RX_DETECT_COUNT:
      return detect_count;
    case OK_RX_REJECT_COUNT:
      return reject_count;
    case OK_RX_DONE_COUNT:
      return done_count;
    case OK_RX_ABORT_COUNT:
      return abort_count;
    case OK_RX_INPUT_ERROR_COUNT:
      return input_error_count;
    case OK_RX_CLIP_EVENTS:
      return clip_events;
    case OK_RX_COARSE_CFO:
      return coarse_cfo;
    case OK_RX_FINE_CFO:
      return fine_cfo;
    case OK_RX_FIRST_PATH:
      return first_path;
    case OK_RX_SNR:
      return snr;
    case OK_RX_NOISE_VAR:
      return noise_var;
    case OK_RX_LAST_BURST:
      return last_burst;
    case OK_RX_ABORT_INFO:
      return abort_info;
    case OK_RX_GAIN:
      return gain;
    case OK_RX_POWER0:
      return power[0];
    case OK_RX_POWER1:
      return power[1];
    case OK_RX_IRQ_MASKED:
      return irq_status & irq_enable;
    case OK_RX_OVERRUN_COUNT:
      return overrun_count;
    case OK_RX_PEAK_INDEX:
      return peak_index;
    case OK_RX_PEAK_MAGNITUDE:
      return peak_magnitude;
    case OK_RX_LOOP_FREQ:
      return loop_freq;
    case OK_RX_BURST_SLIPS:
      return OK_RX_FIELD_PUT(OK_RX_BURST_SLIPS_LATE, burst_slip_late) |
             OK_RX_FIELD_PUT(OK_RX_BURST_SLIPS_EARLY, burst_slip_early);
    case OK_RX_BURST_SYNC:
      return OK_RX_FIELD_PUT(OK_RX_BURST_SYNC_FOUND, burst_sync_found) |
             OK_RX_FIELD_PUT(OK_RX_BURST_SYNC_MISSED, burst_sync_missed);
    case OK_RX_SYNC_LAST:
      return sync_last;
    case OK_RX_SLIP_LATE_COUNT:
      return slip_late_count;
    case OK_RX_SLIP_EARLY_COUNT:
      return slip_early_count;
    case OK_RX_SYNC_FOUND_COUNT:
      return sync_found_count;
    case OK_RX_SYNC_MISSED_COUNT:
      return sync_missed_count;
    default:
      return 0;
  }
}

uint32_t Model::read_bank_reg(int bank, uint32_t offset) const {
  if (offset == OK_RX_BANK_REPEAT_RECIP) return repeat_recip[bank];
  if (offset == OK_RX_BANK_LTS_USED_RECIP) return lts_used_recip[bank];
  return bank_reg[bank][offset / 4];
}

uint32_t Model::recip(uint32_t divisor) {
  // nearest integer to 2^24 / d, a half rounded up
  uint64_t numerator = 1ull << 24;
  uint64_t quotient = numerator / divisor;
  uint64_t remainder = numerator % divisor;
  if (2 * remainder >= divisor) quotient++;
  return static_cast<uint32_t>(quotient);
}

uint32_t Model::rules(int bank) const {
  const uint32_t *r = bank_reg[bank];
  uint32_t log2n = OK_RX_FIELD_GET(r[OK_RX_BANK_MODE / 4], OK_RX_BANK_MODE_LOG2N);
  uint32_t constellation =
      OK_RX_FIELD_GET(r[OK_RX_BANK_MODE / 4], OK_RX_BANK_MODE_CONSTELLATION);
  uint64_t n = 1ull << log2n;
  uint64_t g = OK_RX_FIELD_GET(r[OK_RX_BANK_GUARD / 4], OK_RX_BANK_GUARD_G);
  uint64_t d = OK_RX_FIELD_GET(r[OK_RX_BANK_REPEAT / 4], OK_RX_BANK_REPEAT_D);
  uint64_t nsym = OK_RX_FIELD_GET(r[OK_RX_BANK_NSYM / 4], OK_RX_BANK_NSYM_NSYM);
  uint64_t ndata = OK_RX_FIELD_GET(r[OK_RX_BANK_NDATA / 4], OK_RX_BANK_NDATA_NDATA);
  uint64_t npilot = OK_RX_FIELD_GET(r[OK_RX_BANK_NPILOT / 4], OK_RX_BANK_NPILOT_NPILOT);
  uint64_t lts_used = OK_RX_FIELD_GET(r[OK_RX_BANK_LTS_USED / 4], OK_RX_BANK_LTS_USED_COUNT);
  uint64_t l = OK_RX_FIELD_GET(r[OK_RX_BANK_SYNC / 4], OK_RX_BANK_SYNC_L);
  uint64_t k = OK_RX_FIELD_GET(r[OK_RX_BANK_SYNC / 4], OK_RX_BANK_SYNC_K);
  uint64_t refresh = OK_RX_FIELD_GET(r[OK_RX_BANK_SYNC / 4], OK_RX_BANK_SYNC_R);
  uint64_t backoff = OK_RX_FIELD_GET(r[OK_RX_BANK_BACKOFF / 4], OK_RX_BANK_BACKOFF_BACKOFF);
  uint64_t w = OK_RX_FIELD_GET(r[OK_RX_BANK_AVG_WEIGHT / 4], OK_RX_BANK_AVG_WEIGHT_W);
  uint64_t rise = OK_RX_FIELD_GET(r[OK_RX_BANK_DET_DWELL / 4], OK_RX_BANK_DET_DWELL_RISE);
  uint64_t fall = OK_RX_FIELD_GET(r[OK_RX_BANK_DET_DWELL / 4], OK_RX_BANK_DET_DWELL_FALL);
  uint64_t timeout = OK_RX_FIELD_GET(r[OK_RX_BANK_DET_TIMEOUT / 4], OK_RX_BANK_DET_TIMEOUT_VALUE);
  uint64_t ratio = OK_RX_FIELD_GET(r[OK_RX_BANK_FIRST_PATH / 4], OK_RX_BANK_FIRST_PATH_RATIO);
  bool time_loop = OK_RX_FIELD_GET(r[OK_RX_BANK_MODE / 4], OK_RX_BANK_MODE_TIME_LOOP_EN) != 0;

  uint32_t broken = 0;
  if (!(log2n >= 6 && log2n <= 11)) broken |= OK_RX_RULE_LOG2N;
  if (!(4 * g <= n)) broken |= OK_RX_RULE_GUARD;
  if (!(d >= 16 && d <= 512)) broken |= OK_RX_RULE_REPEAT;
  if (!(d + g < n)) broken |= OK_RX_RULE_PREAMBLE_FIT;
  if (!(backoff <= g)) broken |= OK_RX_RULE_BACKOFF;
  if (!(l == 0 || (l >= 31 && l <= 255))) broken |= OK_RX_RULE_SYNC_LEN;
  if (!(k <= 64 && (l == 0 || k >= 1))) broken |= OK_RX_RULE_SYNC_PERIOD;
  if (!(l == 0 || (refresh >= 1 && refresh <= 16))) broken |= OK_RX_RULE_REFRESH;
  if (!(ndata >= 1 && ndata <= n)) broken |= OK_RX_RULE_NDATA;
  if (!(npilot <= 256 && ndata + npilot <= n)) broken |= OK_RX_RULE_NPILOT;
  if (!(constellation <= 4)) broken |= OK_RX_RULE_CONSTELLATION;
  if (!(nsym >= 1)) broken |= OK_RX_RULE_NSYM;
  if (!(w <= 5)) broken |= OK_RX_RULE_AVG_WEIGHT;
  if (!(lts_used >= 1 && lts_used <= n)) broken |= OK_RX_RULE_LTS_USED;
  if (!(rise >= 1 && fall >= 1 && timeout >= 1)) broken |= OK_RX_RULE_DWELL;
  if (!(l == 0 || (ratio >= OK_RX_SYNC_MIN_PATH_RATIO && ratio <= OK_RX_SYNC_MAX_PATH_RATIO))) {
    broken |= OK_RX_RULE_SYNC_PATH_RATIO;
  }
  if (!(l == 0 || time_loop || backoff >= 1)) broken |= OK_RX_RULE_SYNC_BACKOFF;
  return broken;
}

int Model::wait_target() const {
  if (xfer_error) return 0;
  if (xfer.access == kBankTable) {
    if (!xfer_write) return kTableReadWait;
    // an LTS entry shares its RAM word with three others, so its write reads the word first
    return xfer.table == kLts ? kLtsWriteWait : 0;
  }
  return xfer_write ? 0 : kRegReadWait;
}

ApbOut Model::apb_response(const ApbIn &in) const {
  ApbOut out;
  if (!(in.psel && in.penable && in_transfer)) return out;
  out.pready = xfer_wait == wait_target();
  if (!out.pready) return out;
  out.pslverr = xfer_error;
  if (xfer_error) {
    out.check_data = true;
    out.prdata = 0;
  } else if (xfer.access == kBankTable && !xfer_write) {
    int32_t entry = table[xfer.bank][xfer.table][xfer.index];
    out.check_data = entry >= 0;
    out.prdata = static_cast<uint32_t>(entry);
  } else if (!xfer_write) {
    out.check_data = true;
    out.prdata = xfer_rdata;
  }
  return out;
}

void Model::step(const ApbIn &apb, const StatusIn &st) {
  bool soft_reset = ctrl & OK_RX_CTRL_SOFT_RESET_MASK;

  // a refusal is decided from the state of the setup cycle
  // a transfer starts with psel in any cycle without one in progress
  bool setup = apb.psel && !in_transfer;
  Decoded setup_decoded = decode(apb.paddr);
  bool setup_error = false;
  if (setup) {
    const Decoded &d = setup_decoded;
    setup_error = d.access == kUnmapped;
    bool bank_access = d.access == kBankReg || d.access == kBankTable;
    if (bank_access && apb.pwrite && !writable(d.bank)) setup_error = true;
    if (d.access == kBankTable && !writable(d.bank)) setup_error = true;
    if (d.access == kBankTable && apb.pwrite && apb.pstrb != OK_RX_TABLE_STROBES)
      setup_error = true;
    if (d.access == kGlobal && d.offset == OK_RX_COMMIT && apb.pwrite) {
      int target = apb.pwdata & OK_RX_COMMIT_BANK_MASK;
      if (commit_busy || !stageable(state[target])) setup_error = true;
    }
  }

  // transfer completing in this cycle
  bool write_done = false;
  bool transfer_done = false;
  if (apb.psel && apb.penable && in_transfer) {
    ApbOut out = apb_response(apb);
    if (out.pready) {
      transfer_done = true;
      write_done = xfer_write && !xfer_error;
    }
  }

  // a register read samples its register in every cycle before the completing one
  bool register_read = !xfer_write && !xfer_error && (xfer.access == kGlobal || xfer.access == kBankReg);
  if (in_transfer && register_read && !transfer_done) {
    xfer_rdata = xfer.access == kGlobal ? read_global(xfer.offset) : read_bank_reg(xfer.bank, xfer.offset);
  }
  uint32_t mask = byte_mask(apb.pstrb);
  bool stage[kBanks] = {false, false};
  bool commit_start = false;
  uint32_t irq_clear = 0;
  bool counter_clear = false;
  if (write_done) {
    if (xfer.access == kBankReg) {
      if (xfer.offset != OK_RX_BANK_REPEAT_RECIP && xfer.offset != OK_RX_BANK_LTS_USED_RECIP)
        stage[xfer.bank] = true;
    } else if (xfer.access == kBankTable) {
      stage[xfer.bank] = true;
    } else if (xfer.offset == OK_RX_COMMIT) {
      commit_start = true;
    } else if (xfer.offset == OK_RX_IRQ_STATUS) {
      irq_clear = apb.pwdata & mask & OK_RX_IRQ_ALL;
    } else if (xfer.offset == OK_RX_CTRL) {
      counter_clear = (apb.pwdata & mask & OK_RX_CTRL_COUNTER_CLEAR_MASK) != 0;
    }
  }

  // commit in its last cycle
  bool commit_done = commit_busy && commit_cycle == kCommitCycles;
  bool commit_passed = false;
  uint32_t broken = 0;
  if (commit_done) {
    broken = rules(commit_bank);
    commit_passed = broken == 0;
  }

  // 1: open counts
  int count_next[kBanks];
  for (int b = 0; b < kBanks; b++) {
    bool opened = st.burst_open && st.burst_open_bank == b;
    bool closed = st.burst_close && st.burst_close_bank == b;
    count_next[b] = open[b];
    if (soft_reset) {
      count_next[b] = 0;
    } else if (opened && !closed) {
      count_next[b] = open[b] + 1;
    } else if (closed && !opened && open[b] > 0) {
      count_next[b] = open[b] - 1;
    }
  }

  // 2, 3: commit result and staging
  int next[kBanks] = {state[0], state[1]};
  for (int b = 0; b < kBanks; b++) {
    if (commit_done && commit_bank == b) {
      next[b] = commit_passed ? OK_RX_BANK_STATE_COMMITTED : OK_RX_BANK_STATE_STAGED;
    } else if (stage[b] && state[b] == OK_RX_BANK_STATE_FREE) {
      next[b] = OK_RX_BANK_STATE_STAGED;
    }
  }

  // 4: activation
  bool boundary = soft_reset || (!st.detector_busy && !st.detector_deciding && !st.burst_open);
  int candidate = -1;
  if (next[0] == OK_RX_BANK_STATE_COMMITTED) {
    candidate = 0;
  } else if (next[1] == OK_RX_BANK_STATE_COMMITTED) {
    candidate = 1;
  }
  bool activate = boundary && candidate >= 0;
  if (activate) {
    if (active_valid && active_bank != candidate) next[active_bank] = OK_RX_BANK_STATE_DRAINING;
    next[candidate] = OK_RX_BANK_STATE_ACTIVE;
  }

  // 5, 6: draining and soft reset
  for (int b = 0; b < kBanks; b++) {
    if (next[b] == OK_RX_BANK_STATE_DRAINING && count_next[b] == 0)
      next[b] = OK_RX_BANK_STATE_FREE;
    if (soft_reset && next[b] != OK_RX_BANK_STATE_ACTIVE) next[b] = OK_RX_BANK_STATE_FREE;
  }

  // interrupts and counters
  bool close_done = st.burst_close && st.burst_close_kind == OK_RX_END_KIND_DONE;
  bool close_abort = st.burst_close && st.burst_close_kind == OK_RX_END_KIND_ABORT;
  bool close_reject = st.burst_close && st.burst_close_kind == OK_RX_END_KIND_REJECT;
  uint32_t events = 0;
  if (activate) events |= OK_RX_IRQ_COMMIT_APPLIED;
  if (commit_done && !commit_passed) events |= OK_RX_IRQ_COMMIT_REFUSED;
  if (close_done) events |= OK_RX_IRQ_BURST_DONE;
  if (close_abort) events |= OK_RX_IRQ_BURST_ABORTED;
  if (close_reject) events |= OK_RX_IRQ_BURST_REJECTED;
  if (st.input_error) events |= OK_RX_IRQ_INPUT_ERROR;
  bool sync_found = st.sync_valid && st.sync_found;
  bool sync_missed = st.sync_valid && !st.sync_found;
  if (sync_missed) events |= OK_RX_IRQ_SYNC_MISSED;
  if (st.overrun) events |= OK_RX_IRQ_OVERRUN;
  irq_status = (irq_status & ~irq_clear) | events;

  // running counters: cleared first, then the event, then saturation
  auto count = [counter_clear](uint32_t &counter, bool event) {
    if (counter_clear) counter = 0;
    if (event && counter != OK_RX_COUNTER_MAX) counter++;
  };
  count(detect_count, st.burst_open);
  count(reject_count, close_reject);
  count(done_count, close_done);
  count(abort_count, close_abort);
  count(input_error_count, st.input_error);
  count(clip_events, st.clip);
  count(overrun_count, st.overrun);
  count(slip_late_count, st.slip == 1);
  count(slip_early_count, st.slip == -1);
  count(sync_found_count, sync_found);
  count(sync_missed_count, sync_missed);

  // per-burst fields restart at the hand-over
  auto burst_count = [&st](uint32_t &field, bool event) {
    if (st.timing_valid) field = 0;
    if (event && field != OK_RX_BURST_FIELD_MAX) field++;
  };
  burst_count(burst_slip_late, st.slip == 1);
  burst_count(burst_slip_early, st.slip == -1);
  burst_count(burst_sync_found, sync_found);
  burst_count(burst_sync_missed, sync_missed);
  if (st.timing_valid) {
    peak_index = st.peak_index;
    peak_magnitude = st.peak_magnitude;
  }
  if (st.loop_valid) loop_freq = st.loop_freq;
  if (st.sync_valid) {
    uint32_t shift = st.sync_found ? static_cast<uint8_t>(st.sync_shift) : 0u;
    sync_last = OK_RX_FIELD_PUT(OK_RX_SYNC_LAST_SHIFT, shift) |
                OK_RX_FIELD_PUT(OK_RX_SYNC_LAST_FOUND, st.sync_found);
  }
  power[0] = st.power[0];
  power[1] = st.power[1];
  gain = (st.gain_freeze ? OK_RX_GAIN_FREEZE_MASK : 0u) | ((uint32_t(st.gain_index) << OK_RX_GAIN_INDEX_SHIFT) & OK_RX_GAIN_INDEX_MASK);
  if (st.coarse_valid) coarse_cfo = st.coarse_freq;
  if (st.fine_valid) fine_cfo = st.fine_freq;
  if (st.timing_valid) first_path = st.first_path;
  if (st.snr_valid) {
    snr = st.snr;
    noise_var = st.noise_var;
  }
  if (st.burst_close) {
    last_burst = OK_RX_FIELD_PUT(OK_RX_LAST_BURST_BURST_ID, st.burst_close_id) |
                 OK_RX_FIELD_PUT(OK_RX_LAST_BURST_END_KIND, st.burst_close_kind) |
                 OK_RX_FIELD_PUT(OK_RX_LAST_BURST_BANK, st.burst_close_bank) |
                 OK_RX_FIELD_PUT(OK_RX_LAST_BURST_SYMBOLS, st.burst_close_symbols);
  }
  if (close_abort) {
    abort_info = OK_RX_FIELD_PUT(OK_RX_ABORT_INFO_BURST_ID, st.burst_close_id) |
                 OK_RX_FIELD_PUT(OK_RX_ABORT_INFO_SYMBOLS, st.burst_close_symbols);
  }

  // commit results
  if (commit_done) {
    if (commit_passed) {
      uint32_t d = OK_RX_FIELD_GET(bank_reg[commit_bank][OK_RX_BANK_REPEAT / 4],
                                   OK_RX_BANK_REPEAT_D);
      uint32_t used = OK_RX_FIELD_GET(bank_reg[commit_bank][OK_RX_BANK_LTS_USED / 4],
                                      OK_RX_BANK_LTS_USED_COUNT);
      repeat_recip[commit_bank] = recip(d);
      lts_used_recip[commit_bank] = recip(used);
    } else {
      cfg_error = broken | (static_cast<uint32_t>(commit_bank) << OK_RX_CFG_ERROR_BANK_SHIFT);
    }
  }
  if (commit_busy) {
    if (commit_done) {
      commit_busy = false;
    } else {
      commit_cycle++;
    }
  }

  // register writes
  if (write_done) {
    if (xfer.access == kGlobal) {
      uint32_t rw = global_rw_mask(xfer.offset);
      uint32_t *target = nullptr;
      switch (xfer.offset) {
        case OK_RX_CTRL:
          target = &ctrl;
          break;
        case OK_RX_IRQ_ENABLE:
          target = &irq_enable;
          break;
        case OK_RX_DC_CFG:
          target = &dc_cfg;
          break;
        case OK_RX_AGC_CFG:
          target = &agc_cfg;
          break;
        case OK_RX_AGC_TARGET:
          target = &agc_target;
          break;
        case OK_RX_AGC_GAIN:
          target = &agc_gain;
          break;
        case OK_RX_CLIP_CFG:
          target = &clip_cfg;
          break;
        default:
          break;
      }
      if (target) *target = ((*target & ~mask) | (apb.pwdata & mask)) & rw;
      if (commit_start) {
        commit_busy = true;
        commit_cycle = 1;
        commit_bank = apb.pwdata & OK_RX_COMMIT_BANK_MASK;
      }
    } else if (xfer.access == kBankReg) {
      uint32_t &word = bank_reg[xfer.bank][xfer.offset / 4];
      word = ((word & ~mask) | (apb.pwdata & mask)) & bank_rw_mask(xfer.offset);
    } else if (xfer.access == kBankTable) {
      table[xfer.bank][xfer.table][xfer.index] =
          static_cast<int32_t>(apb.pwdata & table_mask(xfer.table));
    }
  }

  for (int b = 0; b < kBanks; b++) {
    state[b] = next[b];
    open[b] = count_next[b];
  }
  bank_activate = activate;
  if (activate) {
    active_bank = candidate;
    active_valid = true;
  }
  last_activate = activate;
  last_commit_done = commit_done;

  // transfer sequencing
  if (setup) {
    in_transfer = true;
    xfer = setup_decoded;
    xfer_write = apb.pwrite;
    xfer_error = setup_error;
    xfer_wait = 0;
  } else if (transfer_done) {
    in_transfer = false;
  } else if (in_transfer && apb.penable && xfer_wait < wait_target()) {
    xfer_wait++;
  }
}

}  // namespace regs
