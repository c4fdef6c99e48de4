// Card DRAM AXI4 bus (256-bit data, 40-bit address)
interface cbg_daxi_if
  import cbg_pkg::*;
#(
    parameter int unsigned IdW = 6
) (
    input logic clk
);
  logic                   awvalid;
  logic                   awready;
  logic [        IdW-1:0] awid;
  logic [  DramAddrW-1:0] awaddr;
  logic [            7:0] awlen;
  logic [            2:0] awsize;
  logic [            1:0] awburst;
  logic                   wvalid;
  logic                   wready;
  logic [  DramDataW-1:0] wdata;
  logic [DramDataW/8-1:0] wstrb;
  logic                   wlast;
  logic                   bvalid;
  logic                   bready;
  logic [        IdW-1:0] bid;
  logic [            1:0] bresp;
  logic                   arvalid;
  logic                   arready;
  logic [        IdW-1:0] arid;
  logic [  DramAddrW-1:0] araddr;
  logic [            7:0] arlen;
  logic [            2:0] arsize;
  logic [            1:0] arburst;
  logic                   rvalid;
  logic                   rready;
  logic [        IdW-1:0] rid;
  logic [  DramDataW-1:0] rdata;
  logic [            1:0] rresp;
  logic                   rlast;
endinterface
