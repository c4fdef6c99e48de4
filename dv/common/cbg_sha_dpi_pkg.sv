// SHA-256 reference functions from libcrypto (dv/common/cbg_sha_dpi.c)

package cbg_sha_dpi_pkg;

  // Salt and chunk bytes are little-endian in the vector (byte 0 in bits 7:0),
  // as in a chunk-buffer line. Results hold H0 or digest bytes 0 to 3 in the
  // top word.
  import "DPI-C" function void cbg_sha256_midstate(
    input  bit [511:0] salt,
    output bit [255:0] midstate
  );

  import "DPI-C" function void cbg_sha256_salted(
    input  bit [  511:0] salt,
    input  bit [32767:0] chunk,
    output bit [  255:0] digest
  );

endpackage
