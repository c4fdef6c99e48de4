// Constant-time hold of task results. Per domain we keep exponential means
// (weight 1/64) of the digest-to-commit span of each class, and a result of a
// constant-time command is held until it has waited the slowest class's mean
// minus its own. Held results wait in one linked list per domain and class, so
// only list heads are checked. A domain keeps at most its share of the store,
// and beyond it the domain's oldest result is released early in place of the
// new one, so the input never waits for store space.
module cbg_cq_post_hold
  import cbg_pkg::*;
#(
    parameter cbg_cfg_t Cfg = CbgCfgFull,
    parameter type task_done_t = cbg_pkg::task_done_t,
    parameter int unsigned Entries = Cfg.NumTags
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  dom_cfg_t               dom_cfg       [Cfg.NumDomains],
    input  logic                   ct_seed_valid,
    input  dom_t                   ct_seed_domain,
    input  ct_class_e              ct_seed_class,
    input  logic                   in_valid,
    output logic                   in_ready,
    input  task_done_t             in_data,
    output logic                   out_valid,
    input  logic                   out_ready,
    output task_done_t             out_data,
    output logic                   held_valid,
    output logic       [HeldW-1:0] held_cycles,
    output logic                   early_valid,
    output dom_t                   early_domain,
    output logic                   busy
);

  // A list per domain and class value, so class CtNone leaves a quarter unused
  localparam int unsigned ListW = DomW + 2;
  localparam int unsigned NumLists = 1 << ListW;
  localparam int unsigned IndexW = $clog2(Entries);
  localparam int unsigned FracW = 6;
  localparam int unsigned MeanW = SpanW + FracW;

  typedef logic [ListW-1:0] list_t;
  typedef logic [IndexW-1:0] index_t;
  typedef logic [IndexW:0] count_t;
  typedef logic [HeldW-1:0] time_t;
  typedef logic [MeanW-1:0] mean_t;
  typedef logic [SpanW-1:0] span_t;

  // Next entry of a list, written into the link of the entry ahead of it
  typedef struct packed {
    index_t index;
    slot_t  slot;
    tag_t   tag;
    time_t  arrival;
  } link_t;

  function automatic list_t list_of(dom_t domain, ct_class_e ct_class);
    return {domain, ct_class};
  endfunction

  function automatic logic used_list(int unsigned list);
    return (list % 4) != 0 && (list / 4) < Cfg.NumDomains;
  endfunction

  // Ages stay far below half the time range, so the sign of the difference
  // orders two arrivals across a wrap of the time counter.
  function automatic logic earlier(time_t first, time_t second);
    time_t difference;
    difference = second - first;
    return !difference[HeldW-1];
  endfunction

  time_t now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) now <= '0;
    else now <= now + time_t'(1);
  end

  // ---------------------------------------------------------------------------
  // Input
  // ---------------------------------------------------------------------------

  logic       head_valid;
  logic       head_take;
  task_done_t head;
  list_t      head_list;
  logic       head_measured;
  logic       head_held;

  cbg_skid #(
      .payload_t(task_done_t)
  ) u_in_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_data(in_data),
      .out_valid(head_valid),
      .out_ready(head_take),
      .out_data(head)
  );

  // Failed chunks and chunks without a class are neither measured nor held
  logic [NumLists-1:0] hold_nonzero;

  assign head_list = list_of(head.domain, head.ct_class);
  assign head_measured = head.const_time && head.ct_class != CtNone && head.status == StsSuccess;
  assign head_held = head_measured && hold_nonzero[head_list];

  // ---------------------------------------------------------------------------
  // Running means
  // ---------------------------------------------------------------------------

  // A mean is held as 64 times its value in cycles
  mean_t mean         [NumLists];
  logic  update_valid;
  list_t update_list;
  span_t update_span;
  mean_t update_sum;
  list_t seed_list;

  assign seed_list = list_of(ct_seed_domain, ct_seed_class);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_valid <= 1'b0;
      update_list  <= '0;
      update_span  <= '0;
    end else begin
      update_valid <= head_take && head_measured;
      update_list  <= head_list;
      update_span  <= head.span;
    end
  end

  assign update_sum = mean[update_list] - (mean[update_list] >> FracW) + mean_t'(update_span);

  for (genvar list = 0; list < NumLists; list++) begin : g_mean
    if (used_list(list)) begin : g_used
      localparam int unsigned Domain = list / 4;
      localparam ct_class_e Class = ct_class_e'(list % 4);

      span_t seed;

      assign seed = (Class == CtUnique) ? dom_cfg[Domain].ct_seed_unique :
          (Class == CtDuplicate) ? dom_cfg[Domain].ct_seed_dup : dom_cfg[Domain].ct_seed_waited;

      // A seed written by firmware wins over a span measured in the same cycle
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mean[list] <= '0;
        end else if (ct_seed_valid && 32'(seed_list) == list) begin
          mean[list] <= mean_t'(seed) << FracW;
        end else if (update_valid && 32'(update_list) == list) begin
          mean[list] <= update_sum;
        end
      end
    end else begin : g_unused
      assign mean[list] = '0;
    end
  end

  // Hold of each class, two stages after its means
  span_t slowest[Cfg.NumDomains];
  span_t hold   [NumLists];

  for (genvar domain = 0; domain < Cfg.NumDomains; domain++) begin : g_slowest
    span_t unique_mean;
    span_t dup_mean;
    span_t waited_mean;
    span_t larger;

    assign unique_mean = span_t'(mean[4*domain+1] >> FracW);
    assign dup_mean = span_t'(mean[4*domain+2] >> FracW);
    assign waited_mean = span_t'(mean[4*domain+3] >> FracW);
    assign larger = (unique_mean > dup_mean) ? unique_mean : dup_mean;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) slowest[domain] <= '0;
      else slowest[domain] <= (larger > waited_mean) ? larger : waited_mean;
    end
  end

  for (genvar list = 0; list < NumLists; list++) begin : g_hold
    if (used_list(list)) begin : g_used
      span_t own_mean;
      span_t difference;

      assign own_mean   = span_t'(mean[list] >> FracW);
      assign difference = slowest[list/4] - own_mean;

      // The slowest mean lags its own by a cycle, so a clamp stands in for a wrap
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          hold[list] <= '0;
          hold_nonzero[list] <= 1'b0;
        end else begin
          hold[list] <= (slowest[list/4] > own_mean) ? difference : '0;
          hold_nonzero[list] <= slowest[list/4] > own_mean;
        end
      end
    end else begin : g_unused
      assign hold[list] = '0;
      assign hold_nonzero[list] = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Entry pool
  // ---------------------------------------------------------------------------

  logic   [IndexW:0] fresh;
  logic              returned_valid;
  index_t            returned_index;
  logic              free_valid;
  index_t            free_index;
  logic              append;
  logic              swap_take;
  index_t            append_index;
  logic              release_take;
  logic              release_any;
  list_t             release_list;
  index_t            release_index;
  logic              unused_return_ready;
  logic   [IndexW:0] unused_return_count;

  assign free_valid   = returned_valid || 32'(fresh) < Entries;
  assign free_index   = returned_valid ? returned_index : index_t'(fresh);

  // An early release hands its entry straight to the result that replaces it
  assign append_index = swap_take ? release_index : free_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fresh <= '0;
    else if (append && !swap_take && !returned_valid) fresh <= fresh + (IndexW + 1)'(1);
  end

  cbg_fifo #(
      .payload_t(index_t),
      .Depth(Entries)
  ) u_returned (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(release_take),
      .in_ready(unused_return_ready),
      .in_data(release_index),
      .out_valid(returned_valid),
      .out_ready(append && !swap_take && returned_valid),
      .out_data(returned_index),
      .count(unused_return_count)
  );

  // ---------------------------------------------------------------------------
  // Lists
  // ---------------------------------------------------------------------------

  logic   [NumLists-1:0] list_valid;
  logic   [NumLists-1:0] list_loading;
  logic   [NumLists-1:0] eligible;
  index_t                list_head    [NumLists];
  index_t                list_tail    [NumLists];
  slot_t                 head_slot    [NumLists];
  tag_t                  head_tag     [NumLists];
  time_t                 head_arrival [NumLists];
  logic                  grant_valid;
  logic   [NumLists-1:0] grant;
  list_t                 grant_list;
  logic                  link_write;
  link_t                 link_in;
  logic                  link_read;
  link_t                 link_out;
  logic                  load_valid;
  list_t                 load_list;
  logic                  pick_valid;
  list_t                 pick_list;

  assign link_in = '{index: append_index, slot: head.slot, tag: head.tag, arrival: now};
  assign link_write = append && list_valid[head_list] &&
      !(release_any && release_list == head_list && list_head[head_list] == list_tail[head_list]);
  assign link_read = release_any && list_head[release_list] != list_tail[release_list];
  assign release_index = list_head[release_list];

  cbg_ram_1r1w #(
      .Depth(Entries),
      .Width($bits(link_t)),
      .OutputReg(1'b0)
  ) u_links (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(link_write),
      .wr_addr(list_tail[head_list]),
      .wr_data(link_in),
      .rd_en(link_read),
      .rd_addr(list_head[release_list]),
      .rd_data(link_out)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_valid <= 1'b0;
      load_list  <= '0;
    end else begin
      load_valid <= link_read;
      load_list  <= release_list;
    end
  end

  for (genvar list = 0; list < NumLists; list++) begin : g_list
    if (used_list(list)) begin : g_used
      logic loading;
      logic head_new;
      logic waited_enough;
      logic appending;
      logic releasing;
      logic single;
      logic loaded;

      assign appending = append && 32'(head_list) == list;
      assign releasing = (release_take && grant[list]) || (swap_take && 32'(pick_list) == list);
      assign single = list_head[list] == list_tail[list];
      assign loaded = load_valid && 32'(load_list) == list;
      assign eligible[list] = list_valid[list] && !loading && !head_new && waited_enough;
      assign list_loading[list] = loading;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          list_valid[list] <= 1'b0;
          loading <= 1'b0;
          head_new <= 1'b0;
          waited_enough <= 1'b0;
          list_head[list] <= '0;
          list_tail[list] <= '0;
          head_slot[list] <= '0;
          head_tag[list] <= '0;
          head_arrival[list] <= '0;
        end else begin
          waited_enough <= now - head_arrival[list] >= time_t'(hold[list]);
          head_new <= 1'b0;
          loading <= releasing && !single;

          // Head from the input, from the link RAM, or gone
          if (appending && (!list_valid[list] || (releasing && single))) begin
            list_valid[list] <= 1'b1;
            head_new <= 1'b1;
            list_head[list] <= append_index;
            head_slot[list] <= head.slot;
            head_tag[list] <= head.tag;
            head_arrival[list] <= now;
          end else if (releasing && single) begin
            list_valid[list] <= 1'b0;
          end else if (loaded) begin
            head_new <= 1'b1;
            list_head[list] <= link_out.index;
            head_slot[list] <= link_out.slot;
            head_tag[list] <= link_out.tag;
            head_arrival[list] <= link_out.arrival;
          end

          if (appending) list_tail[list] <= append_index;
        end
      end
    end else begin : g_unused
      assign eligible[list] = 1'b0;
      assign list_valid[list] = 1'b0;
      assign list_loading[list] = 1'b0;
      assign list_head[list] = '0;
      assign list_tail[list] = '0;
      assign head_slot[list] = '0;
      assign head_tag[list] = '0;
      assign head_arrival[list] = '0;
    end
  end

  cbg_rr_arb #(
      .Requesters(NumLists)
  ) u_release_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(eligible),
      .hold(1'b0),
      .accept(release_take),
      .gnt_valid(grant_valid),
      .gnt(grant),
      .gnt_index(grant_list)
  );

  // ---------------------------------------------------------------------------
  // Domain shares
  // ---------------------------------------------------------------------------

  count_t                         held_count     [Cfg.NumDomains];
  logic      [Cfg.NumDomains-1:0] at_share;
  logic      [Cfg.NumDomains-1:0] holds_any;
  logic      [Cfg.NumDomains-1:0] domain_loading;
  dom_t                           release_domain;
  logic                           over_share;
  ct_class_e                      oldest_class;

  assign release_domain = dom_t'(release_list >> 2);

  for (genvar domain = 0; domain < Cfg.NumDomains; domain++) begin : g_share
    logic adding;
    logic removing;

    assign adding = append && 32'(head.domain) == domain;
    assign removing = release_any && 32'(release_domain) == domain;
    assign at_share[domain] = 32'(held_count[domain]) >= 32'(dom_cfg[domain].ct_share);
    assign holds_any[domain] = held_count[domain] != '0;
    assign domain_loading[domain] = list_loading[4*domain+1] || list_loading[4*domain+2] ||
        list_loading[4*domain+3];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) held_count[domain] <= '0;
      else if (adding && !removing) held_count[domain] <= held_count[domain] + count_t'(1);
      else if (removing && !adding) held_count[domain] <= held_count[domain] - count_t'(1);
    end
  end

  // A full store only happens with oversubscribed shares
  assign over_share = at_share[head.domain] || !free_valid;

  // Oldest head of the domain at the input
  logic  unique_valid;
  logic  dup_valid;
  logic  waited_valid;
  time_t unique_arrival;
  time_t dup_arrival;
  time_t waited_arrival;

  assign unique_valid = list_valid[list_of(head.domain, CtUnique)];
  assign dup_valid = list_valid[list_of(head.domain, CtDuplicate)];
  assign waited_valid = list_valid[list_of(head.domain, CtDupWaited)];
  assign unique_arrival = head_arrival[list_of(head.domain, CtUnique)];
  assign dup_arrival = head_arrival[list_of(head.domain, CtDuplicate)];
  assign waited_arrival = head_arrival[list_of(head.domain, CtDupWaited)];

  always_comb begin
    if (unique_valid && (!dup_valid || earlier(
            unique_arrival, dup_arrival
        )) && (!waited_valid || earlier(
            unique_arrival, waited_arrival
        ))) begin
      oldest_class = CtUnique;
    end else if (dup_valid && (!waited_valid || earlier(dup_arrival, waited_arrival))) begin
      oldest_class = CtDuplicate;
    end else begin
      oldest_class = CtDupWaited;
    end
  end

  // The early release is picked a cycle ahead to keep the compares off the
  // release path. The pick stands only if no list of the domain changed its
  // head meanwhile, which a waiting input and no release of the domain ensure.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid <= 1'b0;
      pick_list  <= '0;
    end else begin
      pick_valid <= head_valid && !head_take && !domain_loading[head.domain] &&
          !(release_take && release_domain == head.domain);
      pick_list <= list_of(head.domain, oldest_class);
    end
  end

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------

  // Releases and passing results alternate when both are waiting. An early
  // release counts as passing, because it takes the input too.
  logic out_free;
  logic pass_want;
  logic pass_take;
  logic early_take;
  logic direct_append;
  logic prefer_release;

  assign out_free = !out_valid || out_ready;
  assign direct_append = head_valid && head_held && !over_share;
  assign pass_want = head_valid &&
      (!head_held || (over_share && (!holds_any[head.domain] || pick_valid)));
  assign release_take = out_free && grant_valid && (!pass_want || prefer_release);
  assign pass_take = out_free && pass_want && !release_take;
  assign early_take = pass_take && head_held;
  assign swap_take = early_take && holds_any[head.domain];
  assign release_any = release_take || swap_take;
  assign release_list = swap_take ? pick_list : grant_list;
  assign append = direct_append || swap_take;
  assign head_take = pass_take || direct_append;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_release <= 1'b0;
      out_valid <= 1'b0;
      out_data <= '0;
      held_valid <= 1'b0;
      held_cycles <= '0;
      early_valid <= 1'b0;
      early_domain <= '0;
    end else begin
      if (release_take) prefer_release <= 1'b0;
      else if (pass_take) prefer_release <= 1'b1;

      if (release_any) begin
        out_valid <= 1'b1;
        out_data <= '0;
        out_data.slot <= head_slot[release_list];
        out_data.tag <= head_tag[release_list];
        out_data.status <= StsSuccess;
        out_data.const_time <= 1'b1;
        out_data.domain <= release_domain;
        out_data.ct_class <= ct_class_e'(release_list[1:0]);
      end else if (pass_take) begin
        out_valid <= 1'b1;
        out_data  <= head;
      end else if (out_ready) begin
        out_valid <= 1'b0;
      end

      // A held result that passes at once counts as held for 0 cycles
      held_valid   <= release_any || early_take;
      held_cycles  <= release_any ? now - head_arrival[release_list] : '0;
      early_valid  <= early_take;
      early_domain <= head.domain;
    end
  end

  assign busy = list_valid != '0 || head_valid || out_valid;

  // Lists of class CtNone are never granted
  logic unused_grant;
  assign unused_grant = ^grant;

