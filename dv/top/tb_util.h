// =============================================================================
// tb_util.h : random numbers, failures and byte helpers
// =============================================================================

#ifndef TB_UTIL_H
#define TB_UTIL_H

#include <cstdint>
#include <cstdio>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

namespace tb {

// =============================================================================
// Failure
// =============================================================================

struct TestFailure : std::runtime_error {
  explicit TestFailure(const std::string& what) : std::runtime_error(what) {}
};

std::string format(const char* fmt, ...) __attribute__((format(printf, 1, 2)));

[[noreturn]] void fail(const std::string& reason);

#define TB_CHECK(cond, ...)                             \
  do {                                                  \
    if (!(cond)) ::tb::fail(::tb::format(__VA_ARGS__)); \
  } while (0)

// =============================================================================
// Random numbers
// =============================================================================

class Rng {
 public:
  explicit Rng(uint64_t seed = 1) : engine_(seed) {}
  uint64_t next() { return engine_(); }
  // Uniform in [low, high]
  uint64_t range(uint64_t low, uint64_t high) {
    if (high <= low) return low;
    return low + engine_() % (high - low + 1);
  }
  bool chance(double probability) {
    if (probability <= 0.0) return false;
    if (probability >= 1.0) return true;
    return std::uniform_real_distribution<double>(0.0, 1.0)(engine_) < probability;
  }
  std::vector<uint8_t> bytes(size_t count) {
    std::vector<uint8_t> out(count);
    for (auto& byte : out) byte = static_cast<uint8_t>(engine_());
    return out;
  }

 private:
  std::mt19937_64 engine_;
};

// =============================================================================
// Bytes
// =============================================================================

std::string hex(const std::vector<uint8_t>& bytes, size_t limit = 48);

inline uint64_t load_le(const uint8_t* bytes, unsigned count) {
  uint64_t value = 0;
  for (unsigned i = 0; i < count; ++i) value |= uint64_t(bytes[i]) << (8 * i);
  return value;
}

inline void store_le(uint8_t* bytes, uint64_t value, unsigned count) {
  for (unsigned i = 0; i < count; ++i) bytes[i] = static_cast<uint8_t>(value >> (8 * i));
}

}  // namespace tb

#endif  // TB_UTIL_H
