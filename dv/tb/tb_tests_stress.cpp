#include <algorithm>
#include <complex>
#include <cstdio>
#include <functional>
#include <iterator>
#include <string>
#include <vector>

#include "tb_bench.h"
#include "tb_sync.h"

namespace tb {

namespace {

enum class Event { kNone, kSoftReset, kHoldAbort, kForcedAbort };
enum class Place { kAnywhere, kSyncJob, kRefresh };
enum class Output { kReady, kRandom, kStalls };

const char *event_name(Event event) {
  switch (event) {
    case Event::kSoftReset:
      return "soft reset";
    case Event::kHoldAbort:
      return "abort by a held stream";
    case Event::kForcedAbort:
      return "abort by an overwritten data read";
    default:
      return "none";
  }
}

const char *place_name(Place place) {
  return place == Place::kSyncJob ? "sync job" : place == Place::kRefresh ? "refresh" : "anywhere";
}

struct Plan {
  BurstMode mode;
  RxConfig rx;
  bool staged = true;  // committed during the burst before, otherwise the bank of the burst before stays
  int bank = 0;
  Event event = Event::kNone;
  Place place = Place::kAnywhere;
  double at = 0.5;  // share of the data part at which an event placed anywhere starts
  double commit_at = 0.0;  // share of the time left before the burst at which its bank is committed
  int delay = 0;    // cycles after the sync event that places it
  int reset_cycles = 1;
  Output output = Output::kReady;
  double ready = 1.0;
};

constexpr long kSyncBudget = 12000;  // samples of the data part of a burst with words
constexpr size_t kRingSamples = 4096;
constexpr uint32_t kAbortBits = OK_RX_IRQ_BURST_ABORTED | OK_RX_IRQ_OVERRUN;

int draw_log2n(Rng &rng, int largest, int forced) {
  static const int weights[] = {30, 20, 20, 15, 10, 5};
  int roll = rng.below(100);
  if (forced) return forced;
  for (int i = 0; i < 6; i++) {
    if (roll < weights[i]) return std::min(6 + i, largest);
    roll -= weights[i];
  }
  return 6;
}

Plan draw_plan(Env &env, Rng &rng, Rng &layout_rng, int largest, int forced) {
  Plan plan;
  BurstMode &mode = plan.mode;
  RxConfig &rx = plan.rx;
  mode.layout = default_layout(draw_log2n(rng, largest, forced), layout_rng);
  int n = mode.n();
  static const int divisors[] = {0, 16, 8, 4};
  int choice = rng.below(5);
  mode.guard = choice < 4 ? (divisors[choice] ? n / divisors[choice] : 0) : rng.below(n / 4 + 1);
  std::vector<int> repeats;
  for (int d = 16; d <= 512; d *= 2) {
    if (d + mode.guard < n) repeats.push_back(d);
  }
  mode.repeat = repeats[rng.below(static_cast<int>(repeats.size()))];
  mode.two_ant = rng.below(2) != 0;
  mode.constellation = rng.below(5);
  mode.sts_repeats = 10;
  mode.nsym = 2 + rng.below(n >= 1024 ? 3 : 6);
  rx.timeout = std::max(rx.timeout, (mode.sts_repeats + 4) * mode.repeat);
  rx.freq_loop = rng.below(2) != 0;
  rx.time_loop = rng.below(2) != 0;
  rx.loop_gain = OK_RX_FIELD_PUT(OK_RX_BANK_LOOP_GAIN_FREQ_KP, 3) | OK_RX_FIELD_PUT(OK_RX_BANK_LOOP_GAIN_FREQ_KI, 8) |
                 OK_RX_FIELD_PUT(OK_RX_BANK_LOOP_GAIN_TIME_KP, 3) | OK_RX_FIELD_PUT(OK_RX_BANK_LOOP_GAIN_TIME_KI, 8);

  bool words = rng.below(5) < 2;
  if (words) {
    // commit rules 15 and 16
    if (mode.guard == 0) rx.time_loop = true;
    int length = 31 + rng.below(225);
    SyncWord word = draw_sync_word(env, length, rng);
    mode.sync_chips = word.chips;
    mode.chip_amplitude = 2.0;
    int count = 1 + rng.below(3);
    long symbol = n + mode.guard;
    int most = static_cast<int>(std::clamp(kSyncBudget / (symbol * (count + 1) + length), 1L, 64L));
    mode.sync_period = 1 + rng.below(most);
    mode.nsym = mode.sync_period * count + 1 + rng.below(mode.sync_period);
    rx.sync_refresh = rng.below(2) ? 1 + rng.below(2) : 1 + rng.below(16);
    rx.avg_weight = rng.below(6);
    rx.sync_change_shift = rng.below(9);
    rx.first_path_ratio_u8 = static_cast<int>(OK_RX_SYNC_MIN_PATH_RATIO) +
                             rng.below(static_cast<int>(OK_RX_SYNC_MAX_PATH_RATIO - OK_RX_SYNC_MIN_PATH_RATIO) + 1);
    rx.sync_matrix = sync_matrix(word, mode);
  }
  int lowest = words && !rx.time_loop ? 1 : 0;
  rx.backoff = lowest + rng.below(mode.guard - lowest + 1);
  return plan;
}

int data_samples(const BurstMode &mode) {
  return mode.nsym * (mode.n() + mode.guard) + mode.sync_words() * static_cast<int>(mode.sync_chips.size());
}

int burst_samples(const BurstMode &mode) {
  return mode.sts_repeats * mode.repeat + mode.guard + 2 * mode.n() + data_samples(mode);
}

// rough samples of one staged burst of size n with its gap, and those an event adds
long size_estimate(int n) { return 12L * n + 1500; }
long event_samples(Event event) {
  return event == Event::kHoldAbort ? 8000 : event == Event::kNone ? 0 : 2500;
}

// whether a word's correlation job or refresh falls after the staging and two symbols before the burst's end,
// in samples from the first data sample. Found word f is a channel word when (f - 1) mod R = 0, and every
// channel word after the first whose slot is a data symbol gets a refresh.
bool reachable(const Plan &plan, Place place, long staging) {
  const BurstMode &mode = plan.mode;
  long symbol = mode.n() + mode.guard;
  long length = static_cast<long>(mode.sync_chips.size());
  long end = data_samples(mode) - 3 * symbol;
  int period = std::max(1, plan.rx.sync_refresh);
  int offset = refresh_offset(mode);
  for (int w = 1; w <= mode.sync_words(); w++) {
    long at = 0;
    if (place == Place::kSyncJob) {
      at = w * mode.sync_period * symbol + w * length + 64;
    } else {
      int slot = w * mode.sync_period + offset;
      if (w == 1 || (w - 1) % period != 0 || slot >= mode.nsym) continue;
      at = slot * symbol + w * length;
    }
    if (at > staging + symbol && at < end) return true;
  }
  return false;
}

// registers take two cycles, table entries up to five
long staging_cycles(const BurstMode &mode) {
  const Layout &layout = mode.layout;
  long entries = mode.n() + static_cast<long>(layout.data_bins.size() + layout.pilot_bins.size());
  if (!mode.sync_chips.empty()) entries += OK_RX_BANK_SYNC_MATRIX_ENTRIES + OK_RX_BANK_SYNC_CHIPS_WORDS;
  return 2 * 40 + 5 * entries + 400;
}

struct Register {
  uint32_t address;
  const char *name;
};

// running counters, compared by what they added since the last reset or abort
const Register kCounters[] = {
    {OK_RX_DETECT_COUNT, "DETECT_COUNT"},         {OK_RX_REJECT_COUNT, "REJECT_COUNT"},
    {OK_RX_DONE_COUNT, "DONE_COUNT"},             {OK_RX_ABORT_COUNT, "ABORT_COUNT"},
    {OK_RX_SLIP_LATE_COUNT, "SLIP_LATE_COUNT"},
    {OK_RX_SLIP_EARLY_COUNT, "SLIP_EARLY_COUNT"}, {OK_RX_SYNC_FOUND_COUNT, "SYNC_FOUND_COUNT"},
    {OK_RX_SYNC_MISSED_COUNT, "SYNC_MISSED_COUNT"},
};
constexpr size_t kDoneCounter = 2;

// values of the last burst, compared once a burst has completed after the last reset or abort
const Register kBurstStatus[] = {
    {OK_RX_COARSE_CFO, "COARSE_CFO"}, {OK_RX_FINE_CFO, "FINE_CFO"},       {OK_RX_FIRST_PATH, "FIRST_PATH"},
    {OK_RX_SNR, "SNR"},               {OK_RX_NOISE_VAR, "NOISE_VAR"},     {OK_RX_LAST_BURST, "LAST_BURST"},
    {OK_RX_PEAK_INDEX, "PEAK_INDEX"}, {OK_RX_PEAK_MAGNITUDE, "PEAK_MAGNITUDE"}, {OK_RX_BURST_SLIPS, "BURST_SLIPS"},
    {OK_RX_BURST_SYNC, "BURST_SYNC"},
};

class Stress {
 public:
  explicit Stress(Env &env) : env_(env), bench_(env), draw_("stress.plan", env.seed) {}

