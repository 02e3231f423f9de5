#include "ok_model.h"

#include <stdexcept>
#include <string>

#include "ok_model_state.h"

namespace okm {

void State::accept(int i0, int q0, int i1, int q1) {
  if (regs.ctrl & 1) return;
  uint32_t n = frontend.index++;
  frontend.accepted++;
  int raw[4] = {i0, q0, i1, q1};
  front_end(n, raw);
  detect(n);
  advance_plan(n);
  if (rearm_pending && static_cast<int32_t>(n - rearm_sample) >= 0) rearm();
  if (late.active) resume_late(n + 1);
}

Receiver::Receiver() : state_(new State()) {}

Receiver::~Receiver() = default;

void Receiver::apb_write(uint32_t addr, uint32_t data) { state_->write(addr, data); }

uint32_t Receiver::apb_read(uint32_t addr) { return state_->read(addr); }

void Receiver::sample(int i0, int q0, int i1, int q1) { state_->accept(i0, q0, i1, q1); }

void Receiver::preset_sample_index(uint32_t index) {
  Frontend &frontend = state_->frontend;
  if (frontend.accepted != 0) throw std::runtime_error("sample index preset after the first sample");
  if (index % 4 != 0) throw std::runtime_error("sample index preset " + std::to_string(index) + " not a multiple of 4");
  frontend.index = index;
}

void Receiver::poison_sync_word(uint8_t burst_id, int word) { state_->poisoned_words.emplace_back(burst_id, word); }

long Receiver::sync_changes_sent() const { return state_->chest.changes_sent; }

bool Receiver::pending_search(uint32_t &c0, uint32_t &resume) const {
  const State &state = *state_;
  if (!state.burst_open || state.burst.phase != BurstPlan::kWaitSearch) return false;
  c0 = state.burst.c0;
  resume = state.search_rearm(state.burst) + kRearmLead;
  return true;
}

uint32_t Receiver::resume_index() const {
  const std::vector<uint32_t> &resumes = state_->detector.resumes;
  return resumes.empty() ? 0 : resumes.back();
}

uint32_t Receiver::restart_index() const { return state_->detector.restart_index; }

void Receiver::last_detection(uint32_t &detect_index, uint32_t &pass_start) const {
  const std::vector<uint32_t> &detections = state_->detector.detections;
  detect_index = detections.empty() ? 0 : detections.back();
  pass_start = state_->detector.last_pass_start;
}

std::vector<uint32_t> Receiver::resume_indices() const { return state_->detector.resumes; }

std::vector<uint32_t> Receiver::detect_indices() const { return state_->detector.detections; }

void Receiver::late_rearm(uint32_t index, uint32_t decided, uint32_t restart) {
  State &state = *state_;
  if (static_cast<int32_t>(decided - index) < 0 || static_cast<int32_t>(restart - index) < 0) {
    throw std::runtime_error("late re-arm at " + std::to_string(index) + " resumes before its index");
  }
  if (!state.rearm_pending || state.rearm_sample + 1 != index ||
      static_cast<int32_t>(state.frontend.index - state.rearm_sample) > 0) {
    throw std::runtime_error("late re-arm at " + std::to_string(index) + " given for no re-arm to come");
  }
  state.late = LateRearm();
  state.late.given = true;
  state.late.index = index;
  state.late.decided = decided;
  state.late.restart = restart;
}

bool Receiver::rearm_scheduled(uint32_t &index) const {
  if (!state_->rearm_pending) return false;
  index = state_->rearm_sample + 1;
  return true;
}

uint32_t Receiver::next_sample_index() const { return state_->frontend.index; }

bool Receiver::plan_end_corrections(PlanCorrections &corrections) const {
  if (!state_->rearm_pending || !state_->rearm_at_plan_end) return false;
  corrections = state_->plan_end;
  return true;
}

void Receiver::move_rearm(uint32_t index) {
  State &state = *state_;
  if (!state.rearm_pending || !state.rearm_at_plan_end || state.late.given ||
      static_cast<int32_t>(index - 1 - state.frontend.index) < 0) {
    throw std::runtime_error("plan end re-arm moved to " + std::to_string(index) + " after sample " +
                             std::to_string(state.frontend.index) + " or with none to come");
  }
  state.rearm_sample = index - 1;
  state.rearm_at_plan_end = false;
}

int Receiver::agc_gain() const {
  const State &state = *state_;
  if (state.frontend.gain >= 0) return state.frontend.gain;
  return static_cast<int>((state.regs.agc_gain & OK_RX_AGC_GAIN_GAIN_INIT_MASK) >> OK_RX_AGC_GAIN_GAIN_INIT_SHIFT);
}

void Receiver::hold_end_markers(bool held) {
  State &state = *state_;
  state.markers_held = held;
  while (!held && !state.held_closes.empty()) {
    HeldClose close = state.held_closes.front();
    state.held_closes.pop_front();
    state.close_burst(close.bank, close.id, close.kind, close.symbols);
  }
}

bool Receiver::pop_beat(Beat &beat) {
  if (state_->beats.empty()) return false;
  beat = state_->beats.front();
  state_->beats.pop_front();
  return true;
}

bool Receiver::pop_symbol(std::vector<std::complex<double>> &equalized) {
  if (state_->symbols.empty()) return false;
  equalized = std::move(state_->symbols.front());
  state_->symbols.pop_front();
  return true;
}

}  // namespace okm
