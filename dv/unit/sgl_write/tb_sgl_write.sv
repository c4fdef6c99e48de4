// Unit testbench of cbg_sgl_host_write and cbg_prp_write_merge
`include "cbg_axi_checks.svh"

module tb_sgl_write;
  import cbg_pkg::*;
  import cbg_sgl_pkg::*;

  localparam int unsigned Ctxs = SglCtxs;
  localparam int unsigned Watchdog = 2000000;
  localparam int unsigned PrpIds = 16;
  localparam int unsigned NoBurstAnswerLimit = 40;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // Engine ports
  logic [Ctxs-1:0] piece_valid;
  logic [Ctxs-1:0] piece_ready;
  sgl_piece_t piece[Ctxs];
  logic eng_aw_valid;
  logic eng_aw_ready;
  haxi_aw_t eng_aw;
  logic eng_w_valid;
  logic eng_w_ready;
  haxi_w_t eng_w;
  logic eng_b_valid;
  logic eng_b_ready;
  haxi_b_t eng_b;
  logic cb_rd_valid;
  logic cb_rd_ready;
  cb_rd_req_t cb_rd;
  logic cb_rd_rsp_valid;
  cb_rd_rsp_t cb_rd_rsp;
  logic done_valid;
  logic done_ready;
  sgl_done_t done;
  logic eng_idle;

  // Merge ports: master 0 on the PRP side, master 1 stands in for the engine
  logic master_aw_valid[2];
  logic master_aw_ready[2];
  haxi_aw_t master_aw[2];
  logic master_w_valid[2];
  logic master_w_ready[2];
  haxi_w_t master_w[2];
  logic master_b_valid[2];
  logic master_b_ready[2];
  haxi_b_t master_b[2];
  logic sgl_aw_valid;
  logic sgl_aw_ready;
  haxi_aw_t sgl_aw;
  logic sgl_w_valid;
  logic sgl_w_ready;
  haxi_w_t sgl_w;
  logic sgl_b_valid;
  logic sgl_b_ready;
  haxi_b_t sgl_b;
  logic host_aw_valid;
  logic host_aw_ready;
  haxi_aw_t host_aw;
  logic host_w_valid;
  logic host_w_ready;
  haxi_w_t host_w;
  logic host_b_valid;
  logic host_b_ready;
  haxi_b_t host_b;
  logic merge_idle;

  // The engine sits on the SGL side unless the test replaces it by master 1
  bit merge_only = 0;

  assign sgl_aw_valid = merge_only ? master_aw_valid[1] : eng_aw_valid;
  assign sgl_aw = merge_only ? master_aw[1] : eng_aw;
  assign sgl_w_valid = merge_only ? master_w_valid[1] : eng_w_valid;
  assign sgl_w = merge_only ? master_w[1] : eng_w;
  assign sgl_b_ready = merge_only ? master_b_ready[1] : eng_b_ready;
  assign eng_aw_ready = !merge_only && sgl_aw_ready;
  assign eng_w_ready = !merge_only && sgl_w_ready;
  assign eng_b_valid = !merge_only && sgl_b_valid;
  assign eng_b = sgl_b;
  assign master_aw_ready[1] = merge_only && sgl_aw_ready;
  assign master_w_ready[1] = merge_only && sgl_w_ready;
  assign master_b_valid[1] = merge_only && sgl_b_valid;
  assign master_b[1] = sgl_b;

  cbg_sgl_host_write u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .piece_valid    (piece_valid),
      .piece_ready    (piece_ready),
      .piece          (piece),
      .aw_valid       (eng_aw_valid),
      .aw_ready       (eng_aw_ready),
      .aw             (eng_aw),
      .w_valid        (eng_w_valid),
      .w_ready        (eng_w_ready),
      .w              (eng_w),
      .b_valid        (eng_b_valid),
      .b_ready        (eng_b_ready),
      .b              (eng_b),
      .cb_rd_valid    (cb_rd_valid),
      .cb_rd_ready    (cb_rd_ready),
      .cb_rd          (cb_rd),
      .cb_rd_rsp_valid(cb_rd_rsp_valid),
      .cb_rd_rsp      (cb_rd_rsp),
      .done_valid     (done_valid),
      .done_ready     (done_ready),
      .done           (done),
      .idle           (eng_idle)
  );

  cbg_prp_write_merge u_merge (
      .clk          (clk),
      .rst_n        (rst_n),
      .prp_aw_valid (master_aw_valid[0]),
      .prp_aw_ready (master_aw_ready[0]),
      .prp_aw       (master_aw[0]),
      .prp_w_valid  (master_w_valid[0]),
      .prp_w_ready  (master_w_ready[0]),
      .prp_w        (master_w[0]),
      .prp_b_valid  (master_b_valid[0]),
      .prp_b_ready  (master_b_ready[0]),
      .prp_b        (master_b[0]),
      .sgl_aw_valid (sgl_aw_valid),
      .sgl_aw_ready (sgl_aw_ready),
      .sgl_aw       (sgl_aw),
      .sgl_w_valid  (sgl_w_valid),
      .sgl_w_ready  (sgl_w_ready),
      .sgl_w        (sgl_w),
      .sgl_b_valid  (sgl_b_valid),
      .sgl_b_ready  (sgl_b_ready),
      .sgl_b        (sgl_b),
      .host_aw_valid(host_aw_valid),
      .host_aw_ready(host_aw_ready),
      .host_aw      (host_aw),
      .host_w_valid (host_w_valid),
      .host_w_ready (host_w_ready),
      .host_w       (host_w),
      .host_b_valid (host_b_valid),
      .host_b_ready (host_b_ready),
      .host_b       (host_b),
      .idle         (merge_idle)
  );

  // ---------------------------------------------------------------------------
  // Knobs, set per test
  // ---------------------------------------------------------------------------
  string test_name;
  int unsigned seed;
  int errors = 0;
  longint cycle = 0;

  int tasks_wanted = 200;
  int piece_shape = 0;  // 0 any, 1 at least 64 bytes, 2 whole 4 KiB
  int bucket_pct = 0;
  int all_bucket_pct = 0;
  int end_bucket_pct = 0;
  int zero_pct = 0;
  int mark_pct = 0;
  int b_error_pct = 0;
  int piece_gap_max = 3;
  int task_gap_max = 10;
  int cb_ready_pct = 80;
  int aw_ready_pct = 70;
  int w_ready_pct = 70;
  int b_ready_pct = 80;
  int done_ready_pct = 80;
  int b_latency_max = 30;
  int master_pct[2] = '{0, 0};
  int late_delay = 0;
  bit whole_tasks = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic int urand(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(int pct);
    return int'($urandom % 100) < pct;
  endfunction

  // ---------------------------------------------------------------------------
  // Chunk buffer: every byte is a function of its buffer and offset
  // ---------------------------------------------------------------------------
  int unsigned data_salt;

  function automatic byte unsigned buf_byte(int unsigned buf_id, int unsigned offset);
    int unsigned x;
    x = buf_id * 32'd65537 + offset + data_salt;
    x = x ^ (x >> 7);
    x = x * 32'h9e37_79b1;
    return x[31:24];
  endfunction

  function automatic line_t buf_line(int unsigned buf_id, int unsigned line);
    line_t data;
    for (int lane = 0; lane < 64; lane++) data[8*lane+:8] = buf_byte(buf_id, 64 * line + lane);
    return data;
  endfunction

  logic   cb_pipe_valid[CbReadLatency];
  line_t  cb_pipe_data [CbReadLatency];
  longint cb_reads = 0;

  assign cb_rd_rsp_valid = cb_pipe_valid[CbReadLatency-1];
  assign cb_rd_rsp.data  = cb_pipe_data[CbReadLatency-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < int'(CbReadLatency); stage++) cb_pipe_valid[stage] <= 1'b0;
      cb_rd_ready <= 1'b0;
    end else begin
      for (int stage = int'(CbReadLatency) - 1; stage > 0; stage--) begin
        cb_pipe_valid[stage] <= cb_pipe_valid[stage-1];
        cb_pipe_data[stage]  <= cb_pipe_data[stage-1];
      end
      cb_pipe_valid[0] <= cb_rd_valid && cb_rd_ready;
      if (cb_rd_valid && cb_rd_ready) begin
        cb_pipe_data[0] <= buf_line(cb_rd.buf_id, cb_rd.line);
        cb_reads++;
      end
      cb_rd_ready <= chance(cb_ready_pct);
    end
  end

  // ---------------------------------------------------------------------------
  // Host memory and expected bytes. Every byte that a write may change has an
  // expected value; a strobed byte anywhere else is an error.
  // ---------------------------------------------------------------------------
  byte unsigned mem[longint unsigned];
  byte unsigned expected[longint unsigned];
  longint unsigned next_addr;

  // Fresh host range of len bytes that stays inside one 4 KiB page, at a
  // random dword gap after the previous one, so neighbours share beats
  function automatic longint unsigned alloc_host(int len);
    longint unsigned start;
    int gap;
    case (urand(
        0, 3
    ))
      0: gap = 0;
      1: gap = 4 * urand(1, 3);
      2: gap = 4 * urand(1, 40);
      default: gap = 4 * urand(0, 300);
    endcase
    start = next_addr + longint'(gap);
    if ((start & 64'hfff) + longint'(len) > 64'h1000) begin
      start = (start | 64'hfff) + 1 + 64'h1000 * urand(0, 2);
      if (len < 4096) start += 4 * urand(0, (4096 - len) / 4);
    end
    next_addr = start + longint'(len);
    return start;
  endfunction

  function automatic void expect_bytes(longint unsigned addr, int len, int unsigned buf_id,
                                       int unsigned offset, bit zero);
    for (int i = 0; i < len; i++)
    expected[addr+i] = zero ? 8'd0 : buf_byte(buf_id, (offset + i) % 4096);
  endfunction

  // Compares the bytes of a range and forgets them
  function automatic void check_bytes(string what, longint unsigned addr, int len);
    int missing = 0;
    int wrong = 0;
    for (int i = 0; i < len; i++) begin
      if (!mem.exists(addr + i)) missing++;
      else if (mem[addr+i] != expected[addr+i]) wrong++;
      mem.delete(addr + i);
      expected.delete(addr + i);
    end
    if (missing != 0 || wrong != 0) begin
      $error("%s at %h, %0d bytes: %0d not written, %0d wrong", what, addr, len, missing, wrong);
      errors++;
    end
  endfunction

  function automatic void forget_bytes(longint unsigned addr, int len);
    for (int i = 0; i < len; i++) begin
      mem.delete(addr + i);
      expected.delete(addr + i);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Resolver model: tasks per context, offered piece by piece
  // ---------------------------------------------------------------------------
  class write_task;
    tag_t tag;
    dma_op_e op;
    buf_id_t buf_id;
    sgl_piece_t pieces[$];
    sgl_piece_t offered[$];
    int next;
    bit marked;
    status_t mark_status;
    bit b_error;
    int bursts;
    int aw_seen;
    int b_seen;
    bit last_taken;
    longint last_cycle;
  endclass

  write_task ctx_task[Ctxs];
  int ctx_wait[Ctxs];
  int tasks_made = 0;
  int tasks_done = 0;
  int tasks_marked = 0;
  int tasks_no_burst = 0;
  int tasks_zero = 0;
  int tasks_b_error = 0;
  int pieces_taken = 0;
  int buckets_taken = 0;
  tag_t next_tag = '0;
  bit generate_tasks = 0;

  function automatic int piece_length(int left);
    int len;
    case (piece_shape)
      1: begin
        len = (left <= 64) ? left : 4 * urand(16, (left < 4096 ? left : 4096) / 4);
        if (left - len < 64) len = left;
      end
      2: len = (left < 4096) ? left : 4096;
      default: begin
        case (urand(
            0, 3
        ))
          0: len = 4 * urand(1, 15);
          1: len = 4 * urand(16, 128);
          2: len = 4 * urand(1, 1024);
          default: len = 4096;
        endcase
      end
    endcase
    return (len > left) ? left : len;
  endfunction

  function automatic void make_task(int ctx);
    write_task t = new();
    int offset;
    int left;
    int first_line;
    int count;
    int cut;
    bit all_bucket;
    bit end_bucket;

    t.tag = next_tag++;
    t.op = chance(zero_pct) ? DmaZeroHost : DmaToHost;
    t.buf_id = buf_id_t'(urand(0, 255));
    if (piece_shape == 2 || whole_tasks || chance(40)) begin
      first_line = 0;
      left = 512 * urand(1, 8);
      if (piece_shape == 2) left = 4096;
    end else begin
      first_line = urand(0, 63);
      left = 4 * urand(1, (4096 - 64 * first_line) / 4);
    end
    all_bucket = chance(all_bucket_pct);
    end_bucket = !all_bucket && chance(end_bucket_pct);
    offset = 64 * first_line;

    while (left > 0) begin
      sgl_piece_t p;
      int len;
      len = piece_length(left);
      p = '0;
      p.tag = t.tag;
      p.ns = ns_t'(urand(0, 31));
      p.op = t.op;
      p.buf_id = t.buf_id;
      p.length = 13'(len);
      p.buf_offset = 12'(offset);
      p.addr = alloc_host(len);
      p.bucket = all_bucket || chance(bucket_pct) || (end_bucket && left == len);
      p.last = left == len;
      t.pieces.push_back(p);
      offset += len;
      left -= len;
    end

    // An error mark takes the place of a piece and ends the stream
    if (chance(mark_pct)) begin
      sgl_piece_t mark;
      status_t marks[4] = '{
          StsInvalidSglSegment,
          StsInvalidSglCount,
          StsSglTypeInvalid,
          StsDataTransferError
      };
      cut = urand(0, t.pieces.size() - 1);
      while (t.pieces.size() > cut) void'(t.pieces.pop_back());
      mark = '0;
      mark.tag = t.tag;
      mark.op = t.op;
      mark.buf_id = t.buf_id;
      mark.error = 1'b1;
      mark.last = 1'b1;
      mark.status = marks[urand(0, 3)];
      t.pieces.push_back(mark);
      t.marked = 1;
      t.mark_status = mark.status;
    end

    count = 0;
    foreach (t.pieces[i]) begin
      if (!t.pieces[i].bucket && !t.pieces[i].error) begin
        count++;
        expect_bytes(t.pieces[i].addr, int'(t.pieces[i].length), t.buf_id,
                     int'(t.pieces[i].buf_offset), t.op == DmaZeroHost);
      end
    end
    t.bursts = count;
    ctx_task[ctx] = t;
    tasks_made++;
  endfunction

  function automatic void drop_task(int ctx);
    automatic write_task t = ctx_task[ctx];
    if (t == null) return;
    foreach (t.pieces[i]) begin
      if (!t.pieces[i].bucket && !t.pieces[i].error)
        forget_bytes(t.pieces[i].addr, int'(t.pieces[i].length));
    end
    ctx_task[ctx] = null;
  endfunction

  // The piece stream of a context is cut at its piece late_at for late_delay
  // cycles once, to show that the other contexts keep streaming
  int late_at = -1;
  longint late_from = 0;
  longint late_until = 0;
  int late_others_done = 0;

  bit flush_pieces = 1;

  always @(posedge clk) begin
    if (flush_pieces) begin
      piece_valid <= '0;
      flush_pieces = 0;
    end else
      for (int ctx = 0; ctx < int'(Ctxs); ctx++) begin
        logic valid;
        write_task t;
        valid = piece_valid[ctx];
        t = ctx_task[ctx];
        if (valid && piece_ready[ctx]) begin
          if (!rst_n) begin
            $error("piece taken in reset");
            errors++;
          end
          if (t == null || t.next >= t.pieces.size() || piece[ctx] !== t.pieces[t.next]) begin
            $error("context %0d: piece taken that was not offered", ctx);
            errors++;
          end else begin
            t.offered.push_back(piece[ctx]);
            pieces_taken++;
            if (piece[ctx].bucket) buckets_taken++;
            if (piece[ctx].last) begin
              t.last_taken = 1;
              t.last_cycle = cycle;
            end
            t.next++;
          end
          valid = 1'b0;
          ctx_wait[ctx] = urand(0, piece_gap_max);
          if (t != null && ctx == 0 && late_at >= 0 && t.next == late_at &&
            t.next < t.pieces.size()) begin
            ctx_wait[ctx] = late_delay;
            late_from = cycle;
            late_until = cycle + late_delay;
            late_at = -1;
          end
        end
        if (t == null && generate_tasks && tasks_made < tasks_wanted) begin
          if (ctx_wait[ctx] > 0) ctx_wait[ctx]--;
          else begin
            make_task(ctx);
            t = ctx_task[ctx];
            ctx_wait[ctx] = urand(0, piece_gap_max);
          end
        end
        if (!valid && t != null && t.next < t.pieces.size()) begin
          if (ctx_wait[ctx] > 0) ctx_wait[ctx]--;
          else begin
            piece[ctx] <= t.pieces[t.next];
            valid = 1'b1;
          end
        end
        piece_valid[ctx] <= valid;
      end
  end

  // ---------------------------------------------------------------------------
  // Random write masters on the merge: fresh ranges, random strobes, W offered
  // before, with or after its AW
  // ---------------------------------------------------------------------------
  class master_burst;
    haxi_aw_t aw;
    haxi_w_t  beats[$];
  endclass

  master_burst master_aw_q[2][$];
  haxi_w_t master_w_q[2][$];
  master_burst master_out[2][$];
  int master_bursts[2] = '{0, 0};
  int master_b_seen[2] = '{0, 0};
  int master_aw_wait[2];
  int master_w_wait[2];

  function automatic void master_new_burst(int master);
    master_burst burst = new();
    int beats;
    longint unsigned addr;
    beats = urand(1, 8);
    addr  = ((next_addr + 63) & ~64'd63) + 64 * urand(0, 2);
    if ((addr & 64'hfff) + 64 * beats > 64'h1000) addr = (addr | 64'hfff) + 1;
    next_addr = addr + 64 * beats;
    burst.aw = '0;
    burst.aw.id =
        haxi_id_t'(master == 0 ? urand(0, PrpIds - 1) : int'(SglWriteFirstId) + urand(0, Ctxs - 1));
    burst.aw.addr = addr;
    burst.aw.len = 8'(beats - 1);
    for (int beat = 0; beat < beats; beat++) begin
      haxi_w_t w;
      for (int lane = 0; lane < 64; lane++) begin
        w.data[8*lane+:8] = 8'($urandom);
        w.strb[lane] = chance(85);
        if (w.strb[lane]) expected[addr+64*beat+lane] = w.data[8*lane+:8];
      end
      w.last = beat == beats - 1;
      burst.beats.push_back(w);
      master_w_q[master].push_back(w);
    end
    master_aw_q[master].push_back(burst);
    master_out[master].push_back(burst);
    master_bursts[master]++;
  endfunction

  function automatic void master_check(int master, master_burst burst);
    foreach (burst.beats[beat]) begin
      for (int lane = 0; lane < 64; lane++) begin
        longint unsigned addr = burst.aw.addr + 64 * beat + lane;
        if (burst.beats[beat].strb[lane])
          check_bytes($sformatf("master %0d burst", master), addr, 1);
      end
    end
  endfunction

  for (genvar master = 0; master < 2; master++) begin : g_master
    always @(posedge clk) begin
      if (!rst_n) begin
        master_aw_valid[master] <= 1'b0;
        master_w_valid[master]  <= 1'b0;
        master_b_ready[master]  <= 1'b0;
      end else begin
        logic aw_valid;
        logic w_valid;
        aw_valid = master_aw_valid[master];
        w_valid  = master_w_valid[master];
        if (aw_valid && master_aw_ready[master]) begin
          void'(master_aw_q[master].pop_front());
          aw_valid = 1'b0;
          master_aw_wait[master] = urand(0, 4);
        end
        if (w_valid && master_w_ready[master]) begin
          void'(master_w_q[master].pop_front());
          w_valid = 1'b0;
          master_w_wait[master] = urand(0, 3);
        end
        if (master_b_valid[master] && master_b_ready[master]) begin
          automatic int found = -1;
          for (int i = 0; i < master_out[master].size(); i++) begin
            if (found < 0 && master_out[master][i].aw.id == master_b[master].id) found = i;
          end
          if (found < 0) begin
            $error("master %0d: write response for ID %0d it has not issued", master,
                   master_b[master].id);
            errors++;
          end else begin
            master_check(master, master_out[master][found]);
            master_out[master].delete(found);
            master_b_seen[master]++;
          end
        end
        if (generate_tasks && master_out[master].size() < 12 && chance(master_pct[master]))
          master_new_burst(master);
        if (!aw_valid && master_aw_q[master].size() > 0) begin
          if (master_aw_wait[master] > 0) master_aw_wait[master]--;
          else begin
            master_aw[master] <= master_aw_q[master][0].aw;
            aw_valid = 1'b1;
          end
        end
        if (!w_valid && master_w_q[master].size() > 0) begin
          if (master_w_wait[master] > 0) master_w_wait[master]--;
          else begin
            master_w[master] <= master_w_q[master][0];
            w_valid = 1'b1;
          end
        end
        master_aw_valid[master] <= aw_valid;
        master_w_valid[master]  <= w_valid;
        master_b_ready[master]  <= chance(b_ready_pct);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Host slave: random ready under the write-order rules, B after a random
  // latency, in order per ID
  // ---------------------------------------------------------------------------
  cbg_axi_write_order write_order;
  cbg_hold_check aw_hold;
  cbg_hold_check w_hold;
  cbg_hold_check eng_aw_hold;
  cbg_hold_check eng_w_hold;

  typedef struct {
    haxi_id_t id;
    logic [1:0] resp;
    longint due;
  } pending_b_t;

  haxi_aw_t host_aws[$];
  haxi_w_t host_ws[$];
  int host_beat = 0;
  pending_b_t pending_b[$];
  longint w_beats = 0;
  longint w_bytes = 0;
  longint first_aw_cycle = -1;
  longint last_w_cycle = 0;

  initial begin
    write_order = new("host write", "host_ready_mode");
    aw_hold = new("host AW");
    w_hold = new("host W");
    eng_aw_hold = new("engine AW");
    eng_w_hold = new("engine W");
  end

  always @(negedge clk) begin
    host_aw_ready = chance(aw_ready_pct);
    host_w_ready  = chance(w_ready_pct);
    if (!write_order.w_allowed(host_aw_valid)) host_w_ready = 0;
    if (!write_order.aw_allowed(host_w_valid, host_w_ready)) host_aw_ready = 0;
  end

  // Engine write bursts against the pieces of their context
  function automatic void check_engine_aw(haxi_aw_t aw);
    int ctx = int'(aw.id) - int'(SglWriteFirstId);
    automatic write_task t = ctx_task[ctx];
    int index;
    int seen = 0;
    sgl_piece_t p;
    if (t == null) begin
      $error("engine AW on ID %0d with no task", aw.id);
      errors++;
      return;
    end
    // The aw_seen-th data piece that was taken
    index = -1;
    foreach (t.offered[i]) begin
      if (index < 0 && !t.offered[i].bucket && !t.offered[i].error) begin
        if (seen == t.aw_seen) index = i;
        seen++;
      end
    end
    t.aw_seen++;
    if (index < 0) begin
      $error("context %0d: AW with no data piece taken for it", ctx);
      errors++;
      return;
    end
    p = t.offered[index];
    if (aw.addr != (p.addr & ~64'd63) ||
        int'(aw.len) != (int'(p.addr[5:0]) + int'(p.length) + 63) / 64 - 1) begin
      $error("context %0d: AW %h len %0d for piece at %h of %0d bytes", ctx, aw.addr, aw.len,
             p.addr, p.length);
      errors++;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      host_b_valid <= 1'b0;
      host_aws.delete();
      host_ws.delete();
      pending_b.delete();
      host_beat = 0;
      aw_hold.clear();
      w_hold.clear();
      eng_aw_hold.clear();
      eng_w_hold.clear();
      write_order.clear();
    end else begin
      aw_hold.check(host_aw_valid, host_aw_ready, 1024'(host_aw));
      w_hold.check(host_w_valid, host_w_ready, 1024'(host_w));
      if (!merge_only) begin
        eng_aw_hold.check(eng_aw_valid, eng_aw_ready, 1024'(eng_aw));
        eng_w_hold.check(eng_w_valid, eng_w_ready, 1024'(eng_w));
      end
      write_order.sample(host_aw_valid, host_aw_ready, host_aw.len, host_w_valid, host_w_ready,
                         host_w.last);

      if (host_aw_valid && host_aw_ready) begin
        if ((host_aw.addr & 64'hfff) + 64 * (longint'(host_aw.len) + 1) > 64'h1000) begin
          $error("write burst crosses a 4 KiB boundary: %h len %0d", host_aw.addr, host_aw.len);
          errors++;
        end
        if (host_aw.addr[5:0] != 0) begin
          $error("write burst address not line aligned: %h", host_aw.addr);
          errors++;
        end
        if (!merge_only && host_aw.id >= SglWriteFirstId) check_engine_aw(host_aw);
        if (first_aw_cycle < 0) first_aw_cycle = cycle;
        host_aws.push_back(host_aw);
      end

      if (host_w_valid && host_w_ready) begin
        w_beats++;
        w_bytes += $countones(host_w.strb);
        last_w_cycle = cycle;
        host_ws.push_back(host_w);
      end

      // A beat taken ahead of its AW waits here for it
      while (host_aws.size() != 0 && host_ws.size() != 0) begin
        automatic haxi_aw_t aw = host_aws[0];
        automatic haxi_w_t  beat = host_ws.pop_front();
        for (int lane = 0; lane < 64; lane++) begin
          if (beat.strb[lane]) begin
            automatic longint unsigned addr = aw.addr + 64 * host_beat + lane;
            if (!expected.exists(addr)) begin
              $error("write of byte %h outside every piece (ID %0d)", addr, aw.id);
              errors++;
            end
            mem[addr] = beat.data[8*lane+:8];
          end
        end
        if (beat.last != (host_beat == int'(aw.len))) begin
          $error("WLAST on beat %0d of a burst of len %0d", host_beat, aw.len);
          errors++;
        end
        host_beat++;
        if (beat.last) begin
          pending_b_t b;
          longint due;
          due = cycle + urand(1, b_latency_max);
          foreach (pending_b[i]) begin
            if (pending_b[i].id == aw.id && pending_b[i].due > due) due = pending_b[i].due;
          end
          b.id   = aw.id;
          b.resp = chance(b_error_pct) ? 2'b10 : 2'b00;
          b.due  = due;
          pending_b.push_back(b);
          void'(host_aws.pop_front());
          host_beat = 0;
        end
      end

      if (host_b_valid && host_b_ready) begin
        if (!merge_only && host_b.id >= SglWriteFirstId) begin
          automatic write_task t = ctx_task[int'(host_b.id)-int'(SglWriteFirstId)];
          if (t == null) begin
            $error("write response on ID %0d with no task", host_b.id);
            errors++;
          end else begin
            t.b_seen++;
            if (host_b.resp != 2'b00) t.b_error = 1;
          end
        end
        host_b_valid <= 1'b0;
      end
      if (!(host_b_valid && !host_b_ready)) begin
        automatic int pick = -1;
        automatic bit busy_id[int];
        foreach (pending_b[i]) begin
          if (pick < 0 && !busy_id.exists(
                  int'(pending_b[i].id)
              ) && pending_b[i].due <= cycle && chance(
                  70
              ))
            pick = i;
          busy_id[int'(pending_b[i].id)] = 1;
        end
        if (pick >= 0) begin
          host_b_valid <= 1'b1;
          host_b.id <= pending_b[pick].id;
          host_b.resp <= pending_b[pick].resp;
          pending_b.delete(pick);
        end else if (host_b_valid && host_b_ready) begin
          host_b_valid <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Task answers
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      done_ready <= 1'b0;
    end else begin
      if (done_valid && done_ready) begin
        automatic int ctx = int'(done.ctx);
        automatic write_task t = ctx_task[ctx];
        if (t == null) begin
          $error("answer for context %0d with no task", ctx);
          errors++;
        end else begin
          status_t want;
          want = t.marked ? t.mark_status : (t.b_error ? StsDataTransferError : StsSuccess);
          if (done.tag != t.tag || done.status != want) begin
            $error("context %0d answered tag %0d status %h, expected tag %0d status %h", ctx,
                   done.tag, done.status, t.tag, want);
            errors++;
          end
          if (!t.last_taken || t.next != t.pieces.size()) begin
            $error("context %0d answered before its last piece was taken", ctx);
            errors++;
          end
          if (t.aw_seen != t.bursts || t.b_seen != t.bursts) begin
            $error("context %0d answered with %0d of %0d bursts issued and %0d responses", ctx,
                   t.aw_seen, t.bursts, t.b_seen);
            errors++;
          end
          foreach (t.pieces[i]) begin
            if (!t.pieces[i].bucket && !t.pieces[i].error)
              check_bytes($sformatf("context %0d tag %0d piece %0d", ctx, t.tag, i),
                          t.pieces[i].addr, int'(t.pieces[i].length));
          end
          // A task without a burst must not wait for the write responses of
          // other tasks, which take up to b_latency_max cycles
          if (t.bursts == 0 && cycle - t.last_cycle > NoBurstAnswerLimit) begin
            $error("context %0d: task without a burst answered %0d cycles after its last piece",
                   ctx, cycle - t.last_cycle);
            errors++;
          end
          if (t.marked) tasks_marked++;
          if (t.bursts == 0) tasks_no_burst++;
          if (t.op == DmaZeroHost) tasks_zero++;
          if (t.b_error) tasks_b_error++;
          if (ctx != 0 && cycle >= late_from && cycle < late_until) late_others_done++;
          ctx_task[ctx] = null;
          ctx_wait[ctx] = urand(0, task_gap_max);
          tasks_done++;
        end
      end
      done_ready <= chance(done_ready_pct);
    end
  end

  // ---------------------------------------------------------------------------
  // Test sequences
  // ---------------------------------------------------------------------------
  function automatic void reset_models();
    for (int ctx = 0; ctx < int'(Ctxs); ctx++) begin
      drop_task(ctx);
      ctx_wait[ctx] = 0;
    end
    flush_pieces = 1;
    for (int master = 0; master < 2; master++) begin
      for (int i = 0; i < master_out[master].size(); i++) begin
        for (int beat = 0; beat <= int'(master_out[master][i].aw.len); beat++)
        forget_bytes(master_out[master][i].aw.addr + 64 * beat, 64);
      end
      master_out[master].delete();
      master_aw_q[master].delete();
      master_w_q[master].delete();
    end
  endfunction

  task automatic wait_drained(int limit);
    int waited = 0;
    while (waited < limit) begin
      bit busy = 0;
      @(posedge clk);
      waited++;
      for (int ctx = 0; ctx < int'(Ctxs); ctx++) if (ctx_task[ctx] != null) busy = 1;
      for (int master = 0; master < 2; master++) begin
        if (master_out[master].size() != 0 || master_aw_q[master].size() != 0) busy = 1;
      end
      if (!busy && (generate_tasks == 0 || tasks_made >= tasks_wanted)) break;
    end
  endtask

  task automatic run_traffic();
    generate_tasks = 1;
    wait_drained(Watchdog);
    generate_tasks = 0;
    wait_drained(10000);
  endtask

  // Resets in mid-traffic; the resolver model keeps a piece offered through
  // each reset, so the engine sees it in the first cycle after reset
  task automatic test_reset();
    int resets = 0;
    int offered_at_release = 0;
    tasks_wanted   = 1000000;
    generate_tasks = 1;
    repeat (3) begin
      repeat (urand(300, 2000)) @(posedge clk);
      rst_n <= 1'b0;
      @(negedge clk);
      reset_models();
      repeat (urand(2, 6)) @(posedge clk);
      @(negedge clk);
      if (piece_ready != '0 || done_valid || eng_aw_valid || eng_w_valid || cb_rd_valid) begin
        $error("engine active in reset");
        errors++;
      end
      @(posedge clk);
      rst_n <= 1'b1;
      @(negedge clk);
      if (piece_valid != '0) offered_at_release++;
      resets++;
    end
    tasks_wanted = tasks_made + 60;
    run_traffic();
    $display("reset: %0d resets, %0d with a piece offered in the first cycle after", resets,
             offered_at_release);
    if (offered_at_release != resets) begin
      $error("a reset ended with no piece offered");
      errors++;
    end
  endtask

  task automatic test_throughput();
    longint beats_before;
    real bytes_per_cycle;
    real beats_per_cycle;

    // Whole 4 KiB pieces
    piece_shape  = 2;
    tasks_wanted = 200;
    run_traffic();
    bytes_per_cycle = real'(w_bytes) / real'(last_w_cycle - first_aw_cycle + 1);
    $display("throughput: 4 KiB pieces, %0d bytes in %0d cycles, %.2f bytes per cycle", w_bytes,
             last_w_cycle - first_aw_cycle + 1, bytes_per_cycle);
    if (bytes_per_cycle < 60.0) begin
      $error("4 KiB pieces at %.2f bytes per cycle, below 60", bytes_per_cycle);
      errors++;
    end

    // Pieces of 64 bytes or more at any dword alignment
    piece_shape = 1;
    beats_before = w_beats;
    first_aw_cycle = -1;
    tasks_wanted = tasks_made + 300;
    run_traffic();
    beats_per_cycle = real'(w_beats - beats_before) / real'(last_w_cycle - first_aw_cycle + 1);
    $display(
        "throughput: pieces of 64 bytes or more, %0d beats in %0d cycles, %.3f beats per cycle",
        w_beats - beats_before, last_w_cycle - first_aw_cycle + 1, beats_per_cycle);
    if (beats_per_cycle < 0.9) begin
      $error("pieces of 64 bytes or more at %.3f beats per cycle, below 0.9", beats_per_cycle);
      errors++;
    end
  endtask

  task automatic test_late();
    late_at = 1;
    late_delay = 3000;
    whole_tasks = 1;
    piece_shape = 1;
    tasks_wanted = 300;
    run_traffic();
    $display("late: %0d tasks of other contexts answered while context 0 waited %0d cycles",
             late_others_done, late_delay);
    if (late_until == 0) begin
      $error("the late piece was never held back");
      errors++;
    end else if (late_others_done < 20) begin
      $error("only %0d tasks of other contexts answered while context 0 waited", late_others_done);
      errors++;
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
    data_salt = $urandom;
    next_addr = seed[0] ? 64'h0000_0001_0000_0000 : 64'hffff_ff00_0000_0000;
    for (int ctx = 0; ctx < int'(Ctxs); ctx++) begin
      ctx_task[ctx] = null;
      ctx_wait[ctx] = 0;
    end

    case (test_name)
      "shapes": begin
        bucket_pct = 5;
        zero_pct = 10;
        master_pct[0] = 5;
      end
      "buckets": begin
        b_latency_max = 300;
        bucket_pct = 20;
        all_bucket_pct = 15;
        end_bucket_pct = 25;
      end
      "zero":  zero_pct = 60;
      "b_errors": begin
        mark_pct = 15;
        b_error_pct = 5;
        master_pct[0] = 5;
      end
      "marks": begin
        mark_pct   = 35;
        bucket_pct = 5;
      end
      "late":  ;
      "throughput": begin
        cb_ready_pct = 100;
        aw_ready_pct = 100;
        w_ready_pct = 100;
        b_ready_pct = 100;
        done_ready_pct = 100;
        piece_gap_max = 0;
        task_gap_max = 0;
      end
      "reset": begin
        bucket_pct = 5;
        zero_pct = 10;
        mark_pct = 10;
        master_pct[0] = 5;
      end
      "merge": begin
        merge_only = 1;
        generate_tasks = 1;
        master_pct[0] = 30;
        master_pct[1] = 30;
        tasks_wanted = 0;
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    // Heavy back-pressure on every port
    if ($test$plusargs("slow")) begin
      cb_ready_pct   = 25;
      aw_ready_pct   = 25;
      w_ready_pct    = 25;
      b_ready_pct    = 25;
      done_ready_pct = 25;
    end

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    case (test_name)
      "throughput": test_throughput();
      "late": test_late();
      "reset": test_reset();
      "merge": begin
        repeat (20000) @(posedge clk);
        generate_tasks = 0;
        wait_drained(10000);
      end
      default: run_traffic();
    endcase

    repeat (50) @(posedge clk);
    for (int ctx = 0; ctx < int'(Ctxs); ctx++) begin
      if (ctx_task[ctx] != null) begin
        $error("context %0d: task tag %0d never answered", ctx, ctx_task[ctx].tag);
        errors++;
      end
    end
    for (int master = 0; master < 2; master++) begin
      if (master_out[master].size() != 0) begin
        $error("master %0d: %0d bursts never answered", master, master_out[master].size());
        errors++;
      end
    end
    if (expected.size() != 0) begin
      $error("%0d expected bytes never checked", expected.size());
      errors++;
    end
    if (!eng_idle || !merge_idle) begin
      $error("idle low after the test (engine %0d, merge %0d)", eng_idle, merge_idle);
      errors++;
    end
    if (test_name != "merge" && tasks_done == 0) begin
      $error("no task answered");
      errors++;
    end
    $display(
        "%s: %0d tasks (%0d marked, %0d without a burst, %0d zero, %0d with a B error), %0d pieces (%0d buckets), %0d W beats, %0d buffer reads, master bursts %0d and %0d",
        test_name, tasks_done, tasks_marked, tasks_no_burst, tasks_zero, tasks_b_error,
        pieces_taken, buckets_taken, w_beats, cb_reads, master_b_seen[0], master_b_seen[1]);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
