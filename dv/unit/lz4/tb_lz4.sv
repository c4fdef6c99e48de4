// Unit testbench of the LZ4 farm, with every block decoded by liblz4

module tb_lz4;
  import cbg_pkg::*;
  import cbg_lz4_dpi_pkg::*;

  localparam cbg_cfg_t Cfg = CbgCfgFull;
  localparam int unsigned NumEngines = Cfg.NumLz4;
  localparam int unsigned NumTags = Cfg.NumTags;
  localparam int unsigned NumNs = Cfg.NumNs;
  localparam int unsigned NumDomains = Cfg.NumDomains;
  localparam int unsigned ChunkBytes = 4096;
  localparam int unsigned MaxBytes = Lz4MaxBytes;
  // The documented answer time of fixed-time requests, from the last loaded line
  localparam int unsigned FixedCycles = 4875;
  // Cycles a write-back line may take at the write port, its grant included,
  // for that answer time to hold
  localparam int unsigned WriteWait = 8;
  localparam int unsigned FairNs = 4;
  localparam int unsigned NumKinds = 9;
  localparam int unsigned Vocabulary = 80;

  typedef bit [ChunkBytes*8-1:0] chunk_bits_t;
  typedef bit [LineW-1:0] line_bits_t;
  typedef cbg_lz4_pkg::seq_t seq_t;

  // Chunk kinds
  localparam int unsigned KindRandom = 0;
  localparam int unsigned KindEqual = 1;
  localparam int unsigned KindPeriod = 2;
  localparam int unsigned KindText = 3;
  localparam int unsigned KindFar = 4;
  localparam int unsigned KindLate = 5;
  localparam int unsigned KindTail = 6;
  localparam int unsigned KindStep = 7;
  localparam int unsigned KindEdge = 8;

  typedef struct {
    int unsigned ns;
    int unsigned kind;
    bit          fixed;
  } order_t;

  typedef struct {
    line_bits_t      data;
    longint unsigned due;
  } cb_pending_t;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  // Farm ports
  logic       req_valid = 1'b0;
  logic       req_ready;
  lz4_req_t   req;
  logic       rsp_valid;
  logic       rsp_ready;
  lz4_rsp_t   rsp;
  logic       cb_rd_valid;
  logic       cb_rd_ready;
  cb_rd_req_t cb_rd;
  logic       cb_rd_rsp_valid;
  cb_rd_rsp_t cb_rd_rsp;
  logic       cb_wr_valid;
  logic       cb_wr_ready;
  cb_wr_req_t cb_wr;
  ns_cfg_t    ns_cfg           [     NumNs];
  dom_cfg_t   dom_cfg          [NumDomains];
  logic       idle;

  cbg_lz4 #(
      .Cfg(Cfg)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .req_valid      (req_valid),
      .req_ready      (req_ready),
      .req            (req),
      .rsp_valid      (rsp_valid),
      .rsp_ready      (rsp_ready),
      .rsp            (rsp),
      .cb_rd_valid    (cb_rd_valid),
      .cb_rd_ready    (cb_rd_ready),
      .cb_rd          (cb_rd),
      .cb_rd_rsp_valid(cb_rd_rsp_valid),
      .cb_rd_rsp      (cb_rd_rsp),
      .cb_wr_valid    (cb_wr_valid),
      .cb_wr_ready    (cb_wr_ready),
      .cb_wr          (cb_wr),
      .ns_cfg         (ns_cfg),
      .dom_cfg        (dom_cfg),
      .idle           (idle)
  );

  // Knobs
  string                            test_name;
  int unsigned                      seed = 1;
  int unsigned                      req_gap_pct = 20;
  int unsigned                      rsp_ready_pct = 100;
  int unsigned                      cb_ready_pct = 100;
  int unsigned                      wr_ready_pct = 100;
  // Cycles every line waits at the write port before it is taken, 0 for
  // random acceptance at wr_ready_pct
  int unsigned                      wr_wait = 0;
  int unsigned                      wr_waited = 0;
  int unsigned                      lat_min = 3;
  int unsigned                      lat_max = 12;
  longint unsigned                  max_cycles = 400_000;
  bit                               rsp_hold = 1'b0;

  // Scoreboard
  longint unsigned                  cycle = 0;
  int unsigned                      ns_domain              [     NumNs];
  chunk_bits_t                      original               [   NumTags];
  int unsigned                      tag_ns                 [   NumTags];
  int unsigned                      tag_kind               [   NumTags];
  bit                               tag_fixed              [   NumTags];
  bit                               tag_busy               [   NumTags];
  longint unsigned                  tag_accept             [   NumTags];
  longint unsigned                  tag_load_done          [   NumTags];
  longint unsigned                  tag_match_cycles       [   NumTags];
  int unsigned                      tag_issues             [   NumTags];
  int unsigned                      tag_head_issues        [   NumTags];
  bit                               tag_cut                [   NumTags];
  int unsigned                      tag_cut_anchor         [   NumTags];
  bit                               tag_wait_over          [   NumTags];
  seq_t                             tag_seqs               [   NumTags] [            $];
  bit              [          63:0] tag_written            [   NumTags];
  longint unsigned                  tag_answer             [   NumTags];
  int unsigned                      free_tags              [         $];
  order_t                           orders                 [         $];
  int unsigned                      outstanding = 0;
  int unsigned                      ns_outstanding         [     NumNs];
  int unsigned                      accepted = 0;
  int unsigned                      answered = 0;
  int unsigned                      checked = 0;
  int unsigned                      raw_checked = 0;
  int unsigned                      far_longest = 0;
  bit                               window_on = 1'b0;
  int unsigned                      window_done = 0;
  int unsigned                      ns_window_done         [     NumNs];
  string                            words                  [Vocabulary];

  // Figures per kind
  int unsigned                      kind_chunks            [  NumKinds];
  int unsigned                      kind_raw               [  NumKinds];
  longint unsigned                  kind_bytes             [  NumKinds];
  longint unsigned                  kind_default           [  NumKinds];
  longint unsigned                  kind_cycles            [  NumKinds];
  longint unsigned                  kind_cycles_max        [  NumKinds];
  longint unsigned                  kind_issues            [  NumKinds];
  int unsigned                      kind_cut               [  NumKinds];
  longint unsigned                  fixed_latency          [         $];
  longint unsigned                  fixed_after_load       [         $];
  bit                               fixed_wait_over        [         $];
  longint unsigned                  plain_latency          [         $];

  // Chunk-buffer model, where buffer n belongs to tag n
  line_bits_t                       cb_mem                 [   NumTags] [LinesPerChunk];
  cb_pending_t                      cb_queue               [         $];
  longint unsigned                  cb_last_due = 0;

  lz4_req_t                         req_queue              [         $];

  // Engine probes: the sequences each engine hands its writer, its front's
  // lookups and its matching time
  seq_t                             probe_seqs             [NumEngines] [            $];
  longint unsigned                  probe_start            [NumEngines];
  longint unsigned                  probe_done             [NumEngines];
  int unsigned                      probe_issues           [NumEngines];
  int unsigned                      probe_head_issues      [NumEngines];
  bit                               probe_cut              [NumEngines];
  int unsigned                      probe_cut_anchor       [NumEngines];
  int unsigned                      probe_line_wait        [NumEngines];
  bit                               probe_wait_over        [NumEngines];
  int unsigned                      head_limit = 0;
  logic            [NumEngines-1:0] active_vector;
  bit                               all_active_seen = 1'b0;

  for (genvar i = 0; i < int'(NumEngines); i++) begin : g_probe
    assign active_vector[i] = u_dut.g_engine[i].u_engine.busy;

    always @(posedge clk) begin
      if (rst_n) begin
        if (u_dut.g_engine[i].u_engine.start_q) begin
          probe_seqs[i].delete();
          probe_start[i] = cycle;
          probe_issues[i] = 0;
          probe_head_issues[i] = 0;
          probe_cut[i] = 1'b0;
          probe_wait_over[i] = 1'b0;
        end
        if (u_dut.engine_wr_req[i] && !u_dut.engine_wr_grant[i]) begin
          probe_line_wait[i]++;
          if (probe_line_wait[i] >= WriteWait) probe_wait_over[i] = 1'b1;
        end else begin
          probe_line_wait[i] = 0;
        end
        if (u_dut.g_engine[i].u_engine.cut && u_dut.g_engine[i].u_engine.u_match.busy
            && !probe_cut[i]) begin
          probe_cut[i] = 1'b1;
          probe_cut_anchor[i] = int'(u_dut.g_engine[i].u_engine.u_match.anchor_q);
        end
        if (u_dut.g_engine[i].u_engine.u_match.issue) begin
          probe_issues[i]++;
          if (u_dut.g_engine[i].u_engine.u_match.front_pos_q < 13'(head_limit))
            probe_head_issues[i]++;
        end
        if (u_dut.g_engine[i].u_engine.seq_valid && u_dut.g_engine[i].u_engine.seq_ready) begin
          probe_seqs[i].push_back(u_dut.g_engine[i].u_engine.seq);
        end
        if (u_dut.g_engine[i].u_engine.writer_done) probe_done[i] = cycle;
        if (u_dut.g_engine[i].u_engine.result_valid && u_dut.engine_result_take[i]) begin
          int unsigned tag;
          tag = int'(u_dut.g_engine[i].u_engine.result_tag);
          tag_seqs[tag] = probe_seqs[i];
          tag_load_done[tag] = probe_start[i] - 1;
          tag_match_cycles[tag] = probe_done[i] - probe_start[i];
          tag_issues[tag] = probe_issues[i];
          tag_head_issues[tag] = probe_head_issues[i];
          tag_cut[tag] = probe_cut[i];
          tag_cut_anchor[tag] = probe_cut_anchor[i];
          tag_wait_over[tag] = probe_wait_over[i];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && u_dut.dispatch_pending && (active_vector == '1)) all_active_seen = 1'b1;
  end

  // Cycle count and watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) $fatal(1, "watchdog: no end after %0d cycles", cycle);
  end

  // Chunk generators

  function automatic void make_words();
    for (int w = 0; w < int'(Vocabulary); w++) begin
      int unsigned length;
      length   = $urandom_range(9, 2);
      words[w] = "";
      for (int c = 0; c < int'(length); c++)
      words[w] = {words[w], string'(8'($urandom_range(122, 97)))};
    end
  endfunction

  // English-like text: words drawn with a skew towards the first ones, with
  // spaces, commas and line breaks
  function automatic chunk_bits_t text_chunk();
    chunk_bits_t chunk;
    int unsigned position;
    position = 0;
    while (position < ChunkBytes) begin
      int unsigned draw;
      int unsigned index;
      string       word;
      draw  = $urandom_range(4095);
      index = (draw * draw * Vocabulary) >> 24;
      word  = words[index];
      if ($urandom_range(7) == 0) word = {word, ","};
      if ($urandom_range(15) == 0) word = {word, ".\n"};
      else word = {word, " "};
      for (int c = 0; c < word.len() && position < ChunkBytes; c++) begin
        chunk[8*position+:8] = word[c];
        position++;
      end
    end
    return chunk;
  endfunction

  function automatic chunk_bits_t random_chunk();
    chunk_bits_t chunk;
    for (int w = 0; w < int'(ChunkBytes / 4); w++) chunk[32*w+:32] = $urandom();
    return chunk;
  endfunction

  function automatic chunk_bits_t make_chunk(int unsigned kind);
    chunk_bits_t chunk;
    chunk = random_chunk();
    case (kind)
      KindEqual: begin
        byte value;
        value = byte'($urandom());
        for (int i = 0; i < int'(ChunkBytes); i++) chunk[8*i+:8] = value;
      end
      KindPeriod: begin
        int unsigned period;
        period = $urandom_range(16, 1);
        for (int i = int'(period); i < int'(ChunkBytes); i++)
        chunk[8*i+:8] = chunk[8*(i-period)+:8];
      end
      KindText: chunk = text_chunk();
      // 16 random bytes, zeros, and at 4,084 (the last allowed match start)
      // the first 7 of them again: a match at the largest offset that runs
      // to the end rule's limit
      KindFar, KindLate: begin
        int unsigned start;
        start = (kind == KindFar) ? 4084 : 4085;
        for (int i = 16; i < int'(start); i++) chunk[8*i+:8] = 8'h00;
        for (int i = 0; i < int'(ChunkBytes) - int'(start); i++)
        chunk[8*(start+i)+:8] = chunk[8*i+:8];
        if (kind == KindFar) chunk[8*(start+7)+:8] = ~chunk[8*7+:8];
      end
      // Text, then its first 64 bytes again at 4,032, so a match would run
      // into the last five bytes
      KindTail: begin
        chunk = text_chunk();
        for (int i = 0; i < 64; i++) chunk[8*(4032+i)+:8] = chunk[8*i+:8];
      end
      // A random head of 3,072 bytes, then its first 1,024 bytes again
      KindStep: begin
        for (int i = 3072; i < int'(ChunkBytes); i++) chunk[8*i+:8] = chunk[8*(i-3072)+:8];
      end
      // Random, with its first 470 to 600 bytes again at 3,400, so that the
      // block lands near the 3,584-byte limit on either side
      KindEdge: begin
        int unsigned length;
        length = $urandom_range(600, 470);
        for (int i = 0; i < int'(length); i++) chunk[8*(3400+i)+:8] = chunk[8*i+:8];
      end
      default:  ;
    endcase
    return chunk;
  endfunction

  // Chunk preparation: data into the buffer model and a request
  initial begin
    forever begin
      order_t      order;
      int unsigned index;
      int unsigned tag;
      chunk_bits_t chunk;
      lz4_req_t    request;
      while ((orders.size() == 0) || (free_tags.size() == 0)) @(posedge clk);
      order = orders.pop_front();
      index = $urandom_range(free_tags.size() - 1);
      tag   = free_tags[index];
      free_tags.delete(index);
      chunk = make_chunk(order.kind);
      for (int line = 0; line < int'(LinesPerChunk); line++) begin
        cb_mem[tag][line] = chunk[LineW*line+:LineW];
      end
      original[tag]      = chunk;
      tag_ns[tag]        = order.ns;
      tag_kind[tag]      = order.kind;
      tag_fixed[tag]     = order.fixed;
      tag_busy[tag]      = 1'b1;
      tag_written[tag]   = '0;
      request.tag        = tag_t'(tag);
      request.buf_id     = buf_id_t'(tag);
      request.ns         = ns_t'(order.ns);
      request.domain     = dom_t'(ns_domain[order.ns]);
      request.fixed_time = order.fixed;
      req_queue.push_back(request);
    end
  end

  // Requests. The driver keeps presenting during reset, which must not take them.
  always @(posedge clk) begin
    if (req_valid && req_ready) req_valid <= 1'b0;
    if ((!req_valid || req_ready) && (req_queue.size() != 0) && ($urandom_range(
            99
        ) >= req_gap_pct)) begin
      req       <= req_queue.pop_front();
      req_valid <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rsp_ready <= 1'b0;
    else rsp_ready <= !rsp_hold && ($urandom_range(99) < rsp_ready_pct);
  end

  // LZ4 block parser: walks the sequences and checks the end rules
  function automatic int unsigned parse_block(chunk_bits_t block, int unsigned length,
                                              int unsigned tag, output int last_match_start,
                                              output int last_match_offset);
    int unsigned in_pos;
    int unsigned out_pos;
    int unsigned errors;
    in_pos = 0;
    out_pos = 0;
    errors = 0;
    last_match_start = -1;
    last_match_offset = 0;
    while (in_pos < length) begin
      int unsigned token;
      int unsigned literals;
      int unsigned offset;
      int unsigned match_length;
      int unsigned extra;
      token = block[8*in_pos+:8];
      in_pos++;
      literals = token >> 4;
      if (literals == 15) begin
        do begin
          extra = block[8*in_pos+:8];
          in_pos++;
          literals += extra;
        end while (extra == 255 && in_pos < length);
      end
      in_pos += literals;
      out_pos += literals;
      if (in_pos >= length) begin
        if (in_pos != length) begin
          $error("tag %0d: literals run past the block", tag);
          errors++;
        end
        if (literals < 5) begin
          $error("tag %0d: last sequence has %0d literals", tag, literals);
          errors++;
        end
        break;
      end
      offset = block[8*in_pos+:16];
      in_pos += 2;
      match_length = token & 15;
      if (match_length == 15) begin
        do begin
          extra = block[8*in_pos+:8];
          in_pos++;
          match_length += extra;
        end while (extra == 255 && in_pos < length);
      end
      match_length += 4;
      if (offset == 0 || offset > out_pos) begin
        $error("tag %0d: offset %0d at output %0d", tag, offset, out_pos);
        errors++;
      end
      if (out_pos + 12 > ChunkBytes) begin
        $error("tag %0d: match starts at %0d, within 12 bytes of the end", tag, out_pos);
        errors++;
      end
      if (out_pos + match_length > ChunkBytes - 5) begin
        $error("tag %0d: match ends at %0d, inside the last five bytes", tag,
               out_pos + match_length);
        errors++;
      end
      last_match_start  = int'(out_pos);
      last_match_offset = int'(offset);
      out_pos += match_length;
    end
    if (out_pos != ChunkBytes) begin
      $error("tag %0d: block gives %0d bytes", tag, out_pos);
      errors++;
    end
    return errors;
  endfunction

  function automatic int unsigned extra_bytes(int unsigned length);
    return (length < 15) ? 0 : (length - 15) / 255 + 1;
  endfunction

  // Block size of the engine's sequences, and a check of each match
  function automatic int unsigned sequence_bytes(int unsigned tag);
    int unsigned total;
    total = 0;
    for (int s = 0; s < tag_seqs[tag].size(); s++) begin
      seq_t entry;
      int unsigned start;
      entry = tag_seqs[tag][s];
      total += 1 + extra_bytes(entry.lit_len) + entry.lit_len;
      if (!entry.last) begin
        total += 2 + extra_bytes(entry.match_len - 4);
        start = entry.lit_start + entry.lit_len;
        for (int i = 0; i < int'(entry.match_len); i++) begin
          if (original[tag][8*(start+i)+:8] != original[tag][8*(start-entry.offset+i)+:8]) begin
            $error("tag %0d: sequence %0d matches no data at byte %0d", tag, s, i);
            break;
          end
        end
      end
    end
    return total;
  endfunction

  // Answer check
  task automatic check_answer(int unsigned tag, bit raw, int unsigned length);
    chunk_bits_t block;
    chunk_bits_t decoded;
    int          size;
    int          last_start;
    int          last_offset;
    int unsigned lines;
    int unsigned default_size;
    int unsigned kind;
    kind = tag_kind[tag];
    default_size = cbg_lz4_compress_default(original[tag]);
    kind_chunks[kind]++;
    kind_default[kind] += default_size;
    kind_cycles[kind] += tag_match_cycles[tag];
    if (tag_match_cycles[tag] > kind_cycles_max[kind])
      kind_cycles_max[kind] = tag_match_cycles[tag];
    kind_issues[kind] += tag_issues[tag];
    if (tag_cut[tag]) begin
      kind_cut[kind]++;
      $display("tag %0d (kind %0d): matching cut with bytes %0d to 4095 not yet in a sequence",
               tag, kind, tag_cut_anchor[tag]);
    end
    if (!raw) begin
      kind_bytes[kind] += length;
      lines = (length + 63) / 64;
      if (length == 0 || length > MaxBytes) $error("tag %0d: length %0d out of range", tag, length);
      if (tag_written[tag] != ((64'd1 << lines) - 1)) begin
        $error("tag %0d: lines written %h for %0d bytes", tag, tag_written[tag], length);
      end
      block = '0;
      for (int line = 0; line < int'(lines); line++) block[LineW*line+:LineW] = cb_mem[tag][line];
      for (int i = int'(length); i < int'(lines * 64); i++) block[8*i+:8] = 8'h00;
      size = cbg_lz4_decompress(block, int'(length), decoded);
      if (size != int'(ChunkBytes)) begin
        $error("tag %0d (kind %0d): LZ4_decompress_safe gave %0d over %0d bytes", tag, kind, size,
               length);
      end else if (decoded != original[tag]) begin
        $error("tag %0d (kind %0d): block decodes to other data", tag, kind);
      end
      void'(parse_block(block, length, tag, last_start, last_offset));
      if (sequence_bytes(tag) != length) begin
        $error("tag %0d: engine sequences size to %0d bytes, block has %0d", tag, sequence_bytes(
               tag), length);
      end
      if (kind == KindFar && last_start == 4084 && last_offset == 4084) far_longest++;
      if (kind == KindLate && last_start > 4084) $error("tag %0d: match at %0d", tag, last_start);
      if (kind == KindRandom) $error("tag %0d: random chunk compressed to %0d bytes", tag, length);
      checked++;
    end else begin
      int unsigned would_be;
      kind_raw[kind]++;
      kind_bytes[kind] += ChunkBytes;
      if (length != 0) $error("tag %0d: raw answer with length %0d", tag, length);
      if (tag_written[tag] != '0)
        $error("tag %0d: raw answer, but lines %h were written", tag, tag_written[tag]);
      for (int line = 0; line < int'(LinesPerChunk); line++) begin
        if (cb_mem[tag][line] != original[tag][LineW*line+:LineW])
          $error("tag %0d: buffer changed", tag);
      end
      would_be = sequence_bytes(tag);
      if (would_be <= MaxBytes) begin
        $error("tag %0d (kind %0d): raw answer, but the engine's sequences take only %0d bytes",
               tag, kind, would_be);
      end
      if (default_size <= int'(MaxBytes)) begin
        $display("tag %0d (kind %0d): raw, while LZ4_compress_default takes %0d bytes", tag, kind,
                 default_size);
      end
      raw_checked++;
    end
  endtask

  // Handshakes and answer check
  always @(posedge clk) begin
    if (!rst_n) begin
      if (req_ready) $error("request port ready in reset");
    end else begin
      if (idle && (accepted != answered)) begin
        $error("idle with %0d requests unanswered", accepted - answered);
      end
      if (req_valid && req_ready) begin
        accepted++;
        tag_accept[req.tag] = cycle;
      end
      if (rsp_valid && !$past(rsp_valid)) tag_answer[rsp.tag] = cycle;
      if (rsp_valid && rsp_ready) begin
        if (!tag_busy[rsp.tag]) begin
          $error("answer for tag %0d, which is not in the farm", rsp.tag);
        end else begin
          if (!$past(rsp_valid) || $past(rsp_valid && rsp_ready)) tag_answer[rsp.tag] = cycle;
          check_answer(int'(rsp.tag), rsp.raw, int'(rsp.length));
          if (tag_fixed[rsp.tag]) begin
            fixed_latency.push_back(tag_answer[rsp.tag] - tag_accept[rsp.tag]);
            fixed_after_load.push_back(tag_answer[rsp.tag] - tag_load_done[rsp.tag]);
            fixed_wait_over.push_back(tag_wait_over[rsp.tag]);
          end else begin
            plain_latency.push_back(tag_answer[rsp.tag] - tag_accept[rsp.tag]);
          end
        end
        answered++;
        if (window_on) begin
          window_done++;
          ns_window_done[tag_ns[rsp.tag]]++;
        end
        release_tag(int'(rsp.tag));
      end
    end
  end

  // Chunk buffer: in-order reads with random latency and acceptance, and
  // writes with random acceptance
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cb_rd_ready     <= 1'b0;
      cb_wr_ready     <= 1'b0;
      cb_rd_rsp_valid <= 1'b0;
      cb_rd_rsp       <= '0;
      cb_queue.delete();
      cb_last_due = 0;
      wr_waited   = 0;
    end else begin
      if (cb_rd_valid && cb_rd_ready) begin
        cb_pending_t     entry;
        longint unsigned due;
        if (!tag_busy[cb_rd.buf_id]) begin
          $error("line read from buffer %0d, which holds no chunk", cb_rd.buf_id);
        end
        due = cycle + longint'($urandom_range(lat_max, lat_min));
        if (due <= cb_last_due) due = cb_last_due + 1;
        cb_last_due = due;
        entry.data  = cb_mem[cb_rd.buf_id][cb_rd.line];
        entry.due   = due;
        cb_queue.push_back(entry);
      end
      if (cb_wr_valid && cb_wr_ready) begin
        if (!tag_busy[cb_wr.buf_id]) begin
          $error("line written to buffer %0d, which holds no chunk", cb_wr.buf_id);
        end
        if (tag_written[cb_wr.buf_id][cb_wr.line]) begin
          $error("line %0d of buffer %0d written twice", cb_wr.line, cb_wr.buf_id);
        end
        cb_mem[cb_wr.buf_id][cb_wr.line] = cb_wr.data;
        tag_written[cb_wr.buf_id][cb_wr.line] = 1'b1;
      end
      cb_rd_ready <= $urandom_range(99) < cb_ready_pct;
      if (wr_wait != 0) begin
        if (cb_wr_valid && cb_wr_ready) wr_waited = 0;
        else if (cb_wr_valid) wr_waited++;
        cb_wr_ready <= cb_wr_valid && !cb_wr_ready && (wr_waited >= wr_wait);
      end else begin
        cb_wr_ready <= $urandom_range(99) < wr_ready_pct;
      end
      if ((cb_queue.size() != 0) && (cb_queue[0].due <= cycle)) begin
        cb_rd_rsp_valid <= 1'b1;
        cb_rd_rsp.data  <= cb_queue.pop_front().data;
      end else begin
        cb_rd_rsp_valid <= 1'b0;
        cb_rd_rsp       <= 'x;
      end
    end
  end

  // Scoreboard helpers
  function automatic void submit(int unsigned ns, int unsigned kind, bit fixed = 1'b0);
    order_t order;
    order.ns    = ns;
    order.kind  = kind;
    order.fixed = fixed;
    orders.push_back(order);
    outstanding++;
    ns_outstanding[ns]++;
  endfunction

  function automatic void release_tag(int tag);
    tag_busy[tag] = 1'b0;
    outstanding--;
    ns_outstanding[tag_ns[tag]]--;
    free_tags.push_back(tag);
  endfunction

  // Reset drops everything in flight. Inside a test it starts on a falling
  // clock edge, away from the testbench's clocked processes.
  task automatic start_reset();
    rst_n = 1'b0;
    req_valid = 1'b0;
    req_queue.delete();
    for (int t = 0; t < int'(NumTags); t++) begin
      if (tag_busy[t]) release_tag(t);
    end
    accepted = 0;
    answered = 0;
  endtask

  task automatic drain();
    while ((outstanding != 0) || (orders.size() != 0) || (req_queue.size() != 0)) @(posedge clk);
    repeat (4) @(posedge clk);
    if (!idle) $error("farm not idle after every answer came back");
  endtask

  // Namespace n in domain n mod 16, every weight 1
  function automatic void default_config();
    for (int n = 0; n < int'(NumNs); n++) begin
      ns_domain[n]         = n % NumDomains;
      ns_cfg[n]            = '0;
      ns_cfg[n].enabled    = 1'b1;
      ns_cfg[n].domain     = dom_t'(ns_domain[n]);
      ns_cfg[n].sha_weight = 8'd1;
    end
    for (int d = 0; d < int'(NumDomains); d++) begin
      dom_cfg[d]            = '0;
      dom_cfg[d].sha_weight = 8'd1;
    end
  endfunction

  function automatic void report_kinds();
    string names[NumKinds] = '{
        "random",
        "equal ",
        "period",
        "text  ",
        "far   ",
        "late  ",
        "tail  ",
        "step  ",
        "edge  "
    };
    for (int k = 0; k < int'(NumKinds); k++) begin
      if (kind_chunks[k] == 0) continue;
      $display(
          "%s: kind %s %3d chunks, %3d raw, %3d cut, matching %5.0f cycles mean %5d max, %6.1f lookups, ratio %5.2f, LZ4_compress_default %5.2f",
          test_name, names[k], kind_chunks[k], kind_raw[k], kind_cut[k],
          real'(kind_cycles[k]) / real'(kind_chunks[k]), kind_cycles_max[k],
          real'(kind_issues[k]) / real'(kind_chunks[k]),
          real'(kind_chunks[k]) * real'(ChunkBytes) / real'(kind_bytes[k]),
          real'(kind_chunks[k]) * real'(ChunkBytes) / real'(kind_default[k]));
    end
  endfunction

  // Tests

  // Every kind of chunk, a few at a time, with random namespaces
  task automatic test_kinds();
    int unsigned per_kind = 6;
    void'($value$plusargs("per_kind=%d", per_kind));
    for (int c = 0; c < int'(per_kind); c++) begin
      for (int k = 0; k < int'(NumKinds); k++) submit($urandom_range(NumNs - 1), k);
      if ($urandom_range(3) == 0) repeat ($urandom_range(400)) @(posedge clk);
    end
    drain();
    report_kinds();
    if (kind_raw[KindRandom] != kind_chunks[KindRandom]) $error("a random chunk was not raw");
    if (kind_raw[KindEqual] != 0) $error("an all-equal chunk was raw");
    // A hash collision can hide the first bytes from the lookup at 4,084,
    // so only most far chunks must end with that match
    $display("kinds: %0d of %0d far chunks end with a match at 4084 of offset 4084", far_longest,
             kind_chunks[KindFar]);
    if (far_longest * 2 < kind_chunks[KindFar]) $error("too few far chunks use the largest offset");
  endtask

  // The step rule: a random head of 3,072 bytes is crossed with far fewer
  // lookups than positions, and the repeat after it is still found
  task automatic test_step();
    int unsigned per_kind = 4;
    void'($value$plusargs("per_kind=%d", per_kind));
    head_limit = 3072;
    for (int c = 0; c < int'(per_kind); c++) begin
      submit($urandom_range(NumNs - 1), KindStep);
      drain();
      for (int t = 0; t < int'(NumTags); t++) begin
        if (tag_kind[t] == KindStep && tag_issues[t] != 0) begin
          $display("step: tag %0d: %0d lookups below byte 3072, %0d in all, matching %0d cycles",
                   t, tag_head_issues[t], tag_issues[t], tag_match_cycles[t]);
          if (tag_head_issues[t] * 3 > 3072)
            $error("step rule: %0d lookups in the random head", tag_head_issues[t]);
          tag_issues[t] = 0;
        end
      end
    end
    report_kinds();
    if (kind_raw[KindStep] != 0) $error("the repeat after the random head was not found");
  endtask

  // Fixed-time answers, one at a time and overlapping, for fast and slow chunks
  task automatic test_fixed_time();
    int unsigned kinds[5] = '{KindEqual, KindRandom, KindText, KindPeriod, KindFar};
    longint unsigned first;
    lat_min = 6;
    lat_max = 6;
    req_gap_pct = 0;
    if (cbg_lz4_pkg::FixedCycles != FixedCycles) begin
      $error("the design's fixed answer time is %0d cycles, the documented one %0d",
             cbg_lz4_pkg::FixedCycles, FixedCycles);
    end
    // Engines clear their hash tables after reset before they take a job
    wait (u_dut.engine_want == '1);
    for (int round = 0; round < 2; round++) begin
      foreach (kinds[k]) begin
        submit($urandom_range(NumNs - 1), kinds[k], 1'b1);
        drain();
        submit($urandom_range(NumNs - 1), kinds[k], 1'b0);
        drain();
      end
    end
    first = fixed_latency[0];
    foreach (fixed_latency[i]) begin
      if (fixed_latency[i] != first)
        $error("fixed-time answer after %0d cycles, first after %0d", fixed_latency[i], first);
      if (fixed_after_load[i] != longint'(FixedCycles)) begin
        $error("fixed-time answer %0d cycles after the last line, not %0d", fixed_after_load[i],
               FixedCycles);
      end
    end
    $display(
        "fixed_time: %0d fixed-time answers, each %0d cycles after the request and %0d after the last line",
        fixed_latency.size(), first, fixed_after_load[0]);
    plain_latency.sort();
    $display("fixed_time: plain answers of the same chunks after %0d to %0d cycles",
             plain_latency[0], plain_latency[plain_latency.size()-1]);

    // Overlapping fixed-time and plain requests of every kind
    lat_max = 20;
    lat_min = 3;
    fixed_after_load.delete();
    for (int c = 0; c < int'(3 * NumEngines); c++) begin
      submit($urandom_range(NumNs - 1), $urandom_range(NumKinds - 2), $urandom_range(1));
    end
    drain();
    foreach (fixed_after_load[i]) begin
      if (fixed_after_load[i] != longint'(FixedCycles)) begin
        $error("overlapping fixed-time answer %0d cycles after the last line, not %0d",
               fixed_after_load[i], FixedCycles);
      end
    end
    $display("fixed_time: %0d overlapping fixed-time answers checked", fixed_after_load.size());
    report_kinds();
  endtask

  // Fixed-time chunks that write back all at once, with every line waiting
  // six cycles at the write port. The engines' lines then wait for each
  // other, and an answer whose task had a line wait past the budget may come
  // late. Every answer must come exactly once, decode to its chunk and never
  // come early, and one of a task whose lines all kept the budget on time.
  task automatic test_fixed_wait();
    int unsigned     late;
    int unsigned     over;
    longint unsigned latest;
    wr_wait     = 6;
    req_gap_pct = 0;
    wait (u_dut.engine_want == '1);
    for (int c = 0; c < int'(NumEngines); c++) submit($urandom_range(NumNs - 1), KindText, 1'b1);
    drain();
    report_kinds();
    if (answered != NumEngines || checked != NumEngines) begin
      $error("%0d answers and %0d decoded blocks for %0d fixed-time text chunks", answered,
             checked, NumEngines);
    end
    late   = 0;
    over   = 0;
    latest = 0;
    foreach (fixed_after_load[i]) begin
      if (fixed_after_load[i] < longint'(FixedCycles)) begin
        $error("fixed-time answer %0d cycles after the last line, before its time of %0d",
               fixed_after_load[i], FixedCycles);
      end
      if (!fixed_wait_over[i] && fixed_after_load[i] != longint'(FixedCycles)) begin
        $error("fixed-time answer %0d cycles after the last line, not %0d, with every line in time",
               fixed_after_load[i], FixedCycles);
      end
      if (fixed_after_load[i] > longint'(FixedCycles)) late++;
      if (fixed_wait_over[i]) over++;
      if (fixed_after_load[i] > latest) latest = fixed_after_load[i];
    end
    $display(
        "fixed_wait: %0d of %0d tasks had a line wait past %0d cycles, %0d answers late, the latest %0d cycles after the last line",
        over, fixed_after_load.size(), WriteWait, late, latest);
    if (late == 0) $error("no answer came late, so the write-back never crowded");
  endtask

  `include "cbg_drr_share.svh"

  // Saturated namespaces share the engines by their weights
  int unsigned fair_ns_weight[FairNs];
  int unsigned fair_domain[FairNs];
  int unsigned fair_dom_weight[FairNs];

  task automatic test_fairness();
    int unsigned window = 60_000;
    int unsigned cap = NumTags / FairNs - 4;
    bit          feeding;
    void'($value$plusargs("window=%d", window));
    max_cycles = longint'(window) + 100_000;
    for (int n = 0; n < int'(FairNs); n++) begin
      ns_domain[n] = fair_domain[n];
      ns_cfg[n].domain = dom_t'(fair_domain[n]);
      ns_cfg[n].sha_weight = 8'(fair_ns_weight[n]);
      dom_cfg[fair_domain[n]].sha_weight = 8'(fair_dom_weight[n]);
    end
    req_gap_pct = 0;
    feeding = 1'b1;
    fork
      while (feeding) begin
        for (int n = 0; n < int'(FairNs); n++) begin
          if (ns_outstanding[n] < cap) submit(n, KindEqual);
        end
        @(posedge clk);
      end
      begin
        wait (all_active_seen);
        repeat (5000) @(posedge clk);
        window_on = 1'b1;
        repeat (window) @(posedge clk);
        window_on = 1'b0;
        feeding   = 1'b0;
      end
    join

    check_drr_shares(test_name, fair_domain, fair_ns_weight, fair_dom_weight, ns_window_done,
                     window_done);
    drain();
  endtask

  // Answers and buffer ports held back stall the engines without loss
  task automatic test_backpressure();
    rsp_ready_pct = 10;
    cb_ready_pct  = 50;
    wr_ready_pct  = 30;
    lat_max       = 40;
    for (int c = 0; c < int'(2 * NumEngines); c++)
      submit($urandom_range(NumNs - 1), $urandom_range(NumKinds - 1));
    rsp_hold = 1'b1;
    repeat (6000) @(posedge clk);
    if (rsp_valid !== 1'b1) $error("no answer waiting at a stalled response port");
    rsp_hold = 1'b0;
    for (int c = 0; c < int'(NumEngines); c++)
      submit($urandom_range(NumNs - 1), $urandom_range(NumKinds - 1), 1'b1);
    drain();
    report_kinds();
  endtask

  // Reset in mid-chunk with a request waiting at the port, then a request
  // in the first cycle after reset
  task automatic test_reset();
    for (int c = 0; c < int'(2 * NumEngines); c++)
      submit($urandom_range(NumNs - 1), $urandom_range(NumKinds - 1));
    wait (u_dut.g_engine[0].u_engine.u_match.busy);
    $display("reset: engine 0 matching at cycle %0d", cycle);
    repeat ($urandom_range(300, 20)) @(posedge clk);
    @(negedge clk);
    start_reset();
    req_gap_pct = 0;
    repeat (2) @(posedge clk);
    submit(1, KindText);
    while (!req_valid) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    #1;
    if (!(req_valid && req_ready)) $error("request not taken in the first cycle after reset");
    for (int c = 0; c < int'(NumEngines); c++)
      submit($urandom_range(NumNs - 1), $urandom_range(NumKinds - 1));
    drain();

    // Reset while idle
    @(negedge clk);
    start_reset();
    @(posedge clk);
    submit(0, KindEqual, 1'b1);
    @(negedge clk);
    rst_n = 1'b1;
    submit(2, KindText);
    drain();
    report_kinds();
  endtask

  // Every engine busy with incompressible chunks
  task automatic test_throughput();
    int unsigned window = 30_000;
    real         bytes_per_cycle;
    bit          feeding;
    void'($value$plusargs("window=%d", window));
    req_gap_pct = 0;
    feeding = 1'b1;
    fork
      while (feeding) begin
        if (outstanding < NumTags - 8) submit($urandom_range(NumNs - 1), KindRandom);
        @(posedge clk);
      end
      begin
        wait (all_active_seen);
        repeat (3000) @(posedge clk);
        window_on = 1'b1;
        repeat (window) @(posedge clk);
        window_on = 1'b0;
        feeding   = 1'b0;
      end
    join
    bytes_per_cycle = real'(window_done) * real'(ChunkBytes) / real'(window);
    $display(
        "throughput: %0d engines, %0d incompressible chunks in %0d cycles, %0.2f bytes per cycle",
        NumEngines, window_done, window, bytes_per_cycle);
    if (bytes_per_cycle < 23.0) $error("%0.2f bytes per cycle, under 23", bytes_per_cycle);
    drain();
    report_kinds();
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "kinds";
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    void'($value$plusargs("req_gap_pct=%d", req_gap_pct));
    void'($value$plusargs("rsp_ready_pct=%d", rsp_ready_pct));
    void'($value$plusargs("cb_ready_pct=%d", cb_ready_pct));
    void'($value$plusargs("wr_ready_pct=%d", wr_ready_pct));
    void'($value$plusargs("lat_min=%d", lat_min));
    void'($value$plusargs("lat_max=%d", lat_max));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    $display("tb_lz4: test %s, seed %0d, fixed answer time %0d cycles", test_name, seed,
             FixedCycles);

    for (int t = 0; t < int'(NumTags); t++) free_tags.push_back(t);
    make_words();
    default_config();
    #1 start_reset();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    case (test_name)
      "kinds":        test_kinds();
      "step":         test_step();
      "fixed_time":   test_fixed_time();
      "fixed_wait":   test_fixed_wait();
      "drr_ns": begin
        fair_ns_weight  = '{8, 4, 2, 1};
        fair_domain     = '{0, 0, 0, 0};
        fair_dom_weight = '{1, 1, 1, 1};
      end
      "drr_domain": begin
        fair_ns_weight  = '{1, 1, 1, 1};
        fair_domain     = '{3, 5, 9, 14};
        fair_dom_weight = '{8, 4, 2, 1};
      end
      "drr_mixed": begin
        fair_ns_weight  = '{3, 1, 3, 1};
        fair_domain     = '{2, 2, 7, 7};
        fair_dom_weight = '{1, 1, 3, 3};
      end
      "backpressure": test_backpressure();
      "reset":        test_reset();
      "throughput":   test_throughput();
      default:        $fatal(1, "unknown test %s", test_name);
    endcase
    if (test_name.substr(0, 3) == "drr_") test_fairness();

    if (checked + raw_checked == 0) $error("no answer was checked");
    $display("tb_lz4: %0d blocks decoded by liblz4 and %0d raw answers checked in %0d cycles",
             checked, raw_checked, cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
