#pragma once

#include <complex>
#include <cstdint>
#include <deque>
#include <stdexcept>
#include <string>
#include <vector>

#include "ok_model.h"

namespace okm {

struct Cint {
  int64_t re = 0;
  int64_t im = 0;
};

[[noreturn]] void unsupported(const std::string &what);

// integer helpers
int64_t floor_shift(int64_t value, int shift);
int64_t round_shift(int64_t value, int shift);
int64_t saturate(int64_t value, int bits);
int msb(uint64_t value);

// binary16
bool fp16_is_nan(uint16_t a);
double fp16_value(uint16_t a);
uint16_t fp16_round(double exact);
uint16_t fp16_add(uint16_t a, uint16_t b);
uint16_t fp16_mul(uint16_t a, uint16_t b);
uint16_t fp16_from_fixed(int64_t value, int exponent);
uint16_t fp16_saturate(uint16_t a);
int64_t fp16_to_fixed(uint16_t a, int frac, int width);

// vectoring cordic
struct Polar {
  int64_t angle;
  int64_t mag;
};
Polar cordic(int64_t x, int64_t y, int in_width, int angle_width, int iterations, int xy_guard = 4,
             int angle_guard = 4);

// settings of one configuration bank
struct Mode {
  int log2n = 0;
  bool two_ant = false;
  int constellation = 0;
  bool smooth_en = false;
  bool freq_loop_en = false;
  bool time_loop_en = false;
  int guard = 0;
  int repeat = 0;
  int nsym = 0;
  int ndata = 0;
  int npilot = 0;
  int lts_used = 0;
  int sync_len = 0;
  int sync_period = 0;
  int sync_refresh = 0;
  int backoff = 0;
  uint16_t det_threshold = 0;
  int rise_dwell = 0;
  int fall_dwell = 0;
  uint32_t min_power = 0;
  int fall_timeout = 0;
  uint32_t peak_quality = 0;
  int first_path_ratio = 0;
  int first_path_span = 0;
  int smooth_coef[4] = {0, 0, 0, 0};
  int avg_weight = 0;
  int sync_change_shift = 0;
  uint32_t sync_quality = 0;
  int loop_gain[4] = {0, 0, 0, 0};
  uint32_t llr_scale = 0;
  uint32_t repeat_recip = 0;
  uint32_t lts_used_recip = 0;
  uint32_t lts_ref[4] = {0, 0, 0, 0};
  std::vector<uint8_t> lts_values = std::vector<uint8_t>(2048, 0);
  std::vector<uint16_t> data_list = std::vector<uint16_t>(2048, 0);
  std::vector<uint16_t> pilot_list = std::vector<uint16_t>(256, 0);
  std::vector<uint16_t> sync_matrix = std::vector<uint16_t>(1024, 0);
  uint32_t sync_chips[8] = {0, 0, 0, 0, 0, 0, 0, 0};
  bool sync_on() const { return sync_len != 0 && sync_period != 0; }
  int n() const { return 1 << log2n; }
};

// fft
std::vector<Cint> fft_transform(const std::vector<Cint> &input, int log2n);

// derotator
Cint derotate(const Cint &x, uint32_t phase);

// fine timing
struct SearchResult {
  bool accept = false;
  uint32_t first_path = 0;
  uint32_t peak_index = 0;
  uint64_t peak_magnitude = 0;
};
SearchResult lts_search(const std::vector<Cint> samples[2], uint32_t c0, const Mode &mode);
// search window: candidate 0 is this many samples before the fall, and a first path past the limit
// is taken as copy 2
uint32_t search_offset(const Mode &mode);
uint32_t first_path_limit(const Mode &mode);
uint32_t fine_window(const Mode &mode);
// a sync word's shift and refresh take effect from data symbol m + sync_slot(mode) after the word
int sync_slot(const Mode &mode);
constexpr int kSyncDeadZone = 2;
constexpr int kSyncPreTaps = 2;
constexpr int kSyncLanes = 4;
constexpr uint32_t kRearmLead = 16;

// first sample after the ring word that holds sample index - 1
inline uint32_t after_ring_word(uint32_t index) { return (index + 3) & ~3u; }
struct SyncResult {
  bool found = false;
  bool confirmed = false;
  int shift = 0;
  int first = 0;
  int reference = 0;
  int peak_lag = 0;
  uint64_t peak_magnitude = 0;
  Cint taps[2][32];
};
// distance is the search's peak less its first path for the word's burst (0 for none), and a poisoned
// job is answered as a word not found
SyncResult sync_search(const std::vector<Cint> samples[2], const Mode &mode, int distance, bool poisoned = false);

// coarse frequency
bool coarse_frequency(const std::vector<Cint> &taken, const std::vector<bool> &checks, uint32_t span,
                      int fall_dwell, int repeat, uint32_t repeat_recip, int32_t &word);

// fine frequency
int32_t fine_frequency(const Cint &z, int32_t coarse, int log2n);

// channel estimator
struct ChannelEstimator {
  std::vector<uint32_t> copy_store = std::vector<uint32_t>(2 * 2048, 0);
  std::vector<uint16_t> working = std::vector<uint16_t>(4 * 2048, 0);
  uint16_t noise_var = 0;
  uint16_t snr = 0;
  void copy1(const std::vector<Cint> bins[2], const Mode &mode);
  void copy2(const std::vector<Cint> bins[2], const Mode &mode);

  // sync words of the current burst
  bool word_seen = false;
  uint8_t word_burst = 0;
  int word_count = 0;
  int refresh_period = 1;
  int average_shift = 0;
  int change_shift = 0;
  int64_t average[2][32][2] = {};
  int64_t sent[2][32][2] = {};
  bool tracked[32] = {};
  int word_phase = 0;
  long changes_sent = 0;
  bool sync_word(const Cint taps[2][32], uint8_t burst_id, const Mode &mode, Cint change[2][32]);
  void refresh(const std::vector<Cint> bins[2]);
};
Cint phasor(int index);

// pilot tracker
struct Correction {
  int32_t cpe = 0;
  int32_t slope = 0;
  bool reliable = false;
};
struct Pilot {
  int freq;
  Cint value;
};
Correction track_pilots(const std::vector<Pilot> &pilots, int log2n);
struct LoopUpdate {
  uint32_t step = 0;
  int slip = 0;
};
struct LoopState {
  bool started = false;
  int64_t ref = 0;
  int64_t phase = 0;
  int64_t integral = 0;
  int64_t freq = 0;
  int64_t delay = 0;
  int64_t rate = 0;
  int64_t issued = 0;
  int last_slip = 0;
  LoopUpdate update(const Correction &correction, const Mode &mode);
};

// equalizer
struct Equalizer {
  uint32_t llr_scale = 0;
  uint16_t noise_var = 0;
  int k_shift = 0;
  int64_t k_mantissa = 0;
  bool noise_zero = false;
  void latch(uint32_t scale, uint16_t variance);
  void equalize(const Cint y[2], const uint16_t h[4], bool two_ant, Cint &x, uint32_t &weight) const;
};
int64_t reciprocal(int64_t value);
Cint correct_phase(const Cint &x, int freq, const Correction &correction);

// demapper
uint64_t demap(const Cint &symbol, uint32_t weight, int constellation);
int constellation_bits(int constellation);

// packer
Beat pack_beat(uint64_t lanes, int constellation, bool last, uint8_t burst_id, int symbol, bool last_symbol);

}  // namespace okm
