#pragma once

#include <cstdint>
#include <vector>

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

}  // namespace tb
