// =============================================================================
// openssl_seed.cpp : OpenSSL random numbers drawn from the test seed
// =============================================================================

// The legacy random method is the one way to replace every draw of the
// library, key generation and primality tests included
#define OPENSSL_SUPPRESS_DEPRECATED

#include <openssl/rand.h>

#include <random>

#include "operands.h"

namespace tb {

namespace {

std::mt19937_64 stream;

int stream_bytes(unsigned char* buffer, int count) {
  for (int i = 0; i < count; ++i) buffer[i] = static_cast<unsigned char>(stream());
  return 1;
}

int stream_seed(const void*, int) { return 1; }
int stream_add(const void*, int, double) { return 1; }
int stream_status() { return 1; }

const RAND_METHOD kStream = {stream_seed, stream_bytes, nullptr, stream_add, stream_bytes,
                             stream_status};

}  // namespace

void seed_openssl(uint64_t seed) {
  stream.seed(seed ^ 0x0b5e55edc0ffeeULL);
  TB_CHECK(RAND_set_rand_method(&kStream) == 1, "OpenSSL refused the seeded random method");
}

}  // namespace tb
