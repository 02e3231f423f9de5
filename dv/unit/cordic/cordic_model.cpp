#include <cstdint>

// Bit-exact model of ok_cordic as specified in the library chapter.

namespace {

const uint64_t kAtanTable[40] = {
    0x200000000000ULL, 0x12e4051d9df3ULL, 0x09fb385b5ee4ULL, 0x051111d41ddeULL,
    0x028b0d430e59ULL, 0x0145d7e15904ULL, 0x00a2f61e5c28ULL, 0x00517c5511d4ULL,
    0x0028be5346d1ULL, 0x00145f2ebb31ULL, 0x000a2f980092ULL, 0x000517cc14a8ULL,
    0x00028be60ce0ULL, 0x000145f306c1ULL, 0x0000a2f9836bULL, 0x0000517cc1b7ULL,
    0x000028be60dcULL, 0x0000145f306eULL, 0x00000a2f9837ULL, 0x00000517cc1bULL,
    0x0000028be60eULL, 0x00000145f307ULL, 0x000000a2f983ULL, 0x000000517cc2ULL,
    0x00000028be61ULL, 0x000000145f30ULL, 0x0000000a2f98ULL, 0x0000000517ccULL,
    0x000000028be6ULL, 0x0000000145f3ULL, 0x00000000a2faULL, 0x00000000517dULL,
    0x0000000028beULL, 0x00000000145fULL, 0x000000000a30ULL, 0x000000000518ULL,
    0x00000000028cULL, 0x000000000146ULL, 0x0000000000a3ULL, 0x000000000051ULL
};

const int kTableBits = 48;

uint64_t mask(int bits) { return bits >= 64 ? ~0ULL : (1ULL << bits) - 1; }

int64_t wrap_signed(int64_t value, int bits) {
  uint64_t raw = static_cast<uint64_t>(value) & mask(bits);
  if (raw >> (bits - 1)) raw |= ~mask(bits);
  return static_cast<int64_t>(raw);
}

uint64_t atan_step(int index, int z_bits) {
  if (z_bits >= kTableBits) return kAtanTable[index];
  int drop = kTableBits - z_bits;
  return (kAtanTable[index] + (1ULL << (drop - 1))) >> drop;
}

}  // namespace

extern "C" void cordic_model(int angle_w, int iterations, int xy_guard, int angle_guard,
                             long long x_in, long long y_in, long long* angle, long long* mag) {
  const int z_bits = angle_w + angle_guard;
  int64_t x = static_cast<int64_t>(x_in) * (1LL << xy_guard);
  int64_t y = static_cast<int64_t>(y_in) * (1LL << xy_guard);
  uint64_t z = 0;
  if (x_in < 0) {
    x = -x;
    y = -y;
    z = 1ULL << (z_bits - 1);
  }
  for (int i = 0; i < iterations; ++i) {
    const int64_t x_shift = x >> i;
    const int64_t y_shift = y >> i;
    if (y >= 0) {
      x += y_shift;
      y -= x_shift;
      z += atan_step(i, z_bits);
    } else {
      x -= y_shift;
      y += x_shift;
      z -= atan_step(i, z_bits);
    }
    z &= mask(z_bits);
  }
  const uint64_t z_half = angle_guard > 0 ? 1ULL << (angle_guard - 1) : 0;
  const int64_t xy_half = xy_guard > 0 ? 1LL << (xy_guard - 1) : 0;
  uint64_t rounded = ((z + z_half) & mask(z_bits)) >> angle_guard;
  *angle = (x_in == 0 && y_in == 0) ? 0 : wrap_signed(static_cast<int64_t>(rounded), angle_w);
  *mag = (x + xy_half) >> xy_guard;
}
