#include "../../sw/ok_ofdm_rx_regs.h"
#include "ok_model_state.h"

namespace okm {

namespace {

bool arrived(uint32_t newest, uint32_t index) { return static_cast<int32_t>(newest - index) >= 0; }

enum Job { kCopy1 = -2, kCopy2 = -1 };

uint32_t data_window(const BurstPlan &plan, int job);

int mode_symbols(const BurstPlan &plan) { return plan.mode.nsym; }

// a sync word follows data symbol m, never the last one
bool word_after(const Mode &mode, int m) { return mode.sync_on() && (m + 1) % mode.sync_period == 0 && m < mode.nsym - 1; }

uint32_t sync_start(const BurstPlan &plan, int m) {
  const Mode &mode = plan.mode;
  return data_window(plan, m) + static_cast<uint32_t>(mode.backoff) + static_cast<uint32_t>(mode.n()) - 16;
}

uint32_t data_window(const BurstPlan &plan, int job) {
  const Mode &mode = plan.mode;
  uint32_t size = static_cast<uint32_t>(mode.n());
  uint32_t m = static_cast<uint32_t>(job);
  uint32_t sync = mode.sync_on() ? (m / mode.sync_period) * mode.sync_len : 0;
  return plan.first_path + 2 * size + m * (size + mode.guard) + mode.guard - static_cast<uint32_t>(mode.backoff) + sync +
         static_cast<uint32_t>(plan.slips);
}

uint32_t phase_at(const BurstPlan &plan, uint32_t index) {
  return plan.anchor_phase + plan.anchor_freq * (index - plan.anchor);
}

// fine anchor at the start of copy 1, continuous with the coarse anchor at the first path
void start_data(BurstPlan &plan) {
  uint32_t first = plan.first_path;
  uint32_t backoff = static_cast<uint32_t>(plan.mode.backoff);
  plan.anchor_freq = static_cast<uint32_t>(plan.coarse) + static_cast<uint32_t>(plan.fine);
  plan.anchor_phase = static_cast<uint32_t>(plan.coarse) * (first - plan.c0) - plan.anchor_freq * backoff;
  plan.anchor = first - backoff;
  plan.slips = 0;
  plan.updates.clear();
  plan.applied = 1;
  plan.shifts.assign(mode_symbols(plan) + 2, 0);
  plan.words.assign(mode_symbols(plan) + 2, 0);
  plan.taken_shift = 0;
  plan.sync_pending = false;
  plan.slot = sync_slot(plan.mode);
  plan.refreshes.clear();
  plan.final_words.clear();
  plan.loops = LoopState();
  plan.corrections = PlanCorrections();
  plan.corrections.decided.assign(mode_symbols(plan), 0);
}

}  // namespace

// loop update of symbol job - 2 and the word decided at job, in force from the moved window of job,
// returning the slip applied. A found word sets the correction it measured against its own placement and
// replaces the slip, unless the timing loop is on and the two lie within one sample of each other. A
// found word with no shift leaves the window to the slip. The slip after a taken word is dropped when it
// moves the windows the way the word did, as it answers the move the word has already corrected.
int State::apply_update(int job) {
  BurstPlan &plan = burst;
  const Mode &mode = plan.mode;
  const LoopUpdate &update = plan.updates[job - 2];
  int before = plan.slips;
  int slip = mode.time_loop_en ? update.slip : 0;
  if (slip * plan.taken_shift > 0) slip = 0;
  int planned = plan.slips + slip;
  bool take = plan.words[job] == 2 && (!mode.time_loop_en || std::abs(plan.shifts[job] - planned) >= 2);
  plan.taken_shift = take ? plan.shifts[job] - plan.slips : 0;
  if (plan.words[job] != 0) report_word(plan.words[job] >= 2, plan.taken_shift);
  if (take) slip = 0;
  plan.slips = take ? plan.shifts[job] : planned;

  // a found word with a shift counts from its result on, so its slot adds only the rest
  int decided = plan.slips - before;
  for (const PlanCorrections::Word &word : plan.corrections.words) {
    if (word.slot == job) decided -= word.shift;
  }
  plan.corrections.decided[job] = decided;

  uint32_t window = data_window(plan, job);
  plan.anchor_phase = phase_at(plan, window);
  plan.anchor = window;
  if (mode.freq_loop_en) plan.anchor_freq += update.step;
  plan.applied = job;
  return slip;
}

void State::report_word(bool found, int shift) {
  regs.sync_last = (static_cast<uint32_t>(shift) & 0xFF) | (uint32_t(found) << 8);
  if (found) {
    bump(regs.sync_found_count);
    bump(regs.burst_found, 0xFFFF);
  } else {
    bump(regs.sync_missed_count);
    bump(regs.burst_missed, 0xFFFF);
    regs.irq_status |= OK_RX_IRQ_SYNC_MISSED;
  }
}

uint32_t search_offset(const Mode &mode) {
  int margin = std::min(mode.repeat, (mode.n() - mode.repeat - mode.guard) / 4);
  return static_cast<uint32_t>(mode.repeat + mode.fall_dwell + margin);
}

// smallest j >= 2 whose data symbol m + j ends after the word's correlation, product, set and refresh job
int sync_slot(const Mode &mode) {
  if (!mode.sync_on()) return 2;
  int needed = 182 + (1024 / kSyncLanes + 110) / 4 + mode.sync_len / 4 + (mode.n() << (mode.two_ant ? 1 : 0)) / 4;
  int j = 2;
  while (j * (mode.n() + mode.guard) + (j - 1) / mode.sync_period * mode.sync_len < needed) j++;
  return j;
}

// samples of copy 2 in the fine sum, all of it but at 2,048 points, where copy 1 must still pass its
// start check when it is read after the estimate
uint32_t fine_window(const Mode &mode) {
  int antennas = mode.two_ant ? 1 : 0;
  int room = 3880 - ((mode.n() << antennas) + 64) / 4 - mode.n() - mode.backoff;
  return static_cast<uint32_t>(std::min(mode.n(), 32 * (room / 32)));
}

uint32_t first_path_limit(const Mode &mode) {
  int margin = std::min(mode.repeat, (mode.n() - mode.repeat - mode.guard) / 4);
  return static_cast<uint32_t>((mode.guard + mode.repeat + margin + mode.n()) / 2);
}

void State::rearm() {
  if (late.given && late.index == frontend.index) {
    // the detector stays in its wait until the late pulse, and resumes as the testbench measured it
    late.given = false;
    late.active = true;
    detector.resumes.push_back(late.decided);
    detector.rise = 0;
    burst_open = false;
    rearm_pending = false;
    resume_late(frontend.index);
    return;
  }
  detector.resumes.push_back(frontend.index);
  detector.state = kSearch;
  detector.rise = 0;
  burst_open = false;
  rearm_pending = false;
  try_activate();
}

// after a late re-arm the decisions and the bank change each start at their own sample, and the samples
// decided ahead of a bank change are stale
void State::resume_late(uint32_t next) {
  if (!late.decided_reached && next == late.decided) {
    late.decided_reached = true;
    detector.state = kSearch;
    detector.rise = 0;
  }
  if (!late.restart_reached && next == late.restart) {
    late.restart_reached = true;
    try_activate(true);
  }
  if (late.decided_reached && late.restart_reached) late.active = false;
}

bool State::stale_at_late_rearm() const {
  if (!late.active || late.restart_reached) return false;
  for (const BankStore &bank : regs.bank) {
    if (bank.state == kCommitted) return true;
  }
  return false;
}

// every re-arm names the first sample decided after it, REARM_LEAD past the burst's re-arm sample, and a
// bank activated there is in force from that sample on; the front end thaws earlier, from the sample after
// the re-arm pulse
void State::rearm_at(uint32_t index, uint32_t thaw) {
  rearm_pending = true;
  rearm_at_plan_end = false;
  rearm_sample = index + kRearmLead - 1;
  thaw_sample = thaw;
}

uint32_t State::search_rearm(const BurstPlan &plan) const {
  return plan.c0 + static_cast<uint32_t>(plan.mode.n()) + 95;
}

void State::advance_plan(uint32_t n) {
  if (!burst_open) return;
  BurstPlan &plan = burst;
  const Mode &mode = plan.mode;
  uint32_t size = static_cast<uint32_t>(mode.n());

  // lts search on coarse-derotated samples
  if (plan.phase == BurstPlan::kWaitSearch) {
    if (!arrived(n, plan.c0 + size + 62)) return;
    std::vector<Cint> search[2];
    for (int a = 0; a < 2; a++) {
      search[a].resize(size + 63);
      uint32_t phase = 0;
      for (uint32_t i = 0; i < size + 63; i++) {
        if (a == 0 || mode.two_ant) search[a][i] = derotate(frontend.at(a, plan.c0 + i), phase);
        phase += static_cast<uint32_t>(plan.coarse);
      }
    }
    SearchResult result = lts_search(search, plan.c0, mode);
    if (!result.accept || result.first_path - plan.c0 > first_path_limit(mode)) {
      close_burst(plan.bank, plan.id, kEndReject, 0);
      burst_open = false;
      rearm_at(search_rearm(plan), after_ring_word(search_rearm(plan)));
      return;
    }
    plan.first_path = result.first_path;
    plan.search_distance = static_cast<int>(result.peak_index - result.first_path);
    regs.first_path = result.first_path;
    regs.peak_index = result.peak_index;
    regs.peak_magnitude = static_cast<uint32_t>(result.peak_magnitude);
    regs.burst_late = 0;
    regs.burst_early = 0;
    regs.burst_found = 0;
    regs.burst_missed = 0;
    plan.phase = BurstPlan::kRunning;
    plan.next_job = kCopy1;
  }
  if (plan.phase != BurstPlan::kRunning) return;

  uint32_t s1 = plan.first_path;
  uint32_t backoff = static_cast<uint32_t>(mode.backoff);

  // fine frequency from the lag-N product over the first W samples of copy 2
  uint32_t window = fine_window(mode);
  if (!plan.fine_done && arrived(n, s1 + size + window - 1)) {
    Cint z;
    for (int a = 0; a < (mode.two_ant ? 2 : 1); a++) {
      for (uint32_t i = 0; i < window; i++) {
        const Cint &now = frontend.at(a, s1 + size + i);
        const Cint &old = frontend.at(a, s1 + i);
        z.re += now.re * old.re + now.im * old.im;
        z.im += now.im * old.re - now.re * old.im;
      }
    }
    plan.fine = fine_frequency(z, plan.coarse, mode.log2n);
    plan.fine_done = true;
    regs.fine_cfo = static_cast<uint32_t>(plan.fine);
  }

  // fft jobs in plan order
  while (true) {
    int job = plan.next_job;
    if (job >= mode.nsym) break;
    uint32_t window;
    if (job == kCopy1) {
      window = s1 - backoff;
      if (!plan.fine_done) break;
    } else if (job == kCopy2) {
      window = s1 + size - backoff;
    } else {
      if (!plan.refreshes.empty() && plan.refreshes.front().before == job) run_refresh();
      if (plan.sync_pending) {
        uint32_t start = sync_start(plan, plan.sync_symbol);
        if (!arrived(n, start + static_cast<uint32_t>(mode.sync_len) + 62)) break;
        run_sync(start);
        plan.sync_pending = false;
      }
      if (job >= 2 && plan.applied < job) {
        int slip = apply_update(job);
        if (slip > 0) {
          bump(regs.slip_late_count);
          bump(regs.burst_late, 0xFFFF);
        } else if (slip < 0) {
          bump(regs.slip_early_count);
          bump(regs.burst_early, 0xFFFF);
        }
      }
      window = data_window(plan, job);
    }
    if (!arrived(n, window + size - 1)) break;
    run_job(job, window);
    if (job >= 0 && word_after(mode, job)) {
      plan.sync_pending = true;
      plan.sync_symbol = job;
    }
    plan.next_job++;
  }

  // words with no data symbol left to decide are reported after the last data job, in word order
  if (plan.next_job >= mode.nsym) {
    for (bool found : plan.final_words) report_word(found, 0);
    plan.final_words.clear();
  }

  // plan end
  if (plan.next_job >= mode.nsym) {
    uint32_t window = data_window(plan, mode.nsym - 1);
    uint32_t end = window + backoff + size;

    // the ring publishes samples four at a time, so sample E - 1 counts as arrived only
    // once the last sample of its word is in
    uint32_t word_end = ((end + 3) & ~3u) - 1;
    if (arrived(n, word_end)) {
      close_burst(plan.bank, plan.id, kEndDone, mode.nsym);
      burst_open = false;
      rearm_at(end, after_ring_word(end));
      rearm_at_plan_end = true;
      plan_end = plan.corrections;
      plan_end.layout_end = end - static_cast<uint32_t>(plan.slips);
    }
  }
}

void State::run_sync(uint32_t start) {
  BurstPlan &plan = burst;
  const Mode &mode = plan.mode;
  uint32_t count = static_cast<uint32_t>(mode.sync_len) + 63;
  std::vector<Cint> samples[2];
  for (int a = 0; a < 2; a++) {
    samples[a].assign(count, Cint{});
    if (a == 1 && !mode.two_ant) continue;
    uint32_t phase = phase_at(plan, start);
    for (uint32_t i = 0; i < count; i++) {
      samples[a][i] = derotate(frontend.at(a, start + i), phase);
      phase += plan.anchor_freq;
    }
  }
  int word = (plan.sync_symbol + 1) / mode.sync_period - 1;
  bool poisoned = false;
  for (auto entry = poisoned_words.begin(); entry != poisoned_words.end(); ++entry) {
    if (entry->first == plan.id && entry->second == word) {
      poisoned = true;
      poisoned_words.erase(entry);
      break;
    }
  }
  SyncResult result = sync_search(samples, mode, plan.search_distance, poisoned);

  // the word is decided at data symbol m + J, or after the last data job when there is none
  int slot = plan.sync_symbol + plan.slot;
  if (slot < mode.nsym) {
    plan.words[slot] = !result.found ? 1 : result.shift != 0 ? 2 : 3;
    plan.shifts[slot] = plan.slips + result.shift;
    if (result.found && result.shift != 0) plan.corrections.words.push_back({plan.sync_symbol, slot, result.shift});
  } else {
    plan.final_words.push_back(result.found);
  }
  if (!result.found) return;

  // a set with no data symbol after its slot is taken and dropped
  if (chest.sync_word(result.taps, plan.id, mode, plan.change) && slot < mode.nsym) {
    BurstPlan::Refresh refresh;
    refresh.before = slot;
    for (int a = 0; a < 2; a++) {
      for (int t = 0; t < 32; t++) refresh.change[a][t] = plan.change[a][t];
    }
    plan.refreshes.push_back(refresh);
  }
}

// refresh job, the cir change at its circular positions through the fft
void State::run_refresh() {
  BurstPlan &plan = burst;
  const Mode &mode = plan.mode;
  int size = mode.n();
  std::vector<Cint> bins[2];
  for (int a = 0; a < 2; a++) {
    if (a == 1 && !mode.two_ant) {
      bins[1].assign(size, Cint{});
      continue;
    }
    std::vector<Cint> samples(size);
    for (int t = 0; t < 32; t++) samples[(mode.backoff - kSyncPreTaps + t + size) % size] = plan.refreshes.front().change[a][t];
    bins[a] = fft_transform(samples, mode.log2n);
  }
  chest.refresh(bins);
  plan.refreshes.pop_front();
}

void State::run_job(int job, uint32_t window) {
  BurstPlan &plan = burst;
  const Mode &mode = plan.mode;
  uint32_t size = static_cast<uint32_t>(mode.n());

  // every job from the anchor in force, the copies included
  if (job == kCopy1) start_data(plan);
  uint32_t freq = plan.anchor_freq;
  uint32_t start_phase = phase_at(plan, window);

  // derotate and transform
  std::vector<Cint> bins[2];
  for (int a = 0; a < 2; a++) {
    if (a == 1 && !mode.two_ant) {
      bins[1].assign(size, Cint{});
      continue;
    }
    std::vector<Cint> samples(size);
    uint32_t phase = start_phase;
    for (uint32_t i = 0; i < size; i++) {
      samples[i] = derotate(frontend.at(a, window + i), phase);
      phase += freq;
    }
    bins[a] = fft_transform(samples, mode.log2n);
  }

  if (job == kCopy1) {
    chest.copy1(bins, mode);
    return;
  }
  if (job == kCopy2) {
    chest.copy2(bins, mode);
    regs.snr = chest.snr;
    regs.noise_var = chest.noise_var;
    return;
  }

  // equalizer settings latched at the first data job of the burst
  if (job == 0) eq.latch(mode.llr_scale, chest.noise_var);

  auto frequency = [&](int bin) { return bin < static_cast<int>(size) / 2 ? bin : bin - static_cast<int>(size); };
  auto equalize = [&](int bin, Cint &x, uint32_t &weight) {
    Cint y[2] = {bins[0][bin], bins[1][bin]};
    uint16_t h[4];
    for (int i = 0; i < 4; i++) h[i] = chest.working[4 * bin + i];
    eq.equalize(y, h, mode.two_ant, x, weight);
  };

  // pilots, then the correction of this symbol
  std::vector<Pilot> pilots;
  for (int i = 0; i < mode.npilot; i++) {
    uint16_t entry = mode.pilot_list[i];
    int bin = entry & (size - 1);
    Cint x;
    uint32_t weight;
    equalize(bin, x, weight);
    if (entry & 0x800) {
      x.re = x.re == -32768 ? 32767 : -x.re;
      x.im = x.im == -32768 ? 32767 : -x.im;
    }
    pilots.push_back({frequency(bin), x});
  }
  Correction correction = track_pilots(pilots, mode.log2n);
  plan.updates.push_back(plan.loops.update(correction, mode));
  regs.loop_freq = static_cast<uint32_t>(plan.loops.freq);

  // data subcarriers
  std::vector<std::complex<double>> equalized;
  int constellation = mode.constellation;
  for (int i = 0; i < mode.ndata; i++) {
    int bin = mode.data_list[i] & (size - 1);
    Cint x;
    uint32_t weight;
    equalize(bin, x, weight);
    Cint y = correct_phase(x, frequency(bin), correction);
    equalized.emplace_back(y.re / 4096.0, y.im / 4096.0);
    beats.push_back(pack_beat(demap(y, weight, constellation), constellation, i == mode.ndata - 1, plan.id, job,
                              job == mode.nsym - 1));
  }
  symbols.push_back(std::move(equalized));
}

}  // namespace okm
