// FIFO with its entries in a 1R1W RAM of two-cycle read latency. Reads are
// issued ahead into a four-entry prefetch buffer, which is enough to pop one
// entry every cycle. While the RAM holds nothing and no read is in flight, a
// pushed entry goes straight into the prefetch buffer.
module cbg_fifo_ram #(
    parameter type payload_t = logic [31:0],
    parameter int unsigned Depth = 256,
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

  localparam int unsigned PayloadWidth = $bits(payload_t);
  localparam int unsigned PrefetchDepth = 4;
  localparam int unsigned SlotWidth = $clog2(PrefetchDepth + 1);
  localparam logic [PointerWidth-1:0] LastEntry = PointerWidth'(Depth - 1);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(Depth);

  logic     [  CountWidth-1:0] count_q;
  logic     [  CountWidth-1:0] count_next;
  logic                        full_q;
  logic     [  CountWidth-1:0] stored_q;
  logic     [PointerWidth-1:0] write_ptr;
  logic     [PointerWidth-1:0] read_ptr;
  logic     [   SlotWidth-1:0] slots_q;
  logic     [             1:0] in_flight_q;
  logic                        push;
  logic                        pop;
  logic                        slot_free;
  logic                        bypass;
  logic                        ram_write;
  logic                        ram_read;
  logic     [PayloadWidth-1:0] ram_data;
  logic                        prefetch_valid;
  logic                        prefetch_ready;
  payload_t                    prefetch_data;
  logic     [   SlotWidth-1:0] prefetch_count;

  assign push = in_valid && !full_q;
  assign pop = out_valid && out_ready;
  assign slot_free = slots_q != SlotWidth'(PrefetchDepth);

  assign bypass = push && (stored_q == '0) && (in_flight_q == '0) && slot_free;
  assign ram_write = push && !bypass;
  assign ram_read = (stored_q != '0) && slot_free;

  // Entry count
  always_comb begin
    count_next = count_q;
    if (push && !pop) count_next = count_q + 1'b1;
    else if (pop && !push) count_next = count_q - 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      full_q  <= 1'b0;
    end else begin
      count_q <= count_next;
      full_q  <= count_next == FullCount;
    end
  end

  // RAM pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      stored_q  <= '0;
    end else begin
      if (ram_write) write_ptr <= (write_ptr == LastEntry) ? '0 : write_ptr + 1'b1;
      if (ram_read) read_ptr <= (read_ptr == LastEntry) ? '0 : read_ptr + 1'b1;
      if (ram_write && !ram_read) stored_q <= stored_q + 1'b1;
      else if (ram_read && !ram_write) stored_q <= stored_q - 1'b1;
    end
  end

  // Prefetch slots and reads in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slots_q     <= '0;
      in_flight_q <= '0;
    end else begin
      if ((ram_read || bypass) && !pop) slots_q <= slots_q + 1'b1;
      else if (pop && !(ram_read || bypass)) slots_q <= slots_q - 1'b1;
      in_flight_q <= {in_flight_q[0], ram_read};
    end
  end

  cbg_ram_1r1w #(
      .Depth    (Depth),
      .Width    (PayloadWidth),
      .OutputReg(1'b1)
  ) u_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (ram_write),
      .wr_addr(write_ptr),
      .wr_data(in_data),
      .rd_en  (ram_read),
      .rd_addr(read_ptr),
      .rd_data(ram_data)
  );

  assign prefetch_valid = bypass || in_flight_q[1];
  assign prefetch_data  = bypass ? in_data : payload_t'(ram_data);

  cbg_fifo_flop #(
      .payload_t(payload_t),
      .Depth    (PrefetchDepth)
  ) u_prefetch (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (prefetch_valid),
      .in_ready (prefetch_ready),
      .in_data  (prefetch_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (prefetch_count)
  );

  assign in_ready = !full_q;
  assign count = count_q;

`ifndef SYNTHESIS
  // Prefetch accounting
  assert property (@(posedge clk) disable iff (!rst_n) prefetch_valid |-> prefetch_ready)
  else $error("prefetch buffer overrun");
  assert property (@(posedge clk) disable iff (!rst_n) !(bypass && in_flight_q[1]))
  else $error("bypass met returning read data");
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(slots_q) == 32'(prefetch_count) + 32'(in_flight_q[0]) + 32'(in_flight_q[1]))
  else $error("prefetch slots out of step");
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count_q) == 32'(stored_q) + 32'(slots_q))
  else $error("entry count out of step");
  assert property (@(posedge clk) disable iff (!rst_n)
      !(ram_write && ram_read && write_ptr == read_ptr))
  else $error("RAM read and write of one entry");
`endif

endmodule
