#include "../../sw/ok_ofdm_rx_regs.h"
#include "ok_model_state.h"

namespace okm {

namespace {

uint32_t field(uint32_t value, uint32_t mask, uint32_t shift) { return (value & mask) >> shift; }

#define GET(reg, name) field(regs[OK_RX_BANK_##reg / 4], OK_RX_BANK_##reg##_##name##_MASK, OK_RX_BANK_##reg##_##name##_SHIFT)

// writable bits of each bank register, by word offset
uint32_t bank_mask(uint32_t offset) {
  switch (offset) {
    case OK_RX_BANK_MODE:
      return 0x771F;
    case OK_RX_BANK_GUARD:
    case OK_RX_BANK_REPEAT:
    case OK_RX_BANK_BACKOFF:
      return 0x3FF;
    case OK_RX_BANK_NSYM:
    case OK_RX_BANK_DET_THRESHOLD:
    case OK_RX_BANK_DET_TIMEOUT:
    case OK_RX_BANK_PEAK_QUALITY:
    case OK_RX_BANK_LLR_SCALE:
    case OK_RX_BANK_LOOP_GAIN:
      return 0xFFFF;
    case OK_RX_BANK_NDATA:
    case OK_RX_BANK_LTS_USED:
      return 0xFFF;
    case OK_RX_BANK_NPILOT:
      return 0x1FF;
    case OK_RX_BANK_SYNC:
      return 0x1F7FFF;
    case OK_RX_BANK_DET_DWELL:
      return 0x03FF03FF;
    case OK_RX_BANK_DET_MIN_POWER:
    case OK_RX_BANK_SMOOTH_COEF:
      return 0xFFFFFFFF;
    case OK_RX_BANK_FIRST_PATH:
      return 0x03FF00FF;
    case OK_RX_BANK_AVG_WEIGHT:
      return 0xF7;
    case OK_RX_BANK_SYNC_QUALITY:
      return 0xFFFF;
    default:
      return 0;
  }
}

uint32_t reciprocal_of(uint32_t divisor) {
  uint64_t quotient = (uint64_t(1) << 25) / divisor;
  return static_cast<uint32_t>((quotient + 1) >> 1);
}

}  // namespace

Mode BankStore::decode() const {
  Mode mode;
  mode.log2n = GET(MODE, LOG2N);
  mode.two_ant = GET(MODE, TWO_ANT);
  mode.constellation = GET(MODE, CONSTELLATION);
  mode.smooth_en = GET(MODE, SMOOTH_EN);
  mode.freq_loop_en = GET(MODE, FREQ_LOOP_EN);
  mode.time_loop_en = GET(MODE, TIME_LOOP_EN);
  mode.guard = GET(GUARD, G);
  mode.repeat = GET(REPEAT, D);
  mode.nsym = GET(NSYM, NSYM);
  mode.ndata = GET(NDATA, NDATA);
  mode.npilot = GET(NPILOT, NPILOT);
  mode.lts_used = GET(LTS_USED, COUNT);
  mode.sync_len = GET(SYNC, L);
  mode.sync_period = GET(SYNC, K);
  mode.sync_refresh = GET(SYNC, R);
  mode.backoff = GET(BACKOFF, BACKOFF);
  mode.det_threshold = static_cast<uint16_t>(GET(DET_THRESHOLD, VALUE));
  mode.rise_dwell = GET(DET_DWELL, RISE);
  mode.fall_dwell = GET(DET_DWELL, FALL);
  mode.min_power = regs[OK_RX_BANK_DET_MIN_POWER / 4];
  mode.fall_timeout = GET(DET_TIMEOUT, VALUE);
  mode.peak_quality = GET(PEAK_QUALITY, VALUE);
  mode.first_path_ratio = GET(FIRST_PATH, RATIO);
  mode.first_path_span = GET(FIRST_PATH, SPAN);
  uint32_t coef = regs[OK_RX_BANK_SMOOTH_COEF / 4];
  for (int i = 0; i < 4; i++) mode.smooth_coef[i] = (coef >> (8 * i)) & 0xFF;
  mode.avg_weight = GET(AVG_WEIGHT, W);
  mode.sync_change_shift = GET(AVG_WEIGHT, CHANGE);
  mode.sync_quality = GET(SYNC_QUALITY, VALUE);
  uint32_t gain = regs[OK_RX_BANK_LOOP_GAIN / 4];
  for (int i = 0; i < 4; i++) mode.loop_gain[i] = (gain >> (4 * i)) & 0xF;
  mode.llr_scale = GET(LLR_SCALE, VALUE);
  mode.repeat_recip = regs[OK_RX_BANK_REPEAT_RECIP / 4];
  mode.lts_used_recip = regs[OK_RX_BANK_LTS_USED_RECIP / 4];
  for (int i = 0; i < 4; i++) mode.lts_ref[i] = lts_ref[i];
  mode.lts_values = lts_values;
  mode.data_list = data_list;
  mode.pilot_list = pilot_list;
  mode.sync_matrix = sync_matrix;
  for (int i = 0; i < 8; i++) mode.sync_chips[i] = sync_chips[i];
  return mode;
}

bool State::writable(int bank) const {
  int state = regs.bank[bank].state;
  return state == kFree || state == kStaged;
}

void State::write(uint32_t addr, uint32_t data) {
  addr &= 0x1FFFC;

  // global registers
  if (addr < OK_RX_BANK0_BASE) {
    switch (addr) {
      case OK_RX_CTRL: {
        bool was = regs.ctrl & 1;
        regs.ctrl = data & OK_RX_CTRL_SOFT_RESET_MASK;
        if (data & OK_RX_CTRL_COUNTER_CLEAR_MASK) {
          for (uint32_t *counter : {&regs.detect_count, &regs.reject_count, &regs.done_count, &regs.abort_count,
                                    &regs.clip_events, &regs.overrun_count, &regs.slip_late_count,
                                    &regs.slip_early_count, &regs.sync_found_count, &regs.sync_missed_count}) {
            *counter = 0;
          }
        }
        if (regs.ctrl & 1) soft_reset();
        if (was && !(regs.ctrl & 1)) try_activate();
        break;
      }
      case OK_RX_COMMIT:
        commit(data & 1);
        break;
      case OK_RX_IRQ_STATUS:
        regs.irq_status &= ~data;
        break;
      case OK_RX_IRQ_ENABLE:
        regs.irq_enable = data & OK_RX_IRQ_ALL;
        break;
      case OK_RX_DC_CFG:
        regs.dc_cfg = data & 0xF1;
        break;
      case OK_RX_AGC_CFG:
        regs.agc_cfg = data & 0xFFFFFFF1;
        break;
      case OK_RX_AGC_TARGET:
        regs.agc_target = data & 0xFFFF;
        break;
      case OK_RX_AGC_GAIN:
        regs.agc_gain = data & 0x007F7F7F;
        break;
      case OK_RX_CLIP_CFG:
        regs.clip_cfg = data & 0x0F0F07FF;
        break;
      default:
        break;
    }
    return;
  }
  if (addr >= 0x18000) return;

  // configuration banks, refused while locked
  int bank = addr >= OK_RX_BANK1_BASE ? 1 : 0;
  uint32_t offset = addr - OK_RX_BANK_BASE(bank);
  BankStore &store = regs.bank[bank];
  if (!writable(bank)) return;
  bool mapped = true;
  if (offset <= OK_RX_BANK_LOOP_GAIN) {
    store.regs[offset / 4] = data & bank_mask(offset);
  } else if (offset == OK_RX_BANK_REPEAT_RECIP || offset == OK_RX_BANK_LTS_USED_RECIP) {
    return;
  } else if (offset == OK_RX_BANK_SYNC_QUALITY) {
    store.regs[offset / 4] = data & bank_mask(offset);
  } else if (offset >= OK_RX_BANK_LTS_REF && offset < OK_RX_BANK_LTS_REF + 16) {
    store.lts_ref[(offset - OK_RX_BANK_LTS_REF) / 4] = data;
  } else if (offset >= OK_RX_BANK_SYNC_CHIPS && offset < OK_RX_BANK_SYNC_CHIPS + 32) {
    uint32_t word = (offset - OK_RX_BANK_SYNC_CHIPS) / 4;
    store.sync_chips[word] = word == 7 ? data & 0x7FFFFFFF : data;
  } else if (offset >= 0x2000 && offset < 0x4000) {
    store.lts_values[(offset - 0x2000) / 4] = data & 0xF;
  } else if (offset >= 0x4000 && offset < 0x6000) {
    store.data_list[(offset - 0x4000) / 4] = data & 0x7FF;
  } else if (offset >= 0x6000 && offset < 0x6400) {
    store.pilot_list[(offset - 0x6000) / 4] = data & 0xFFF;
  } else if (offset >= 0x7000 && offset < 0x8000) {
    store.sync_matrix[(offset - 0x7000) / 4] = data & 0xFFFF;
  } else {
    mapped = false;
  }
  if (mapped && store.state == kFree) store.state = kStaged;
}

uint32_t State::read(uint32_t addr) {
  addr &= 0x1FFFC;
  if (addr < OK_RX_BANK0_BASE) {
    switch (addr) {
      case OK_RX_ID:
        return OK_RX_ID_RESET;
      case OK_RX_CTRL:
        return regs.ctrl;
      case OK_RX_BANK_STATUS: {
        uint32_t value = 0;
        for (int b = 0; b < 2; b++) {
          value |= uint32_t(regs.bank[b].state) << (4 * b);
          value |= uint32_t(writable(b)) << (12 + b);
          value |= uint32_t(regs.bank[b].open & 0xF) << (16 + 4 * b);
        }
        value |= uint32_t(regs.active_bank) << 8;
        value |= uint32_t(regs.active_valid) << 9;
        return value;
      }
      case OK_RX_CFG_ERROR:
        return regs.cfg_error;
      case OK_RX_IRQ_STATUS:
        return regs.irq_status;
      case OK_RX_IRQ_ENABLE:
        return regs.irq_enable;
      case OK_RX_DC_CFG:
        return regs.dc_cfg;
      case OK_RX_AGC_CFG:
        return regs.agc_cfg;
      case OK_RX_AGC_TARGET:
        return regs.agc_target;
      case OK_RX_AGC_GAIN:
        return regs.agc_gain;
      case OK_RX_CLIP_CFG:
        return regs.clip_cfg;
      case OK_RX_DETECT_COUNT:
        return regs.detect_count;
      case OK_RX_REJECT_COUNT:
        return regs.reject_count;
      case OK_RX_DONE_COUNT:
        return regs.done_count;
      case OK_RX_ABORT_COUNT:
        return regs.abort_count;
      case OK_RX_INPUT_ERROR_COUNT:
        unsupported("INPUT_ERROR_COUNT, because the model sees accepted samples only");
      case OK_RX_CLIP_EVENTS:
        return regs.clip_events;
      case OK_RX_COARSE_CFO:
        return regs.coarse_cfo;
      case OK_RX_FINE_CFO:
        return regs.fine_cfo;
      case OK_RX_FIRST_PATH:
        return regs.first_path;
      case OK_RX_SNR:
        return regs.snr;
      case OK_RX_NOISE_VAR:
        return regs.noise_var;
      case OK_RX_LAST_BURST:
        return regs.last_burst;
      case OK_RX_ABORT_INFO:
        return regs.abort_info;
      case OK_RX_POWER0:
        return regs.power[0];
      case OK_RX_POWER1:
        return regs.power[1];
      case OK_RX_IRQ_MASKED:
        return regs.irq_status & regs.irq_enable;
      case OK_RX_OVERRUN_COUNT:
        return regs.overrun_count;
      case OK_RX_PEAK_INDEX:
        return regs.peak_index;
      case OK_RX_PEAK_MAGNITUDE:
        return regs.peak_magnitude;
      case OK_RX_LOOP_FREQ:
        return regs.loop_freq;
      case OK_RX_BURST_SLIPS:
        return regs.burst_late | (regs.burst_early << 16);
      case OK_RX_BURST_SYNC:
        return regs.burst_found | (regs.burst_missed << 16);
      case OK_RX_SYNC_LAST:
        return regs.sync_last;
      case OK_RX_SLIP_LATE_COUNT:
        return regs.slip_late_count;
      case OK_RX_SLIP_EARLY_COUNT:
        return regs.slip_early_count;
      case OK_RX_SYNC_FOUND_COUNT:
        return regs.sync_found_count;
      case OK_RX_SYNC_MISSED_COUNT:
        return regs.sync_missed_count;
      default:
        return 0;
    }
  }
  if (addr >= 0x18000) return 0;

  int bank = addr >= OK_RX_BANK1_BASE ? 1 : 0;
  uint32_t offset = addr - OK_RX_BANK_BASE(bank);
  const BankStore &store = regs.bank[bank];
  if (offset <= OK_RX_BANK_SYNC_QUALITY) return store.regs[offset / 4];
  if (offset >= OK_RX_BANK_LTS_REF && offset < OK_RX_BANK_LTS_REF + 16) return store.lts_ref[(offset - 0x80) / 4];
  if (offset >= OK_RX_BANK_SYNC_CHIPS && offset < OK_RX_BANK_SYNC_CHIPS + 32) {
    return store.sync_chips[(offset - 0xA0) / 4];
  }
  if (offset < 0x2000 || !writable(bank)) return 0;
  if (offset < 0x4000) return store.lts_values[(offset - 0x2000) / 4];
  if (offset < 0x6000) return store.data_list[(offset - 0x4000) / 4];
  if (offset < 0x6400) return store.pilot_list[(offset - 0x6000) / 4];
  if (offset >= 0x7000) return store.sync_matrix[(offset - 0x7000) / 4];
  return 0;
}

void State::commit(int bank) {
  BankStore &store = regs.bank[bank];
  if (!writable(bank)) return;

  const uint32_t *r = store.regs.data();
  uint32_t log2n = r[0] & 0xF;
  uint64_t n = uint64_t(1) << log2n;
  uint32_t g = r[1] & 0x3FF, d = r[2] & 0x3FF, nsym = r[3] & 0xFFFF, ndata = r[4] & 0xFFF, npilot = r[5] & 0x1FF;
  uint32_t lts_used = r[6] & 0xFFF, sync = r[7], backoff = r[8] & 0x3FF, dwell = r[10];
  uint32_t length = sync & 0xFF, period = (sync >> 8) & 0x7F, refresh = (sync >> 16) & 0x1F;
  uint32_t constellation = (r[0] >> 8) & 7, weight = r[16] & 7;
  uint32_t broken = 0;
  if (log2n < 6 || log2n > 11) broken |= OK_RX_RULE_LOG2N;
  if (4 * uint64_t(g) > n) broken |= OK_RX_RULE_GUARD;
  if (d < 16 || d > 512) broken |= OK_RX_RULE_REPEAT;
  if (!(uint64_t(d) + g < n)) broken |= OK_RX_RULE_PREAMBLE_FIT;
  if (backoff > g) broken |= OK_RX_RULE_BACKOFF;
  if (!(length == 0 || (length >= 31 && length <= 255))) broken |= OK_RX_RULE_SYNC_LEN;
  if (!(period <= 64 && (length == 0 || period >= 1))) broken |= OK_RX_RULE_SYNC_PERIOD;
  if (length != 0 && (refresh < 1 || refresh > 16)) broken |= OK_RX_RULE_REFRESH;
  if (ndata < 1 || ndata > n) broken |= OK_RX_RULE_NDATA;
  if (npilot > 256 || uint64_t(ndata) + npilot > n) broken |= OK_RX_RULE_NPILOT;
  if (constellation > 4) broken |= OK_RX_RULE_CONSTELLATION;
  if (nsym < 1) broken |= OK_RX_RULE_NSYM;
  if (weight > 5) broken |= OK_RX_RULE_AVG_WEIGHT;
  if (lts_used < 1 || lts_used > n) broken |= OK_RX_RULE_LTS_USED;
  uint32_t timeout = r[12] & 0xFFFF;
  if ((dwell & 0x3FF) < 1 || ((dwell >> 16) & 0x3FF) < 1 || timeout < 1) broken |= OK_RX_RULE_DWELL;
  uint32_t ratio = r[OK_RX_BANK_FIRST_PATH / 4] & 0xFF;
  bool time_loop = (r[0] >> 14) & 1;
  if (length != 0 && (ratio < OK_RX_SYNC_MIN_PATH_RATIO || ratio > OK_RX_SYNC_MAX_PATH_RATIO)) {
    broken |= OK_RX_RULE_SYNC_PATH_RATIO;
  }
  if (length != 0 && !time_loop && backoff == 0) broken |= OK_RX_RULE_SYNC_BACKOFF;

  if (broken) {
    regs.cfg_error = broken | (uint32_t(bank) << 31);
    regs.irq_status |= OK_RX_IRQ_COMMIT_REFUSED;
    store.state = kStaged;
    return;
  }
  store.regs[OK_RX_BANK_REPEAT_RECIP / 4] = reciprocal_of(d);
  store.regs[OK_RX_BANK_LTS_USED_RECIP / 4] = reciprocal_of(lts_used);
  store.state = kCommitted;
  try_activate();
}

void State::try_activate(bool wait_over) {
  bool idle = wait_over || detector.state == kSearch;
  if (!(regs.ctrl & 1) && !idle) return;
  for (int b = 0; b < 2; b++) {
    if (regs.bank[b].state != kCommitted) continue;
    if (regs.active_valid && regs.active_bank != b) {
      BankStore &old = regs.bank[regs.active_bank];
      old.state = old.open == 0 ? kFree : kDraining;
    }
    regs.bank[b].state = kActive;
    regs.active_bank = b;
    regs.active_valid = true;
    regs.irq_status |= OK_RX_IRQ_COMMIT_APPLIED;
    break;
  }
}

void State::close_burst(int bank, uint8_t id, int kind, int symbols) {
  // the next sync word starts a new burst even when its burst id has wrapped to this one's
  chest.word_seen = false;
  BankStore &store = regs.bank[bank];
  if (store.open > 0) store.open--;
  if (store.state == kDraining && store.open == 0) store.state = kFree;
  if (kind == kEndDone) {
    bump(regs.done_count);
    regs.irq_status |= OK_RX_IRQ_BURST_DONE;
  } else if (kind == kEndAbort) {
    bump(regs.abort_count);
    regs.irq_status |= OK_RX_IRQ_BURST_ABORTED;
    regs.abort_info = id | (uint32_t(symbols & 0xFFFF) << 16);
  } else {
    bump(regs.reject_count);
    regs.irq_status |= OK_RX_IRQ_BURST_REJECTED;
  }
  regs.last_burst = id | (uint32_t(kind) << 8) | (uint32_t(bank) << 10) | (uint32_t(symbols & 0xFFFF) << 16);
}

void State::soft_reset() {
  for (int b = 0; b < 2; b++) {
    regs.bank[b].open = 0;
    if (regs.bank[b].state != kActive && regs.bank[b].state != kCommitted) regs.bank[b].state = kFree;
  }
  frontend = Frontend();
  detector = Detector();
  burst_open = false;
  rearm_pending = false;
  late = LateRearm();
  burst = BurstPlan();
  chest.word_seen = false;
  beats.clear();
  symbols.clear();
  try_activate();
  for (int b = 0; b < 2; b++) {
    if (regs.bank[b].state != kActive) regs.bank[b].state = kFree;
  }
}

}  // namespace okm
