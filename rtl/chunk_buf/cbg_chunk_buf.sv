// On-chip chunk buffers: four single-port RAM banks interleaved by line, so
// a stream of consecutive lines visits every bank in turn. Each bank grants
// one of the eight client ports per cycle in round robin, and a granted read
// returns its line exactly CbReadLatency cycles later. Allocation, reader
// counts and per-namespace accounting live in cbg_chunk_buf_pool.
module cbg_chunk_buf
  import cbg_pkg::*;
#(
    parameter cbg_cfg_t Cfg = CbgCfgFull,
    parameter type cb_rd_req_t = cbg_pkg::cb_rd_req_t,
    parameter type cb_rd_rsp_t = cbg_pkg::cb_rd_rsp_t,
    parameter type cb_wr_req_t = cbg_pkg::cb_wr_req_t,
    parameter type buf_ref_t = cbg_pkg::buf_ref_t
) (
    input logic clk,
    input logic rst_n,
    // Only shared_bufs and buf_floor are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input glb_cfg_t glb_cfg,
    input ns_cfg_t ns_cfg[Cfg.NumNs],
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [Cfg.NumNs-1:0] buf_ns_ok,
    input logic buf_alloc_valid,
    input ns_t buf_alloc_ns,
    output logic buf_alloc_ready,
    output buf_id_t buf_alloc_id,
    input logic buf_ref_valid,
    input buf_ref_t buf_ref,
    output logic [Cfg.NumBufs-1:0] buf_nonzero,
    input logic wr_valid[CbNumWr],
    output logic wr_ready[CbNumWr],
    input cb_wr_req_t wr[CbNumWr],
    input logic rd_valid[CbNumRd],
    output logic rd_ready[CbNumRd],
    input cb_rd_req_t rd[CbNumRd],
    output logic rd_rsp_valid[CbNumRd],
    output cb_rd_rsp_t rd_rsp[CbNumRd]
);

  localparam int unsigned Banks = 4;
  localparam int unsigned BankSelWidth = 2;
  localparam int unsigned Ports = CbNumWr + CbNumRd;
  localparam int unsigned PortWidth = $clog2(Ports);
  localparam int unsigned IdWidth = $clog2(Cfg.NumBufs);
  localparam int unsigned BankDepth = Cfg.NumBufs * LinesPerChunk / Banks;
  localparam int unsigned BankAddrWidth = $clog2(BankDepth);
  localparam int unsigned RamLatency = 2;
  localparam int unsigned MaxWait = Ports - 1;

  typedef logic [PortWidth-1:0] port_t;
  typedef logic [BankAddrWidth-1:0] bank_addr_t;

  logic       [       Ports-1:0] port_valid;
  logic       [BankSelWidth-1:0] port_bank      [    Ports];
  bank_addr_t                    port_addr      [    Ports];
  logic       [       Ports-1:0] bank_gnt       [    Banks];
  port_t                         bank_port      [    Banks];
  line_t                         bank_rd_data   [    Banks];
  logic                          alloc_clear;
  logic                          running;
  // Sized for the full configuration, so a smaller one leaves the top bits
  // unused
  /* verilator lint_off UNUSEDSIGNAL */
  buf_id_t                       alloc_clear_id;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [          BufW:0] buf_floor      [Cfg.NumNs];

  // Read return pipeline, one stage per RAM cycle
  logic                          ret_valid      [    Banks] [RamLatency];
  port_t                         ret_port       [    Banks] [RamLatency];

  // No grant until after reset
  cbg_port_open u_running (
      .clk  (clk),
      .rst_n(rst_n),
      .open (running)
  );

  // Port decode
  for (genvar port = 0; port < int'(CbNumWr); port++) begin : g_wr_decode
    assign port_valid[port] = wr_valid[port] && running;
    assign port_bank[port]  = wr[port].line[BankSelWidth-1:0];
    assign port_addr[port]  = {IdWidth'(wr[port].buf_id), wr[port].line[LineIdxW-1:BankSelWidth]};
  end

  for (genvar port = 0; port < int'(CbNumRd); port++) begin : g_rd_decode
    assign port_valid[CbNumWr+port] = rd_valid[port] && running;
    assign port_bank[CbNumWr+port] = rd[port].line[BankSelWidth-1:0];
    assign port_addr[CbNumWr+port] = {
      IdWidth'(rd[port].buf_id), rd[port].line[LineIdxW-1:BankSelWidth]
    };
  end

  // Banks
  for (genvar bank = 0; bank < int'(Banks); bank++) begin : g_bank
    logic  [Ports-1:0] bank_req;
    logic              gnt_valid;
    logic              write;
    line_t             write_data;

    for (genvar port = 0; port < int'(Ports); port++) begin : g_req
      assign bank_req[port] = port_valid[port] && port_bank[port] == BankSelWidth'(bank);
    end

    cbg_rr_arb #(
        .Requesters(Ports)
    ) u_arb (
        .clk      (clk),
        .rst_n    (rst_n),
        .req      (bank_req),
        .hold     (1'b0),
        .accept   (gnt_valid),
        .gnt_valid(gnt_valid),
        .gnt      (bank_gnt[bank]),
        .gnt_index(bank_port[bank])
    );

    assign write = 32'(bank_port[bank]) < CbNumWr;
    // Write data by one-hot grant, so no index passes the port list
    always_comb begin
      write_data = '0;
      for (int port = 0; port < int'(CbNumWr); port++) begin
        if (bank_gnt[bank][port]) write_data = wr[port].data;
      end
    end

    cbg_ram_sp #(
        .Depth    (BankDepth),
        .Width    (LineW),
        .OutputReg(1'b1)
    ) u_ram (
        .clk    (clk),
        .rst_n  (rst_n),
        .req    (gnt_valid),
        .we     (write),
        .addr   (port_addr[bank_port[bank]]),
        .wr_data(write_data),
        .rd_data(bank_rd_data[bank])
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int stage = 0; stage < int'(RamLatency); stage++) begin
          ret_valid[bank][stage] <= 1'b0;
          ret_port[bank][stage]  <= '0;
        end
      end else begin
        ret_valid[bank][0] <= gnt_valid && !write;
        ret_port[bank][0]  <= bank_port[bank];
        for (int stage = 1; stage < int'(RamLatency); stage++) begin
          ret_valid[bank][stage] <= ret_valid[bank][stage-1];
          ret_port[bank][stage]  <= ret_port[bank][stage-1];
        end
      end
    end
  end

  // Port readies
  always_comb begin
    logic [Ports-1:0] granted;
    granted = '0;
    for (int bank = 0; bank < int'(Banks); bank++) granted = granted | bank_gnt[bank];
    for (int port = 0; port < int'(CbNumWr); port++) wr_ready[port] = granted[port];
    for (int port = 0; port < int'(CbNumRd); port++) rd_ready[port] = granted[CbNumWr+port];
  end

  // Read responses, registered after the RAM output stage
  for (genvar port = 0; port < int'(CbNumRd); port++) begin : g_rsp
    logic  hit;
    line_t data;

    always_comb begin
      hit  = 1'b0;
      data = '0;
      for (int bank = 0; bank < int'(Banks); bank++) begin
        if (ret_valid[bank][RamLatency-1] &&
            ret_port[bank][RamLatency-1] == port_t'(CbNumWr + port)) begin
          hit  = 1'b1;
          data = bank_rd_data[bank];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) rd_rsp_valid[port] <= 1'b0;
      else rd_rsp_valid[port] <= hit;
    end

    always_ff @(posedge clk) begin
      if (hit) rd_rsp[port].data <= data;
    end
  end

  // Allocation and reader counts
  for (genvar ns = 0; ns < int'(Cfg.NumNs); ns++) begin : g_floor
    assign buf_floor[ns] = ns_cfg[ns].buf_floor;
  end

  cbg_chunk_buf_pool #(
      .Cfg      (Cfg),
      .buf_ref_t(buf_ref_t)
  ) u_pool (
      .clk            (clk),
      .rst_n          (rst_n),
      .shared_bufs    (glb_cfg.shared_bufs),
      .buf_floor      (buf_floor),
      .buf_ns_ok      (buf_ns_ok),
      .buf_alloc_valid(buf_alloc_valid),
      .buf_alloc_ns   (buf_alloc_ns),
      .buf_alloc_ready(buf_alloc_ready),
      .buf_alloc_id   (buf_alloc_id),
      .buf_ref_valid  (buf_ref_valid),
      .buf_ref        (buf_ref),
      .alloc_clear    (alloc_clear),
      .alloc_clear_id (alloc_clear_id)
  );

  // Nonzero flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_nonzero <= '0;
    end else begin
      logic [Cfg.NumBufs-1:0] next;
      next = buf_nonzero;
      if (alloc_clear) next[IdWidth'(alloc_clear_id)] = 1'b0;
      for (int port = 0; port < int'(CbNumWr); port++) begin
        if (wr_valid[port] && wr_ready[port] && wr[port].data != '0) begin
          next[IdWidth'(wr[port].buf_id)] = 1'b1;
        end
      end
      buf_nonzero <= next;
    end
  end

`ifndef SYNTHESIS
  // Request range
  for (genvar port = 0; port < int'(CbNumWr); port++) begin : g_wr_check
    assert property (@(posedge clk) disable iff (!rst_n) wr_valid[port] |-> 32'(wr[port].buf_id) < Cfg.NumBufs)
    else $error("write to a buffer id past NumBufs");
    assert property (@(posedge clk) disable iff (!rst_n) wr_valid[port] && !wr_ready[port] |=> wr_valid[port])
    else $error("write request dropped before it was accepted");
  end

  for (genvar port = 0; port < int'(CbNumRd); port++) begin : g_rd_check
    assert property (@(posedge clk) disable iff (!rst_n) rd_valid[port] |-> 32'(rd[port].buf_id) < Cfg.NumBufs)
    else $error("read of a buffer id past NumBufs");
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_valid[port] && rd_ready[port] |-> ##CbReadLatency rd_rsp_valid[port])
    else $error("read response not on time");
  end

  // Bounded wait: a port that keeps requesting is granted within Ports - 1 cycles
  for (genvar port = 0; port < int'(Ports); port++) begin : g_wait
    logic [PortWidth:0] waited;
    logic               granted;

    always_comb begin
      granted = 1'b0;
      for (int bank = 0; bank < int'(Banks); bank++) granted = granted | bank_gnt[bank][port];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) waited <= '0;
      else if (!port_valid[port] || granted) waited <= '0;
      else waited <= waited + 1'b1;
    end

    assert property (@(posedge clk) disable iff (!rst_n) 32'(waited) <= MaxWait)
    else $error("chunk buffer port starved");
  end
`endif

endmodule
