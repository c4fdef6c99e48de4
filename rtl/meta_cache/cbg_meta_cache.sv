// Write-back metadata cache in front of card DRAM for the index and map_ref
// clients. Every access, internal or from a client, passes one pipeline (tag
// read, compare, data access), so accesses to one line keep the order in which
// they entered it. A miss parks in an MSHR with later requests to its line
// queued behind it, and once the line is in place the queue is replayed through
// the pipeline while hits to other lines keep flowing.
module cbg_meta_cache
  import cbg_pkg::*;
  import cbg_meta_cache_pkg::*;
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
  localparam int unsigned TagWidth = LineAddrW - SetW;
  localparam int unsigned NumMshrs = Cfg.NumMshrs;
  localparam int unsigned MshrW = $clog2(NumMshrs);
  localparam int unsigned Entries = 2 * NumMshrs;
  localparam int unsigned EntryW = $clog2(Entries);
  localparam int unsigned NumDomains = Cfg.NumDomains;
  localparam int unsigned MshrCountW = $clog2(NumMshrs + 1);
  localparam int unsigned EntryCountW = $clog2(Entries + 1);
  localparam int unsigned SweepCountW = $clog2(SweepWaiters + 1);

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

  typedef struct packed {
    op_e        op;
    logic       client;
    logic [7:0] id;
    mc_op_e     request;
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
    mc_op_e     request;
    logic       error;
    logic       capture;
    wb_slot_t   slot;
  } result_t;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  logic                          sweep_active;
  set_t                          sweep_set;
  way_t                          victim_pointer;
  logic                          dram_open;

  logic                          s0_valid;
  op_t                           s0_op;
  line_t                         s0_wdata;
  logic                          s1_valid;
  op_t                           s1_op;
  line_t                         s1_wdata;
  logic                          s2_valid;
  op_t                           s2_op;
  line_t                         s2_wdata;

  logic                          s3_valid;
  result_t                       s3_result;
  logic                          s3_data_en;
  logic                          s3_data_write;
  logic       [   SetW+WayW-1:0] s3_data_addr;
  line_t                         s3_data;
  logic                          s4_valid;
  result_t                       s4_result;
  logic                          s5_valid;
  result_t                       s5_result;

  // Tag writes of the last two cycles, which the tag read of the compare
  // stage cannot have seen yet
  logic       [             1:0] history_valid;
  set_t                          history_set     [           2];
  tag_set_t                      history_tags    [           2];

  // MSHRs
  logic                          replay_any;
  mshr_t                         replay_index;
  entry_t                        replay_entry;
  logic                          replay_client;
  logic       [             7:0] replay_id;
  mc_op_e                        replay_request;
  logic                          replay_error;
  logic                          fill_any;
  mshr_t                         fill_index;
  logic                          fill_error;
  logic                          victim_any;
  mshr_t                         victim_index;
  logic                          victim_write;
  line_addr_t                    issue_line;
  dom_t                          issue_domain;
  line_t                         entry_rd_data;
  line_t                         fill_data;
  logic                          match_any;
  way_vec_t                      busy_ways;
  logic                          mshr_free_any;
  logic                          entry_free_any;
  way_t                          s2_mshr_way;
  logic                          s2_mshr_has_way;
  logic                          s2_entry_last;
  logic                          s2_at_cap;
  way_t                          match_way;
  logic                          match_has_way;
  logic       [  MshrCountW-1:0] mshr_used;
  logic       [ EntryCountW-1:0] entry_used;
  logic       [ EntryCountW-1:0] sync_entries;
  logic       [  MshrCountW-1:0] domain_held     [  NumDomains];
  logic                          fill_error_beat;

  // Write-back slots
  logic                          wb_free_any;
  wb_slot_t                      wb_free_slot;
  wb_mask_t                      wb_probe_match;
  wb_mask_t                      wb_busy;
  logic                          wb_done_valid;
  logic                          wb_done_error;
  wb_slot_t                      wb_done_slot;
  logic                          wb_reserve_ok;

  // Responses and sweeps
  logic       [McNumClients-1:0] rsp_credit;
  logic       [McNumClients-1:0] rsp_push;
  mc_rsp_t                       rsp_data;
  logic       [             2:0] pipe_answers    [McNumClients];
  logic       [         SyncW:0] sync_used;
  logic       [ SweepCountW-1:0] sweep_used;
  logic                          scan_request;
  set_t                          scan_set;
  logic                          rsp_quiet;

  // Compare stage
  set_t                          s2_set;
  logic                          hit;
  way_t                          hit_way;
  way_vec_t                      hit_ways;
  way_t                          victim_way;
  logic                          s2_alloc;
  logic                          s2_park;
  logic                          s2_append;
  logic                          s2_place;
  logic                          s2_retire;
  logic                          s2_wb_alloc;
  line_addr_t                    s2_wb_line;
  logic                          s2_sync;
  logic                          s2_sweep_wait;
  logic                          s2_clean_done;
  logic                          s2_clean_more;
  logic                          s2_tag_wr;
  tag_set_t                      s2_tag_new;
  logic                          s2_data_en;
  logic                          s2_data_write;
  way_t                          s2_data_way;
  line_t                         s2_data;
  result_t                       s2_result;

  // ---------------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------------

  logic                          replay_go;
  logic                          fill_go;
  logic                          victim_go;
  logic                          clean_go;
  logic                          waiting;

  cbg_meta_cache_issue #(
      .Cfg(Cfg),
      .mc_req_t(mc_req_t),
      .op_t(op_t)
  ) u_issue (
      .clk(clk),
      .rst_n(rst_n),
      .dom_cfg(dom_cfg),
      .req_valid(req_valid),
      .req_ready(req_ready),
      .req(req),
      .sweep_active(sweep_active),
      .replay_any(replay_any),
      .replay_index(replay_index),
      .replay_entry(replay_entry),
      .replay_client(replay_client),
      .replay_id(replay_id),
      .replay_request(replay_request),
      .replay_error(replay_error),
      .fill_any(fill_any),
      .fill_index(fill_index),
      .fill_error(fill_error),
      .victim_any(victim_any),
      .victim_index(victim_index),
      .victim_write(victim_write),
      .issue_line(issue_line),
      .issue_domain(issue_domain),
      .scan_request(scan_request),
      .scan_set(scan_set),
      .replay_go(replay_go),
      .fill_go(fill_go),
      .victim_go(victim_go),
      .clean_go(clean_go),
      .s1_valid(s1_valid),
      .s1_op(s1_op),
      .s2_valid(s2_valid),
      .s2_op(s2_op),
      .rsp_credit(rsp_credit),
      .mshr_used(mshr_used),
      .entry_used(entry_used),
      .domain_held(domain_held),
      .wb_busy(wb_busy),
      .wb_reserve_ok(wb_reserve_ok),
      .sync_used(sync_used),
      .sync_entries(sync_entries),
      .sweep_used(sweep_used),
      .waiting(waiting),
      .s0_valid(s0_valid),
      .s0_op(s0_op),
      .s0_wdata(s0_wdata)
  );

  // ---------------------------------------------------------------------------
  // Arrays
  // ---------------------------------------------------------------------------

  logic     tag_wr_en;
  set_t     tag_wr_set;
  tag_set_t tag_wr_data;
  tag_set_t tag_rd_data;
  line_t    data_rd_data;

  assign tag_wr_en   = sweep_active || s2_tag_wr;
  assign tag_wr_set  = sweep_active ? sweep_set : s2_set;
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

  // ---------------------------------------------------------------------------
  // Units
  // ---------------------------------------------------------------------------

  // DRAM responses are taken from the first clock edge after reset
  cbg_port_open u_dram_open (
      .clk  (clk),
      .rst_n(rst_n),
      .open (dram_open)
  );

  assign dram_r_ready = dram_open;

  cbg_meta_cache_mshr #(
      .Cfg(Cfg),
      .op_t(op_t),
      .daxi_ar_t(daxi_ar_t),
      .daxi_r_t(daxi_r_t)
  ) u_mshr (
      .clk(clk),
      .rst_n(rst_n),
      .dom_cfg(dom_cfg),
      .rsp_credit(rsp_credit),
      .wb_reserve_ok(wb_reserve_ok),
      .replay_any(replay_any),
      .replay_index(replay_index),
      .replay_entry(replay_entry),
      .replay_client(replay_client),
      .replay_id(replay_id),
      .replay_request(replay_request),
      .replay_error(replay_error),
      .replay_go(replay_go),
      .fill_any(fill_any),
      .fill_index(fill_index),
      .fill_error(fill_error),
      .fill_go(fill_go),
      .victim_any(victim_any),
      .victim_index(victim_index),
      .victim_write(victim_write),
      .victim_go(victim_go),
      .issue_line(issue_line),
      .issue_domain(issue_domain),
      .entry_rd_data(entry_rd_data),
      .fill_data(fill_data),
      .s2_valid(s2_valid),
      .s2_op(s2_op),
      .s2_wdata(s2_wdata),
      .s2_alloc(s2_alloc),
      .s2_park(s2_park),
      .s2_append(s2_append),
      .s2_place(s2_place),
      .s2_retire(s2_retire),
      .victim_way(victim_way),
      .match_any(match_any),
      .busy_ways(busy_ways),
      .mshr_free_any(mshr_free_any),
      .entry_free_any(entry_free_any),
      .s2_mshr_way(s2_mshr_way),
      .s2_mshr_has_way(s2_mshr_has_way),
      .s2_entry_last(s2_entry_last),
      .s2_at_cap(s2_at_cap),
      .match_way(match_way),
      .match_has_way(match_has_way),
      .mshr_used(mshr_used),
      .entry_used(entry_used),
      .sync_entries(sync_entries),
      .domain_held(domain_held),
      .wb_probe_match(wb_probe_match),
      .wb_done_valid(wb_done_valid),
      .wb_done_slot(wb_done_slot),
      .dram_ar_valid(dram_ar_valid),
      .dram_ar_ready(dram_ar_ready),
      .dram_ar(dram_ar),
      .dram_r_valid(dram_r_valid),
      .dram_r_ready(dram_r_ready),
      .dram_r(dram_r),
      .fill_error_beat(fill_error_beat)
  );

  cbg_meta_cache_compare #(
      .Cfg(Cfg),
      .op_t(op_t),
      .result_t(result_t),
      .tag_set_t(tag_set_t)
  ) u_compare (
      .s2_valid(s2_valid),
      .s2_op(s2_op),
      .s2_wdata(s2_wdata),
      .tag_rd_data(tag_rd_data),
      .dom_cfg(dom_cfg),
      .victim_pointer(victim_pointer),
      .history_valid(history_valid),
      .history_set(history_set),
      .history_tags(history_tags),
      .match_any(match_any),
      .busy_ways(busy_ways),
      .s2_at_cap(s2_at_cap),
      .s2_mshr_way(s2_mshr_way),
      .s2_mshr_has_way(s2_mshr_has_way),
      .s2_entry_last(s2_entry_last),
      .entry_rd_data(entry_rd_data),
      .fill_data(fill_data),
      .wb_free_any(wb_free_any),
      .wb_free_slot(wb_free_slot),
      .s2_set(s2_set),
      .hit(hit),
      .hit_way(hit_way),
      .hit_ways(hit_ways),
      .victim_way(victim_way),
      .s2_alloc(s2_alloc),
      .s2_park(s2_park),
      .s2_append(s2_append),
      .s2_place(s2_place),
      .s2_retire(s2_retire),
      .s2_wb_alloc(s2_wb_alloc),
      .s2_wb_line(s2_wb_line),
      .s2_sync(s2_sync),
      .s2_sweep_wait(s2_sweep_wait),
      .s2_clean_done(s2_clean_done),
      .s2_clean_more(s2_clean_more),
      .s2_tag_wr(s2_tag_wr),
      .s2_tag_new(s2_tag_new),
      .s2_data_en(s2_data_en),
      .s2_data_write(s2_data_write),
      .s2_data_way(s2_data_way),
      .s2_data(s2_data),
      .s2_result(s2_result)
  );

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
      .done_slot(wb_done_slot),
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

  cbg_meta_cache_rsp #(
      .Cfg(Cfg),
      .mc_rsp_t(mc_rsp_t)
  ) u_rsp (
      .clk(clk),
      .rst_n(rst_n),
      .pipe_push(rsp_push),
      .pipe_rsp(rsp_data),
      .pipe_answers(pipe_answers),
      .rsp_credit(rsp_credit),
      .rsp_valid(rsp_valid),
      .rsp_ready(rsp_ready),
      .rsp(rsp),
      .sync_alloc(s2_sync),
      .sync_client(s2_op.client),
      .sync_id(s2_op.id),
      .sync_mask(wb_probe_match | (s2_wb_alloc ? wb_mask_t'(1) << wb_free_slot : '0)),
      .sync_used(sync_used),
      .sweep_push(s2_sweep_wait),
      .sweep_client(s2_op.client),
      .sweep_id(s2_op.id),
      .sweep_used(sweep_used),
      .clean_req(clean_req),
      .clean_busy(clean_busy),
      .scan_request(scan_request),
      .scan_set(scan_set),
      .scan_go(clean_go),
      .s2_clean_done(s2_clean_done),
      .s2_clean_more(s2_clean_more),
      .wb_busy(wb_busy),
      .wb_alloc(s2_wb_alloc),
      .wb_alloc_slot(wb_free_slot),
      .wb_done_valid(wb_done_valid),
      .wb_done_slot(wb_done_slot),
      .wb_done_error(wb_done_error),
      .quiet(rsp_quiet)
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
    rsp_data.op    = s5_result.request;
    rsp_data.error = s5_result.error;
    rsp_data.rdata = (s5_result.request != McRead || s5_result.error) ? '0 : data_rd_data;
    for (int client = 0; client < McNumClients; client++) begin
      rsp_push[client] = s5_valid && s5_result.respond && s5_result.client == client[0];
    end
  end

  // Every client or replay op in flight may still answer its client
  always_comb begin
    for (int client = 0; client < McNumClients; client++) begin
      pipe_answers[client] =
          3'(s1_valid && s1_op.op inside {OpClient, OpReplay} && s1_op.client == client[0]) +
          3'(s2_valid && s2_op.op inside {OpClient, OpReplay} && s2_op.client == client[0]) +
          3'(s3_valid && s3_result.counted && s3_result.client == client[0]) +
          3'(s4_valid && s4_result.counted && s4_result.client == client[0]) +
          3'(s5_valid && s5_result.counted && s5_result.client == client[0]);
    end
  end

  // ---------------------------------------------------------------------------
  // Tag sweep and housekeeping
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_active   <= 1'b1;
      sweep_set      <= '0;
      victim_pointer <= '0;
      idle           <= 1'b0;
      events         <= '0;
    end else begin
      if (sweep_active) begin
        sweep_set <= sweep_set + 1'b1;
        if (sweep_set == set_t'(Sets - 1)) sweep_active <= 1'b0;
      end
      victim_pointer <= victim_pointer + 1'b1;

      idle <= !sweep_active && mshr_used == '0 && entry_used == '0 && wb_busy == '0 &&
          !(s0_valid || s1_valid || s2_valid || s3_valid || s4_valid || s5_valid) && rsp_quiet &&
          !waiting && !clean_req;

      // Every failed fill beat and write response, whatever wrote the line
      events <= '0;
      events.dram_error <= fill_error_beat || wb_done_error;
    end
  end

  // Signals kept only for assertions or unused by the cache
  logic unused_config;
  assign unused_config = ^{glb_cfg, mshr_free_any, entry_free_any};

`ifndef SYNTHESIS
  // Pipeline invariants
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(hit_ways))
  else $error("line present in two ways");
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid && s2_op.op == OpClient && match_any |-> !hit || !match_has_way || match_way == hit_way)
  else $error("line with an MSHR found in another way");
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid && s2_op.op == OpReplay && !s2_op.error |-> hit && hit_way == s2_mshr_way)
  else $error("replay does not find its line");
  assert property (@(posedge clk) disable iff (!rst_n) s2_wb_alloc |-> wb_free_any)
  else $error("write-back slot taken while all are busy");
  assert property (@(posedge clk) disable iff (!rst_n) s2_sync |-> s2_op.request == McWriteBack)
  else $error("write-back waiter for another request");

  // DRAM write channel
  // The lead is the number of write bursts whose last beat was taken minus
  // the number of addresses taken. While it is zero, the burst on offer has
  // neither its address nor all its data taken, so each channel must be
  // offered whatever the other's READY does.
  logic signed [2:0] write_lead;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) write_lead <= '0;
    else
      write_lead <= write_lead + 3'(dram_w_valid && dram_w_ready && dram_w.last) -
          3'(dram_aw_valid && dram_aw_ready);
  end

  assert property (@(posedge clk) disable iff (!rst_n) dram_aw_valid && write_lead <= 0 |-> dram_w_valid)
  else $error("WVALID waits for AWREADY");
  assert property (@(posedge clk) disable iff (!rst_n) dram_w_valid && write_lead >= 0 |-> dram_aw_valid)
  else $error("AWVALID waits for WREADY");
  assert property (@(posedge clk) disable iff (!rst_n) write_lead >= -1 && write_lead <= 1)
  else $error("write address and data more than one burst apart");
`endif

endmodule
