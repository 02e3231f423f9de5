#pragma once

#include <complex>
#include <cstdint>
#include <memory>
#include <vector>

namespace okm {

struct Beat {
  uint64_t data;
  uint8_t keep;
  bool last;
  uint32_t user;
};

struct State;

class Receiver {
 public:
  Receiver();
  ~Receiver();
  Receiver(const Receiver &) = delete;
  Receiver &operator=(const Receiver &) = delete;

  // register writes and samples must arrive in port order
  void apb_write(uint32_t addr, uint32_t data);
  uint32_t apb_read(uint32_t addr);
  void sample(int i0, int q0, int i1, int q1);

  // index of the next accepted pair, given before the first pair after a reset and a multiple of 4
  void preset_sample_index(uint32_t index);
  // the sync job of word `word` (counted from 0 in the burst) of burst burst_id reads an overwritten sample
  void poison_sync_word(uint8_t burst_id, int word);
  // tap changes sent on cir with a nonzero value since construction, a measure of what reached the store
  long sync_changes_sent() const;
  bool pop_beat(Beat &beat);
  bool pop_symbol(std::vector<std::complex<double>> &equalized);

 private:
  std::unique_ptr<State> state_;
};

}  // namespace okm
