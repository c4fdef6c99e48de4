// Completion queues: the queue table, head doorbells, per-CQ lists of
// finished commands and the CQE writes. Finished commands wait in a linked
// list per CQ, threaded through a next-slot RAM, so a full CQ holds back only
// its own list. A round-robin pick among CQs with room builds one CQE a cycle
// and a slot is freed once its CQE write response is back.
module cbg_cq_post_queue
  import cbg_pkg::*;
#(
    parameter cbg_cfg_t Cfg = CbgCfgFull,
    parameter type doorbell_t = cbg_pkg::doorbell_t,
    parameter type tbl_wr_t = cbg_pkg::tbl_wr_t,
    parameter type slot_free_t = cbg_pkg::slot_free_t,
    parameter type cq_consumed_t = cbg_pkg::cq_consumed_t,
    parameter type haxi_aw_t = cbg_pkg::haxi_aw_t,
    parameter type haxi_w_t = cbg_pkg::haxi_w_t,
    parameter type haxi_b_t = cbg_pkg::haxi_b_t,
    parameter type completion_t = logic,
    parameter int unsigned WritesOutstanding = 8
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             cq_db_valid,
    input  doorbell_t                        cq_db,
    input  logic                             tbl_wr_valid,
    input  tbl_wr_t                          tbl_wr,
    input  logic                             completion_valid,
    input  completion_t                      completion,
    input  qptr_t                            sq_head          [Cfg.NumQueues],
    output logic                             slot_free_valid,
    output slot_free_t                       slot_free,
    output logic                             cq_consumed_valid,
    output cq_consumed_t                     cq_consumed,
    output logic                             host_aw_valid,
    input  logic                             host_aw_ready,
    output haxi_aw_t                         host_aw,
    output logic                             host_w_valid,
    input  logic                             host_w_ready,
    output haxi_w_t                          host_w,
    input  logic                             host_b_valid,
    output logic                             host_b_ready,
    input  haxi_b_t                          host_b,
    output logic                             written_valid,
    output qid_t                             written_cqid,
    output logic                             rewritten_valid,
    output qid_t                             rewritten_cqid,
    output logic         [Cfg.NumQueues-1:0] irq_enabled,
    output logic         [      VectorW-1:0] vector           [Cfg.NumQueues],
    output logic         [              7:0] coalesce_count   [Cfg.NumQueues],
    output logic         [              7:0] coalesce_time    [Cfg.NumQueues],
    output logic                             bad_doorbell,
    output logic                             cqe_error,
    output logic                             cmd_done,
    output logic                             cmd_error,
    output logic                             busy
);

  localparam int unsigned NumCq = Cfg.NumQueues;
  localparam int unsigned CqIndexW = $clog2(NumCq);
  localparam int unsigned SlotIndexW = $clog2(Cfg.NumSlots);
  localparam int unsigned CreditW = $clog2(WritesOutstanding + 1);

  // Arrays indexed by a queue number are padded to a power of two, so that no
  // read passes their end; the padding entries are constants.
  localparam int unsigned NumIndex = 1 << CqIndexW;

  typedef struct packed {
    qid_t        sqid;
    logic [15:0] cid;
    logic [31:0] dw0;
    status_t     status;
  } payload_t;

  typedef struct packed {
    host_addr_t addr;
    cqe_t       cqe;
  } cqe_write_t;

  typedef struct packed {
    slot_t slot;
    qid_t  sqid;
    qid_t  cqid;
    logic  error;
  } pending_write_t;

  // ---------------------------------------------------------------------------
  // Queue table
  // ---------------------------------------------------------------------------

  logic  [NumIndex-1:0] enabled;
  qptr_t                size         [NumIndex];
  qptr_t                tail         [NumIndex];
  qptr_t                head         [NumIndex];
  logic  [NumIndex-1:0] phase;
  logic                 table_write;
  logic                 table_hit;
  logic                 table_last;
  logic  [CqIndexW-1:0] table_index;
  logic  [        31:0] staged_word  [       3];
  logic  [CqIndexW-1:0] staged_index [       3];
  logic  [         2:0] staged_valid;
  logic                 base_apply;
  logic                 word2_apply;

  assign table_write = tbl_wr_valid && tbl_wr.table_id == TblCq;
  assign table_hit   = table_write && 32'(tbl_wr.index) < NumCq;
  assign table_last  = table_hit && tbl_wr.word == 4'd3;
  assign table_index = tbl_wr.index[CqIndexW-1:0];

  // Words 0 to 2 are staged with their entry, and a word 3 applies only those
  // of its own entry. Any word 3 drops them, as the SQ unit's copy of the CQ
  // size does, so that both units agree on the size after a word 3 alone.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged_word  <= '{default: '0};
      staged_index <= '{default: '0};
      staged_valid <= '0;
    end else if (table_write && tbl_wr.word == 4'd3) begin
      staged_valid <= '0;
    end else if (table_hit && tbl_wr.word < 4'd3) begin
      staged_word[tbl_wr.word[1:0]]  <= tbl_wr.data;
      staged_index[tbl_wr.word[1:0]] <= table_index;
      staged_valid[tbl_wr.word[1:0]] <= 1'b1;
    end
  end

  // The base RAM has no write mask, so the base needs both of its words
  assign base_apply = table_last && staged_valid[1:0] == 2'b11
      && staged_index[0] == table_index && staged_index[1] == table_index;
  assign word2_apply = table_last && staged_valid[2] && staged_index[2] == table_index;

  // Base addresses
  logic                      base_read;
  logic       [CqIndexW-1:0] base_read_index;
  host_addr_t                base_read_data;

  cbg_ram_1r1w #(
      .Depth(NumCq),
      .Width(HostAddrW),
      .OutputReg(1'b0)
  ) u_bases (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(base_apply),
      .wr_addr(table_index),
      .wr_data({staged_word[1], staged_word[0]}),
      .rd_en(base_read),
      .rd_addr(base_read_index),
      .rd_data(base_read_data)
  );

  // ---------------------------------------------------------------------------
  // Head doorbells
  // ---------------------------------------------------------------------------

  logic  doorbell_ok;
  qptr_t doorbell_head;
  qptr_t doorbell_size;
  qptr_t doorbell_count;

  assign doorbell_head = head[CqIndexW'(cq_db.qid)];
  assign doorbell_size = size[CqIndexW'(cq_db.qid)];
  assign doorbell_ok = enabled[CqIndexW'(cq_db.qid)] && cq_db.value <= doorbell_size;
  assign doorbell_count = (cq_db.value >= doorbell_head) ? cq_db.value - doorbell_head :
      cq_db.value - doorbell_head + doorbell_size + qptr_t'(1);

  // A discarded admin command never takes a CQ 0 entry, so its reservation
  // goes back to cbg_sq_fetch as if the host had consumed it. The return waits
  // for a cycle without a doorbell.
  qptr_t discard_owed;
  logic  discard_emit;

  assign discard_emit = !(cq_db_valid && doorbell_ok) && (discard_owed != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_consumed_valid <= 1'b0;
      cq_consumed <= '0;
      bad_doorbell <= 1'b0;
    end else begin
      cq_consumed_valid <= (cq_db_valid && doorbell_ok) || discard_emit;
      bad_doorbell <= cq_db_valid && !doorbell_ok;
      if (cq_db_valid && doorbell_ok) begin
        cq_consumed.cqid  <= cq_db.qid;
        cq_consumed.count <= doorbell_count;
      end else if (discard_emit) begin
        cq_consumed.cqid  <= '0;
        cq_consumed.count <= discard_owed;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Completion lists
  // ---------------------------------------------------------------------------

  logic  [NumIndex-1:0] list_valid;
  slot_t                list_head    [NumIndex];
  slot_t                list_tail    [NumIndex];
  logic                 append;
  logic                 discard_free;
  logic  [CqIndexW-1:0] append_cq;
  logic                 link_write;
  slot_t                link_addr;

  assign append = completion_valid && !completion.discard;
  assign discard_free = completion_valid && completion.discard;

  // Discard returns owed to CQ 0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      discard_owed <= '0;
    end else begin
      discard_owed <= (discard_emit ? '0 : discard_owed) + qptr_t'(discard_free);
    end
  end

  assign append_cq  = CqIndexW'(completion.cqid);
  assign link_write = append && list_valid[append_cq];
  assign link_addr  = list_tail[append_cq];

  // ---------------------------------------------------------------------------
  // CQE build
  // ---------------------------------------------------------------------------

  logic [NumIndex-1:0] room;
  logic [NumIndex-1:0] picking;
  logic [   NumCq-1:0] post_request;
  logic                pick_valid;
  logic [   NumCq-1:0] pick;
  logic [CqIndexW-1:0] pick_index;
  logic [ CreditW-1:0] in_flight;
  logic                credit_ok;
  logic                b_fire;

  assign credit_ok = 32'(in_flight) < WritesOutstanding;
  assign post_request = NumCq'(list_valid & room & ~picking & enabled) & {NumCq{credit_ok}};

  cbg_rr_arb #(
      .Requesters(NumCq)
  ) u_pick (
      .clk(clk),
      .rst_n(rst_n),
      .req(post_request),
      .hold(1'b0),
      .accept(pick_valid),
      .gnt_valid(pick_valid),
      .gnt(pick),
      .gnt_index(pick_index)
  );

  // Pick stage
  logic                    build_valid;
  logic     [CqIndexW-1:0] build_cq;
  slot_t                   build_slot;
  qptr_t                   build_tail;
  logic                    build_phase;
  slot_t                   pick_slot;
  slot_t                   next_slot_ram;
  slot_t                   next_slot;
  payload_t                payload;
  logic                    last_link_valid;
  slot_t                   last_link_addr;
  slot_t                   last_link_data;

  assign pick_slot = list_head[pick_index];
  assign base_read = pick_valid;
  assign base_read_index = pick_index;

  cbg_ram_1r1w #(
      .Depth(Cfg.NumSlots),
      .Width(SlotW),
      .OutputReg(1'b0)
  ) u_links (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(link_write),
      .wr_addr(SlotIndexW'(link_addr)),
      .wr_data(completion.slot),
      .rd_en(pick_valid),
      .rd_addr(SlotIndexW'(pick_slot)),
      .rd_data(next_slot_ram)
  );

  cbg_ram_1r1w #(
      .Depth(Cfg.NumSlots),
      .Width($bits(payload_t)),
      .OutputReg(1'b0)
  ) u_payloads (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(append),
      .wr_addr(SlotIndexW'(completion.slot)),
      .wr_data({completion.sqid, completion.cid, completion.dw0, completion.status}),
      .rd_en(pick_valid),
      .rd_addr(SlotIndexW'(pick_slot)),
      .rd_data(payload)
  );

  // A link written in the cycle of its read comes from this register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_link_valid <= 1'b0;
      last_link_addr  <= '0;
      last_link_data  <= '0;
    end else begin
      last_link_valid <= link_write;
      last_link_addr  <= link_addr;
      last_link_data  <= completion.slot;
    end
  end

  assign next_slot = (last_link_valid && last_link_addr == build_slot) ? last_link_data :
      next_slot_ram;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_valid <= 1'b0;
      build_cq <= '0;
      build_slot <= '0;
      build_tail <= '0;
      build_phase <= 1'b0;
    end else begin
      build_valid <= pick_valid;
      if (pick_valid) begin
        build_cq <= pick_index;
        build_slot <= pick_slot;
        build_tail <= tail[pick_index];
        build_phase <= phase[pick_index];
      end
    end
  end

  // List, tail and room per CQ
  for (genvar cq = 0; cq < NumIndex; cq++) begin : g_cq
    if (cq >= NumCq) begin : g_unused
      assign enabled[cq] = 1'b0;
      assign size[cq] = '0;
      assign tail[cq] = '0;
      assign head[cq] = '0;
      assign phase[cq] = 1'b0;
      assign list_valid[cq] = 1'b0;
      assign list_head[cq] = '0;
      assign list_tail[cq] = '0;
      assign room[cq] = 1'b0;
      assign picking[cq] = 1'b0;
    end else begin : g_used
      logic  appending;
      logic  popping;
      logic  picked;
      qptr_t tail_next;

      assign appending = append && 32'(append_cq) == cq;
      assign popping = build_valid && 32'(build_cq) == cq;
      assign picked = pick_valid && pick[cq];
      assign tail_next = (tail[cq] == size[cq]) ? '0 : tail[cq] + qptr_t'(1);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          list_valid[cq] <= 1'b0;
          list_head[cq]  <= '0;
          list_tail[cq]  <= '0;
        end else begin
          if (popping && list_tail[cq] == build_slot) begin
            list_valid[cq] <= appending;
            list_head[cq]  <= completion.slot;
          end else if (popping) begin
            list_head[cq] <= next_slot;
          end else if (appending && !list_valid[cq]) begin
            list_valid[cq] <= 1'b1;
            list_head[cq]  <= completion.slot;
          end
          if (appending) list_tail[cq] <= completion.slot;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          picking[cq] <= 1'b0;
          room[cq] <= 1'b0;
        end else begin
          picking[cq] <= picked;
          room[cq] <= tail_next != head[cq];
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          enabled[cq] <= 1'b0;
          irq_enabled[cq] <= 1'b0;
          size[cq] <= '0;
          vector[cq] <= '0;
          coalesce_count[cq] <= '0;
          coalesce_time[cq] <= '0;
          tail[cq] <= '0;
          head[cq] <= '0;
          phase[cq] <= 1'b1;
        end else if (table_last && 32'(tbl_wr.index) == cq) begin
          enabled[cq] <= tbl_wr.data[0];
          irq_enabled[cq] <= tbl_wr.data[1];
          coalesce_count[cq] <= tbl_wr.data[15:8];
          coalesce_time[cq] <= tbl_wr.data[23:16];
          if (word2_apply) begin
            size[cq]   <= staged_word[2][QSizeW-1:0];
            vector[cq] <= staged_word[2][16+:VectorW];
          end
          if (tbl_wr.data[0] && !enabled[cq]) begin
            tail[cq]  <= '0;
            head[cq]  <= '0;
            phase[cq] <= 1'b1;
          end
        end else begin
          if (picked) begin
            tail[cq] <= tail_next;
            if (tail[cq] == size[cq]) phase[cq] <= !phase[cq];
          end
          if (cq_db_valid && doorbell_ok && 32'(cq_db.qid) == cq) head[cq] <= cq_db.value;
        end
      end
    end
  end

  // A rewritten CQ entry flushes the interrupt state counted under the CQ
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rewritten_valid <= 1'b0;
      rewritten_cqid  <= '0;
    end else begin
      rewritten_valid <= table_last;
      rewritten_cqid  <= qid_t'(tbl_wr.index);
    end
  end

  // ---------------------------------------------------------------------------
  // CQE writes
  // ---------------------------------------------------------------------------

  cqe_write_t                                       build_write;
  pending_write_t                                   build_pending;
  logic                                             write_head_valid;
  logic                                             write_pop;
  cqe_write_t                                       write_head;
  logic                                             aw_sent;
  logic                                             w_sent;
  logic                                             aw_fire;
  logic                                             w_fire;
  logic                                             pending_valid;
  pending_write_t                                   pending_head;
  logic                                             unused_pending_ready;
  logic                                             unused_write_ready;
  logic           [$clog2(WritesOutstanding+1)-1:0] unused_write_count;
  logic           [$clog2(WritesOutstanding+1)-1:0] unused_pending_count;

  qptr_t                                            sq_head_padded       [NumIndex];

  for (genvar sq = 0; sq < NumIndex; sq++) begin : g_sq_head
    if (sq < NumCq) begin : g_used
      assign sq_head_padded[sq] = sq_head[sq];
    end else begin : g_unused
      assign sq_head_padded[sq] = '0;
    end
  end

  always_comb begin
    build_write.addr = base_read_data + (host_addr_t'(build_tail) << 4);
    build_write.cqe = '0;
    build_write.cqe.dw0 = payload.dw0;
    build_write.cqe.sqhd = sq_head_padded[CqIndexW'(payload.sqid)];
    build_write.cqe.sqid = 16'(payload.sqid);
    build_write.cqe.cid = payload.cid;
    build_write.cqe.phase = build_phase;
    build_write.cqe.sct = payload.status[10:8];
    build_write.cqe.sc = payload.status[7:0];
    build_pending.slot = build_slot;
    build_pending.sqid = payload.sqid;
    build_pending.cqid = qid_t'(build_cq);
    build_pending.error = payload.status != StsSuccess;
  end

  cbg_fifo #(
      .payload_t(cqe_write_t),
      .Depth(WritesOutstanding)
  ) u_write_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(build_valid),
      .in_ready(unused_write_ready),
      .in_data(build_write),
      .out_valid(write_head_valid),
      .out_ready(write_pop),
      .out_data(write_head),
      .count(unused_write_count)
  );

  cbg_fifo #(
      .payload_t(pending_write_t),
      .Depth(WritesOutstanding)
  ) u_pending_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(build_valid),
      .in_ready(unused_pending_ready),
      .in_data(build_pending),
      .out_valid(pending_valid),
      .out_ready(b_fire),
      .out_data(pending_head),
      .count(unused_pending_count)
  );

  // AW and W leave independently from the head entry
  assign host_aw_valid = write_head_valid && !aw_sent;
  assign host_w_valid = write_head_valid && !w_sent;
  assign aw_fire = host_aw_valid && host_aw_ready;
  assign w_fire = host_w_valid && host_w_ready;
  assign write_pop = write_head_valid && (aw_sent || aw_fire) && (w_sent || w_fire);

  assign host_aw.id = '0;
  assign host_aw.addr = write_head.addr;
  assign host_aw.len = 8'd0;
  assign host_w.data = LineW'(write_head.cqe) << (128 * write_head.addr[5:4]);
  assign host_w.strb = LineBytes'(16'hFFFF) << (16 * write_head.addr[5:4]);
  assign host_w.last = 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_sent <= 1'b0;
      w_sent  <= 1'b0;
    end else if (write_pop) begin
      aw_sent <= 1'b0;
      w_sent  <= 1'b0;
    end else begin
      if (aw_fire) aw_sent <= 1'b1;
      if (w_fire) w_sent <= 1'b1;
    end
  end

  // Write responses
  // A discarded admin command frees its slot on the same pulse as a write
  // response would, so B waits for that one cycle.
  assign host_b_ready = !discard_free;

  // Every CQE write uses ID 0, so responses come back in write order
  logic unused_b_id;
  assign unused_b_id = ^host_b.id;
  assign b_fire = host_b_valid && host_b_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else begin
      in_flight <= in_flight + CreditW'(pick_valid) - CreditW'(b_fire);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_free_valid <= 1'b0;
      slot_free <= '0;
      written_valid <= 1'b0;
      written_cqid <= '0;
      cqe_error <= 1'b0;
      cmd_done <= 1'b0;
      cmd_error <= 1'b0;
    end else begin
      slot_free_valid <= b_fire || discard_free;
      if (discard_free) begin
        slot_free.slot <= completion.slot;
        slot_free.sqid <= completion.sqid;
      end else begin
        slot_free.slot <= pending_head.slot;
        slot_free.sqid <= pending_head.sqid;
      end
      written_valid <= b_fire && host_b.resp == 2'b00;
      written_cqid <= pending_head.cqid;
      cqe_error <= b_fire && host_b.resp != 2'b00;
      // Statistics count I/O completions only
      cmd_done <= b_fire && pending_head.sqid != '0;
      cmd_error <= b_fire && pending_head.error && pending_head.sqid != '0;
    end
  end

  assign busy = list_valid != '0 || in_flight != '0 || build_valid;

`ifndef SYNTHESIS
  // Credits bound both FIFOs
  assert property (@(posedge clk) disable iff (!rst_n) build_valid |-> unused_write_ready && unused_pending_ready)
  else $error("CQE write queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n) host_b_valid |-> pending_valid)
  else $error("write response without a CQE write");

  // Host write channel
  assert property (@(posedge clk) disable iff (!rst_n)
      host_aw_valid && !host_aw_ready |=> host_aw_valid && $stable(
      host_aw
  ))
  else $error("AW dropped before ready");
  assert property (@(posedge clk) disable iff (!rst_n)
      host_w_valid && !host_w_ready |=> host_w_valid && $stable(
      host_w
  ))
  else $error("W dropped before ready");

  // Lists and picks
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pick))
  else $error("two CQs picked");
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> room[pick_index])
  else $error("CQE built for a full CQ");
  assert property (@(posedge clk) disable iff (!rst_n) completion_valid |-> 32'(completion.cqid) < NumCq)
  else $error("completion for a missing CQ");
`endif

endmodule
