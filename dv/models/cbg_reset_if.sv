// Clock and reset as seen by the testbench classes
interface cbg_reset_if (
    input logic clk
);
  logic rst_n;
endinterface
