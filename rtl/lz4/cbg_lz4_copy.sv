// Chunk copy with a 16-byte read at any byte address
module cbg_lz4_copy
  import cbg_lz4_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic               wr_en,
    input cbg_pkg::line_idx_t wr_line,
    input cbg_pkg::line_t     wr_data,

    input  logic   rd_en,
    input  pos_t   rd_addr,
    output piece_t rd_data
);

  localparam int unsigned LineIdxW = cbg_pkg::LineIdxW;
  localparam int unsigned WordBytes = 32;
  localparam int unsigned WordW = WordBytes * 8;

  logic   [LineIdxW-1:0] word_index;
  logic                  odd_word;
  logic   [LineIdxW-1:0] even_addr;
  logic   [LineIdxW-1:0] odd_addr;
  logic   [   WordW-1:0] even_data;
  logic   [   WordW-1:0] odd_data;
  logic   [         4:0] offset_q   [2];
  logic                  odd_q      [2];
  logic   [ 2*WordW-1:0] window;
  piece_t                rd_data_q;

  // Even 32-byte words sit in one bank and odd ones in the other, so any 16
  // bytes lie in one word of each. A read returns bytes rd_addr to rd_addr+15
  // three cycles later, and bytes past the chunk's end wrap to its start.
  // An odd start takes the next line's even word.
  assign word_index = rd_addr[PosW-1:6];
  assign odd_word   = rd_addr[5];
  assign odd_addr   = word_index;
  assign even_addr  = odd_word ? word_index + 1'b1 : word_index;

  cbg_ram_sp #(
      .Depth    (ChunkLines),
      .Width    (WordW),
      .OutputReg(1'b1)
  ) u_even (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (wr_en || rd_en),
      .we     (wr_en),
      .addr   (wr_en ? wr_line : even_addr),
      .wr_data(wr_data[WordW-1:0]),
      .rd_data(even_data)
  );

  cbg_ram_sp #(
      .Depth    (ChunkLines),
      .Width    (WordW),
      .OutputReg(1'b1)
  ) u_odd (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (wr_en || rd_en),
      .we     (wr_en),
      .addr   (wr_en ? wr_line : odd_addr),
      .wr_data(wr_data[2*WordW-1:WordW]),
      .rd_data(odd_data)
  );

  // Byte select
  always_ff @(posedge clk) begin
    offset_q[0] <= rd_addr[4:0];
    odd_q[0]    <= odd_word;
    offset_q[1] <= offset_q[0];
    odd_q[1]    <= odd_q[0];
  end

  assign window = odd_q[1] ? {even_data, odd_data} : {odd_data, even_data};

  always_ff @(posedge clk) begin
    rd_data_q <= window[8*offset_q[1]+:PieceBytes*8];
  end

  assign rd_data = rd_data_q;

`ifndef SYNTHESIS
  // Loads and reads never overlap
  assert property (@(posedge clk) disable iff (!rst_n) !(wr_en && rd_en))
  else $error("chunk copy read during a load");
`endif

endmodule
