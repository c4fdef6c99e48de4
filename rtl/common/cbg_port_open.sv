// Opens a unit's ports one clock edge after reset is released, so that no
// transfer is accepted while the logic behind the port is still in reset.
module cbg_port_open (
    input  logic clk,
    input  logic rst_n,
    output logic open
);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) open <= 1'b0;
    else open <= 1'b1;
  end

`ifndef SYNTHESIS
  // Stays open until the next reset
  assert property (@(posedge clk) disable iff (!rst_n) open |=> open)
  else $error("port closed without a reset");
`endif

endmodule
