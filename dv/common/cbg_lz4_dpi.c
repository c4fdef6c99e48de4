// LZ4 reference calls for the testbenches, made through liblz4

#include <lz4.h>
#include <stdint.h>
#include <string.h>

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

#define CBG_CHUNK_BYTES 4096

// Byte i of a packed vector is bits 8i+7 to 8i, handed over in 32-bit words
// with the lowest bits first
static void unpack_bytes(const svBitVecVal *vector, uint8_t *bytes, int count) {
  for (int i = 0; i < count; i++) {
    bytes[i] = (uint8_t)(vector[i / 4] >> (8 * (i % 4)));
  }
}

static void pack_bytes(const uint8_t *bytes, svBitVecVal *vector, int count) {
  for (int w = 0; w < count / 4; w++) {
    vector[w] = (svBitVecVal)bytes[4 * w] | ((svBitVecVal)bytes[4 * w + 1] << 8) |
                ((svBitVecVal)bytes[4 * w + 2] << 16) | ((svBitVecVal)bytes[4 * w + 3] << 24);
  }
}

// Decodes a block of src_length bytes into at most one chunk. Returns what
// LZ4_decompress_safe returns: the decoded size, or a negative value for a
// malformed block.
int cbg_lz4_decompress(const svBitVecVal *block, int src_length, svBitVecVal *chunk) {
  static uint8_t source[CBG_CHUNK_BYTES];
  static uint8_t result[CBG_CHUNK_BYTES];
  int size;

  if (src_length < 0 || src_length > CBG_CHUNK_BYTES) return -1;
  unpack_bytes(block, source, CBG_CHUNK_BYTES);
  memset(result, 0, sizeof(result));
  size = LZ4_decompress_safe((const char *)source, (char *)result, src_length, CBG_CHUNK_BYTES);
  pack_bytes(result, chunk, CBG_CHUNK_BYTES);
  return size;
}

// Size of LZ4_compress_default's block for the chunk
int cbg_lz4_compress_default(const svBitVecVal *chunk) {
  static uint8_t source[CBG_CHUNK_BYTES];
  static char block[LZ4_COMPRESSBOUND(CBG_CHUNK_BYTES)];

  unpack_bytes(chunk, source, CBG_CHUNK_BYTES);
  return LZ4_compress_default((const char *)source, block, CBG_CHUNK_BYTES, (int)sizeof(block));
}

#ifdef __cplusplus
}
#endif
