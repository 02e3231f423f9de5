#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstring>
#include <string>
#include <vector>

#include "../../../sw/ok_ofdm_rx_regs.h"
#include "../../tb/tb_signal.h"
#include "../ok_model_state.h"

namespace {

using tb::cd;

const int kRepeat = 16;
const int kBlock = 16;
const int kRise = 16;
const int kFall = 8;
const int kClearBound = 7 * kBlock + 2;
const int kGainMax = 70;
const int kBursts = 3;

uint16_t half(double value) {
  int exponent;
  std::frexp(value, &exponent);
  exponent -= 1;
  int mantissa = static_cast<int>(std::nearbyint(std::ldexp(value, 10 - exponent)));
  return static_cast<uint16_t>(((exponent + 15) << 10) | (mantissa - 1024));
}

struct Result {
  int bursts = 0;
  int failures = 0;
  int latest_clear = -1;
  int latest_detection = -1;
  int second_settlings = 0;
};

void program(okm::State &state, const tb::BurstMode &mode, int dc_shift, int hysteresis) {
  const tb::Layout &layout = mode.layout;
  uint32_t base = OK_RX_BANK_BASE(0);
  auto write = [&](uint32_t addr, uint32_t data) { state.write(addr, data); };
  write(base + OK_RX_BANK_MODE, OK_RX_FIELD_PUT(OK_RX_BANK_MODE_LOG2N, layout.log2n) |
                                    OK_RX_FIELD_PUT(OK_RX_BANK_MODE_TWO_ANT, 1) |
                                    OK_RX_FIELD_PUT(OK_RX_BANK_MODE_CONSTELLATION, mode.constellation));
  write(base + OK_RX_BANK_GUARD, mode.guard);
  write(base + OK_RX_BANK_REPEAT, mode.repeat);
  write(base + OK_RX_BANK_NSYM, mode.nsym);
  write(base + OK_RX_BANK_NDATA, layout.data_bins.size());
  write(base + OK_RX_BANK_NPILOT, layout.pilot_bins.size());
  write(base + OK_RX_BANK_LTS_USED, layout.lts_used());
  write(base + OK_RX_BANK_DET_THRESHOLD, half(0.3));
  write(base + OK_RX_BANK_DET_DWELL,
        OK_RX_FIELD_PUT(OK_RX_BANK_DET_DWELL_RISE, kRise) | OK_RX_FIELD_PUT(OK_RX_BANK_DET_DWELL_FALL, kFall));
  write(base + OK_RX_BANK_DET_MIN_POWER, 4096);
  write(base + OK_RX_BANK_DET_TIMEOUT, 2000);
  write(base + OK_RX_BANK_PEAK_QUALITY, 0x0400);
  write(base + OK_RX_BANK_FIRST_PATH,
        OK_RX_FIELD_PUT(OK_RX_BANK_FIRST_PATH_RATIO, 128) | OK_RX_FIELD_PUT(OK_RX_BANK_FIRST_PATH_SPAN, 8));
  write(base + OK_RX_BANK_LLR_SCALE, 0x100);

  std::vector<cd> lts = tb::lts_time(layout);
  uint32_t words[OK_RX_BANK_LTS_REF_WORDS] = {};
  for (uint32_t k = 0; k < OK_RX_BANK_LTS_REF_ENTRIES; k++) {
    const cd &value = lts[k % lts.size()];
    uint32_t code = (value.real() < 0 ? OK_RX_LTS_REF_NEG_RE : 0) | (value.imag() < 0 ? OK_RX_LTS_REF_NEG_IM : 0);
    words[k / 16] |= code << OK_RX_BANK_LTS_REF_SHIFT(k);
  }
  for (uint32_t w = 0; w < OK_RX_BANK_LTS_REF_WORDS; w++) write(base + OK_RX_BANK_LTS_REF_WORD(16 * w), words[w]);
  auto code = [](int part) { return part > 0 ? OK_RX_LTS_CODE_PLUS : part < 0 ? OK_RX_LTS_CODE_MINUS : OK_RX_LTS_CODE_ZERO; };
  for (int k = 0; k < mode.n(); k++) {
    write(base + OK_RX_BANK_LTS_VALUES_ENTRY(k), OK_RX_FIELD_PUT(OK_RX_LTS_VALUE_RE, code(layout.lts[k].re)) |
                                                    OK_RX_FIELD_PUT(OK_RX_LTS_VALUE_IM, code(layout.lts[k].im)));
  }
  for (size_t i = 0; i < layout.data_bins.size(); i++) {
    write(base + OK_RX_BANK_DATA_LIST_ENTRY(i), OK_RX_FIELD_PUT(OK_RX_DATA_LIST_BIN, layout.data_bins[i]));
  }
  for (size_t i = 0; i < layout.pilot_bins.size(); i++) {
    write(base + OK_RX_BANK_PILOT_LIST_ENTRY(i), OK_RX_FIELD_PUT(OK_RX_PILOT_LIST_BIN, layout.pilot_bins[i]) |
                                                    OK_RX_FIELD_PUT(OK_RX_PILOT_LIST_NEGATIVE, layout.pilot_negative[i]));
  }
  write(OK_RX_COMMIT, 0);
  if (dc_shift >= 0) {
    write(OK_RX_DC_CFG, OK_RX_FIELD_PUT(OK_RX_DC_CFG_DC_ENABLE, 1) | OK_RX_FIELD_PUT(OK_RX_DC_CFG_DC_SHIFT, dc_shift));
  }

  // reset values but for the enable, the gain range and HYSTERESIS
  write(OK_RX_AGC_GAIN, OK_RX_FIELD_PUT(OK_RX_AGC_GAIN_GAIN_INIT, tb::RfAdc::kUnityIndex) |
                            OK_RX_FIELD_PUT(OK_RX_AGC_GAIN_GAIN_MAX, kGainMax));
  write(OK_RX_AGC_CFG, (OK_RX_AGC_CFG_RESET & ~OK_RX_AGC_CFG_HYSTERESIS_MASK) |
                           OK_RX_FIELD_PUT(OK_RX_AGC_CFG_HYSTERESIS, hysteresis) |
                           OK_RX_FIELD_PUT(OK_RX_AGC_CFG_AGC_ENABLE, 1));
}

// bursts above a noise floor that the loop has settled on, so each arrives snr dB above the target
void run(int sts, int dc_shift, int hysteresis, double snr, double excess, uint64_t seed, Result &result) {
  tb::Rng rng("agc_settling", seed);
  tb::ChannelSpec spec;
  spec.snr_db = snr;
  spec.amplitude = 300.0 * std::pow(10.0, excess / 20.0);
  tb::BurstMode mode;
  mode.layout = tb::default_layout(6, rng);
  mode.constellation = 3;
  mode.repeat = kRepeat;
  mode.sts_repeats = sts;
  std::vector<cd> pattern = tb::sts_pattern(kRepeat, rng);

  std::vector<size_t> starts;
  std::vector<tb::Burst> bursts;
  size_t position = 400;
  for (int b = 0; b < kBursts; b++) {
    if (b > 0) position += 1500 + rng.below(501);
    starts.push_back(position);
    bursts.push_back(tb::make_burst(mode, pattern, rng));
    position += bursts.back().tx.size();
  }
  tb::Stream stream(position + 3000, spec);
  for (int b = 0; b < kBursts; b++) stream.add_burst(bursts[b], starts[b], rng);
  stream.add_noise(rng);

  okm::State state;
  program(state, mode, dc_shift, hysteresis);

  // the port shows a step's gain before the strobe two samples on, as at 4 cycles a sample
  tb::RfAdc rf;
  int port_gain = tb::RfAdc::kUnityIndex;
  int seen_gain = port_gain;
  std::vector<int> clear(kBursts, -1);
  std::vector<int> detection(kBursts, -1);
  std::vector<int> settled_again(kBursts, -1);
  bool settling = true;
  uint32_t detections = 0;
  int stray = 0;
  for (size_t s = 0; s < stream.size(); s++) {
    int raw[4];
    for (int a = 0; a < 2; a++) rf.convert(stream.at(a, s), raw[2 * a], raw[2 * a + 1]);
    rf.set_index(seen_gain);
    seen_gain = port_gain;
    rf.step();
    state.accept(raw[0], raw[1], raw[2], raw[3]);
    port_gain = state.frontend.gain;

    int burst = -1;
    for (int b = 0; b < kBursts; b++) {
      if (s >= starts[b] && s < starts[b] + bursts[b].lts_start) burst = b;
    }
    bool now_settling = state.frontend.unsettled;
    if (burst >= 0 && settling && !now_settling && clear[burst] < 0) {
      clear[burst] = static_cast<int>(s + 1 - starts[burst]);
    }
    if (burst >= 0 && !settling && now_settling && clear[burst] >= 0 && detection[burst] < 0 &&
        settled_again[burst] < 0) {
      settled_again[burst] = static_cast<int>(s + 1 - starts[burst]);
      result.second_settlings++;
    }
    settling = now_settling;
    if (state.regs.detect_count != detections) {
      detections = state.regs.detect_count;
      if (burst >= 0 && detection[burst] < 0) {
        detection[burst] = static_cast<int>(s - starts[burst]);
      } else {
        stray++;
      }
    }
  }

  // the coarse estimate needs D + F samples of the training after the detection
  int detection_bound = sts * kRepeat - kRepeat - kFall;
  bool ok = stray == 0 && state.regs.done_count == kBursts && state.regs.abort_count == 0;
  for (int b = 0; b < kBursts; b++) {
    ok &= clear[b] >= 0 && clear[b] <= kClearBound && detection[b] >= 0 && detection[b] <= detection_bound;
    // the wider band keeps a settled loop still until the detection
    if (hysteresis > 0) ok &= settled_again[b] < 0;
    result.latest_clear = std::max(result.latest_clear, clear[b]);
    result.latest_detection = std::max(result.latest_detection, detection[b]);
  }
  result.bursts += kBursts;
  if (!ok) {
    result.failures++;
    std::printf("FAIL sts %d snr %.0f excess %.0f seed %llu:", sts, snr, excess, static_cast<unsigned long long>(seed));
    for (int b = 0; b < kBursts; b++) {
      std::printf(" burst %d clear %d detection %d settled again %d,", b, clear[b], detection[b], settled_again[b]);
    }
    std::printf(" stray %d DONE_COUNT %u ABORT_COUNT %u\n", stray, state.regs.done_count, state.regs.abort_count);
  }
}

// a level that settles within the deadband and then sits on its edge, as in unit.frontend's deadband case
bool deadband_edge(int hysteresis) {
  okm::State state;
  // the input does not follow the gain here, so every step on the edge raises it once more
  state.write(OK_RX_AGC_GAIN, OK_RX_FIELD_PUT(OK_RX_AGC_GAIN_GAIN_INIT, 20) |
                                  OK_RX_FIELD_PUT(OK_RX_AGC_GAIN_GAIN_MAX, 127));
  state.write(OK_RX_AGC_CFG, (OK_RX_AGC_CFG_RESET & ~OK_RX_AGC_CFG_HYSTERESIS_MASK) |
                                 OK_RX_FIELD_PUT(OK_RX_AGC_CFG_HYSTERESIS, hysteresis) |
                                 OK_RX_FIELD_PUT(OK_RX_AGC_CFG_AGC_ENABLE, 1));
  double target = OK_RX_AGC_TARGET_RESET / 512.0;

  // a constant input below the target by the given dB, one block at a time, with the DC removal off
  auto blocks = [&](double below, int count) {
    int amplitude = static_cast<int>(std::lround(std::sqrt(std::pow(10.0, (target - below) / 10.0))));
    int first = state.frontend.gain;
    for (int s = 0; s < count * kBlock; s++) state.accept(amplitude, 0, 0, 0);
    return state.frontend.gain != first;
  };

  // settle, then three blocks at a time on the edge, then well outside the wider band
  bool settled_still = !blocks(3.25, 12) || !blocks(3.25, 12);
  bool cleared = !state.frontend.unsettled;
  bool edge_step = false;
  for (int round = 0; round < 4; round++) {
    edge_step |= blocks(3.75, 3);
    edge_step |= blocks(3.25, 3);
  }
  bool far_step = blocks(6.5, 4);
  bool ok = settled_still && cleared && (hysteresis == 0 ? edge_step : !edge_step) && far_step;
  std::printf("deadband edge, HYSTERESIS %d: settled %d, flag clear %d, step on the edge %d, step 6.5 dB off %d: %s\n",
              hysteresis, settled_still, cleared, edge_step, far_step, ok ? "as specified" : "wrong");
  return ok;
}

}  // namespace

