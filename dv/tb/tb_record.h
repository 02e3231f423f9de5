#pragma once

#include <cstdio>
#include <string>
#include <vector>

#include "tb_signal.h"

namespace tb {

// receiver settings the float model shares with the RTL run
struct RxSettings {
  int backoff = 0;
  double threshold = 0.3;
  int rise = 16;
  int fall = 8;
  double first_path_ratio = 0.5;
  int first_path_span = 8;
};

struct PlacedBurst {
  size_t start = 0;
  Burst burst;
};

void write_bursts_json(const std::string &path, const std::vector<PlacedBurst> &bursts, const RxSettings &rx);

class SampleRecorder {
 public:
  explicit SampleRecorder(const std::string &path);
  ~SampleRecorder();
  void add(int i0, int q0, int i1, int q1);

 private:
  FILE *file_;
};

}  // namespace tb
