// SHA-256 reference values for the testbenches, computed by OpenSSL's libcrypto

// The midstate needs the chaining value after one block, which only the
// low-level SHA256_* calls expose. OpenSSL 3 marks them deprecated but still
// ships them, so we silence the deprecation attribute here rather than in
// every simulator's compiler flags.
#define OPENSSL_SUPPRESS_DEPRECATED

#include <openssl/evp.h>
#include <openssl/sha.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

#define CBG_SALT_BYTES 64
#define CBG_CHUNK_BYTES 4096
#define CBG_DIGEST_BYTES 32

// Byte i of a packed vector is bits 8i+7 to 8i, and the simulator hands the
// vector over in 32-bit words, lowest bits first.
static void unpack_bytes(const svBitVecVal *vector, uint8_t *bytes, int count) {
  for (int i = 0; i < count; i++) {
    bytes[i] = (uint8_t)(vector[i / 4] >> (8 * (i % 4)));
  }
}

// A 256-bit result is written with its first word (H0, or digest bytes 0..3)
// in the top 32 bits, as the design's digest port and midstate table hold it.
static void pack_words(const uint32_t *words, svBitVecVal *vector) {
  for (int i = 0; i < 8; i++) {
    vector[7 - i] = words[i];
  }
}

void cbg_sha256_midstate(const svBitVecVal *salt, svBitVecVal *midstate) {
  uint8_t bytes[CBG_SALT_BYTES];
  SHA256_CTX context;

  unpack_bytes(salt, bytes, CBG_SALT_BYTES);
  if (!SHA256_Init(&context) || !SHA256_Update(&context, bytes, CBG_SALT_BYTES)) {
    fprintf(stderr, "cbg_sha256_midstate: libcrypto failed\n");
    abort();
  }

  // Exactly one block went in, so h[] is the compressed state and nothing is buffered
  if (context.num != 0) {
    fprintf(stderr, "cbg_sha256_midstate: salt block not compressed\n");
    abort();
  }
  pack_words(context.h, midstate);
}

void cbg_sha256_salted(const svBitVecVal *salt, const svBitVecVal *chunk, svBitVecVal *digest) {
  static uint8_t message[CBG_SALT_BYTES + CBG_CHUNK_BYTES];
  uint8_t result[CBG_DIGEST_BYTES];
  uint32_t words[8];
  unsigned int length = 0;

  unpack_bytes(salt, message, CBG_SALT_BYTES);
  unpack_bytes(chunk, message + CBG_SALT_BYTES, CBG_CHUNK_BYTES);
  if (!EVP_Digest(message, sizeof(message), result, &length, EVP_sha256(), NULL) ||
      length != CBG_DIGEST_BYTES) {
    fprintf(stderr, "cbg_sha256_salted: libcrypto failed\n");
    abort();
  }

  for (int i = 0; i < 8; i++) {
    words[i] = ((uint32_t)result[4 * i] << 24) | ((uint32_t)result[4 * i + 1] << 16) |
               ((uint32_t)result[4 * i + 2] << 8) | (uint32_t)result[4 * i + 3];
  }
  pack_words(words, digest);
}

#ifdef __cplusplus
}
#endif
