// LBA hazard table of the sequencer. Every task on a chunk holds the entry of
// its tag, keyed by (namespace, chunk), from its creation until it leaves the
// chain. Each entry counts the older live entries it must wait for: every
// older task for a write, Write Zeroes or deallocate, and only the older
// writes for a read. An entry that leaves counts its younger matches down, and
// a waiting entry at zero is granted.
module cbg_inflight_hazard
  import cbg_pkg::*;
#(
    parameter int unsigned NumTags = 256,
    parameter int unsigned KeyW = NsW + ChunkW,
    localparam int unsigned IndexW = $clog2(NumTags),
    localparam int unsigned EntryCountW = $clog2(NumTags) + 1
) (
    input  logic            clk,
    input  logic            rst_n,
    input  logic            op_valid,
    input  logic [     1:0] op_kind,
    input  tag_t            op_tag,
    input  logic [KeyW-1:0] op_key,
    input  logic            op_write,
    input  logic            op_wait,
    output logic            grant_valid,
    input  logic            grant_ready,
    output tag_t            grant_tag
);

  // Operation kinds
  localparam logic [1:0] OpInsert = 2'd0;
  localparam logic [1:0] OpWait = 2'd1;
  localparam logic [1:0] OpLeave = 2'd2;

  logic [NumTags-1:0] entry_valid;
  logic [NumTags-1:0] entry_write;
  logic [NumTags-1:0] entry_waiting;
  logic [NumTags-1:0][KeyW-1:0] entry_key;
  logic [NumTags-1:0][EntryCountW-1:0] entry_count;

  // Compare stage
  logic [NumTags-1:0] match_d;
  logic compare_valid;
  logic [1:0] compare_kind;
  tag_t compare_tag;
  logic [KeyW-1:0] compare_key;
  logic compare_write;
  logic compare_wait;
  logic [NumTags-1:0] compare_match;

  always_comb begin
    for (int index = 0; index < int'(NumTags); index++) begin
      match_d[index] = entry_valid[index] && (entry_key[index] == op_key);
    end
    // An insert one stage ahead is the youngest entry of its chunk
    if (compare_valid && (compare_kind == OpInsert) && (compare_key == op_key)) begin
      match_d[compare_tag[IndexW-1:0]] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compare_valid <= 1'b0;
    end else begin
      compare_valid <= op_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (op_valid) begin
      compare_kind  <= op_kind;
      compare_tag   <= op_tag;
      compare_key   <= op_key;
      compare_write <= op_write;
      compare_wait  <= op_wait;
      compare_match <= match_d;
    end
  end

  // Write stage. An insert counts every live match for a write and the live
  // writes for a read. A leave counts down every younger match for a write
  // and the younger writes for a read, which are all live matches because the
  // leaving entry had nothing older left to wait for.
  logic [NumTags-1:0] live_match;
  logic [NumTags-1:0] counted;
  logic counts_all;
  logic [NumTags-1:0] self_bit;
  logic [EntryCountW-1:0] older_count;
  logic [IndexW-1:0] compare_index;

  assign compare_index = compare_tag[IndexW-1:0];
  assign self_bit = NumTags'(1) << compare_index;
  assign live_match = compare_match & entry_valid & ~self_bit;
  assign counts_all = (compare_kind == OpInsert) ? compare_write : entry_write[compare_index];
  assign counted = counts_all ? live_match : (live_match & entry_write);

  always_comb begin
    older_count = '0;
    for (int index = 0; index < int'(NumTags); index++) begin
      older_count = older_count + EntryCountW'(counted[index]);
    end
  end

  // Grant picker
  logic [NumTags-1:0] ready;
  // The picker's index is enough
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumTags-1:0] pick;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [IndexW-1:0] pick_index;
  logic pick_valid;
  logic grant_take;

  always_comb begin
    for (int index = 0; index < int'(NumTags); index++) begin
      ready[index] = entry_valid[index] && entry_waiting[index] && (entry_count[index] == '0);
    end
  end

  cbg_rr_arb #(
      .Requesters(NumTags)
  ) u_pick (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (ready),
      .hold     (1'b0),
      .accept   (grant_take),
      .gnt_valid(pick_valid),
      .gnt      (pick),
      .gnt_index(pick_index)
  );


  // The grant is registered, which cuts the path from the entry counts
  // through both arbiters to the context RAM address.
  logic grant_full;
  tag_t grant_tag_q;

  assign grant_take = pick_valid && (!grant_full || grant_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) grant_full <= 1'b0;
    else if (grant_take) grant_full <= 1'b1;
    else if (grant_ready) grant_full <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (grant_take) grant_tag_q <= tag_t'(pick_index);
  end

  assign grant_valid = grant_full;
  assign grant_tag   = grant_tag_q;

  // Entry state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid   <= '0;
      entry_write   <= '0;
      entry_waiting <= '0;
      for (int index = 0; index < int'(NumTags); index++) begin
        entry_count[index] <= '0;
      end
    end else begin
      if (grant_take) begin
        entry_waiting[pick_index] <= 1'b0;
      end
      if (compare_valid) begin
        case (compare_kind)
          OpInsert: begin
            entry_valid[compare_index]   <= 1'b1;
            entry_write[compare_index]   <= compare_write;
            entry_waiting[compare_index] <= compare_wait;
            entry_count[compare_index]   <= older_count;
          end
          OpWait: begin
            entry_waiting[compare_index] <= 1'b1;
          end
          OpLeave: begin
            entry_valid[compare_index]   <= 1'b0;
            entry_waiting[compare_index] <= 1'b0;
            for (int index = 0; index < int'(NumTags); index++) begin
              if (counted[index]) entry_count[index] <= entry_count[index] - 1'b1;
            end
          end
          default: ;
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (compare_valid && (compare_kind == OpInsert)) begin
      entry_key[compare_index] <= compare_key;
    end
  end

`ifndef SYNTHESIS
  // Operation shape
  assert property (@(posedge clk) disable iff (!rst_n) compare_valid && (compare_kind == OpInsert)
                   |-> !entry_valid[compare_index])
  else $error("hazard insert by tag %0d, which holds an entry", compare_tag);
  assert property (@(posedge clk) disable iff (!rst_n) compare_valid && (compare_kind == OpWait)
                   |-> entry_valid[compare_index] && !entry_waiting[compare_index])
  else $error("hazard wait by tag %0d without an entry", compare_tag);
  assert property (@(posedge clk) disable iff (!rst_n) compare_valid && (compare_kind == OpLeave)
                   |-> entry_valid[compare_index] && (entry_count[compare_index] == '0))
  else $error("hazard leave by tag %0d before its older tasks", compare_tag);
  assert property (@(posedge clk) disable iff (!rst_n) compare_valid |-> compare_kind != 2'd3)
  else $error("hazard operation of unknown kind");
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid && !grant_ready |=>
                   grant_valid && $stable(
      grant_tag
  ))
  else $error("hazard grant dropped");
`endif

endmodule
