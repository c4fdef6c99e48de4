// Constant-time hold of task results. Per domain we keep exponential means
// (weight 1/64) of the digest-to-commit span of unique chunks, duplicates and
// duplicates that waited for a digest owner, and a result of a constant-time
// command is held until it has waited the slowest class's mean minus its own
// class's mean. Held results wait in one linked list per domain and class.
// Every entry of a list is measured against the same hold at any moment and
// the entries arrive in order, so only the list heads are checked and a
// result never waits behind another list.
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
  logic              release_take;
  index_t            release_index;
  logic              unused_return_ready;
  logic   [IndexW:0] unused_return_count;

  assign free_valid = returned_valid || 32'(fresh) < Entries;
  assign free_index = returned_valid ? returned_index : index_t'(fresh);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fresh <= '0;
    else if (append && !returned_valid) fresh <= fresh + (IndexW + 1)'(1);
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
      .out_ready(append && returned_valid),
      .out_data(returned_index),
      .count(unused_return_count)
  );

  // ---------------------------------------------------------------------------
  // Lists
  // ---------------------------------------------------------------------------

  logic   [NumLists-1:0] list_valid;
  logic   [NumLists-1:0] eligible;
  index_t                list_head   [NumLists];
  index_t                list_tail   [NumLists];
  slot_t                 head_slot   [NumLists];
  tag_t                  head_tag    [NumLists];
  time_t                 head_arrival[NumLists];
  logic                  grant_valid;
  logic   [NumLists-1:0] grant;
  list_t                 grant_list;
  logic                  link_write;
  link_t                 link_in;
  logic                  link_read;
  link_t                 link_out;
  logic                  load_valid;
  list_t                 load_list;

  assign link_in = '{index: free_index, slot: head.slot, tag: head.tag, arrival: now};
  assign link_write = append && list_valid[head_list] &&
      !(release_take && grant_list == head_list && list_head[head_list] == list_tail[head_list]);
  assign link_read = release_take && list_head[grant_list] != list_tail[grant_list];
  assign release_index = list_head[grant_list];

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
      .rd_addr(list_head[grant_list]),
      .rd_data(link_out)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_valid <= 1'b0;
      load_list  <= '0;
    end else begin
      load_valid <= link_read;
      load_list  <= grant_list;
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
      assign releasing = release_take && grant[list];
      assign single = list_head[list] == list_tail[list];
      assign loaded = load_valid && 32'(load_list) == list;
      assign eligible[list] = list_valid[list] && !loading && !head_new && waited_enough;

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
            list_head[list] <= free_index;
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

          if (appending) list_tail[list] <= free_index;
        end
      end
    end else begin : g_unused
      assign eligible[list] = 1'b0;
      assign list_valid[list] = 1'b0;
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
  // Output
  // ---------------------------------------------------------------------------

  // Releases and passing results alternate when both are waiting
  logic out_free;
  logic pass_want;
  logic pass_take;
  logic prefer_release;

  assign out_free = !out_valid || out_ready;
  assign pass_want = head_valid && !head_held;
  assign release_take = out_free && grant_valid && (!pass_want || prefer_release);
  assign pass_take = out_free && pass_want && !release_take;
  assign append = head_valid && head_held && free_valid;
  assign head_take = pass_take || append;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_release <= 1'b0;
      out_valid <= 1'b0;
      out_data <= '0;
      held_valid <= 1'b0;
      held_cycles <= '0;
    end else begin
      if (release_take) prefer_release <= 1'b0;
      else if (pass_take) prefer_release <= 1'b1;

      if (release_take) begin
        out_valid <= 1'b1;
        out_data <= '0;
        out_data.slot <= head_slot[grant_list];
        out_data.tag <= head_tag[grant_list];
        out_data.status <= StsSuccess;
        out_data.const_time <= 1'b1;
        out_data.domain <= dom_t'(grant_list >> 2);
        out_data.ct_class <= ct_class_e'(grant_list[1:0]);
      end else if (pass_take) begin
        out_valid <= 1'b1;
        out_data  <= head;
      end else if (out_ready) begin
        out_valid <= 1'b0;
      end

      held_valid  <= release_take;
      held_cycles <= release_take ? now - head_arrival[grant_list] : '0;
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
      link_read && link_write |-> list_head[grant_list] != list_tail[head_list])
  else $error("link read and written in one cycle");
  assert property (@(posedge clk) disable iff (!rst_n) release_take |-> eligible[grant_list])
  else $error("release of a list that is not due");
  assert property (@(posedge clk) disable iff (!rst_n) append |-> used_list(32'(head_list)))
  else $error("held result without a class");

  // Output handshake
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ))
  else $error("result changed while stalled");
`endif

endmodule
