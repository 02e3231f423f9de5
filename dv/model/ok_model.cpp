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
