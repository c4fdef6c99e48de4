// LZ4 compression farm. Requests queue in the SHA farm's dispatcher, which
// picks by deficit round robin over domains and then namespaces, and each job
// goes to a free engine. The engines share one chunk-buffer read port and
// one write port. A fixed-time answer waits in its engine's hold slot until
// its due cycle, so the engine can take the next job meanwhile.
module cbg_lz4
  import cbg_lz4_pkg::*;
#(
    parameter cbg_pkg::cbg_cfg_t Cfg = cbg_pkg::CbgCfgFull,
    parameter type lz4_req_t = cbg_pkg::lz4_req_t,
    parameter type lz4_rsp_t = cbg_pkg::lz4_rsp_t,
    parameter type cb_rd_req_t = cbg_pkg::cb_rd_req_t,
    parameter type cb_rd_rsp_t = cbg_pkg::cb_rd_rsp_t,
    parameter type cb_wr_req_t = cbg_pkg::cb_wr_req_t
) (
    input logic clk,
    input logic rst_n,

    input  logic     req_valid,
    output logic     req_ready,
    input  lz4_req_t req,

    output logic     rsp_valid,
    input  logic     rsp_ready,
    output lz4_rsp_t rsp,

    output logic       cb_rd_valid,
    input  logic       cb_rd_ready,
    output cb_rd_req_t cb_rd,
    input  logic       cb_rd_rsp_valid,
    input  cb_rd_rsp_t cb_rd_rsp,

    output logic       cb_wr_valid,
    input  logic       cb_wr_ready,
    output cb_wr_req_t cb_wr,

    input cbg_pkg::ns_cfg_t ns_cfg[Cfg.NumNs],
    input cbg_pkg::dom_cfg_t dom_cfg[Cfg.NumDomains],

    output logic idle
);

  localparam int unsigned NumEngines = Cfg.NumLz4;
  localparam int unsigned EngineIndexW = (NumEngines > 1) ? $clog2(NumEngines) : 1;
  localparam int unsigned OrderDepth = 32;
  localparam int unsigned OrderCountW = $clog2(OrderDepth + 1);
  localparam int unsigned TagWidth = $bits(req.tag);
  localparam int unsigned BufWidth = $bits(req.buf_id);

  typedef logic [EngineIndexW-1:0] engine_index_t;

  // The dispatcher's queue entry: the request without its fixed-time flag,
  // which the tag table holds
  typedef struct packed {
    logic [TagWidth-1:0]          tag;
    logic [BufWidth-1:0]          buf_id;
    logic [$bits(req.ns)-1:0]     ns;
    logic [$bits(req.domain)-1:0] domain;
  } job_t;

  job_t                                     queue_req;

  time_t                                    now_q;
  logic               [(1 << TagWidth)-1:0] tag_fixed_q;

  // Dispatch
  logic                                     job_valid;
  logic                                     job_ready;
  job_t                                     job;
  logic                                     dispatch_pending;
  logic                                     job_gnt_valid;
  logic               [     NumEngines-1:0] job_gnt;
  engine_index_t                            job_gnt_index;
  logic                                     job_fixed;

  // Engines
  logic               [     NumEngines-1:0] engine_want;
  logic               [     NumEngines-1:0] engine_load;
  logic               [     NumEngines-1:0] engine_rd_req;
  logic               [     NumEngines-1:0] engine_rd_grant;
  logic               [     NumEngines-1:0] engine_fill;
  logic               [     NumEngines-1:0] engine_wr_req;
  logic               [     NumEngines-1:0] engine_wr_grant;
  logic               [       BufWidth-1:0] engine_wr_buf       [NumEngines];
  cbg_pkg::line_idx_t                       engine_wr_line      [NumEngines];
  cbg_pkg::line_t                           engine_wr_data      [NumEngines];
  logic               [     NumEngines-1:0] engine_result_valid;
  logic               [     NumEngines-1:0] engine_result_take;
  logic               [       TagWidth-1:0] engine_result_tag   [NumEngines];
  logic               [     NumEngines-1:0] engine_result_raw;
  cbg_pkg::lz4_len_t                        engine_result_len   [NumEngines];
  logic               [     NumEngines-1:0] engine_result_fixed;
  time_t                                    engine_result_due   [NumEngines];
  logic               [     NumEngines-1:0] engine_busy;

  // Chunk-buffer reads
  cb_rd_req_t                               engine_rd           [NumEngines];
  cb_rd_rsp_t                               fill_rsp;
  logic                                     read_credit;
  logic               [    OrderCountW-1:0] order_count;

  // Chunk-buffer writes
  logic                                     write_gnt_valid;
  logic               [     NumEngines-1:0] write_gnt;
  engine_index_t                            write_gnt_index;
  logic                                     write_slot_free;
  logic               [     NumEngines-1:0] write_fixed;
  logic               [     NumEngines-1:0] write_req;
  logic                                     cb_wr_valid_q;
  cb_wr_req_t                               cb_wr_q;
  engine_index_t                            write_engine_q;
  logic               [     NumEngines-1:0] result_blocked;
  cb_wr_req_t                               write_sel;

  // Answers
  logic               [     NumEngines-1:0] hold_valid_q;
  logic               [       TagWidth-1:0] hold_tag_q          [NumEngines];
  logic               [     NumEngines-1:0] hold_raw_q;
  cbg_pkg::lz4_len_t                        hold_len_q          [NumEngines];
  time_t                                    hold_due_q          [NumEngines];
  logic               [     NumEngines-1:0] hold_enter;
  logic               [     NumEngines-1:0] hold_due;
  logic                                     due_gnt_valid;
  logic               [     NumEngines-1:0] due_gnt;
  engine_index_t                            due_gnt_index;
  logic               [     NumEngines-1:0] plain_valid;
  logic                                     plain_gnt_valid;
  logic               [     NumEngines-1:0] plain_gnt;
  engine_index_t                            plain_gnt_index;
  logic                                     rsp_free;
  logic                                     rsp_valid_q;
  lz4_rsp_t                                 rsp_q;
  logic               [       TagWidth-1:0] answer_tag;
  logic                                     answer_raw;
  cbg_pkg::lz4_len_t                        answer_len;

  // Cycle count for due times
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) now_q <= '0;
    else now_q <= now_q + 1'b1;
  end

  // Fixed-time flags by tag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tag_fixed_q <= '0;
    else if (req_valid && req_ready) tag_fixed_q[req.tag] <= req.fixed_time;
  end

  assign job_fixed = tag_fixed_q[job.tag];

  assign queue_req = '{tag: req.tag, buf_id: req.buf_id, ns: req.ns, domain: req.domain};

  cbg_sha_dispatch #(
      .Cfg      (Cfg),
      .sha_req_t(job_t)
  ) u_dispatch (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(req_valid),
      .req_ready(req_ready),
      .req      (queue_req),
      .job_valid(job_valid),
      .job_ready(job_ready),
      .job      (job),
      .ns_cfg   (ns_cfg),
      .dom_cfg  (dom_cfg),
      .pending  (dispatch_pending)
  );

  cbg_rr_arb #(
      .Requesters(NumEngines)
  ) u_job_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (engine_want),
      .hold     (1'b0),
      .accept   (job_valid),
      .gnt_valid(job_gnt_valid),
      .gnt      (job_gnt),
      .gnt_index(job_gnt_index)
  );

  assign job_ready   = job_gnt_valid;
  assign engine_load = job_valid ? job_gnt : '0;

  // Engines
  for (genvar i = 0; i < int'(NumEngines); i++) begin : g_engine
    cbg_lz4_engine #(
        .TagWidth(TagWidth),
        .BufWidth(BufWidth)
    ) u_engine (
        .clk            (clk),
        .rst_n          (rst_n),
        .now            (now_q),
        .job_want       (engine_want[i]),
        .job_load       (engine_load[i]),
        .job_tag        (job.tag),
        .job_buf        (job.buf_id),
        .job_fixed      (job_fixed),
        .rd_req         (engine_rd_req[i]),
        .rd_grant       (engine_rd_grant[i]),
        .rd_buf         (engine_rd[i].buf_id),
        .rd_line        (engine_rd[i].line),
        .fill_valid     (engine_fill[i]),
        .fill_data      (fill_rsp.data),
        .wr_req         (engine_wr_req[i]),
        .wr_grant       (engine_wr_grant[i]),
        .wr_buf         (engine_wr_buf[i]),
        .wr_line        (engine_wr_line[i]),
        .wr_data        (engine_wr_data[i]),
        .result_valid   (engine_result_valid[i]),
        .result_take    (engine_result_take[i]),
        .result_tag     (engine_result_tag[i]),
        .result_raw     (engine_result_raw[i]),
        .result_length  (engine_result_len[i]),
        .result_fixed   (engine_result_fixed[i]),
        .result_deadline(engine_result_due[i]),
        .busy           (engine_busy[i])
    );
  end

  // Line reads. The order FIFO must hold every read in flight, so a grant
  // needs room for the one in the request register as well.
  assign read_credit = order_count < OrderCountW'(OrderDepth - 1);

  cbg_engine_line_read #(
      .cb_rd_req_t(cb_rd_req_t),
      .cb_rd_rsp_t(cb_rd_rsp_t),
      .NumEngines (NumEngines),
      .OrderDepth (OrderDepth)
  ) u_line_read (
      .clk            (clk),
      .rst_n          (rst_n),
      .engine_rd_req  (engine_rd_req),
      .engine_rd_gate ({NumEngines{read_credit}}),
      .engine_rd      (engine_rd),
      .engine_rd_grant(engine_rd_grant),
      .engine_fill    (engine_fill),
      .fill_rsp       (fill_rsp),
      .cb_rd_valid    (cb_rd_valid),
      .cb_rd_ready    (cb_rd_ready),
      .cb_rd          (cb_rd),
      .cb_rd_rsp_valid(cb_rd_rsp_valid),
      .cb_rd_rsp      (cb_rd_rsp),
      .order_count    (order_count)
  );

  // Line writes. Fixed-time engines go first, so their write-back waits
  // only on each other.
  assign write_slot_free = !cb_wr_valid_q || cb_wr_ready;
  assign write_fixed = engine_wr_req & engine_result_fixed;
  assign write_req = (write_fixed != '0) ? write_fixed : engine_wr_req;

  cbg_rr_arb #(
      .Requesters(NumEngines)
  ) u_write_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (write_req),
      .hold     (1'b0),
      .accept   (write_slot_free),
      .gnt_valid(write_gnt_valid),
      .gnt      (write_gnt),
      .gnt_index(write_gnt_index)
  );

  assign engine_wr_grant = write_slot_free ? write_gnt : '0;

  always_comb begin
    write_sel = '0;
    for (int i = 0; i < int'(NumEngines); i++) begin
      if (write_gnt[i]) begin
        write_sel.buf_id = write_sel.buf_id | engine_wr_buf[i];
        write_sel.line   = write_sel.line | engine_wr_line[i];
        write_sel.data   = write_sel.data | engine_wr_data[i];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cb_wr_valid_q <= 1'b0;
    else if (write_slot_free) cb_wr_valid_q <= write_gnt_valid;
  end

  always_ff @(posedge clk) begin
    if (write_slot_free && write_gnt_valid) begin
      cb_wr_q        <= write_sel;
      write_engine_q <= write_gnt_index;
    end
  end

  assign cb_wr_valid = cb_wr_valid_q;
  assign cb_wr = cb_wr_q;

  // An answer waits until its engine's last line has left the write port
  always_comb begin
    result_blocked = '0;
    if (cb_wr_valid_q) result_blocked[write_engine_q] = 1'b1;
  end

  // Hold slots. An answer is due one cycle before its due time, so that it
  // is on the port in that cycle.
  for (genvar i = 0; i < int'(NumEngines); i++) begin : g_hold
    time_t wait_left;
    assign wait_left = hold_due_q[i] - now_q - time_t'(1);
    assign hold_enter[i] = engine_result_valid[i] && engine_result_fixed[i] && !hold_valid_q[i]
        && !result_blocked[i];
    assign hold_due[i] = hold_valid_q[i] && (wait_left[TimeW-1] || wait_left == '0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= '0;
    end else begin
      for (int i = 0; i < int'(NumEngines); i++) begin
        if (hold_enter[i]) hold_valid_q[i] <= 1'b1;
        else if (due_gnt[i] && rsp_free) hold_valid_q[i] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < int'(NumEngines); i++) begin
      if (hold_enter[i]) begin
        hold_tag_q[i] <= engine_result_tag[i];
        hold_raw_q[i] <= engine_result_raw[i];
        hold_len_q[i] <= engine_result_len[i];
        hold_due_q[i] <= engine_result_due[i];
      end
    end
  end

  // Answer selection: a due answer first, then plain ones
  assign rsp_free = !rsp_valid_q || rsp_ready;
  assign plain_valid = engine_result_valid & ~engine_result_fixed & ~result_blocked;

  cbg_rr_arb #(
      .Requesters(NumEngines)
  ) u_due_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (hold_due),
      .hold     (1'b0),
      .accept   (rsp_free),
      .gnt_valid(due_gnt_valid),
      .gnt      (due_gnt),
      .gnt_index(due_gnt_index)
  );

  cbg_rr_arb #(
      .Requesters(NumEngines)
  ) u_plain_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (plain_valid),
      .hold     (1'b0),
      .accept   (rsp_free && !due_gnt_valid),
      .gnt_valid(plain_gnt_valid),
      .gnt      (plain_gnt),
      .gnt_index(plain_gnt_index)
  );

  assign engine_result_take = hold_enter | ((rsp_free && !due_gnt_valid) ? plain_gnt : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rsp_valid_q <= 1'b0;
    else if (rsp_free) rsp_valid_q <= due_gnt_valid || plain_gnt_valid;
  end

  // One-hot selects, since the engine count need not be a power of two
  always_comb begin
    answer_tag = '0;
    answer_raw = 1'b0;
    answer_len = '0;
    for (int i = 0; i < int'(NumEngines); i++) begin
      if (due_gnt_valid ? due_gnt[i] : plain_gnt[i]) begin
        answer_tag = answer_tag | (due_gnt_valid ? hold_tag_q[i] : engine_result_tag[i]);
        answer_raw = answer_raw | (due_gnt_valid ? hold_raw_q[i] : engine_result_raw[i]);
        answer_len = answer_len | (due_gnt_valid ? hold_len_q[i] : engine_result_len[i]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_free && (due_gnt_valid || plain_gnt_valid)) begin
      rsp_q        <= '0;
      rsp_q.tag    <= answer_tag;
      rsp_q.raw    <= answer_raw;
      rsp_q.length <= answer_len;
    end
  end

  assign rsp_valid = rsp_valid_q;
  assign rsp = rsp_q;

  assign idle = !dispatch_pending && (engine_busy == '0) && (hold_valid_q == '0) && !rsp_valid_q
      && !cb_wr_valid_q;

  logic unused_index;
  assign unused_index = ^{due_gnt_index, plain_gnt_index, write_gnt_index};

`ifndef SYNTHESIS
  // Output handshakes hold under back-pressure
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid && !rsp_ready |=> rsp_valid && $stable(
      rsp
  ))
  else $error("response changed before it was taken");
  assert property (@(posedge clk) disable iff (!rst_n)
      cb_wr_valid && !cb_wr_ready |=> cb_wr_valid && $stable(
      cb_wr
  ))
  else $error("line write changed before it was taken");

  // Writes stay inside the 3,584 bytes of a result
  assert property (@(posedge clk) disable iff (!rst_n) cb_wr_valid |-> 32'(cb_wr.line) < MaxLines)
  else $error("line write past line 55");

  // Jobs and answers
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(engine_load))
  else $error("job loaded into two engines");
  assert property (@(posedge clk) disable iff (!rst_n) job_gnt_valid |-> engine_want[job_gnt_index])
  else $error("job granted to an engine that has one");
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid |-> 32'(job.ns) < Cfg.NumNs && 32'(job.domain) < Cfg.NumDomains)
  else $error("job namespace or domain out of range");
  logic [NumEngines-1:0] hold_exact;
  for (genvar i = 0; i < int'(NumEngines); i++) begin : g_exact
    assign hold_exact[i] = hold_valid_q[i] && (hold_due_q[i] == now_q + time_t'(1));
  end
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(hold_exact))
  else $error("two fixed-time answers due in one cycle");

  // An answer reaches its hold slot in time while every write-back line of
  // its task takes at most WriteWait cycles at the write port, its grant
  // included. We count a line's wait at its engine and in the write
  // register, and stop checking a task once one of its lines waited longer.
  localparam int unsigned LineWaitW = $clog2(WriteWait + 1);

  logic [LineWaitW-1:0] port_wait_q;
  logic                 port_over;

  assign port_over = cb_wr_valid_q && !cb_wr_ready && 32'(port_wait_q) >= WriteWait - 1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) port_wait_q <= '0;
    else if (!cb_wr_valid_q || cb_wr_ready) port_wait_q <= '0;
    else if (!port_over) port_wait_q <= port_wait_q + 1'b1;
  end

  for (genvar i = 0; i < int'(NumEngines); i++) begin : g_hold_check
    logic  [LineWaitW-1:0] line_wait_q;
    logic                  line_over;
    logic                  wait_over_q;
    time_t                 enter_left;

    assign line_over = engine_wr_req[i] && !engine_wr_grant[i] && 32'(line_wait_q) >= WriteWait - 1;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        line_wait_q <= '0;
        wait_over_q <= 1'b0;
      end else begin
        if (!engine_wr_req[i] || engine_wr_grant[i]) line_wait_q <= '0;
        else if (!line_over) line_wait_q <= line_wait_q + 1'b1;
        if (engine_load[i]) wait_over_q <= 1'b0;
        else if (line_over || (port_over && 32'(write_engine_q) == i)) wait_over_q <= 1'b1;
      end
    end

    assign enter_left = engine_result_due[i] - now_q;
    assert property (@(posedge clk) disable iff (!rst_n) hold_enter[i] && !wait_over_q |->
        !enter_left[TimeW-1] && enter_left >= time_t'(2))
    else $error("fixed-time answer reached its hold slot too late");
  end

  // Every accepted tag comes back exactly once
  logic [(1 << TagWidth)-1:0] tag_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_busy_q <= '0;
    end else begin
      if (req_valid && req_ready) tag_busy_q[req.tag] <= 1'b1;
      if (rsp_valid && rsp_ready) tag_busy_q[rsp.tag] <= 1'b0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) req_valid && req_ready |-> !tag_busy_q[req.tag])
  else $error("tag accepted while still in the farm");
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> tag_busy_q[rsp.tag])
  else $error("response for a tag not in the farm");
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> tag_busy_q == '0)
  else $error("idle with a tag in the farm");
`endif

endmodule
