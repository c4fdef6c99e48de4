// Waiting store of the SGL resolver: one linked queue of requests per namespace
module cbg_sgl_resolve_wait
  import cbg_pkg::*;
#(
    parameter cbg_cfg_t Cfg = CbgCfgFull,
    parameter type payload_t = logic [31:0],
    // Entries of the tags, and of the extra requesters (range-list moves),
    // each a power of two. An entry's top bit selects the extra bank.
    parameter int unsigned Entries = Cfg.NumTags,
    parameter int unsigned ExtraEntries = Cfg.NumNs,
    localparam int unsigned EntryW = $clog2(Entries) + 1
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
  localparam int unsigned IndexW = EntryW - 1;
  localparam int unsigned ExtraW = $clog2(ExtraEntries);

  typedef logic [EntryW-1:0] entry_t;

  logic   [Cfg.NumNs-1:0] nonempty;
  entry_t                 head         [Cfg.NumNs];
  entry_t                 tail         [Cfg.NumNs];
  logic                   follow_valid;
  ns_t                    follow_ns;
  entry_t                 link_rd_data;
  entry_t                 pop_head;
  logic                   pop_single;
  logic                   push_same;
  logic                   push_first;
  logic                   pop_extra;
  entry_t                 link_wr_addr;
  logic   [ PayloadW-1:0] data_rd      [        2];
  entry_t                 link_rd      [        2];

  // A pop whose queue holds more than one entry learns the new head from the
  // link RAM one cycle later, so that namespace sits out the next cycle.
  always_comb begin
    head_ready = nonempty;
    if (follow_valid) head_ready[follow_ns] = 1'b0;
  end

  assign pop_head     = head[pop_ns];
  assign pop_single   = head[pop_ns] == tail[pop_ns];
  assign push_same    = push_valid && pop_valid && push_ns == pop_ns;
  assign push_first   = !nonempty[push_ns] || (push_same && pop_single);
  assign empty        = nonempty == '0;
  assign link_wr_addr = tail[push_ns];

  // Request payloads and successor links, one bank of each for tags and one
  // for the extra requesters
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    localparam int unsigned Depth = (bank == 0) ? Entries : ExtraEntries;
    localparam int unsigned AddrW = (bank == 0) ? IndexW : ExtraW;

    cbg_ram_1r1w #(
        .Depth    (Depth),
        .Width    (PayloadW),
        .OutputReg(1'b0)
    ) u_data (
        .clk    (clk),
        .rst_n  (rst_n),
        .wr_en  (push_valid && push_entry[EntryW-1] == 1'(bank)),
        .wr_addr(push_entry[AddrW-1:0]),
        .wr_data(push_data),
        .rd_en  (pop_valid && pop_head[EntryW-1] == 1'(bank)),
        .rd_addr(pop_head[AddrW-1:0]),
        .rd_data(data_rd[bank])
    );

    cbg_ram_1r1w #(
        .Depth    (Depth),
        .Width    (EntryW),
        .OutputReg(1'b0)
    ) u_links (
        .clk    (clk),
        .rst_n  (rst_n),
        .wr_en  (push_valid && !push_first && link_wr_addr[EntryW-1] == 1'(bank)),
        .wr_addr(link_wr_addr[AddrW-1:0]),
        .wr_data(push_entry),
        .rd_en  (pop_valid && pop_head[EntryW-1] == 1'(bank)),
        .rd_addr(pop_head[AddrW-1:0]),
        .rd_data(link_rd[bank])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pop_extra <= 1'b0;
    else if (pop_valid) pop_extra <= pop_head[EntryW-1];
  end

  assign pop_data     = payload_t'(data_rd[pop_extra]);
  assign link_rd_data = link_rd[pop_extra];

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
  // Every entry is held at most once, and extra entries stay in their bank
  logic [2**EntryW-1:0] held;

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
  assert property (@(posedge clk) disable iff (!rst_n)
      push_valid && push_entry[EntryW-1] |-> 32'(push_entry[IndexW-1:0]) < ExtraEntries)
  else $error("extra entry out of its bank");
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid |-> head_ready[pop_ns])
  else $error("pop from a namespace without a ready head");
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid |-> held[pop_head])
  else $error("popped entry was not held");
  assert property (@(posedge clk) disable iff (!rst_n) (held == '0) == empty)
  else $error("empty flag out of step");
`endif

endmodule
