#include <algorithm>
#include <cmath>
#include <cstdlib>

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

  // acq.busy reaches the front end a few cycles after the detection sample and falls after the re-arm
  // pulse, so the estimate is frozen from the next sample on and thaws from the sample after the pulse,
  // which is exact only at the input rate where those delays stay within one sample period
  bool frozen = detector.state != kSearch && !(rearm_pending && static_cast<int32_t>(n - thaw_sample) >= 0);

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

  // AGC step of this sample; the detector sees the settling flag from before it
  agc_step(clipped, frozen);

  // power over blocks of 2^k samples, published one sample late
  if (fe.level_pending) {
    regs.power[0] = fe.pending_level[0];
    regs.power[1] = fe.pending_level[1];
    fe.level_pending = false;
  }
  fe.stage2_valid = fe.stage1_valid;
  fe.stage2_clean = fe.stage1_clean;
  fe.stage2_clip = fe.stage1_clip;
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
    fe.stage1_valid = true;
    fe.stage1_clean = fe.block_clean && !fe.dirty_before;
    fe.stage1_clip = fe.clip_count != 0 && fe.clips_next >= fe.clip_count;
    fe.block_clean = true;
    fe.clips = 0;
  } else {
    fe.block_count++;
    fe.stage1_valid = false;
    fe.block_clean = fe.block_clean && !fe.dirty_before;
    fe.clips = fe.clips_next;
  }
}

void State::agc_step(bool clipped, bool frozen) {
  Frontend &fe = frontend;
  bool enable = regs.agc_cfg & OK_RX_AGC_CFG_AGC_ENABLE_MASK;
  int settle = (regs.agc_cfg & OK_RX_AGC_CFG_SETTLE_MASK) >> OK_RX_AGC_CFG_SETTLE_SHIFT;
  int deadband = (regs.agc_cfg & OK_RX_AGC_CFG_DEADBAND_MASK) >> OK_RX_AGC_CFG_DEADBAND_SHIFT;
  int hysteresis = (regs.agc_cfg & OK_RX_AGC_CFG_HYSTERESIS_MASK) >> OK_RX_AGC_CFG_HYSTERESIS_SHIFT;
  int step_max = (regs.agc_cfg & OK_RX_AGC_CFG_STEP_MAX_MASK) >> OK_RX_AGC_CFG_STEP_MAX_SHIFT;
  int target = (regs.agc_target & OK_RX_AGC_TARGET_TARGET_MASK) >> OK_RX_AGC_TARGET_TARGET_SHIFT;
  int init = (regs.agc_gain & OK_RX_AGC_GAIN_GAIN_INIT_MASK) >> OK_RX_AGC_GAIN_GAIN_INIT_SHIFT;
  int low = (regs.agc_gain & OK_RX_AGC_GAIN_GAIN_MIN_MASK) >> OK_RX_AGC_GAIN_GAIN_MIN_SHIFT;
  int high = (regs.agc_gain & OK_RX_AGC_GAIN_GAIN_MAX_MASK) >> OK_RX_AGC_GAIN_GAIN_MAX_SHIFT;
  int clip_step = (regs.clip_cfg & OK_RX_CLIP_CFG_CLIP_STEP_MASK) >> OK_RX_CLIP_CFG_CLIP_STEP_SHIFT;

  if (fe.gain < 0) fe.gain = init;
  fe.settling_seen = enable && fe.unsettled;
  fe.dirty_before = fe.settle != 0;
  if (fe.stage2_valid && enable && !frozen) {
    int level = static_cast<int>(std::max(regs.power[0], regs.power[1]));
    int d = static_cast<int>(std::floor((target - level + 256) / 512.0));
    // a settled loop holds until the level leaves the wider band
    int band = fe.unsettled ? deadband : deadband + hysteresis;
    int step = 0;
    if (fe.stage2_clip) {
      step = -clip_step;
    } else if (fe.stage2_clean && std::abs(d) > band) {
      step = std::abs(d) > step_max ? (d < 0 ? -step_max : step_max) : d;
    }
    int wanted = std::max(std::min(fe.gain + step, high), low);
    if (wanted != fe.gain) {
      fe.gain = wanted;
      fe.settle = settle;
      fe.unsettled = true;
    } else {
      if (fe.dirty_before) fe.settle--;
      fe.unsettled = !fe.stage2_clean;
    }
  } else if (fe.dirty_before) {
    fe.settle--;
  }
  if (!enable) {
    fe.gain = init;
    fe.unsettled = true;
  }
  fe.clip_count = (regs.clip_cfg & OK_RX_CLIP_CFG_CLIP_COUNT_MASK) >> OK_RX_CLIP_CFG_CLIP_COUNT_SHIFT;
  fe.clips_next = clipped && fe.clips < 15 ? fe.clips + 1 : fe.clips;
}

}  // namespace okm