`ifndef SYNTHESIS
  // Pool accounting
  assert property (@(posedge clk) disable iff (!rst_n) release_take |-> unused_return_ready)
  else $error("returned entry queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n)
      link_read && link_write |-> list_head[release_list] != list_tail[head_list])
  else $error("link read and written in one cycle");
  assert property (@(posedge clk) disable iff (!rst_n) release_take |-> eligible[grant_list])
  else $error("release of a list that is not due");
  assert property (@(posedge clk) disable iff (!rst_n) append |-> used_list(32'(head_list)))
  else $error("held result without a class");

  // Store occupancy, kept here only to check the pool against it
  count_t stored;
  logic   shares_fit;
  logic   within_shares;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stored <= '0;
    else if (append && !swap_take && !release_take) stored <= stored + count_t'(1);
    else if (release_take && !(append && !swap_take)) stored <= stored - count_t'(1);
  end

  always_comb begin
    int unsigned share_sum;
    share_sum = 0;
    within_shares = 1'b1;
    for (int domain = 0; domain < int'(Cfg.NumDomains); domain++) begin
      share_sum += 32'(dom_cfg[domain].ct_share);
      if (32'(held_count[domain]) > 32'(dom_cfg[domain].ct_share)) within_shares = 1'b0;
    end
    shares_fit = share_sum <= Entries;
  end

  assert property (@(posedge clk) disable iff (!rst_n) 32'(stored) <= Entries)
  else $error("store overflow");
  assert property (@(posedge clk) disable iff (!rst_n) free_valid == (32'(stored) < Entries))
  else $error("free entries out of step with the store");
  assert property (@(posedge clk) disable iff (!rst_n) append && !swap_take |-> free_valid)
  else $error("append without a free entry");

  // Shares
  for (genvar domain = 0; domain < Cfg.NumDomains; domain++) begin : g_share_check
    assert property (@(posedge clk) disable iff (!rst_n)
        holds_any[domain] == (list_valid[4*domain+1] || list_valid[4*domain+2] ||
        list_valid[4*domain+3]))
    else $error("held count out of step with the lists");
    logic [TagW:0] share;
    logic [TagW:0] share_last;

    // A share lowered below the count holds the count, and it never rises
    // past it. We keep the last share ourselves, because Verilator gave $past
    // of a signal inside the generate loop the first domain's value.
    assign share = dom_cfg[domain].ct_share;

    always_ff @(posedge clk) share_last <= share;

    assert property (@(posedge clk) disable iff (!rst_n)
        32'(held_count[domain]) <= 32'(share) |=> 32'(held_count[domain]) <= 32'(share_last))
    else $error("held count past its share");
  end
  assert property (@(posedge clk) disable iff (!rst_n)
      shares_fit && within_shares && head_valid && head_held && !at_share[head.domain] |->
      free_valid)
  else $error("store full although the shares fit");

  // A held result waits at the input only for the output to take an early
  // release, never for room in the store
  assert property (@(posedge clk) disable iff (!rst_n) direct_append |-> head_take)
  else $error("held result refused below its share");
  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid && head_held && !head_take |-> over_share)
  else $error("held result stalled for store space");
  assert property (@(posedge clk) disable iff (!rst_n)
      not ((head_valid && head_held && !head_take && out_free && !grant_valid) [* 3]))
  else $error("early release did not follow");

  // The early release is the oldest held result of the input's domain
  assert property (@(posedge clk) disable iff (!rst_n)
      swap_take |-> pick_list[ListW-1:2] == head.domain && list_valid[pick_list] &&
      !list_loading[pick_list])
  else $error("early release of a list that is not ready");
  assert property (@(posedge clk) disable iff (!rst_n) swap_take |-> (!unique_valid || earlier(
      head_arrival[pick_list], unique_arrival
  )) && (!dup_valid || earlier(
      head_arrival[pick_list], dup_arrival
  )) && (!waited_valid || earlier(
      head_arrival[pick_list], waited_arrival
  )))
  else $error("early release of a result that is not the oldest");

  // Output handshake
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ))
  else $error("result changed while stalled");
`endif

endmodule