  int run();

 private:
  void draw();
  void build();
  bool wait(const std::function<bool()> &done, uint64_t cycles);
  void set_output(const Plan &plan);
  bool stage(int b);
  void event(int b);
  bool place_event(int b);
  void soft_reset(int b);
  void abort(int b, bool hold);
  void realign_after_abort(int b);
  void restart_ids(int b);
  void rebase();
  void compare(const std::string &label, int b);
  void check_received();
  const BurstResult *result_of(int b) const;
  uint32_t model_read(uint32_t address);

  Env &env_;
  Bench bench_;
  Rng draw_;
  std::vector<Plan> plans_;
  std::vector<bool> exempt_;     // bursts that an event may cut short or drop
  std::vector<int> delivered_;   // symbols of an aborted burst, -1 otherwise
  std::vector<uint32_t> base_block_;
  std::vector<uint32_t> base_model_;
  bool aligned_ = true;          // status values of the block and the model belong to the same burst
  bool any_event_ = false;
  uint32_t abort_info_ = 0;
  uint32_t detects_block_ = 0;  // DETECT_COUNT of the block and the model when an abort began
  uint32_t detects_model_ = 0;
  long id_restarts_ = 0;
  uint32_t overruns_ = 0;
  long soft_resets_ = 0;
  long aborts_ = 0;
  long in_sync_job_ = 0;
  long at_refresh_ = 0;
  long left_out_ = 0;
  long compared_ = 0;
};

uint32_t Stress::model_read(uint32_t address) {
#ifdef TB_MODEL
  if (env_.model) return env_.model->apb_read(address);
#endif
  (void)address;
  return 0;
}

bool Stress::wait(const std::function<bool()> &done, uint64_t cycles) {
  uint64_t end = env_.cycle + cycles;
  while (!done()) {
    if (env_.cycle >= end) return false;
    env_.tick();
  }
  return true;
}

void Stress::set_output(const Plan &plan) {
  Backpressure policy = plan.output == Output::kRandom   ? Backpressure::kRandom
                        : plan.output == Output::kStalls ? Backpressure::kStalls
                                                         : Backpressure::kNone;
  env_.sink.set_policy(policy, plan.ready);
}

void Stress::draw() {
  int most = 5 + draw_.below(4);
  long budget = static_cast<long>(env_.plusarg("budget", 32000));
  long used = 0;
  for (int b = 0; b < most; b++) {
    // the sizes shrink to the run's sample budget, and a run keeps four bursts at least
    int largest = 11;
    while (largest > 6 && used + size_estimate(1 << largest) > budget) largest--;
    if (b >= 4 && used + size_estimate(64) > budget) break;
    // +first_log2n sets the size of the first burst and leaves every other draw as it was
    int forced = b == 0 ? static_cast<int>(env_.plusarg("first_log2n", 0)) : 0;
    Plan plan = draw_plan(env_, draw_, bench_.rng, largest, forced);
    if (b > 0 && draw_.below(4) == 0 && plans_[b - 1].mode.layout.log2n <= largest) {
      plan.mode = plans_[b - 1].mode;
      plan.rx = plans_[b - 1].rx;
      plan.staged = false;
    }
    plan.bank = b == 0 ? 0 : plan.staged ? 1 - plans_[b - 1].bank : plans_[b - 1].bank;
    int roll = draw_.below(10);
    plan.output = roll < 4 ? Output::kReady : roll < 8 ? Output::kRandom : Output::kStalls;
    plan.ready = 0.35 + 0.6 * draw_.uniform();

    // events in every burst but the last, so the run ends on a completed burst
    if (b + 1 < most) {
      roll = draw_.below(20);
      plan.event = roll < 9 ? Event::kNone : roll < 14 ? Event::kSoftReset : roll < 17 ? Event::kForcedAbort
                                                                                      : Event::kHoldAbort;
    }
    roll = draw_.below(3);
    plan.place = plan.mode.sync_words() == 0 || roll == 0 ? Place::kAnywhere : roll == 1 ? Place::kSyncJob
                                                                                        : Place::kRefresh;
    plan.at = 0.1 + 0.7 * draw_.uniform();
    plan.delay = draw_.below(plan.place == Place::kRefresh ? plan.mode.n() + 1
                                                           : static_cast<int>(plan.mode.sync_chips.size()) + 64);
    plan.reset_cycles = 1 + draw_.below(300);
    plan.commit_at = draw_.uniform();
    // an event needs a data symbol ahead of the last two
    if (plan.event != Event::kNone && plan.mode.sync_words() == 0) plan.mode.nsym = std::max(plan.mode.nsym, 3);
    used += burst_samples(plan.mode) + event_samples(plan.event) + 1000;
    if (plan.staged) used += staging_cycles(plan.mode) / 4;
    plans_.push_back(plan);
  }
  int count = static_cast<int>(plans_.size());
  plans_.back().event = Event::kNone;

  // a burst with an event must outlast the staging of the next mode, or the next burst keeps its mode
  for (int b = 0; b + 1 < count; b++) {
    if (plans_[b].event == Event::kNone || !plans_[b + 1].staged) continue;
    int symbol = plans_[b].mode.n() + plans_[b].mode.guard;
    long need = staging_cycles(plans_[b + 1].mode) / 4 + 4L * symbol;
    long more = (need - data_samples(plans_[b].mode) + symbol - 1) / symbol;
    if (more <= 0) continue;
    if (plans_[b].staged && plans_[b].mode.sync_words() == 0 && plans_[b].mode.nsym + more <= 120) {
      plans_[b].mode.nsym += static_cast<int>(more);
    } else {
      plans_[b + 1].staged = false;
    }
  }
  for (int b = 1; b < count; b++) {
    if (!plans_[b].staged) {
      plans_[b].mode = plans_[b - 1].mode;
      plans_[b].rx = plans_[b - 1].rx;
    }
    plans_[b].bank = plans_[b].staged ? 1 - plans_[b - 1].bank : plans_[b - 1].bank;
  }

  // a place that no word reaches once the next mode is staged falls back to the other, then to anywhere
  for (int b = 0; b < count; b++) {
    Plan &plan = plans_[b];
    if (plan.place == Place::kAnywhere) continue;
    long staging = b + 1 < count && plans_[b + 1].staged ? staging_cycles(plans_[b + 1].mode) / 4 : 0;
    Place other = plan.place == Place::kSyncJob ? Place::kRefresh : Place::kSyncJob;
    if (reachable(plan, plan.place, staging)) continue;
    plan.place = reachable(plan, other, staging) ? other : Place::kAnywhere;
  }
}

void Stress::build() {
  int count = static_cast<int>(plans_.size());
  Traffic traffic;
  int taps = 3;
  for (const Plan &plan : plans_) taps = std::min(taps, plan.mode.guard - plan.rx.backoff + 1);
  bench_.spec.taps = 1 + draw_.below(std::max(1, taps));
  bench_.spec.snr_db = 27.0 + draw_.below(7);
  for (int b = 0; b < count; b++) {
    int gap = 0;
    if (b > 0) {
      gap = draw_.below(3) == 0 ? draw_.below(5) : 100 + draw_.below(900);
      const Plan &before = plans_[b - 1];
      if (plans_[b].staged) {
        // staging starts at the detection of the burst before and may wait for the end marker of the one before it
        long need = staging_cycles(plans_[b].mode) / 4 + 200;
        if (b > 1) need += 2 * (plans_[b - 2].mode.n() + plans_[b - 2].mode.guard) + 64;
        if (b > 1 && plans_[b - 2].output != Output::kReady) need += 1000;
        need -= burst_samples(before.mode) - before.mode.sts_repeats * before.mode.repeat;
        gap = std::max<long>(gap, need);
      }
      // room for the event to end before the next burst
      int symbol = before.mode.n() + before.mode.guard;
      if (before.event == Event::kSoftReset) gap = std::max(gap, 1500 + 2 * symbol);
      if (before.event == Event::kForcedAbort) gap = std::max(gap, 2500 + 2 * symbol);
      if (before.event == Event::kHoldAbort) gap = std::max(gap, 7500 + 2 * symbol);
    }
    traffic.modes.push_back(plans_[b].mode);
    traffic.gaps.push_back(gap);
  }
  traffic.tail = 4 * (plans_.back().mode.n() + plans_.back().mode.guard) + 2000;
  bench_.build(traffic);

  std::printf("plans, %d taps, %.0f dB:\n", bench_.spec.taps, bench_.spec.snr_db);
  for (int b = 0; b < count; b++) {
    const Plan &plan = plans_[b];
    const BurstMode &mode = plan.mode;
    std::printf("  burst %d at %zu (gap %d): N %d G %d D %d B %d ant %d const %d Nsym %d loops %d%d", b,
                bench_.bursts[b].start, traffic.gaps[b], mode.n(), mode.guard, mode.repeat, plan.rx.backoff,
                mode.two_ant ? 2 : 1, mode.constellation, mode.nsym, plan.rx.freq_loop, plan.rx.time_loop);
    if (!mode.sync_chips.empty()) {
      std::printf(" L %zu K %d R %d w %d CHANGE %d ratio %d words %d", mode.sync_chips.size(), mode.sync_period,
                  plan.rx.sync_refresh, plan.rx.avg_weight, plan.rx.sync_change_shift, plan.rx.first_path_ratio_u8,
                  mode.sync_words());
    }
    std::printf(", bank %d%s, output %s", plan.bank, plan.staged ? " staged" : " kept",
                plan.output == Output::kReady ? "ready" : plan.output == Output::kStalls ? "stalls" : "random");
    if (plan.output == Output::kRandom) std::printf(" %.2f", plan.ready);
    if (plan.event != Event::kNone) {
      std::printf(", event %s at %s", event_name(plan.event), place_name(plan.place));
      if (plan.place == Place::kAnywhere) std::printf(" %.2f", plan.at);
    }
    std::printf("\n");
  }

  // every sample at 20 MSps, every staging, each event's holds and the drain, with half again as margin
  uint64_t need = 4 * bench_.stream->size() + 40000;
  for (const Plan &plan : plans_) {
    need += staging_cycles(plan.mode);
    if (plan.event != Event::kNone) need += 80000;
  }
  env_.watchdog = env_.cycle + need + need / 2;
  std::printf("watchdog at cycle %llu\n", static_cast<unsigned long long>(env_.watchdog));
}

void Stress::rebase() {
  base_block_.clear();
  base_model_.clear();
  for (const Register &reg : kCounters) {
    base_block_.push_back(env_.apb.read(reg.address));
    base_model_.push_back(model_read(reg.address));
  }
}

const BurstResult *Stress::result_of(int b) const {
  for (const auto &result : env_.scoreboard.results) {
    if (result.matched == b) return &result;
  }
  return nullptr;
}

bool Stress::stage(int b) {
  const Plan &plan = plans_[b];
  bool free = env_.wait_bank_state(plan.bank, OK_RX_BANK_STATE_FREE, 400000);
  env_.check(free, "bank " + std::to_string(plan.bank) + " never FREE for burst " + std::to_string(b));
  if (!free) return false;
  env_.program_bank(plan.bank, plan.mode, plan.rx);

  // the commit of a burst that follows one without an event comes at a drawn point of the time left
  if (plans_[b - 1].event == Event::kNone) {
    size_t latest = bench_.bursts[b].start - 200;
    size_t position = env_.source.position();
    if (position < latest) {
      size_t target = position + static_cast<size_t>(plan.commit_at * static_cast<double>(latest - position));
      wait([&] { return env_.source.position() >= target; }, 4ull * (target - position) + 1000);
      const PlacedBurst &before = bench_.bursts[b - 1];
      std::printf("burst %d: committed at sample %zu, %s\n", b, env_.source.position(),
                  env_.source.position() < before.start + before.burst.tx.size() ? "in the burst before"
                                                                                  : "after the burst before");
    }
  }
  bool committed = env_.commit(plan.bank);
  env_.check(env_.source.position() < bench_.bursts[b].start,
             "staging of burst " + std::to_string(b) + " ended at sample " + std::to_string(env_.source.position()) +
                 ", after the burst began at " + std::to_string(bench_.bursts[b].start));
  return committed;
}

// waits for the event's place in burst b, false when the burst ends first
bool Stress::place_event(int b) {
  const Plan &plan = plans_[b];
  const PlacedBurst &placed = bench_.bursts[b];
  int symbol = plan.mode.n() + plan.mode.guard;
  size_t data_begin = placed.start + placed.burst.lts_start + 2 * plan.mode.n();
  size_t last_start = placed.start + placed.burst.tx.size() - 2 * symbol;
  if (env_.source.position() >= last_start) return false;

  if (plan.place == Place::kAnywhere) {
    size_t target = data_begin + static_cast<size_t>(plan.at * static_cast<double>(last_start - data_begin));
    return wait([&] { return env_.source.position() >= target; }, 4ull * (last_start + 16 - env_.source.position())) &&
           env_.source.position() < last_start;
  }
  size_t first = env_.sync_events.size();
  int kind = plan.place == Place::kSyncJob ? 0 : (plan.delay % 2 ? 3 : 4);
  bool found = wait(
      [&] {
        for (size_t i = first; i < env_.sync_events.size(); i++) {
          if (env_.sync_events[i].kind == kind) return true;
        }
        return env_.source.position() >= last_start;
      },
      4ull * (last_start + 16 - env_.source.position()));
  if (!found || env_.source.position() >= last_start) return false;
  env_.run(plan.delay);
  bool correlating = false;
  bool refreshing = false;
  for (const auto &sync : env_.sync_events) {
    if (sync.kind == 0) correlating = true;
    if (sync.kind == 1) correlating = false;
    if (sync.kind == 3) refreshing = true;
    if (sync.kind == 4) refreshing = false;
  }
  // a refresh job has no end event, so one placed within N cycles of its start counts
  if (plan.place == Place::kRefresh && kind == 4) refreshing = true;
  if (correlating) in_sync_job_++;
  if (refreshing) at_refresh_++;
  std::printf("burst %d: %s%s\n", b, correlating ? "in a correlation job" : "between correlation jobs",
              refreshing ? ", a refresh under way" : "");
  return true;
}

void Stress::soft_reset(int b) {
  // a burst before whose symbols are still in the back end is dropped with it
  if (b > 0) {
    const BurstResult *before = result_of(b - 1);
    if (!before || !before->last_seen) exempt_[b - 1] = true;
  }
  env_.sink.set_policy(Backpressure::kRandom, plans_[b].ready);
  env_.scoreboard.allow_close_out = true;
  env_.check(env_.apb.write(OK_RX_CTRL, OK_RX_CTRL_SOFT_RESET_MASK), "CTRL write");
  env_.run(plans_[b].reset_cycles);
  // held until the waiting beat and a close-out have left, as no beat leaves while SOFT_RESET is set
  bool idle = wait([&] { return !env_.top->m_axis_tvalid; }, 20000);
  env_.check(idle, "m_axis_tvalid high 20,000 cycles into the soft reset");
  env_.check(env_.top->gain_freeze == 0, "gain_freeze high during the soft reset");
  env_.check(env_.apb.write(OK_RX_CTRL, 0), "CTRL write");
  env_.check(!env_.scoreboard.mid_symbol(), "partial symbol left open after the soft reset");
  env_.scoreboard.split_next = true;
  set_output(plans_[b]);

  // the model runs ahead of the block, so events it has counted for dropped bursts are not compared
  uint32_t status = env_.apb.read(OK_RX_BANK_STATUS);
  char text[160];
  std::snprintf(text, sizeof(text), "BANK_STATUS 0x%08x after the soft reset, reference model 0x%08x", status,
                model_read(OK_RX_BANK_STATUS));
  env_.check(status == model_read(OK_RX_BANK_STATUS), text);
  env_.check(env_.apb.write(OK_RX_IRQ_STATUS, OK_RX_IRQ_ALL), "IRQ_STATUS write");
  rebase();
  aligned_ = false;
  soft_resets_++;
}

// the model has no overrun: the beats and symbols of the aborted burst that the stream never carries are
// taken from it, and its counters are compared from here on by what they add
void Stress::realign_after_abort(int b) {
  const Plan &plan = plans_[b];
  const PlacedBurst &placed = bench_.bursts[b];
  size_t end = placed.start + placed.burst.tx.size() + 64;
  env_.check(wait([&] { return env_.source.position() >= end; }, 4ull * (end + 16 - env_.source.position()) + 1000),
             "samples of the aborted burst never all arrived");
  if (b + 1 < static_cast<int>(plans_.size())) {
    const PlacedBurst &next = bench_.bursts[b + 1];
    env_.check(env_.source.position() < next.start + next.burst.lts_start,
               "the burst after the abort began before its realignment");
  }
  const BurstResult *result = result_of(b);
  int symbols = result ? result->symbols : 0;
  env_.check(!result || !result->last_seen, "aborted burst " + std::to_string(b) + " carried its last symbol");
  delivered_[b] = symbols;
  uint32_t model_last = model_read(OK_RX_LAST_BURST);
  uint32_t id = field(model_last, OK_RX_LAST_BURST_BURST_ID_MASK, OK_RX_LAST_BURST_BURST_ID_SHIFT);
  env_.check(!result || static_cast<uint32_t>(result->burst_id) == id, "aborted burst id differs from the model");

  uint32_t info = env_.apb.read(OK_RX_ABORT_INFO);
  abort_info_ = OK_RX_FIELD_PUT(OK_RX_ABORT_INFO_BURST_ID, id) | OK_RX_FIELD_PUT(OK_RX_ABORT_INFO_SYMBOLS, symbols);
  char text[200];
  std::snprintf(text, sizeof(text), "ABORT_INFO 0x%08x, expected burst %u with the %d symbols the stream carried", info,
                id, symbols);
  env_.check(info == abort_info_, text);
  // the block re-arms at the abort and may detect in the rest of the burst, where the model, which has no
  // overrun, is still receiving it, so a later detection that was rejected is also taken
  uint32_t extra =
      (env_.apb.read(OK_RX_DETECT_COUNT) - detects_block_) - (model_read(OK_RX_DETECT_COUNT) - detects_model_);
  uint32_t last = env_.apb.read(OK_RX_LAST_BURST);
  uint32_t last_id = field(last, OK_RX_LAST_BURST_BURST_ID_MASK, OK_RX_LAST_BURST_BURST_ID_SHIFT);
  uint32_t kind = field(last, OK_RX_LAST_BURST_END_KIND_MASK, OK_RX_LAST_BURST_END_KIND_SHIFT);
  bool aborted = last_id == id && kind == OK_RX_END_KIND_ABORT &&
                 field(last, OK_RX_LAST_BURST_BANK_MASK, OK_RX_LAST_BURST_BANK_SHIFT) ==
                     field(model_last, OK_RX_LAST_BURST_BANK_MASK, OK_RX_LAST_BURST_BANK_SHIFT);
  bool rejected = extra > 0 && kind == OK_RX_END_KIND_REJECT && ((last_id - id) & 0xFF) >= 1 &&
                  ((last_id - id) & 0xFF) <= extra;
  std::snprintf(text, sizeof(text),
                "LAST_BURST 0x%08x after the abort, expected burst %u, END_KIND abort, bank %u, or a rejection of one "
                "of %u later detections",
                last, id, field(model_last, OK_RX_LAST_BURST_BANK_MASK, OK_RX_LAST_BURST_BANK_SHIFT), extra);
  env_.check(extra < 0x80000000u && (aborted || rejected), text);

#ifdef TB_MODEL
  if (env_.model) {
    int ndata = static_cast<int>(plan.mode.layout.data_bins.size());
    long expected = static_cast<long>(plan.mode.nsym - symbols) * ndata;
    long taken = 0;
    okm::Beat beat;
    for (long i = 0; i < expected; i++) {
      if (!env_.model->pop_beat(beat)) break;
      taken++;
      int symbol = (beat.user >> 8) & 0xFFFF;
      if ((beat.user & 0xFF) != id || symbol < symbols) {
        std::snprintf(text, sizeof(text), "model beat 0x%08x left after the abort is not one of burst %u from symbol %d",
                      beat.user, id, symbols);
        env_.check(false, text);
        break;
      }
    }
    env_.check(taken == expected, "model beats of the aborted burst: " + std::to_string(taken) + " of " +
                                      std::to_string(expected));
    env_.scoreboard.model_dropped += taken;

    // equalized symbols that the packer dropped are not compared
    auto &beats = env_.symbol_beats;
    beats.erase(std::remove_if(beats.begin() + static_cast<long>(env_.symbol_beats_model_start), beats.end(),
                               [&](const SymbolBeat &tap) {
                                 return static_cast<uint32_t>(tap.burst_id) == id && tap.symbol >= symbols;
                               }),
                beats.end());
    env_.compare_symbols_with_model(false);
    std::vector<std::complex<double>> equalized;
    for (int s = symbols; s < plan.mode.nsym; s++) {
      env_.check(env_.model->pop_symbol(equalized), "model lacks equalized symbol " + std::to_string(s) +
                                                        " of the aborted burst");
    }
  }
#endif
  rebase();
  aligned_ = false;
  if (extra > 0 && extra < 0x80000000u) restart_ids(b);
}

// a detection in the rest of the aborted burst moves the block's burst ids ahead of the model's, so both
// restart them with a soft reset in the gap
void Stress::restart_ids(int b) {
  std::printf("burst %d: the block detected again after the abort, soft reset in the gap at sample %zu\n", b,
              env_.source.position());
  env_.check(env_.apb.write(OK_RX_CTRL, OK_RX_CTRL_SOFT_RESET_MASK), "CTRL write");
  env_.run(plans_[b].reset_cycles);
  env_.check(!env_.top->m_axis_tvalid, "m_axis_tvalid high in the gap after an abort");
  env_.check(env_.apb.write(OK_RX_CTRL, 0), "CTRL write");
  env_.scoreboard.split_next = true;
  env_.check(env_.apb.write(OK_RX_IRQ_STATUS, OK_RX_IRQ_ALL), "IRQ_STATUS write");
  if (b + 1 < static_cast<int>(plans_.size())) {
    env_.check(env_.source.position() + 200 < bench_.bursts[b + 1].start,
               "the soft reset in the gap reached the next burst");
  }
  rebase();
  soft_resets_++;
  id_restarts_++;
}

void Stress::abort(int b, bool hold) {
  uint32_t overruns = env_.apb.read(OK_RX_OVERRUN_COUNT);
  uint32_t aborts = env_.apb.read(OK_RX_ABORT_COUNT);
  detects_block_ = env_.apb.read(OK_RX_DETECT_COUNT);
  detects_model_ = model_read(OK_RX_DETECT_COUNT);
  size_t rearms_from = env_.rearms.size();
  size_t model_resumes = 0;
#ifdef TB_MODEL
  if (env_.model) model_resumes = env_.model->resume_indices().size();
#endif
  const Plan &plan = plans_[b];
  if (hold) {
    env_.sink.set_policy(Backpressure::kHold);
  } else {
    if (plan.output == Output::kRandom) {
      env_.sink.set_policy(Backpressure::kRandom, plan.ready);
    } else {
      env_.sink.set_policy(Backpressure::kNone);
    }
    arm_ring_poison(env_, 0, 0, plan.delay % 16);
  }
  auto overran = [&] { return (env_.cycle % 32) == 0 && env_.apb.read(OK_RX_OVERRUN_COUNT) != overruns; };
  // the hold ends before the next burst, so an overrun can only be of this one
  const PlacedBurst &placed = bench_.bursts[b];
  int symbol = plan.mode.n() + plan.mode.guard;
  size_t release = placed.start + placed.burst.tx.size() + kRingSamples + 2 * symbol + 256;
  if (b + 1 < static_cast<int>(plans_.size())) release = std::min(release, bench_.bursts[b + 1].start - 1500);
  bool overrun = wait([&] { return overran() || (hold && env_.source.position() >= release); }, 60000) &&
                 !(hold && env_.source.position() >= release);
  set_output(plan);
  // the framer decides an overrun at a job start, which can come after the stream is released
  if (!overrun) {
    bool closed = wait(
        [&] {
          const BurstResult *result = result_of(b);
          return overran() || (result && result->last_seen) ||
                 ((env_.cycle % 32) == 16 && env_.apb.read(OK_RX_ABORT_COUNT) != aborts);
        },
        60000);
    overrun = env_.apb.read(OK_RX_OVERRUN_COUNT) != overruns;
    env_.check(closed, "burst " + std::to_string(b) + " neither closed nor overran within 60,000 cycles of the hold");
  }
  if (!hold) env_.check(overrun, "no overrun after the overwritten read");
  if (!overrun) {
    std::printf("burst %d: closed without an overrun\n", b);
    left_out_++;
    return;
  }
  std::printf("burst %d: overrun by cycle %llu\n", b, static_cast<unsigned long long>(env_.cycle));
  overruns_++;
  exempt_[b] = true;
  env_.model_burst_aborted(rearms_from, model_resumes);
  bool ended = wait([&] { return (env_.cycle % 32) == 0 && env_.apb.read(OK_RX_ABORT_COUNT) != aborts; }, 60000);
  env_.check(ended, "end marker of the aborted burst never left");
  env_.check(env_.apb.read(OK_RX_ABORT_COUNT) == aborts + 1, "ABORT_COUNT did not add exactly one");
  env_.check(env_.apb.read(OK_RX_OVERRUN_COUNT) == overruns + 1, "OVERRUN_COUNT did not add exactly one");
  uint32_t irq = env_.apb.read(OK_RX_IRQ_STATUS);
  env_.check((irq & kAbortBits) == kAbortBits, "IRQ_STATUS lacks BURST_ABORTED or OVERRUN after an overrun");
  aborts_++;
  realign_after_abort(b);
  // the model has raised BURST_DONE for the aborted burst
  env_.check(env_.apb.write(OK_RX_IRQ_STATUS, OK_RX_IRQ_ALL), "IRQ_STATUS write");
}

void Stress::event(int b) {
  const Plan &plan = plans_[b];
  if (plan.event == Event::kNone) return;
  if (!place_event(b)) {
    std::printf("burst %d: %s left out, the burst ended before its place\n", b, event_name(plan.event));
    left_out_++;
    return;
  }
  any_event_ = true;
  std::printf("burst %d: %s at cycle %llu, sample %zu\n", b, event_name(plan.event),
              static_cast<unsigned long long>(env_.cycle), env_.source.position());
  if (plan.event == Event::kSoftReset) {
    exempt_[b] = true;
    soft_reset(b);
  } else {
    abort(b, plan.event == Event::kHoldAbort);
  }
}

void Stress::compare(const std::string &label, int b) {
  char text[200];
  for (size_t i = 0; i < std::size(kCounters); i++) {
    uint32_t got = env_.apb.read(kCounters[i].address) - base_block_[i];
    uint32_t expected = model_read(kCounters[i].address) - base_model_[i];
    std::snprintf(text, sizeof(text), "%s: %s added %u since the last reset or abort, reference model %u",
                  label.c_str(), kCounters[i].name, got, expected);
    env_.check(got == expected, text);
  }
  uint32_t value = env_.apb.read(OK_RX_OVERRUN_COUNT);
  std::snprintf(text, sizeof(text), "%s: OVERRUN_COUNT %u, %u overruns made", label.c_str(), value, overruns_);
  env_.check(value == overruns_, text);
  value = env_.apb.read(OK_RX_ABORT_INFO);
  std::snprintf(text, sizeof(text), "%s: ABORT_INFO 0x%08x, expected 0x%08x", label.c_str(), value, abort_info_);
  env_.check(value == abort_info_, text);
  if (aligned_) {
    const BurstMode &mode = plans_[b].mode;
    std::vector<Register> selected(std::begin(kBurstStatus), std::end(kBurstStatus));
    if (mode.sync_words() > 0 || !any_event_) selected.push_back({OK_RX_SYNC_LAST, "SYNC_LAST"});
    if (plans_[b].rx.freq_loop || !any_event_) selected.push_back({OK_RX_LOOP_FREQ, "LOOP_FREQ"});
    for (const Register &reg : selected) {
      uint32_t got = env_.apb.read(reg.address);
      uint32_t expected = model_read(reg.address);
      std::snprintf(text, sizeof(text), "%s: %s reads 0x%08x, reference model 0x%08x", label.c_str(), reg.name, got,
                    expected);
      env_.check(got == expected, text);
    }
  }
  value = env_.apb.read(OK_RX_BANK_STATUS);
  std::snprintf(text, sizeof(text), "%s: BANK_STATUS 0x%08x, reference model 0x%08x", label.c_str(), value,
                model_read(OK_RX_BANK_STATUS));
  env_.check(value == model_read(OK_RX_BANK_STATUS), text);
  value = env_.apb.read(OK_RX_IRQ_STATUS);
  uint32_t expected = model_read(OK_RX_IRQ_STATUS);
  std::snprintf(text, sizeof(text), "%s: IRQ_STATUS 0x%08x, reference model 0x%08x", label.c_str(),
                value, expected);
  env_.check(value == expected, text);
  env_.check(env_.apb.read(OK_RX_IRQ_MASKED) == value, label + ": IRQ_MASKED differs from IRQ_STATUS with every source enabled");
  env_.check(env_.top->irq == (value != 0), label + ": irq does not follow IRQ_MASKED");
  env_.check(env_.apb.write(OK_RX_IRQ_STATUS, OK_RX_IRQ_ALL), "IRQ_STATUS write");
  uint32_t gain = env_.apb.read(OK_RX_GAIN);
  env_.check(field(gain, OK_RX_GAIN_INDEX_MASK, OK_RX_GAIN_INDEX_SHIFT) == env_.top->gain_index &&
                 field(gain, OK_RX_GAIN_FREEZE_MASK, OK_RX_GAIN_FREEZE_SHIFT) == env_.top->gain_freeze,
             label + ": GAIN does not mirror the port");
}

void Stress::check_received() {
  auto &results = env_.scoreboard.results;
  int complete = 0;
  for (int b = 0; b < static_cast<int>(plans_.size()); b++) {
    const BurstMode &mode = plans_[b].mode;
    const BurstResult *result = result_of(b);
    std::string name = "burst " + std::to_string(b);
    if (delivered_[b] >= 0) {
      env_.check(result == nullptr ? delivered_[b] == 0 : result->symbols == delivered_[b] && !result->last_seen,
                 name + " carried other symbols after its abort");
      continue;
    }
    if (exempt_[b]) {
      env_.check(!result || result->symbols <= mode.nsym, name + " carried more symbols than were sent");
      continue;
    }
    bool whole = result && result->last_seen && result->symbols == mode.nsym &&
                 result->constellation == mode.constellation &&
                 result->ndata == static_cast<int>(mode.layout.data_bins.size());
    env_.check(whole, name + " not received whole in its own mode");
    if (!whole) continue;
    complete++;
    double ber = result->bits ? static_cast<double>(result->bit_errors) / result->bits : 1.0;
    // the model decides every value, so the bound only catches a wrong map or order (about 0.5)
    env_.check(ber <= 0.1, name + " bit error rate " + std::to_string(ber));
  }
  for (size_t i = 1; i < results.size(); i++) {
    env_.check(results[i].matched > results[i - 1].matched, "bursts left out of order");
  }
  env_.check(complete > 0, "no burst received whole");
  env_.measures.push_back("stress_bursts " + std::to_string(plans_.size()));
  env_.measures.push_back("stress_bursts_whole " + std::to_string(complete));
}

int Stress::run() {
  draw();
  build();
  int count = static_cast<int>(plans_.size());
  exempt_.assign(count, false);
  delivered_.assign(count, -1);
  bench_.rx = plans_[0].rx;
  bench_.start(plans_[0].mode);
  rebase();

  for (int b = 0; b < count; b++) {
    const Plan &plan = plans_[b];
    const PlacedBurst &placed = bench_.bursts[b];
    set_output(plan);
    size_t detect_by = placed.start + placed.burst.lts_start + 2 * plan.mode.n();
    auto rose = [&] {
      for (size_t position : env_.freeze_rises) {
        if (position >= placed.start) return true;
      }
      return env_.source.position() >= detect_by;
    };
    bool detected = wait(rose, 4ull * (detect_by + 16 - std::min(detect_by, env_.source.position())) + 40000);
    detected = detected && env_.source.position() < detect_by;
    env_.check(detected, "burst " + std::to_string(b) + " not detected by sample " + std::to_string(detect_by));

    if (b + 1 < count && plans_[b + 1].staged) stage(b + 1);
    event(b);

    // status once the burst has left, if the next one has not begun
    size_t next_start = b + 1 < count ? bench_.bursts[b + 1].start : SIZE_MAX;
    bool left = wait(
        [&] {
          const BurstResult *result = result_of(b);
          return (result && result->last_seen) || env_.source.position() + 16 >= next_start || env_.source.done();
        },
        4ull * (bench_.stream->size() + 16 - env_.source.position()) + 40000);
    const BurstResult *result = result_of(b);
    if (left && result && result->last_seen && !exempt_[b] && b + 1 < count) {
      // the end marker waits for the results of the burst's words, which can come after its last symbol
      wait(
          [&] {
            return (env_.cycle % 32 == 0 && env_.apb.read(OK_RX_DONE_COUNT) - base_block_[kDoneCounter] ==
                                                model_read(OK_RX_DONE_COUNT) - base_model_[kDoneCounter]) ||
                   env_.source.position() + 16 >= next_start;
          },
          40000);
      env_.run(40);
      if (env_.source.position() + 8 < next_start) {
        aligned_ = true;
        compare("after burst " + std::to_string(b), b);
        compared_++;
      }
    }
  }

  env_.sink.set_policy(Backpressure::kNone);
  wait([&] { return env_.source.done(); }, 4ull * bench_.stream->size() + 40000);
  const BurstMode &last = plans_.back().mode;
  env_.run(8000 + 8L * (last.n() + last.guard));
  const BurstResult *final_result = result_of(count - 1);
  aligned_ = final_result && final_result->last_seen;
  compare("at the end", count - 1);

  // no sample arrives any more, so the front end's counts and levels are those of every sample sent
  const Register quiet[] = {
      {OK_RX_POWER0, "POWER0"}, {OK_RX_POWER1, "POWER1"}, {OK_RX_CFG_ERROR, "CFG_ERROR"},
  };
  for (const Register &reg : quiet) {
    uint32_t got = env_.apb.read(reg.address);
    char text[160];
    std::snprintf(text, sizeof(text), "at the end: %s reads 0x%08x, reference model 0x%08x", reg.name, got,
                  model_read(reg.address));
    env_.check(got == model_read(reg.address), text);
  }
  // CLIP_LEVEL is 0, so every sample counts. A sample accepted up to five cycles before a soft reset takes
  // effect has not reached its AGC step (front end chapter), so each soft reset may lose up to two of them.
  uint32_t clips = env_.apb.read(OK_RX_CLIP_EVENTS);
  uint32_t model_clips = model_read(OK_RX_CLIP_EVENTS);
  long lost = static_cast<long>(model_clips) - static_cast<long>(clips);
  char text[200];
  std::snprintf(text, sizeof(text), "at the end: CLIP_EVENTS %u, reference model %u, %ld lost over %ld soft resets",
                clips, model_clips, lost, soft_resets_);
  env_.check(lost >= 0 && lost <= 2 * soft_resets_, text);
  env_.measures.push_back("stress_clip_events_lost " + std::to_string(lost));
  env_.check(env_.apb.read(OK_RX_INPUT_ERROR_COUNT) == 0, "INPUT_ERROR_COUNT not zero with every strobe in step");
  check_received();

#ifdef TB_MODEL
  if (env_.model) {
    env_.compare_symbols_with_model(false);
    okm::Beat beat;
    long left = 0;
    while (env_.model->pop_beat(beat)) left++;
    env_.check(left == 0, "the model holds " + std::to_string(left) + " beats the stream never carried");
    std::vector<std::complex<double>> equalized;
    long symbols = 0;
    while (env_.model->pop_symbol(equalized)) symbols++;
    env_.check(symbols == 0, "the model holds " + std::to_string(symbols) + " equalized symbols the block never sent");
  }
  // every beat of the bursts received whole went through the model
  long whole_beats = 0;
  for (int b = 0; b < count; b++) {
    const BurstResult *result = result_of(b);
    if (result && result->last_seen && !exempt_[b]) whole_beats += static_cast<long>(result->symbols) * result->ndata;
  }
  char compared[160];
  std::snprintf(compared, sizeof(compared), "%ld LLR beats compared with the model, the whole bursts alone carry %ld",
                env_.scoreboard.model_compared, whole_beats);
  env_.check(env_.model && whole_beats > 0 && env_.scoreboard.model_compared >= whole_beats, compared);
  env_.check(env_.symbols_compared > 0, "no equalized subcarrier compared with the model");
#else
  env_.check(false, "built without the reference model, so no LLR can be compared");
#endif
  env_.measures.push_back("stress_soft_resets " + std::to_string(soft_resets_));
  env_.measures.push_back("stress_aborts " + std::to_string(aborts_));
  env_.measures.push_back("stress_id_restarts_after_abort " + std::to_string(id_restarts_));
  env_.measures.push_back("stress_events_in_sync_job " + std::to_string(in_sync_job_));
  env_.measures.push_back("stress_events_at_refresh " + std::to_string(at_refresh_));
  env_.measures.push_back("stress_events_left_out " + std::to_string(left_out_));
  env_.measures.push_back("stress_status_compares_between_bursts " + std::to_string(compared_));
  if (env_.failures) bench_.report();
  return 0;
}

int test_stress(Env &env) {
  Stress stress(env);
  return stress.run();
}

const bool registered = [] {
  extra_tests()["stress"] = test_stress;
  return true;
}();

}  // namespace

}  // namespace tb
