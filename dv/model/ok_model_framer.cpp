#include "../../sw/ok_ofdm_rx_regs.h"
#include "ok_model_state.h"

namespace okm {

namespace {

bool arrived(uint32_t newest, uint32_t index) { return static_cast<int32_t>(newest - index) >= 0; }

enum Job { kCopy1 = -2, kCopy2 = -1 };

bool loops_on(const Mode &mode) { return mode.freq_loop_en || mode.time_loop_en; }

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

// fine anchor at data symbol 0, continuous with the coarse anchor at the first path
void start_data(BurstPlan &plan) {
  uint32_t first = plan.first_path;
  uint32_t window = data_window(plan, 0);
  uint32_t combined = static_cast<uint32_t>(plan.coarse) + static_cast<uint32_t>(plan.fine);
  plan.anchor_phase = static_cast<uint32_t>(plan.coarse) * (first - plan.c0) + combined * (window - first);
  plan.anchor = window;
  plan.anchor_freq = combined;
  plan.slips = 0;
  plan.updates.clear();
  plan.applied = 1;
  plan.loops = LoopState();
}

// loop update of symbol job - 2, in force from the moved window of job
void apply_update(BurstPlan &plan, int job) {
  const Mode &mode = plan.mode;
  const LoopUpdate &update = plan.updates[job - 2];
  if (mode.time_loop_en) plan.slips += update.slip;
  uint32_t window = data_window(plan, job);
  plan.anchor_phase = phase_at(plan, window);
  plan.anchor = window;
  if (mode.freq_loop_en) plan.anchor_freq += update.step;
  plan.applied = job;
}

}  // namespace

void State::rearm() {
  detector.state = kSearch;
  detector.rise = 0;
  burst_open = false;
  try_activate();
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
    if (!result.accept) {
      close_burst(plan.bank, plan.id, kEndReject, 0);
      rearm();
      return;
    }
    plan.first_path = result.first_path;
    regs.first_path = result.first_path;
    plan.phase = BurstPlan::kRunning;
    plan.next_job = kCopy1;
  }
  if (plan.phase != BurstPlan::kRunning) return;

  uint32_t s1 = plan.first_path;
  uint32_t backoff = static_cast<uint32_t>(mode.backoff);

  // fine frequency from the lag-N product over copy 2
  if (!plan.fine_done && arrived(n, s1 + 2 * size - 1)) {
    Cint z;
    for (int a = 0; a < (mode.two_ant ? 2 : 1); a++) {
      for (uint32_t i = 0; i < size; i++) {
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
    } else if (job == kCopy2) {
      window = s1 + size - backoff;
      if (!plan.fine_done) break;
    } else {
      if (job == 0) start_data(plan);
      if (job >= 2 && loops_on(mode) && plan.applied < job) apply_update(plan, job);
      window = data_window(plan, job);
    }
    if (!arrived(n, window + size - 1)) break;
    run_job(job, window);
    plan.next_job++;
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
      rearm();
    }
  }
}

void State::run_job(int job, uint32_t window) {
  BurstPlan &plan = burst;
  const Mode &mode = plan.mode;
  uint32_t size = static_cast<uint32_t>(mode.n());

  // nco phase function in force at the window
  uint32_t freq = static_cast<uint32_t>(plan.coarse);
  uint32_t start_phase = freq * (window - plan.c0);
  if (job >= 0) {
    freq = plan.anchor_freq;
    start_phase = phase_at(plan, window);
  }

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
    chest.copy2(bins, static_cast<uint32_t>(plan.fine) * size, mode);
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
  Correction correction = track_pilots(pilots);
  plan.updates.push_back(plan.loops.update(correction, !pilots.empty(), mode));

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
