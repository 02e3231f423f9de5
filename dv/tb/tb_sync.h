#pragma once

#include <cstdint>
#include <map>
#include <string>
#include <vector>

#include "tb_bench.h"
#include "tb_env.h"

namespace tb {

constexpr int kSyncLags = 32;

struct SyncWord {
  std::vector<int> chips;
  std::vector<double> inverse;  // kSyncLags x kSyncLags, row-major
};

std::vector<double> sync_autocorrelation(const std::vector<int> &chips);
void check_inverse(Env &env, const SyncWord &word);
std::vector<uint16_t> sync_matrix(const SyncWord &word, const BurstMode &mode);

int refresh_offset(int n, int guard, int length, int period, bool two_ant);
int refresh_offset(const BurstMode &mode);
// the draw with the lowest noise gain of a few, checked against its own inverse
SyncWord draw_sync_word(Env &env, int length, Rng &rng);
// rsp_overwritten of a ring read port forced for a few cycles, delay cycles into the next request of
// count samples (0 for any) on port 0 (FFT feeder) or 1 (correlator feeder)
bool arm_ring_poison(Env &env, int port, int count, int delay);
void check_refresh_jobs(Env &env, const std::vector<BurstMode> &modes, const std::vector<RxConfig> &configs);

struct SyncSetup {
  int length = 255;
  int period = 1;
  int refresh = 1;
  int weight = 0;
  uint32_t quality = 0x0400;
  double amplitude = 2.0;
  int change = 4;
};

void recommended(int length, double amplitude, int &weight, int &change);
SyncSetup read_setup(Env &env, const std::string &suffix = "");
void apply_setup(Env &env, const std::map<int, SyncWord> &words, const SyncSetup &setup, BurstMode &mode,
                 RxConfig &rx);
long symbol_start(const BurstMode &mode, int m);
int found_words(const BurstMode &mode, const RxConfig &rx);
int applied_shift(int shift);
void check_sync_counts(Env &env, const std::vector<BurstMode> &modes, const std::vector<RxConfig> &configs,
                       int bursts_counted);
void check_refresh_slots(Env &env, const Bench &bench, const std::vector<BurstMode> &modes,
                         const std::vector<RxConfig> &configs);

struct Evm {
  double error = 0.0;
  double power = 0.0;
  long count = 0;
  double db() const { return count && power > 0.0 ? 10.0 * std::log10(error / power) : 0.0; }
};

void add_evm(Env &env, const Bench &bench, int g, int first, Evm &evm);

}  // namespace tb
