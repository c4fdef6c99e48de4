// Synchronous FIFO with valid/ready on both sides. Small FIFOs keep their
// entries in flops, and a FIFO of more than RamThresholdBits keeps them in a
// 1R1W RAM behind a short prefetch buffer that hides the read latency.
module cbg_fifo #(
    parameter type payload_t = logic [31:0],
    parameter int unsigned Depth = 8,
    parameter int unsigned RamThresholdBits = 4096,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      in_valid,
    output logic                      in_ready,
    input  payload_t                  in_data,
    output logic                      out_valid,
    input  logic                      out_ready,
    output payload_t                  out_data,
    output logic     [CountWidth-1:0] count
);

  localparam int unsigned PayloadWidth = $bits(payload_t);
  // The RAM path keeps four entries in its prefetch flops, so a FIFO of
  // eight entries or fewer stays in flops whatever its width.
  localparam bit UseRam = (Depth > 8) && ((Depth * PayloadWidth) > RamThresholdBits);

  if (UseRam) begin : g_ram
    cbg_fifo_ram #(
        .payload_t(payload_t),
        .Depth    (Depth)
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data),
        .count    (count)
    );
  end else begin : g_flop
    cbg_fifo_flop #(
        .payload_t(payload_t),
        .Depth    (Depth)
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data),
        .count    (count)
    );
  end

`ifndef SYNTHESIS
  // Occupancy
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) <= Depth)
  else $error("count past depth");
  assert property (@(posedge clk) disable iff (!rst_n) in_ready |-> 32'(count) < Depth)
  else $error("ready while full");
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> count != '0)
  else $error("valid while empty");
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_ready && !(out_valid && out_ready) |=> 32'(count) == 32'($past(
      count
  )) + 1)
  else $error("push not counted");
  assert property (@(posedge clk) disable iff (!rst_n)
      !(in_valid && in_ready) && out_valid && out_ready |=> 32'(count) + 1 == 32'($past(
      count
  )))
  else $error("pop not counted");
`endif

endmodule
