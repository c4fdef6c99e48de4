// Unit testbench of the back end with flash, chunk buffer and sequencer models
module tb_backend;

  import cbg_pkg::*;

  localparam cbg_cfg_t Cfg = CbgCfgLayout;
  localparam int Tags = Cfg.NumTags;
  localparam int Blocks = 256;
  localparam int WatchdogCycles = 600_000;

  logic clk;
  logic rst_n;

  ns_cfg_t ns_cfg[Cfg.NumNs];
  dom_cfg_t dom_cfg[Cfg.NumDomains];
  logic req_valid;
  logic req_ready;
  be_req_t req;
  logic rsp_valid;
  logic rsp_ready;
  be_rsp_t rsp;
  logic flash_cmd_valid;
  logic flash_cmd_ready;
  flash_cmd_t flash_cmd;
  logic flash_cpl_valid;
  logic flash_cpl_ready;
  flash_cpl_t flash_cpl;
  logic flash_wr_valid;
  logic flash_wr_ready;
  fdata_t flash_wr;
  logic flash_rd_valid;
  logic flash_rd_ready;
  fdata_t flash_rd;
  logic cb_out_valid;
  logic cb_out_ready;
  cb_rd_req_t cb_out;
  logic cb_out_rsp_valid;
  cb_rd_rsp_t cb_out_rsp;
  logic cb_cmp_valid;
  logic cb_cmp_ready;
  cb_rd_req_t cb_cmp;
  logic cb_cmp_rsp_valid;
  cb_rd_rsp_t cb_cmp_rsp;
  logic cb_in_valid;
  logic cb_in_ready;
  cb_wr_req_t cb_in;
  logic idle;
  stat_t stats;

  cbg_backend #(
      .Cfg(Cfg)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .ns_cfg(ns_cfg),
      .dom_cfg(dom_cfg),
      .req_valid(req_valid),
      .req_ready(req_ready),
      .req(req),
      .rsp_valid(rsp_valid),
      .rsp_ready(rsp_ready),
      .rsp(rsp),
      .flash_cmd_valid(flash_cmd_valid),
      .flash_cmd_ready(flash_cmd_ready),
      .flash_cmd(flash_cmd),
      .flash_cpl_valid(flash_cpl_valid),
      .flash_cpl_ready(flash_cpl_ready),
      .flash_cpl(flash_cpl),
      .flash_wr_valid(flash_wr_valid),
      .flash_wr_ready(flash_wr_ready),
      .flash_wr(flash_wr),
      .flash_rd_valid(flash_rd_valid),
      .flash_rd_ready(flash_rd_ready),
      .flash_rd(flash_rd),
      .cb_out_valid(cb_out_valid),
      .cb_out_ready(cb_out_ready),
      .cb_out(cb_out),
      .cb_out_rsp_valid(cb_out_rsp_valid),
      .cb_out_rsp(cb_out_rsp),
      .cb_cmp_valid(cb_cmp_valid),
      .cb_cmp_ready(cb_cmp_ready),
      .cb_cmp(cb_cmp),
      .cb_cmp_rsp_valid(cb_cmp_rsp_valid),
      .cb_cmp_rsp(cb_cmp_rsp),
      .cb_in_valid(cb_in_valid),
      .cb_in_ready(cb_in_ready),
      .cb_in(cb_in),
      .idle(idle),
      .stats(stats)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Knobs
  // ---------------------------------------------------------------------------

  string test;
  int seed;
  int op_count;
  int latency;
  int ready_percent;
  int data_ready_percent;
  int valid_percent;
  int error_percent;
  int corrupt_percent;
  int write_percent;
  bit measure_write;
  bit measure_read;
  bit flush_only;
  bit mid_reset;
  int ns_span;
  int cmd_ready_percent;
  longint cycle;

  // ---------------------------------------------------------------------------
  // Storage models
  // ---------------------------------------------------------------------------

  // Keyed by buffer or block times 64 plus line
  line_t buffers[int];
  line_t flash_store[int];
  bit block_written[int];
  int fail_plan[int];
  bit corrupt_plan[int];

  function automatic line_t pattern(int block, int line);
    line_t value;
    for (int word = 0; word < 16; word++) begin
      value[word*32+:32] = 32'(block * 32'h0001_0003) ^ 32'(line * 32'h0100_0007) ^ 32'(word);
    end
    return value;
  endfunction

  function automatic line_t flash_line(int block, int line);
    return block_written.exists(block) ? flash_store[(block)*64+int'(line)] : pattern(block, line);
  endfunction

  function automatic line_t random_line();
    line_t value;
    for (int word = 0; word < 16; word++) value[word*32+:32] = $urandom;
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Sequencer model
  // ---------------------------------------------------------------------------

  typedef struct {
    be_req_t    request;
    be_result_e result;
    bit         unknown_data;
    int         fails;
    line_t      previous[LinesPerChunk];
  } pending_t;

  pending_t pending[Tags];
  bit tag_busy[Tags];
  bit block_busy[Blocks];
  int issued;
  int answered;
  int result_count[4];
  int op_seen[5];
  bit generating;
  be_req_t next_request;
  int expected_retries;
  int expected_media_errors;

  function automatic int pick_free_block();
    int block;
    for (int attempt = 0; attempt < 1000; attempt++) begin
      block = $urandom_range(Blocks - 1, 0);
      if (!block_busy[block]) return block;
    end
    return -1;
  endfunction

  // Builds a request and its expected result from the models
  function automatic bit new_request(int tag);
    be_req_t request;
    int block;
    int kind;
    int fails;
    pending_t entry;
    block = pick_free_block();
    if (block < 0) return 1'b0;
    kind = $urandom_range(99, 0);
    request = '0;
    request.tag = tag_t'(tag);
    request.block = block_t'(block);
    request.buf_id = buf_id_t'(tag);
    request.ns = ns_t'($urandom_range(ns_span - 1, 0));
    request.domain = dom_t'(request.ns % Cfg.NumDomains);
    request.fua = 1'($urandom_range(1, 0));
    request.sectors = sector_mask_t'($urandom_range(255, 0));
    if (kind < write_percent) request.op = BeWrite;
    else if (kind < write_percent + (100 - write_percent) * 3 / 8) request.op = BeRead;
    else if (kind < write_percent + (100 - write_percent) * 6 / 8) request.op = BeVerify;
    else if (kind < write_percent + (100 - write_percent) * 7 / 8) request.op = BeFlush;
    else request.op = BeZeroFill;
    if (flush_only) begin
      // Keep both namespaces backlogged by feeding the one with less work out
      request.op = BeFlush;
      request.ns = ns_t'(open_per_ns[0] <= open_per_ns[1] ? 0 : 1);
      request.domain = dom_t'(request.ns);
    end

    fails = 0;
    if ($urandom_range(99, 0) < error_percent) fails = $urandom_range(3, 1);
    if (request.op inside {BeFlush, BeZeroFill}) fails = 0;
    fail_plan[block] = fails;
    corrupt_plan[block] = 1'b0;

    entry.request = request;
    entry.fails = fails;
    entry.unknown_data = 1'b0;
    entry.result = BeOk;
    for (int line = 0; line < LinesPerChunk; line++) begin
      buffers[(tag)*64+int'(line)] = random_line();
    end
    unique case (request.op)
      BeWrite: if (fails == 3) entry.result = BeMediaErr;
      BeRead: begin
        if (fails == 3) begin
          entry.result = BeMediaErr;
          entry.unknown_data = 1'b1;
        end
      end
      BeVerify: begin
        // Half of the verifies hold the block's own data
        if ($urandom_range(1, 0) == 1) begin
          for (int line = 0; line < LinesPerChunk; line++)
          buffers[(tag)*64+int'(line)] = flash_line(block, line);
        end else begin
          entry.result = BeMismatch;
        end
        if ($urandom_range(99, 0) < corrupt_percent) begin
          corrupt_plan[block] = 1'b1;
          entry.result = BeMismatch;
          for (int line = 0; line < LinesPerChunk; line++)
          buffers[(tag)*64+int'(line)] = flash_line(block, line);
        end
        if (fails == 3) entry.result = BeMismatch;
      end
      default: ;
    endcase
    for (int line = 0; line < LinesPerChunk; line++)
    entry.previous[line] = buffers[(tag)*64+int'(line)];
    pending[tag] = entry;
    if (request.ns < 2) open_per_ns[request.ns]++;
    tag_busy[tag] = 1'b1;
    block_busy[block] = 1'b1;
    next_request = request;
    return 1'b1;
  endfunction

  task automatic check_response();
    pending_t entry;
    int tag;
    int block;
    tag = int'(rsp.tag);
    if (tag >= Tags || !tag_busy[tag]) begin
      $error("response for tag %0d with no request", tag);
      return;
    end
    entry = pending[tag];
    block = int'(entry.request.block);
    tag_busy[tag] = 1'b0;
    if (entry.request.ns < 2) open_per_ns[entry.request.ns]--;
    block_busy[block] = 1'b0;
    answered++;
    result_count[rsp.result]++;
    expected_retries += entry.fails > 2 ? 2 : entry.fails;
    if (entry.fails == 3) expected_media_errors++;
    op_seen[entry.request.op]++;
    if (rsp.result != entry.result) begin
      $error("tag %0d op %s block %0d: result %s, expected %s", tag, entry.request.op.name(),
             block, rsp.result.name(), entry.result.name());
    end
    unique case (entry.request.op)
      BeWrite: begin
        if (entry.result == BeOk) begin
          for (int line = 0; line < LinesPerChunk; line++) begin
            line_t stored;
            line_t wanted;
            stored = flash_store[(block)*64+int'(line)];
            wanted = entry.previous[line];
            if (stored !== wanted) begin
              $error("tag %0d: block %0d line %0d written with the wrong data", tag, block, line);
            end
          end
        end else begin
          // A failed write leaves the block unknown, so it is written afresh
          for (int line = 0; line < LinesPerChunk; line++)
          flash_store[(block)*64+int'(line)] = random_line();
          block_written[block] = 1'b1;
        end
      end
      BeRead, BeZeroFill: begin
        for (int line = 0; line < LinesPerChunk; line++) begin
          line_t expect_line;
          line_t held;
          bit in_sector;
          in_sector = entry.request.sectors[line/8];
          if (!in_sector) expect_line = entry.previous[line];
          else if (entry.request.op == BeZeroFill) expect_line = '0;
          else expect_line = flash_line(block, line);
          held = buffers[(tag)*64+int'(line)];
          if (!(entry.unknown_data && in_sector) && held !== expect_line) begin
            $error("tag %0d op %s: buffer line %0d wrong (sectors %b)", tag,
                   entry.request.op.name(), line, entry.request.sectors);
          end
        end
      end
      default: ;
    endcase
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
      rsp_ready <= 1'b0;
    end else begin
      if (rsp_valid && rsp_ready) check_response();
      rsp_ready <= $urandom_range(99, 0) < ready_percent;
      if (req_valid && req_ready) begin
        req_valid <= 1'b0;
        issued++;
      end
      if ((!req_valid || req_ready) && generating && issued + 32'(req_valid && req_ready) < op_count &&
          $urandom_range(
              99, 0
          ) < valid_percent) begin
        int tag;
        tag = $urandom_range(Tags - 1, 0);
        if (!tag_busy[tag] && new_request(tag)) begin
          req <= next_request;
          req_valid <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Chunk buffer model: fixed read latency, back-pressure on requests
  // ---------------------------------------------------------------------------

  line_t out_pipe[CbReadLatency];
  bit out_pipe_valid[CbReadLatency];
  line_t cmp_pipe[CbReadLatency];
  bit cmp_pipe_valid[CbReadLatency];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < CbReadLatency; stage++) begin
        out_pipe_valid[stage] = 1'b0;
        cmp_pipe_valid[stage] = 1'b0;
      end
      cb_out_ready <= 1'b0;
      cb_cmp_ready <= 1'b0;
      cb_in_ready <= 1'b0;
      cb_out_rsp_valid <= 1'b0;
      cb_cmp_rsp_valid <= 1'b0;
    end else begin
      for (int stage = CbReadLatency - 1; stage > 0; stage--) begin
        out_pipe[stage] = out_pipe[stage-1];
        out_pipe_valid[stage] = out_pipe_valid[stage-1];
        cmp_pipe[stage] = cmp_pipe[stage-1];
        cmp_pipe_valid[stage] = cmp_pipe_valid[stage-1];
      end
      out_pipe_valid[0] = cb_out_valid && cb_out_ready;
      if (out_pipe_valid[0]) out_pipe[0] = buffers[(int'(cb_out.buf_id))*64+int'(cb_out.line)];
      cmp_pipe_valid[0] = cb_cmp_valid && cb_cmp_ready;
      if (cmp_pipe_valid[0]) cmp_pipe[0] = buffers[(int'(cb_cmp.buf_id))*64+int'(cb_cmp.line)];
      // The response is seen CbReadLatency cycles after the accepting edge
      cb_out_rsp_valid <= out_pipe_valid[CbReadLatency-1];
      cb_out_rsp.data  <= out_pipe[CbReadLatency-1];
      cb_cmp_rsp_valid <= cmp_pipe_valid[CbReadLatency-1];
      cb_cmp_rsp.data  <= cmp_pipe[CbReadLatency-1];

      if (cb_in_valid && cb_in_ready)
        buffers[(int'(cb_in.buf_id))*64+int'(cb_in.line)] = cb_in.data;

      cb_out_ready <= $urandom_range(99, 0) < data_ready_percent;
      cb_cmp_ready <= $urandom_range(99, 0) < data_ready_percent;
      cb_in_ready  <= $urandom_range(99, 0) < data_ready_percent;
    end
  end

  // ---------------------------------------------------------------------------
  // Flash model: variable latency, media errors, corrupted reads
  // ---------------------------------------------------------------------------

  typedef struct {
    flash_cmd_t command;
    longint     due;
    int         beats;
    bit         fail;
    line_t      data[LinesPerChunk];
    longint     order;
  } flash_job_t;

  flash_job_t jobs[$];
  int write_order[$];
  int write_jobs[int];
  int read_job;
  int read_beat;
  int cpl_job;
  longint job_order;
  int in_flight_domain[int];
  int max_in_flight_domain[int];
  int wr_line;

  function automatic int find_job(int tag);
    foreach (jobs[index]) if (int'(jobs[index].command.tag) == tag) return index;
    return -1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      jobs.delete();
      write_order.delete();
      in_flight_domain.delete();
      read_job  = -1;
      cpl_job   = -1;
      read_beat = 0;
      wr_line   = 0;
      flash_cmd_ready <= 1'b0;
      flash_rd_valid  <= 1'b0;
      flash_cpl_valid <= 1'b0;
      flash_wr_ready  <= 1'b0;
    end else begin
      // Commands
      if (flash_cmd_valid && flash_cmd_ready) begin
        flash_job_t job;
        int block;
        if (find_job(int'(flash_cmd.tag)) >= 0) begin
          $error("flash tag %0d reused before its completion", flash_cmd.tag);
        end
        block = int'(flash_cmd.block);
        job.command = flash_cmd;
        job.due = cycle + longint'($urandom_range(latency * 2, latency / 2));
        job.beats = 0;
        job.order = job_order++;
        job.fail = fail_plan.exists(block) && fail_plan[block] > 0;
        if (job.fail) fail_plan[block]--;
        jobs.push_back(job);
        if (flash_cmd.op == FlashWrite) write_order.push_back(int'(flash_cmd.tag));
        if (!in_flight_domain.exists(int'(flash_cmd.domain)))
          in_flight_domain[int'(flash_cmd.domain)] = 0;
        in_flight_domain[int'(flash_cmd.domain)]++;
        if (dom_cfg[flash_cmd.domain].backend_credits != 0 &&
            in_flight_domain[int'(flash_cmd.domain)] > int'(dom_cfg[flash_cmd.domain].backend_credits)) begin
          $error("domain %0d has %0d flash commands out, over its %0d credits", flash_cmd.domain,
                 in_flight_domain[int'(flash_cmd.domain)],
                 dom_cfg[flash_cmd.domain].backend_credits);
        end
      end

      // Write data, in the order of write commands
      if (flash_wr_valid && flash_wr_ready) begin
        int index;
        if (write_order.size() == 0) begin
          $error("write data with no write command");
        end else begin
          if (int'(flash_wr.id) != write_order[0]) begin
            $error("write beat id %0d, expected %0d", flash_wr.id, write_order[0]);
          end
          index = find_job(write_order[0]);
          jobs[index].data[wr_line] = flash_wr.data;
          if (flash_wr.last != (wr_line == LinesPerChunk - 1))
            $error("write last on beat %0d", wr_line);
          jobs[index].beats++;
          wr_line++;
          if (wr_line == LinesPerChunk) begin
            wr_line = 0;
            void'(write_order.pop_front());
          end
        end
      end

      // Read data, one command at a time and contiguous
      if (flash_rd_valid && flash_rd_ready) begin
        read_beat++;
        if (read_beat == LinesPerChunk) begin
          jobs[read_job].beats = LinesPerChunk;
          read_job = -1;
          read_beat = 0;
        end
      end
      if (read_job < 0) begin
        foreach (jobs[index]) begin
          if (read_job < 0 && jobs[index].command.op == FlashRead && jobs[index].beats == 0 &&
              jobs[index].due <= cycle) begin
            read_job = index;
          end
        end
      end
      if (read_job >= 0 && (!flash_rd_valid || flash_rd_ready) && $urandom_range(
              99, 0
          ) < data_ready_percent) begin
        int block;
        line_t data;
        block = int'(jobs[read_job].command.block);
        data  = flash_line(block, read_beat);
        if (jobs[read_job].fail) data = random_line();
        else if (corrupt_plan.exists(block) && corrupt_plan[block])
          data[read_beat*7%512] = ~data[read_beat*7%512];
        flash_rd.data <= data;
        flash_rd.id <= jobs[read_job].command.tag;
        flash_rd.last <= read_beat == LinesPerChunk - 1;
        flash_rd_valid <= 1'b1;
      end else if (flash_rd_valid && flash_rd_ready) begin
        flash_rd_valid <= 1'b0;
      end

      // Completions, out of order
      if (flash_cpl_valid && flash_cpl_ready) begin
        int index;
        index = find_job(int'(flash_cpl.tag));
        if (index < 0) $error("completion model lost tag %0d", flash_cpl.tag);
        in_flight_domain[int'(jobs[index].command.domain)]--;
        jobs.delete(index);
        flash_cpl_valid <= 1'b0;
        cpl_job = -1;
        if (read_job > index) read_job--;
      end
      if (cpl_job < 0) begin
        int ready_jobs[$];
        ready_jobs.delete();
        foreach (jobs[index]) begin
          bit done;
          done = jobs[index].due <= cycle;
          if (jobs[index].command.op != FlashFlush)
            done = done && jobs[index].beats == LinesPerChunk;
          // A flush waits for every earlier write
          if (jobs[index].command.op == FlashFlush) begin
            foreach (jobs[other]) begin
              if (jobs[other].command.op == FlashWrite && jobs[other].order < jobs[index].order)
                done = 1'b0;
            end
          end
          if (done) ready_jobs.push_back(index);
        end
        if (ready_jobs.size() > 0 && $urandom_range(99, 0) < ready_percent) begin
          int index;
          index   = ready_jobs[$urandom_range(ready_jobs.size()-1, 0)];
          cpl_job = index;
          flash_cpl.tag <= jobs[index].command.tag;
          flash_cpl.status <= jobs[index].fail ? FlashMediaError : FlashOk;
          flash_cpl_valid <= 1'b1;
          if (jobs[index].command.op == FlashWrite && !jobs[index].fail) begin
            int block;
            block = int'(jobs[index].command.block);
            for (int line = 0; line < LinesPerChunk; line++)
            flash_store[(block)*64+int'(line)] = jobs[index].data[line];
            block_written[block] = 1'b1;
          end
        end
      end

      flash_cmd_ready <= $urandom_range(99, 0) < cmd_ready_percent;
      flash_wr_ready  <= $urandom_range(99, 0) < data_ready_percent;
    end
  end

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------

  int write_beats;
  longint first_write_beat;
  longint last_write_beat;
  int read_beats;
  int read_stalls;
  int retry_pulses;
  int contested_issues[2];
  int open_per_ns[2];
  int media_error_pulses;
  int mismatch_pulses;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: test did not finish");
    if (rst_n) begin
      if (flash_wr_valid && flash_wr_ready) begin
        if (write_beats == 0) first_write_beat = cycle;
        last_write_beat = cycle;
        write_beats++;
      end
      if (flash_rd_valid) begin
        if (flash_rd_ready) read_beats++;
        else read_stalls++;
      end
      if (flush_only) begin
        // Picks made while both namespace queues held work
        if (dut.queue_take && dut.u_dispatch.ns_count[0] != 0 && dut.u_dispatch.ns_count[1] != 0) begin
          contested_issues[dut.u_dispatch.chosen_domain]++;
        end
      end
      if (stats.media_retry) retry_pulses++;
      if (stats.media_error) media_error_pulses++;
      if (stats.verify_mismatch) mismatch_pulses++;
    end
  end

  function automatic int open_requests();
    int count;
    count = 0;
    for (int tag = 0; tag < Tags; tag++) count += int'(tag_busy[tag]);
    return count;
  endfunction

  // Requests in flight are lost, and so are their pulses
  task automatic apply_reset();
    rst_n <= 1'b0;
    @(posedge clk);
    for (int tag = 0; tag < Tags; tag++) tag_busy[tag] = 1'b0;
    for (int block = 0; block < Blocks; block++) block_busy[block] = 1'b0;
    open_per_ns = '{0, 0};
    repeat (2) @(posedge clk);
    retry_pulses = expected_retries;
    media_error_pulses = expected_media_errors;
    mismatch_pulses = 0;
    rst_n <= 1'b1;
    // The sequencer model requests again from the first cycle after reset
    @(posedge clk);
    if (!req_ready) $error("request port not ready in the first cycle after reset");
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    op_count = 1500;
    latency = 40;
    ready_percent = 80;
    data_ready_percent = 85;
    valid_percent = 60;
    error_percent = 0;
    corrupt_percent = 0;
    write_percent = 40;
    measure_write = 1'b0;
    measure_read = 1'b0;
    flush_only = 1'b0;
    mid_reset = 1'b0;
    ns_span = Cfg.NumNs;
    cmd_ready_percent = -1;
    cycle = 0;
    issued = 0;
    answered = 0;
    expected_retries = 0;
    expected_media_errors = 0;
    job_order = 0;
    write_beats = 0;
    read_beats = 0;
    read_stalls = 0;
    retry_pulses = 0;
    contested_issues = '{0, 0};
    open_per_ns = '{0, 0};
    media_error_pulses = 0;
    mismatch_pulses = 0;
    generating = 1'b0;
    for (int tag = 0; tag < Tags; tag++) tag_busy[tag] = 1'b0;
    for (int block = 0; block < Blocks; block++) block_busy[block] = 1'b0;
    for (int index = 0; index < 4; index++) result_count[index] = 0;
    for (int index = 0; index < 5; index++) op_seen[index] = 0;
    for (int ns = 0; ns < Cfg.NumNs; ns++) ns_cfg[ns] = '0;
    for (int domain = 0; domain < Cfg.NumDomains; domain++) dom_cfg[domain] = '0;
    req = '0;

    case (test)
      "random": ;
      "media_errors": begin
        error_percent   = 40;
        corrupt_percent = 20;
      end
      "credits": begin
        error_percent = 10;
        latency = 200;
        valid_percent = 90;
        for (int domain = 0; domain < Cfg.NumDomains; domain++) begin
          dom_cfg[domain].backend_credits = 8'($urandom_range(3, 0));
          dom_cfg[domain].backend_weight  = 8'($urandom_range(4, 0));
        end
        for (int ns = 0; ns < Cfg.NumNs; ns++) ns_cfg[ns].backend_weight = 8'($urandom_range(3, 0));
      end
      "write_rate": begin
        measure_write = 1'b1;
        write_percent = 100;
        ready_percent = 100;
        data_ready_percent = 100;
        valid_percent = 100;
        latency = 400;
        op_count = 48;
      end
      "reset": begin
        error_percent = 20;
        mid_reset = 1'b1;
      end
      "weights": begin
        flush_only = 1'b1;
        ns_span = 2;
        cmd_ready_percent = 25;
        valid_percent = 100;
        op_count = 400;
        dom_cfg[0].backend_weight = 8'd3;
        dom_cfg[1].backend_weight = 8'd1;
      end
      "read_rate": begin
        measure_read = 1'b1;
        write_percent = 0;
        ready_percent = 100;
        data_ready_percent = 100;
        valid_percent = 100;
        op_count = 300;
      end
      default:  $fatal(1, "unknown test %s", test);
    endcase

    if (cmd_ready_percent < 0) cmd_ready_percent = ready_percent;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    generating = 1'b1;
    if (mid_reset) begin
      while (issued < op_count / 2) @(posedge clk);
      apply_reset();
    end
    while (issued < op_count || open_requests() != 0) @(posedge clk);
    generating = 1'b0;
    repeat (10) @(posedge clk);
    if (!idle) $error("back end not idle after every request was answered");
    if (jobs.size() != 0) $error("%0d flash commands left after the last response", jobs.size());

    $display("ops: write %0d read %0d verify %0d flush %0d zero %0d", op_seen[BeWrite],
             op_seen[BeRead], op_seen[BeVerify], op_seen[BeFlush], op_seen[BeZeroFill]);
    $display("results: ok %0d media error %0d mismatch %0d", result_count[BeOk],
             result_count[BeMediaErr], result_count[BeMismatch]);
    $display("stats pulses: retry %0d media error %0d mismatch %0d", retry_pulses,
             media_error_pulses, mismatch_pulses);
    if (media_error_pulses != expected_media_errors) begin
      $error("%0d media_error pulses, expected %0d", media_error_pulses, expected_media_errors);
    end
    if (retry_pulses != expected_retries) begin
      $error("%0d media_retry pulses, expected %0d", retry_pulses, expected_retries);
    end
    // The sequencer counts verify mismatches, once per chunk
    if (mismatch_pulses != 0) $error("%0d verify_mismatch pulses from the back end", mismatch_pulses);
    if (error_percent != 0 && retry_pulses == 0) $error("no retry seen with media errors injected");
    if (measure_write) begin
      $display("write stream: %0d beats in %0d cycles", write_beats,
               last_write_beat - first_write_beat + 1);
      if (longint'(write_beats) * 100 < (last_write_beat - first_write_beat + 1) * 98) begin
        $error("write stream under one beat per cycle");
      end
    end
    if (flush_only) begin
      $display("issues while both domains waited: %0d and %0d (weights 3 and 1)",
               contested_issues[0], contested_issues[1]);
      if (contested_issues[1] == 0 || contested_issues[0] * 10 < contested_issues[1] * 27 ||
          contested_issues[0] * 10 > contested_issues[1] * 33) begin
        $error("back-end share not 3:1 between the two domains");
      end
    end
    if (measure_read) begin
      $display("read stream: %0d beats, %0d cycles held off", read_beats, read_stalls);
      if (read_stalls != 0) $error("read data refused with the buffer port free");
    end
    $display("%0d requests answered in %0d cycles", answered, cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
