// LZ4 compression farm constants and the sequence record

package cbg_lz4_pkg;

  localparam int unsigned ChunkBytes = 4096;
  localparam int unsigned PosW = 12;
  localparam int unsigned CountW = 13;
  localparam int unsigned PieceBytes = 16;
  localparam int unsigned LineBytes = 64;
  localparam int unsigned ChunkLines = ChunkBytes / LineBytes;

  // Block format end rules: the last 5 bytes are literals, and a match must
  // start at least 12 bytes before the end
  localparam int unsigned LastLiterals = 5;
  localparam int unsigned MatchStartMargin = 12;
  localparam int unsigned MinMatch = 4;
  localparam int unsigned LastMatchStart = ChunkBytes - MatchStartMargin;
  localparam int unsigned MatchLimit = ChunkBytes - LastLiterals;

  // Hash table of 4-byte sequences. Entries carry the chunk generation, so
  // the table is cleared only after reset and when the generation wraps.
  localparam int unsigned HashBits = 10;
  localparam int unsigned HashEntries = 1 << HashBits;
  localparam int unsigned GenW = 8;
  localparam logic [31:0] HashPrime = 32'h9E37_79B1;

  // Step rule of the reference fast compressor: one more byte of step per
  // 64 consecutive misses
  localparam int unsigned SkipTrigger = 6;

  // Result
  localparam int unsigned MaxBytes = cbg_pkg::Lz4MaxBytes;
  localparam int unsigned MaxLines = MaxBytes / LineBytes;
  localparam int unsigned OutLineW = $clog2(MaxLines);

  // Worst case from the last loaded line to the answer, in cycles. Matching
  // is cut at MatchBudget. The writer then has at most SeqSlots waiting
  // sequences, one in progress, one from an extension and the last one, each
  // with two header and two trailer cycles and one cycle of literal rounding,
  // plus every literal of the chunk at 16 bytes a cycle and its pipeline.
  // Write-back sends 56 lines, and a line may wait WriteWait cycles at the
  // chunk buffer's write port.
  localparam int unsigned MatchBudget = 4096;
  localparam int unsigned CutCycles = 8;
  localparam int unsigned SeqSlots = 4;
  localparam int unsigned WriterCycles = (SeqSlots + 3) * 5 + ChunkBytes / PieceBytes + 16;
  localparam int unsigned WriteWait = 8;
  localparam int unsigned WritebackCycles = MaxLines * WriteWait + 16;
  localparam int unsigned FixedCycles = MatchBudget + CutCycles + WriterCycles + WritebackCycles;
  localparam int unsigned TimeW = 16;

  typedef logic [PosW-1:0] pos_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic [TimeW-1:0] time_t;
  typedef logic [HashBits-1:0] hash_t;
  typedef logic [GenW-1:0] gen_t;
  typedef logic [PieceBytes*8-1:0] piece_t;

  // One sequence from the match finder. The last one has literals only.
  typedef struct packed {
    logic   last;
    pos_t   lit_start;
    count_t lit_len;
    pos_t   offset;
    count_t match_len;
  } seq_t;

endpackage
