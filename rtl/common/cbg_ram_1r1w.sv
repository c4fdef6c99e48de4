// One read port and one write port on a single clock. A read returns its word
// one cycle later, or two with OutputReg, and holds it until the next read.
// In synthesis an array over MaxFlopBits is tiled onto the ASAP7 register-file
// macros, and smaller arrays stay in flops. A read of the word being written
// in the same cycle returns undefined data.
module cbg_ram_1r1w #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32,
    parameter bit OutputReg = 1'b1,
    parameter int unsigned MaxFlopBits = 4096,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 wr_en,
    input  logic [AddrWidth-1:0] wr_addr,
    input  logic [    Width-1:0] wr_data,
    input  logic                 rd_en,
    input  logic [AddrWidth-1:0] rd_addr,
    output logic [    Width-1:0] rd_data
);

  // CBG_RAM_MACROS lets a simulation run the macro tiling with assertions on.
`ifdef SYNTHESIS
  localparam bit MacrosAllowed = 1'b1;
`elsif CBG_RAM_MACROS
  localparam bit MacrosAllowed = 1'b1;
`else
  localparam bit MacrosAllowed = 1'b0;
`endif
  localparam bit UseMacros = MacrosAllowed && ((Depth * Width) > MaxFlopBits);

  logic [Width-1:0] array_data;

  if (UseMacros) begin : g_macro
    localparam int unsigned MacroDepth = (Depth <= 64) ? 64 : 128;
    localparam int unsigned MacroWidth = 64;
    localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
    localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PaddedWidth = Columns * MacroWidth;

    logic [PaddedWidth-1:0] write_word;
    logic [PaddedWidth-1:0] read_word[2**RowWidth];
    logic [RowWidth-1:0] write_row;
    logic [RowWidth-1:0] read_row;
    logic [RowWidth-1:0] read_row_q;
    logic [MacroAddrWidth-1:0] write_offset;
    logic [MacroAddrWidth-1:0] read_offset;

    // Address split
    assign write_word   = PaddedWidth'(wr_data);
    assign write_offset = MacroAddrWidth'(wr_addr);
    assign read_offset  = MacroAddrWidth'(rd_addr);
    if (Rows > 1) begin : g_rows
      assign write_row = RowWidth'(wr_addr >> MacroAddrWidth);
      assign read_row  = RowWidth'(rd_addr >> MacroAddrWidth);
    end else begin : g_one_row
      assign write_row = '0;
      assign read_row  = '0;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) read_row_q <= '0;
      else if (rd_en) read_row_q <= read_row;
    end

    // Macro tiles
    for (genvar row = 0; row < Rows; row++) begin : g_row
      for (genvar column = 0; column < Columns; column++) begin : g_column
        logic [MacroWidth-1:0] tile_data;

        if (MacroDepth == 64) begin : g_64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (rd_en && (read_row == RowWidth'(row))),
              .raddr_in (read_offset),
              .wen_in   (wr_en && (write_row == RowWidth'(row))),
              .waddr_in (write_offset),
              .wdata_in (write_word[column*MacroWidth+:MacroWidth]),
              .wmask_in ({MacroWidth{1'b1}}),
              .rdata_out(tile_data)
          );
        end else begin : g_128
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (rd_en && (read_row == RowWidth'(row))),
              .raddr_in (read_offset),
              .wen_in   (wr_en && (write_row == RowWidth'(row))),
              .waddr_in (write_offset),
              .wdata_in (write_word[column*MacroWidth+:MacroWidth]),
              .wmask_in ({MacroWidth{1'b1}}),
              .rdata_out(tile_data)
          );
        end

        assign read_word[row][column*MacroWidth+:MacroWidth] = tile_data;
      end
    end

    // Rows past the last tile read as zero, so the row mux is a full tree.
    for (genvar row = Rows; row < 2 ** RowWidth; row++) begin : g_no_row
      assign read_word[row] = '0;
    end

    assign array_data = Width'(read_word[read_row_q]);
  end else begin : g_flops
    logic [Width-1:0] memory [Depth];
    logic [Width-1:0] read_q;

    always_ff @(posedge clk) begin
      if (wr_en) memory[wr_addr] <= wr_data;
    end

    always_ff @(posedge clk) begin
      if (rd_en) read_q <= memory[rd_addr];
    end

    assign array_data = read_q;
  end

  // Output stage
  if (OutputReg) begin : g_output_reg
    logic             read_done;
    logic [Width-1:0] output_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) read_done <= 1'b0;
      else read_done <= rd_en;
    end

    always_ff @(posedge clk) begin
      if (read_done) output_q <= array_data;
    end

    assign rd_data = output_q;
  end else begin : g_output_direct
    assign rd_data = array_data;
  end

`ifndef SYNTHESIS
  // Address range
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> 32'(wr_addr) < Depth)
  else $error("write address out of range");
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> 32'(rd_addr) < Depth)
  else $error("read address out of range");
`endif

endmodule