int main(int argc, char **argv) {
  int sts = 10;
  int dc_shift = -1;
  int hysteresis = 0;
  for (int i = 1; i < argc; i++) {
    if (std::strncmp(argv[i], "+hysteresis=", 12) == 0) hysteresis = std::atoi(argv[i] + 12);
    if (std::strncmp(argv[i], "+sts=", 5) == 0) sts = std::atoi(argv[i] + 5);
    if (std::strncmp(argv[i], "+dc_shift=", 10) == 0) dc_shift = std::atoi(argv[i] + 10);
  }
  if (std::strcmp(argv[argc - 1], "+deadband_edge") == 0) {
    bool ok = deadband_edge(0) && deadband_edge(2);
    std::printf("%s\n", ok ? "PASS" : "FAIL");
    return ok ? 0 : 1;
  }
  Result result;
  for (int snr = 15; snr <= 45; snr += 5) {
    for (int excess : {7, 13, 20, 30}) {
      for (uint64_t seed = 1; seed <= 3; seed++) run(sts, dc_shift, hysteresis, snr, excess, 100 * seed + excess, result);
    }
  }
  std::printf("%d bursts of %d repeats, HYSTERESIS %d, latest settling clear at sample %d (bound %d), latest detection "
              "%d, second settlings before the detection %d\n",
              result.bursts, sts, hysteresis, result.latest_clear, kClearBound, result.latest_detection,
              result.second_settlings);
  std::printf("MEASURE agc_short_settings_latest_clear %d\n", result.latest_clear);
  std::printf("MEASURE agc_short_settings_latest_detection %d\n", result.latest_detection);
  std::printf("MEASURE agc_second_settlings %d\n", result.second_settlings);
  std::printf("%s\n", result.failures == 0 ? "PASS" : "FAIL");
  return result.failures == 0 ? 0 : 1;
}
