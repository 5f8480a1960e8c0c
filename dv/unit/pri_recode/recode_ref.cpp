// =============================================================================
// recode_ref.cpp : reference recoding, partition and token model
// =============================================================================

#include "recode_ref.h"

#include <cstdio>
#include <cstdlib>
#include <memory>

namespace recode_ref {

namespace {

using BnPtr = std::unique_ptr<BIGNUM, decltype(&BN_free)>;

// Non-adjacent form of a small integer, least significant first
std::vector<int> small_naf(long value) {
  std::vector<int> digits;
  while (value != 0) {
    int digit = 0;
    if (value & 1) {
      long mod4 = ((value % 4) + 4) % 4;
      digit = (mod4 == 1) ? 1 : -1;
      value -= digit;
    }
    digits.push_back(digit);
    value /= 2;
  }
  return digits;
}

}  // namespace

// =============================================================================
// Recoding
// =============================================================================

std::vector<int> binary_digits(const BIGNUM* exponent) {
  std::vector<int> digits(BN_num_bits(exponent));
  for (size_t i = 0; i < digits.size(); ++i) digits[i] = BN_is_bit_set(exponent, int(i)) ? 1 : 0;
  return digits;
}

// Textbook right-to-left recoding on the integer itself: while k is odd,
// take the digit 2 - (k mod 4) and subtract it, then halve.
std::vector<int> csd_digits(const BIGNUM* exponent) {
  BnPtr k(BN_dup(exponent), &BN_free);
  std::vector<int> digits;
  while (!BN_is_zero(k.get())) {
    int digit = 0;
    if (BN_is_odd(k.get())) {
      BN_ULONG mod4 = BN_mod_word(k.get(), 4);
      digit = (mod4 == 1) ? 1 : -1;
      if (digit == 1) {
        BN_sub_word(k.get(), 1);
      } else {
        BN_add_word(k.get(), 1);
      }
    }
    digits.push_back(digit);
    BN_rshift1(k.get(), k.get());
  }
  return digits;
}

// =============================================================================
// Partition
// =============================================================================

std::vector<Window> partition(const std::vector<int>& digits, unsigned width) {
  std::vector<Window> windows;
  size_t position = 0;
  while (position < digits.size()) {
    if (digits[position] == 0) {
      ++position;
      continue;
    }
    int value = 0;
    for (unsigned j = 0; j < width && position + j < digits.size(); ++j) {
      value += digits[position + j] * (1 << j);
    }
    windows.push_back({unsigned(position), value});
    position += width;
  }
  return windows;
}

// =============================================================================
// Tokens
// =============================================================================

std::vector<Token> tokens_of(const std::vector<Window>& windows) {
  std::vector<Token> tokens;
  for (size_t index = windows.size(); index-- > 0;) {
    const Window& window = windows[index];
    unsigned shift = (index + 1 == windows.size()) ? 0 : windows[index + 1].start - window.start;
    tokens.push_back({shift, unsigned(std::abs(window.value)), window.value < 0, false});
  }
  if (!windows.empty() && windows.front().start != 0) {
    tokens.push_back({windows.front().start, 0, false, false});
  }
  if (!tokens.empty()) tokens.back().last = true;
  return tokens;
}

std::vector<Window> windows_of(const std::vector<Token>& tokens) {
  std::vector<Window> windows;
  unsigned position = 0;
  for (size_t index = tokens.size(); index-- > 0;) {
    if (tokens[index].digit != 0) {
      int value = int(tokens[index].digit);
      windows.push_back({position, tokens[index].negative ? -value : value});
    }
    position += tokens[index].shift;
  }
  return windows;
}

void evaluate(const std::vector<Token>& tokens, BIGNUM* result, BN_CTX* ctx) {
  (void)ctx;
  BN_zero(result);
  for (const Token& token : tokens) {
    BN_lshift(result, result, int(token.shift));
    if (token.negative) {
      BN_sub_word(result, token.digit);
    } else {
      BN_add_word(result, token.digit);
    }
  }
}

// =============================================================================
// Text form
// =============================================================================

std::string render(const std::vector<Window>& windows, unsigned width, unsigned length,
                   bool signed_digits) {
  std::vector<int> digits(length, 0);
  std::vector<bool> window_low(length, false);
  for (const Window& window : windows) {
    std::vector<int> local;
    if (signed_digits) {
      local = small_naf(window.value);
    } else {
      for (long value = window.value; value != 0; value >>= 1) local.push_back(int(value & 1));
    }
    for (size_t j = 0; j < local.size(); ++j) {
      if (window.start + j < length) digits[window.start + j] = local[j];
    }
    if (window.start < length) window_low[window.start] = true;
  }

  // Group boundaries, most significant first
  std::string text;
  unsigned position = length;
  while (position > 0) {
    unsigned top = position;
    unsigned low = top - 1;
    bool nonzero_group = false;
    for (const Window& window : windows) {
      unsigned window_top = std::min(window.start + width, length);
      if (window.start < top && window_top >= top) {
        low = window.start;
        nonzero_group = true;
      }
    }
    if (!nonzero_group) {
      while (low > 0 && !window_low[low - 1]) {
        bool covered = false;
        for (const Window& window : windows) {
          if (window.start <= low - 1 && low - 1 < window.start + width) covered = true;
        }
        if (covered) break;
        --low;
      }
    }
    text += '(';
    for (unsigned p = top; p-- > low;) text += (digits[p] < 0) ? '-' : char('0' + digits[p]);
    text += ')';
    position = low;
  }
  return text;
}

std::string describe(const Token& token) {
  char buffer[96];
  std::snprintf(buffer, sizeof(buffer), "{shift %u, digit %s%u%s}", token.shift,
                token.negative ? "-" : "", token.digit, token.last ? ", last" : "");
  return buffer;
}

}  // namespace recode_ref
