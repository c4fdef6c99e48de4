// Simulation model of the ASAP7 fakeregfile_128x64 macro
module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    output logic [63:0] rdata_out
);

  logic [63:0] memory[128];

  always_ff @(posedge wclk) begin
    for (int bit_index = 0; bit_index < 64; bit_index++) begin
      if (wen_in && wmask_in[bit_index]) memory[waddr_in][bit_index] <= wdata_in[bit_index];
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in) rdata_out <= memory[raddr_in];
  end

endmodule
