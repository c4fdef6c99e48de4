// Host DMA AXI4 bus (512-bit data, 64-bit address) and the MSI-X request port
interface cbg_haxi_if
  import cbg_pkg::*;
(
    input logic clk
);
  logic                 awvalid;
  logic                 awready;
  logic [  HostIdW-1:0] awid;
  logic [HostAddrW-1:0] awaddr;
  logic [          7:0] awlen;
  logic [          2:0] awsize;
  logic [          1:0] awburst;
  logic                 wvalid;
  logic                 wready;
  logic [    LineW-1:0] wdata;
  logic [LineBytes-1:0] wstrb;
  logic                 wlast;
  logic                 bvalid;
  logic                 bready;
  logic [  HostIdW-1:0] bid;
  logic [          1:0] bresp;
  logic                 arvalid;
  logic                 arready;
  logic [  HostIdW-1:0] arid;
  logic [HostAddrW-1:0] araddr;
  logic [          7:0] arlen;
  logic [          2:0] arsize;
  logic [          1:0] arburst;
  logic                 rvalid;
  logic                 rready;
  logic [  HostIdW-1:0] rid;
  logic [    LineW-1:0] rdata;
  logic [          1:0] rresp;
  logic                 rlast;

  logic                 msix_valid;
  logic                 msix_ready;
  logic [  VectorW-1:0] msix_vector;
endinterface
