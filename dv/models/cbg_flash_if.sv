// Flash back end queues and data streams
interface cbg_flash_if
  import cbg_pkg::*;
(
    input logic clk
);
  logic              cmd_valid;
  logic              cmd_ready;
  logic [       7:0] cmd_tag;
  logic [       1:0] cmd_op;
  logic              cmd_fua;
  logic [  DomW-1:0] cmd_domain;
  logic [BlockW-1:0] cmd_block;
  logic              cpl_valid;
  logic              cpl_ready;
  logic [       7:0] cpl_tag;
  logic [       1:0] cpl_status;

  logic              wr_tvalid;
  logic              wr_tready;
  logic [ LineW-1:0] wr_tdata;
  logic              wr_tlast;
  logic [       7:0] wr_tid;
  logic              rd_tvalid;
  logic              rd_tready;
  logic [ LineW-1:0] rd_tdata;
  logic              rd_tlast;
  logic [       7:0] rd_tid;
endinterface
