// Two-entry skid buffer that cuts every path between its two sides at full
// throughput. The output comes from the main register, and a word that
// arrives while the output is stalled waits in the skid register.
module cbg_skid #(
    parameter type payload_t = logic [31:0]
) (
    input  logic     clk,
    input  logic     rst_n,
    input  logic     in_valid,
    output logic     in_ready,
    input  payload_t in_data,
    output logic     out_valid,
    input  logic     out_ready,
    output payload_t out_data
);

  payload_t main_data;
  payload_t skid_data;
  logic     main_valid;
  logic     skid_valid;
  logic     main_free;
  logic     push;

  assign push = in_valid && !skid_valid;
  assign main_free = out_ready || !main_valid;

  // Valid flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_valid <= 1'b0;
      skid_valid <= 1'b0;
    end else if (main_free) begin
      main_valid <= skid_valid || push;
      skid_valid <= 1'b0;
    end else if (push) begin
      skid_valid <= 1'b1;
    end
  end

  // Data
  always_ff @(posedge clk) begin
    if (main_free) begin
      main_data <= skid_valid ? skid_data : in_data;
    end else if (push) begin
      skid_data <= in_data;
    end
  end

  assign in_ready  = !skid_valid;
  assign out_valid = main_valid;
  assign out_data  = main_data;

`ifndef SYNTHESIS
  // Occupancy
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid |-> main_valid)
  else $error("skid entry without main entry");
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid)
  else $error("output valid dropped under back-pressure");
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> $stable(
      out_data
  ))
  else $error("output data changed under back-pressure");
`endif

endmodule
