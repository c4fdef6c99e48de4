// Chunk-buffer read port shared by the engines of a farm. A round-robin arbiter
// picks one engine's line request into a registered request, and a FIFO keeps
// the number of the engine that asked. The chunk buffer answers in order, so
// each registered response goes to the engine at the head of that FIFO.
module cbg_engine_line_read #(
    parameter type cb_rd_req_t = cbg_pkg::cb_rd_req_t,
    parameter type cb_rd_rsp_t = cbg_pkg::cb_rd_rsp_t,
    parameter int unsigned NumEngines = 4,
    parameter int unsigned OrderDepth = 1 << ((NumEngines > 1) ? $clog2(NumEngines) : 1),
    localparam int unsigned OrderCountW = $clog2(OrderDepth + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic       [NumEngines-1:0] engine_rd_req,
    input  logic       [NumEngines-1:0] engine_rd_gate,
    input  cb_rd_req_t                  engine_rd      [NumEngines],
    output logic       [NumEngines-1:0] engine_rd_grant,
    output logic       [NumEngines-1:0] engine_fill,
    output cb_rd_rsp_t                  fill_rsp,

    output logic       cb_rd_valid,
    input  logic       cb_rd_ready,
    output cb_rd_req_t cb_rd,
    input  logic       cb_rd_rsp_valid,
    input  cb_rd_rsp_t cb_rd_rsp,

    output logic [OrderCountW-1:0] order_count
);

  localparam int unsigned EngineIndexW = (NumEngines > 1) ? $clog2(NumEngines) : 1;

  typedef logic [EngineIndexW-1:0] engine_index_t;

  logic                           read_slot_free;
  logic          [NumEngines-1:0] read_req;
  logic                           read_gnt_valid;
  logic          [NumEngines-1:0] read_gnt;
  engine_index_t                  read_gnt_index;
  cb_rd_req_t                     read_sel;
  logic                           cb_rd_valid_q;
  cb_rd_req_t                     cb_rd_q;
  engine_index_t                  read_engine_q;
  logic                           order_ready;
  logic                           order_valid;
  engine_index_t                  fill_engine;
  logic                           fill_valid_q;
  cb_rd_rsp_t                     fill_rsp_q;

  // Request arbitration
  assign read_slot_free = !cb_rd_valid_q || cb_rd_ready;
  assign read_req = engine_rd_req & engine_rd_gate;

  cbg_rr_arb #(
      .Requesters(NumEngines)
  ) u_read_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (read_req),
      .hold     (1'b0),
      .accept   (read_slot_free),
      .gnt_valid(read_gnt_valid),
      .gnt      (read_gnt),
      .gnt_index(read_gnt_index)
  );

  assign engine_rd_grant = read_slot_free ? read_gnt : '0;

  // Request register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cb_rd_valid_q <= 1'b0;
    else if (read_slot_free) cb_rd_valid_q <= read_gnt_valid;
  end

  // We OR the granted request in rather than index it, because the engine
  // count need not be a power of two.
  always_comb begin
    read_sel = '0;
    for (int i = 0; i < int'(NumEngines); i++) begin
      if (read_gnt[i]) read_sel = read_sel | engine_rd[i];
    end
  end

  always_ff @(posedge clk) begin
    if (read_slot_free && read_gnt_valid) begin
      cb_rd_q       <= read_sel;
      read_engine_q <= read_gnt_index;
    end
  end

  assign cb_rd_valid = cb_rd_valid_q;
  assign cb_rd = cb_rd_q;

  // Engines waiting for a line
  cbg_fifo #(
      .payload_t(engine_index_t),
      .Depth    (OrderDepth)
  ) u_order_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cb_rd_valid_q && cb_rd_ready),
      .in_ready (order_ready),
      .in_data  (read_engine_q),
      .out_valid(order_valid),
      .out_ready(fill_valid_q),
      .out_data (fill_engine),
      .count    (order_count)
  );

  // Line responses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fill_valid_q <= 1'b0;
    else fill_valid_q <= cb_rd_rsp_valid;
  end

  always_ff @(posedge clk) begin
    if (cb_rd_rsp_valid) fill_rsp_q <= cb_rd_rsp;
  end

  always_comb begin
    engine_fill = '0;
    if (fill_valid_q) engine_fill[fill_engine] = 1'b1;
  end

  assign fill_rsp = fill_rsp_q;

`ifndef SYNTHESIS
  // Engine requests hold until granted. We keep our own copy of the last
  // cycle, because Verilator gave $past of a request inside the generate
  // loop a value that the request never had.
  logic       [NumEngines-1:0] waiting_q;
  cb_rd_req_t [NumEngines-1:0] waiting_rd_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) waiting_q <= '0;
    else waiting_q <= engine_rd_req & ~engine_rd_grant;
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < int'(NumEngines); i++) waiting_rd_q[i] <= engine_rd[i];
  end

  for (genvar i = 0; i < int'(NumEngines); i++) begin : g_req_check
    assert property (@(posedge clk) disable iff (!rst_n)
        waiting_q[i] |-> engine_rd_req[i] && engine_rd[i] == waiting_rd_q[i])
    else $error("engine %0d dropped or changed its line request before the grant", i);
  end

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(engine_rd_grant))
  else $error("line read granted to two engines");
  assert property (@(posedge clk) disable iff (!rst_n) (engine_rd_grant & ~read_req) == '0)
  else $error("line read granted to an engine that was not asking");

  // Request port holds under back-pressure
  assert property (@(posedge clk) disable iff (!rst_n)
      cb_rd_valid && !cb_rd_ready |=> cb_rd_valid && $stable(
      cb_rd
  ))
  else $error("line read changed before it was taken");

  // Responses match outstanding reads
  assert property (@(posedge clk) disable iff (!rst_n) cb_rd_valid && cb_rd_ready |-> order_ready)
  else $error("read order FIFO overflow");
  assert property (@(posedge clk) disable iff (!rst_n) fill_valid_q |-> order_valid)
  else $error("line response without a read");
`endif

endmodule
