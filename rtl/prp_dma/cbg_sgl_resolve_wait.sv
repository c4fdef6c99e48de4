// Waiting store of the SGL resolver: one linked queue of requests per namespace
module cbg_sgl_resolve_wait
  import cbg_pkg::*;
#(
    parameter cbg_cfg_t Cfg = CbgCfgFull,
    parameter type payload_t = logic [31:0],
    parameter int unsigned Entries = Cfg.NumTags,
    localparam int unsigned EntryW = $clog2(Entries)
) (
    input logic clk,
    input logic rst_n,
    input logic push_valid,
    input ns_t push_ns,
    input logic [EntryW-1:0] push_entry,
    input payload_t push_data,
    output logic [Cfg.NumNs-1:0] head_ready,
    input logic pop_valid,
    input ns_t pop_ns,
    output payload_t pop_data,
    output logic empty
);

  localparam int unsigned PayloadW = $bits(payload_t);

  logic [Cfg.NumNs-1:0] nonempty;
  logic [   EntryW-1:0] head         [Cfg.NumNs];
  logic [   EntryW-1:0] tail         [Cfg.NumNs];
  logic                 follow_valid;
  ns_t                  follow_ns;
  logic [   EntryW-1:0] link_rd_data;
  logic [   EntryW-1:0] pop_head;
  logic                 pop_single;
  logic                 push_same;
  logic                 push_first;
  logic [ PayloadW-1:0] data_rd;

  // A pop whose queue holds more than one entry learns the new head from the
  // link RAM one cycle later, so that namespace sits out the next cycle.
  always_comb begin
    head_ready = nonempty;
    if (follow_valid) head_ready[follow_ns] = 1'b0;
  end

  assign pop_head   = head[pop_ns];
  assign pop_single = head[pop_ns] == tail[pop_ns];
  assign push_same  = push_valid && pop_valid && push_ns == pop_ns;
  assign push_first = !nonempty[push_ns] || (push_same && pop_single);
  assign empty      = nonempty == '0;

  // Request payloads, one word per entry
  cbg_ram_1r1w #(
      .Depth    (Entries),
      .Width    (PayloadW),
      .OutputReg(1'b0)
  ) u_data (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (push_valid),
      .wr_addr(push_entry),
      .wr_data(push_data),
      .rd_en  (pop_valid),
      .rd_addr(pop_head),
      .rd_data(data_rd)
  );

  assign pop_data = payload_t'(data_rd);

  // Successor of each entry in its namespace queue
  cbg_ram_1r1w #(
      .Depth    (Entries),
      .Width    (EntryW),
      .OutputReg(1'b0)
  ) u_links (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (push_valid && !push_first),
      .wr_addr(tail[push_ns]),
      .wr_data(push_entry),
      .rd_en  (pop_valid),
      .rd_addr(pop_head),
      .rd_data(link_rd_data)
  );

  // Queue ends
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nonempty     <= '0;
      follow_valid <= 1'b0;
      follow_ns    <= '0;
      for (int ns = 0; ns < int'(Cfg.NumNs); ns++) begin
        head[ns] <= '0;
        tail[ns] <= '0;
      end
    end else begin
      follow_valid <= pop_valid && !pop_single;
      follow_ns    <= pop_ns;
      if (follow_valid) head[follow_ns] <= link_rd_data;
      if (pop_valid && pop_single && !push_same) nonempty[pop_ns] <= 1'b0;
      if (push_valid) begin
        if (push_first) begin
          head[push_ns]     <= push_entry;
          nonempty[push_ns] <= 1'b1;
        end
        tail[push_ns] <= push_entry;
      end
    end
  end

`ifndef SYNTHESIS
  // Every entry is held at most once
  logic [Entries-1:0] held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      if (pop_valid) held[pop_head] <= 1'b0;
      if (push_valid) held[push_entry] <= 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> !held[push_entry])
  else $error("entry pushed while it waits");
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid |-> head_ready[pop_ns])
  else $error("pop from a namespace without a ready head");
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid |-> held[pop_head])
  else $error("popped entry was not held");
  assert property (@(posedge clk) disable iff (!rst_n) (held == '0) == empty)
  else $error("empty flag out of step");
`endif

endmodule
