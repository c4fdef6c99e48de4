// SHA-256 constants, word functions and chunk geometry for the SHA farm

package cbg_sha_pkg;

  localparam int unsigned WordW = 32;
  localparam int unsigned StateWords = 8;
  localparam int unsigned WindowWords = 16;
  localparam int unsigned Rounds = 64;
  localparam int unsigned RoundW = $clog2(Rounds);

  // A chunk is 64 data blocks followed by one block of padding and length
  localparam int unsigned SaltBytes = 64;
  localparam int unsigned ChunkBytes = 4096;
  localparam int unsigned DataBlocks = cbg_pkg::LinesPerChunk;
  localparam int unsigned LengthBlock = DataBlocks;
  localparam int unsigned BlockW = $clog2(DataBlocks + 1);
  localparam logic [63:0] MessageBits = 64'(SaltBytes + ChunkBytes) * 64'd8;

  typedef logic [WordW-1:0] word_t;
  typedef word_t [WindowWords-1:0] window_t;
  typedef logic [RoundW-1:0] round_t;
  typedef logic [BlockW-1:0] block_t;

  // Working variables, also used for chaining values and digests. Field a
  // sits in the top bits, so a chaining value reads as H0 first.
  typedef struct packed {
    word_t a;
    word_t b;
    word_t c;
    word_t d;
    word_t e;
    word_t f;
    word_t g;
    word_t h;
  } state_t;

  typedef struct packed {
    word_t sum;
    word_t carry;
  } carry_save_t;

  localparam word_t [Rounds-1:0] RoundConstants = {
    32'hc67178f2,
    32'hbef9a3f7,
    32'ha4506ceb,
    32'h90befffa,
    32'h8cc70208,
    32'h84c87814,
    32'h78a5636f,
    32'h748f82ee,
    32'h682e6ff3,
    32'h5b9cca4f,
    32'h4ed8aa4a,
    32'h391c0cb3,
    32'h34b0bcb5,
    32'h2748774c,
    32'h1e376c08,
    32'h19a4c116,
    32'h106aa070,
    32'hf40e3585,
    32'hd6990624,
    32'hd192e819,
    32'hc76c51a3,
    32'hc24b8b70,
    32'ha81a664b,
    32'ha2bfe8a1,
    32'h92722c85,
    32'h81c2c92e,
    32'h766a0abb,
    32'h650a7354,
    32'h53380d13,
    32'h4d2c6dfc,
    32'h2e1b2138,
    32'h27b70a85,
    32'h14292967,
    32'h06ca6351,
    32'hd5a79147,
    32'hc6e00bf3,
    32'hbf597fc7,
    32'hb00327c8,
    32'ha831c66d,
    32'h983e5152,
    32'h76f988da,
    32'h5cb0a9dc,
    32'h4a7484aa,
    32'h2de92c6f,
    32'h240ca1cc,
    32'h0fc19dc6,
    32'hefbe4786,
    32'he49b69c1,
    32'hc19bf174,
    32'h9bdc06a7,
    32'h80deb1fe,
    32'h72be5d74,
    32'h550c7dc3,
    32'h243185be,
    32'h12835b01,
    32'hd807aa98,
    32'hab1c5ed5,
    32'h923f82a4,
    32'h59f111f1,
    32'h3956c25b,
    32'he9b5dba5,
    32'hb5c0fbcf,
    32'h71374491,
    32'h428a2f98
  };

  // Word functions
  function automatic word_t rotr(input word_t x, input int unsigned n);
    return (x >> n) | (x << (WordW - n));
  endfunction

  function automatic word_t big_sigma0(input word_t x);
    return rotr(x, 2) ^ rotr(x, 13) ^ rotr(x, 22);
  endfunction

  function automatic word_t big_sigma1(input word_t x);
    return rotr(x, 6) ^ rotr(x, 11) ^ rotr(x, 25);
  endfunction

  function automatic word_t small_sigma0(input word_t x);
    return rotr(x, 7) ^ rotr(x, 18) ^ (x >> 3);
  endfunction

  function automatic word_t small_sigma1(input word_t x);
    return rotr(x, 17) ^ rotr(x, 19) ^ (x >> 10);
  endfunction

  function automatic word_t choose(input word_t x, input word_t y, input word_t z);
    return (x & y) ^ (~x & z);
  endfunction

  function automatic word_t majority(input word_t x, input word_t y, input word_t z);
    return (x & y) ^ (x & z) ^ (y & z);
  endfunction

  // 3:2 compressor over a word
  function automatic carry_save_t compress(input word_t x, input word_t y, input word_t z);
    carry_save_t result;
    result.sum   = x ^ y ^ z;
    result.carry = ((x & y) | (x & z) | (y & z)) << 1;
    return result;
  endfunction

  // Four-operand sum with one carry-propagate add
  function automatic word_t add4(input word_t w, input word_t x, input word_t y, input word_t z);
    carry_save_t first;
    carry_save_t second;
    first  = compress(w, x, y);
    second = compress(first.sum, first.carry, z);
    return second.sum + second.carry;
  endfunction

  function automatic state_t add_state(input state_t x, input state_t y);
    state_t result;
    result.a = x.a + y.a;
    result.b = x.b + y.b;
    result.c = x.c + y.c;
    result.d = x.d + y.d;
    result.e = x.e + y.e;
    result.f = x.f + y.f;
    result.g = x.g + y.g;
    result.h = x.h + y.h;
    return result;
  endfunction

  // Line bytes are little-endian and message words big-endian, so word k
  // takes line bytes 4k to 4k+3 with the first byte on top.
  function automatic window_t line_to_window(input cbg_pkg::line_t line);
    window_t window;
    for (int k = 0; k < int'(WindowWords); k++) begin
      window[k] = {line[32*k+:8], line[32*k+8+:8], line[32*k+16+:8], line[32*k+24+:8]};
    end
    return window;
  endfunction

  // Padding and bit length of salt plus chunk
  function automatic window_t length_window();
    window_t window;
    window = '0;
    window[0] = 32'h8000_0000;
    window[14] = MessageBits[63:32];
    window[15] = MessageBits[31:0];
    return window;
  endfunction

endpackage
