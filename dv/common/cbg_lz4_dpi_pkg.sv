// LZ4 reference functions from liblz4 (dv/common/cbg_lz4_dpi.c)

package cbg_lz4_dpi_pkg;

  // Bytes are little-endian in the vectors (byte 0 in bits 7:0), as in a
  // chunk-buffer line. A block shorter than 4,096 bytes sits at the bottom.
  import "DPI-C" function int cbg_lz4_decompress(
    input  bit [32767:0] block,
    input  int           src_length,
    output bit [32767:0] chunk
  );

  import "DPI-C" function int cbg_lz4_compress_default(input bit [32767:0] chunk);

endpackage
