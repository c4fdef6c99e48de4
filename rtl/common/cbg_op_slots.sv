// Operation slots of a unit that works on DRAM lines through the metadata
// cache. A request takes the lowest free slot, waits until every older slot it
// conflicts with has released its lock, runs while the owning unit issues its
// cache requests, and leaves through a round-robin response arbiter and skid.
// The owning unit decides the conflicts, the releases and what a running slot
// does, and builds the cache request and response payloads from the granted
// slot numbers.
module cbg_op_slots #(
    parameter  int unsigned Slots    = 8,
    parameter  type         rsp_t    = logic             [31:0],
    parameter  type         mc_req_t = cbg_pkg::mc_req_t,
    parameter  type         mc_rsp_t = cbg_pkg::mc_rsp_t,
    localparam int unsigned IdW      = $clog2(Slots)
) (
    input logic clk,
    input logic rst_n,

    // Allocation
    output logic             alloc_open,
    output logic [  IdW-1:0] alloc_id,
    input  logic             alloc_fire,
    input  logic [Slots-1:0] alloc_conflicts,
    input  logic             alloc_lock,
    input  logic             alloc_answered,

    // Slot life
    input  logic [Slots-1:0] release_vec,
    input  logic [Slots-1:0] finish_vec,
    output logic [Slots-1:0] free_vec,
    output logic [Slots-1:0] run_vec,
    output logic [Slots-1:0] start_vec,
    output logic [Slots-1:0] locked_vec,

    // Cache requests
    input  logic                issue_first,
    input  logic    [Slots-1:0] issue_want,
    output logic    [  IdW-1:0] issue_id,
    input  mc_req_t             issue_req,
    output logic                issue_fire,
    output logic                mc_req_valid,
    input  logic                mc_req_ready,
    output mc_req_t             mc_req,

    // Cache answers, one register stage
    input  logic    mc_rsp_valid,
    output logic    mc_rsp_ready,
    input  mc_rsp_t mc_rsp,
    output logic    answer_valid,
    output mc_rsp_t answer,

    // Responses
    output logic [IdW-1:0] rsp_id,
    input  rsp_t           rsp_data,
    output logic           rsp_valid,
    input  logic           rsp_ready,
    output rsp_t           rsp
);

  typedef logic [Slots-1:0] slot_mask_t;

  typedef enum logic [1:0] {
    SlotFree,
    SlotWait,
    SlotRun,
    SlotRespond
  } slot_state_e;

  logic        port_open;
  slot_state_e slot_state[Slots];
  slot_mask_t  slot_deps [Slots];

  cbg_port_open u_port_open (
      .clk  (clk),
      .rst_n(rst_n),
      .open (port_open)
  );

  // Slot vectors and the lowest free slot
  always_comb begin
    alloc_id = '0;
    for (int slot = Slots - 1; slot >= 0; slot--) begin
      free_vec[slot]  = slot_state[slot] == SlotFree;
      run_vec[slot]   = slot_state[slot] == SlotRun;
      start_vec[slot] = (slot_state[slot] == SlotWait) && ((slot_deps[slot] & ~release_vec) == '0);
      if (slot_state[slot] == SlotFree) alloc_id = IdW'(slot);
    end
  end

  assign alloc_open = port_open && (free_vec != '0);

  // ---------------------------------------------------------------------------
  // Cache requests
  // ---------------------------------------------------------------------------

  logic       issue_gnt_valid;
  slot_mask_t issue_gnt;
  logic       issue_valid;
  logic       issue_ready;

  cbg_rr_arb #(
      .Requesters(Slots)
  ) u_issue_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(issue_want),
      .hold(1'b0),
      .accept(issue_fire && !issue_first),
      .gnt_valid(issue_gnt_valid),
      .gnt(issue_gnt),
      .gnt_index(issue_id)
  );

  assign issue_valid = issue_first || issue_gnt_valid;
  assign issue_fire  = issue_valid && issue_ready;

  cbg_skid #(
      .payload_t(mc_req_t)
  ) u_mc_req_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(issue_valid),
      .in_ready(issue_ready),
      .in_data(issue_req),
      .out_valid(mc_req_valid),
      .out_ready(mc_req_ready),
      .out_data(mc_req)
  );

  // ---------------------------------------------------------------------------
  // Cache answers
  // ---------------------------------------------------------------------------

  assign mc_rsp_ready = port_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_valid <= 1'b0;
    end else begin
      answer_valid <= mc_rsp_valid && port_open;
    end
  end

  always_ff @(posedge clk) begin
    if (mc_rsp_valid) answer <= mc_rsp;
  end

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------

  slot_mask_t rsp_want;
  logic       rsp_gnt_valid;
  slot_mask_t rsp_gnt;
  logic       rsp_in_ready;
  logic       rsp_fire;

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      rsp_want[slot] = slot_state[slot] == SlotRespond;
    end
  end

  cbg_rr_arb #(
      .Requesters(Slots)
  ) u_rsp_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(rsp_want),
      .hold(1'b0),
      .accept(rsp_fire),
      .gnt_valid(rsp_gnt_valid),
      .gnt(rsp_gnt),
      .gnt_index(rsp_id)
  );

  assign rsp_fire = rsp_gnt_valid && rsp_in_ready;

  cbg_skid #(
      .payload_t(rsp_t)
  ) u_rsp_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rsp_gnt_valid),
      .in_ready(rsp_in_ready),
      .in_data(rsp_data),
      .out_valid(rsp_valid),
      .out_ready(rsp_ready),
      .out_data(rsp)
  );

  // ---------------------------------------------------------------------------
  // Slot states and locks
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < Slots; slot++) begin
        slot_state[slot] <= SlotFree;
        slot_deps[slot]  <= '0;
        locked_vec[slot] <= 1'b0;
      end
    end else begin
      for (int slot = 0; slot < Slots; slot++) begin
        slot_deps[slot] <= slot_deps[slot] & ~release_vec;
        if (release_vec[slot]) locked_vec[slot] <= 1'b0;
        if (start_vec[slot]) slot_state[slot] <= SlotRun;
        if (finish_vec[slot]) slot_state[slot] <= SlotRespond;
      end

      if (rsp_fire) slot_state[rsp_id] <= SlotFree;

      if (alloc_fire) begin
        slot_state[alloc_id] <= alloc_answered ? SlotRespond : SlotWait;
        slot_deps[alloc_id]  <= alloc_answered ? '0 : alloc_conflicts & ~release_vec;
        locked_vec[alloc_id] <= alloc_lock && !alloc_answered;
      end
    end
  end

  logic unused_grants;
  assign unused_grants = ^{issue_gnt, rsp_gnt};

`ifndef SYNTHESIS
  // Handshakes
  assert property (@(posedge clk) disable iff (!rst_n) mc_req_valid && !mc_req_ready |=> mc_req_valid
                   && $stable(
      mc_req
  ))
  else $error("cache request changed before it was taken");
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid && !rsp_ready |=> rsp_valid && $stable(
      rsp
  ))
  else $error("response changed before it was taken");
  assert property (@(posedge clk) disable iff (!rst_n) alloc_fire |-> alloc_open)
  else $error("slot allocated while none is free");

  // Slot life
  for (genvar slot = 0; slot < Slots; slot++) begin : g_slot_checks
    assert property (@(posedge clk) disable iff (!rst_n) (slot_deps[slot] & free_vec) == '0)
    else $error("slot waits on a free slot");
    assert property (@(posedge clk) disable iff (!rst_n) free_vec[slot] |-> !locked_vec[slot])
    else $error("free slot holds a lock");
    assert property (@(posedge clk) disable iff (!rst_n) finish_vec[slot] |-> run_vec[slot])
    else $error("slot finished without running");
    assert property (@(posedge clk) disable iff (!rst_n) issue_want[slot] |-> run_vec[slot])
    else $error("cache request from a slot that is not running");
  end
`endif

endmodule
