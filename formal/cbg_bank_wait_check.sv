// Bank wait of the chunk buffers: a port refused by one bank is granted
// within MaxWait cycles
module cbg_bank_wait_check
  import cbg_pkg::*;
#(
    parameter int unsigned Ports = CbNumWr + CbNumRd,
    parameter int BoundAdjust = 0,
    localparam int unsigned MaxWait = Ports - 1,
    localparam int unsigned WaitW = $clog2(Ports + 2)
) (
    input logic             clk,
    input logic             rst_n,
    input logic [Ports-1:0] port_valid,
    input logic [Ports-1:0] port_ready,
    input logic [      1:0] port_bank [Ports]
);

  typedef logic [WaitW-1:0] wait_t;

  // Every port is refused in the first cycle after reset, before the banks
  // open, so that cycle is not counted
  logic        open;
  logic  [1:0] last_bank[Ports];
  wait_t       waited   [Ports];
  wait_t       bound;

  assign bound = wait_t'(int'(MaxWait) + BoundAdjust);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open <= 1'b0;
      for (int port = 0; port < int'(Ports); port++) begin
        waited[port]    <= '0;
        last_bank[port] <= '0;
      end
    end else begin
      open <= 1'b1;
      for (int port = 0; port < int'(Ports); port++) begin
        last_bank[port] <= port_bank[port];
        if (!open || !port_valid[port] || port_ready[port]) waited[port] <= '0;
        else if (waited[port] == '0 || port_bank[port] == last_bank[port])
          waited[port] <= (waited[port] == '1) ? waited[port] : waited[port] + 1'b1;
        else waited[port] <= wait_t'(1);
      end
    end
  end

  for (genvar port = 0; port < Ports; port++) begin : g_wait
    assert property (@(posedge clk) !rst_n || waited[port] <= bound);
`ifndef FORMAL
    assert property (@(posedge clk) disable iff (!rst_n) waited[port] <= bound)
    else
      $error(
          "chunk buffer port %0d refused for %0d cycles by bank %0d",
          port,
          waited[port],
          last_bank[port]
      );
`endif
  end

endmodule
