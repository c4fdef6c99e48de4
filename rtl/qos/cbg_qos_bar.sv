// NVMe controller registers and doorbells on BAR0. A write is taken once its
// address and data are both present and the write response slot is free, so
// back-to-back doorbells go through at one per cycle while bready is high.
// CC, AQA, ASQ and ACQ are stored for firmware, and CSTS is firmware's.
module cbg_qos_bar
  import cbg_pkg::*;
  import cbg_regs_pkg::*;
#(
    parameter cbg_cfg_t Cfg = CbgCfgFull,
    parameter type doorbell_t = cbg_pkg::doorbell_t
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             s_bar_awvalid,
    output logic             s_bar_awready,
    input  logic      [15:0] s_bar_awaddr,
    input  logic             s_bar_wvalid,
    output logic             s_bar_wready,
    input  logic      [31:0] s_bar_wdata,
    input  logic      [ 3:0] s_bar_wstrb,
    output logic             s_bar_bvalid,
    input  logic             s_bar_bready,
    output logic      [ 1:0] s_bar_bresp,
    input  logic             s_bar_arvalid,
    output logic             s_bar_arready,
    input  logic      [15:0] s_bar_araddr,
    output logic             s_bar_rvalid,
    input  logic             s_bar_rready,
    output logic      [31:0] s_bar_rdata,
    output logic      [ 1:0] s_bar_rresp,
    output logic             sq_db_valid,
    output doorbell_t        sq_db,
    output logic             cq_db_valid,
    output doorbell_t        cq_db,
    output logic             cc_written,
    output logic      [31:0] cc,
    input  logic      [31:0] csts,
    output logic      [31:0] aqa,
    output logic      [63:0] asq,
    output logic      [63:0] acq
);

  localparam int unsigned DoorbellSpan = Cfg.NumQueues * BarDoorbellStride;

  logic        write_fire;
  logic        read_fire;
  logic [15:0] doorbell_offset;
  logic        doorbell_hit;
  qid_t        doorbell_qid;
  logic        read_pending;
  logic [15:0] read_addr;
  logic [31:0] read_data;
  logic        unused_strobes;

  // Byte strobes are ignored because the host writes whole dwords
  assign unused_strobes = ^s_bar_wstrb;

  logic active;

  cbg_port_open u_open (
      .clk  (clk),
      .rst_n(rst_n),
      .open (active)
  );

  // Write channel
  assign s_bar_awready = active && s_bar_awvalid && s_bar_wvalid && (!s_bar_bvalid || s_bar_bready);
  assign s_bar_wready = s_bar_awready;
  assign write_fire = s_bar_awready;
  assign s_bar_bresp = 2'b00;
  assign s_bar_rresp = 2'b00;

  assign doorbell_offset = s_bar_awaddr - BarDoorbell;
  assign doorbell_hit = (s_bar_awaddr >= BarDoorbell) && (32'(doorbell_offset) < DoorbellSpan);
  assign doorbell_qid = qid_t'(doorbell_offset >> 3);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_bar_bvalid <= 1'b0;
    end else if (write_fire) begin
      s_bar_bvalid <= 1'b1;
    end else if (s_bar_bready) begin
      s_bar_bvalid <= 1'b0;
    end
  end

  // Doorbell decode
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_db_valid <= 1'b0;
      cq_db_valid <= 1'b0;
      sq_db <= '0;
      cq_db <= '0;
    end else begin
      sq_db_valid <= write_fire && doorbell_hit && !doorbell_offset[2];
      cq_db_valid <= write_fire && doorbell_hit && doorbell_offset[2];
      if (write_fire && doorbell_hit) begin
        sq_db.qid   <= doorbell_qid;
        sq_db.value <= s_bar_wdata[QSizeW-1:0];
        cq_db.qid   <= doorbell_qid;
        cq_db.value <= s_bar_wdata[QSizeW-1:0];
      end
    end
  end

  // Stored controller registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cc <= '0;
      cc_written <= 1'b0;
      aqa <= '0;
      asq <= '0;
      acq <= '0;
    end else begin
      cc_written <= write_fire && (s_bar_awaddr == BarCc);
      if (write_fire) begin
        case (s_bar_awaddr)
          BarCc: cc <= s_bar_wdata;
          BarAqa: aqa <= s_bar_wdata;
          BarAsqLo: asq[31:0] <= s_bar_wdata;
          BarAsqHi: asq[63:32] <= s_bar_wdata;
          BarAcqLo: acq[31:0] <= s_bar_wdata;
          BarAcqHi: acq[63:32] <= s_bar_wdata;
          default: ;
        endcase
      end
    end
  end

  // Read channel
  assign s_bar_arready = active && !read_pending && (!s_bar_rvalid || s_bar_rready);
  assign read_fire = s_bar_arvalid && s_bar_arready;

  always_comb begin
    case (read_addr)
      BarCapLo: read_data = BarCapLoValue;
      BarCapHi: read_data = BarCapHiValue;
      BarVs: read_data = BarVsValue;
      BarCc: read_data = cc;
      BarCsts: read_data = csts;
      BarAqa: read_data = aqa;
      BarAsqLo: read_data = asq[31:0];
      BarAsqHi: read_data = asq[63:32];
      BarAcqLo: read_data = acq[31:0];
      BarAcqHi: read_data = acq[63:32];
      default: read_data = '0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending <= 1'b0;
      read_addr <= '0;
      s_bar_rvalid <= 1'b0;
      s_bar_rdata <= '0;
    end else begin
      if (read_fire) begin
        read_pending <= 1'b1;
        read_addr <= s_bar_araddr;
      end else if (read_pending) begin
        read_pending <= 1'b0;
      end

      if (read_pending) begin
        s_bar_rvalid <= 1'b1;
        s_bar_rdata  <= read_data;
      end else if (s_bar_rready) begin
        s_bar_rvalid <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  // AXI4-Lite response channels
  assert property (@(posedge clk) disable iff (!rst_n) s_bar_bvalid && !s_bar_bready |=> s_bar_bvalid)
  else $error("B dropped before bready");
  assert property (@(posedge clk) disable iff (!rst_n)
      s_bar_rvalid && !s_bar_rready |=> s_bar_rvalid && $stable(
      s_bar_rdata
  ))
  else $error("R changed before rready");
  assert property (@(posedge clk) disable iff (!rst_n) !(sq_db_valid && cq_db_valid))
  else $error("two doorbells in one cycle");
  assert property (@(posedge clk) disable iff (!rst_n) sq_db_valid |-> 32'(sq_db.qid) < Cfg.NumQueues)
  else $error("SQ doorbell for a missing queue");
`endif

endmodule
