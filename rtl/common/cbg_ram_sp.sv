// Single-port RAM that reads or writes one word a cycle. A read returns its
// word one cycle later, or two with OutputReg, and holds it until the next
// read. In synthesis an array over MaxFlopBits is tiled onto the ASAP7
// single-port SRAM macros, picked by width and depth, and smaller arrays stay
// in flops.
module cbg_ram_sp #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 64,
    parameter bit OutputReg = 1'b1,
    parameter int unsigned MaxFlopBits = 4096,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 req,
    input  logic                 we,
    input  logic [AddrWidth-1:0] addr,
    input  logic [    Width-1:0] wr_data,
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

  // Macro shapes
  typedef enum int unsigned {
    Macro64x256,
    Macro256x256,
    Macro128x64,
    Macro256x32,
    Macro2048x39
  } macro_kind_e;

  localparam macro_kind_e Kind =
      (Width > 64) ? ((Depth <= 64) ? Macro64x256 : Macro256x256) :
      (Width > 39) ? Macro128x64 :
      (Width > 32 || Depth > 512) ? Macro2048x39 : Macro256x32;

  logic [Width-1:0] array_data;
  logic             read_en;

  assign read_en = req && !we;

  if (UseMacros) begin : g_macro
    localparam int unsigned MacroDepth =
        (Kind == Macro64x256) ? 64 :
        (Kind == Macro128x64) ? 128 :
        (Kind == Macro2048x39) ? 2048 : 256;
    localparam int unsigned MacroWidth =
        (Kind == Macro64x256 || Kind == Macro256x256) ? 256 :
        (Kind == Macro128x64) ? 64 :
        (Kind == Macro2048x39) ? 39 : 32;
    localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
    localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PaddedWidth = Columns * MacroWidth;

    logic [PaddedWidth-1:0] write_word;
    logic [PaddedWidth-1:0] read_word[2**RowWidth];
    logic [RowWidth-1:0] row_select;
    logic [RowWidth-1:0] read_row_q;
    logic [MacroAddrWidth-1:0] offset;

    // Address split
    assign write_word = PaddedWidth'(wr_data);
    assign offset = MacroAddrWidth'(addr);
    if (Rows > 1) begin : g_rows
      assign row_select = RowWidth'(addr >> MacroAddrWidth);
    end else begin : g_one_row
      assign row_select = '0;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) read_row_q <= '0;
      else if (read_en) read_row_q <= row_select;
    end

    // Macro tiles
    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic tile_enable;

      assign tile_enable = req && (row_select == RowWidth'(row));

      for (genvar column = 0; column < Columns; column++) begin : g_column
        logic [MacroWidth-1:0] tile_data;

        if (Kind == Macro64x256) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (tile_enable),
              .we_in  (we),
              .addr_in(offset),
              .wd_in  (write_word[column*MacroWidth+:MacroWidth]),
              .rd_out (tile_data)
          );
        end else if (Kind == Macro256x256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (tile_enable),
              .we_in  (we),
              .addr_in(offset),
              .wd_in  (write_word[column*MacroWidth+:MacroWidth]),
              .rd_out (tile_data)
          );
        end else if (Kind == Macro128x64) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (tile_enable),
              .we_in  (we),
              .addr_in(offset),
              .wd_in  (write_word[column*MacroWidth+:MacroWidth]),
              .rd_out (tile_data)
          );
        end else if (Kind == Macro2048x39) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (tile_enable),
              .we_in  (we),
              .addr_in(offset),
              .wd_in  (write_word[column*MacroWidth+:MacroWidth]),
              .rd_out (tile_data)
          );
        end else begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (tile_enable),
              .we_in  (we),
              .addr_in(offset),
              .wd_in  (write_word[column*MacroWidth+:MacroWidth]),
              .rd_out (tile_data)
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
      if (req && we) memory[addr] <= wr_data;
    end

    always_ff @(posedge clk) begin
      if (read_en) read_q <= memory[addr];
    end

    assign array_data = read_q;
  end

  // Output stage
  if (OutputReg) begin : g_output_reg
    logic             read_done;
    logic [Width-1:0] output_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) read_done <= 1'b0;
      else read_done <= read_en;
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
  assert property (@(posedge clk) disable iff (!rst_n) req |-> 32'(addr) < Depth)
  else $error("address out of range");
`endif

endmodule
