// Command completion. Task results of constant-time commands may first be
// held, then every command slot has a record that counts its task results
// until the command is finished. Its CQE waits on its own CQ's list, is
// written to host memory and frees the slot once the write response is back.
// Interrupts follow the write responses, coalesced per MSI-X vector.
module cbg_cq_post
  import cbg_pkg::*;
#(
    parameter cbg_cfg_t Cfg = CbgCfgFull,
    parameter type doorbell_t = cbg_pkg::doorbell_t,
    parameter type tbl_wr_t = cbg_pkg::tbl_wr_t,
    parameter type cmd_open_t = cbg_pkg::cmd_open_t,
    parameter type cmd_split_t = cbg_pkg::cmd_split_t,
    parameter type task_done_t = cbg_pkg::task_done_t,
    parameter type admin_cpl_t = cbg_pkg::admin_cpl_t,
    parameter type slot_free_t = cbg_pkg::slot_free_t,
    parameter type cq_consumed_t = cbg_pkg::cq_consumed_t,
    parameter type haxi_aw_t = cbg_pkg::haxi_aw_t,
    parameter type haxi_w_t = cbg_pkg::haxi_w_t,
    parameter type haxi_b_t = cbg_pkg::haxi_b_t
) (
    input logic clk,
    input logic rst_n,
    input dom_cfg_t dom_cfg[Cfg.NumDomains],
    input logic ct_seed_valid,
    input dom_t ct_seed_domain,
    input ct_class_e ct_seed_class,
    input logic cq_db_valid,
    input doorbell_t cq_db,
    input logic tbl_wr_valid,
    input tbl_wr_t tbl_wr,
    input logic cmd_open_valid,
    output logic cmd_open_ready,
    input cmd_open_t cmd_open,
    input logic cmd_split_valid,
    output logic cmd_split_ready,
    input cmd_split_t cmd_split,
    input logic task_done_valid,
    output logic task_done_ready,
    input task_done_t task_done,
    input logic admin_cpl_valid,
    output logic admin_cpl_ready,
    input admin_cpl_t admin_cpl,
    input qptr_t sq_head[Cfg.NumQueues],
    output logic slot_free_valid,
    output slot_free_t slot_free,
    output logic cq_consumed_valid,
    output cq_consumed_t cq_consumed,
    output logic host_aw_valid,
    input logic host_aw_ready,
    output haxi_aw_t host_aw,
    output logic host_w_valid,
    input logic host_w_ready,
    output haxi_w_t host_w,
    input logic host_b_valid,
    output logic host_b_ready,
    input haxi_b_t host_b,
    output logic msix_valid,
    input logic msix_ready,
    output logic [VectorW-1:0] msix_vector,
    output logic cq_idle,
    output event_t events,
    output stat_t stats,
    output logic [HeldW-1:0] held_cycles,
    output logic ct_early_valid,
    output dom_t ct_early_domain
);

  typedef struct packed {
    slot_t       slot;
    qid_t        sqid;
    qid_t        cqid;
    logic [15:0] cid;
    logic [31:0] dw0;
    status_t     status;
    logic        discard;
  } completion_t;

  localparam int unsigned WritesOutstanding = 8;

  logic                            completion_valid;
  completion_t                     completion;
  logic                            written_valid;
  qid_t                            written_cqid;
  logic                            rewritten_valid;
  qid_t                            rewritten_cqid;
  logic                            result_valid;
  logic                            result_ready;
  task_done_t                      result;
  logic                            held_valid;
  logic                            hold_busy;
  logic        [Cfg.NumQueues-1:0] irq_enabled;
  logic        [      VectorW-1:0] vector           [Cfg.NumQueues];
  logic        [              7:0] coalesce_count   [Cfg.NumQueues];
  logic        [              7:0] coalesce_time    [Cfg.NumQueues];
  logic                            bad_doorbell;
  logic                            cqe_error;
  logic                            cmd_done;
  logic                            cmd_error;
  logic                            msix_sent;
  logic                            queue_busy;
  logic        [          SlotW:0] open_count;

  cbg_cq_post_hold #(
      .Cfg(Cfg),
      .task_done_t(task_done_t)
  ) u_hold (
      .clk(clk),
      .rst_n(rst_n),
      .dom_cfg(dom_cfg),
      .ct_seed_valid(ct_seed_valid),
      .ct_seed_domain(ct_seed_domain),
      .ct_seed_class(ct_seed_class),
      .in_valid(task_done_valid),
      .in_ready(task_done_ready),
      .in_data(task_done),
      .out_valid(result_valid),
      .out_ready(result_ready),
      .out_data(result),
      .held_valid(held_valid),
      .held_cycles(held_cycles),
      .early_valid(ct_early_valid),
      .early_domain(ct_early_domain),
      .busy(hold_busy)
  );

  cbg_cq_post_record #(
      .Cfg(Cfg),
      .cmd_open_t(cmd_open_t),
      .cmd_split_t(cmd_split_t),
      .task_done_t(task_done_t),
      .admin_cpl_t(admin_cpl_t),
      .completion_t(completion_t)
  ) u_record (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_open_valid(cmd_open_valid),
      .cmd_open_ready(cmd_open_ready),
      .cmd_open(cmd_open),
      .cmd_split_valid(cmd_split_valid),
      .cmd_split_ready(cmd_split_ready),
      .cmd_split(cmd_split),
      .task_done_valid(result_valid),
      .task_done_ready(result_ready),
      .task_done(result),
      .admin_cpl_valid(admin_cpl_valid),
      .admin_cpl_ready(admin_cpl_ready),
      .admin_cpl(admin_cpl),
      .completion_valid(completion_valid),
      .completion(completion)
  );

  cbg_cq_post_queue #(
      .Cfg(Cfg),
      .doorbell_t(doorbell_t),
      .tbl_wr_t(tbl_wr_t),
      .slot_free_t(slot_free_t),
      .cq_consumed_t(cq_consumed_t),
      .haxi_aw_t(haxi_aw_t),
      .haxi_w_t(haxi_w_t),
      .haxi_b_t(haxi_b_t),
      .completion_t(completion_t),
      .WritesOutstanding(WritesOutstanding)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .cq_db_valid(cq_db_valid),
      .cq_db(cq_db),
      .tbl_wr_valid(tbl_wr_valid),
      .tbl_wr(tbl_wr),
      .completion_valid(completion_valid),
      .completion(completion),
      .sq_head(sq_head),
      .slot_free_valid(slot_free_valid),
      .slot_free(slot_free),
      .cq_consumed_valid(cq_consumed_valid),
      .cq_consumed(cq_consumed),
      .host_aw_valid(host_aw_valid),
      .host_aw_ready(host_aw_ready),
      .host_aw(host_aw),
      .host_w_valid(host_w_valid),
      .host_w_ready(host_w_ready),
      .host_w(host_w),
      .host_b_valid(host_b_valid),
      .host_b_ready(host_b_ready),
      .host_b(host_b),
      .written_valid(written_valid),
      .written_cqid(written_cqid),
      .rewritten_valid(rewritten_valid),
      .rewritten_cqid(rewritten_cqid),
      .irq_enabled(irq_enabled),
      .vector(vector),
      .coalesce_count(coalesce_count),
      .coalesce_time(coalesce_time),
      .bad_doorbell(bad_doorbell),
      .cqe_error(cqe_error),
      .cmd_done(cmd_done),
      .cmd_error(cmd_error),
      .busy(queue_busy)
  );

  cbg_cq_post_irq #(
      .Cfg(Cfg)
  ) u_irq (
      .clk(clk),
      .rst_n(rst_n),
      .written_valid(written_valid),
      .written_cqid(written_cqid),
      .rewritten_valid(rewritten_valid),
      .rewritten_cqid(rewritten_cqid),
      .irq_enabled(irq_enabled),
      .vector(vector),
      .coalesce_count(coalesce_count),
      .coalesce_time(coalesce_time),
      .msix_valid(msix_valid),
      .msix_ready(msix_ready),
      .msix_vector(msix_vector),
      .msix_sent(msix_sent)
  );

  // Open I/O slots, from cmd_open to slot_free. Admin commands are left out,
  // because firmware may hold one (an Asynchronous Event Request) through a
  // controller disable that waits for idle.
  logic io_open;
  logic io_free;

  assign io_open = cmd_open_valid && cmd_open_ready && !cmd_open.admin;
  assign io_free = slot_free_valid && slot_free.sqid != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_count <= '0;
    end else begin
      open_count <= open_count + (SlotW + 1)'(io_open) - (SlotW + 1)'(io_free);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cq_idle <= 1'b1;
    else
      cq_idle <= open_count == '0 && !queue_busy && !hold_busy &&
          !(cmd_open_valid && !cmd_open.admin);
  end

  always_comb begin
    events = '0;
    events.bad_cq_doorbell = bad_doorbell;
    events.cqe_error = cqe_error;
    stats = '0;
    stats.cmd_done = cmd_done;
    stats.cmd_error = cmd_error;
    stats.msix_sent = msix_sent;
    stats.chunk_held = held_valid;
  end

`ifndef SYNTHESIS
  // Slot accounting
  assert property (@(posedge clk) disable iff (!rst_n) io_free |-> open_count != '0)
  else $error("I/O slot freed that was never opened");
  assert property (@(posedge clk) disable iff (!rst_n) 32'(open_count) <= Cfg.NumSlots)
  else $error("more open slots than slots");
`endif

endmodule
