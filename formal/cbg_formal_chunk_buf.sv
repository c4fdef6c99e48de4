// Chunk buffer ports with free requests for the prover
module cbg_formal_chunk_buf
  import cbg_pkg::*;
#(
    parameter int BoundAdjust = 0,
    localparam int unsigned Ports = CbNumWr + CbNumRd
) (
    input logic            clk,
    input logic            rst_n,
    input logic            wr_valid[CbNumWr],
    input logic      [1:0] wr_buf  [CbNumWr],
    input line_idx_t       wr_line [CbNumWr],
    input logic            rd_valid[CbNumRd],
    input logic      [1:0] rd_buf  [CbNumRd],
    input line_idx_t       rd_line [CbNumRd]
);

  localparam cbg_cfg_t Cfg = '{
      NumEngines: 1,
      NumBufs: 4,
      NumTags: 4,
      NumSlots: 8,
      NumQueues: 2,
      NumNs: 2,
      NumDomains: 2,
      CacheBytes: 4096,
      CacheWays: 2,
      NumMshrs: 2,
      HostReads: 2,
      HostReadBeats: 64,
      OverflowEntries: 2,
      MaxBurst: 1,
      AdminSlots: 1,
      DramIdW: 2,
      Sgl: 0,
      NumLz4: 1,
      NumLz4Dec: 1
  };

  glb_cfg_t                     glb_cfg;
  ns_cfg_t                      ns_cfg          [Cfg.NumNs];
  cb_wr_req_t                   wr              [  CbNumWr];
  logic                         wr_ready        [  CbNumWr];
  cb_rd_req_t                   rd              [  CbNumRd];
  logic                         rd_ready        [  CbNumRd];
  logic                         rd_rsp_valid    [  CbNumRd];
  cb_rd_rsp_t                   rd_rsp          [  CbNumRd];
  logic       [  Cfg.NumNs-1:0] buf_ns_ok;
  logic                         buf_alloc_ready;
  buf_id_t                      buf_alloc_id;
  logic       [Cfg.NumBufs-1:0] buf_nonzero;

  logic       [      Ports-1:0] port_valid;
  logic       [      Ports-1:0] port_ready;
  logic       [            1:0] port_bank       [    Ports];

  always_comb begin
    glb_cfg = '0;
    for (int ns = 0; ns < int'(Cfg.NumNs); ns++) ns_cfg[ns] = '0;
    for (int port = 0; port < int'(CbNumWr); port++) begin
      wr[port] = '0;
      wr[port].buf_id = buf_id_t'(wr_buf[port]);
      wr[port].line = wr_line[port];
      port_valid[port] = wr_valid[port];
      port_ready[port] = wr_ready[port];
      port_bank[port] = wr_line[port][1:0];
    end
    for (int port = 0; port < int'(CbNumRd); port++) begin
      rd[port].buf_id = buf_id_t'(rd_buf[port]);
      rd[port].line = rd_line[port];
      port_valid[CbNumWr+port] = rd_valid[port];
      port_ready[CbNumWr+port] = rd_ready[port];
      port_bank[CbNumWr+port] = rd_line[port][1:0];
    end
  end

  cbg_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  cbg_chunk_buf #(
      .Cfg(Cfg)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .glb_cfg        (glb_cfg),
      .ns_cfg         (ns_cfg),
      .buf_ns_ok      (buf_ns_ok),
      .buf_alloc_valid(1'b0),
      .buf_alloc_ns   ('0),
      .buf_alloc_ready(buf_alloc_ready),
      .buf_alloc_id   (buf_alloc_id),
      .buf_ref_valid  (1'b0),
      .buf_ref        ('0),
      .buf_nonzero    (buf_nonzero),
      .wr_valid       (wr_valid),
      .wr_ready       (wr_ready),
      .wr             (wr),
      .rd_valid       (rd_valid),
      .rd_ready       (rd_ready),
      .rd             (rd),
      .rd_rsp_valid   (rd_rsp_valid),
      .rd_rsp         (rd_rsp)
  );

  cbg_bank_wait_check #(
      .Ports      (Ports),
      .BoundAdjust(BoundAdjust)
  ) u_check (
      .clk       (clk),
      .rst_n     (rst_n),
      .port_valid(port_valid),
      .port_ready(port_ready),
      .port_bank (port_bank)
  );

endmodule
