#include "ok_model_units.h"

namespace okm {

Beat pack_beat(uint64_t lanes, int constellation, bool last, uint8_t burst_id, int symbol, bool last_symbol) {
  Beat beat;
  int bits = constellation_bits(constellation);
  uint64_t mask = bits >= 8 ? ~uint64_t(0) : (uint64_t(1) << (8 * bits)) - 1;
  beat.data = lanes & mask;
  beat.keep = static_cast<uint8_t>((1u << bits) - 1);
  beat.last = last;
  beat.user = burst_id | (uint32_t(symbol & 0xFFFF) << 8) | (uint32_t(constellation & 7) << 24) |
              (uint32_t(last_symbol) << 27);
  return beat;
}

}  // namespace okm
