#include "tb_record.h"

#include <cstdint>
#include <fstream>

namespace tb {

template <typename T>
static void write_list(std::ofstream &out, const std::vector<T> &values) {
  out << "[";
  for (size_t i = 0; i < values.size(); i++) out << (i ? "," : "") << values[i];
  out << "]";
}

void write_bursts_json(const std::string &path, const std::vector<PlacedBurst> &bursts, const RxSettings &rx) {
  std::ofstream out(path);
  out.precision(17);
  out << "[\n";
  for (size_t b = 0; b < bursts.size(); b++) {
    const Burst &burst = bursts[b].burst;
    const BurstMode &mode = burst.mode;
    out << " {\"start\":" << bursts[b].start << ",\"log2n\":" << mode.layout.log2n << ",\"guard\":" << mode.guard
        << ",\"repeat\":" << mode.repeat << ",\"sts_repeats\":" << mode.sts_repeats << ",\"nsym\":" << mode.nsym
        << ",\"two_ant\":" << (mode.two_ant ? 1 : 0) << ",\"constellation\":" << mode.constellation
        << ",\"backoff\":" << rx.backoff << ",\"threshold\":" << rx.threshold << ",\"rise\":" << rx.rise
        << ",\"fall\":" << rx.fall << ",\"first_path_ratio\":" << rx.first_path_ratio
        << ",\"first_path_span\":" << rx.first_path_span << ",\n  \"data_bins\":";
    write_list(out, mode.layout.data_bins);
    out << ",\"pilot_bins\":";
    write_list(out, mode.layout.pilot_bins);
    std::vector<int> negative(mode.layout.pilot_negative.begin(), mode.layout.pilot_negative.end());
    out << ",\"pilot_negative\":";
    write_list(out, negative);
    out << ",\n  \"lts\":[";
    for (size_t k = 0; k < mode.layout.lts.size(); k++) {
      out << (k ? "," : "") << "[" << mode.layout.lts[k].re << "," << mode.layout.lts[k].im << "]";
    }
    for (int part = 0; part < 2; part++) {
      out << "],\n  \"" << (part ? "points_im" : "points_re") << "\":[";
      for (size_t s = 0; s < burst.points.size(); s++) {
        std::vector<double> values;
        for (const cd &p : burst.points[s]) values.push_back(part ? p.imag() : p.real());
        out << (s ? "," : "");
        write_list(out, values);
      }
    }
    out << "]}" << (b + 1 < bursts.size() ? "," : "") << "\n";
  }
  out << "]\n";
}

SampleRecorder::SampleRecorder(const std::string &path) : file_(std::fopen(path.c_str(), "wb")) {}

SampleRecorder::~SampleRecorder() {
  if (file_) std::fclose(file_);
}

void SampleRecorder::add(int i0, int q0, int i1, int q1) {
  int16_t values[4] = {static_cast<int16_t>(i0), static_cast<int16_t>(q0), static_cast<int16_t>(i1),
                       static_cast<int16_t>(q1)};
  if (file_) std::fwrite(values, sizeof(values), 1, file_);
}

}  // namespace tb
