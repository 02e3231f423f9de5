#include <cmath>

#include "../../sw/ok_ofdm_rx_regs.h"
#include "ok_model_state.h"

namespace okm {

namespace {

uint32_t power_level(uint64_t mean) {
  if (mean == 0) return 0;
  int p = msb(mean);
  int f = static_cast<int>((mean * 64) >> p) - 64;
  double te = std::floor(512.0 * 10.0 * std::log10(2.0) * p + 0.5);
  double tf = std::floor(512.0 * 10.0 * std::log10(1.0 + f / 64.0) + 0.5);
  return static_cast<uint32_t>(te + tf);
}

}  // namespace

void State::front_end(uint32_t n, const int raw[4]) {
  Frontend &fe = frontend;
  bool enable = regs.dc_cfg & OK_RX_DC_CFG_DC_ENABLE_MASK;
  int shift = (regs.dc_cfg & OK_RX_DC_CFG_DC_SHIFT_MASK) >> OK_RX_DC_CFG_DC_SHIFT_SHIFT;

  // acq.busy reaches the front end a few cycles after the detection sample, so the estimate is
  // frozen from the next sample on, which is exact only at the input rate where that delay
  // stays within one sample period
  bool frozen = detector.state != kSearch;

  // clipping on the raw input
  int level = regs.clip_cfg & OK_RX_CLIP_CFG_CLIP_LEVEL_MASK;
  bool two_ant = regs.bank[regs.active_bank].regs[0] & OK_RX_BANK_MODE_TWO_ANT_MASK;
  bool clipped = false;
  for (int part = 0; part < (two_ant ? 4 : 2); part++) {
    if (raw[part] >= level || raw[part] <= -level) clipped = true;
  }
  if (clipped) bump(regs.clip_events);

  // dc removal
  int64_t out[4];
  for (int part = 0; part < 4; part++) {
    int64_t x = (part >= 2 && !two_ant) ? 0 : raw[part];
    if (!enable) fe.dc[part] = 0;
    int64_t e = x * 65536 - fe.dc[part];
    out[part] = saturate(floor_shift(e + 32768, 16), 12);
    if (enable && !frozen) fe.dc[part] += floor_shift(e, shift);
  }
  fe.ring[0][n & (Frontend::kDepth - 1)] = {out[0], out[1]};
  fe.ring[1][n & (Frontend::kDepth - 1)] = {out[2], out[3]};

  // power over blocks of 2^k samples, published one sample late
  if (fe.level_pending) {
    regs.power[0] = fe.pending_level[0];
    regs.power[1] = fe.pending_level[1];
    fe.level_pending = false;
  }
  int log2 = (regs.agc_cfg & OK_RX_AGC_CFG_POWER_LOG2_MASK) >> OK_RX_AGC_CFG_POWER_LOG2_SHIFT;
  if (log2 < 2) log2 = 2;
  uint32_t block = 1u << log2;
  for (int a = 0; a < 2; a++) fe.block_sum[a] += static_cast<uint64_t>(out[2 * a] * out[2 * a] + out[2 * a + 1] * out[2 * a + 1]);
  if (fe.block_count >= block - 1) {
    for (int a = 0; a < 2; a++) {
      uint64_t mean = std::min<uint64_t>(fe.block_sum[a] >> log2, (1u << 24) - 1);
      fe.pending_level[a] = power_level(mean);
      fe.block_sum[a] = 0;
    }
    fe.level_pending = true;
    fe.block_count = 0;
  } else {
    fe.block_count++;
  }
}

}  // namespace okm
