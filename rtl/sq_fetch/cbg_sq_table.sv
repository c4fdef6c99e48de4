// Submission queue table: entries from table writes, tail doorbells, fetch
// pointers, reported heads and the per-queue back-off bits, all in flops so
// that the registered eligibility vector covers every queue each cycle. Only
// the base addresses sit in a RAM, read by the issue stage.
module cbg_sq_table
  import cbg_pkg::*;
#(
    parameter int unsigned NumQueues = 129,
    parameter type tbl_wr_t = cbg_pkg::tbl_wr_t,
    parameter type doorbell_t = cbg_pkg::doorbell_t,
    localparam int unsigned HeldWidth = SlotW + 1,
    localparam int unsigned CqEvents = 3
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       fetch_enable,
    input  logic                       admin_room,
    input  logic                       tbl_wr_valid,
    input  tbl_wr_t                    tbl_wr,
    input  logic                       sq_db_valid,
    input  doorbell_t                  sq_db,
    output logic                       db_bad,
    output logic       [NumQueues-1:0] eligible,
    output sq_prio_e                   prio          [NumQueues],
    input  logic                       grant_valid,
    input  qid_t                       grant_qid,
    input  logic                       read_valid,
    input  qid_t                       read_qid,
    output qptr_t                      read_ptr,
    output qptr_t                      read_tail,
    output qptr_t                      read_size,
    output qid_t                       read_cqid,
    output logic                       read_enabled,
    output sq_prio_e                   read_prio,
    output host_addr_t                 read_base,
    input  logic                       issue_valid,
    input  logic                       cancel_valid,
    input  logic                       cq_block,
    input  qid_t                       issue_qid,
    input  qptr_t                      issue_next_ptr,
    input  qid_t                       parse_qid,
    input  logic                       end_valid,
    input  logic                       rewind,
    input  qptr_t                      rewind_ptr,
    input  logic                       take_valid,
    input  qptr_t                      take_ptr,
    input  logic                       fail_valid,
    input  logic                       fail_ns_known,
    input  ns_t                        fail_ns,
    input  logic                       release_valid,
    input  logic                       release_shared,
    input  logic                       release_floor,
    input  logic                       release_admin,
    input  ns_t                        release_ns,
    input  qid_t                       release_sqid,
    input  logic       [ CqEvents-1:0] cq_event_valid,
    input  qid_t                       cq_event_qid  [ CqEvents],
    input  qid_t                       count_qid,
    output logic       [HeldWidth-1:0] count,
    output qptr_t                      sq_head       [NumQueues]
);

  typedef logic [HeldWidth-1:0] held_t;

  logic     [NumQueues-1:0] sq_enabled;
  logic     [NumQueues-1:0] sq_stopped;
  sq_prio_e                 sq_prio          [NumQueues];
  qid_t                     sq_cqid          [NumQueues];
  qptr_t                    sq_size          [NumQueues];
  qptr_t                    sq_tail          [NumQueues];
  qptr_t                    sq_fetch         [NumQueues];
  qptr_t                    sq_head_q        [NumQueues];
  logic     [NumQueues-1:0] sq_busy;
  logic     [NumQueues-1:0] sq_slot_wait;
  logic     [NumQueues-1:0] sq_wait_ns_known;
  ns_t                      sq_wait_ns       [NumQueues];
  logic     [NumQueues-1:0] sq_cq_wait;
  held_t                    sq_held          [NumQueues];

  logic     [         63:0] stage_base;
  logic     [         23:0] stage_word2;
  logic     [          2:0] stage_valid;
  qid_t                     stage_index;
  logic                     commit;
  qid_t                     commit_qid;
  logic                     commit_base;
  logic                     commit_word2;
  logic                     db_enabled;
  qptr_t                    db_size;
  logic                     db_ok;
  qptr_t                    parse_size;
  qptr_t                    head_next;

  // Table writes take effect on word 3. Words 0 to 2 are staged with their
  // index, and word 3 applies only those staged for the same entry, so firmware
  // can stop or restart a queue by writing word 3 alone.
  assign commit = tbl_wr_valid && tbl_wr.table_id == TblSq && tbl_wr.word == 4'd3
      && 32'(tbl_wr.index) < NumQueues;
  assign commit_qid = qid_t'(tbl_wr.index);
  assign commit_base = commit && stage_index == commit_qid && stage_valid[1:0] == 2'b11;
  assign commit_word2 = commit && stage_index == commit_qid && stage_valid[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_base  <= '0;
      stage_word2 <= '0;
      stage_valid <= '0;
      stage_index <= '0;
    end else if (tbl_wr_valid && tbl_wr.table_id == TblSq) begin
      if (tbl_wr.word == 4'd3) stage_valid <= '0;
      else if (tbl_wr.word < 4'd3) begin
        stage_index <= qid_t'(tbl_wr.index);
        if (qid_t'(tbl_wr.index) != stage_index) stage_valid <= 3'b001 << tbl_wr.word[1:0];
        else stage_valid[tbl_wr.word[1:0]] <= 1'b1;
      end
      if (tbl_wr.word == 4'd0) stage_base[31:0] <= tbl_wr.data;
      if (tbl_wr.word == 4'd1) stage_base[63:32] <= tbl_wr.data;
      if (tbl_wr.word == 4'd2) stage_word2 <= tbl_wr.data[23:0];
    end
  end

  // Doorbells
  assign db_enabled = (32'(sq_db.qid) < NumQueues) ? sq_enabled[sq_db.qid] : 1'b0;
  assign db_size = (32'(sq_db.qid) < NumQueues) ? sq_size[sq_db.qid] : '0;
  assign db_ok = sq_db_valid && db_enabled && sq_db.value <= db_size;
  assign db_bad = sq_db_valid && !db_ok;

  // Base addresses
  cbg_ram_1r1w #(
      .Depth    (NumQueues),
      .Width    (HostAddrW),
      .OutputReg(1'b0)
  ) u_base_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (commit_base),
      .wr_addr(commit_qid),
      .wr_data(stage_base),
      .rd_en  (read_valid),
      .rd_addr(read_qid),
      .rd_data(read_base)
  );

  // Issue stage read
  assign read_ptr = (32'(read_qid) < NumQueues) ? sq_fetch[read_qid] : '0;
  assign read_tail = (32'(read_qid) < NumQueues) ? sq_tail[read_qid] : '0;
  assign read_size = (32'(read_qid) < NumQueues) ? sq_size[read_qid] : '0;
  assign read_cqid = (32'(read_qid) < NumQueues) ? sq_cqid[read_qid] : '0;
  assign read_enabled = (32'(read_qid) < NumQueues) ?
      sq_enabled[read_qid] && !sq_stopped[read_qid] : 1'b0;
  assign read_prio = (32'(read_qid) < NumQueues) ? sq_prio[read_qid] : PrioUrgent;

  // Eligibility
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eligible <= '0;
    end else begin
      for (int q = 0; q < int'(NumQueues); q++) begin
        eligible[q] <= sq_enabled[q] && !sq_stopped[q] && fetch_enable
            && sq_fetch[q] != sq_tail[q] && !sq_busy[q] && !sq_slot_wait[q] && !sq_cq_wait[q]
            && (q != 0 || admin_room);
      end
    end
  end

  assign parse_size = (32'(parse_qid) < NumQueues) ? sq_size[parse_qid] : '0;
  assign head_next  = (take_ptr == parse_size) ? '0 : take_ptr + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_enabled       <= '0;
      sq_stopped       <= '0;
      sq_busy          <= '0;
      sq_slot_wait     <= '0;
      sq_wait_ns_known <= '0;
      sq_cq_wait       <= '0;
      for (int q = 0; q < int'(NumQueues); q++) begin
        sq_prio[q]    <= PrioUrgent;
        sq_cqid[q]    <= '0;
        sq_size[q]    <= '0;
        sq_tail[q]    <= '0;
        sq_fetch[q]   <= '0;
        sq_head_q[q]  <= '0;
        sq_wait_ns[q] <= '0;
        sq_held[q]    <= '0;
      end
    end else begin
      for (int q = 0; q < int'(NumQueues); q++) begin
        logic slot_clear;
        logic cq_clear;
        logic parsed;
        slot_clear = release_shared
            || (q == 0 ? release_admin
                       : (release_floor && sq_wait_ns_known[q] && sq_wait_ns[q] == release_ns));
        cq_clear = 1'b0;
        for (int e = 0; e < int'(CqEvents); e++) begin
          if (cq_event_valid[e] && cq_event_qid[e] == sq_cqid[q]) cq_clear = 1'b1;
        end
        parsed = parse_qid == qid_t'(q);

        if (db_ok && sq_db.qid == qid_t'(q)) sq_tail[q] <= sq_db.value;

        // Bursts
        if (grant_valid && grant_qid == qid_t'(q)) sq_busy[q] <= 1'b1;
        if (cancel_valid && issue_qid == qid_t'(q)) sq_busy[q] <= 1'b0;
        if (issue_valid && issue_qid == qid_t'(q)) sq_fetch[q] <= issue_next_ptr;
        if (end_valid && parsed) begin
          sq_busy[q] <= 1'b0;
          if (rewind) sq_fetch[q] <= rewind_ptr;
        end
        if (take_valid && parsed) sq_head_q[q] <= head_next;

        // Slot back-off
        if (slot_clear) sq_slot_wait[q] <= 1'b0;
        else if (fail_valid && parsed) begin
          sq_slot_wait[q]     <= 1'b1;
          sq_wait_ns_known[q] <= fail_ns_known;
          sq_wait_ns[q]       <= fail_ns;
        end

        // CQ back-off
        if (cq_clear) sq_cq_wait[q] <= 1'b0;
        else if (cq_block && issue_qid == qid_t'(q)) sq_cq_wait[q] <= 1'b1;

        // Slots held
        sq_held[q] <= sq_held[q] + held_t'(take_valid && parsed)
            - held_t'(release_valid && release_sqid == qid_t'(q));

        // Table entry, last so that enabling resets the pointers
        if (commit && commit_qid == qid_t'(q)) begin
          sq_enabled[q] <= tbl_wr.data[0];
          sq_stopped[q] <= tbl_wr.data[1];
          sq_prio[q]    <= sq_prio_e'(tbl_wr.data[3:2]);
          if (commit_word2) begin
            sq_cqid[q] <= qid_t'(stage_word2[23:16]);
            sq_size[q] <= stage_word2[15:0];
          end
          sq_cq_wait[q] <= 1'b0;
          if (tbl_wr.data[0] && !sq_enabled[q]) begin
            sq_tail[q]      <= '0;
            sq_fetch[q]     <= '0;
            sq_head_q[q]    <= '0;
            sq_slot_wait[q] <= 1'b0;
          end
        end
      end
    end
  end

  assign prio  = sq_prio;
  assign count = (32'(count_qid) < NumQueues) ? sq_held[count_qid] : '0;

  for (genvar q = 0; q < NumQueues; q++) begin : g_head
    assign sq_head[q] = sq_head_q[q];
  end

`ifndef SYNTHESIS
  // One burst per queue
  assert property (@(posedge clk) disable iff (!rst_n) !grant_valid || !sq_busy[grant_qid])
  else $error("grant to a queue with a burst in flight");
  assert property (@(posedge clk) disable iff (!rst_n) !issue_valid || sq_busy[issue_qid])
  else $error("burst issued for a queue that was not granted");

  // Slot counts never wrap
  assert property (@(posedge clk) disable iff (!rst_n)
      !release_valid || 32'(release_sqid) >= NumQueues || sq_held[release_sqid] != '0
      || (take_valid && parse_qid == release_sqid))
  else $error("slot freed for a queue that holds none");
`endif

endmodule
