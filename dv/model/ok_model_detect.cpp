#include "../../sw/ok_ofdm_rx_regs.h"
#include "ok_model_state.h"

namespace okm {

namespace {

Cint lag_product(const Cint &a, const Cint &b) { return {a.re * b.re + a.im * b.im, a.im * b.re - a.re * b.im}; }

// 4 |P|^2 >= thr R^2 in binary16 after a block exponent taken from R
bool plateau(const Cint &p, int64_t r, uint16_t threshold) {
  int x = 6 - msb(static_cast<uint64_t>(r));
  uint16_t a = fp16_from_fixed(p.re, x + 1);
  uint16_t b = fp16_from_fixed(p.im, x + 1);
  uint16_t rr = fp16_from_fixed(r, x);
  uint16_t lhs = fp16_add(fp16_mul(a, a), fp16_mul(b, b));
  uint16_t rhs = fp16_mul(threshold, fp16_mul(rr, rr));
  if (fp16_is_nan(rhs)) return false;
  return (rhs & 0x8000) || (lhs & 0x7FFF) >= (rhs & 0x7FFF);
}

}  // namespace

void State::detect(uint32_t n) {
  Detector &det = detector;
  const BankStore &active = regs.bank[regs.active_bank];
  int repeat = (active.regs[OK_RX_BANK_REPEAT / 4] & OK_RX_BANK_REPEAT_D_MASK);
  bool two_ant = active.regs[0] & OK_RX_BANK_MODE_TWO_ANT_MASK;
  if (repeat != det.repeat || two_ant != det.two_ant) {
    det.repeat = repeat;
    det.two_ant = two_ant;
    det.restart = true;
  }

  // moving sums
  int d = det.repeat;
  Cint total;
  int64_t energy = 0;
  for (int a = 0; a < 2; a++) {
    const Cint &now = frontend.at(a, n);
    int64_t power = now.re * now.re + now.im * now.im;
    if (det.restart) {
      det.p[a] = Cint{};
      det.r[a] = power;
    } else {
      int warm = det.warm + 1;
      const Cint &one = frontend.at(a, n - d);
      const Cint &two = frontend.at(a, n - 2 * d);
      if (warm >= d) {
        Cint add = lag_product(now, one);
        det.p[a].re += add.re;
        det.p[a].im += add.im;
      }
      det.r[a] += power;
      if (warm >= 2 * d) {
        Cint drop = lag_product(one, two);
        det.p[a].re -= drop.re;
        det.p[a].im -= drop.im;
        det.r[a] -= two.re * two.re + two.im * two.im;
      }
    }
    if (a == 0 || det.two_ant) {
      total.re += det.p[a].re;
      total.im += det.p[a].im;
      energy += det.r[a];
    }
  }
  if (det.restart) det.restart_index = n;
  det.warm = det.restart ? 0 : std::min(det.warm + 1, 2 * d);
  det.restart = false;

  // plateau test
  uint32_t min_power = active.regs[OK_RX_BANK_DET_MIN_POWER / 4];
  uint16_t threshold = active.regs[OK_RX_BANK_DET_THRESHOLD / 4] & 0xFFFF;
  uint32_t dwell = active.regs[OK_RX_BANK_DET_DWELL / 4];
  int rise_dwell = std::max<int>(dwell & 0x3FF, 1);
  int fall_dwell = std::max<int>((dwell >> 16) & 0x3FF, 1);
  int timeout = std::max<int>(active.regs[OK_RX_BANK_DET_TIMEOUT / 4] & 0xFFFF, 1);

  // a sample still warming up counts as failing, so it clears the rise count
  bool pass = det.warm >= 2 * d && regs.active_valid && energy != 0 && static_cast<uint64_t>(energy) >= min_power &&
              plateau(total, energy, threshold) && !stale_at_late_rearm();

  if (pass && !det.passing) det.pass_start = n;
  det.passing = pass;

  // coarse terms every D samples from the detection, and the plateau test D samples after each,
  // which decides whether the term is kept
  if (burst_open && burst.phase == BurstPlan::kWaitFall && burst.collecting) {
    uint32_t since = n - burst.detect_index;
    if (since % static_cast<uint32_t>(burst.mode.repeat) == 0) {
      if (since != 0 && burst.checks.size() < 64) burst.checks.push_back(pass);
      if (burst.terms.size() < 64) burst.terms.push_back(total);
    }
  }

  // decision
  if (det.state == kSearch) {
    // a sample taken while the AGC settles, or decided while the ACTIVE bank has its most bursts open,
    // never counts towards a rise
    bool full = regs.active_valid && regs.bank[regs.active_bank].open == kOpenMax;
    bool rising = pass && !frontend.settling_seen && !full;
    det.rise = rising ? std::min(det.rise + 1, 1023) : 0;
    if (det.rise >= rise_dwell && !burst_open) {
      det.state = kPlateau;
      det.fall = 0;
      det.age = 0;
      burst_open = true;
      burst = BurstPlan();
      burst.id = det.next_id++;
      burst.bank = regs.active_bank;
      burst.mode = regs.bank[burst.bank].decode();
      burst.detect_index = n;
      burst.terms.push_back(total);
      det.detections.push_back(n);
      det.last_pass_start = det.pass_start;
      regs.bank[burst.bank].open++;
      bump(regs.detect_count);
    }
  } else if (det.state == kPlateau) {
    det.age = std::min(det.age + 1, 65535);
    det.fall = pass ? 0 : std::min(det.fall + 1, 1023);
    if (det.fall >= fall_dwell) {
      det.state = kHold;
      burst.c0 = n - search_offset(burst.mode);
      int32_t word = 0;
      bool estimate = coarse_frequency(burst.terms, burst.checks, n - burst.detect_index,
                                       std::max(burst.mode.fall_dwell, 1), burst.mode.repeat,
                                       burst.mode.repeat_recip, word);
      burst.collecting = false;
      if (estimate) {
        burst.coarse = word;
        regs.coarse_cfo = static_cast<uint32_t>(burst.coarse);
        burst.phase = BurstPlan::kWaitSearch;
      } else {
        // no kept term: a coarse rejection, with its re-arm sample 48 samples after the fall
        burst_open = false;
        close_burst(burst.bank, burst.id, kEndReject, 0);
        rearm_at(n + 48, after_ring_word(n + 48));
      }
    } else if (det.age >= timeout) {
      det.state = kHold;
      burst.collecting = false;
      burst_open = false;
      close_burst(burst.bank, burst.id, kEndReject, 0);
      rearm_at(n + 1, n + 1);
    }
  }
}

}  // namespace okm
