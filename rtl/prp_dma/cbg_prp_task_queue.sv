// Resolved PRP tasks wait here, one linked list per namespace and direction,
// until the read or the write engine takes them. Descriptors sit in a RAM by
// tag and the links in a second one, so a list is just a head and a tail.
// Each engine is fed from one output register, refilled by a round robin over
// the namespaces with tasks of that direction (the admin move is one more
// requester). A pick takes three cycles: grant, RAM read, output register.
module cbg_prp_task_queue
  import cbg_pkg::*;
#(
    parameter cbg_cfg_t Cfg = CbgCfgFull,
    parameter type desc_t = logic
) (
    input logic clk,
    input logic rst_n,

    input  logic  push_valid,
    output logic  push_ready,
    input  logic  push_write,
    input  ns_t   push_ns,
    input  desc_t push_desc,

    output logic  read_valid,
    input  logic  read_ready,
    output desc_t read_desc,

    input  logic  write_want,
    output logic  write_valid,
    input  logic  write_ready,
    output desc_t write_desc,

    output logic idle
);

  localparam int unsigned Sides = 2;
  localparam int unsigned SideRead = 0;
  localparam int unsigned SideWrite = 1;
  localparam int unsigned Namespaces = Cfg.NumNs;
  localparam int unsigned Requesters = Namespaces + 1;
  localparam int unsigned RequesterWidth = $clog2(Requesters);
  localparam int unsigned SlotWidth = $clog2(Cfg.NumTags);
  localparam int unsigned ListWidth = $clog2(Namespaces);

  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [RequesterWidth-1:0] requester_t;
  typedef logic [ListWidth-1:0] list_t;

  // Lists
  slot_t                       list_head         [Sides] [Namespaces];
  slot_t                       list_tail         [Sides] [Namespaces];
  logic       [Namespaces-1:0] list_valid        [Sides];
  logic       [     Sides-1:0] refresh_valid;
  list_t                       refresh_list      [Sides];
  logic       [     Sides-1:0] admin_valid;
  desc_t                       admin_desc        [Sides];

  // Picks
  logic       [Requesters-1:0] side_req          [Sides];
  logic       [     Sides-1:0] side_gnt_valid;
  // The grant vectors are read only by the arbiters' own checks
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [Requesters-1:0] side_gnt          [Sides];
  /* verilator lint_on UNUSEDSIGNAL */
  requester_t                  side_gnt_index    [Sides];
  logic       [     Sides-1:0] side_can;
  logic       [     Sides-1:0] side_pick;
  logic                        write_first;
  logic                        pick_valid;
  logic                        pick_side;
  requester_t                  pick_ns;
  list_t                       pick_list;
  logic                        pick_admin;
  slot_t                       pick_slot;
  logic                        pick_single;

  // Pipeline
  logic                        read_stage_valid;
  logic                        read_stage_side;
  logic                        read_stage_admin;
  logic                        read_stage_single;
  list_t                       read_stage_list;
  slot_t                       read_stage_slot;
  logic                        data_stage_valid;
  logic                        data_stage_side;
  logic                        data_stage_admin;
  logic                        data_stage_single;
  list_t                       data_stage_list;
  desc_t                       ram_desc;
  slot_t                       ram_next;
  logic       [     Sides-1:0] out_valid;
  desc_t                       out_desc          [Sides];

  // Pushes
  logic                        push_take;
  logic                        push_admin;
  slot_t                       push_slot;
  list_t                       push_list;
  logic                        push_list_empty;
  slot_t                       push_list_tail;
  logic                        link_write;

  // Storage
  cbg_ram_1r1w #(
      .Depth    (Cfg.NumTags),
      .Width    ($bits(desc_t)),
      .OutputReg(1'b0)
  ) u_descs (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (push_take && !push_admin),
      .wr_addr(push_slot),
      .wr_data(push_desc),
      .rd_en  (read_stage_valid && !read_stage_admin),
      .rd_addr(read_stage_slot),
      .rd_data(ram_desc)
  );

  cbg_ram_1r1w #(
      .Depth    (Cfg.NumTags),
      .Width    (SlotWidth),
      .OutputReg(1'b0)
  ) u_links (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (link_write),
      .wr_addr(push_list_tail),
      .wr_data(push_slot),
      .rd_en  (read_stage_valid && !read_stage_admin && !read_stage_single),
      .rd_addr(read_stage_slot),
      .rd_data(ram_next)
  );

  // Requests per side
  always_comb begin
    for (int side = 0; side < int'(Sides); side++) begin
      side_req[side] = {admin_valid[side], list_valid[side]};
      if (refresh_valid[side]) side_req[side][requester_t'(refresh_list[side])] = 1'b0;
    end
  end

  for (genvar side = 0; side < Sides; side++) begin : g_side_arb
    cbg_rr_arb #(
        .Requesters(Requesters),
        .HoldGrant (1'b0)
    ) u_arb (
        .clk      (clk),
        .rst_n    (rst_n),
        .req      (side_req[side]),
        .hold     (1'b0),
        .accept   (side_pick[side]),
        .gnt_valid(side_gnt_valid[side]),
        .gnt      (side_gnt[side]),
        .gnt_index(side_gnt_index[side])
    );
  end

  // A side picks only with its output register empty and nothing of its own
  // in the pipeline. The write side also waits until the engine asks, so the
  // follower of the current task is chosen as late as possible.
  always_comb begin
    for (int side = 0; side < int'(Sides); side++) begin
      side_can[side] = side_gnt_valid[side] && !out_valid[side] &&
          !(read_stage_valid && read_stage_side == 1'(side)) &&
          !(data_stage_valid && data_stage_side == 1'(side));
    end
    side_can[SideWrite] = side_can[SideWrite] && write_want;
  end

  assign pick_valid = side_can != '0;
  assign pick_side = side_can[SideWrite] && (write_first || !side_can[SideRead]);
  assign side_pick[SideRead] = pick_valid && !pick_side;
  assign side_pick[SideWrite] = pick_valid && pick_side;
  assign pick_ns = side_gnt_index[pick_side];
  assign pick_admin = 32'(pick_ns) == Namespaces;
  assign pick_list = list_t'(pick_ns);

  always_comb begin
    pick_slot   = '0;
    pick_single = 1'b0;
    if (!pick_admin) begin
      pick_slot   = list_head[pick_side][pick_list];
      pick_single = list_head[pick_side][pick_list] == list_tail[pick_side][pick_list];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) write_first <= 1'b0;
    else if (side_can == 2'b11) write_first <= !pick_side;
  end

  // Grant, RAM read, output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_stage_valid  <= 1'b0;
      read_stage_side   <= 1'b0;
      read_stage_admin  <= 1'b0;
      read_stage_single <= 1'b0;
      read_stage_list   <= '0;
      read_stage_slot   <= '0;
      data_stage_valid  <= 1'b0;
      data_stage_side   <= 1'b0;
      data_stage_admin  <= 1'b0;
      data_stage_single <= 1'b0;
      data_stage_list   <= '0;
    end else begin
      read_stage_valid  <= pick_valid;
      read_stage_side   <= pick_side;
      read_stage_admin  <= pick_admin;
      read_stage_single <= pick_single;
      read_stage_list   <= pick_list;
      read_stage_slot   <= pick_slot;
      data_stage_valid  <= read_stage_valid;
      data_stage_side   <= read_stage_side;
      data_stage_admin  <= read_stage_admin;
      data_stage_single <= read_stage_single;
      data_stage_list   <= read_stage_list;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= '0;
      for (int side = 0; side < int'(Sides); side++) out_desc[side] <= '0;
    end else begin
      if (read_valid && read_ready) out_valid[SideRead] <= 1'b0;
      if (write_valid && write_ready) out_valid[SideWrite] <= 1'b0;
      if (data_stage_valid) begin
        out_valid[data_stage_side] <= 1'b1;
        out_desc[data_stage_side]  <= data_stage_admin ? admin_desc[data_stage_side] : ram_desc;
      end
    end
  end

  assign read_valid = out_valid[SideRead];
  assign read_desc = out_desc[SideRead];
  assign write_valid = out_valid[SideWrite];
  assign write_desc = out_desc[SideWrite];

  // Pushes: a list emptied by this cycle's pick takes the new task as its head
  assign push_ready = 1'b1;
  assign push_take = push_valid && push_ready;
  assign push_admin = push_desc.admin;
  assign push_slot = slot_t'(push_desc.tag);
  assign push_list = list_t'(push_ns);
  assign push_list_tail = list_tail[push_write][push_list];
  assign push_list_empty = !list_valid[push_write][push_list] ||
      (pick_valid && !pick_admin && pick_single && pick_side == push_write &&
       pick_list == push_list);
  assign link_write = push_take && !push_admin && !push_list_empty;

  // List state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int side = 0; side < int'(Sides); side++) begin
        for (int ns = 0; ns < int'(Namespaces); ns++) begin
          list_head[side][ns] <= '0;
          list_tail[side][ns] <= '0;
        end
        list_valid[side]   <= '0;
        refresh_list[side] <= '0;
        admin_desc[side]   <= '0;
      end
      refresh_valid <= '0;
      admin_valid   <= '0;
    end else begin
      // Pick
      if (pick_valid) begin
        if (pick_admin) begin
          admin_valid[pick_side] <= 1'b0;
        end else if (pick_single) begin
          list_valid[pick_side][pick_list] <= 1'b0;
        end else begin
          refresh_valid[pick_side] <= 1'b1;
          refresh_list[pick_side]  <= pick_list;
        end
      end

      // Head of a list that had more than one task
      if (data_stage_valid && !data_stage_admin && !data_stage_single) begin
        list_head[data_stage_side][data_stage_list] <= ram_next;
        refresh_valid[data_stage_side]              <= 1'b0;
      end

      // Push
      if (push_take) begin
        if (push_admin) begin
          admin_valid[push_write] <= 1'b1;
          admin_desc[push_write]  <= push_desc;
        end else begin
          list_tail[push_write][push_list] <= push_slot;
          if (push_list_empty) begin
            list_head[push_write][push_list]  <= push_slot;
            list_valid[push_write][push_list] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) idle <= 1'b1;
    else
      idle <= list_valid[SideRead] == '0 && list_valid[SideWrite] == '0 && admin_valid == '0 &&
          out_valid == '0 && !read_stage_valid && !data_stage_valid && !push_valid;
  end

`ifndef SYNTHESIS
  // Flow control
  assert property (@(posedge clk) disable iff (!rst_n) push_take && push_admin |-> !admin_valid[push_write])
  else $error("second admin move queued");
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> 32'(push_ns) < Namespaces)
  else $error("task of an unknown namespace");
  assert property (@(posedge clk) disable iff (!rst_n) data_stage_valid |-> !out_valid[data_stage_side])
  else $error("task picked over a full output register");
  assert property (@(posedge clk) disable iff (!rst_n) read_valid && !read_ready |=> read_valid && $stable(
      read_desc
  ))
  else $error("read task changed before it was taken");
  assert property (@(posedge clk) disable iff (!rst_n) write_valid && !write_ready |=> write_valid && $stable(
      write_desc
  ))
  else $error("write task changed before it was taken");

  // Lists
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_valid && !pick_admin |-> list_valid[pick_side][pick_list])
  else $error("pick from an empty list");
  assert property (@(posedge clk) disable iff (!rst_n)
      push_take && !push_admin |-> 32'(push_desc.tag) < Cfg.NumTags)
  else $error("task tag out of range");
  assert property (@(posedge clk) disable iff (!rst_n)
      push_take && !push_admin && !push_list_empty |-> push_list_tail != push_slot)
  else $error("task queued twice");
  assert property (@(posedge clk) disable iff (!rst_n)
      data_stage_valid && !data_stage_admin && !data_stage_single |->
      refresh_valid[data_stage_side] && refresh_list[data_stage_side] == data_stage_list)
  else $error("head refresh out of step");
`endif

endmodule
