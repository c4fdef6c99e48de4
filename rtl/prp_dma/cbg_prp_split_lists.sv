// Range lists of deallocates for the splitter. A deallocate at the head of its
// namespace queue has its whole list checked first, one command at a time,
// with the command read from the queue RAM in a cycle without a pick. Task
// creation then reads its ranges one by one, and the next range is fetched as
// soon as the current one is used up.
module cbg_prp_split_lists
  import cbg_pkg::*;
#(
    parameter cbg_cfg_t Cfg = CbgCfgFull,
    parameter type cmd_t = cbg_pkg::cmd_t,
    parameter type haxi_ar_t = cbg_pkg::haxi_ar_t,
    parameter type haxi_r_t = cbg_pkg::haxi_r_t,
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
    output logic busy
);

  localparam int unsigned RangeIndexWidth = 9;

  typedef logic [RangeIndexWidth-1:0] range_index_t;

  logic         [Cfg.NumNs-1:0] list_checked;
  status_t                      list_status       [Cfg.NumNs];
  logic         [Cfg.NumNs-1:0] list_waiting;
  range_index_t                 list_index        [Cfg.NumNs];
  logic         [Cfg.NumNs-1:0] check_need;
  logic                         check_busy;
  logic                         check_reading;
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
  range_index_t                 fetch_index;
  range_index_t                 list_end;
  logic         [Cfg.NumNs-1:0] range_valid;
  logic         [Cfg.NumNs-1:0] range_error;
  logic         [         63:0] range_slba        [Cfg.NumNs];
  logic         [         31:0] range_length      [Cfg.NumNs];
  logic                         ranges_busy;

  // Checks wait for the head of a queue
  always_comb begin
    for (int ns = 0; ns < int'(Cfg.NumNs); ns++) begin
      check_need[ns] = queued[ns] && head_list[ns] && !list_checked[ns];
      list_ready[ns] = !head_list[ns] || (list_checked[ns] && (!list_waiting[ns] || range_valid[ns]));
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

  assign check_launch = check_pick_valid && !check_busy && !pick;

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
      .check_valid      (check_reading),
      .check_ready      (check_ready),
      .check_ns         (ns_t'(check_ns)),
      .check_prp1       (queue_rd_data.prp1),
      .check_prp2       (queue_rd_data.prp2),
      .check_last       (queue_rd_data.dsm_ranges),
      .check_size       (ns_cfg[check_ns].size_lbas),
      .check_done_valid (check_done_valid),
      .check_done_ns    (check_done_ns),
      .check_done_status(check_done_status),
      .fetch_valid      (fetch_valid),
      .fetch_ready      (fetch_ready),
      .fetch_ns         (ns_t'(active_ns)),
      .fetch_index      (8'(fetch_index)),
      .fetch_prp1       (active.prp1),
      .fetch_prp2       (active.prp2),
      .clear_valid      (consume || pop),
      .clear_ns         (ns_t'(active_ns)),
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

  // List state per namespace
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_busy    <= 1'b0;
      check_reading <= 1'b0;
      check_ns      <= '0;
      list_checked  <= '0;
      list_waiting  <= '0;
      for (int ns = 0; ns < int'(Cfg.NumNs); ns++) begin
        list_status[ns] <= StsSuccess;
        list_index[ns]  <= '0;
      end
    end else begin
      check_reading <= check_launch;
      if (check_launch) begin
        check_busy <= 1'b1;
        check_ns   <= check_pick_ns;
      end
      if (check_done_valid) begin
        check_busy                  <= 1'b0;
        list_checked[check_done_ns] <= 1'b1;
        list_status[check_done_ns]  <= check_done_status;
      end
      if (fetch_valid) list_waiting[active_ns] <= 1'b1;
      else if (consume) list_waiting[active_ns] <= 1'b0;
      if (consume) list_index[active_ns] <= list_index[active_ns] + 1'b1;
      if (pop) begin
        list_checked[active_ns] <= 1'b0;
        list_waiting[active_ns] <= 1'b0;
        list_index[active_ns]   <= '0;
      end
    end
  end

  assign busy = check_busy || ranges_busy;

`ifndef SYNTHESIS
  // Range reads
  assert property (@(posedge clk) disable iff (!rst_n)
      range_r_valid |-> range_r.id[HostIdW-2:0] == RangeReadId
      || range_r.id[HostIdW-2:0] == RangeCheckId)
  else $error("range read data with a foreign ID");
  assert property (@(posedge clk) disable iff (!rst_n) !fetch_valid || fetch_ready)
  else $error("range fetch refused");
  assert property (@(posedge clk) disable iff (!rst_n) !check_reading || check_ready)
  else $error("list check started while one runs");
`endif

endmodule
