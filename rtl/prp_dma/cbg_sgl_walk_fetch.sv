// List reads of the SGL walker. Each namespace has four two-beat windows, and
// the running walk reads the beats of its own window as its position reaches
// them. Prefetch offers from the splitter read the first beats of a queued
// command's list into that command's window, so its walk finds them in place.
// All reads share the walker's IDs, and a namespace holds at most two of them.
module cbg_sgl_walk_fetch
  import cbg_pkg::*;
  import cbg_sgl_pkg::*;
#(
    parameter cbg_cfg_t Cfg = CbgCfgFull,
    parameter type sgl_prefetch_t = cbg_sgl_pkg::sgl_prefetch_t,
    parameter type haxi_ar_t = cbg_pkg::haxi_ar_t,
    parameter type haxi_r_t = cbg_pkg::haxi_r_t,
    parameter logic [HostIdW-1:0] FirstId = SglWalkFirstId,
    parameter int unsigned Ids = SglWalkIds,
    parameter int unsigned ReserveIds = 2,
    localparam int unsigned NsWidth = $clog2(Cfg.NumNs)
) (
    input logic clk,
    input logic rst_n,
    input logic open,
    // Walk of each namespace
    input logic [Cfg.NumNs-1:0] active,
    input logic [Cfg.NumNs-1:0] walking,
    input host_addr_t next_addr[Cfg.NumNs],
    input logic [SegLeftW-1:0] seg_left[Cfg.NumNs],
    input logic start_take,
    input logic [NsWidth-1:0] start_ns,
    input sgl_frame_t start_frame,
    input slot_t start_tag,
    input logic free_beat,
    input logic [NsWidth-1:0] free_ns,
    input logic free_slot,
    input logic clear,
    input logic [NsWidth-1:0] clear_ns,
    output sgl_frame_t walk_frame[Cfg.NumNs],
    output sgl_beat_e window[Cfg.NumNs][2],
    // Prefetch offers, taken in the cycle they are made or dropped
    input logic prefetch_valid,
    output logic prefetch_ready,
    input sgl_prefetch_t prefetch,
    output logic [Cfg.NumNs-1:0] prefetch_ok,
    // Beats into the walker's window RAMs
    output logic beat_write,
    output logic [NsWidth-1:0] beat_ns,
    output sgl_frame_t beat_frame,
    output logic beat_slot,
    output logic ar_valid,
    input logic ar_ready,
    output haxi_ar_t ar,
    input logic r_valid,
    // The walker writes the beat's data, only its ID and response are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input haxi_r_t r,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic reads_idle
);

  localparam int unsigned IdWidth = (Ids > 1) ? $clog2(Ids) : 1;
  localparam int unsigned IdCountW = $clog2(Ids + 1);
  localparam int unsigned Lanes = 8;
  localparam int unsigned QwordW = $clog2(Lanes);
  localparam int unsigned DescQwords = 2;
  localparam int unsigned NsReadsW = 2;

  typedef logic [NsWidth-1:0] ns_index_t;
  typedef logic [IdWidth-1:0] id_index_t;
  typedef logic [QwordW-1:0] qword_t;
  typedef logic [QwordW:0] qword_sum_t;
  typedef logic [SegLeftW-1:0] seg_left_t;
  typedef logic [NsReadsW-1:0] ns_reads_t;
  typedef sgl_beat_e [1:0] beat_pair_t;

  // Prefetched beats of a window that no walk uses yet, by address bit 6
  typedef struct packed {
    slot_t           tag;
    beat_pair_t      state;
    id_index_t [1:0] id;
  } prefetch_window_t;

  // Read IDs
  logic             [      Ids-1:0] id_busy;
  logic             [      Ids-1:0] id_drop;
  logic             [      Ids-1:0] id_slot;
  ns_index_t                        id_ns            [      Ids];
  sgl_frame_t                       id_frame         [      Ids];
  logic             [ IdCountW-1:0] free_ids;
  logic             [ IdCountW-1:0] free_next_ids;
  logic                             spare_ids;
  ns_reads_t                        ns_reads         [Cfg.NumNs];
  logic             [Cfg.NumNs-1:0] may_read;
  logic                             id_free;
  id_index_t                        free_id;

  // Windows
  prefetch_window_t                 held             [Cfg.NumNs] [SglWalkFrames];

  // Walk reads
  logic             [Cfg.NumNs-1:0] need_first;
  logic             [Cfg.NumNs-1:0] need_second;
  logic             [Cfg.NumNs-1:0] fetch_request;
  logic                             fetch_valid;
  // One-hot grant is not needed beside its index
  /* verilator lint_off UNUSEDSIGNAL */
  logic             [Cfg.NumNs-1:0] fetch_gnt;
  /* verilator lint_on UNUSEDSIGNAL */
  ns_index_t                        fetch_ns;
  logic                             fetch_second;
  logic                             fetch_slot;
  host_addr_t                       fetch_addr;
  logic                             ar_free;
  logic                             walk_load;

  // Prefetches
  ns_index_t                        offer_ns;
  logic                             offer_half;
  slot_t                            offer_tag;
  beat_pair_t                       offer_state;
  logic                             offer_frame_busy;
  logic                             prefetch_load;

  // Returned beats and walk starts
  logic                             r_take;
  id_index_t                        r_index;
  ns_index_t                        r_ns;
  sgl_frame_t                       r_frame;
  logic                             r_slot;
  logic                             r_drop;
  sgl_beat_e                        r_state;
  logic                             r_to_window;
  prefetch_window_t                 start_held;
  sgl_beat_e                        start_state      [        2];
  logic                             start_hit;

  assign r_take = open && r_valid;

  // Read rules: a namespace's second read needs spare IDs, and it never has a third
  always_comb begin
    for (int ns = 0; ns < int'(Cfg.NumNs); ns++) begin
      may_read[ns] = ns_reads[ns] == '0 || (ns_reads[ns] == ns_reads_t'(1) && spare_ids);
    end
  end

  assign prefetch_ok = may_read;

  // Walk reads. The second beat of the window is read as soon as the segment
  // reaches into it, so the walk rarely waits on the host.
  always_comb begin
    for (int ns = 0; ns < int'(Cfg.NumNs); ns++) begin
      logic   reaches_second;
      qword_t qword;
      qword = next_addr[ns][5:3];
      reaches_second = seg_left[ns] > seg_left_t'(Lanes / DescQwords) ||
          ({1'b0, qword} + qword_sum_t'({seg_left[ns][QwordW-1:0], 1'b0})) > qword_sum_t'(Lanes);
      need_first[ns] = walking[ns] && window[ns][next_addr[ns][6]] == SglBeatEmpty;
      need_second[ns] = walking[ns] && reaches_second && window[ns][!next_addr[ns][6]] == SglBeatEmpty;
      fetch_request[ns] = (need_first[ns] || need_second[ns]) && may_read[ns];
    end
  end

  cbg_rr_arb #(
      .Requesters(Cfg.NumNs),
      .HoldGrant (1'b0)
  ) u_fetch_pick (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (fetch_request),
      .hold     (1'b0),
      .accept   (walk_load),
      .gnt_valid(fetch_valid),
      .gnt      (fetch_gnt),
      .gnt_index(fetch_ns)
  );

  always_comb begin
    id_free = 1'b0;
    free_id = '0;
    for (int id = int'(Ids) - 1; id >= 0; id--) begin
      if (!id_busy[id]) begin
        id_free = 1'b1;
        free_id = id_index_t'(id);
      end
    end
  end

  assign fetch_second = !need_first[fetch_ns];
  assign fetch_slot = next_addr[fetch_ns][6] ^ fetch_second;
  assign fetch_addr = {next_addr[fetch_ns][HostAddrW-1:6] + (HostAddrW - 6)'(fetch_second), 6'd0};
  assign ar_free = !ar_valid || ar_ready;
  assign walk_load = fetch_valid && id_free && ar_free;

  // Prefetch offer, taken only in a cycle no walk read is loaded and only
  // into a window that no walk uses. The window may hold reads in flight only
  // for the same command, and not for the offered half.
  assign offer_ns = ns_index_t'(prefetch.ns);
  assign offer_half = prefetch.addr[6];
  assign offer_tag = held[offer_ns][prefetch.frame].tag;
  assign offer_state = held[offer_ns][prefetch.frame].state;
  assign offer_frame_busy = (active[offer_ns] && walk_frame[offer_ns] == prefetch.frame) ||
      (start_take && start_ns == offer_ns && start_frame == prefetch.frame) ||
      offer_state[offer_half] == SglBeatWait ||
      (offer_tag != prefetch.tag && offer_state[!offer_half] == SglBeatWait);
  assign prefetch_ready = open && !fetch_valid && id_free && ar_free && may_read[offer_ns] &&
      !offer_frame_busy;
  assign prefetch_load = prefetch_valid && prefetch_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid <= 1'b0;
      ar       <= '0;
    end else if (walk_load || prefetch_load) begin
      ar_valid <= 1'b1;
      ar       <= '0;
      ar.id    <= FirstId + HostIdW'(free_id);
      ar.addr  <= walk_load ? fetch_addr : {prefetch.addr[HostAddrW-1:6], 6'd0};
      ar.len   <= 8'd0;
    end else if (ar_ready) begin
      ar_valid <= 1'b0;
    end
  end

  // Returned beats go to the window of the running walk, or are held for a
  // later walk. A dropped beat only frees its window slot.
  assign r_index = id_index_t'(r.id - FirstId);
  assign r_ns = id_ns[r_index];
  assign r_frame = id_frame[r_index];
  assign r_slot = id_slot[r_index];
  assign r_drop = id_drop[r_index];
  assign r_state = (r.resp == 2'b00) ? SglBeatFull : SglBeatError;
  assign r_to_window = active[r_ns] && walk_frame[r_ns] == r_frame;

  assign beat_write = r_take;
  assign beat_ns = r_ns;
  assign beat_frame = r_frame;
  assign beat_slot = r_slot;

  // A starting walk takes over the beats prefetched for its own command, with
  // the result of a read that returns in the same cycle
  always_comb begin
    start_held = held[start_ns][start_frame];
    for (int half = 0; half < 2; half++) begin
      start_state[half] = start_held.state[half];
      if (r_take && !r_to_window && r_ns == start_ns && r_frame == start_frame && r_slot == 1'(half))
        start_state[half] = r_state;
    end
    start_hit = start_held.tag == start_tag;
  end

  assign free_next_ids = free_ids - IdCountW'(walk_load || prefetch_load) + IdCountW'(r_take);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_busy   <= '0;
      id_drop   <= '0;
      id_slot   <= '0;
      free_ids  <= IdCountW'(Ids);
      spare_ids <= Ids > ReserveIds + 1;
      for (int id = 0; id < int'(Ids); id++) begin
        id_ns[id]    <= '0;
        id_frame[id] <= '0;
      end
    end else begin
      free_ids  <= free_next_ids;
      spare_ids <= 32'(free_next_ids) > ReserveIds + 1;
      if (r_take) begin
        id_busy[r_index] <= 1'b0;
        id_drop[r_index] <= 1'b0;
      end
      for (int half = 0; half < 2; half++) begin
        if (start_take && !start_hit && start_state[half] == SglBeatWait)
          id_drop[start_held.id[half]] <= 1'b1;
      end
      if (walk_load) begin
        id_busy[free_id]  <= 1'b1;
        id_ns[free_id]    <= fetch_ns;
        id_frame[free_id] <= walk_frame[fetch_ns];
        id_slot[free_id]  <= fetch_slot;
      end
      if (prefetch_load) begin
        id_busy[free_id]  <= 1'b1;
        id_ns[free_id]    <= offer_ns;
        id_frame[free_id] <= prefetch.frame;
        id_slot[free_id]  <= offer_half;
      end
    end
  end

  // Reads in flight per namespace
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int ns = 0; ns < int'(Cfg.NumNs); ns++) ns_reads[ns] <= '0;
    end else begin
      for (int ns = 0; ns < int'(Cfg.NumNs); ns++) begin
        logic issued;
        logic returned;
        issued = (walk_load && fetch_ns == ns_index_t'(ns)) ||
            (prefetch_load && offer_ns == ns_index_t'(ns));
        returned = r_take && r_ns == ns_index_t'(ns);
        ns_reads[ns] <= ns_reads[ns] + ns_reads_t'(issued) - ns_reads_t'(returned);
      end
    end
  end

  // Window of the running walk. A slot is emptied when the position leaves
  // its beat, and both when a segment of the list is followed or the walk
  // ends. A walk that starts finds both slots empty.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int ns = 0; ns < int'(Cfg.NumNs); ns++) begin
        walk_frame[ns] <= '0;
        window[ns][0]  <= SglBeatEmpty;
        window[ns][1]  <= SglBeatEmpty;
      end
    end else begin
      if (free_beat) window[free_ns][free_slot] <= SglBeatEmpty;
      if (clear) begin
        window[clear_ns][0] <= SglBeatEmpty;
        window[clear_ns][1] <= SglBeatEmpty;
      end
      if (walk_load) window[fetch_ns][fetch_slot] <= SglBeatWait;
      if (r_take && r_to_window) window[r_ns][r_slot] <= r_drop ? SglBeatEmpty : r_state;
      if (start_take) begin
        walk_frame[start_ns] <= start_frame;
        // Another command's read still out keeps its slot busy until the
        // beat has been dropped
        for (int half = 0; half < 2; half++) begin
          if (start_hit || start_state[half] == SglBeatWait)
            window[start_ns][half] <= start_state[half];
        end
      end
    end
  end

  // Beats held for later walks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int ns = 0; ns < int'(Cfg.NumNs); ns++) begin
        for (int frame = 0; frame < int'(SglWalkFrames); frame++) held[ns][frame] <= '0;
      end
    end else begin
      if (r_take && !r_to_window) held[r_ns][r_frame].state[r_slot] <= r_state;

      // A beat of another command left in the window is dropped
      if (prefetch_load) begin
        if (offer_tag != prefetch.tag) held[offer_ns][prefetch.frame].state <= beat_pair_t'(0);
        held[offer_ns][prefetch.frame].state[offer_half] <= SglBeatWait;
        held[offer_ns][prefetch.frame].tag               <= prefetch.tag;
        held[offer_ns][prefetch.frame].id[offer_half]    <= free_id;
      end
      if (start_take) held[start_ns][start_frame].state <= beat_pair_t'(0);
    end
  end

  assign reads_idle = id_busy == '0 && !ar_valid;

`ifndef SYNTHESIS
  // Ports
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid && !ar_ready |=> ar_valid && $stable(
      ar
  ))
  else $error("list read withdrawn before it was accepted");
  assert property (@(posedge clk) disable iff (!rst_n)
      r_take |-> 32'(r.id - FirstId) < Ids && id_busy[r_index])
  else $error("list beat on an ID with no read in flight");
  assert property (@(posedge clk) disable iff (!rst_n) r_take |-> r.last)
  else $error("list read of more than one beat");
  assert property (@(posedge clk) disable iff (!rst_n) prefetch_valid |-> prefetch.addr[2:0] == '0)
  else $error("prefetch of a list that is not qword aligned");

  // Windows
  assert property (@(posedge clk) disable iff (!rst_n)
      r_take && r_to_window |-> window[r_ns][r_slot] == SglBeatWait)
  else $error("list beat for a window slot that waits for none");
  assert property (@(posedge clk) disable iff (!rst_n)
      r_take && !r_to_window |-> held[r_ns][r_frame].state[r_slot] == SglBeatWait && !r_drop)
  else $error("list beat for a held beat that waits for none");
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_load |-> window[fetch_ns][fetch_slot] == SglBeatEmpty)
  else $error("list read into a window slot in use");
  assert property (@(posedge clk) disable iff (!rst_n)
      clear |-> window[clear_ns][0] != SglBeatWait && window[clear_ns][1] != SglBeatWait)
  else $error("window cleared with a list read in flight");
  assert property (@(posedge clk) disable iff (!rst_n)
      start_take |-> !active[start_ns] && window[start_ns][0] == SglBeatEmpty &&
      window[start_ns][1] == SglBeatEmpty)
  else $error("walk started on a window in use");
  assert property (@(posedge clk) disable iff (!rst_n) !(walk_load && prefetch_load))
  else $error("walk read and prefetch loaded together");

  // Read IDs
  assert property (@(posedge clk) disable iff (!rst_n) free_ids == IdCountW'($countones(~id_busy)))
  else $error("free read ID count out of step");
  assert property (@(posedge clk) disable iff (!rst_n) spare_ids == (32'(free_ids) > ReserveIds + 1))
  else $error("spare read ID flag out of step");
  assert property (@(posedge clk) disable iff (!rst_n)
      (walk_load && ns_reads[fetch_ns] != '0) || (prefetch_load && ns_reads[offer_ns] != '0) |->
      32'(free_ids) > ReserveIds + 1)
  else $error("second list read of a namespace took a reserved ID");
  for (genvar ns = 0; ns < int'(Cfg.NumNs); ns++) begin : g_ns_checks
    assert property (@(posedge clk) disable iff (!rst_n) ns_reads[ns] <= ns_reads_t'(2))
    else $error("namespace with more than two list reads in flight");
  end
`endif

endmodule
