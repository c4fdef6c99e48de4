// Joins the host writes of the PRP and SGL write engines onto one AW/W/B port.
// AWs are granted round robin per burst, and the engine of each AW is recorded
// on the first cycle the AW is offered at the output, so its W beats can leave
// before the host raises AWREADY. Write responses go back by ID.
module cbg_prp_write_merge
  import cbg_pkg::*;
#(
    parameter type haxi_aw_t = cbg_pkg::haxi_aw_t,
    parameter type haxi_w_t = cbg_pkg::haxi_w_t,
    parameter type haxi_b_t = cbg_pkg::haxi_b_t,
    parameter logic [HostIdW-1:0] SglFirstId = cbg_sgl_pkg::SglWriteFirstId,
    parameter int unsigned OrderDepth = 8
) (
    input logic clk,
    input logic rst_n,

    // PRP write engine
    input  logic     prp_aw_valid,
    output logic     prp_aw_ready,
    input  haxi_aw_t prp_aw,
    input  logic     prp_w_valid,
    output logic     prp_w_ready,
    input  haxi_w_t  prp_w,
    output logic     prp_b_valid,
    input  logic     prp_b_ready,
    output haxi_b_t  prp_b,

    // SGL write engine
    input  logic     sgl_aw_valid,
    output logic     sgl_aw_ready,
    input  haxi_aw_t sgl_aw,
    input  logic     sgl_w_valid,
    output logic     sgl_w_ready,
    input  haxi_w_t  sgl_w,
    output logic     sgl_b_valid,
    input  logic     sgl_b_ready,
    output haxi_b_t  sgl_b,

    // Host side
    output logic     host_aw_valid,
    input  logic     host_aw_ready,
    output haxi_aw_t host_aw,
    output logic     host_w_valid,
    input  logic     host_w_ready,
    output haxi_w_t  host_w,
    input  logic     host_b_valid,
    output logic     host_b_ready,
    input  haxi_b_t  host_b,

    output logic idle
);

  localparam int unsigned OrderCountWidth = $clog2(OrderDepth + 1);

  // Engine numbers in the arbiter and the order FIFO
  localparam logic EnginePrp = 1'b0;
  localparam logic EngineSgl = 1'b1;

  logic                       aw_gnt_valid;
  // The grant vector is read only by the arbiter's own checks
  /* verilator lint_off UNUSEDSIGNAL */
  logic [                1:0] aw_gnt;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       aw_engine;
  logic                       aw_accept;
  logic                       aw_offered;
  logic                       order_push;
  logic                       order_pop;
  logic                       order_ready;
  logic                       order_valid;
  logic                       order_engine;
  logic [OrderCountWidth-1:0] order_count;
  logic                       b_to_sgl;

  // Address arbitration
  cbg_rr_arb #(
      .Requesters(2)
  ) u_aw_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      ({sgl_aw_valid, prp_aw_valid}),
      .hold     (1'b0),
      .accept   (aw_accept),
      .gnt_valid(aw_gnt_valid),
      .gnt      (aw_gnt),
      .gnt_index(aw_engine)
  );

  // An AW is first offered only with room in the order FIFO, and once offered
  // it stays valid until the host takes it, whatever the FIFO does after.
  assign host_aw_valid = aw_gnt_valid && (aw_offered || order_ready);
  assign host_aw = (aw_engine == EngineSgl) ? sgl_aw : prp_aw;
  assign aw_accept = host_aw_valid && host_aw_ready;
  assign prp_aw_ready = aw_accept && aw_engine == EnginePrp;
  assign sgl_aw_ready = aw_accept && aw_engine == EngineSgl;
  assign order_push = host_aw_valid && !aw_offered;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) aw_offered <= 1'b0;
    else aw_offered <= host_aw_valid && !host_aw_ready;
  end

  // Write order
  cbg_fifo #(
      .payload_t(logic),
      .Depth    (OrderDepth)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (order_push),
      .in_ready (order_ready),
      .in_data  (aw_engine),
      .out_valid(order_valid),
      .out_ready(order_pop),
      .out_data (order_engine),
      .count    (order_count)
  );

  // Write data from the engine at the head of the order
  assign host_w = (order_engine == EngineSgl) ? sgl_w : prp_w;
  assign host_w_valid = order_valid && ((order_engine == EngineSgl) ? sgl_w_valid : prp_w_valid);
  assign prp_w_ready = order_valid && order_engine == EnginePrp && host_w_ready;
  assign sgl_w_ready = order_valid && order_engine == EngineSgl && host_w_ready;
  assign order_pop = host_w_valid && host_w_ready && host_w.last;

  // Write responses by ID
  assign b_to_sgl = host_b.id >= SglFirstId;
  assign prp_b_valid = host_b_valid && !b_to_sgl;
  assign sgl_b_valid = host_b_valid && b_to_sgl;
  assign prp_b = host_b;
  assign sgl_b = host_b;
  assign host_b_ready = b_to_sgl ? sgl_b_ready : prp_b_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) idle <= 1'b1;
    else idle <= order_count == '0 && !aw_offered && !host_aw_valid;
  end

`ifndef SYNTHESIS
  // Engine handshakes
  assert property (@(posedge clk) disable iff (!rst_n)
      prp_aw_valid && !prp_aw_ready |=> prp_aw_valid)
  else $error("PRP AW withdrawn before ready");
  assert property (@(posedge clk) disable iff (!rst_n)
      sgl_aw_valid && !sgl_aw_ready |=> sgl_aw_valid)
  else $error("SGL AW withdrawn before ready");
  assert property (@(posedge clk) disable iff (!rst_n) prp_w_valid && !prp_w_ready |=> prp_w_valid)
  else $error("PRP W withdrawn before ready");
  assert property (@(posedge clk) disable iff (!rst_n) sgl_w_valid && !sgl_w_ready |=> sgl_w_valid)
  else $error("SGL W withdrawn before ready");

  // Host handshakes
  assert property (@(posedge clk) disable iff (!rst_n)
      host_aw_valid && !host_aw_ready |=> host_aw_valid && $stable(
      host_aw
  ))
  else $error("host AW changed before ready");
  assert property (@(posedge clk) disable iff (!rst_n)
      host_w_valid && !host_w_ready |=> host_w_valid && $stable(
      host_w
  ))
  else $error("host W changed before ready");

  // Order
  assert property (@(posedge clk) disable iff (!rst_n) order_push |-> order_ready)
  else $error("AW recorded with the order FIFO full");
  assert property (@(posedge clk) disable iff (!rst_n) aw_offered |-> aw_gnt_valid)
  else $error("engine withdrew an AW already offered");
  assert property (@(posedge clk) disable iff (!rst_n) host_aw_valid && !host_aw_ready |=> $stable(
      aw_engine
  ))
  else $error("AW switched engine before it was taken");
  assert property (@(posedge clk) disable iff (!rst_n) !(prp_w_ready && sgl_w_ready))
  else $error("W ready to both engines");
`endif

endmodule
