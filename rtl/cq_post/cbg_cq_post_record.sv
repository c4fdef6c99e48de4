// Per-slot command records. Opens, splits, task results and admin answers
// are taken one per cycle through a read-modify-write of the record RAM, and
// an update that meets the previous one on the same slot takes that record
// from a forwarding register. A command that has its split and all of its
// tasks, or its admin answer, leaves as a registered completion.
module cbg_cq_post_record
  import cbg_pkg::*;
#(
    parameter cbg_cfg_t Cfg = CbgCfgFull,
    parameter type cmd_open_t = cbg_pkg::cmd_open_t,
    parameter type cmd_split_t = cbg_pkg::cmd_split_t,
    parameter type task_done_t = cbg_pkg::task_done_t,
    parameter type admin_cpl_t = cbg_pkg::admin_cpl_t,
    parameter type completion_t = logic
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        cmd_open_valid,
    output logic        cmd_open_ready,
    input  cmd_open_t   cmd_open,
    input  logic        cmd_split_valid,
    output logic        cmd_split_ready,
    input  cmd_split_t  cmd_split,
    input  logic        task_done_valid,
    output logic        task_done_ready,
    input  task_done_t  task_done,
    input  logic        admin_cpl_valid,
    output logic        admin_cpl_ready,
    input  admin_cpl_t  admin_cpl,
    output logic        completion_valid,
    output completion_t completion
);

  // MDTS caps a command far below 2^20 chunks
  localparam int unsigned TaskCountW = 20;
  localparam int unsigned SlotIndexW = $clog2(Cfg.NumSlots);

  typedef logic [TaskCountW-1:0] task_count_t;

  typedef enum logic [1:0] {
    OpOpen  = 2'd0,
    OpSplit = 2'd1,
    OpDone  = 2'd2,
    OpAdmin = 2'd3
  } op_kind_e;

  typedef struct packed {
    op_kind_e    kind;
    slot_t       slot;
    qid_t        sqid;
    qid_t        cqid;
    logic [15:0] cid;
    logic        admin;
    logic        immediate;
    logic        discard;
    task_count_t count;
    status_t     status;
    logic [31:0] dw0;
  } op_t;

  typedef struct packed {
    qid_t        sqid;
    qid_t        cqid;
    logic [15:0] cid;
    logic        admin;
    logic        split;
    task_count_t expected;
    task_count_t done;
    status_t     status;
  } record_t;

  localparam int unsigned RecordW = $bits(record_t);

  // Input skids
  logic       open_valid;
  logic       open_take;
  cmd_open_t  open_head;
  logic       split_valid;
  logic       split_take;
  cmd_split_t split_head;
  logic       done_valid;
  logic       done_take;
  task_done_t done_head;
  logic       admin_valid;
  logic       admin_take;
  admin_cpl_t admin_head;

  cbg_skid #(
      .payload_t(cmd_open_t)
  ) u_open_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(cmd_open_valid),
      .in_ready(cmd_open_ready),
      .in_data(cmd_open),
      .out_valid(open_valid),
      .out_ready(open_take),
      .out_data(open_head)
  );

  cbg_skid #(
      .payload_t(cmd_split_t)
  ) u_split_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(cmd_split_valid),
      .in_ready(cmd_split_ready),
      .in_data(cmd_split),
      .out_valid(split_valid),
      .out_ready(split_take),
      .out_data(split_head)
  );

  cbg_skid #(
      .payload_t(task_done_t)
  ) u_done_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(task_done_valid),
      .in_ready(task_done_ready),
      .in_data(task_done),
      .out_valid(done_valid),
      .out_ready(done_take),
      .out_data(done_head)
  );

  cbg_skid #(
      .payload_t(admin_cpl_t)
  ) u_admin_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(admin_cpl_valid),
      .in_ready(admin_cpl_ready),
      .in_data(admin_cpl),
      .out_valid(admin_valid),
      .out_ready(admin_take),
      .out_data(admin_head)
  );

  // Holds are applied ahead of this module, so these fields go unused here
  logic unused_done_fields;
  assign unused_done_fields = ^{
    done_head.tag,
    done_head.const_time,
    done_head.domain,
    done_head.ct_class,
    done_head.span
  };

  // Source arbitration
  // An open always wins, so a result that arrives the cycle after its own
  // slot's open can never overtake it.
  logic [2:0] requests;
  logic       result_valid;
  logic [2:0] result_grant;
  logic [1:0] result_index;
  logic       grant_valid;
  logic [1:0] grant_index;
  op_t        select_op;

  assign requests = {admin_valid, done_valid, split_valid};

  cbg_rr_arb #(
      .Requesters(3)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(requests),
      .hold(1'b0),
      .accept(result_valid && !open_valid),
      .gnt_valid(result_valid),
      .gnt(result_grant),
      .gnt_index(result_index)
  );

  assign grant_valid = open_valid || result_valid;
  assign grant_index = open_valid ? 2'd0 : result_index + 2'd1;
  assign open_take   = open_valid;
  assign split_take  = !open_valid && result_grant[0];
  assign done_take   = !open_valid && result_grant[1];
  assign admin_take  = !open_valid && result_grant[2];

  always_comb begin
    select_op = '0;
    case (grant_index)
      2'd0: begin
        select_op.kind = OpOpen;
        select_op.slot = open_head.slot;
        select_op.sqid = open_head.sqid;
        select_op.cqid = open_head.cqid;
        select_op.cid = open_head.cid;
        select_op.admin = open_head.admin;
        select_op.immediate = open_head.immediate;
        select_op.status = open_head.status;
      end
      2'd1: begin
        select_op.kind   = OpSplit;
        select_op.slot   = split_head.slot;
        select_op.count  = task_count_t'(split_head.task_count);
        select_op.status = split_head.status;
      end
      2'd2: begin
        select_op.kind   = OpDone;
        select_op.slot   = done_head.slot;
        select_op.status = done_head.status;
      end
      default: begin
        select_op.kind = OpAdmin;
        select_op.slot = admin_head.slot;
        select_op.discard = admin_head.discard;
        select_op.status = admin_head.status;
        select_op.dw0 = admin_head.dw0;
      end
    endcase
  end

  // Record read
  logic    update_valid;
  op_t     update_op;
  record_t ram_record;
  record_t current;
  record_t updated;
  logic    finished;
  status_t finished_status;
  logic    last_valid;
  slot_t   last_slot;
  record_t last_record;

  cbg_ram_1r1w #(
      .Depth(Cfg.NumSlots),
      .Width(RecordW),
      .OutputReg(1'b0)
  ) u_records (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(update_valid),
      .wr_addr(SlotIndexW'(update_op.slot)),
      .wr_data(updated),
      .rd_en(grant_valid),
      .rd_addr(SlotIndexW'(select_op.slot)),
      .rd_data(ram_record)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_valid <= 1'b0;
      update_op <= '0;
    end else begin
      update_valid <= grant_valid;
      if (grant_valid) update_op <= select_op;
    end
  end

  // Record update
  assign current = (last_valid && last_slot == update_op.slot) ? last_record : ram_record;

  always_comb begin
    status_t merged;

    merged = (current.status == StsSuccess) ? update_op.status : current.status;
    updated = current;
    finished = 1'b0;
    finished_status = merged;
    case (update_op.kind)
      OpOpen: begin
        updated = '{
            sqid: update_op.sqid,
            cqid: update_op.cqid,
            cid: update_op.cid,
            admin: update_op.admin,
            split: 1'b0,
            expected: '0,
            done: '0,
            status: StsSuccess
        };
        finished = update_op.immediate;
        finished_status = update_op.status;
      end
      OpSplit: begin
        updated.split = 1'b1;
        updated.expected = update_op.count;
        updated.status = merged;
        finished = current.done == update_op.count;
      end
      OpDone: begin
        updated.done = current.done + task_count_t'(1);
        updated.status = merged;
        finished = current.split && (current.done + task_count_t'(1) == current.expected);
      end
      default: begin
        finished = 1'b1;
        finished_status = update_op.status;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid  <= 1'b0;
      last_slot   <= '0;
      last_record <= '0;
    end else begin
      last_valid  <= update_valid;
      last_slot   <= update_op.slot;
      last_record <= updated;
    end
  end

  // Completion out
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      completion_valid <= 1'b0;
      completion <= '0;
    end else begin
      completion_valid <= update_valid && finished;
      completion.slot <= update_op.slot;
      completion.sqid <= (update_op.kind == OpOpen) ? update_op.sqid : current.sqid;
      completion.cqid <= (update_op.kind == OpAdmin) ? '0 :
          (update_op.kind == OpOpen) ? update_op.cqid : current.cqid;
      completion.cid <= (update_op.kind == OpOpen) ? update_op.cid : current.cid;
      completion.dw0 <= (update_op.kind == OpAdmin) ? update_op.dw0 : '0;
      completion.status <= finished_status;
      completion.discard <= (update_op.kind == OpAdmin) && update_op.discard;
    end
  end

`ifndef SYNTHESIS
  // Task counts fit the record
  assert property (@(posedge clk) disable iff (!rst_n)
      split_valid |-> split_head.task_count < (32'd1 << TaskCountW))
  else $error("task count too large for the record");

  // One source a cycle
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {open_take, split_take, done_take, admin_take}
  ))
  else $error("two sources taken in one cycle");

  // A task never finishes past its command's count
  assert property (@(posedge clk) disable iff (!rst_n)
      update_valid && update_op.kind == OpDone && current.split |-> current.done < current.expected)
  else $error("more task results than tasks");
  assert property (@(posedge clk) disable iff (!rst_n)
      update_valid && update_op.kind == OpSplit |-> !current.split)
  else $error("second split for one command");
  assert property (@(posedge clk) disable iff (!rst_n)
      update_valid && update_op.kind == OpAdmin |-> current.admin)
  else $error("admin answer for an I/O command");
`endif

endmodule
