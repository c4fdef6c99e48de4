// Turns a DMA request into the one or two host page pieces of its task, which
// then wait in the namespace queues of the data engines. The task record
// written at task creation gives the command's PRPs and the task's place in
// the transfer, and a table by tag gives its namespace. Entries of a PRP list are read from the host
// as they are needed: entries on the first list page are read with up to
// Pending reads in flight, and entries behind a chain pointer are found by a
// walker that follows the chain one read at a time. The record of an SGL task
// is flagged in its top bit and goes to the SGL resolver as it is.
module cbg_prp_resolve
  import cbg_pkg::*;
#(
    parameter cbg_cfg_t Cfg = CbgCfgFull,
    parameter type dma_req_t = cbg_pkg::dma_req_t,
    parameter type haxi_ar_t = cbg_pkg::haxi_ar_t,
    parameter type haxi_r_t = cbg_pkg::haxi_r_t,
    parameter type admin_dma_req_t = cbg_pkg::admin_dma_req_t,
    parameter type desc_t = logic,
    parameter type done_t = logic,
    parameter type sgl_req_t = cbg_sgl_pkg::sgl_req_t,
    parameter int unsigned RecordWidth = 64,
    parameter int unsigned Pending = 8,
    parameter logic [HostIdW-2:0] FirstId = 7'd64
) (
    input logic clk,
    input logic rst_n,
    input logic record_valid,
    // Sized for the full configuration, so a smaller one leaves the top bits
    // unused
    /* verilator lint_off UNUSEDSIGNAL */
    input tag_t record_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [RecordWidth-1:0] record,
    input logic ns_note_valid,
    // Sized for the full configuration, so a smaller one leaves the top bits
    // unused
    /* verilator lint_off UNUSEDSIGNAL */
    input tag_t ns_note_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input ns_t ns_note_ns,
    input logic dma_req_valid,
    output logic dma_req_ready,
    input dma_req_t dma_req,
    input logic admin_valid,
    output logic admin_ready,
    input admin_dma_req_t admin_req,
    output logic list_ar_valid,
    input logic list_ar_ready,
    output haxi_ar_t list_ar,
    input logic list_r_valid,
    input haxi_r_t list_r,
    output logic task_valid,
    input logic task_ready,
    output logic task_write,
    output ns_t task_ns,
    output desc_t task_desc,
    output logic error_valid,
    input logic error_ready,
    output done_t error_done,
    output logic sgl_req_valid,
    // Read only with Cfg.Sgl set
    /* verilator lint_off UNUSEDSIGNAL */
    input logic sgl_req_ready,
    /* verilator lint_on UNUSEDSIGNAL */
    output sgl_req_t sgl_req,
    output logic idle
);

  localparam int unsigned PageBits = 12;
  localparam int unsigned XferWidth = 28;
  localparam int unsigned EntryCountWidth = 17;
  localparam int unsigned PendingWidth = $clog2(Pending);
  localparam logic [HostIdW-2:0] WalkId = FirstId + 7'(Pending);

  typedef struct packed {
    host_addr_t                 prp1;
    host_addr_t                 prp2;
    logic [XferWidth-1:0]       xfer_offset;
    logic [12:0]                length;
    line_idx_t                  first_line;
    logic [EntryCountWidth-1:0] list_entries;
  } record_t;

  // Request with its record and the page split of its data
  typedef struct packed {
    logic                       admin;
    tag_t                       tag;
    ns_t                        ns;
    dma_op_e                    op;
    buf_id_t                    buf_id;
    record_t                    rec;
    logic [EntryCountWidth-1:0] first_page;
    logic [PageBits-1:0]        page_offset;
    logic [12:0]                len0;
    logic                       two_pieces;
  } ctx_t;

  typedef enum logic [2:0] {
    WkIdle,
    WkStep,
    WkRead,
    WkWait,
    WkDone
  } walk_e;

  // Intake
  logic                                 s0_valid;
  logic                                 s0_admin;
  dma_req_t                             s0_req;
  admin_dma_req_t                       s0_admin_req;
  logic                                 s1_valid;
  ctx_t                                 s1;
  logic           [    RecordWidth-1:0] ram_rd_data;
  ns_t                                  ns_rd_data;
  logic                                 take_dma;
  logic                                 take_admin;
  record_t                              s0_record;
  logic                                 s0_sgl;

  // Classification of s1
  logic                                 s1_list;
  logic                                 s1_need_a;
  logic                                 s1_need_b;
  logic           [EntryCountWidth-1:0] s1_first_entry;
  logic                                 s1_two_entries;
  logic           [EntryCountWidth-1:0] s1_data_entries;
  logic           [               63:0] s1_entry_addr;
  logic                                 s1_fast;
  logic                                 s1_direct;
  logic                                 s1_fast_issue;
  logic                                 s1_to_build;

  // Pending first-page reads
  logic                                 pend_valid        [Pending];
  logic                                 pend_done         [Pending];
  logic                                 pend_error        [Pending];
  logic           [                2:0] pend_lane         [Pending];
  logic                                 pend_beat         [Pending];
  ctx_t                                 pend_ctx          [Pending];
  host_addr_t                           pend_first        [Pending];
  host_addr_t                           pend_second       [Pending];
  logic                                 free_found;
  logic           [   PendingWidth-1:0] free_slot;
  logic           [   PendingWidth-1:0] issue_slot;
  logic                                 issue_held;
  logic           [   PendingWidth-1:0] issue_held_slot;
  logic                                 done_found;
  logic           [   PendingWidth-1:0] done_slot;
  logic           [   PendingWidth-1:0] r_slot;
  logic                                 r_pending;

  // Walker
  walk_e                                walk;
  logic                                 walk_second;
  host_addr_t                           walk_base;
  logic           [EntryCountWidth-1:0] walk_index;
  logic           [EntryCountWidth-1:0] walk_left;
  logic           [                9:0] walk_cap;
  logic                                 walk_chain;
  logic                                 walk_error;
  logic                                 walk_bad_offset;
  host_addr_t                           walk_first;
  host_addr_t                           walk_second_entry;
  logic                                 walk_r;

  // Build
  logic                                 build_valid;
  ctx_t                                 build_ctx;
  host_addr_t                           build_first;
  host_addr_t                           build_second;
  logic                                 build_error;
  logic                                 build_bad_offset;
  logic                                 build_take;
  logic                                 build_from_pend;
  desc_t                                build_desc;
  done_t                                build_done;
  logic                                 build_is_error;
  logic                                 build_ready;

  // Task records
  cbg_ram_1r1w #(
      .Depth    (Cfg.NumTags),
      .Width    (RecordWidth),
      .OutputReg(1'b0)
  ) u_records (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (record_valid),
      .wr_addr($clog2(Cfg.NumTags)'(record_tag)),
      .wr_data(record),
      .rd_en  (take_dma),
      .rd_addr($clog2(Cfg.NumTags)'(dma_req.tag)),
      .rd_data(ram_rd_data)
  );

  cbg_ram_1r1w #(
      .Depth    (Cfg.NumTags),
      .Width    ($bits(ns_t)),
      .OutputReg(1'b0)
  ) u_namespaces (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (ns_note_valid),
      .wr_addr($clog2(Cfg.NumTags)'(ns_note_tag)),
      .wr_data(ns_note_ns),
      .rd_en  (take_dma),
      .rd_addr($clog2(Cfg.NumTags)'(dma_req.tag)),
      .rd_data(ns_rd_data)
  );

  // Intake: one request at a time, admin first
  assign admin_ready   = !s0_valid && !s1_valid;
  assign dma_req_ready = !s0_valid && !s1_valid && !admin_valid;
  assign take_admin    = admin_valid && admin_ready;
  assign take_dma      = dma_req_valid && dma_req_ready;

  always_comb begin
    if (s0_admin) begin
      s0_record.prp1 = s0_admin_req.prp1;
      s0_record.prp2 = s0_admin_req.prp2;
      s0_record.xfer_offset = '0;
      s0_record.length = s0_admin_req.length;
      s0_record.first_line = '0;
      s0_record.list_entries = ((EntryCountWidth'(s0_admin_req.prp1[PageBits-1:0]) +
                                 EntryCountWidth'(s0_admin_req.length) + EntryCountWidth'(4095)) >>
                                PageBits) - 1'b1;
    end else begin
      s0_record = record_t'(ram_rd_data[$bits(record_t)-1:0]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s0_valid     <= 1'b0;
      s0_admin     <= 1'b0;
      s0_req       <= '0;
      s0_admin_req <= '0;
      s1_valid     <= 1'b0;
      s1           <= '0;
    end else begin
      if (take_admin || take_dma) begin
        s0_valid     <= 1'b1;
        s0_admin     <= take_admin;
        s0_req       <= dma_req;
        s0_admin_req <= admin_req;
      end else if (s0_valid && !s0_sgl) begin
        logic [XferWidth:0] position;
        logic [       12:0] room;
        s0_valid  <= 1'b0;
        s1_valid  <= 1'b1;
        s1.admin  <= s0_admin;
        s1.tag    <= s0_admin ? '0 : s0_req.tag;
        s1.ns     <= s0_admin ? '0 : ns_rd_data;
        s1.op     <= s0_admin ? (s0_admin_req.to_host ? DmaToHost : DmaToBuffer) : s0_req.op;
        s1.buf_id <= s0_admin ? s0_admin_req.buf_id : s0_req.buf_id;
        s1.rec    <= s0_record;
        position = (XferWidth + 1)'(s0_record.prp1[PageBits-1:0]) + (XferWidth + 1)'(s0_record.xfer_offset);
        room = 13'd4096 - 13'(position[PageBits-1:0]);
        s1.first_page  <= EntryCountWidth'(position >> PageBits);
        s1.page_offset <= position[PageBits-1:0];
        s1.len0        <= (s0_record.length < room) ? s0_record.length : room;
        s1.two_pieces  <= s0_record.length > room;
      end
      if (s1_valid && (s1_to_build || s1_fast_issue)) s1_valid <= 1'b0;
      if (sgl_req_valid && sgl_req_ready) s0_valid <= 1'b0;
    end
  end

  // SGL tasks
  if (Cfg.Sgl != 0) begin : g_sgl
    assign s0_sgl = !s0_admin && ram_rd_data[RecordWidth-1];

    always_comb begin
      sgl_req        = '0;
      sgl_req.tag    = s0_req.tag;
      sgl_req.op     = s0_req.op;
      sgl_req.buf_id = s0_req.buf_id;
      sgl_req.rec    = ram_rd_data[$bits(sgl_req.rec)-1:0];
    end
  end else begin : g_prp
    assign s0_sgl  = 1'b0;
    assign sgl_req = '0;
  end

  assign sgl_req_valid = s0_valid && s0_sgl;

  // Which list entries s1 needs: entry p-1 for its first page p, entry p for the second
  assign s1_list = s1.rec.list_entries > 17'd1;
  assign s1_need_a = s1_list && s1.first_page != '0;
  assign s1_need_b = s1_list && s1.two_pieces;
  assign s1_first_entry = s1_need_a ? s1.first_page - 1'b1 : s1.first_page;
  assign s1_two_entries = s1_need_a && s1_need_b;

  always_comb begin
    logic [9:0] capacity;
    capacity = 10'd512 - {1'b0, s1.rec.prp2[PageBits-1:3]};
    s1_data_entries = (s1.rec.list_entries <= EntryCountWidth'(capacity)) ? s1.rec.list_entries :
        EntryCountWidth'(capacity) - 1'b1;
  end

  assign s1_entry_addr = s1.rec.prp2 + {44'd0, s1_first_entry, 3'd0};
  assign s1_direct = !s1_need_a && !s1_need_b;
  assign s1_fast = s1_first_entry + EntryCountWidth'(s1_two_entries) < s1_data_entries;

  // Fast list read
  assign s1_fast_issue = s1_valid && !s1_direct && s1_fast && free_found && list_ar_ready &&
      walk == WkIdle;

  always_comb begin
    list_ar = '0;
    list_ar_valid = 1'b0;
    if (walk == WkRead) begin
      list_ar_valid = 1'b1;
      list_ar.id = {1'b0, WalkId};
      list_ar.addr = walk_base + {44'd0, walk_chain ? 17'(walk_cap - 1'b1) : walk_index, 3'd0};
    end else if (s1_valid && !s1_direct && s1_fast && free_found && walk == WkIdle) begin
      list_ar_valid = 1'b1;
      list_ar.id = {1'b0, FirstId + 7'(issue_slot)};
      list_ar.addr = s1_entry_addr;
      list_ar.len = (s1_two_entries && s1_entry_addr[5:3] == 3'd7) ? 8'd1 : 8'd0;
    end
  end

  // Pending slots
  always_comb begin
    free_found = 1'b0;
    free_slot  = '0;
    done_found = 1'b0;
    done_slot  = '0;
    for (int slot = Pending - 1; slot >= 0; slot--) begin
      if (!pend_valid[slot]) begin
        free_found = 1'b1;
        free_slot  = PendingWidth'(slot);
      end
      if (pend_valid[slot] && pend_done[slot]) begin
        done_found = 1'b1;
        done_slot  = PendingWidth'(slot);
      end
    end
  end

  // A list read keeps its ID while it waits for the address channel, even if
  // a lower slot frees up meanwhile
  assign issue_slot = issue_held ? issue_held_slot : free_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_held      <= 1'b0;
      issue_held_slot <= '0;
    end else begin
      issue_held      <= list_ar_valid && !list_ar_ready && walk != WkRead;
      issue_held_slot <= issue_slot;
    end
  end

  assign r_slot = PendingWidth'(list_r.id[HostIdW-2:0] - FirstId);
  assign r_pending = list_r_valid && list_r.id[HostIdW-2:0] != WalkId;
  assign walk_r = list_r_valid && list_r.id[HostIdW-2:0] == WalkId;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < int'(Pending); slot++) begin
        pend_valid[slot]  <= 1'b0;
        pend_done[slot]   <= 1'b0;
        pend_error[slot]  <= 1'b0;
        pend_lane[slot]   <= '0;
        pend_beat[slot]   <= 1'b0;
        pend_ctx[slot]    <= '0;
        pend_first[slot]  <= '0;
        pend_second[slot] <= '0;
      end
    end else begin
      if (s1_fast_issue) begin
        pend_valid[issue_slot] <= 1'b1;
        pend_done[issue_slot]  <= 1'b0;
        pend_error[issue_slot] <= 1'b0;
        pend_lane[issue_slot]  <= s1_entry_addr[5:3];
        pend_beat[issue_slot]  <= 1'b0;
        pend_ctx[issue_slot]   <= s1;
      end
      if (r_pending) begin
        if (list_r.resp != 2'b00) pend_error[r_slot] <= 1'b1;
        if (!pend_beat[r_slot]) begin
          pend_first[r_slot]  <= list_r.data[{pend_lane[r_slot], 6'd0}+:64];
          pend_second[r_slot] <= list_r.data[{pend_lane[r_slot]+3'd1, 6'd0}+:64];
        end else begin
          pend_second[r_slot] <= list_r.data[63:0];
        end
        pend_beat[r_slot] <= 1'b1;
        if (list_r.last) pend_done[r_slot] <= 1'b1;
      end
      if (build_take && build_from_pend) pend_valid[done_slot] <= 1'b0;
    end
  end

  // Chain walker for entries past the first list page
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk              <= WkIdle;
      walk_second       <= 1'b0;
      walk_base         <= '0;
      walk_index        <= '0;
      walk_left         <= '0;
      walk_cap          <= '0;
      walk_chain        <= 1'b0;
      walk_error        <= 1'b0;
      walk_bad_offset   <= 1'b0;
      walk_first        <= '0;
      walk_second_entry <= '0;
    end else begin
      case (walk)
        WkIdle: begin
          if (s1_valid && !s1_direct && !s1_fast) begin
            walk            <= WkStep;
            walk_second     <= 1'b0;
            walk_base       <= s1.rec.prp2;
            walk_index      <= s1_first_entry;
            walk_left       <= s1.rec.list_entries;
            walk_cap        <= 10'd512 - {1'b0, s1.rec.prp2[PageBits-1:3]};
            walk_error      <= 1'b0;
            walk_bad_offset <= 1'b0;
          end
        end

        WkStep: begin
          walk_chain <= !(walk_left <= 17'(walk_cap) || walk_index < 17'(walk_cap) - 1'b1);
          walk <= WkRead;
        end

        WkRead: begin
          if (list_ar_ready) walk <= WkWait;
        end

        WkWait: begin
          if (walk_r) begin
            if (list_r.resp != 2'b00) walk_error <= 1'b1;
            if (walk_chain) begin
              if (list_r.data[{walk_base[5:3]+3'(walk_cap-1'b1), 6'd0}+:3] != 0)
                walk_bad_offset <= 1'b1;
              walk_base <= list_r.data[{walk_base[5:3]+3'(walk_cap-1'b1), 6'd0}+:64];
              walk_index <= walk_index - 17'(walk_cap - 1'b1);
              walk_left <= walk_left - 17'(walk_cap - 1'b1);
              walk_cap   <= 10'd512 - {1'b0, list_r.data[{walk_base[5:3] + 3'(walk_cap - 1'b1), 6'd0}+3+:9]};
              walk <= (list_r.resp != 2'b00) ? WkDone : WkStep;
            end else if (!walk_second && s1_two_entries) begin
              walk_first  <= list_r.data[{walk_base[5:3]+3'(walk_index), 6'd0}+:64];
              walk_second <= 1'b1;
              walk_base   <= s1.rec.prp2;
              walk_index  <= s1_first_entry + 1'b1;
              walk_left   <= s1.rec.list_entries;
              walk_cap    <= 10'd512 - {1'b0, s1.rec.prp2[PageBits-1:3]};
              walk        <= (list_r.resp != 2'b00) ? WkDone : WkStep;
            end else begin
              if (walk_second) begin
                walk_second_entry <= list_r.data[{walk_base[5:3]+3'(walk_index), 6'd0}+:64];
              end else begin
                walk_first <= list_r.data[{walk_base[5:3]+3'(walk_index), 6'd0}+:64];
              end
              walk <= WkDone;
            end
          end
        end

        WkDone: begin
          if (s1_to_build) walk <= WkIdle;
        end

        default: walk <= WkIdle;
      endcase
    end
  end

  // Build input: finished pending reads first, then s1 when direct or walked
  always_comb begin
    build_from_pend  = done_found;
    build_valid      = 1'b0;
    build_ctx        = s1;
    build_first      = '0;
    build_second     = '0;
    build_error      = 1'b0;
    build_bad_offset = 1'b0;
    if (done_found) begin
      build_valid  = 1'b1;
      build_ctx    = pend_ctx[done_slot];
      build_first  = pend_first[done_slot];
      build_second = pend_second[done_slot];
      build_error  = pend_error[done_slot];
    end else if (s1_valid && (s1_direct || walk == WkDone)) begin
      build_valid      = 1'b1;
      build_first      = walk_first;
      build_second     = walk_second ? walk_second_entry : walk_first;
      // The walker's flags belong to the last walk, which a direct task did not use
      build_error      = !s1_direct && walk_error;
      build_bad_offset = !s1_direct && walk_bad_offset;
    end
  end

  // Segments
  always_comb begin
    logic                                list;
    logic                                need_a;
    logic                                need_b;
    host_addr_t                          entry_a;
    host_addr_t                          entry_b;
    logic       [HostAddrW-PageBits-1:0] frame_a;
    host_addr_t                          page_b;
    status_t                             status;

    list = build_ctx.rec.list_entries > 17'd1;
    need_a = list && build_ctx.first_page != '0;
    need_b = list && build_ctx.two_pieces;
    entry_a = build_first;
    entry_b = need_a ? build_second : build_first;

    if (build_ctx.first_page == '0) frame_a = build_ctx.rec.prp1[HostAddrW-1:PageBits];
    else if (!list) frame_a = build_ctx.rec.prp2[HostAddrW-1:PageBits];
    else frame_a = entry_a[HostAddrW-1:PageBits];
    page_b = list ? entry_b : {build_ctx.rec.prp2[HostAddrW-1:PageBits], 12'd0};

    status = StsSuccess;
    if (build_error) status = StsDataTransferError;
    else if (build_bad_offset || (need_a && entry_a[PageBits-1:0] != 0) ||
             (need_b && entry_b[PageBits-1:0] != 0)) begin
      status = StsInvalidPrpOffset;
    end

    build_desc            = '0;
    build_desc.admin      = build_ctx.admin;
    build_desc.tag        = build_ctx.tag;
    build_desc.buf_id     = build_ctx.buf_id;
    build_desc.zero       = build_ctx.op == DmaZeroHost;
    build_desc.first_line = build_ctx.rec.first_line;
    build_desc.addr0      = {frame_a, build_ctx.page_offset};
    build_desc.len0       = build_ctx.len0;
    build_desc.addr1      = page_b;
    build_desc.len1       = build_ctx.rec.length - build_ctx.len0;

    build_done            = '0;
    build_done.admin      = build_ctx.admin;
    build_done.tag        = build_ctx.tag;
    build_done.status     = status;
    build_is_error        = status != StsSuccess;
  end

  assign build_ready = build_is_error ? error_ready : task_ready;

  assign build_take  = build_valid && build_ready;
  assign s1_to_build = build_take && !build_from_pend;

  assign error_valid = build_valid && build_is_error;
  assign error_done  = build_done;
  assign task_valid  = build_valid && !build_is_error;
  assign task_write  = build_ctx.op != DmaToBuffer;
  assign task_ns     = build_ctx.ns;
  assign task_desc   = build_desc;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle <= 1'b1;
    end else begin
      logic busy;
      busy = s0_valid || s1_valid || walk != WkIdle;
      for (int slot = 0; slot < int'(Pending); slot++) busy = busy | pend_valid[slot];
      idle <= !busy;
    end
  end

`ifndef SYNTHESIS
  // List reads
  assert property (@(posedge clk) disable iff (!rst_n) r_pending |-> pend_valid[r_slot] && !pend_done[r_slot])
  else $error("list read data for an idle slot");
  assert property (@(posedge clk) disable iff (!rst_n) walk_r |-> walk == WkWait)
  else $error("walker data while not waiting");
  assert property (@(posedge clk) disable iff (!rst_n) s1_valid && !s1_direct |-> s1.rec.prp2[2:0] == 0)
  else $error("PRP list pointer not qword aligned");
  assert property (@(posedge clk) disable iff (!rst_n) list_ar_valid && !list_ar_ready |=> list_ar_valid)
  else $error("list read dropped");
`endif

endmodule
