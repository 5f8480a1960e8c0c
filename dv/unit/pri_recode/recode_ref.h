// =============================================================================
// recode_ref.h : reference recoding, partition and token model
// =============================================================================

#ifndef RECODE_REF_H
#define RECODE_REF_H

#include <openssl/bn.h>

#include <cstdint>
#include <string>
#include <vector>

namespace recode_ref {

struct Window {
  unsigned start;  // position of the lowest digit
  int value;       // odd, signed
  bool operator==(const Window& other) const {
    return start == other.start && value == other.value;
  }
};

struct Token {
  unsigned shift;
  unsigned digit;
  bool negative;
  bool last;
  bool operator==(const Token& other) const {
    return shift == other.shift && digit == other.digit && negative == other.negative &&
           last == other.last;
  }
};

// Digits, least significant first
std::vector<int> binary_digits(const BIGNUM* exponent);
std::vector<int> csd_digits(const BIGNUM* exponent);

// Constant-length-nonzero partition, least significant window first
std::vector<Window> partition(const std::vector<int>& digits, unsigned width);

// Token stream of a partition, most significant window first
std::vector<Token> tokens_of(const std::vector<Window>& windows);

// Windows recovered from a token stream, least significant first
std::vector<Window> windows_of(const std::vector<Token>& tokens);

// Sum of digit * 2^position over a token stream
void evaluate(const std::vector<Token>& tokens, BIGNUM* result, BN_CTX* ctx);

// Partition written most significant window first, each window in
// parentheses, '-' for a digit of -1
std::string render(const std::vector<Window>& windows, unsigned width, unsigned length,
                   bool signed_digits);

std::string describe(const Token& token);

}  // namespace recode_ref

#endif
