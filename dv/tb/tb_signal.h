#pragma once

#include <complex>
#include <cstdint>
#include <string>
#include <vector>

namespace tb {

using cd = std::complex<double>;

// splitmix64 with a Box-Muller normal, so streams are the same on every host
class Rng {
 public:
  Rng(const std::string &name, uint64_t seed);
  uint64_t next();
  double uniform();
  int below(int limit);
  double normal();
  cd complex_normal(double variance);

 private:
  uint64_t state_;
  bool have_spare_ = false;
  double spare_ = 0.0;
};

void fft(std::vector<cd> &data, bool inverse);

int constellation_bits(int constellation);
cd map_point(int constellation, uint32_t label);

// ternary LTS code of one bin: re and im each -1, 0 or +1
struct LtsValue {
  int re = 0;
  int im = 0;
};

struct Layout {
  int log2n = 6;
  std::vector<int> data_bins;
  std::vector<int> pilot_bins;
  std::vector<bool> pilot_negative;
  std::vector<LtsValue> lts;  // N entries
  int lts_used() const;
};

Layout default_layout(int log2n, Rng &rng);
void fill_lts(Layout &layout, Rng &rng);  // a non-zero LTS value on every bin

struct BurstMode {
  Layout layout;
  bool two_ant = true;
  int constellation = 4;
  int guard = 16;
  int repeat = 16;
  int sts_repeats = 10;
  int nsym = 8;
  // +-1 sync word of sync_chips.size() chips after every sync_period-th data symbol but the last
  std::vector<int> sync_chips;
  int sync_period = 0;
  double chip_amplitude = 1.0;
  // word sync_jump_word arrives sync_jump samples late (zeros before it) or early (the symbol before it cut short)
  int sync_jump = 0;
  int sync_jump_word = -1;
  int sync_return_word = -1;  // a late jump undone at this word, the symbol before it cut short
  int sync_blank_word = -1;  // sent as silence, so it is missed
  // from word sync_delay_word on, the rest of the burst arrives sync_delay samples late (fractional)
  double sync_delay = 0.0;
  int sync_delay_word = -1;
  int n() const { return 1 << layout.log2n; }
  int sync_words() const {
    return sync_chips.empty() || sync_period == 0 ? 0 : (nsym - 1) / sync_period;
  }
};

struct Burst {
  BurstMode mode;
  std::vector<cd> tx;                          // baseband, unit data power
  std::vector<std::vector<uint32_t>> labels;   // [symbol][data entry]
  std::vector<std::vector<cd>> points;         // [symbol][data entry]
  int lts_start = 0;                           // first sample of LTS copy 1
  std::vector<int> symbol_end;                 // last sample of each data symbol
  std::vector<int> sync_start;                 // first chip of each sync word
};

std::vector<int> random_chips(int length, Rng &rng);

std::vector<cd> sts_pattern(int repeat, Rng &rng);
std::vector<cd> lts_time(const Layout &layout);
Burst make_burst(const BurstMode &mode, const std::vector<cd> &sts, Rng &rng);

struct ChannelSpec {
  int taps = 4;
  double snr_db = 30.0;
  double cfo = 0.0;        // subcarrier spacings
  double sco_ppm = 0.0;
  double amplitude = 300.0;  // RMS per antenna at the ADC for 0 dB gain
  double drift = 0.0;        // turn of the channel towards a second draw over one burst, in radians
  std::vector<cd> fixed_taps;  // used on both antennas, each with its own phase, instead of a draw
  double cfo_step = 0.0;     // subcarrier spacings added from sample cfo_step_at of each burst on
  long cfo_step_at = -1;     // -1: from the end of the second LTS copy
  double rise_from = -1.0;   // the last fixed tap grows from this share of itself to all of it over a burst
  double rise_start = 0.0;   // share of the burst that passes before it starts to grow
};

// received stream of both antennas at the ADC input, before gain
class Stream {
 public:
  Stream(size_t length, const ChannelSpec &spec);
  void add_burst(const Burst &burst, size_t start, Rng &rng);
  void add_burst(const Burst &burst, size_t start, Rng &rng, double cfo);
  void add_noise(Rng &rng);
  // the received samples of one stretch, noise included, repeated further on
  void repeat(size_t from, size_t to, size_t length);
  // an extra carrier over samples from to to - 1, with the phase back at zero at sample to
  void turn(size_t from, size_t to, double cycles_per_sample);
  void set(int antenna, size_t index, const cd &value) { antenna_[antenna][index] = value; }
  size_t size() const { return antenna_[0].size(); }
  const cd &at(int antenna, size_t index) const { return antenna_[antenna][index]; }
  std::vector<std::vector<cd>> last_taps;

 private:
  ChannelSpec spec_;
  std::vector<cd> antenna_[2];
};

// gain_index to linear gain at 1 dB a step, applied after a settle time
class RfAdc {
 public:
  static constexpr int kUnityIndex = 40;
  explicit RfAdc(int settle_samples = 8) : settle_(settle_samples) {}
  void set_index(int index);
  void convert(const cd &in, int &i, int &q);  // once per sample and antenna
  void step();                                 // once per sample
  long clips = 0;

 private:
  int settle_;
  int index_ = kUnityIndex;
  int pending_ = kUnityIndex;
  int countdown_ = 0;
};

}  // namespace tb
