// Compare stage of the metadata cache. It matches the op against the tag word
// of its set and the MSHRs, picks a victim way, and decides in this one cycle
// everything the op changes: the new tag word, the data access, MSHR
// allocation, and write-back slots for victims, cleans and write-back requests.
module cbg_meta_cache_compare
  import cbg_pkg::*;
  import cbg_meta_cache_pkg::*;
#(
    parameter cbg_cfg_t Cfg = CbgCfgFull,
    parameter type op_t = logic,
    parameter type result_t = logic,
    parameter type tag_set_t = logic,
    localparam int unsigned Ways = Cfg.CacheWays,
    localparam int unsigned Sets = Cfg.CacheBytes / LineBytes / Ways,
    localparam int unsigned SetW = $clog2(Sets),
    localparam int unsigned WayW = $clog2(Ways)
) (
    input logic                s2_valid,
    input op_t                 s2_op,
    input line_t               s2_wdata,
    input tag_set_t            tag_rd_data,
    input dom_cfg_t            dom_cfg       [Cfg.NumDomains],
    input logic     [WayW-1:0] victim_pointer,

    // Tag words written in the last two cycles
    input logic     [     1:0] history_valid,
    input logic     [SetW-1:0] history_set  [2],
    input tag_set_t            history_tags [2],

    // MSHRs and queued requests
    input logic             match_any,
    input logic  [Ways-1:0] busy_ways,
    input logic             s2_at_cap,
    input logic  [WayW-1:0] s2_mshr_way,
    input logic             s2_mshr_has_way,
    input logic             s2_entry_last,
    input line_t            entry_rd_data,
    input line_t            fill_data,

    // Write-back slots
    input logic           wb_free_any,
    input logic [WbW-1:0] wb_free_slot,

    // Outcome
    output logic       [SetW-1:0] s2_set,
    output logic                  hit,
    output logic       [WayW-1:0] hit_way,
    output logic       [Ways-1:0] hit_ways,
    output logic       [WayW-1:0] victim_way,
    output logic                  s2_alloc,
    output logic                  s2_park,
    output logic                  s2_append,
    output logic                  s2_place,
    output logic                  s2_retire,
    output logic                  s2_wb_alloc,
    output line_addr_t            s2_wb_line,
    output logic                  s2_sync,
    output logic                  s2_sweep_wait,
    output logic                  s2_clean_done,
    output logic                  s2_clean_more,
    output logic                  s2_tag_wr,
    output tag_set_t              s2_tag_new,
    output logic                  s2_data_en,
    output logic                  s2_data_write,
    output logic       [WayW-1:0] s2_data_way,
    output line_t                 s2_data,
    output result_t               s2_result
);

  typedef logic [LineAddrW-SetW-1:0] tag_t;
  typedef logic [WayW-1:0] way_t;
  typedef logic [Ways-1:0] way_vec_t;

  tag_t     s2_tag;
  tag_set_t s2_tags;
  way_vec_t way_mask;
  way_vec_t candidates;
  way_vec_t empty_candidates;
  logic     place_possible;
  logic     victim_dirty;
  way_vec_t dirty_ways;
  way_t     clean_way;
  logic     write;
  way_t     sync_way;

  assign s2_set = s2_op.line[SetW-1:0];
  assign s2_tag = s2_op.line[LineAddrW-1:SetW];
  assign write  = s2_op.request == McWrite;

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
    for (int way = 0; way < Ways; way++) begin
      dirty_ways[way] = s2_tags[way].valid && s2_tags[way].dirty;
    end
    clean_way = '0;
    for (int way = Ways - 1; way >= 0; way--) begin
      if (dirty_ways[way]) clean_way = WayW'(way);
    end
  end

  // Way of a write-back request, present by a hit or by its replay
  assign sync_way = s2_op.op == OpReplay ? s2_mshr_way : hit_way;

  always_comb begin
    s2_alloc          = 1'b0;
    s2_park           = 1'b0;
    s2_append         = 1'b0;
    s2_place          = 1'b0;
    s2_retire         = 1'b0;
    s2_wb_alloc       = 1'b0;
    s2_wb_line        = {s2_tags[victim_way].tag, s2_set};
    s2_sync           = 1'b0;
    s2_sweep_wait     = 1'b0;
    s2_clean_done     = 1'b0;
    s2_clean_more     = 1'b0;
    s2_tag_wr         = 1'b0;
    s2_tag_new        = s2_tags;
    s2_data_en        = 1'b0;
    s2_data_write     = 1'b0;
    s2_data_way       = victim_way;
    s2_data           = s2_wdata;
    s2_result         = '0;
    s2_result.client  = s2_op.client;
    s2_result.id      = s2_op.id;
    s2_result.request = s2_op.request;
    s2_result.error   = s2_op.error;
    s2_result.slot    = wb_free_slot;

    if (s2_valid) begin
      case (s2_op.op)
        OpClient: begin
          s2_result.counted = 1'b1;
          if (s2_op.request == McWriteBackAll) begin
            s2_result.counted = 1'b0;
            s2_sweep_wait = 1'b1;
          end else if (match_any) begin
            s2_append = 1'b1;
          end else if (s2_op.request == McWriteBack) begin
            // Present or not, the answer waits for the write responses
            s2_result.counted = 1'b0;
            s2_sync = 1'b1;
          end else if (hit) begin
            s2_result.respond = 1'b1;
            s2_data_en = 1'b1;
            s2_data_way = hit_way;
            if (write) begin
              s2_data_write = 1'b1;
              s2_tag_wr = 1'b1;
              s2_tag_new[hit_way].dirty = 1'b1;
            end
          end else begin
            s2_alloc = 1'b1;
            s2_park  = s2_at_cap;
            s2_place = place_possible && !s2_at_cap;
          end
        end
        // A retry can be issued again before the previous one has placed the
        // line, so only the first to arrive may take a way.
        OpVictim: s2_place = place_possible && !s2_mshr_has_way;
        OpReplay: begin
          s2_result.counted = 1'b1;
          s2_result.respond = 1'b1;
          s2_retire = s2_entry_last;
          s2_data_way = s2_mshr_way;
          if (!s2_op.error) begin
            if (s2_op.request == McWriteBack) begin
              s2_result.counted = 1'b0;
              s2_result.respond = 1'b0;
              s2_sync = 1'b1;
            end else begin
              s2_data_en = 1'b1;
              if (write) begin
                s2_data_write = 1'b1;
                s2_data = entry_rd_data;
                s2_tag_wr = 1'b1;
                s2_tag_new[s2_mshr_way].dirty = 1'b1;
              end
            end
          end
        end
        OpFill: begin
          s2_data_way = s2_mshr_way;
          s2_data = fill_data;
          if (s2_op.error) begin
            s2_tag_wr = 1'b1;
            s2_tag_new[s2_mshr_way].valid = 1'b0;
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

      // A dirty line named by a write-back request is read out into a slot
      // and marked clean. The issue stage made sure that a slot is free.
      if (s2_sync && (s2_op.op == OpReplay || hit) && s2_tags[sync_way].dirty) begin
        s2_wb_alloc = 1'b1;
        s2_wb_line = s2_op.line;
        s2_data_en = 1'b1;
        s2_data_way = sync_way;
        s2_result.capture = 1'b1;
        s2_tag_wr = 1'b1;
        s2_tag_new[sync_way].dirty = 1'b0;
      end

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

  logic unused_op;
  assign unused_op = ^{s2_op.mshr, s2_op.entry};

endmodule
