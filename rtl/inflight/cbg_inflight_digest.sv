// Digest table of the sequencer. Every task tag has one entry, and the tasks
// that acquired one (domain, digest) key form a queue in which the oldest
// entry is the owner. We keep per entry the number of older live entries of
// its key, so an acquire counts its matches and a release by the owner counts
// every other match down, and the entry that reaches zero is granted.
// Compare and write sit one stage apart, and the compare forwards the
// operation ahead of it, so acquires on one key in consecutive cycles queue in
// order and an acquire behind a releasing lone owner becomes owner.
module cbg_inflight_digest
  import cbg_pkg::*;
#(
    parameter int unsigned NumTags = 256,
    parameter int unsigned KeyW = 64,
    localparam int unsigned IndexW = $clog2(NumTags),
    localparam int unsigned EntryCountW = $clog2(NumTags) + 1
) (
    input  logic            clk,
    input  logic            rst_n,
    input  logic            op_valid,
    input  logic            op_release,
    input  tag_t            op_tag,
    input  logic [KeyW-1:0] op_key,
    output logic            grant_valid,
    input  logic            grant_ready,
    output tag_t            grant_tag,
    output logic            grant_waited
);

  logic [NumTags-1:0] entry_valid;
  logic [NumTags-1:0] entry_waited;
  logic [NumTags-1:0] grant_pending;
  logic [NumTags-1:0][KeyW-1:0] entry_key;
  logic [NumTags-1:0][EntryCountW-1:0] entry_count;

  // Compare stage
  logic [NumTags-1:0] match_d;
  logic compare_valid;
  logic compare_release;
  tag_t compare_tag;
  logic [KeyW-1:0] compare_key;
  logic [NumTags-1:0] compare_match;

  always_comb begin
    for (int index = 0; index < int'(NumTags); index++) begin
      match_d[index] = entry_valid[index] && (entry_key[index] == op_key);
    end
    // An acquire one stage ahead is the youngest entry of its key
    if (compare_valid && !compare_release && (compare_key == op_key)) begin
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
      compare_release <= op_release;
      compare_tag <= op_tag;
      compare_key <= op_key;
      compare_match <= match_d;
    end
  end

  // Write stage
  logic [NumTags-1:0] live_match;
  logic [NumTags-1:0] self_bit;
  logic [EntryCountW-1:0] older_count;
  logic [IndexW-1:0] compare_index;

  assign compare_index = compare_tag[IndexW-1:0];
  assign self_bit = NumTags'(1) << compare_index;

  // A release ahead of this compare has cleared its valid bit by now, so it
  // drops out of the match here.
  assign live_match = compare_match & entry_valid & ~self_bit;

  always_comb begin
    older_count = '0;
    for (int index = 0; index < int'(NumTags); index++) begin
      older_count = older_count + EntryCountW'(live_match[index]);
    end
  end

  // Grant picker
  logic [NumTags-1:0] pick;
  logic [IndexW-1:0] pick_index;
  logic pick_valid;
  logic grant_take;

  cbg_rr_arb #(
      .Requesters(NumTags)
  ) u_pick (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (grant_pending),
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
  logic grant_waited_q;

  assign grant_take = pick_valid && (!grant_full || grant_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) grant_full <= 1'b0;
    else if (grant_take) grant_full <= 1'b1;
    else if (grant_ready) grant_full <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (grant_take) begin
      grant_tag_q    <= tag_t'(pick_index);
      grant_waited_q <= (pick & entry_waited) != '0;
    end
  end

  assign grant_valid  = grant_full;
  assign grant_tag    = grant_tag_q;
  assign grant_waited = grant_waited_q;

  // Entry state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid   <= '0;
      entry_waited  <= '0;
      grant_pending <= '0;
      for (int index = 0; index < int'(NumTags); index++) begin
        entry_count[index] <= '0;
      end
    end else begin
      if (grant_take) begin
        grant_pending[pick_index] <= 1'b0;
      end
      if (compare_valid && !compare_release) begin
        entry_valid[compare_index]   <= 1'b1;
        entry_count[compare_index]   <= older_count;
        entry_waited[compare_index]  <= older_count != '0;
        grant_pending[compare_index] <= older_count == '0;
      end
      if (compare_valid && compare_release) begin
        entry_valid[compare_index]   <= 1'b0;
        entry_waited[compare_index]  <= 1'b0;
        grant_pending[compare_index] <= 1'b0;
        for (int index = 0; index < int'(NumTags); index++) begin
          if (live_match[index]) begin
            entry_count[index] <= entry_count[index] - 1'b1;
            if (entry_count[index] == EntryCountW'(1)) grant_pending[index] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (compare_valid && !compare_release) begin
      entry_key[compare_index] <= compare_key;
    end
  end

`ifndef SYNTHESIS
  logic [NumTags-1:0] owner;

  always_comb begin
    for (int index = 0; index < int'(NumTags); index++) begin
      owner[index] = entry_valid[index] && (entry_count[index] == '0);
    end
  end

  // Operation shape
  assert property (@(posedge clk) disable iff (!rst_n) compare_valid && !compare_release |->
                   !entry_valid[compare_index])
  else $error("digest acquire by tag %0d, which holds an entry", compare_tag);
  assert property (@(posedge clk) disable iff (!rst_n) compare_valid && compare_release |->
                   owner[compare_index])
  else $error("digest release by tag %0d, which is not an owner", compare_tag);
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> owner[grant_tag[IndexW-1:0]])
  else $error("digest grant of tag %0d, which is not an owner", grant_tag);
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid && !grant_ready |=>
                   grant_valid && $stable(
      grant_tag
  ))
  else $error("digest grant dropped");

  // At most one owner per key. Small tables check every pair each cycle, and
  // large ones check each new owner against the live owners of its key.
  logic owner_clash;

  if (NumTags <= 64) begin : g_pairs
    always_comb begin
      owner_clash = 1'b0;
      for (int first = 0; first < int'(NumTags); first++) begin
        for (int second = first + 1; second < int'(NumTags); second++) begin
          if (owner[first] && owner[second] && (entry_key[first] == entry_key[second])) begin
            owner_clash = 1'b1;
          end
        end
      end
    end
  end else begin : g_new_owner
    logic [NumTags-1:0] successor;
    always_comb begin
      for (int index = 0; index < int'(NumTags); index++) begin
        successor[index] = live_match[index] && (entry_count[index] == EntryCountW'(1));
      end
      owner_clash = compare_valid && compare_release && ((live_match & owner) != '0);
      if (compare_valid && !compare_release && (older_count == '0)) begin
        owner_clash = (compare_match & owner) != '0;
      end
      if (compare_valid && compare_release && !$onehot0(successor)) owner_clash = 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !owner_clash)
  else $error("two owners of one digest key");

  // The same invariant in the one-expression form that the prover reads
  assert property (@(posedge clk) !rst_n || !owner_clash);
`endif

endmodule
