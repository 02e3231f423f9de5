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

// timing corrections of one burst against its plan end with none
struct PlanCorrections {
  struct Word {
    int after;
    int slot;
    int shift;
  };
  uint32_t layout_end = 0;
  std::vector<int> decided;  // by data symbol, less the shift of the word whose slot it is
  std::vector<Word> words;   // found words with a nonzero shift and a data symbol at their slot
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
  // acquisition events for tests that place stimulus around them: the search start c0 of a burst waiting for
  // its search with the first sample decided after a rejection of it, the first sample decided after the
  // latest re-arm, the latest restart of the detector sums, and the latest detection with the first sample of
  // the run of passing plateau tests that led to it
  bool pending_search(uint32_t &c0, uint32_t &resume) const;
  uint32_t resume_index() const;
  uint32_t restart_index() const;
  void last_detection(uint32_t &detect_index, uint32_t &pass_start) const;
  std::vector<uint32_t> resume_indices() const;
  std::vector<uint32_t> detect_indices() const;
  // a re-arm that the back end held past the live beat of the sample before its resume index (burst detector
  // chapter, Re-arm): the detector decides from sample `decided` on and a bank activated at the re-arm is in
  // force from sample `restart`, both at or after `index`; given before sample index - 1 is passed in
  void late_rearm(uint32_t index, uint32_t decided, uint32_t restart);
  // the resume index of a re-arm that the model has scheduled and not yet reached, and the index of the next sample
  bool rearm_scheduled(uint32_t &index) const;
  uint32_t next_sample_index() const;
  // the corrections of the burst whose plan end scheduled the coming re-arm, false for any other re-arm
  bool plan_end_corrections(PlanCorrections &corrections) const;
  // that re-arm resumes at `index` instead, given before sample index - 1 is passed in
  void move_rearm(uint32_t index);
  // the AGC gain after the step of the last sample passed in
  int agc_gain() const;
  // end markers held at the stream output: closes wait in order with their counts, counters and interrupts,
  // and are all applied when the hold is cleared
  void hold_end_markers(bool held);
  bool pop_beat(Beat &beat);
  bool pop_symbol(std::vector<std::complex<double>> &equalized);

 private:
  std::unique_ptr<State> state_;
};

}  // namespace okm
