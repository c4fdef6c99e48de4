// Per-CQ count of fetched commands whose CQE the host has not consumed
module cbg_sq_cq_room
  import cbg_pkg::*;
#(
    parameter int unsigned NumQueues = 129,
    parameter int unsigned RoomWidth = QSizeW + 2,
    parameter type tbl_wr_t = cbg_pkg::tbl_wr_t,
    parameter type cq_consumed_t = cbg_pkg::cq_consumed_t,
    localparam int unsigned CqEvents = 3
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         tbl_wr_valid,
    input  tbl_wr_t                      tbl_wr,
    input  qid_t                         query_cqid,
    output logic         [RoomWidth-1:0] room,
    input  logic                         issue_valid,
    input  qid_t                         issue_cqid,
    input  logic         [RoomWidth-1:0] issue_count,
    input  logic                         return_valid,
    input  qid_t                         return_cqid,
    input  logic         [RoomWidth-1:0] return_count,
    input  logic                         cq_consumed_valid,
    input  cq_consumed_t                 cq_consumed,
    output logic         [ CqEvents-1:0] event_valid,
    output qid_t                         event_cqid       [CqEvents]
);

  typedef logic [RoomWidth-1:0] room_t;

  qptr_t                 cq_size      [NumQueues];
  logic  [NumQueues-1:0] cq_enabled;
  room_t                 cq_reserved  [NumQueues];
  qptr_t                 stage_size;
  logic                  stage_valid;
  qid_t                  stage_index;
  logic                  commit;
  qid_t                  commit_cqid;
  logic                  commit_size;
  logic                  consumed_hit;
  room_t                 entries;
  logic                  query_on;
  room_t                 reserved;

  // Word 2 is staged and taken by word 3 of the same entry
  assign commit = tbl_wr_valid && tbl_wr.table_id == TblCq && tbl_wr.word == 4'd3
      && 32'(tbl_wr.index) < NumQueues;
  assign commit_cqid = qid_t'(tbl_wr.index);
  assign commit_size = commit && stage_index == commit_cqid && stage_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_size  <= '0;
      stage_valid <= 1'b0;
      stage_index <= '0;
    end else if (tbl_wr_valid && tbl_wr.table_id == TblCq) begin
      if (tbl_wr.word == 4'd3) stage_valid <= 1'b0;
      if (tbl_wr.word == 4'd2) begin
        stage_size  <= tbl_wr.data[15:0];
        stage_valid <= 1'b1;
        stage_index <= qid_t'(tbl_wr.index);
      end
    end
  end

  // Room left, where size is entries minus one
  // A queue bound to a CQ number past the table never has room
  assign entries = (32'(query_cqid) < NumQueues) ? room_t'(cq_size[query_cqid]) : '0;
  assign reserved = (32'(query_cqid) < NumQueues) ? cq_reserved[query_cqid] : '0;
  assign query_on = (32'(query_cqid) < NumQueues) ? cq_enabled[query_cqid] : 1'b0;
  assign room = (query_on && entries > reserved) ? entries - reserved : '0;

  assign consumed_hit = cq_consumed_valid && 32'(cq_consumed.cqid) < NumQueues;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_enabled <= '0;
      for (int c = 0; c < int'(NumQueues); c++) begin
        cq_size[c]     <= '0;
        cq_reserved[c] <= '0;
      end
    end else begin
      for (int c = 0; c < int'(NumQueues); c++) begin
        room_t added;
        room_t removed;
        added   = cq_reserved[c];
        removed = '0;
        if (issue_valid && issue_cqid == qid_t'(c)) added = added + issue_count;
        if (return_valid && return_cqid == qid_t'(c)) removed = removed + return_count;
        if (consumed_hit && cq_consumed.cqid == qid_t'(c)) begin
          removed = removed + room_t'(cq_consumed.count);
        end
        cq_reserved[c] <= (added > removed) ? added - removed : '0;

        if (commit && commit_cqid == qid_t'(c)) begin
          if (commit_size) cq_size[c] <= stage_size;
          cq_enabled[c] <= tbl_wr.data[0];
          if (tbl_wr.data[0] && !cq_enabled[c]) cq_reserved[c] <= '0;
        end
      end
    end
  end

  // Anything that can make room wakes the queues parked on that CQ
  assign event_valid   = {commit, return_valid, consumed_hit};
  assign event_cqid[0] = cq_consumed.cqid;
  assign event_cqid[1] = return_cqid;
  assign event_cqid[2] = commit_cqid;

`ifndef SYNTHESIS
  // Reservations come back only after they were made
  assert property (@(posedge clk) disable iff (!rst_n)
      !return_valid || cq_reserved[return_cqid] >= return_count)
  else $error("CQ reservation returned twice");
`endif

endmodule
