// Testbench random numbers

#pragma once

#include <cstdint>

namespace tb {

// Splitmix64 finalizer
inline uint64_t mix64(uint64_t x) {
  x += 0x9E3779B97F4A7C15ULL;
  x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ULL;
  x = (x ^ (x >> 27)) * 0x94D049BB133111EBULL;
  return x ^ (x >> 31);
}

class Rng {
 public:
  explicit Rng(uint64_t seed = 1) : state_(mix64(seed)) {}
  void seed(uint64_t seed) { state_ = mix64(seed); }

  uint64_t next() {
    state_ += 0x9E3779B97F4A7C15ULL;
    return mix64(state_);
  }
  double uniform() { return (next() >> 11) * (1.0 / 9007199254740992.0); }
  bool chance(double p) { return p >= 1.0 || (p > 0.0 && uniform() < p); }
  int below(int n) { return static_cast<int>(next() % static_cast<uint64_t>(n)); }

 private:
  uint64_t state_;
};

}  // namespace tb
