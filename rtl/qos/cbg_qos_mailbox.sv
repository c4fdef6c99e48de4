// Admin mailbox between the hardware and firmware. Admin SQEs wait in a queue
// that firmware reads dword by dword and pops, firmware's completions queue
// toward cbg_cq_post, and a staging line and a DMA request move admin data
// through the reserved chunk buffer. Register reads are decoded here for the
// mailbox range and returned combinationally.
module cbg_qos_mailbox
  import cbg_pkg::*;
  import cbg_regs_pkg::*;
#(
    parameter cbg_cfg_t Cfg = CbgCfgFull,
    parameter type admin_sqe_t = cbg_pkg::admin_sqe_t,
    parameter type admin_cpl_t = cbg_pkg::admin_cpl_t,
    parameter type admin_dma_req_t = cbg_pkg::admin_dma_req_t,
    parameter type admin_dma_rsp_t = cbg_pkg::admin_dma_rsp_t,
    parameter type cb_rd_req_t = cbg_pkg::cb_rd_req_t,
    parameter type cb_rd_rsp_t = cbg_pkg::cb_rd_rsp_t,
    parameter type cb_wr_req_t = cbg_pkg::cb_wr_req_t
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  write_valid,
    input  logic           [15:0] write_addr,
    input  logic           [31:0] write_data,
    input  logic           [15:0] read_addr,
    output logic           [31:0] read_data,
    output logic                  sqe_pending,
    output logic                  dma_done_set,
    input  logic                  admin_sqe_valid,
    output logic                  admin_sqe_ready,
    input  admin_sqe_t            admin_sqe,
    output logic                  admin_cpl_valid,
    input  logic                  admin_cpl_ready,
    output admin_cpl_t            admin_cpl,
    output logic                  admin_dma_valid,
    input  logic                  admin_dma_ready,
    output admin_dma_req_t        admin_dma_req,
    input  logic                  admin_dma_rsp_valid,
    input  admin_dma_rsp_t        admin_dma_rsp,
    output logic                  cb_rd_valid,
    input  logic                  cb_rd_ready,
    output cb_rd_req_t            cb_rd,
    input  logic                  cb_rd_rsp_valid,
    input  cb_rd_rsp_t            cb_rd_rsp,
    output logic                  cb_wr_valid,
    input  logic                  cb_wr_ready,
    output cb_wr_req_t            cb_wr
);

  // The shared FIFO keeps only queues deeper than eight entries in RAM, and
  // eight SQEs in flops would pass the flop limit for arrays.
  localparam int unsigned SqeFifoDepth = 16;
  localparam int unsigned CplFifoDepth = 4;
  localparam int unsigned LineWords = LineW / 32;
  localparam buf_id_t AdminBuf = buf_id_t'(Cfg.NumBufs - 1);

  // Admin SQEs toward firmware
  logic                                    sqe_head_valid;
  admin_sqe_t                              sqe_head;
  logic       [$clog2(SqeFifoDepth+1)-1:0] sqe_count;
  logic                                    sqe_pop;

  assign sqe_pop = write_valid && (write_addr == CsrSqePop) && sqe_head_valid;
  assign sqe_pending = sqe_head_valid;

  cbg_fifo #(
      .payload_t(admin_sqe_t),
      .Depth(SqeFifoDepth)
  ) u_sqe_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(admin_sqe_valid),
      .in_ready(admin_sqe_ready),
      .in_data(admin_sqe),
      .out_valid(sqe_head_valid),
      .out_ready(sqe_pop),
      .out_data(sqe_head),
      .count(sqe_count)
  );

  // Admin completions from firmware
  admin_cpl_t                              cpl_staged;
  logic                                    cpl_push;
  logic                                    cpl_push_ready;
  logic       [$clog2(CplFifoDepth+1)-1:0] cpl_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_staged <= '0;
    end else if (write_valid) begin
      case (write_addr)
        CsrCplSlot: cpl_staged.slot <= write_data[SlotW-1:0];
        CsrCplDw0: cpl_staged.dw0 <= write_data;
        CsrCplStatus: cpl_staged.status <= write_data[StatusW-1:0];
        CsrCplDiscard: cpl_staged.discard <= write_data[0];
        default: ;
      endcase
    end
  end

  // A push into a full queue is dropped; firmware checks the count first.
  assign cpl_push = write_valid && (write_addr == CsrCplPush);

  cbg_fifo #(
      .payload_t(admin_cpl_t),
      .Depth(CplFifoDepth)
  ) u_cpl_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(cpl_push),
      .in_ready(cpl_push_ready),
      .in_data(cpl_staged),
      .out_valid(admin_cpl_valid),
      .out_ready(admin_cpl_ready),
      .out_data(admin_cpl),
      .count(cpl_count)
  );

  // Staging line of the reserved chunk buffer
  logic  [31:0] line_words  [LineWords];
  logic         line_busy;
  line_t        line_packed;

  for (genvar word = 0; word < LineWords; word++) begin : g_line
    assign line_packed[32*word+:32] = line_words[word];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        line_words[word] <= '0;
      end else if (cb_rd_rsp_valid && line_busy) begin
        line_words[word] <= cb_rd_rsp.data[32*word+:32];
      end else if (write_valid && write_addr == CsrLineDword + 16'(4 * word)) begin
        line_words[word] <= write_data;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_busy <= 1'b0;
      cb_wr_valid <= 1'b0;
      cb_wr <= '0;
      cb_rd_valid <= 1'b0;
      cb_rd <= '0;
    end else begin
      if (cb_wr_valid && cb_wr_ready) cb_wr_valid <= 1'b0;
      if (cb_rd_valid && cb_rd_ready) cb_rd_valid <= 1'b0;

      if (write_valid && !line_busy && write_addr == CsrLineWrite) begin
        cb_wr_valid <= 1'b1;
        cb_wr.buf_id <= AdminBuf;
        cb_wr.line <= write_data[LineIdxW-1:0];
        cb_wr.data <= line_packed;
        line_busy <= 1'b1;
      end else if (write_valid && !line_busy && write_addr == CsrLineRead) begin
        cb_rd_valid <= 1'b1;
        cb_rd.buf_id <= AdminBuf;
        cb_rd.line <= write_data[LineIdxW-1:0];
        line_busy <= 1'b1;
      end else if ((cb_wr_valid && cb_wr_ready) || cb_rd_rsp_valid) begin
        line_busy <= 1'b0;
      end
    end
  end

  // Admin data moves
  logic    dma_busy;
  logic    dma_done;
  status_t dma_status;

  assign dma_done_set = admin_dma_rsp_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admin_dma_valid <= 1'b0;
      admin_dma_req <= '0;
      dma_busy <= 1'b0;
      dma_done <= 1'b0;
      dma_status <= '0;
    end else begin
      admin_dma_req.buf_id <= AdminBuf;
      if (admin_dma_valid && admin_dma_ready) admin_dma_valid <= 1'b0;
      if (admin_dma_rsp_valid) begin
        dma_busy   <= 1'b0;
        dma_done   <= 1'b1;
        dma_status <= admin_dma_rsp.status;
      end
      if (write_valid && !dma_busy) begin
        case (write_addr)
          CsrDmaPrp1Lo: admin_dma_req.prp1[31:0] <= write_data;
          CsrDmaPrp1Hi: admin_dma_req.prp1[63:32] <= write_data;
          CsrDmaPrp2Lo: admin_dma_req.prp2[31:0] <= write_data;
          CsrDmaPrp2Hi: admin_dma_req.prp2[63:32] <= write_data;
          CsrDmaCtrl: begin
            admin_dma_req.length  <= write_data[12:0];
            admin_dma_req.to_host <= write_data[16];
          end
          CsrDmaStart: begin
            admin_dma_valid <= 1'b1;
            dma_busy <= 1'b1;
            dma_done <= 1'b0;
          end
          default: ;
        endcase
      end
    end
  end

  // Register reads
  logic [3:0] read_word;

  assign read_word = read_addr[5:2];

  always_comb begin
    read_data = '0;
    if (read_addr[15:6] == CsrSqeDword[15:6]) begin
      read_data = sqe_head.sqe[32*read_word+:32];
    end else if (read_addr[15:6] == CsrLineDword[15:6]) begin
      read_data = line_words[read_word];
    end else begin
      case (read_addr)
        CsrMboxStatus:
        read_data = {
          13'b0,
          dma_done,
          dma_busy,
          line_busy,
          !cpl_push_ready,
          cpl_count,
          3'b0,
          sqe_count,
          3'b0,
          sqe_head_valid
        };
        CsrSqeSlot: read_data = 32'(sqe_head.slot);
        CsrCplSlot: read_data = 32'(cpl_staged.slot);
        CsrCplDw0: read_data = cpl_staged.dw0;
        CsrCplStatus: read_data = 32'(cpl_staged.status);
        CsrCplDiscard: read_data = 32'(cpl_staged.discard);
        CsrDmaPrp1Lo: read_data = admin_dma_req.prp1[31:0];
        CsrDmaPrp1Hi: read_data = admin_dma_req.prp1[63:32];
        CsrDmaPrp2Lo: read_data = admin_dma_req.prp2[31:0];
        CsrDmaPrp2Hi: read_data = admin_dma_req.prp2[63:32];
        CsrDmaCtrl: read_data = {15'b0, admin_dma_req.to_host, 3'b0, admin_dma_req.length};
        CsrDmaStatus: read_data = {5'b0, dma_status, 14'b0, dma_done, dma_busy};
        default: ;
      endcase
    end
  end

`ifndef SYNTHESIS
  // Requests held until taken
  assert property (@(posedge clk) disable iff (!rst_n)
      admin_dma_valid && !admin_dma_ready |=> admin_dma_valid && $stable(
      admin_dma_req
  ))
  else $error("admin DMA request dropped");
  assert property (@(posedge clk) disable iff (!rst_n)
      cb_wr_valid && !cb_wr_ready |=> cb_wr_valid && $stable(
      cb_wr
  ))
  else $error("line write dropped");
  assert property (@(posedge clk) disable iff (!rst_n)
      cb_rd_valid && !cb_rd_ready |=> cb_rd_valid && $stable(
      cb_rd
  ))
  else $error("line read dropped");

  // Chunk buffer reads answer only our own request
  assert property (@(posedge clk) disable iff (!rst_n) cb_rd_rsp_valid |-> line_busy)
  else $error("line response without a request");
`endif

endmodule
