// Write-back metadata cache in front of card DRAM for the index and map_ref
// clients. Every access, internal or from a client, passes one pipeline (tag
// read, compare, data access), so accesses to one line keep the order in which
// they entered it. A miss parks in an MSHR with later requests to its line
// queued behind it, and once the line is in place the queue is replayed through
// the pipeline while hits to other lines keep flowing.
module cbg_meta_cache
  import cbg_pkg::*;
#(
    parameter cbg_cfg_t Cfg = CbgCfgFull,
    parameter type mc_req_t = cbg_pkg::mc_req_t,
    parameter type mc_rsp_t = cbg_pkg::mc_rsp_t,
    parameter type daxi_ar_t = cbg_pkg::daxi_ar_t,
    parameter type daxi_r_t = cbg_pkg::daxi_r_t,
    parameter type daxi_aw_t = cbg_pkg::daxi_aw_t,
    parameter type daxi_w_t = cbg_pkg::daxi_w_t,
    parameter type daxi_b_t = cbg_pkg::daxi_b_t
) (
    input logic clk,
    input logic rst_n,
    input glb_cfg_t glb_cfg,
    input dom_cfg_t dom_cfg[Cfg.NumDomains],
    input logic req_valid[McNumClients],
    output logic req_ready[McNumClients],
    input mc_req_t req[McNumClients],
    output logic rsp_valid[McNumClients],
    input logic rsp_ready[McNumClients],
    output mc_rsp_t rsp[McNumClients],
    input logic clean_req,
    output logic clean_busy,
    output logic dram_ar_valid,
    input logic dram_ar_ready,
    output daxi_ar_t dram_ar,
    input logic dram_r_valid,
    output logic dram_r_ready,
    input daxi_r_t dram_r,
    output logic dram_aw_valid,
    input logic dram_aw_ready,
    output daxi_aw_t dram_aw,
    output logic dram_w_valid,
    input logic dram_w_ready,
    output daxi_w_t dram_w,
    input logic dram_b_valid,
    output logic dram_b_ready,
    input daxi_b_t dram_b,
    output logic idle,
    output event_t events
);

  localparam int unsigned Ways = Cfg.CacheWays;
  localparam int unsigned Sets = Cfg.CacheBytes / LineBytes / Ways;
  localparam int unsigned SetW = $clog2(Sets);
  localparam int unsigned WayW = $clog2(Ways);
  localparam int unsigned OffsetW = $clog2(LineBytes);
  localparam int unsigned LineAddrW = DramAddrW - OffsetW;
  localparam int unsigned TagWidth = LineAddrW - SetW;
  localparam int unsigned NumMshrs = Cfg.NumMshrs;
  localparam int unsigned MshrW = $clog2(NumMshrs);
  localparam int unsigned Entries = 2 * NumMshrs;
  localparam int unsigned EntryW = $clog2(Entries);
  localparam int unsigned WbSlots = 8;
  localparam int unsigned WbW = $clog2(WbSlots);
  localparam int unsigned RspDepth = 16;
  localparam int unsigned RspCountW = $clog2(RspDepth + 1);
  localparam int unsigned NumDomains = Cfg.NumDomains;
  localparam int unsigned MshrCountW = $clog2(NumMshrs + 1);
  localparam int unsigned EntryCountW = $clog2(Entries + 1);

  typedef logic [LineAddrW-1:0] line_addr_t;
  typedef logic [SetW-1:0] set_t;
  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [WayW-1:0] way_t;
  typedef logic [MshrW-1:0] mshr_t;
  typedef logic [EntryW-1:0] entry_t;
  typedef logic [WbW-1:0] wb_slot_t;
  typedef logic [Ways-1:0] way_vec_t;

  typedef struct packed {
    logic valid;
    logic dirty;
    tag_t tag;
  } tag_entry_t;

  typedef tag_entry_t [Ways-1:0] tag_set_t;

  typedef enum logic [2:0] {
    OpClient,
    OpReplay,
    OpFill,
    OpVictim,
    OpClean
  } op_e;

  typedef struct packed {
    op_e        op;
    logic       client;
    logic [7:0] id;
    logic       write;
    line_addr_t line;
    dom_t       domain;
    mshr_t      mshr;
    entry_t     entry;
    logic       error;
  } op_t;

  // Results carried from the compare stage to the response
  typedef struct packed {
    logic       counted;
    logic       client;
    logic       respond;
    logic [7:0] id;
    logic       write;
    logic       error;
    logic       capture;
    wb_slot_t   slot;
  } result_t;

  typedef enum logic [1:0] {
    MshrWaitWay,
    MshrFetch,
    MshrDrain
  } mshr_state_e;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  logic        [    NumMshrs-1:0] mshr_valid;
  mshr_state_e                    mshr_state       [    NumMshrs];
  line_addr_t                     mshr_line        [    NumMshrs];
  dom_t                           mshr_domain      [    NumMshrs];
  way_t                           mshr_way         [    NumMshrs];
  logic        [    NumMshrs-1:0] mshr_has_way;
  logic        [    NumMshrs-1:0] mshr_write_first;
  logic        [    NumMshrs-1:0] mshr_ar_sent;
  logic        [    NumMshrs-1:0] mshr_beat;
  logic        [    NumMshrs-1:0] mshr_filled;
  logic        [    NumMshrs-1:0] mshr_error;
  logic        [    NumMshrs-1:0] mshr_retry;
  logic        [     WbSlots-1:0] mshr_wb_wait     [    NumMshrs];
  entry_t                         mshr_tail        [    NumMshrs];
  entry_t                         mshr_issue       [    NumMshrs];
  logic        [    NumMshrs-1:0] mshr_issue_valid;
  logic        [  MshrCountW-1:0] mshr_used;
  logic        [  MshrCountW-1:0] domain_mshrs     [  NumDomains];

  logic        [     Entries-1:0] entry_valid;
  logic        [     Entries-1:0] entry_client;
  logic        [             7:0] entry_id         [     Entries];
  logic        [     Entries-1:0] entry_write;
  entry_t                         entry_next       [     Entries];
  logic        [     Entries-1:0] entry_has_next;
  logic        [ EntryCountW-1:0] entry_used;

  logic                           sweep_active;
  set_t                           sweep_set;
  way_t                           victim_pointer;
  logic                           client_priority;

  logic                           clean_active;
  logic                           clean_scanning;
  logic                           clean_in_flight;
  set_t                           clean_set;

  // ---------------------------------------------------------------------------
  // Pipeline registers
  // ---------------------------------------------------------------------------

  logic                           s0_valid;
  op_t                            s0_op;
  line_t                          s0_wdata;
  logic                           s1_valid;
  op_t                            s1_op;
  line_t                          s1_wdata;
  logic                           s2_valid;
  op_t                            s2_op;
  line_t                          s2_wdata;

  logic                           s3_valid;
  result_t                        s3_result;
  logic                           s3_data_en;
  logic                           s3_data_write;
  logic        [   SetW+WayW-1:0] s3_data_addr;
  line_t                          s3_data;
  logic                           s4_valid;
  result_t                        s4_result;
  logic                           s5_valid;
  result_t                        s5_result;

  // Tag writes of the last two cycles, which the tag read of the compare
  // stage cannot have seen yet
  logic        [             1:0] history_valid;
  set_t                           history_set      [           2];
  tag_set_t                       history_tags     [           2];

  // ---------------------------------------------------------------------------
  // Response queues and credits
  // ---------------------------------------------------------------------------

  logic        [McNumClients-1:0] rsp_push;
  mc_rsp_t                        rsp_data;
  logic        [   RspCountW-1:0] rsp_count        [McNumClients];
  logic        [McNumClients-1:0] rsp_push_ready;
  logic        [McNumClients-1:0] rsp_credit;
  logic        [             2:0] rsp_in_flight    [McNumClients];

  for (genvar client = 0; client < McNumClients; client++) begin : g_rsp
    cbg_fifo #(
        .payload_t(mc_rsp_t),
        .Depth(RspDepth)
    ) u_rsp_fifo (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(rsp_push[client]),
        .in_ready(rsp_push_ready[client]),
        .in_data(rsp_data),
        .out_valid(rsp_valid[client]),
        .out_ready(rsp_ready[client]),
        .out_data(rsp[client]),
        .count(rsp_count[client])
    );

    // Every client or replay op in flight may still answer this client
    always_comb begin
      rsp_in_flight[client] = '0;
      if (s1_valid && s1_op.op inside {OpClient, OpReplay} && s1_op.client == client) begin
        rsp_in_flight[client] = rsp_in_flight[client] + 1'b1;
      end
      if (s2_valid && s2_op.op inside {OpClient, OpReplay} && s2_op.client == client) begin
        rsp_in_flight[client] = rsp_in_flight[client] + 1'b1;
      end
      if (s3_valid && s3_result.counted && s3_result.client == client) begin
        rsp_in_flight[client] = rsp_in_flight[client] + 1'b1;
      end
      if (s4_valid && s4_result.counted && s4_result.client == client) begin
        rsp_in_flight[client] = rsp_in_flight[client] + 1'b1;
      end
      if (s5_valid && s5_result.counted && s5_result.client == client) begin
        rsp_in_flight[client] = rsp_in_flight[client] + 1'b1;
      end
      rsp_credit[client] = (32'(rsp_count[client]) + 32'(rsp_in_flight[client])) < RspDepth;
    end
  end

  // ---------------------------------------------------------------------------
  // Issue: internal ops first, then clients
  // ---------------------------------------------------------------------------

  logic   [    NumMshrs-1:0] replay_request;
  logic   [    NumMshrs-1:0] fill_request;
  logic   [    NumMshrs-1:0] victim_request;
  logic   [    NumMshrs-1:0] fetch_request;
  logic                      replay_any;
  logic                      fill_any;
  logic                      victim_any;
  logic                      fetch_any;
  mshr_t                     replay_index;
  mshr_t                     fill_index;
  mshr_t                     victim_index;
  mshr_t                     fetch_index;
  logic   [    NumMshrs-1:0] replay_grant;
  logic   [    NumMshrs-1:0] fill_grant;
  logic   [    NumMshrs-1:0] victim_grant;
  logic   [    NumMshrs-1:0] fetch_grant;
  logic                      replay_go;
  logic                      fill_go;
  logic                      victim_go;
  logic                      clean_go;
  logic                      clients_open;
  logic   [             1:0] pipe_clients;
  logic   [McNumClients-1:0] admit;
  logic   [McNumClients-1:0] take;
  entry_t                    replay_entry;

  always_comb begin
    for (int m = 0; m < NumMshrs; m++) begin
      replay_request[m] = mshr_valid[m] && mshr_state[m] == MshrDrain && mshr_issue_valid[m] &&
          rsp_credit[entry_client[mshr_issue[m]]];
      fill_request[m] = mshr_valid[m] && mshr_state[m] == MshrFetch && mshr_filled[m];
      victim_request[m] = mshr_valid[m] && mshr_state[m] == MshrWaitWay && mshr_retry[m];
      fetch_request[m] = mshr_valid[m] && mshr_state[m] == MshrFetch && !mshr_ar_sent[m] &&
          mshr_wb_wait[m] == '0;
    end
  end

  cbg_rr_arb #(
      .Requesters(NumMshrs)
  ) u_replay_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(replay_request),
      .hold(1'b0),
      .accept(replay_go),
      .gnt_valid(replay_any),
      .gnt(replay_grant),
      .gnt_index(replay_index)
  );

  cbg_rr_arb #(
      .Requesters(NumMshrs)
  ) u_fill_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(fill_request),
      .hold(1'b0),
      .accept(fill_go),
      .gnt_valid(fill_any),
      .gnt(fill_grant),
      .gnt_index(fill_index)
  );

  cbg_rr_arb #(
      .Requesters(NumMshrs)
  ) u_victim_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(victim_request),
      .hold(1'b0),
      .accept(victim_go),
      .gnt_valid(victim_any),
      .gnt(victim_grant),
      .gnt_index(victim_index)
  );

  cbg_rr_arb #(
      .Requesters(NumMshrs)
  ) u_fetch_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(fetch_request),
      .hold(1'b0),
      .accept(dram_ar_ready),
      .gnt_valid(fetch_any),
      .gnt(fetch_grant),
      .gnt_index(fetch_index)
  );

  assign replay_go = !sweep_active && replay_any;
  assign fill_go = !sweep_active && !replay_any && fill_any;
  assign victim_go = !sweep_active && !replay_any && !fill_any && victim_any;
  assign clean_go = !sweep_active && !replay_any && !fill_any && !victim_any &&
      clean_scanning && !clean_in_flight;
  assign clients_open = !sweep_active && !replay_any && !fill_any && !victim_any && !clean_go;
  assign replay_entry = mshr_issue[replay_index];

  // Client admission
  // A client op is let in only if an MSHR and a queue entry are left for it
  // even when every client op already in the pipeline turns out to miss, so
  // the compare stage never has to stall.
  assign pipe_clients = 2'(s1_valid && s1_op.op == OpClient) + 2'(s2_valid && s2_op.op == OpClient);

  always_comb begin
    for (int client = 0; client < McNumClients; client++) begin
      dom_t                  domain;
      logic [           5:0] cap;
      logic [MshrCountW+1:0] held;
      domain = req[client].domain;
      cap = dom_cfg[domain].mshr_cap;
      held = (MshrCountW + 2)'(domain_mshrs[domain]);
      if (s1_valid && s1_op.op == OpClient && s1_op.domain == domain) held = held + 1'b1;
      if (s2_valid && s2_op.op == OpClient && s2_op.domain == domain) held = held + 1'b1;
      admit[client] = clients_open && rsp_credit[client] &&
          (32'(mshr_used) + 32'(pipe_clients) < NumMshrs) &&
          (32'(entry_used) + 32'(pipe_clients) < Entries) &&
          (cap == '0 || 32'(held) < 32'(cap));
    end
  end

  // Ready of one port looks at the other port's valid, so that a lone
  // requester gets every cycle.
  assign req_ready[0] = admit[0] && (client_priority == 1'b0 || !(req_valid[1] && admit[1]));
  assign req_ready[1] = admit[1] && (client_priority == 1'b1 || !(req_valid[0] && admit[0]));

  always_comb begin
    for (int client = 0; client < McNumClients; client++) begin
      take[client] = req_valid[client] && req_ready[client];
    end
  end

  // Op formation
  always_comb begin
    s0_valid = 1'b0;
    s0_op    = '0;
    s0_wdata = '0;
    if (replay_go) begin
      s0_valid     = 1'b1;
      s0_op.op     = OpReplay;
      s0_op.client = entry_client[replay_entry];
      s0_op.id     = entry_id[replay_entry];
      s0_op.write  = entry_write[replay_entry];
      s0_op.line   = mshr_line[replay_index];
      s0_op.domain = mshr_domain[replay_index];
      s0_op.mshr   = replay_index;
      s0_op.entry  = replay_entry;
      s0_op.error  = mshr_error[replay_index];
    end else if (fill_go) begin
      s0_valid     = 1'b1;
      s0_op.op     = OpFill;
      s0_op.line   = mshr_line[fill_index];
      s0_op.domain = mshr_domain[fill_index];
      s0_op.mshr   = fill_index;
      s0_op.error  = mshr_error[fill_index];
    end else if (victim_go) begin
      s0_valid     = 1'b1;
      s0_op.op     = OpVictim;
      s0_op.write  = mshr_write_first[victim_index];
      s0_op.line   = mshr_line[victim_index];
      s0_op.domain = mshr_domain[victim_index];
      s0_op.mshr   = victim_index;
    end else if (clean_go) begin
      s0_valid   = 1'b1;
      s0_op.op   = OpClean;
      s0_op.line = LineAddrW'(clean_set);
    end else begin
      for (int client = 0; client < McNumClients; client++) begin
        if (take[client]) begin
          s0_valid     = 1'b1;
          s0_op.op     = OpClient;
          s0_op.client = client[0];
          s0_op.id     = req[client].id;
          s0_op.write  = req[client].op == McWrite;
          s0_op.line   = req[client].addr[DramAddrW-1:OffsetW];
          s0_op.domain = req[client].domain;
          s0_wdata     = req[client].wdata;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Arrays
  // ---------------------------------------------------------------------------

  logic                     tag_wr_en;
  set_t                     tag_wr_set;
  tag_set_t                 tag_wr_data;
  tag_set_t                 tag_rd_data;
  logic                     s2_tag_wr;
  tag_set_t                 s2_tag_new;
  line_t                    entry_rd_data;
  logic     [DramDataW-1:0] fill_low;
  logic     [DramDataW-1:0] fill_high;
  line_t                    data_rd_data;
  mshr_t                    r_mshr;
  logic                     r_fire;
  logic                     s2_entry_write;
  entry_t                   s2_new_entry;

  assign tag_wr_en   = sweep_active || s2_tag_wr;
  assign tag_wr_set  = sweep_active ? sweep_set : s2_op.line[SetW-1:0];
  assign tag_wr_data = sweep_active ? '0 : s2_tag_new;

  cbg_ram_1r1w #(
      .Depth(Sets),
      .Width($bits(tag_set_t)),
      .OutputReg(1'b1)
  ) u_tags (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(tag_wr_en),
      .wr_addr(tag_wr_set),
      .wr_data(tag_wr_data),
      .rd_en(s0_valid),
      .rd_addr(s0_op.line[SetW-1:0]),
      .rd_data(tag_rd_data)
  );

  cbg_ram_sp #(
      .Depth(Sets * Ways),
      .Width(LineW),
      .OutputReg(1'b1)
  ) u_data (
      .clk(clk),
      .rst_n(rst_n),
      .req(s3_valid && s3_data_en),
      .we(s3_data_write),
      .addr(s3_data_addr),
      .wr_data(s3_data),
      .rd_data(data_rd_data)
  );

  // Write data of queued requests
  cbg_ram_1r1w #(
      .Depth(Entries),
      .Width(LineW),
      .OutputReg(1'b1)
  ) u_entry_data (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(s2_entry_write),
      .wr_addr(s2_new_entry),
      .wr_data(s2_wdata),
      .rd_en(replay_go),
      .rd_addr(replay_entry),
      .rd_data(entry_rd_data)
  );

  // Fill data, one half line per beat
  assign r_mshr = dram_r.id[MshrW-1:0];
  assign r_fire = dram_r_valid && dram_r_ready;
  // DRAM responses are taken from the first clock edge after reset
  logic dram_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) dram_open <= 1'b0;
    else dram_open <= 1'b1;
  end

  assign dram_r_ready = dram_open;

  cbg_ram_1r1w #(
      .Depth(NumMshrs),
      .Width(DramDataW),
      .OutputReg(1'b1)
  ) u_fill_low (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(r_fire && !mshr_beat[r_mshr]),
      .wr_addr(r_mshr),
      .wr_data(dram_r.data),
      .rd_en(fill_go),
      .rd_addr(fill_index),
      .rd_data(fill_low)
  );

  cbg_ram_1r1w #(
      .Depth(NumMshrs),
      .Width(DramDataW),
      .OutputReg(1'b1)
  ) u_fill_high (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(r_fire && mshr_beat[r_mshr]),
      .wr_addr(r_mshr),
      .wr_data(dram_r.data),
      .rd_en(fill_go),
      .rd_addr(fill_index),
      .rd_data(fill_high)
  );

  // ---------------------------------------------------------------------------
  // Compare stage
  // ---------------------------------------------------------------------------

  set_t                      s2_set;
  tag_t                      s2_tag;
  tag_set_t                  s2_tags;
  way_vec_t                  hit_ways;
  logic                      hit;
  way_t                      hit_way;
  logic       [NumMshrs-1:0] mshr_match;
  logic                      match_any;
  mshr_t                     match_index;
  way_vec_t                  busy_ways;
  way_vec_t                  way_mask;
  way_vec_t                  candidates;
  way_vec_t                  empty_candidates;
  logic                      place_possible;
  way_t                      victim_way;
  logic                      victim_dirty;
  logic                      wb_free_any;
  wb_slot_t                  wb_free_slot;
  logic       [ WbSlots-1:0] wb_probe_match;
  logic       [ WbSlots-1:0] wb_busy;
  logic                      wb_done_valid;
  logic                      wb_done_error;
  logic                      mshr_free_any;
  mshr_t                     mshr_free_index;
  logic                      entry_free_any;
  entry_t                    entry_free_index;
  way_vec_t                  dirty_ways;
  way_t                      clean_way;

  // Outcome of the op in the compare stage
  logic                      s2_alloc;
  logic                      s2_append;
  logic                      s2_place;
  logic                      s2_retire;
  logic                      s2_wb_alloc;
  line_addr_t                s2_wb_line;
  logic                      s2_clean_done;
  logic                      s2_clean_more;
  logic                      s2_data_en;
  logic                      s2_data_write;
  way_t                      s2_data_way;
  line_t                     s2_data;
  result_t                   s2_result;

  assign s2_set = s2_op.line[SetW-1:0];
  assign s2_tag = s2_op.line[LineAddrW-1:SetW];

  always_comb begin
    s2_tags = tag_rd_data;
    if (history_valid[1] && history_set[1] == s2_set) s2_tags = history_tags[1];
    if (history_valid[0] && history_set[0] == s2_set) s2_tags = history_tags[0];
  end

  always_comb begin
    hit_ways = '0;
    hit_way  = '0;
    for (int way = 0; way < Ways; way++) begin
      hit_ways[way] = s2_tags[way].valid && s2_tags[way].tag == s2_tag;
      if (hit_ways[way]) hit_way = hit_way | WayW'(way);
    end
    hit = hit_ways != '0;
  end

  always_comb begin
    mshr_match  = '0;
    match_index = '0;
    busy_ways   = '0;
    for (int m = 0; m < NumMshrs; m++) begin
      mshr_match[m] = mshr_valid[m] && mshr_line[m] == s2_op.line;
      if (mshr_match[m]) match_index = match_index | MshrW'(m);
      if (mshr_valid[m] && mshr_has_way[m] && mshr_line[m][SetW-1:0] == s2_set) begin
        busy_ways[mshr_way[m]] = 1'b1;
      end
    end
    match_any = mshr_match != '0;
  end

  // Victim choice
  // Empty ways go first, then a rotating pointer picks among the free ones.
  always_comb begin
    logic [2*Ways-1:0] doubled;
    logic              found;
    way_mask = dom_cfg[s2_op.domain].way_mask[Ways-1:0];
    if (way_mask == '0) way_mask = '1;
    candidates = way_mask & ~busy_ways;
    for (int way = 0; way < Ways; way++) begin
      empty_candidates[way] = candidates[way] && !s2_tags[way].valid;
    end
    victim_way = '0;
    found = 1'b0;
    doubled = {candidates, candidates} >> victim_pointer;
    for (int way = Ways - 1; way >= 0; way--) begin
      if (doubled[way]) victim_way = WayW'(way) + victim_pointer;
    end
    for (int way = Ways - 1; way >= 0; way--) begin
      if (empty_candidates[way]) begin
        victim_way = WayW'(way);
        found = 1'b1;
      end
    end
    victim_dirty   = !found && s2_tags[victim_way].valid && s2_tags[victim_way].dirty;
    place_possible = candidates != '0 && (!victim_dirty || wb_free_any);
  end

  always_comb begin
    mshr_free_any   = 1'b0;
    mshr_free_index = '0;
    for (int m = NumMshrs - 1; m >= 0; m--) begin
      if (!mshr_valid[m]) begin
        mshr_free_any   = 1'b1;
        mshr_free_index = MshrW'(m);
      end
    end
    entry_free_any   = 1'b0;
    entry_free_index = '0;
    for (int entry = Entries - 1; entry >= 0; entry--) begin
      if (!entry_valid[entry]) begin
        entry_free_any   = 1'b1;
        entry_free_index = EntryW'(entry);
      end
    end
    for (int way = 0; way < Ways; way++) begin
      dirty_ways[way] = s2_tags[way].valid && s2_tags[way].dirty;
    end
    clean_way = '0;
    for (int way = Ways - 1; way >= 0; way--) begin
      if (dirty_ways[way]) clean_way = WayW'(way);
    end
  end

  always_comb begin
    s2_alloc         = 1'b0;
    s2_append        = 1'b0;
    s2_place         = 1'b0;
    s2_retire        = 1'b0;
    s2_wb_alloc      = 1'b0;
    s2_wb_line       = {s2_tags[victim_way].tag, s2_set};
    s2_clean_done    = 1'b0;
    s2_clean_more    = 1'b0;
    s2_tag_wr        = 1'b0;
    s2_tag_new       = s2_tags;
    s2_data_en       = 1'b0;
    s2_data_write    = 1'b0;
    s2_data_way      = victim_way;
    s2_data          = s2_wdata;
    s2_result        = '0;
    s2_result.client = s2_op.client;
    s2_result.id     = s2_op.id;
    s2_result.write  = s2_op.write;
    s2_result.error  = s2_op.error;
    s2_result.slot   = wb_free_slot;
    s2_entry_write   = 1'b0;
    s2_new_entry     = entry_free_index;

    if (s2_valid) begin
      case (s2_op.op)
        OpClient: begin
          s2_result.counted = 1'b1;
          if (match_any) begin
            s2_append      = 1'b1;
            s2_entry_write = 1'b1;
          end else if (hit) begin
            s2_result.respond = 1'b1;
            s2_data_en = 1'b1;
            s2_data_way = hit_way;
            if (s2_op.write) begin
              s2_data_write = 1'b1;
              s2_tag_wr = 1'b1;
              s2_tag_new[hit_way].dirty = 1'b1;
            end
          end else begin
            s2_alloc       = 1'b1;
            s2_entry_write = 1'b1;
            s2_place       = place_possible;
          end
        end
        // A retry can be issued again before the previous one has placed the
        // line, so only the first to arrive may take a way.
        OpVictim: s2_place = place_possible && !mshr_has_way[s2_op.mshr];
        OpReplay: begin
          s2_result.counted = 1'b1;
          s2_result.respond = 1'b1;
          s2_retire = !entry_has_next[s2_op.entry];
          s2_data_way = mshr_way[s2_op.mshr];
          if (!s2_op.error) begin
            s2_data_en = 1'b1;
            if (s2_op.write) begin
              s2_data_write = 1'b1;
              s2_data = entry_rd_data;
              s2_tag_wr = 1'b1;
              s2_tag_new[mshr_way[s2_op.mshr]].dirty = 1'b1;
            end
          end
        end
        OpFill: begin
          s2_data_way = mshr_way[s2_op.mshr];
          s2_data = {fill_high, fill_low};
          if (s2_op.error) begin
            s2_tag_wr = 1'b1;
            s2_tag_new[mshr_way[s2_op.mshr]].valid = 1'b0;
          end else begin
            s2_data_en = 1'b1;
            s2_data_write = 1'b1;
          end
        end
        default: begin
          s2_clean_done = 1'b1;
          s2_data_way = clean_way;
          s2_wb_line = {s2_tags[clean_way].tag, s2_set};
          if (dirty_ways != '0) begin
            if (wb_free_any) begin
              s2_wb_alloc = 1'b1;
              s2_data_en = 1'b1;
              s2_result.capture = 1'b1;
              s2_tag_wr = 1'b1;
              s2_tag_new[clean_way].dirty = 1'b0;
              s2_clean_more = (dirty_ways & ~(way_vec_t'(1) << clean_way)) != '0;
            end else begin
              s2_clean_more = 1'b1;
            end
          end
        end
      endcase

      // Placing a line takes the victim way at once. A dirty victim is read
      // out in the same data slot.
      if (s2_place) begin
        s2_tag_wr = 1'b1;
        s2_tag_new[victim_way].valid = 1'b1;
        s2_tag_new[victim_way].dirty = 1'b0;
        s2_tag_new[victim_way].tag = s2_tag;
        if (victim_dirty) begin
          s2_wb_alloc = 1'b1;
          s2_data_en = 1'b1;
          s2_result.capture = 1'b1;
        end
      end
    end
  end

  cbg_meta_cache_wb #(
      .Slots(WbSlots),
      .LineAddrW(LineAddrW),
      .IdW(Cfg.DramIdW),
      .daxi_aw_t(daxi_aw_t),
      .daxi_w_t(daxi_w_t),
      .daxi_b_t(daxi_b_t)
  ) u_wb (
      .clk(clk),
      .rst_n(rst_n),
      .free_any(wb_free_any),
      .free_slot(wb_free_slot),
      .alloc_valid(s2_wb_alloc),
      .alloc_line(s2_wb_line),
      .capture_valid(s5_valid && s5_result.capture),
      .capture_slot(s5_result.slot),
      .capture_data(data_rd_data),
      .probe_line(s2_op.line),
      .probe_match(wb_probe_match),
      .busy(wb_busy),
      .done_valid(wb_done_valid),
      .done_error(wb_done_error),
      .aw_valid(dram_aw_valid),
      .aw_ready(dram_aw_ready),
      .aw(dram_aw),
      .w_valid(dram_w_valid),
      .w_ready(dram_w_ready),
      .w(dram_w),
      .b_valid(dram_b_valid),
      .b_ready(dram_b_ready),
      .b(dram_b)
  );

  // ---------------------------------------------------------------------------
  // Pipeline
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid       <= 1'b0;
      s2_valid       <= 1'b0;
      s3_valid       <= 1'b0;
      s4_valid       <= 1'b0;
      s5_valid       <= 1'b0;
      s1_op          <= '0;
      s2_op          <= '0;
      s3_result      <= '0;
      s4_result      <= '0;
      s5_result      <= '0;
      s3_data_en     <= 1'b0;
      s3_data_write  <= 1'b0;
      s3_data_addr   <= '0;
      history_valid  <= '0;
      history_set[0] <= '0;
      history_set[1] <= '0;
    end else begin
      s1_valid       <= s0_valid;
      s1_op          <= s0_op;
      s2_valid       <= s1_valid;
      s2_op          <= s1_op;
      s3_valid       <= s2_valid;
      s3_result      <= s2_result;
      s3_data_en     <= s2_data_en;
      s3_data_write  <= s2_data_write;
      s3_data_addr   <= {s2_set, s2_data_way};
      s4_valid       <= s3_valid;
      s4_result      <= s3_result;
      s5_valid       <= s4_valid;
      s5_result      <= s4_result;
      history_valid  <= {history_valid[0], s2_tag_wr};
      history_set[0] <= s2_set;
      history_set[1] <= history_set[0];
    end
  end

  always_ff @(posedge clk) begin
    s1_wdata        <= s0_wdata;
    s2_wdata        <= s1_wdata;
    s3_data         <= s2_data;
    history_tags[0] <= s2_tag_new;
    history_tags[1] <= history_tags[0];
  end

  // Responses
  always_comb begin
    rsp_data       = '0;
    rsp_data.id    = s5_result.id;
    rsp_data.op = s5_result.write ? McWrite : McRead;
    rsp_data.error = s5_result.error;
    rsp_data.rdata = (s5_result.write || s5_result.error) ? '0 : data_rd_data;
    for (int client = 0; client < McNumClients; client++) begin
      rsp_push[client] = s5_valid && s5_result.respond && s5_result.client == client[0];
    end
  end

  // ---------------------------------------------------------------------------
  // MSHRs and queued requests
  // ---------------------------------------------------------------------------

  mshr_t new_mshr;
  assign new_mshr = s2_alloc ? mshr_free_index : s2_op.mshr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mshr_valid       <= '0;
      mshr_has_way     <= '0;
      mshr_write_first <= '0;
      mshr_ar_sent     <= '0;
      mshr_beat        <= '0;
      mshr_filled      <= '0;
      mshr_error       <= '0;
      mshr_retry       <= '0;
      mshr_issue_valid <= '0;
      mshr_used        <= '0;
      for (int m = 0; m < NumMshrs; m++) begin
        mshr_state[m]   <= MshrWaitWay;
        mshr_line[m]    <= '0;
        mshr_domain[m]  <= '0;
        mshr_way[m]     <= '0;
        mshr_wb_wait[m] <= '0;
        mshr_tail[m]    <= '0;
        mshr_issue[m]   <= '0;
      end
      for (int domain = 0; domain < NumDomains; domain++) domain_mshrs[domain] <= '0;
      entry_valid    <= '0;
      entry_client   <= '0;
      entry_write    <= '0;
      entry_has_next <= '0;
      entry_used     <= '0;
      for (int entry = 0; entry < Entries; entry++) begin
        entry_id[entry]   <= '0;
        entry_next[entry] <= '0;
      end
    end else begin
      // Fetch progress
      if (dram_ar_valid && dram_ar_ready) mshr_ar_sent[fetch_index] <= 1'b1;
      if (r_fire) begin
        mshr_beat[r_mshr] <= !mshr_beat[r_mshr];
        if (mshr_beat[r_mshr]) mshr_filled[r_mshr] <= 1'b1;
        if (dram_r.resp != 2'b00) mshr_error[r_mshr] <= 1'b1;
      end
      for (int m = 0; m < NumMshrs; m++) begin
        for (int slot = 0; slot < WbSlots; slot++) begin
          if (wb_done_valid && dram_b.id[WbW-1:0] == WbW'(slot)) mshr_wb_wait[m][slot] <= 1'b0;
        end
        if (wb_done_valid && mshr_state[m] == MshrWaitWay) mshr_retry[m] <= 1'b1;
        if (s2_retire && mshr_state[m] == MshrWaitWay &&
            mshr_line[m][SetW-1:0] == mshr_line[s2_op.mshr][SetW-1:0]) begin
          mshr_retry[m] <= 1'b1;
        end
      end

      // Issue side
      if (fill_go) mshr_state[fill_index] <= MshrDrain;
      if (victim_go) mshr_retry[victim_index] <= 1'b0;
      if (replay_go) begin
        if (s2_append && mshr_tail[match_index] == replay_entry && match_index == replay_index) begin
          mshr_issue[replay_index] <= entry_free_index;
        end else begin
          mshr_issue[replay_index]       <= entry_next[replay_entry];
          mshr_issue_valid[replay_index] <= entry_has_next[replay_entry];
        end
      end

      // New miss
      if (s2_alloc) begin
        mshr_valid[mshr_free_index]       <= 1'b1;
        mshr_state[mshr_free_index]       <= MshrWaitWay;
        mshr_line[mshr_free_index]        <= s2_op.line;
        mshr_domain[mshr_free_index]      <= s2_op.domain;
        mshr_has_way[mshr_free_index]     <= 1'b0;
        mshr_write_first[mshr_free_index] <= s2_op.write;
        mshr_ar_sent[mshr_free_index]     <= 1'b0;
        mshr_beat[mshr_free_index]        <= 1'b0;
        mshr_filled[mshr_free_index]      <= 1'b0;
        mshr_error[mshr_free_index]       <= 1'b0;
        mshr_retry[mshr_free_index]       <= wb_done_valid;
        mshr_wb_wait[mshr_free_index]     <= wb_probe_match;
        mshr_tail[mshr_free_index]        <= entry_free_index;
        mshr_issue[mshr_free_index]       <= entry_free_index;
        mshr_issue_valid[mshr_free_index] <= 1'b1;
        domain_mshrs[s2_op.domain]        <= domain_mshrs[s2_op.domain] + 1'b1;
        mshr_used                         <= mshr_used + 1'b1;
      end

      // Way taken, by a new miss or a retry
      if (s2_place) begin
        mshr_has_way[new_mshr] <= 1'b1;
        mshr_way[new_mshr]     <= victim_way;
        mshr_state[new_mshr]   <= s2_op.write ? MshrDrain : MshrFetch;
      end

      // Secondary miss
      if (s2_append) begin
        mshr_tail[match_index] <= entry_free_index;
        entry_next[mshr_tail[match_index]] <= entry_free_index;
        entry_has_next[mshr_tail[match_index]] <= 1'b1;
        if (!mshr_issue_valid[match_index]) begin
          mshr_issue[match_index]       <= entry_free_index;
          mshr_issue_valid[match_index] <= 1'b1;
        end
      end

      if (s2_alloc || s2_append) begin
        entry_valid[entry_free_index]    <= 1'b1;
        entry_client[entry_free_index]   <= s2_op.client;
        entry_id[entry_free_index]       <= s2_op.id;
        entry_write[entry_free_index]    <= s2_op.write;
        entry_has_next[entry_free_index] <= 1'b0;
        entry_used                       <= entry_used + 1'b1;
      end

      // Replayed request done, and the MSHR with its last one
      if (s2_valid && s2_op.op == OpReplay) begin
        entry_valid[s2_op.entry] <= 1'b0;
        entry_used               <= entry_used - 1'b1;
        if (s2_retire) begin
          mshr_valid[s2_op.mshr]                <= 1'b0;
          mshr_has_way[s2_op.mshr]              <= 1'b0;
          mshr_issue_valid[s2_op.mshr]          <= 1'b0;
          domain_mshrs[mshr_domain[s2_op.mshr]] <= domain_mshrs[mshr_domain[s2_op.mshr]] - 1'b1;
          mshr_used                             <= mshr_used - 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DRAM reads
  // ---------------------------------------------------------------------------

  always_comb begin
    dram_ar      = '0;
    dram_ar.id   = $bits(dram_ar.id)'(fetch_index);
    dram_ar.addr = {mshr_line[fetch_index], OffsetW'(0)};
    dram_ar.len  = 8'd1;
  end

  assign dram_ar_valid = fetch_any;

  // ---------------------------------------------------------------------------
  // Sweep, clean and housekeeping
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_active    <= 1'b1;
      sweep_set       <= '0;
      victim_pointer  <= '0;
      client_priority <= 1'b0;
      clean_active    <= 1'b0;
      clean_scanning  <= 1'b0;
      clean_in_flight <= 1'b0;
      clean_set       <= '0;
      clean_busy      <= 1'b0;
      idle            <= 1'b0;
      events          <= '0;
    end else begin
      if (sweep_active) begin
        sweep_set <= sweep_set + 1'b1;
        if (sweep_set == set_t'(Sets - 1)) sweep_active <= 1'b0;
      end
      victim_pointer <= victim_pointer + 1'b1;
      if (take[0]) client_priority <= 1'b1;
      if (take[1]) client_priority <= 1'b0;

      // Clean scan, one op per set in flight
      if (clean_go) clean_in_flight <= 1'b1;
      if (s2_clean_done) begin
        clean_in_flight <= 1'b0;
        // A scan restarted meanwhile must not move on from the op of the old scan
        if (!s2_clean_more && s2_set == clean_set) begin
          clean_set <= clean_set + 1'b1;
          if (clean_set == set_t'(Sets - 1)) clean_scanning <= 1'b0;
        end
      end
      if (clean_active && !clean_scanning && !clean_in_flight && wb_busy == '0 &&
          !(s3_valid || s4_valid || s5_valid)) begin
        clean_active <= 1'b0;
      end
      // A new request restarts the scan, so that lines dirtied in sets already
      // passed are caught as well.
      if (clean_req) begin
        clean_active   <= 1'b1;
        clean_scanning <= 1'b1;
        clean_set      <= '0;
      end
      clean_busy <= clean_req || clean_active;

      idle <= !sweep_active && mshr_valid == '0 && entry_valid == '0 && wb_busy == '0 &&
          !(s0_valid || s1_valid || s2_valid || s3_valid || s4_valid || s5_valid) &&
          rsp_count[0] == '0 && rsp_count[1] == '0 && !clean_active && !clean_req;

      events <= '0;
      events.dram_error <= (r_fire && dram_r.resp != 2'b00) || wb_done_error;
    end
  end

  // Signals kept only for assertions or unused by the cache
  logic unused_config;
  assign unused_config = ^{glb_cfg, dram_r.last, rsp_push_ready, replay_grant, fill_grant, victim_grant, fetch_grant};

`ifndef SYNTHESIS
  // Client handshakes
  for (genvar client = 0; client < McNumClients; client++) begin : g_client_checks
    assert property (@(posedge clk) disable iff (!rst_n) rsp_push[client] |-> rsp_push_ready[client])
    else $error("response queue overrun");
    assert property (@(posedge clk) disable iff (!rst_n) sweep_active |-> !req_ready[client])
    else $error("request taken during the tag sweep");
  end

  // DRAM handshakes and IDs
  assert property (@(posedge clk) disable iff (!rst_n) dram_ar_valid && !dram_ar_ready |=> dram_ar_valid && $stable(
      dram_ar
  ))
  else $error("AR changed before it was accepted");
  assert property (@(posedge clk) disable iff (!rst_n)
      dram_r_valid |-> mshr_valid[r_mshr] && mshr_state[r_mshr] == MshrFetch && mshr_ar_sent[r_mshr] && !mshr_filled[r_mshr])
  else $error("R beat for an MSHR with no read outstanding");
  assert property (@(posedge clk) disable iff (!rst_n) dram_r_valid |-> dram_r.last == mshr_beat[r_mshr])
  else $error("R burst is not two beats");

  // Pipeline invariants
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(hit_ways))
  else $error("line present in two ways");
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(mshr_match))
  else $error("two MSHRs for one line");
  assert property (@(posedge clk) disable iff (!rst_n) s2_alloc |-> mshr_free_any && entry_free_any)
  else $error("miss admitted without an MSHR or queue entry");
  assert property (@(posedge clk) disable iff (!rst_n) s2_append |-> entry_free_any)
  else $error("secondary admitted without a queue entry");
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid && s2_op.op == OpClient && match_any |-> !hit || !mshr_has_way[match_index] || mshr_way[match_index] == hit_way)
  else $error("line with an MSHR found in another way");
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid && s2_op.op == OpReplay && !s2_op.error |-> hit && hit_way == mshr_way[s2_op.mshr])
  else $error("replay does not find its line");
  assert property (@(posedge clk) disable iff (!rst_n) 32'(mshr_used) == $countones(mshr_valid))
  else $error("MSHR count out of step");
  assert property (@(posedge clk) disable iff (!rst_n) 32'(entry_used) == $countones(entry_valid))
  else $error("entry count out of step");
`endif

endmodule
