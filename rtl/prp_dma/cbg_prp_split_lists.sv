// Range lists of deallocates for the splitter. A deallocate at the head of its
// namespace queue is launched in a cycle without a pick, and the command is
// read from the queue RAM. A PRP list is then checked from host memory, one
// command at a time, and an SGL list is first moved into a chunk buffer and
// checked there. Task creation then reads the ranges one by one, and the next
// range is fetched as soon as the current one is used up.
module cbg_prp_split_lists
  import cbg_pkg::*;
#(
    parameter cbg_cfg_t Cfg = CbgCfgFull,
    parameter type cmd_t = cbg_pkg::cmd_t,
    parameter type haxi_ar_t = cbg_pkg::haxi_ar_t,
    parameter type haxi_r_t = cbg_pkg::haxi_r_t,
    parameter type sgl_req_t = cbg_sgl_pkg::sgl_req_t,
    parameter type sgl_done_t = cbg_sgl_pkg::sgl_done_t,
    parameter type cb_rd_req_t = cbg_pkg::cb_rd_req_t,
    parameter type cb_rd_rsp_t = cbg_pkg::cb_rd_rsp_t,
    parameter type buf_ref_t = cbg_pkg::buf_ref_t,
    parameter logic [HostIdW-2:0] RangeReadId = '1,
    parameter logic [HostIdW-2:0] RangeCheckId = RangeReadId - 1'b1,
    localparam int unsigned NsWidth = $clog2(Cfg.NumNs)
) (
    input logic clk,
    input logic rst_n,
    // Only the namespace sizes are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input ns_cfg_t ns_cfg[Cfg.NumNs],
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [Cfg.NumNs-1:0] queued,
    input logic [Cfg.NumNs-1:0] head_list,
    input logic [Cfg.NumNs-1:0] head_move,
    output logic [Cfg.NumNs-1:0] list_ready,
    input logic pick,
    output logic check_launch,
    output logic [NsWidth-1:0] check_pick_ns,
    // Only the list fields of the commands are read
    /* verilator lint_off UNUSEDSIGNAL */
    input cmd_t queue_rd_data,
    input cmd_t active,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NsWidth-1:0] active_ns,
    input logic range_next,
    input logic range_last_task,
    input logic pop,
    input logic [31:0] lbas_done,
    output logic active_checked,
    output status_t active_status,
    output logic ranges_done,
    output logic active_range_valid,
    output logic active_range_error,
    output logic [63:0] active_range_slba,
    output logic [31:0] range_left,
    output logic consume,
    output logic range_ar_valid,
    input logic range_ar_ready,
    output haxi_ar_t range_ar,
    input logic range_r_valid,
    input haxi_r_t range_r,
    // Range-list moves over SGL, used only with Cfg.Sgl set
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [Cfg.NumNs-1:0] buf_ns_ok,
    input logic alloc_busy,
    input buf_id_t alloc_id,
    input logic list_req_ready,
    input logic list_done_valid,
    input sgl_done_t list_done,
    input logic list_cb_rd_ready,
    input logic list_cb_rsp_valid,
    input cb_rd_rsp_t list_cb_rsp,
    input logic buf_ref_ready,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic move_alloc_valid,
    output ns_t move_alloc_ns,
    output logic list_req_valid,
    output sgl_req_t list_req,
    output logic list_done_ready,
    output logic list_cb_rd_valid,
    output cb_rd_req_t list_cb_rd,
    output logic buf_ref_valid,
    output buf_ref_t buf_ref,
    output logic busy
);

  localparam int unsigned RangeIndexWidth = 9;

  typedef logic [RangeIndexWidth-1:0] range_index_t;

  logic         [Cfg.NumNs-1:0] list_checked;
  status_t                      list_status         [Cfg.NumNs];
  logic         [Cfg.NumNs-1:0] list_waiting;
  range_index_t                 list_index          [Cfg.NumNs];
  logic         [Cfg.NumNs-1:0] check_need;
  logic         [Cfg.NumNs-1:0] list_started;
  logic                         check_busy;
  logic                         check_reading;
  logic                         launch_move;
  logic                         active_move;
  logic         [  NsWidth-1:0] check_ns;
  logic                         check_pick_valid;
  // One-hot grant is not needed beside its index
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [Cfg.NumNs-1:0] check_pick_gnt;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         check_ready;
  logic                         check_done_valid;
  ns_t                          check_done_ns;
  status_t                      check_done_status;
  logic                         fetch_valid;
  logic                         fetch_ready;
  logic                         prp_fetch_ready;
  logic                         move_fetch_ready;
  range_index_t                 fetch_index;
  range_index_t                 list_end;
  logic         [Cfg.NumNs-1:0] range_valid;
  logic         [Cfg.NumNs-1:0] range_error;
  logic         [         63:0] range_slba          [Cfg.NumNs];
  logic         [         31:0] range_length        [Cfg.NumNs];
  logic                         ranges_busy;

  // Range-list moves
  logic                         move_start_ready;
  logic         [Cfg.NumNs-1:0] move_start_allowed;
  logic                         move_retry_valid;
  ns_t                          move_retry_ns;
  logic                         move_fail_valid;
  ns_t                          move_fail_ns;
  status_t                      move_fail_status;
  logic                         move_checked_valid;
  ns_t                          move_checked_ns;
  status_t                      move_checked_status;
  logic                         move_load_valid;
  ns_t                          move_load_ns;
  logic         [         63:0] move_load_slba;
  logic         [         31:0] move_load_length;
  logic                         move_busy;

  // Lists wait for the head of a queue. A PRP list waits for the checker, and
  // an SGL list for the move's start register and a buffer of its namespace.
  always_comb begin
    for (int ns = 0; ns < int'(Cfg.NumNs); ns++) begin
      check_need[ns] = queued[ns] && !list_started[ns] && ((head_list[ns] && !check_busy) ||
          (head_move[ns] && move_start_ready && move_start_allowed[ns] && buf_ns_ok[ns]));
      list_ready[ns] = !(head_list[ns] || head_move[ns]) ||
          (list_checked[ns] && (!list_waiting[ns] || range_valid[ns]));
    end
  end

  cbg_rr_arb #(
      .Requesters(Cfg.NumNs)
  ) u_check_pick (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (check_need),
      .hold     (1'b0),
      .accept   (check_launch),
      .gnt_valid(check_pick_valid),
      .gnt      (check_pick_gnt),
      .gnt_index(check_pick_ns)
  );

  assign check_launch = check_pick_valid && !check_reading && !pick;

  // Range of the active deallocate, and the fetch of its next one
  assign list_end = {1'b0, active.dsm_ranges} + 1'b1;
  assign ranges_done = list_index[active_ns] == list_end;
  assign active_checked = list_checked[active_ns];
  assign active_status = list_status[active_ns];
  assign active_range_valid = range_valid[active_ns];
  assign active_range_error = range_error[active_ns];
  assign active_range_slba = range_slba[active_ns];
  assign range_left = range_length[active_ns] - lbas_done;
  assign fetch_index = list_index[active_ns] + RangeIndexWidth'(consume);
  assign active_move = head_move[active_ns];
  assign fetch_ready = active_move ? move_fetch_ready : prp_fetch_ready;

  always_comb begin
    fetch_valid = 1'b0;
    consume = 1'b0;
    if (range_next && !ranges_done) begin
      if (range_valid[active_ns] && !range_error[active_ns] && range_left == '0) consume = 1'b1;
      else if (!range_valid[active_ns] && !list_waiting[active_ns]) fetch_valid = 1'b1;
    end
    if (range_last_task) consume = 1'b1;
    // Read the next range as soon as this one is used up
    if (consume && fetch_index != list_end) fetch_valid = 1'b1;
  end

  cbg_prp_ranges #(
      .Cfg      (Cfg),
      .haxi_ar_t(haxi_ar_t),
      .haxi_r_t (haxi_r_t),
      .CheckId  (RangeCheckId),
      .FetchId  (RangeReadId)
  ) u_ranges (
      .clk              (clk),
      .rst_n            (rst_n),
      .check_valid      (check_reading && !launch_move),
      .check_ready      (check_ready),
      .check_ns         (ns_t'(check_ns)),
      .check_prp1       (queue_rd_data.prp1),
      .check_prp2       (queue_rd_data.prp2),
      .check_last       (queue_rd_data.dsm_ranges),
      .check_size       (ns_cfg[check_ns].size_lbas),
      .check_done_valid (check_done_valid),
      .check_done_ns    (check_done_ns),
      .check_done_status(check_done_status),
      .fetch_valid      (fetch_valid && !active_move),
      .fetch_ready      (prp_fetch_ready),
      .fetch_ns         (ns_t'(active_ns)),
      .fetch_index      (8'(fetch_index)),
      .fetch_prp1       (active.prp1),
      .fetch_prp2       (active.prp2),
      .clear_valid      (consume || pop),
      .clear_ns         (ns_t'(active_ns)),
      .load_valid       (move_load_valid),
      .load_ns          (move_load_ns),
      .load_slba        (move_load_slba),
      .load_length      (move_load_length),
      .range_valid      (range_valid),
      .range_error      (range_error),
      .range_slba       (range_slba),
      .range_length     (range_length),
      .range_ar_valid   (range_ar_valid),
      .range_ar_ready   (range_ar_ready),
      .range_ar         (range_ar),
      .range_r_valid    (range_r_valid),
      .range_r          (range_r),
      .busy             (ranges_busy)
  );

  // Range-list moves over SGL
  if (Cfg.Sgl != 0) begin : g_move
    cbg_prp_dsm_move #(
        .Cfg        (Cfg),
        .cmd_t      (cmd_t),
        .sgl_req_t  (sgl_req_t),
        .sgl_done_t (sgl_done_t),
        .cb_rd_req_t(cb_rd_req_t),
        .cb_rd_rsp_t(cb_rd_rsp_t),
        .buf_ref_t  (buf_ref_t)
    ) u_move (
        .clk            (clk),
        .rst_n          (rst_n),
        .ns_cfg         (ns_cfg),
        .start_ready    (move_start_ready),
        .start_allowed  (move_start_allowed),
        .start_valid    (check_reading && launch_move),
        .start_ns       (ns_t'(check_ns)),
        .start_cmd      (queue_rd_data),
        .retry_valid    (move_retry_valid),
        .retry_ns       (move_retry_ns),
        .buf_ns_ok      (buf_ns_ok),
        .alloc_busy     (alloc_busy),
        .alloc_valid    (move_alloc_valid),
        .alloc_ns       (move_alloc_ns),
        .alloc_id       (alloc_id),
        .req_valid      (list_req_valid),
        .req_ready      (list_req_ready),
        .req            (list_req),
        .done_valid     (list_done_valid),
        .done_ready     (list_done_ready),
        .done           (list_done),
        .fail_valid     (move_fail_valid),
        .fail_ns        (move_fail_ns),
        .fail_status    (move_fail_status),
        .checked_valid  (move_checked_valid),
        .checked_ns     (move_checked_ns),
        .checked_status (move_checked_status),
        .fetch_valid    (fetch_valid && active_move),
        .fetch_ready    (move_fetch_ready),
        .fetch_ns       (ns_t'(active_ns)),
        .fetch_index    (8'(fetch_index)),
        .load_valid     (move_load_valid),
        .load_ns        (move_load_ns),
        .load_slba      (move_load_slba),
        .load_length    (move_load_length),
        .cb_rd_valid    (list_cb_rd_valid),
        .cb_rd_ready    (list_cb_rd_ready),
        .cb_rd          (list_cb_rd),
        .cb_rd_rsp_valid(list_cb_rsp_valid),
        .cb_rd_rsp      (list_cb_rsp),
        .release_valid  (pop && active_move),
        .release_ns     (ns_t'(active_ns)),
        .buf_ref_valid  (buf_ref_valid),
        .buf_ref_ready  (buf_ref_ready),
        .buf_ref        (buf_ref),
        .busy           (move_busy)
    );
  end else begin : g_no_move
    assign move_start_ready    = 1'b0;
    assign move_start_allowed  = '0;
    assign move_retry_valid    = 1'b0;
    assign move_retry_ns       = '0;
    assign move_alloc_valid    = 1'b0;
    assign move_alloc_ns       = '0;
    assign list_req_valid      = 1'b0;
    assign list_req            = '0;
    assign list_done_ready     = 1'b0;
    assign move_fail_valid     = 1'b0;
    assign move_fail_ns        = '0;
    assign move_fail_status    = StsSuccess;
    assign move_checked_valid  = 1'b0;
    assign move_checked_ns     = '0;
    assign move_checked_status = StsSuccess;
    assign move_fetch_ready    = 1'b0;
    assign move_load_valid     = 1'b0;
    assign move_load_ns        = '0;
    assign move_load_slba      = '0;
    assign move_load_length    = '0;
    assign list_cb_rd_valid    = 1'b0;
    assign list_cb_rd          = '0;
    assign buf_ref_valid       = 1'b0;
    assign buf_ref             = '0;
    assign move_busy           = 1'b0;
  end

  // List state per namespace
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_busy    <= 1'b0;
      check_reading <= 1'b0;
      launch_move   <= 1'b0;
      check_ns      <= '0;
      list_started  <= '0;
      list_checked  <= '0;
      list_waiting  <= '0;
      for (int ns = 0; ns < int'(Cfg.NumNs); ns++) begin
        list_status[ns] <= StsSuccess;
        list_index[ns]  <= '0;
      end
    end else begin
      check_reading <= check_launch;
      if (check_launch) begin
        list_started[check_pick_ns] <= 1'b1;
        launch_move                 <= head_move[check_pick_ns];
        check_ns                    <= check_pick_ns;
        if (!head_move[check_pick_ns]) check_busy <= 1'b1;
      end
      if (move_retry_valid) list_started[NsWidth'(move_retry_ns)] <= 1'b0;

      // Results of the PRP checker and of the moves, never for one namespace
      // in the same cycle
      if (check_done_valid) begin
        check_busy                  <= 1'b0;
        list_checked[check_done_ns] <= 1'b1;
        list_status[check_done_ns]  <= check_done_status;
      end
      if (move_fail_valid) begin
        list_checked[move_fail_ns] <= 1'b1;
        list_status[move_fail_ns]  <= move_fail_status;
      end
      if (move_checked_valid) begin
        list_checked[move_checked_ns] <= 1'b1;
        list_status[move_checked_ns]  <= move_checked_status;
      end

      if (fetch_valid) list_waiting[active_ns] <= 1'b1;
      else if (consume) list_waiting[active_ns] <= 1'b0;
      if (consume) list_index[active_ns] <= list_index[active_ns] + 1'b1;
      if (pop) begin
        list_started[active_ns] <= 1'b0;
        list_checked[active_ns] <= 1'b0;
        list_waiting[active_ns] <= 1'b0;
        list_index[active_ns]   <= '0;
      end
    end
  end

  assign busy = check_busy || ranges_busy || move_busy;

`ifndef SYNTHESIS
  // Range reads
  assert property (@(posedge clk) disable iff (!rst_n)
      range_r_valid |-> range_r.id[HostIdW-2:0] == RangeReadId
      || range_r.id[HostIdW-2:0] == RangeCheckId)
  else $error("range read data with a foreign ID");
  assert property (@(posedge clk) disable iff (!rst_n) !fetch_valid || fetch_ready)
  else $error("range fetch refused");
  assert property (@(posedge clk) disable iff (!rst_n) !check_reading || launch_move || check_ready)
  else $error("list check started while one runs");
  assert property (@(posedge clk) disable iff (!rst_n) (head_list & head_move) == '0)
  else $error("queue head flagged for both list paths");
  assert property (@(posedge clk) disable iff (!rst_n)
      move_retry_valid |-> list_started[NsWidth'(move_retry_ns)] && !list_checked[NsWidth'(move_retry_ns)])
  else $error("retry of a list that was not started or is already checked");
  assert property (@(posedge clk) disable iff (!rst_n)
      !((check_done_valid && move_fail_valid && check_done_ns == move_fail_ns) ||
        (check_done_valid && move_checked_valid && check_done_ns == move_checked_ns) ||
        (move_fail_valid && move_checked_valid && move_fail_ns == move_checked_ns)))
  else $error("two list results for one namespace in one cycle");
`endif

endmodule
