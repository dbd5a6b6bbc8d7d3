// Every significand through the reciprocal and square root, and as divisor.
// The reference is the host SSE unit with FTZ and DAZ set, which follows the
// same flush rules as the operators, plus a canonical NaN.
#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <xmmintrin.h>

#include "Vtb_fpu_sweep.h"
#include "verilated.h"

namespace {

constexpr int kLatency = 8;
constexpr uint32_t kCanonicalNan = 0x7fc00000u;

uint32_t bits_of(float value) {
  uint32_t bits;
  std::memcpy(&bits, &value, sizeof bits);
  return bits;
}

float float_of(uint32_t bits) {
  float value;
  std::memcpy(&value, &bits, sizeof value);
  return value;
}

uint32_t settle(float value) {
  uint32_t bits = bits_of(value);
  if ((bits & 0x7f800000u) == 0x7f800000u && (bits & 0x007fffffu) != 0) return kCanonicalNan;
  return bits;
}

uint32_t ref_div(uint32_t a, uint32_t b) {
  return settle(_mm_cvtss_f32(_mm_div_ss(_mm_set_ss(float_of(a)), _mm_set_ss(float_of(b)))));
}

uint32_t ref_recip(uint32_t b) { return ref_div(0x3f800000u, b); }

uint32_t ref_sqrt(uint32_t a) {
  return settle(_mm_cvtss_f32(_mm_sqrt_ss(_mm_set_ss(float_of(a)))));
}

struct Expected {
  uint32_t a, b, root, div, recip, sqrt;
};

uint64_t xorshift(uint64_t &state) {
  state ^= state << 13;
  state ^= state >> 7;
  state ^= state << 17;
  return state;
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  _mm_setcsr(_mm_getcsr() | 0x8040);  // FTZ and DAZ

  Vtb_fpu_sweep top;
  uint64_t passed = 0, failed = 0, shown = 0;
  Expected ring[kLatency + 1] = {};
  bool ring_valid[kLatency + 1] = {};
  uint64_t cycle = 0;

  auto tick = [&]() {
    top.clk = 0;
    top.eval();
    top.clk = 1;
    top.eval();
    ++cycle;
  };

  top.rst_n = 0;
  top.in_valid = 0;
  top.clk = 0;
  top.eval();
  for (int i = 0; i < 4; ++i) tick();
  top.rst_n = 1;
  tick();

  auto check = [&](const char *name, uint32_t a, uint32_t b, uint32_t want, uint32_t got) {
    if (want == got) {
      ++passed;
      return;
    }
    ++failed;
    if (shown++ < 10)
      std::printf("%s: a %08" PRIx32 " b %08" PRIx32 " expected %08" PRIx32 " got %08" PRIx32 "\n",
                  name, a, b, want, got);
  };

  // Stimulus: every significand with a spread of exponents, then random pairs
  const uint64_t sweep = uint64_t{1} << 24;
  const uint64_t random_count = uint64_t{1} << 22;
  uint64_t state = 0x9e3779b97f4a7c15ull;
  const uint64_t total = sweep + random_count;

  for (uint64_t n = 0; n < total + kLatency; ++n) {
    bool drive = n < total;
    uint32_t a = 0, b = 0, root = 0;
    if (drive && n < sweep) {
      uint32_t frac = static_cast<uint32_t>(n & 0x7fffffu);
      uint32_t odd = static_cast<uint32_t>(n >> 23);
      uint32_t exps[4] = {1u, 127u, 253u, 254u};
      root = ((126u + odd) << 23) | frac;
      b = (exps[n & 3] << 23) | frac;
      a = (static_cast<uint32_t>(xorshift(state)) & 0x807fffffu) | (exps[(n >> 2) & 3] << 23);
    } else if (drive) {
      uint64_t r = xorshift(state);
      uint32_t ea = 1 + static_cast<uint32_t>(r % 254);
      uint32_t eb = 1 + static_cast<uint32_t>((r >> 8) % 254);
      if (r & (1ull << 60)) eb = (ea + 127 + static_cast<uint32_t>((r >> 16) % 5) - 2) & 0xff;
      a = ((r >> 20) & 0x80000000u) | (ea << 23) | static_cast<uint32_t>((r >> 24) & 0x7fffff);
      b = ((r >> 21) & 0x80000000u) | (eb << 23) | static_cast<uint32_t>((r >> 40) & 0x7fffff);
      root = a;
    }
    top.in_valid = drive;
    top.in_a = a;
    top.in_b = b;
    top.in_root = root;
    int slot = static_cast<int>(cycle % (kLatency + 1));
    ring_valid[slot] = drive;
    if (drive) ring[slot] = {a, b, root, ref_div(a, b), ref_recip(b), ref_sqrt(root)};
    tick();

    // The operation presented kLatency edges ago, the same slot as cycle + 1
    int out_slot = static_cast<int>((cycle + 1) % (kLatency + 1));
    bool want_valid = ring_valid[out_slot];
    if (top.div_valid != want_valid || top.recip_valid != want_valid ||
        top.sqrt_valid != want_valid) {
      ++failed;
      if (shown++ < 10) std::printf("valid mismatch at cycle %" PRIu64 "\n", cycle);
      continue;
    }
    if (want_valid) {
      const Expected &e = ring[out_slot];
      check("div", e.a, e.b, e.div, top.div_result);
      check("recip", e.b, 0, e.recip, top.recip_result);
      check("sqrt", e.root, 0, e.sqrt, top.sqrt_result);
    }
  }

  std::printf("sweep of %" PRIu64 " operand pairs\n", total);
  std::printf("%" PRIu64 " passed, %" PRIu64 " failed\n", passed, failed);
  top.final();
  return failed == 0 && passed == 3 * total ? 0 : 1;
}
