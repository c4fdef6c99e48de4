// Command slot allocator. Slots are handed out from a never-used counter after
// reset and from a free list afterwards, and each one is charged to its
// namespace floor, the shared pool (under the namespace cap) or the admin
// reserve. A small RAM remembers the charge of every slot so that slot_free
// can give it back one cycle later.
module cbg_sq_slots
  import cbg_pkg::*;
#(
    parameter int unsigned NumNs = 32,
    parameter int unsigned NumSlots = 1024,
    parameter type slot_free_t = cbg_pkg::slot_free_t,
    localparam int unsigned HeldWidth = SlotW + 1
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic       [SlotW-1:0] admin_reserve,
    input  logic       [SlotW-1:0] shared_slots,
    input  logic       [SlotW-1:0] slot_floor     [NumNs],
    input  logic       [SlotW-1:0] slot_cap       [NumNs],
    input  logic                   alloc_valid,
    input  logic                   alloc_admin,
    input  logic                   alloc_ns_known,
    input  ns_t                    alloc_ns,
    output logic                   alloc_ok,
    output slot_t                  alloc_slot,
    input  logic                   slot_free_valid,
    input  slot_free_t             slot_free,
    output logic                   release_valid,
    output logic                   release_shared,
    output logic                   release_floor,
    output logic                   release_admin,
    output ns_t                    release_ns,
    output qid_t                   release_sqid
);

  typedef enum logic [1:0] {
    ChargeFloor  = 2'd0,
    ChargeShared = 2'd1,
    ChargeAnon   = 2'd2,
    ChargeAdmin  = 2'd3
  } charge_e;

  typedef struct packed {
    charge_e kind;
    ns_t     ns;
  } charge_t;

  typedef logic [HeldWidth-1:0] held_t;

  held_t   floor_used     [NumNs];
  held_t   shared_used    [NumNs];
  held_t   shared_total;
  held_t   admin_used;
  held_t   fresh_q;

  logic    fresh_left;
  logic    have_slot;
  logic    shared_room;
  logic    take;
  charge_t charge;
  charge_t released;
  logic    free_out_valid;
  slot_t   free_out;
  // Only the assertions read free_in_ready, since the list holds every slot
  /* verilator lint_off UNUSEDSIGNAL */
  logic    free_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    free_pop;
  logic    pending_valid;
  slot_t   pending_slot;
  qid_t    pending_sqid;

  // Allocation choice
  assign fresh_left  = fresh_q < held_t'(NumSlots);
  assign have_slot   = fresh_left || free_out_valid;
  assign alloc_slot  = fresh_left ? slot_t'(fresh_q) : free_out;
  assign shared_room = shared_total < held_t'(shared_slots);

  always_comb begin
    charge.ns = alloc_ns;
    charge.kind = ChargeAnon;
    alloc_ok = 1'b0;
    if (alloc_admin) begin
      if (admin_used < held_t'(admin_reserve)) begin
        charge.kind = ChargeAdmin;
        alloc_ok = 1'b1;
      end else if (shared_room) begin
        charge.kind = ChargeAnon;
        alloc_ok = 1'b1;
      end
    end else if (alloc_ns_known) begin
      if (floor_used[alloc_ns] < held_t'(slot_floor[alloc_ns])) begin
        charge.kind = ChargeFloor;
        alloc_ok = 1'b1;
      end else if (shared_room && shared_used[alloc_ns] < held_t'(slot_cap[alloc_ns])) begin
        charge.kind = ChargeShared;
        alloc_ok = 1'b1;
      end
    end else if (shared_room) begin
      charge.kind = ChargeAnon;
      alloc_ok = 1'b1;
    end
    alloc_ok = alloc_ok && have_slot;
  end

  assign take = alloc_valid && alloc_ok;
  assign free_pop = take && !fresh_left;

  // Charge per slot
  cbg_ram_1r1w #(
      .Depth    (NumSlots),
      .Width    ($bits(charge_t)),
      .OutputReg(1'b0)
  ) u_charge_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (take),
      .wr_addr(alloc_slot),
      .wr_data(charge),
      .rd_en  (slot_free_valid),
      .rd_addr(slot_free.slot),
      .rd_data(released)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_valid <= 1'b0;
      pending_slot  <= '0;
      pending_sqid  <= '0;
    end else begin
      pending_valid <= slot_free_valid;
      if (slot_free_valid) begin
        pending_slot <= slot_free.slot;
        pending_sqid <= slot_free.sqid;
      end
    end
  end

  assign release_valid = pending_valid;
  assign release_shared = pending_valid
      && (released.kind == ChargeShared || released.kind == ChargeAnon);
  assign release_floor = pending_valid && released.kind == ChargeFloor;
  assign release_admin = pending_valid && released.kind == ChargeAdmin;
  assign release_ns = released.ns;
  assign release_sqid = pending_sqid;

  // Free list, whose count is not needed because it never holds more than NumSlots
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(NumSlots+1)-1:0] free_count;
  /* verilator lint_on UNUSEDSIGNAL */

  cbg_fifo #(
      .payload_t(slot_t),
      .Depth    (NumSlots)
  ) u_free_list (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pending_valid),
      .in_ready (free_in_ready),
      .in_data  (pending_slot),
      .out_valid(free_out_valid),
      .out_ready(free_pop),
      .out_data (free_out),
      .count    (free_count)
  );

  // Pool counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int n = 0; n < int'(NumNs); n++) begin
        floor_used[n]  <= '0;
        shared_used[n] <= '0;
      end
      shared_total <= '0;
      admin_used   <= '0;
      fresh_q      <= '0;
    end else begin
      if (take && fresh_left) fresh_q <= fresh_q + 1'b1;

      for (int n = 0; n < int'(NumNs); n++) begin
        held_t floor_next;
        held_t shared_next;
        floor_next  = floor_used[n];
        shared_next = shared_used[n];
        if (take && alloc_ns == ns_t'(n) && charge.kind == ChargeFloor)
          floor_next = floor_next + 1'b1;
        if (take && alloc_ns == ns_t'(n) && charge.kind == ChargeShared)
          shared_next = shared_next + 1'b1;
        if (release_floor && released.ns == ns_t'(n)) floor_next = floor_next - 1'b1;
        if (pending_valid && released.kind == ChargeShared && released.ns == ns_t'(n)) begin
          shared_next = shared_next - 1'b1;
        end
        floor_used[n]  <= floor_next;
        shared_used[n] <= shared_next;
      end

      shared_total <= shared_total
          + held_t'(take && (charge.kind == ChargeShared || charge.kind == ChargeAnon))
          - held_t'(release_shared);
      admin_used <= admin_used + held_t'(take && charge.kind == ChargeAdmin)
          - held_t'(release_admin);
    end
  end

`ifndef SYNTHESIS
  // Pool bounds
  assert property (@(posedge clk) disable iff (!rst_n) !pending_valid || free_in_ready)
  else $error("free list overflow");
  assert property (@(posedge clk) disable iff (!rst_n)
      !release_valid || released.kind != ChargeAdmin || admin_used != '0)
  else $error("admin slot freed twice");
  assert property (@(posedge clk) disable iff (!rst_n) !release_shared || shared_total != '0)
  else $error("shared slot freed twice");
  assert property (@(posedge clk) disable iff (!rst_n)
      !release_floor || floor_used[released.ns] != '0)
  else $error("floor slot freed twice");
`endif

endmodule
