// MSHRs of the metadata cache with the requests queued behind them, the fill
// buffers and the DRAM read channels. The compare stage allocates, appends to
// and retires MSHRs; this module offers the internal ops (replay, fill, victim
// retry) to the issue stage and fetches lines by MSHR number. A miss of a
// domain at its cap is parked and later promoted once the domain is below it.
module cbg_meta_cache_mshr
  import cbg_pkg::*;
  import cbg_meta_cache_pkg::*;
#(
    parameter cbg_cfg_t Cfg = CbgCfgFull,
    parameter type op_t = logic,
    parameter type daxi_ar_t = cbg_pkg::daxi_ar_t,
    parameter type daxi_r_t = cbg_pkg::daxi_r_t,
    localparam int unsigned Ways = Cfg.CacheWays,
    localparam int unsigned Sets = Cfg.CacheBytes / LineBytes / Ways,
    localparam int unsigned SetW = $clog2(Sets),
    localparam int unsigned WayW = $clog2(Ways),
    localparam int unsigned NumMshrs = Cfg.NumMshrs,
    localparam int unsigned MshrW = $clog2(NumMshrs),
    localparam int unsigned Entries = 2 * NumMshrs,
    localparam int unsigned EntryW = $clog2(Entries),
    localparam int unsigned MshrCountW = $clog2(NumMshrs + 1),
    localparam int unsigned EntryCountW = $clog2(Entries + 1)
) (
    input logic clk,
    input logic rst_n,
    input dom_cfg_t dom_cfg[Cfg.NumDomains],

    // Internal ops offered to the issue stage
    input  logic       [McNumClients-1:0] rsp_credit,
    input  logic                          wb_reserve_ok,
    output logic                          replay_any,
    output logic       [       MshrW-1:0] replay_index,
    output logic       [      EntryW-1:0] replay_entry,
    output logic                          replay_client,
    output logic       [             7:0] replay_id,
    output mc_op_e                        replay_request,
    output logic                          replay_error,
    input  logic                          replay_go,
    output logic                          fill_any,
    output logic       [       MshrW-1:0] fill_index,
    output logic                          fill_error,
    input  logic                          fill_go,
    output logic                          victim_any,
    output logic       [       MshrW-1:0] victim_index,
    output logic                          victim_write,
    input  logic                          victim_go,
    output line_addr_t                    issue_line,
    output dom_t                          issue_domain,
    output line_t                         entry_rd_data,
    output line_t                         fill_data,

    // Compare stage
    input  logic             s2_valid,
    input  op_t              s2_op,
    input  line_t            s2_wdata,
    input  logic             s2_alloc,
    input  logic             s2_park,
    input  logic             s2_append,
    input  logic             s2_place,
    input  logic             s2_retire,
    input  logic  [WayW-1:0] victim_way,
    output logic             match_any,
    output logic  [Ways-1:0] busy_ways,
    output logic             mshr_free_any,
    output logic             entry_free_any,
    output logic  [WayW-1:0] s2_mshr_way,
    output logic             s2_mshr_has_way,
    output logic             s2_entry_last,
    output logic             s2_at_cap,
    output logic  [WayW-1:0] match_way,
    output logic             match_has_way,

    // Occupancy
    output logic [ MshrCountW-1:0] mshr_used,
    output logic [EntryCountW-1:0] entry_used,
    output logic [EntryCountW-1:0] sync_entries,
    output logic [ MshrCountW-1:0] domain_held [Cfg.NumDomains],

    // Write-back slots
    input logic [WbSlots-1:0] wb_probe_match,
    input logic               wb_done_valid,
    input logic [    WbW-1:0] wb_done_slot,

    // DRAM reads
    output logic     dram_ar_valid,
    input  logic     dram_ar_ready,
    output daxi_ar_t dram_ar,
    input  logic     dram_r_valid,
    input  logic     dram_r_ready,
    input  daxi_r_t  dram_r,
    output logic     fill_error_beat
);

  localparam int unsigned NumDomains = Cfg.NumDomains;

  typedef logic [MshrW-1:0] mshr_t;
  typedef logic [EntryW-1:0] entry_t;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  logic        [  NumMshrs-1:0] mshr_valid;
  mshr_state_e                  mshr_state          [  NumMshrs];
  line_addr_t                   mshr_line           [  NumMshrs];
  dom_t                         mshr_domain         [  NumMshrs];
  logic        [      WayW-1:0] mshr_way            [  NumMshrs];
  logic        [  NumMshrs-1:0] mshr_has_way;
  logic        [  NumMshrs-1:0] mshr_write_first;
  logic        [  NumMshrs-1:0] mshr_ar_sent;
  logic        [  NumMshrs-1:0] mshr_beat;
  logic        [  NumMshrs-1:0] mshr_filled;
  logic        [  NumMshrs-1:0] mshr_error;
  logic        [  NumMshrs-1:0] mshr_retry;
  logic        [   WbSlots-1:0] mshr_wb_wait        [  NumMshrs];
  entry_t                       mshr_tail           [  NumMshrs];
  entry_t                       mshr_issue          [  NumMshrs];
  logic        [  NumMshrs-1:0] mshr_issue_valid;
  logic        [MshrCountW-1:0] domain_active       [NumDomains];
  logic        [MshrCountW-1:0] domain_parked       [NumDomains];

  logic        [   Entries-1:0] entry_valid;
  logic        [   Entries-1:0] entry_client;
  logic        [           7:0] entry_id            [   Entries];
  mc_op_e                       entry_request       [   Entries];
  entry_t                       entry_next          [   Entries];
  logic        [   Entries-1:0] entry_has_next;
  logic        [   Entries-1:0] entry_sync;

  mshr_t                        mshr_free_index;
  mshr_t                        match_index;
  logic        [  NumMshrs-1:0] mshr_match;
  entry_t                       entry_free_index;
  mshr_t                        r_mshr;
  logic                         r_fire;

  // ---------------------------------------------------------------------------
  // Internal op requests
  // ---------------------------------------------------------------------------

  logic        [  NumMshrs-1:0] replay_request_vec;
  logic        [  NumMshrs-1:0] fill_request_vec;
  logic        [  NumMshrs-1:0] victim_request_vec;
  logic        [  NumMshrs-1:0] fetch_request_vec;
  logic        [  NumMshrs-1:0] promote_request_vec;
  logic        [  NumMshrs-1:0] replay_grant;
  logic        [  NumMshrs-1:0] fill_grant;
  logic        [  NumMshrs-1:0] victim_grant;
  logic        [  NumMshrs-1:0] fetch_grant;
  logic        [  NumMshrs-1:0] promote_grant;
  logic                         fetch_any;
  mshr_t                        fetch_index;
  logic                         promote_any;
  mshr_t                        promote_index;

  // A queued write-back only goes out when a write-back slot is sure to be left
  // for it in the compare stage, which cannot wait.
  always_comb begin
    for (int m = 0; m < NumMshrs; m++) begin
      dom_t domain;
      logic [5:0] cap;
      domain = mshr_domain[m];
      cap = dom_cfg[domain].mshr_cap;
      replay_request_vec[m] = mshr_valid[m] && mshr_state[m] == MshrDrain && mshr_issue_valid[m] &&
          rsp_credit[entry_client[mshr_issue[m]]] &&
          (!entry_sync[mshr_issue[m]] || wb_reserve_ok);
      fill_request_vec[m] = mshr_valid[m] && mshr_state[m] == MshrFetch && mshr_filled[m];
      victim_request_vec[m] = mshr_valid[m] && mshr_state[m] == MshrWaitWay && mshr_retry[m];
      fetch_request_vec[m] = mshr_valid[m] && mshr_state[m] == MshrFetch && !mshr_ar_sent[m] &&
          mshr_wb_wait[m] == '0;
      promote_request_vec[m] = mshr_valid[m] && mshr_state[m] == MshrParked &&
          (cap == '0 || 32'(domain_active[domain]) < 32'(cap));
    end
  end

  cbg_rr_arb #(
      .Requesters(NumMshrs)
  ) u_replay_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(replay_request_vec),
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
      .req(fill_request_vec),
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
      .req(victim_request_vec),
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
      .req(fetch_request_vec),
      .hold(1'b0),
      .accept(dram_ar_ready),
      .gnt_valid(fetch_any),
      .gnt(fetch_grant),
      .gnt_index(fetch_index)
  );

  cbg_rr_arb #(
      .Requesters(NumMshrs)
  ) u_promote_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(promote_request_vec),
      .hold(1'b0),
      .accept(promote_any),
      .gnt_valid(promote_any),
      .gnt(promote_grant),
      .gnt_index(promote_index)
  );

  // Fields of the op the issue stage picks
  assign replay_entry   = mshr_issue[replay_index];
  assign replay_client  = entry_client[replay_entry];
  assign replay_id      = entry_id[replay_entry];
  assign replay_request = entry_request[replay_entry];
  assign replay_error   = mshr_error[replay_index];
  assign fill_error     = mshr_error[fill_index];
  assign victim_write   = mshr_write_first[victim_index];

  always_comb begin
    mshr_t index;
    index = victim_index;
    if (replay_go) index = replay_index;
    else if (fill_go) index = fill_index;
    issue_line   = mshr_line[index];
    issue_domain = mshr_domain[index];
  end

  // ---------------------------------------------------------------------------
  // Lookups for the compare stage
  // ---------------------------------------------------------------------------

  always_comb begin
    mshr_match  = '0;
    match_index = '0;
    busy_ways   = '0;
    for (int m = 0; m < NumMshrs; m++) begin
      mshr_match[m] = mshr_valid[m] && mshr_line[m] == s2_op.line;
      if (mshr_match[m]) match_index = match_index | MshrW'(m);
      if (mshr_valid[m] && mshr_has_way[m] && mshr_line[m][SetW-1:0] == s2_op.line[SetW-1:0]) begin
        busy_ways[mshr_way[m]] = 1'b1;
      end
    end
    match_any = mshr_match != '0;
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
  end

  // A new miss parks while its domain is at its cap or has older misses parked,
  // so that parked lines are promoted in turn and never overtaken.
  always_comb begin
    logic [5:0] cap;
    cap = dom_cfg[s2_op.domain].mshr_cap;
    s2_at_cap = cap != '0 &&
        (32'(domain_active[s2_op.domain]) >= 32'(cap) || domain_parked[s2_op.domain] != '0);
  end

  assign s2_mshr_way     = mshr_way[s2_op.mshr];
  assign s2_mshr_has_way = mshr_has_way[s2_op.mshr];
  assign s2_entry_last   = !entry_has_next[s2_op.entry];
  assign match_way       = mshr_way[match_index];
  assign match_has_way   = mshr_has_way[match_index];

  always_comb begin
    for (int domain = 0; domain < NumDomains; domain++) begin
      domain_held[domain] = domain_active[domain] + domain_parked[domain];
    end
  end

  always_comb begin
    sync_entries = '0;
    for (int entry = 0; entry < Entries; entry++) begin
      sync_entries = sync_entries + EntryCountW'(entry_valid[entry] && entry_sync[entry]);
    end
  end

  // ---------------------------------------------------------------------------
  // MSHR and queue updates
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
      for (int domain = 0; domain < NumDomains; domain++) begin
        domain_active[domain] <= '0;
        domain_parked[domain] <= '0;
      end
      entry_valid    <= '0;
      entry_client   <= '0;
      entry_sync     <= '0;
      entry_has_next <= '0;
      entry_used     <= '0;
      for (int entry = 0; entry < Entries; entry++) begin
        entry_id[entry]      <= '0;
        entry_request[entry] <= McRead;
        entry_next[entry]    <= '0;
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
        if (wb_done_valid) mshr_wb_wait[m][wb_done_slot] <= 1'b0;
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

      // Parked miss whose domain is below its cap again
      if (promote_any) begin
        mshr_state[promote_index] <= MshrWaitWay;
        mshr_retry[promote_index] <= 1'b1;
      end

      // New miss
      if (s2_alloc) begin
        mshr_valid[mshr_free_index]       <= 1'b1;
        mshr_state[mshr_free_index]       <= s2_park ? MshrParked : MshrWaitWay;
        mshr_line[mshr_free_index]        <= s2_op.line;
        mshr_domain[mshr_free_index]      <= s2_op.domain;
        mshr_has_way[mshr_free_index]     <= 1'b0;
        mshr_write_first[mshr_free_index] <= s2_op.request == McWrite;
        mshr_ar_sent[mshr_free_index]     <= 1'b0;
        mshr_beat[mshr_free_index]        <= 1'b0;
        mshr_filled[mshr_free_index]      <= 1'b0;
        mshr_error[mshr_free_index]       <= 1'b0;
        mshr_retry[mshr_free_index]       <= wb_done_valid;
        mshr_wb_wait[mshr_free_index]     <= wb_probe_match;
        mshr_tail[mshr_free_index]        <= entry_free_index;
        mshr_issue[mshr_free_index]       <= entry_free_index;
        mshr_issue_valid[mshr_free_index] <= 1'b1;
        mshr_used                         <= mshr_used + 1'b1;
      end

      // Way taken, by a new miss or a retry
      if (s2_place) begin
        mshr_has_way[new_mshr] <= 1'b1;
        mshr_way[new_mshr]     <= victim_way;
        mshr_state[new_mshr]   <= s2_op.request == McWrite ? MshrDrain : MshrFetch;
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
        entry_request[entry_free_index]  <= s2_op.request;
        entry_sync[entry_free_index]     <= s2_op.request == McWriteBack;
        entry_has_next[entry_free_index] <= 1'b0;
        entry_used                       <= entry_used + 1'b1;
      end

      // Replayed request done, and the MSHR with its last one
      if (s2_valid && s2_op.op == OpReplay) begin
        entry_valid[s2_op.entry] <= 1'b0;
        entry_used               <= entry_used - 1'b1;
        if (s2_retire) begin
          mshr_valid[s2_op.mshr]       <= 1'b0;
          mshr_has_way[s2_op.mshr]     <= 1'b0;
          mshr_issue_valid[s2_op.mshr] <= 1'b0;
          mshr_used                    <= mshr_used - 1'b1;
        end
      end

      // Per-domain counts, which several events can move in one cycle
      for (int domain = 0; domain < NumDomains; domain++) begin
        logic active_up;
        logic active_down;
        logic parked_up;
        logic parked_down;
        active_up = (s2_alloc && !s2_park && s2_op.domain == dom_t'(domain)) ||
            (promote_any && mshr_domain[promote_index] == dom_t'(domain));
        active_down = s2_retire && mshr_domain[s2_op.mshr] == dom_t'(domain);
        parked_up = s2_alloc && s2_park && s2_op.domain == dom_t'(domain);
        parked_down = promote_any && mshr_domain[promote_index] == dom_t'(domain);
        domain_active[domain] <= domain_active[domain] + MshrCountW'(active_up) -
            MshrCountW'(active_down);
        domain_parked[domain] <= domain_parked[domain] + MshrCountW'(parked_up) -
            MshrCountW'(parked_down);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Queued write data and fill data
  // ---------------------------------------------------------------------------

  logic [DramDataW-1:0] fill_low;
  logic [DramDataW-1:0] fill_high;

  cbg_ram_1r1w #(
      .Depth(Entries),
      .Width(LineW),
      .OutputReg(1'b1)
  ) u_entry_data (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(s2_alloc || s2_append),
      .wr_addr(entry_free_index),
      .wr_data(s2_wdata),
      .rd_en(replay_go),
      .rd_addr(replay_entry),
      .rd_data(entry_rd_data)
  );

  // Fill data, one half line per beat
  assign r_mshr = dram_r.id[MshrW-1:0];
  assign r_fire = dram_r_valid && dram_r_ready;
  assign fill_error_beat = r_fire && dram_r.resp != 2'b00;
  assign fill_data = {fill_high, fill_low};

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

  // DRAM reads
  always_comb begin
    dram_ar      = '0;
    dram_ar.id   = $bits(dram_ar.id)'(fetch_index);
    dram_ar.addr = {mshr_line[fetch_index], OffsetW'(0)};
    dram_ar.len  = 8'd1;
  end

  assign dram_ar_valid = fetch_any;

  logic unused_grants;
  assign unused_grants = ^{dram_r.last, s2_op.error, replay_grant, fill_grant, victim_grant,
      fetch_grant, promote_grant};

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) dram_ar_valid && !dram_ar_ready |=> dram_ar_valid && $stable(
      dram_ar
  ))
  else $error("AR changed before it was accepted");
  assert property (@(posedge clk) disable iff (!rst_n)
      dram_r_valid |-> mshr_valid[r_mshr] && mshr_state[r_mshr] == MshrFetch && mshr_ar_sent[r_mshr] && !mshr_filled[r_mshr])
  else $error("R beat for an MSHR with no read outstanding");
  assert property (@(posedge clk) disable iff (!rst_n) dram_r_valid |-> dram_r.last == mshr_beat[r_mshr])
  else $error("R burst is not two beats");
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(mshr_match))
  else $error("two MSHRs for one line");
  assert property (@(posedge clk) disable iff (!rst_n) s2_alloc |-> mshr_free_any && entry_free_any)
  else $error("miss admitted without an MSHR or queue entry");
  assert property (@(posedge clk) disable iff (!rst_n) s2_append |-> entry_free_any)
  else $error("secondary admitted without a queue entry");
  assert property (@(posedge clk) disable iff (!rst_n) s2_place |-> !(s2_alloc && s2_park))
  else $error("parked miss placed");
  assert property (@(posedge clk) disable iff (!rst_n) 32'(mshr_used) == $countones(mshr_valid))
  else $error("MSHR count out of step");
  assert property (@(posedge clk) disable iff (!rst_n) 32'(entry_used) == $countones(entry_valid))
  else $error("entry count out of step");
`endif

endmodule
