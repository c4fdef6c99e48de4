// FIFO with its entries in flops. A pushed entry can be popped in the next
// cycle. Both ready and valid come straight from flops.
module cbg_fifo_flop #(
    parameter type payload_t = logic [31:0],
    parameter int unsigned Depth = 4,
    localparam int unsigned PointerWidth = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      in_valid,
    output logic                      in_ready,
    input  payload_t                  in_data,
    output logic                      out_valid,
    input  logic                      out_ready,
    output payload_t                  out_data,
    output logic     [CountWidth-1:0] count
);

  localparam logic [PointerWidth-1:0] LastEntry = PointerWidth'(Depth - 1);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(Depth);

  // Packed, so that synthesis keeps the entries as flops instead of reading
  // them as a memory, which it refuses above 4,096 bits
  payload_t [       Depth-1:0] entries;
  logic     [PointerWidth-1:0] write_ptr;
  logic     [PointerWidth-1:0] read_ptr;
  logic     [  CountWidth-1:0] count_q;
  logic     [  CountWidth-1:0] count_next;
  logic                        full_q;
  logic                        empty_q;
  logic                        push;
  logic                        pop;

  assign push = in_valid && !full_q;
  assign pop  = out_ready && !empty_q;

  // Storage
  always_ff @(posedge clk) begin
    if (push) entries[write_ptr] <= in_data;
  end

  // Pointers and flags
  always_comb begin
    count_next = count_q;
    if (push && !pop) count_next = count_q + 1'b1;
    else if (pop && !push) count_next = count_q - 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count_q   <= '0;
      full_q    <= 1'b0;
      empty_q   <= 1'b1;
    end else begin
      if (push) write_ptr <= (write_ptr == LastEntry) ? '0 : write_ptr + 1'b1;
      if (pop) read_ptr <= (read_ptr == LastEntry) ? '0 : read_ptr + 1'b1;
      count_q <= count_next;
      full_q  <= count_next == FullCount;
      empty_q <= count_next == '0;
    end
  end

  assign in_ready  = !full_q;
  assign out_valid = !empty_q;
  assign out_data  = entries[read_ptr];
  assign count     = count_q;

`ifndef SYNTHESIS
  // Flags match the count
  assert property (@(posedge clk) disable iff (!rst_n) full_q == (count_q == FullCount))
  else $error("full flag out of step");
  assert property (@(posedge clk) disable iff (!rst_n) empty_q == (count_q == '0))
  else $error("empty flag out of step");
`endif

endmodule
