// Task tag pool with a floor per namespace and a shared pool. The next free
// tag is picked a cycle ahead from a free mask, so the grant is a register.
module cbg_inflight_tags
  import cbg_pkg::*;
#(
    parameter cbg_cfg_t Cfg = CbgCfgFull,
    localparam int unsigned NumTags = Cfg.NumTags,
    localparam int unsigned NumNs = Cfg.NumNs,
    localparam int unsigned IndexW = $clog2(NumTags),
    localparam int unsigned UseW = TagW + 1
) (
    input  logic                   clk,
    input  logic                   rst_n,
    // Only the shared pool size is read
    /* verilator lint_off UNUSEDSIGNAL */
    input  glb_cfg_t               glb_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  ns_cfg_t                ns_cfg      [NumNs],
    input  logic                   alloc,
    input  ns_t                    alloc_ns,
    input  logic                   free,
    input  tag_t                   free_tag,
    input  ns_t                    free_ns,
    // Tags whose result cbg_cq_post has not taken yet are not handed out
    input  logic     [NumTags-1:0] blocked_next,
    output logic     [  NumNs-1:0] ns_ok,
    output tag_t                   next_tag,
    output logic                   idle
);

  logic [NumTags-1:0] free_mask;
  logic [NumTags-1:0] free_mask_next;
  logic [NumTags-1:0] avail_next;
  logic [UseW-1:0] used[NumNs];
  logic [UseW-1:0] used_next[NumNs];
  logic [UseW-1:0] shared;
  logic [UseW-1:0] shared_next;
  logic [IndexW-1:0] next_index;
  logic avail_any;

  function automatic logic [UseW-1:0] over_floor(input logic [UseW-1:0] count,
                                                 input logic [UseW-1:0] floor);
    return (count > floor) ? count - floor : '0;
  endfunction

  // Free mask
  always_comb begin
    free_mask_next = free_mask;
    if (alloc) free_mask_next[next_tag[IndexW-1:0]] = 1'b0;
    if (free) free_mask_next[free_tag[IndexW-1:0]] = 1'b1;
  end

  // The search runs on registered state only and skips the tag on offer, so
  // a grant in this cycle only selects between the offered tag and the search
  // result. A tag freed or unblocked in this cycle is found a cycle later.
  logic next_valid;
  logic next_valid_d;
  logic [NumTags-1:0] offered;
  logic [NumTags-1:0] blocked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) blocked <= '0;
    else blocked <= blocked_next;
  end

  assign offered = next_valid ? (NumTags'(1) << next_tag[IndexW-1:0]) : '0;
  assign avail_next = free_mask & ~blocked & ~offered;
  assign avail_any = avail_next != '0;
  assign next_valid_d = (alloc || !next_valid) ? avail_any : 1'b1;

  // Lowest free tag, by a log-depth prefix OR and an OR of the indices
  logic [NumTags-1:0] below_or_at;
  logic [NumTags-1:0] lowest;

  always_comb begin
    below_or_at = avail_next;
    for (int span = 1; span < int'(NumTags); span = span * 2) begin
      below_or_at = below_or_at | (below_or_at << span);
    end
    lowest = avail_next & ~(below_or_at << 1);
    next_index = '0;
    for (int index = 0; index < int'(NumTags); index++) begin
      if (lowest[index]) next_index = next_index | IndexW'(index);
    end
  end

  // Namespace counts. The shared pool holds every tag a namespace has above
  // its floor.
  logic [UseW-1:0] alloc_used;
  logic [UseW-1:0] alloc_used_next;
  logic [UseW-1:0] free_used;
  logic [UseW-1:0] alloc_floor;
  logic [UseW-1:0] free_floor;
  logic            same_ns;

  assign same_ns = alloc && free && (alloc_ns == free_ns);
  assign alloc_used = used[alloc_ns];
  assign free_used = used[free_ns];
  assign alloc_floor = ns_cfg[alloc_ns].tag_floor;
  assign free_floor = ns_cfg[free_ns].tag_floor;
  assign alloc_used_next = same_ns ? alloc_used : alloc_used + 1'b1;

  always_comb begin
    for (int ns = 0; ns < int'(NumNs); ns++) begin
      used_next[ns] = used[ns];
      if (alloc && !same_ns && (alloc_ns == ns_t'(ns))) used_next[ns] = used[ns] + 1'b1;
      if (free && !same_ns && (free_ns == ns_t'(ns))) used_next[ns] = used[ns] - 1'b1;
    end
    shared_next = shared;
    if (alloc && !same_ns) begin
      shared_next = shared_next + over_floor(alloc_used_next, alloc_floor) -
          over_floor(alloc_used, alloc_floor);
    end
    if (free && !same_ns) begin
      shared_next = shared_next + over_floor(free_used - 1'b1, free_floor) -
          over_floor(free_used, free_floor);
    end
  end

  // Room per namespace. Every case of this cycle's grant is worked out from
  // registered state, and the grant only selects among them, which keeps the
  // arithmetic off the path from the tag request port.
  logic [UseW-1:0] shared_after_free;
  logic [NumNs-1:0] room_floor;
  logic [NumNs-1:0] room_floor_granted;
  logic [NumNs-1:0] charges_shared;
  logic room_shared;
  logic room_shared_granted;
  logic [NumNs-1:0] ok_next;

  assign shared_after_free = shared - UseW'(free && (free_used > free_floor));
  assign room_shared = shared_after_free < glb_cfg.shared_tags;
  assign room_shared_granted = (shared_after_free + 1'b1) < glb_cfg.shared_tags;

  always_comb begin
    for (int ns = 0; ns < int'(NumNs); ns++) begin
      logic [UseW-1:0] used_after_free;
      used_after_free = used[ns] - UseW'(free && (free_ns == ns_t'(ns)));
      room_floor[ns] = used_after_free < ns_cfg[ns].tag_floor;
      room_floor_granted[ns] = (used_after_free + 1'b1) < ns_cfg[ns].tag_floor;
      charges_shared[ns] = used_after_free >= ns_cfg[ns].tag_floor;
    end
    for (int ns = 0; ns < int'(NumNs); ns++) begin
      ok_next[ns] = ((alloc && (alloc_ns == ns_t'(ns))) ? room_floor_granted[ns] : room_floor[ns]) ||
          ((alloc && charges_shared[alloc_ns]) ? room_shared_granted : room_shared);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_mask  <= '1;
      shared     <= '0;
      ns_ok      <= '0;
      next_tag   <= '0;
      next_valid <= 1'b0;
      idle       <= 1'b1;
      for (int ns = 0; ns < int'(NumNs); ns++) begin
        used[ns] <= '0;
      end
    end else begin
      free_mask <= free_mask_next;
      shared    <= shared_next;
      if (alloc || !next_valid) next_tag <= tag_t'(next_index);
      next_valid <= next_valid_d;
      idle       <= (free_mask_next == '1) && (blocked_next == '0);
      for (int ns = 0; ns < int'(NumNs); ns++) begin
        used[ns]  <= used_next[ns];
        ns_ok[ns] <= next_valid_d && ok_next[ns];
      end
    end
  end

`ifndef SYNTHESIS
  // Room as the counts after this cycle give it
  logic [NumNs-1:0] ok_reference;

  always_comb begin
    for (int ns = 0; ns < int'(NumNs); ns++) begin
      ok_reference[ns] = (used_next[ns] < ns_cfg[ns].tag_floor) ||
          (shared_next < glb_cfg.shared_tags);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) ok_next == ok_reference)
  else $error("namespace room differs from the counts");

  // Pool use
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> next_valid &&
                   free_mask[next_tag[IndexW-1:0]] && !blocked[next_tag[IndexW-1:0]])
  else $error("tag %0d handed out twice", next_tag);
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> ns_ok[alloc_ns])
  else $error("tag granted to namespace %0d without room", alloc_ns);
  assert property (@(posedge clk) disable iff (!rst_n) free |-> !free_mask[free_tag[IndexW-1:0]])
  else $error("tag %0d freed while free", free_tag);
  assert property (@(posedge clk) disable iff (!rst_n) free |-> used[free_ns] != '0)
  else $error("tag freed by namespace %0d, which holds none", free_ns);
`endif

endmodule
