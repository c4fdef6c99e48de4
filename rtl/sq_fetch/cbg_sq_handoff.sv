// Hand-off of every SQE that took a slot. Its cmd_open leaves in fetch order
// through a small FIFO. An admin SQE is then released to firmware, and a
// checked I/O command, already stored in the dispatcher's slot RAM, is linked
// into its namespace list, so nothing is dispatched ahead of its cmd_open.
module cbg_sq_handoff
  import cbg_pkg::*;
#(
    parameter int unsigned NumNs = 32,
    parameter int unsigned NumSlots = 1024,
    parameter int unsigned AdminDepth = 8,
    parameter int unsigned CostWidth = 17,
    parameter type cmd_t = cbg_pkg::cmd_t,
    parameter type cmd_open_t = cbg_pkg::cmd_open_t,
    parameter type admin_sqe_t = cbg_pkg::admin_sqe_t,
    parameter type dispatch_t = cbg_pkg::dispatch_t
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  ns_cfg_t                    ns_cfg         [NumNs],
    input  logic                       take_valid,
    input  slot_t                      take_slot,
    input  qid_t                       take_qid,
    input  qid_t                       take_cqid,
    input  status_t                    take_status,
    input  ns_t                        take_ns,
    input  task_kind_e                 take_kind,
    input  logic       [CostWidth-1:0] take_cost,
    input  logic                       take_sgl,
    input  sqe_t                       take_sqe,
    output logic                       open_ready,
    output logic                       admin_ready,
    output logic                       admin_done,
    output logic                       cmd_open_valid,
    input  logic                       cmd_open_ready,
    output cmd_open_t                  cmd_open,
    output logic                       admin_sqe_valid,
    input  logic                       admin_sqe_ready,
    output admin_sqe_t                 admin_sqe,
    input  logic       [    NumNs-1:0] ns_eligible,
    input  logic       [    NumNs-1:0] cmd_ns_ready,
    output logic                       cmd_valid,
    input  logic                       cmd_ready,
    output cmd_t                       cmd,
    output logic                       dispatch_valid,
    output dispatch_t                  dispatch
);

  localparam int unsigned OpenDepth = 4;
  localparam int unsigned ReleasedWidth = $clog2(AdminDepth + 1);

  typedef struct packed {
    cmd_open_t            open;
    logic                 dispatch;
    ns_t                  ns;
    logic [CostWidth-1:0] cost;
  } open_entry_t;

  logic                                   take_admin;
  open_entry_t                            open_in;
  open_entry_t                            open_out;
  logic                                   open_out_valid;
  logic                                   open_done;
  admin_sqe_t                             admin_in;
  logic                                   admin_out_valid;
  admin_sqe_t                             admin_out;
  logic        [       ReleasedWidth-1:0] admin_released;
  cmd_t                                   store_cmd;

  // Both counts are not needed, since credits and ready throttle the FIFOs
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [ $clog2(OpenDepth+1)-1:0] open_count;
  logic        [$clog2(AdminDepth+1)-1:0] admin_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign take_admin = take_qid == '0;

  // Opened commands, in fetch order
  always_comb begin
    open_in.open.slot      = take_slot;
    open_in.open.sqid      = take_qid;
    open_in.open.cqid      = take_cqid;
    open_in.open.cid       = take_sqe.cid;
    open_in.open.admin     = take_admin;
    open_in.open.immediate = !take_admin && take_status != StsSuccess;
    open_in.open.status    = take_status;
    open_in.dispatch       = !take_admin && take_status == StsSuccess;
    open_in.ns             = take_ns;
    open_in.cost           = take_cost;
  end

  cbg_fifo #(
      .payload_t(open_entry_t),
      .Depth    (OpenDepth)
  ) u_open (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (take_valid),
      .in_ready (open_ready),
      .in_data  (open_in),
      .out_valid(open_out_valid),
      .out_ready(cmd_open_ready),
      .out_data (open_out),
      .count    (open_count)
  );

  assign cmd_open_valid = open_out_valid;
  assign cmd_open = open_out.open;
  assign open_done = open_out_valid && cmd_open_ready;

  // Admin SQEs, released once their cmd_open is taken
  assign admin_in.slot = take_slot;
  assign admin_in.sqe = take_sqe;

  cbg_fifo #(
      .payload_t(admin_sqe_t),
      .Depth    (AdminDepth)
  ) u_admin (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (take_valid && take_admin),
      .in_ready (admin_ready),
      .in_data  (admin_in),
      .out_valid(admin_out_valid),
      .out_ready(admin_sqe_ready && admin_released != '0),
      .out_data (admin_out),
      .count    (admin_count)
  );

  assign admin_sqe_valid = admin_out_valid && admin_released != '0;
  assign admin_sqe = admin_out;
  assign admin_done = admin_sqe_valid && admin_sqe_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admin_released <= '0;
    end else begin
      admin_released <= admin_released + ReleasedWidth'(open_done && open_out.open.admin)
          - ReleasedWidth'(admin_done);
    end
  end

  // Command fields. Fields that a kind does not use are sent as zero.
  always_comb begin
    logic has_lbas;
    logic is_dsm;
    has_lbas = take_kind == KindWrite || take_kind == KindRead || take_kind == KindZeroes;
    is_dsm = take_kind == KindDealloc;
    store_cmd = '0;
    store_cmd.slot = take_slot;
    store_cmd.sqid = take_qid;
    store_cmd.cid = take_sqe.cid;
    store_cmd.kind = take_kind;
    store_cmd.ns = take_ns;
    store_cmd.fua = has_lbas && take_sqe.cdw12[30];
    store_cmd.deallocate = is_dsm && take_sqe.cdw11[2];
    store_cmd.slba = has_lbas ? {take_sqe.cdw11, take_sqe.cdw10} : '0;
    store_cmd.nlb = has_lbas ? take_sqe.cdw12[15:0] : '0;
    store_cmd.dsm_ranges = is_dsm ? take_sqe.cdw10[7:0] : '0;
    store_cmd.sgl = take_sgl;
    store_cmd.prp1 = take_sqe.prp1;
    store_cmd.prp2 = take_sqe.prp2;
  end

  cbg_sq_dispatch #(
      .NumNs     (NumNs),
      .NumSlots  (NumSlots),
      .CostWidth (CostWidth),
      .cmd_t     (cmd_t),
      .dispatch_t(dispatch_t)
  ) u_dispatch (
      .clk           (clk),
      .rst_n         (rst_n),
      .ns_cfg        (ns_cfg),
      .store_valid   (take_valid && open_in.dispatch),
      .store_cmd     (store_cmd),
      .append_valid  (open_done && open_out.dispatch),
      .append_ns     (open_out.ns),
      .append_slot   (open_out.open.slot),
      .append_cost   (open_out.cost),
      .ns_eligible   (ns_eligible),
      .cmd_ns_ready  (cmd_ns_ready),
      .cmd_valid     (cmd_valid),
      .cmd_ready     (cmd_ready),
      .cmd           (cmd),
      .dispatch_valid(dispatch_valid),
      .dispatch      (dispatch)
  );

`ifndef SYNTHESIS
  // Admin SQEs wait only for their own cmd_open
  assert property (@(posedge clk) disable iff (!rst_n) !take_valid || open_ready)
  else $error("cmd_open FIFO overflow");
  assert property (@(posedge clk) disable iff (!rst_n) !(take_valid && take_admin) || admin_ready)
  else $error("admin FIFO overflow");
  assert property (@(posedge clk) disable iff (!rst_n) 32'(admin_released) <= 32'(admin_count))
  else $error("admin SQE released ahead of its FIFO entry");
`endif

endmodule
