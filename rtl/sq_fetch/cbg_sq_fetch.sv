// Submission queue fetch. Tail doorbells and the SQ table feed a registered
// eligibility vector, and each grant becomes one AXI read of up to MaxBurst
// SQEs, limited by the tail, the queue end, a 4 KiB page and the room left in
// the SQ's CQ. Returned SQEs are checked and given a command slot one per
// cycle in arrival order, which keeps SQE order per queue because a queue has
// at most one burst in flight. An SQE that finds no slot is dropped with the
// rest of its burst and the fetch pointer rewinds to it. A burst with an error
// response on any beat is dropped whole.
module cbg_sq_fetch
  import cbg_pkg::*;
#(
    parameter cbg_cfg_t Cfg = CbgCfgFull,
    parameter type doorbell_t = cbg_pkg::doorbell_t,
    parameter type tbl_wr_t = cbg_pkg::tbl_wr_t,
    parameter type haxi_ar_t = cbg_pkg::haxi_ar_t,
    parameter type haxi_r_t = cbg_pkg::haxi_r_t,
    parameter type cmd_t = cbg_pkg::cmd_t,
    parameter type cmd_open_t = cbg_pkg::cmd_open_t,
    parameter type admin_sqe_t = cbg_pkg::admin_sqe_t,
    parameter type slot_free_t = cbg_pkg::slot_free_t,
    parameter type cq_consumed_t = cbg_pkg::cq_consumed_t,
    parameter type dispatch_t = cbg_pkg::dispatch_t
) (
    input logic clk,
    input logic rst_n,
    // Only the fetch and slot fields of the configuration are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input glb_cfg_t glb_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input ns_cfg_t ns_cfg[Cfg.NumNs],
    input logic sq_db_valid,
    input doorbell_t sq_db,
    input logic tbl_wr_valid,
    input tbl_wr_t tbl_wr,
    output logic host_ar_valid,
    input logic host_ar_ready,
    output haxi_ar_t host_ar,
    input logic host_r_valid,
    output logic host_r_ready,
    input haxi_r_t host_r,
    output logic cmd_valid,
    input logic cmd_ready,
    output cmd_t cmd,
    input logic [Cfg.NumNs-1:0] cmd_ns_ready,
    output logic cmd_open_valid,
    input logic cmd_open_ready,
    output cmd_open_t cmd_open,
    output logic admin_sqe_valid,
    input logic admin_sqe_ready,
    output admin_sqe_t admin_sqe,
    input logic slot_free_valid,
    input slot_free_t slot_free,
    input logic cq_consumed_valid,
    input cq_consumed_t cq_consumed,
    input logic [Cfg.NumNs-1:0] ns_eligible,
    output logic dispatch_valid,
    output dispatch_t dispatch,
    output qptr_t sq_head[Cfg.NumQueues],
    input qid_t sq_count_qid,
    output logic [SlotW:0] sq_count,
    output logic slots_idle,
    output event_t events
);

  localparam int unsigned NumQueues = Cfg.NumQueues;
  localparam int unsigned NumNs = Cfg.NumNs;
  localparam int unsigned NumSlots = Cfg.NumSlots;
  localparam int unsigned MaxBurst = Cfg.MaxBurst;
  localparam int unsigned BurstWidth = $clog2(MaxBurst + 1);
  localparam int unsigned FetchTags = 16;
  localparam int unsigned TagWidth = $clog2(FetchTags);
  localparam int unsigned BeatDepth = 32;
  localparam int unsigned BeatCreditWidth = $clog2(BeatDepth + 1);
  localparam int unsigned AdminDepth = 4;
  localparam int unsigned AdminCreditWidth = $clog2(AdminDepth + 1);
  localparam int unsigned ArDepth = 4;
  localparam int unsigned ArCountWidth = $clog2(ArDepth + 1);
  localparam int unsigned RoomWidth = QSizeW + 2;
  localparam int unsigned HeldWidth = SlotW + 1;
  localparam int unsigned CostWidth = 17;
  localparam int unsigned PageSqes = 64;
  localparam int unsigned PageIndexWidth = $clog2(PageSqes);
  localparam int unsigned CqEvents = 3;

  typedef logic [TagWidth-1:0] fetch_tag_t;
  typedef logic [BurstWidth-1:0] burst_t;
  typedef logic [CostWidth-1:0] cost_t;
  typedef logic [RoomWidth-1:0] room_t;
  typedef logic [HeldWidth-1:0] held_t;

  typedef struct packed {
    fetch_tag_t tag;
    logic       last;
    line_t      data;
  } beat_t;

  typedef struct packed {
    fetch_tag_t tag;
    qid_t       qid;
    qid_t       cqid;
    qptr_t      ptr;
    logic       last;
    logic       error;
    sqe_t       sqe;
  } parse_t;

  // ---------------------------------------------------------------------------
  // Arbitration and issue
  // ---------------------------------------------------------------------------

  logic       [       NumQueues-1:0] eligible_q;
  logic       [       NumQueues-1:0] arb_req;
  logic                              arb_enable;
  logic                              grant_valid;
  qid_t                              grant_qid;

  logic                              s2_valid;
  qid_t                              s2_qid;
  logic                              s3_valid;
  qid_t                              s3_qid;
  qptr_t                             s3_ptr;
  qptr_t                             s3_tail;
  qptr_t                             s3_size;
  qid_t                              s3_cqid;
  logic                              s3_enabled;
  sq_prio_e                          s3_prio;
  host_addr_t                        s3_base;

  room_t                             s3_avail;
  room_t                             s3_page_room;
  room_t                             s3_cq_room;
  room_t                             s3_cap;
  room_t                             s3_count;
  burst_t                            s3_n;
  logic                              s3_issue;
  logic                              s3_cancel;
  logic                              s3_cq_block;
  room_t                             s3_end;
  qptr_t                             s3_next_ptr;

  logic       [       FetchTags-1:0] tag_free;
  fetch_tag_t                        tag_new;
  logic                              tag_any;
  qid_t                              tag_qid        [FetchTags];
  qid_t                              tag_cqid       [FetchTags];
  qptr_t                             tag_start      [FetchTags];
  burst_t                            tag_size       [FetchTags];
  burst_t                            tag_beat       [FetchTags];
  burst_t                            tag_taken      [FetchTags];
  logic       [       FetchTags-1:0] tag_dropped;
  logic       [       FetchTags-1:0] tag_arrived;
  logic       [       FetchTags-1:0] tag_error;
  qptr_t                             tag_rewind     [FetchTags];

  logic       [ BeatCreditWidth-1:0] beat_credit;
  logic       [AdminCreditWidth-1:0] admin_credit;

  // Only the assertions read ar_in_ready, since the grant is throttled by the AR count
  /* verilator lint_off UNUSEDSIGNAL */
  logic                              ar_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [    ArCountWidth-1:0] ar_count;
  haxi_ar_t                          ar_in;

  // Queue table outputs
  logic                              db_bad;
  sq_prio_e                          sq_prio        [NumQueues];
  qptr_t                             read_ptr;
  qptr_t                             read_tail;
  qptr_t                             read_size;
  qid_t                              read_cqid;
  logic                              read_enabled;
  sq_prio_e                          read_prio;
  logic       [        CqEvents-1:0] cq_event_valid;
  qid_t                              cq_event_qid   [ CqEvents];
  held_t                             queue_count;

  // The previous grant is still eligible in the registered vector
  always_comb begin
    arb_req = eligible_q;
    if (s2_valid) arb_req[s2_qid] = 1'b0;
  end

  assign tag_any = tag_free != '0;
  assign arb_enable = (beat_credit != '0) && tag_any
      && (32'(ar_count) + 32'(s2_valid) + 32'(s3_valid) < ArDepth);

  cbg_sq_arb #(
      .NumQueues (NumQueues),
      .BurstWidth(BurstWidth)
  ) u_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .req          (arb_req),
      .prio         (sq_prio),
      .mode         (glb_cfg.arb_mode),
      .weight_high  (glb_cfg.wrr_high),
      .weight_medium(glb_cfg.wrr_medium),
      .weight_low   (glb_cfg.wrr_low),
      .enable       (arb_enable),
      .charge_valid (s3_issue),
      .charge_prio  (s3_prio),
      .charge_count (s3_n),
      .grant_valid  (grant_valid),
      .grant_qid    (grant_qid)
  );

  // Grant and queue read stages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid   <= 1'b0;
      s2_qid     <= '0;
      s3_valid   <= 1'b0;
      s3_qid     <= '0;
      s3_ptr     <= '0;
      s3_tail    <= '0;
      s3_size    <= '0;
      s3_cqid    <= '0;
      s3_enabled <= 1'b0;
      s3_prio    <= PrioUrgent;
    end else begin
      s2_valid <= grant_valid;
      if (grant_valid) s2_qid <= grant_qid;
      s3_valid <= s2_valid;
      if (s2_valid) begin
        s3_qid     <= s2_qid;
        s3_ptr     <= read_ptr;
        s3_tail    <= read_tail;
        s3_size    <= read_size;
        s3_cqid    <= read_cqid;
        s3_enabled <= read_enabled;
        s3_prio    <= read_prio;
      end
    end
  end

  // Burst length
  always_comb begin
    logic [PageIndexWidth-1:0] page_index;

    if (s3_tail >= s3_ptr) s3_avail = room_t'(s3_tail) - room_t'(s3_ptr);
    else s3_avail = room_t'(s3_size) - room_t'(s3_ptr) + 1'b1;

    page_index = s3_base[6+:PageIndexWidth] + s3_ptr[PageIndexWidth-1:0];
    s3_page_room = room_t'(PageSqes) - room_t'(page_index);

    s3_cap = (32'(glb_cfg.arb_burst_log2) >= $clog2(MaxBurst)) ? room_t'(MaxBurst) :
        room_t'(1) << glb_cfg.arb_burst_log2;

    s3_count = s3_cap;
    if (s3_avail < s3_count) s3_count = s3_avail;
    if (s3_page_room < s3_count) s3_count = s3_page_room;
    if (s3_cq_room < s3_count) s3_count = s3_cq_room;
    if (room_t'(beat_credit) < s3_count) s3_count = room_t'(beat_credit);
    if (s3_qid == '0 && room_t'(admin_credit) < s3_count) s3_count = room_t'(admin_credit);
    s3_n = burst_t'(s3_count);
  end

  assign s3_issue = s3_valid && s3_enabled && s3_count != '0 && tag_any;
  assign s3_cancel = s3_valid && !s3_issue;
  assign s3_end = room_t'(s3_ptr) + room_t'(s3_n);
  assign s3_next_ptr = (s3_end > room_t'(s3_size)) ? '0 : qptr_t'(s3_end);

  // Fetch tags
  always_comb begin
    tag_new = '0;
    for (int t = FetchTags - 1; t >= 0; t--) begin
      if (tag_free[t]) tag_new = fetch_tag_t'(t);
    end
  end

  always_comb begin
    ar_in.id   = haxi_id_t'(tag_new);
    ar_in.addr = s3_base + host_addr_t'({s3_ptr, 6'b0});
    ar_in.len  = 8'(s3_n) - 8'd1;
  end

  cbg_fifo #(
      .payload_t(haxi_ar_t),
      .Depth    (ArDepth)
  ) u_ar (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s3_issue),
      .in_ready (ar_in_ready),
      .in_data  (ar_in),
      .out_valid(host_ar_valid),
      .out_ready(host_ar_ready),
      .out_data (host_ar),
      .count    (ar_count)
  );

  // ---------------------------------------------------------------------------
  // Read data and the parse pipeline
  // ---------------------------------------------------------------------------

  // The FIFO count is not needed, since credits throttle it
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [$clog2(BeatDepth+1)-1:0] beat_count;
  /* verilator lint_on UNUSEDSIGNAL */

  beat_t                                beat_in;
  logic                                 beat_error;
  beat_t                                beat_out;
  logic                                 beat_out_valid;
  logic                                 beat_pop;
  logic                                 stall;

  parse_t                               p1;
  logic                                 p1_valid;
  parse_t                               p2;
  logic                                 p2_valid;
  status_t                              p2_status;
  logic                                 p2_anon;
  ns_t                                  p2_ns;
  task_kind_e                           p2_kind;
  cost_t                                p2_cost;
  logic                                 p2_sgl;
  parse_t                               p3;
  logic                                 p3_valid;
  status_t                              p3_status;
  logic                                 p3_anon;
  ns_t                                  p3_ns;
  task_kind_e                           p3_kind;
  cost_t                                p3_cost;
  logic                                 p3_sgl;

  status_t                              check_status;
  logic                                 check_anon;
  ns_t                                  check_ns;
  task_kind_e                           check_kind;
  cost_t                                check_cost;
  logic                                 check_sgl;

  logic                                 p3_admin;
  logic                                 p3_dropped_before;
  logic                                 p3_try;
  logic                                 p3_take;
  logic                                 p3_fail;
  logic                                 p3_drop_now;
  logic                                 p3_end;
  logic                                 p3_first_error;
  burst_t                               p3_taken_total;
  burst_t                               p3_returned;
  logic                                 p3_rewind;
  qptr_t                                p3_rewind_ptr;

  logic                                 alloc_ok;
  slot_t                                alloc_slot;
  logic                                 release_valid;
  logic                                 release_shared;
  logic                                 release_floor;
  logic                                 release_admin;
  ns_t                                  release_ns;
  qid_t                                 release_sqid;

  logic                                 open_in_ready;
  logic                                 admin_in_ready;
  logic                                 admin_done;

  assign beat_in.tag  = fetch_tag_t'(host_r.id);
  assign beat_error   = host_r.resp != 2'b00;
  assign beat_in.last = host_r.last;
  assign beat_in.data = host_r.data;

  // Every beat has a credit, so the read channel is never held
  cbg_fifo #(
      .payload_t(beat_t),
      .Depth    (BeatDepth)
  ) u_beats (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (host_r_valid),
      .in_ready (host_r_ready),
      .in_data  (beat_in),
      .out_valid(beat_out_valid),
      .out_ready(beat_pop),
      .out_data (beat_out),
      .count    (beat_count)
  );

  // A burst is parsed only once its last beat is in, so that an error on any
  // beat drops every SQE of the burst before one of them takes a slot
  assign beat_pop = beat_out_valid && !stall && tag_arrived[beat_out.tag];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid <= 1'b0;
      p2_valid <= 1'b0;
      p3_valid <= 1'b0;
    end else if (!stall) begin
      p1_valid <= beat_pop;
      p2_valid <= p1_valid;
      p3_valid <= p2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!stall) begin
      p1.tag    <= beat_out.tag;
      p1.qid    <= tag_qid[beat_out.tag];
      p1.cqid   <= tag_cqid[beat_out.tag];
      p1.ptr    <= tag_start[beat_out.tag] + qptr_t'(tag_beat[beat_out.tag]);
      p1.last   <= beat_out.last;
      p1.error  <= tag_error[beat_out.tag];
      p1.sqe    <= sqe_t'(beat_out.data);

      p2        <= p1;
      p2_status <= check_status;
      p2_anon   <= check_anon;
      p2_ns     <= check_ns;
      p2_kind   <= check_kind;
      p2_cost   <= check_cost;
      p2_sgl    <= check_sgl;

      p3        <= p2;
      p3_status <= p2_status;
      p3_anon   <= p2_anon;
      p3_ns     <= p2_ns;
      p3_kind   <= p2_kind;
      p3_cost   <= p2_cost;
      p3_sgl    <= p2_sgl;
    end
  end

  cbg_sq_check #(
      .NumNs    (NumNs),
      .CostWidth(CostWidth),
      .Sgl      (Cfg.Sgl)
  ) u_check (
      .sqe      (p1.sqe),
      .admin    (p1.qid == '0),
      .ns_cfg   (ns_cfg),
      .mdts_log2(glb_cfg.mdts_log2),
      .status   (check_status),
      .slot_anon(check_anon),
      .ns       (check_ns),
      .kind     (check_kind),
      .cost     (check_cost),
      .sgl      (check_sgl)
  );

  // Slot stage
  assign p3_admin = p3.qid == '0;
  assign p3_dropped_before = tag_dropped[p3.tag];
  assign stall = p3_valid && !p3_dropped_before && !p3.error
      && (!open_in_ready || (p3_admin && !admin_in_ready));
  assign p3_try = p3_valid && !stall && !p3_dropped_before && !p3.error;
  assign p3_take = p3_try && alloc_ok;
  assign p3_fail = p3_try && !alloc_ok;
  assign p3_first_error = p3_valid && !stall && !p3_dropped_before && p3.error;
  assign p3_drop_now = p3_fail || p3_first_error;
  assign p3_end = p3_valid && !stall && p3.last;
  assign p3_taken_total = tag_taken[p3.tag] + burst_t'(p3_take);
  assign p3_returned = tag_size[p3.tag] - p3_taken_total;
  assign p3_rewind = p3_dropped_before || p3_drop_now;
  assign p3_rewind_ptr = p3_drop_now ? p3.ptr : tag_rewind[p3.tag];

  logic [SlotW-1:0] slot_floor[NumNs];
  logic [SlotW-1:0] slot_cap  [NumNs];

  always_comb begin
    for (int n = 0; n < int'(NumNs); n++) begin
      slot_floor[n] = ns_cfg[n].slot_floor;
      slot_cap[n]   = ns_cfg[n].slot_cap;
    end
  end

  cbg_sq_slots #(
      .NumNs      (NumNs),
      .NumSlots   (NumSlots),
      .slot_free_t(slot_free_t)
  ) u_slots (
      .clk            (clk),
      .rst_n          (rst_n),
      .admin_reserve  (glb_cfg.admin_reserve),
      .shared_slots   (glb_cfg.shared_slots),
      .slot_floor     (slot_floor),
      .slot_cap       (slot_cap),
      .alloc_valid    (p3_try),
      .alloc_admin    (p3_admin),
      .alloc_ns_known (!p3_anon),
      .alloc_ns       (p3_ns),
      .alloc_ok       (alloc_ok),
      .alloc_slot     (alloc_slot),
      .slot_free_valid(slot_free_valid),
      .slot_free      (slot_free),
      .release_valid  (release_valid),
      .release_shared (release_shared),
      .release_floor  (release_floor),
      .release_admin  (release_admin),
      .release_ns     (release_ns),
      .release_sqid   (release_sqid)
  );

  // Hand-off to completion, firmware and dispatch
  cbg_sq_handoff #(
      .NumNs      (NumNs),
      .NumSlots   (NumSlots),
      .AdminDepth (AdminDepth),
      .CostWidth  (CostWidth),
      .cmd_t      (cmd_t),
      .cmd_open_t (cmd_open_t),
      .admin_sqe_t(admin_sqe_t),
      .dispatch_t (dispatch_t)
  ) u_handoff (
      .clk            (clk),
      .rst_n          (rst_n),
      .ns_cfg         (ns_cfg),
      .take_valid     (p3_take),
      .take_slot      (alloc_slot),
      .take_qid       (p3.qid),
      .take_cqid      (p3.cqid),
      .take_status    (p3_status),
      .take_ns        (p3_ns),
      .take_kind      (p3_kind),
      .take_cost      (p3_cost),
      .take_sgl       (p3_sgl),
      .take_sqe       (p3.sqe),
      .open_ready     (open_in_ready),
      .admin_ready    (admin_in_ready),
      .admin_done     (admin_done),
      .cmd_open_valid (cmd_open_valid),
      .cmd_open_ready (cmd_open_ready),
      .cmd_open       (cmd_open),
      .admin_sqe_valid(admin_sqe_valid),
      .admin_sqe_ready(admin_sqe_ready),
      .admin_sqe      (admin_sqe),
      .ns_eligible    (ns_eligible),
      .cmd_ns_ready   (cmd_ns_ready),
      .cmd_valid      (cmd_valid),
      .cmd_ready      (cmd_ready),
      .cmd            (cmd),
      .dispatch_valid (dispatch_valid),
      .dispatch       (dispatch)
  );

  // ---------------------------------------------------------------------------
  // Fetch tags, credits and the queue table
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_free    <= '1;
      tag_dropped <= '0;
      tag_arrived <= '0;
      tag_error   <= '0;
      for (int t = 0; t < int'(FetchTags); t++) begin
        tag_qid[t]    <= '0;
        tag_cqid[t]   <= '0;
        tag_start[t]  <= '0;
        tag_size[t]   <= '0;
        tag_beat[t]   <= '0;
        tag_taken[t]  <= '0;
        tag_rewind[t] <= '0;
      end
    end else begin
      if (beat_pop) tag_beat[beat_out.tag] <= tag_beat[beat_out.tag] + 1'b1;

      if (host_r_valid && host_r_ready) begin
        if (beat_in.last) tag_arrived[beat_in.tag] <= 1'b1;
        if (beat_error) tag_error[beat_in.tag] <= 1'b1;
      end

      if (p3_valid && !stall) begin
        tag_taken[p3.tag] <= p3_taken_total;
        if (p3_drop_now) begin
          tag_dropped[p3.tag] <= 1'b1;
          tag_rewind[p3.tag]  <= p3.ptr;
        end
        if (p3.last) tag_free[p3.tag] <= 1'b1;
      end

      if (s3_issue) begin
        tag_free[tag_new]    <= 1'b0;
        tag_dropped[tag_new] <= 1'b0;
        tag_arrived[tag_new] <= 1'b0;
        tag_error[tag_new]   <= 1'b0;
        tag_qid[tag_new]     <= s3_qid;
        tag_cqid[tag_new]    <= s3_cqid;
        tag_start[tag_new]   <= s3_ptr;
        tag_size[tag_new]    <= s3_n;
        tag_beat[tag_new]    <= '0;
        tag_taken[tag_new]   <= '0;
      end
    end
  end

  // Credits for the beat FIFO and the admin FIFO
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_credit  <= BeatCreditWidth'(BeatDepth);
      admin_credit <= AdminCreditWidth'(AdminDepth);
    end else begin
      beat_credit <= beat_credit - BeatCreditWidth'(s3_issue ? s3_n : '0)
          + BeatCreditWidth'(beat_pop);
      admin_credit <= admin_credit - AdminCreditWidth'((s3_issue && s3_qid == '0) ? s3_n : '0)
          + AdminCreditWidth'((p3_end && p3_admin) ? p3_returned : '0)
          + AdminCreditWidth'(admin_done);
    end
  end

  // CQ room
  logic return_hit;
  logic s3_cq_event;

  assign return_hit = p3_end && p3_returned != '0;

  cbg_sq_cq_room #(
      .NumQueues    (NumQueues),
      .RoomWidth    (RoomWidth),
      .tbl_wr_t     (tbl_wr_t),
      .cq_consumed_t(cq_consumed_t)
  ) u_cq_room (
      .clk              (clk),
      .rst_n            (rst_n),
      .tbl_wr_valid     (tbl_wr_valid),
      .tbl_wr           (tbl_wr),
      .query_cqid       (s3_cqid),
      .room             (s3_cq_room),
      .issue_valid      (s3_issue),
      .issue_cqid       (s3_cqid),
      .issue_count      (room_t'(s3_n)),
      .return_valid     (return_hit),
      .return_cqid      (p3.cqid),
      .return_count     (room_t'(p3_returned)),
      .cq_consumed_valid(cq_consumed_valid),
      .cq_consumed      (cq_consumed),
      .event_valid      (cq_event_valid),
      .event_cqid       (cq_event_qid)
  );

  // A room event in the same cycle wins over parking the queue
  always_comb begin
    s3_cq_event = 1'b0;
    for (int e = 0; e < int'(CqEvents); e++) begin
      if (cq_event_valid[e] && cq_event_qid[e] == s3_cqid) s3_cq_event = 1'b1;
    end
  end

  assign s3_cq_block = s3_cancel && s3_enabled && s3_avail != '0 && s3_cq_room == '0
      && !s3_cq_event;

  // Queue table
  cbg_sq_table #(
      .NumQueues (NumQueues),
      .tbl_wr_t  (tbl_wr_t),
      .doorbell_t(doorbell_t)
  ) u_table (
      .clk           (clk),
      .rst_n         (rst_n),
      .fetch_enable  (glb_cfg.enable && !glb_cfg.stop_fetch),
      .admin_room    (admin_credit != '0),
      .tbl_wr_valid  (tbl_wr_valid),
      .tbl_wr        (tbl_wr),
      .sq_db_valid   (sq_db_valid),
      .sq_db         (sq_db),
      .db_bad        (db_bad),
      .eligible      (eligible_q),
      .prio          (sq_prio),
      .grant_valid   (grant_valid),
      .grant_qid     (grant_qid),
      .read_valid    (s2_valid),
      .read_qid      (s2_qid),
      .read_ptr      (read_ptr),
      .read_tail     (read_tail),
      .read_size     (read_size),
      .read_cqid     (read_cqid),
      .read_enabled  (read_enabled),
      .read_prio     (read_prio),
      .read_base     (s3_base),
      .issue_valid   (s3_issue),
      .cancel_valid  (s3_cancel),
      .cq_block      (s3_cq_block),
      .issue_qid     (s3_qid),
      .issue_next_ptr(s3_next_ptr),
      .parse_qid     (p3.qid),
      .end_valid     (p3_end),
      .rewind        (p3_rewind),
      .rewind_ptr    (p3_rewind_ptr),
      .take_valid    (p3_take),
      .take_ptr      (p3.ptr),
      .fail_valid    (p3_fail),
      .fail_ns_known (!p3_anon),
      .fail_ns       (p3_ns),
      .release_valid (release_valid),
      .release_shared(release_shared),
      .release_floor (release_floor),
      .release_admin (release_admin),
      .release_ns    (release_ns),
      .release_sqid  (release_sqid),
      .cq_event_valid(cq_event_valid),
      .cq_event_qid  (cq_event_qid),
      .count_qid     (sq_count_qid),
      .count         (queue_count),
      .sq_head       (sq_head)
  );

  // ---------------------------------------------------------------------------
  // Counts and events
  // ---------------------------------------------------------------------------

  held_t io_held;
  held_t io_held_next;

  assign io_held_next = io_held + held_t'(p3_take && !p3_admin)
      - held_t'(release_valid && release_sqid != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      io_held    <= '0;
      slots_idle <= 1'b1;
      sq_count   <= '0;
      events     <= '0;
    end else begin
      io_held                <= io_held_next;
      slots_idle             <= io_held_next == '0;
      sq_count               <= queue_count;
      events                 <= '0;
      events.fetch_error     <= p3_first_error;
      events.bad_sq_doorbell <= db_bad;
    end
  end

`ifndef SYNTHESIS
  // Read channel never held
  assert property (@(posedge clk) disable iff (!rst_n) !host_r_valid || host_r_ready)
  else $error("SQE beat arrived without a credit");
  assert property (@(posedge clk) disable iff (!rst_n) !host_r_valid || !tag_free[beat_in.tag])
  else $error("SQE beat for an idle fetch tag");
  assert property (@(posedge clk) disable iff (!rst_n) !s3_issue || ar_in_ready)
  else $error("AR queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n)
      !beat_pop || (beat_out.last == (tag_beat[beat_out.tag] + 1'b1 == tag_size[beat_out.tag])))
  else $error("burst length differs from the request");

  // A burst with an error gives no slot, and is parsed only once complete
  assert property (@(posedge clk) disable iff (!rst_n) !(p3_take && tag_error[p3.tag]))
  else $error("SQE of a burst with an error took a slot");
  assert property (@(posedge clk) disable iff (!rst_n) !beat_pop || tag_arrived[beat_out.tag])
  else $error("SQE parsed before its burst was complete");

  // Bursts stay inside the ring and the page
  assert property (@(posedge clk) disable iff (!rst_n)
      !s3_issue || room_t'(s3_ptr) + room_t'(s3_n) <= room_t'(s3_size) + 1'b1)
  else $error("burst wraps the queue");
  assert property (@(posedge clk) disable iff (!rst_n) !s3_issue || 32'(s3_n) <= MaxBurst)
  else $error("burst longer than MaxBurst");

  // Handshakes hold
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_open_valid && !cmd_open_ready |=> cmd_open_valid && $stable(
      cmd_open
  ))
  else $error("cmd_open changed before it was taken");
  assert property (@(posedge clk) disable iff (!rst_n)
      admin_sqe_valid && !admin_sqe_ready |=> admin_sqe_valid && $stable(
      admin_sqe
  ))
  else $error("admin_sqe changed before it was taken");
  assert property (@(posedge clk) disable iff (!rst_n)
      host_ar_valid && !host_ar_ready |=> host_ar_valid && $stable(
      host_ar
  ))
  else $error("AR changed before it was taken");

  // SGL only on commands with data, and only where SGLs are built
  assert property (@(posedge clk) disable iff (!rst_n)
      !(cmd_valid && cmd.sgl) || (Cfg.Sgl != 0 && cmd.kind inside {KindRead, KindWrite, KindDealloc}))
  else $error("SGL flag on a command that cannot carry it");
`endif

endmodule
