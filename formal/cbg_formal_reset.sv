// Reset in the first cycle of every trace and never again
module cbg_formal_reset (
    input logic clk,
    input logic rst_n
);

  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  assume property (@(posedge clk) rst_n == started);

endmodule
