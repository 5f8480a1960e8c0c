// =============================================================================
// width_rule.h : exponent window width and its product count
// =============================================================================

#ifndef WIDTH_RULE_H
#define WIDTH_RULE_H

#include <algorithm>
#include <cstdint>
#include <cstdlib>
#include <string>
#include <vector>

#include "harness.h"
#include "operands.h"

namespace tb {

// =============================================================================
// Width of a job
// =============================================================================

// Largest width whose table fits the window beside the eight fixed regions
inline unsigned width_size_limit(unsigned size_bits) {
  unsigned words = std::max(3u, (size_bits + 63u) / 64u);
  unsigned padded = (words + 3u) / 4u * 4u;
  unsigned limit = 2;
  for (unsigned width = 2; width <= 6; ++width) {
    if ((8u + (1u << (width - 1))) * padded <= 1024u) limit = width;
  }
  return limit;
}

inline unsigned width_length_limit(unsigned exponent_bits) {
  if (exponent_bits >= 672) return 6;
  if (exponent_bits >= 240) return 5;
  if (exponent_bits >= 80) return 4;
  if (exponent_bits >= 24) return 3;
  return 2;
}

// exponent_bits is b of the value of the exponent scanned, N - 2 for MOD_INV
inline unsigned window_width(uint32_t width_reg, unsigned size_bits, unsigned exponent_bits) {
  unsigned width = std::min(std::max(width_reg & 7u, 2u), 6u);
  return std::min({width, width_size_limit(size_bits), width_length_limit(exponent_bits)});
}

// =============================================================================
// Product count
// =============================================================================

// Table, squarings and window multiplies of a left-to-right sliding window.
// The first window takes the accumulator from the table, and with
// `first_window_squared` its bits still cost a squaring each, as in a
// sequence that squares once for every bit below the top one. Tests use the
// count only to pick inputs whose widths cost different products, never as
// an expected cycle count.
inline unsigned window_products(const Bytes& exponent, unsigned width,
                                bool first_window_squared = false) {
  unsigned bits = bit_length(exponent);
  auto bit = [&](unsigned index) {
    return (exponent[exponent.size() - 1 - index / 8] >> (index % 8)) & 1;
  };
  unsigned products = 1u << (width - 1);
  bool first = true;
  int top = int(bits) - 1;
  while (top >= 0) {
    if (!bit(unsigned(top))) {
      if (!first) ++products;
      --top;
      continue;
    }
    int low = std::max(top - int(width) + 1, 0);
    while (!bit(unsigned(low))) ++low;
    unsigned length = unsigned(top - low + 1);
    if (!first) products += length + 1;
    if (first && first_window_squared) products += length - 1;
    first = false;
    top = low - 1;
  }
  return products;
}

// True when every two of the widths cost at least two products apart, with
// and without squarings for the first window
inline bool widths_apart(const Bytes& exponent, const std::vector<unsigned>& widths) {
  for (bool squared : {false, true}) {
    for (size_t i = 0; i < widths.size(); ++i) {
      for (size_t j = i + 1; j < widths.size(); ++j) {
        int first = int(window_products(exponent, widths[i], squared));
        int second = int(window_products(exponent, widths[j], squared));
        if (std::abs(first - second) < 2) return false;
      }
    }
  }
  return true;
}

// =============================================================================
// Comparison of runs
// =============================================================================

struct WidthRun {
  std::string label;
  unsigned width;  // by the rule
  uint32_t cycles;
};

// Failures are deferred, so every run of the group is compared
void compare_runs(Harness& h, const std::string& group, const std::vector<WidthRun>& runs);

}  // namespace tb

#endif  // WIDTH_RULE_H
