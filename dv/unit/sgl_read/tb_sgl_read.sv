// Unit testbench of cbg_sgl_host_read
module tb_sgl_read;
  import cbg_pkg::*;
  import cbg_sgl_pkg::*;

  localparam int unsigned Ctxs = SglCtxs;
  localparam logic [HostIdW-1:0] FirstId = SglDataFirstId;
  localparam int unsigned Bufs = 256;
  localparam int unsigned Tags = 256;
  localparam int unsigned Watchdog = 2000000;
  localparam longint NoSource = -1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic [Ctxs-1:0] piece_valid;
  logic [Ctxs-1:0] piece_ready;
  sgl_piece_t piece[Ctxs];
  logic ar_valid;
  logic ar_ready;
  haxi_ar_t ar;
  logic r_valid;
  logic r_ready;
  haxi_r_t r;
  logic cb_wr_valid;
  logic cb_wr_ready;
  cb_wr_req_t cb_wr;
  logic done_valid;
  logic done_ready;
  sgl_done_t done;
  logic idle;

  cbg_sgl_host_read #(
      .sgl_piece_t(sgl_piece_t),
      .sgl_done_t (sgl_done_t),
      .haxi_ar_t  (haxi_ar_t),
      .haxi_r_t   (haxi_r_t),
      .cb_wr_req_t(cb_wr_req_t),
      .Ctxs       (Ctxs),
      .FirstId    (FirstId)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .piece_valid(piece_valid),
      .piece_ready(piece_ready),
      .piece      (piece),
      .ar_valid   (ar_valid),
      .ar_ready   (ar_ready),
      .ar         (ar),
      .r_valid    (r_valid),
      .r_ready    (r_ready),
      .r          (r),
      .cb_wr_valid(cb_wr_valid),
      .cb_wr_ready(cb_wr_ready),
      .cb_wr      (cb_wr),
      .done_valid (done_valid),
      .done_ready (done_ready),
      .done       (done),
      .idle       (idle)
  );

  // ---------------------------------------------------------------------------
  // Knobs
  // ---------------------------------------------------------------------------
  string test_name;
  int unsigned seed;
  int errors = 0;
  longint cycle = 0;
  int host_min_latency = 4;
  int host_max_latency = 60;
  bit backpressure = 1;
  int offer_pct = 70;
  int mark_pct = 0;
  int axi_error_pct = 0;
  int write_piece_pct = 10;
  int wr_ready_pct = 75;
  int done_ready_pct = 70;
  // 0 mixed, 1 long, 2 exactly 64 bytes, 3 dwords, 4 short
  int piece_mode = 0;
  // Tasks are range-list moves: 16 to 4,096 bytes from line 0, which may end
  // inside a line
  bit list_tasks = 0;
  int list_tail_lines = 0;
  bit aligned_tasks = 0;
  int tasks_left = 0;
  int no_values[$];

  always @(posedge clk) cycle <= cycle + 1;

  function automatic int unsigned urand(int unsigned lo, int unsigned hi);
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  // ---------------------------------------------------------------------------
  // Host memory: every byte is a pattern of its address
  // ---------------------------------------------------------------------------
  function automatic byte unsigned mem_rd(longint unsigned addr);
    longint unsigned x;
    x = addr * 64'h9e37_79b9_7f4a_7c15;
    return byte'((x >> 56) ^ (addr >> 3) ^ addr);
  endfunction

  function automatic longint unsigned new_page();
    return (64'h0000_0040_0000_0000 | (longint'($urandom) << 12)) & 64'h00ff_ffff_ffff_f000;
  endfunction

  // ---------------------------------------------------------------------------
  // Task model of each resolver context
  // ---------------------------------------------------------------------------
  bit active[Ctxs];
  tag_t task_tag[Ctxs];
  buf_id_t task_buf[Ctxs];
  int task_first_line[Ctxs];
  int task_length[Ctxs];
  bit task_mark[Ctxs];
  status_t task_mark_status[Ctxs];
  bit task_axi_error[Ctxs];
  bit task_taken_all[Ctxs];
  dma_op_e task_op[Ctxs];
  longint task_offered_at[Ctxs];
  longint task_source[Ctxs][4096];
  bit task_written[Ctxs][64];
  sgl_piece_t offer_q[Ctxs][$];
  longint unsigned expect_ar_addr[Ctxs][$];
  int expect_ar_len[Ctxs][$];
  bit buf_busy[Bufs];
  bit tag_busy[Tags];
  int buf_owner[Bufs];
  int tasks_done = 0;
  int tasks_failed = 0;
  int pieces_taken = 0;
  int marks_mid_line = 0;
  longint lines_written = 0;
  longint beats_taken = 0;

  status_t mark_statuses[5] = '{
      StsInvalidSglSegment,
      StsInvalidSglCount,
      StsDataSglLength,
      StsSglTypeInvalid,
      StsSglGranularity
  };

  function automatic bit read_op(dma_op_e op);
    return op == DmaToBuffer || op == DmaListToBuffer;
  endfunction

  function automatic int pick_free_buf();
    int b;
    do b = int'(urand(0, Bufs - 1)); while (buf_busy[b]);
    return b;
  endfunction

  function automatic int pick_free_tag();
    int t;
    do t = int'(urand(0, Tags - 1)); while (tag_busy[t]);
    return t;
  endfunction

  function automatic int draw_length(int left);
    int length;
    case (piece_mode)
      1: length = 4096;
      2: length = 64;
      3: length = 4;
      4: length = 4 * int'(urand(1, 16));
      default: begin
        int size_class;
        size_class = int'(urand(0, 9));
        case (size_class)
          0, 1, 2: length = 4 * int'(urand(1, 16));
          3, 4, 5, 6: length = 4 * int'(urand(16, 256));
          default: length = 4 * int'(urand(256, 1024));
        endcase
      end
    endcase
    return length < left ? length : left;
  endfunction

  // Lays a task's pieces in buffer order. Lengths and host offsets given in
  // the queues come first, and the rest is drawn. mark_at is the index of the
  // first piece replaced by the error mark, or -1.
  function automatic void plan_task(int ctx, int length, int first_line, int lengths[$],
                                    int offsets[$], int mark_at, int ns);
    int left;
    int position;
    int index;
    int buf_id;
    int tag;
    buf_id = pick_free_buf();
    tag = pick_free_tag();
    buf_busy[buf_id] = 1;
    tag_busy[tag] = 1;
    buf_owner[buf_id] = ctx;
    active[ctx] = 1;
    task_tag[ctx] = tag_t'(tag);
    task_buf[ctx] = buf_id_t'(buf_id);
    task_first_line[ctx] = first_line;
    task_length[ctx] = length;
    task_mark[ctx] = 0;
    task_axi_error[ctx] = 0;
    task_taken_all[ctx] = 0;
    task_op[ctx] = list_tasks ? DmaListToBuffer : DmaToBuffer;
    task_offered_at[ctx] = -1;
    for (int b = 0; b < 4096; b++) task_source[ctx][b] = NoSource;
    for (int l = 0; l < 64; l++) task_written[ctx][l] = 0;

    // A piece of another engine's task goes first now and then
    if (write_piece_pct != 0 && urand(0, 99) < write_piece_pct) begin
      sgl_piece_t other;
      other = '0;
      other.op = ($urandom % 2) != 0 ? DmaToHost : DmaZeroHost;
      other.tag = tag_t'($urandom);
      other.addr = new_page();
      other.length = 13'd64;
      other.last = 1'b1;
      offer_q[ctx].push_back(other);
    end

    left = length;
    position = 64 * first_line;
    index = 0;
    while (left > 0) begin
      sgl_piece_t p;
      int piece_length;
      int offset;
      if (index == mark_at) begin
        p = '0;
        p.tag = tag_t'(tag);
        p.ns = ns_t'(ns);
        p.op = task_op[ctx];
        p.buf_id = buf_id_t'(buf_id);
        p.buf_offset = 12'(position);
        p.last = 1'b1;
        p.error = 1'b1;
        p.status = mark_statuses[urand(0, 4)];
        task_mark[ctx] = 1;
        task_mark_status[ctx] = p.status;
        offer_q[ctx].push_back(p);
        break;
      end
      piece_length = lengths.size() != 0 ? lengths.pop_front() : draw_length(left);
      if (piece_length > left) piece_length = left;
      offset = offsets.size() != 0 ? offsets.pop_front() : -1;
      if (offset < 0) offset = aligned_tasks ? 0 : 4 * int'(urand(0, (4096 - piece_length) / 4));
      if (offset + piece_length > 4096) piece_length = 4096 - offset;
      p = '0;
      p.tag = tag_t'(tag);
      p.ns = ns_t'(ns);
      p.op = task_op[ctx];
      p.buf_id = buf_id_t'(buf_id);
      p.addr = new_page() + longint'(offset);
      p.length = 13'(piece_length);
      p.buf_offset = 12'(position);
      p.last = piece_length == left;
      for (int b = 0; b < piece_length; b++) begin
        task_source[ctx][position+b] = longint'(p.addr) + longint'(b);
      end
      offer_q[ctx].push_back(p);
      position += piece_length;
      left -= piece_length;
      index++;
    end
  endfunction

  function automatic void plan_random_task(int ctx);
    int length;
    int first_line;
    int pieces_guess;
    int mark_at;
    length = 512 * int'(urand(1, 8));
    first_line = 8 * int'(urand(0, 8 - length / 512));
    if (list_tasks) begin
      length = 16 * int'(urand(1, 256));
      first_line = 0;
      if (length % 64 != 0) list_tail_lines++;
    end
    mark_at = -1;
    if (mark_pct != 0 && urand(0, 99) < mark_pct) begin
      pieces_guess = piece_mode == 3 ? length / 4 : 4;
      mark_at = int'(urand(0, pieces_guess - 1));
    end
    // A mark drawn past the last piece leaves the task whole
    plan_task(ctx, length, first_line, no_values, no_values, mark_at, int'(urand(0, 31)));
  endfunction

  // ---------------------------------------------------------------------------
  // Resolver contexts: offer pieces in order, plan the next task after done
  // ---------------------------------------------------------------------------
  int other_wait[Ctxs];
  bit auto_plan = 0;
  int release_offer = -1;
  longint release_offer_cycle = -1;

  always @(posedge clk) begin
    if (!rst_n) begin
      piece_valid <= '0;
      if (release_offer >= 0 && offer_q[release_offer].size() != 0) begin
        piece[release_offer] <= offer_q[release_offer][0];
        piece_valid[release_offer] <= 1'b1;
      end
    end else begin
      for (int c = 0; c < int'(Ctxs); c++) begin
        bit taken;
        bit free_context;
        taken = 0;
        if (piece_ready[c] && (!piece_valid[c] || !read_op(piece[c].op))) begin
          $error("ready on context %0d without a read piece", c);
          errors++;
        end
        if (piece_valid[c] && !read_op(piece[c].op)) begin
          if (other_wait[c] == 0) taken = 1;
          else other_wait[c]--;
        end
        if (piece_valid[c] && piece_ready[c]) begin
          sgl_piece_t p;
          taken = 1;
          p = offer_q[c][0];
          pieces_taken++;
          if (c == release_offer && release_offer_cycle >= 0) begin
            if (cycle > release_offer_cycle + 2) begin
              $error("piece offered after reset taken only in cycle %0d",
                     cycle - release_offer_cycle);
              errors++;
            end
            release_offer = -1;
            release_offer_cycle = -1;
          end
          if (!p.error) begin
            expect_ar_addr[c].push_back({p.addr[63:6], 6'd0});
            expect_ar_len[c].push_back((int'(p.addr[5:0]) + int'(p.length) + 63) / 64 - 1);
          end
          if (p.last) task_taken_all[c] = 1;
          if (p.error && p.buf_offset[5:0] != 0) marks_mid_line++;
        end
        if (taken) begin
          void'(offer_q[c].pop_front());
          piece_valid[c] <= 1'b0;
        end
        if ((taken || !piece_valid[c]) && offer_q[c].size() != 0 && urand(0, 99) < offer_pct) begin
          piece[c] <= offer_q[c][0];
          piece_valid[c] <= 1'b1;
          other_wait[c] <= int'(urand(0, 4));
        end
        free_context = auto_plan && !active[c] && offer_q[c].size() == 0;
        if (free_context && tasks_left > 0 && urand(0, 99) < 25) begin
          plan_random_task(c);
          tasks_left--;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Host AXI slave: random latency, in order per ID, beats of IDs interleaved
  // ---------------------------------------------------------------------------
  typedef struct {
    int id;
    longint unsigned addr;
    int beats;
    int sent;
    longint ready_at;
    int error_beat;
  } rd_burst_t;

  rd_burst_t rd_q[$];

  function automatic int pick_burst();
    int candidates[$];
    bit seen[int];
    for (int i = 0; i < rd_q.size(); i++) begin
      if (!seen.exists(rd_q[i].id)) begin
        seen[rd_q[i].id] = 1;
        if (rd_q[i].ready_at <= cycle) candidates.push_back(i);
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom%candidates.size()];
  endfunction

  function automatic bit id_outstanding(int id);
    foreach (rd_q[i]) if (rd_q[i].id == id) return 1;
    return 0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_ready <= 1'b0;
      r_valid  <= 1'b0;
      rd_q.delete();
    end else begin
      bit free;
      if (ar_valid && ar_ready) begin
        rd_burst_t burst;
        int ctx;
        ctx = int'(ar.id) - int'(FirstId);
        if (ctx < 0 || ctx >= int'(Ctxs)) begin
          $error("read on ID %0d outside the engine's range", ar.id);
          errors++;
        end else if (expect_ar_addr[ctx].size() == 0) begin
          $error("read on ID %0d with no piece taken", ar.id);
          errors++;
        end else begin
          longint unsigned want_addr;
          int want_len;
          want_addr = expect_ar_addr[ctx].pop_front();
          want_len  = expect_ar_len[ctx].pop_front();
          if (ar.addr != want_addr || int'(ar.len) != want_len) begin
            $error("ID %0d read %h len %0d, expected %h len %0d", ar.id, ar.addr, ar.len,
                   want_addr, want_len);
            errors++;
          end
        end
        if ((ar.addr & 64'hfff) + 64 * (longint'(ar.len) + 1) > 4096) begin
          $error("read burst crosses a page: %h len %0d", ar.addr, ar.len);
          errors++;
        end
        burst.id = int'(ar.id);
        burst.addr = ar.addr;
        burst.beats = int'(ar.len) + 1;
        burst.sent = 0;
        burst.ready_at = cycle + longint'(urand(host_min_latency, host_max_latency));
        burst.error_beat = -1;
        if (axi_error_pct != 0 && urand(0, 99) < axi_error_pct)
          burst.error_beat = int'(urand(0, burst.beats - 1));
        rd_q.push_back(burst);
      end
      ar_ready <= backpressure ? ($urandom % 4 != 0) : 1'b1;

      free = !r_valid;
      if (r_valid && r_ready) begin
        beats_taken++;
        free = 1;
        r_valid <= 1'b0;
      end
      if (free && (!backpressure || $urandom % 5 != 0)) begin
        int pick;
        pick = pick_burst();
        if (pick >= 0) begin
          longint unsigned base;
          rd_burst_t burst;
          bit bad;
          burst = rd_q[pick];
          base  = (burst.addr & ~64'h3f) + 64 * burst.sent;
          bad   = burst.sent == burst.error_beat;
          for (int b = 0; b < 64; b++) begin
            byte unsigned value;
            value = mem_rd(base + longint'(b));
            r.data[8*b+:8] <= bad ? ~value : value;
          end
          r.id <= haxi_id_t'(burst.id);
          r.resp <= bad ? 2'b10 : 2'b00;
          r.last <= burst.sent + 1 == burst.beats;
          r_valid <= 1'b1;
          if (bad) task_axi_error[burst.id-int'(FirstId)] = 1;
          burst.sent++;
          if (burst.sent == burst.beats) rd_q.delete(pick);
          else rd_q[pick] = burst;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Chunk buffer and DMA response checks
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      cb_wr_ready <= 1'b0;
      done_ready  <= 1'b0;
    end else begin
      if (cb_wr_valid && cb_wr_ready) begin
        int ctx;
        int line;
        lines_written++;
        ctx = buf_owner[cb_wr.buf_id];
        if (!buf_busy[cb_wr.buf_id] || ctx < 0 || !active[ctx]) begin
          $error("write to buffer %0d, which no task owns", cb_wr.buf_id);
          errors++;
        end else begin
          line = int'(cb_wr.line) - task_first_line[ctx];
          if (line < 0 || 64 * line >= task_length[ctx]) begin
            $error("context %0d wrote line %0d outside its task", ctx, cb_wr.line);
            errors++;
          end else begin
            int bad_bytes;
            int uncovered;
            bad_bytes = 0;
            uncovered = 0;
            if (task_written[ctx][cb_wr.line]) begin
              $error("context %0d wrote line %0d twice", ctx, cb_wr.line);
              errors++;
            end
            task_written[ctx][cb_wr.line] = 1;
            for (int b = 0; b < 64; b++) begin
              longint source;
              source = task_source[ctx][64*int'(cb_wr.line)+b];
              // Bytes past a range list that ends inside its last line are
              // undefined
              if (source == NoSource) begin
                if (64 * int'(cb_wr.line) + b < 64 * task_first_line[ctx] + task_length[ctx])
                  uncovered++;
              end
              else if (cb_wr.data[8*b+:8] != mem_rd(source)) bad_bytes++;
            end
            if (uncovered != 0 || bad_bytes != 0) begin
              $error("context %0d line %0d: %0d bytes not in the task, %0d bytes wrong", ctx,
                     cb_wr.line, uncovered, bad_bytes);
              errors++;
            end
          end
        end
      end

      if (done_valid && done_ready) begin
        int ctx;
        status_t want;
        bit late;
        ctx = int'(done.ctx);
        if (!active[ctx] || !task_taken_all[ctx]) begin
          $error("done on context %0d before its last piece was taken", ctx);
          errors++;
        end else begin
          if (task_mark[ctx]) want = task_mark_status[ctx];
          else if (task_axi_error[ctx]) want = StsDataTransferError;
          else want = StsSuccess;
          if (done.tag != task_tag[ctx] || done.status != want) begin
            $error("done on context %0d: tag %0d status %h, expected tag %0d status %h", ctx,
                   done.tag, done.status, task_tag[ctx], want);
            errors++;
          end
          late = id_outstanding(int'(FirstId) + ctx) || expect_ar_addr[ctx].size() != 0;
          late = late || (r_valid && int'(r.id) == int'(FirstId) + ctx);
          if (late) begin
            $error("context %0d answered with beats still to come", ctx);
            errors++;
          end
          if (want == StsSuccess) begin
            for (int l = 0; l < (task_length[ctx] + 63) / 64; l++) begin
              if (!task_written[ctx][task_first_line[ctx]+l]) begin
                $error("context %0d answered before line %0d was written", ctx,
                       task_first_line[ctx] + l);
                errors++;
                break;
              end
            end
          end else begin
            tasks_failed++;
          end
          active[ctx] = 0;
          buf_busy[task_buf[ctx]] = 0;
          buf_owner[task_buf[ctx]] = -1;
          tag_busy[task_tag[ctx]] = 0;
          tasks_done++;
        end
      end
      cb_wr_ready <= urand(0, 99) < wr_ready_pct;
      done_ready  <= urand(0, 99) < done_ready_pct;
    end
  end

  // Idle only with nothing taken and unanswered
  always @(posedge clk) begin
    if (rst_n && idle) begin
      for (int c = 0; c < int'(Ctxs); c++) begin
        if (active[c] && task_offered_at[c] >= 0 && cycle > task_offered_at[c] + 2) begin
          $error("idle while context %0d has a task in flight", c);
          errors++;
          break;
        end
      end
    end
    for (int c = 0; c < int'(Ctxs); c++) begin
      if (rst_n && piece_valid[c] && piece_ready[c] && task_offered_at[c] < 0)
        task_offered_at[c] = cycle;
    end
  end

  // ---------------------------------------------------------------------------
  // Test steps
  // ---------------------------------------------------------------------------
  function automatic bit all_quiet();
    for (int c = 0; c < int'(Ctxs); c++) begin
      if (active[c] || offer_q[c].size() != 0) return 0;
    end
    return tasks_left == 0;
  endfunction

  task automatic drain(int limit);
    int waited;
    waited = 0;
    while (!all_quiet()) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        $error("traffic did not drain in %0d cycles", limit);
        errors++;
        for (int c = 0; c < int'(Ctxs); c++) begin
          if (active[c])
            $display(
                "context %0d: %0d pieces not taken, last taken %0d",
                c,
                offer_q[c].size(),
                task_taken_all[c]
            );
        end
        return;
      end
    end
    repeat (10) @(posedge clk);
    if (!idle) begin
      $error("not idle after the traffic drained");
      errors++;
    end
  endtask

  task automatic wait_free(int ctx);
    while (active[ctx] || offer_q[ctx].size() != 0) @(posedge clk);
  endtask

  task automatic run_random(int tasks);
    tasks_left = tasks;
    auto_plan  = 1;
    drain(200000);
    auto_plan = 0;
  endtask

  // Fixed shapes: one piece, dword pieces, pieces across lines and beats,
  // both buffer halves, pieces at a page end
  task automatic test_shapes();
    int lengths[$];
    int offsets[$];
    plan_task(0, 4096, 0, '{4096}, '{0}, -1, 1);
    lengths.delete();
    for (int i = 0; i < 128; i++) lengths.push_back(4);
    plan_task(1, 512, 8, lengths, no_values, -1, 2);
    plan_task(2, 1024, 32, '{60, 68, 4, 124, 132, 8, 116, 512}, '{4, 60, 32, 8, 4000, 16, 44, 1024},
              -1, 3);
    plan_task(3, 2048, 0, '{2048}, '{2048}, -1, 4);
    plan_task(4, 2048, 32, '{4, 2044}, '{4092, 0}, -1, 5);
    plan_task(5, 512, 56, '{64, 64, 64, 64, 64, 64, 64, 64}, '{4, 8, 12, 16, 20, 24, 28, 60}, -1,
              6);
    plan_task(6, 1536, 24, '{1532, 4}, '{4, 4092}, -1, 7);
    plan_task(7, 4096, 0, '{1000, 1000, 1000, 1096}, '{3096, 0, 1500, 3000}, -1, 8);
    drain(50000);
    for (int mode = 0; mode <= 4; mode++) begin
      piece_mode = mode;
      run_random(mode == 3 ? 16 : 40);
    end
    piece_mode = 0;
  endtask

  // Range-list moves of every length in 16-byte steps over every piece size,
  // with marks and AXI errors, beside tasks of other engines
  task automatic test_lists();
    list_tasks = 1;
    for (int mode = 0; mode <= 4; mode++) begin
      piece_mode = mode;
      run_random(mode == 3 ? 16 : 60);
    end
    piece_mode = 0;
    mark_pct = 20;
    axi_error_pct = 4;
    run_random(200);
    list_tasks = 0;
    if (list_tail_lines == 0 || tasks_failed == 0) begin
      $error("no list ended inside a line or no list failed");
      errors++;
    end
  endtask

  // A mark in the middle of a line, then another namespace's task on the ID
  task automatic test_error_mark();
    for (int round = 0; round < 8; round++) begin
      int ctx;
      ctx = round % int'(Ctxs);
      host_min_latency = 20;
      host_max_latency = 120;
      plan_task(ctx, 1024, 8 * int'(urand(0, 6)), '{100, 28, 4, 200}, '{4, 36, 4092, 60},
                int'(urand(1, 4)), 9);
      wait_free(ctx);
      host_min_latency = 4;
      host_max_latency = 60;
      plan_task(ctx, 512 * int'(urand(1, 4)), 8 * int'(urand(0, 4)), no_values, no_values, -1, 10);
      wait_free(ctx);
    end
    drain(50000);
    mark_pct = 30;
    run_random(300);
    if (marks_mid_line == 0) begin
      $error("no error mark fell inside a line");
      errors++;
    end
  endtask

  // Long pieces with no back-pressure: beats per cycle on the read channel
  task automatic measure(string label, int tasks, int mode, bit aligned, real need);
    longint start_cycle;
    longint start_beats;
    longint start_lines;
    longint base_beats;
    real rate;
    piece_mode = mode;
    aligned_tasks = aligned;
    for (int c = 0; c < int'(Ctxs); c++) plan_task(c, 4096, 0, no_values, no_values, -1, c);
    tasks_left = tasks - int'(Ctxs);
    auto_plan  = 1;
    // measure over the middle of the run, past the first round trips
    base_beats = beats_taken;
    while (beats_taken < base_beats + 64 * int'(Ctxs)) @(posedge clk);
    start_cycle = cycle;
    start_beats = beats_taken;
    start_lines = lines_written;
    while (tasks_left > 0) @(posedge clk);
    rate = real'(beats_taken - start_beats) / real'(cycle - start_cycle);
    $display("%s: %0.3f beats per cycle, %0.1f bytes per cycle written to the buffer", label, rate,
             64.0 * real'(lines_written - start_lines) / real'(cycle - start_cycle));
    if (rate < need) begin
      $error("%s: %0.3f beats per cycle, below %0.2f", label, rate, need);
      errors++;
    end
    drain(100000);
    auto_plan = 0;
    aligned_tasks = 0;
  endtask

  task automatic test_throughput();
    backpressure = 0;
    offer_pct = 100;
    write_piece_pct = 0;
    wr_ready_pct = 100;
    done_ready_pct = 100;
    host_min_latency = 20;
    host_max_latency = 60;
    measure("4 KiB pieces", 200, 1, 1, 0.95);
    measure("4 KiB tasks at host offsets", 200, 1, 0, 0.95);
    measure("64-byte pieces", 200, 2, 0, 0.95);
  endtask

  // Reset in the middle of traffic, then a piece in the first cycle after it
  task automatic test_reset();
    for (int round = 0; round < 3; round++) begin
      int ctx;
      int reset_cycles;
      tasks_left = 1000;
      auto_plan  = 1;
      repeat (urand(200, 2000)) @(posedge clk);
      auto_plan  = 0;
      tasks_left = 0;
      rst_n <= 1'b0;
      @(posedge clk);
      for (int c = 0; c < int'(Ctxs); c++) begin
        offer_q[c].delete();
        expect_ar_addr[c].delete();
        expect_ar_len[c].delete();
        active[c] = 0;
      end
      for (int b = 0; b < int'(Bufs); b++) begin
        buf_busy[b]  = 0;
        buf_owner[b] = -1;
      end
      for (int t = 0; t < int'(Tags); t++) tag_busy[t] = 0;
      ctx = int'(urand(0, Ctxs - 1));
      write_piece_pct = 0;
      plan_task(ctx, 512 * int'(urand(1, 8)), 0, no_values, no_values, -1, 11);
      write_piece_pct = 10;
      release_offer = ctx;
      reset_cycles = int'(urand(2, 6));
      repeat (reset_cycles) begin
        @(posedge clk);
        if (piece_ready != '0 || r_ready || ar_valid || cb_wr_valid || done_valid) begin
          $error("a port is open during reset");
          errors++;
        end
      end
      // The piece is offered from reset on, so it stands in the first cycle after
      if (!piece_valid[ctx]) begin
        $error("piece for the first cycle after reset is not offered");
        errors++;
      end
      rst_n <= 1'b1;
      release_offer_cycle = cycle;
      repeat (3) @(posedge clk);
      if (release_offer >= 0) begin
        $error("piece offered in the first cycle after reset was not taken by the second");
        errors++;
      end
      wait_free(ctx);
      run_random(50);
    end
  endtask

  // Watchdog
  initial begin
    int limit;
    if (!$value$plusargs("watchdog=%d", limit)) limit = Watchdog;
    repeat (limit) @(posedge clk);
    $fatal(1, "watchdog: test did not end after %0d cycles", limit);
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "shapes";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int c = 0; c < int'(Ctxs); c++) begin
      active[c] = 0;
      other_wait[c] = 0;
      piece[c] = '0;
    end
    for (int b = 0; b < int'(Bufs); b++) begin
      buf_busy[b]  = 0;
      buf_owner[b] = -1;
    end
    for (int t = 0; t < int'(Tags); t++) tag_busy[t] = 0;
    r = '0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    case (test_name)
      "shapes": test_shapes();
      "random": begin
        host_max_latency = 200;
        run_random(600);
      end
      "axi_errors": begin
        axi_error_pct = 8;
        run_random(400);
        mark_pct = 20;
        run_random(200);
        if (tasks_failed == 0) begin
          $error("no task failed");
          errors++;
        end
      end
      "error_mark": test_error_mark();
      "lists": test_lists();
      "throughput": test_throughput();
      "reset": test_reset();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    $display(
        "%s: %0d tasks answered, %0d failed, %0d pieces, %0d marks inside a line, %0d beats, %0d lines",
        test_name, tasks_done, tasks_failed, pieces_taken, marks_mid_line, beats_taken,
        lines_written);
    if (tasks_done == 0) begin
      $error("no task was answered");
      errors++;
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
