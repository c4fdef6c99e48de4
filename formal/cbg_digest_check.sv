// Reference model and checks of the digest table contract
module cbg_digest_check
  import cbg_pkg::*;
#(
    parameter int unsigned NumTags = 4,
    parameter int unsigned KeyW = 2,
    parameter int unsigned WaitBound = NumTags,
    localparam int unsigned IndexW = $clog2(NumTags),
    localparam int unsigned WaitW = $clog2(WaitBound + 2)
) (
    input logic            clk,
    input logic            rst_n,
    input logic            op_valid,
    input logic            op_release,
    input tag_t            op_tag,
    input logic [KeyW-1:0] op_key,
    input logic            grant_valid,
    input logic            grant_ready,
    input tag_t            grant_tag
);

  logic [NumTags-1:0] live;
  logic [NumTags-1:0] owned;
  logic [NumTags-1:0][KeyW-1:0] key;
  logic [NumTags-1:0][NumTags-1:0] ahead;
  logic [NumTags-1:0] due;
  logic [NumTags-1:0][WaitW-1:0] wait_count;
  logic [NumTags-1:0] same_key;
  logic [IndexW-1:0] op_index;
  logic [IndexW-1:0] grant_index;
  logic grant_moves;
  logic op_in_range;
  logic grant_in_range;

  assign op_index = op_tag[IndexW-1:0];
  assign grant_index = grant_tag[IndexW-1:0];
  assign op_in_range = 32'(op_tag) < NumTags;
  assign grant_in_range = 32'(grant_tag) < NumTags;
  assign grant_moves = !grant_valid || grant_ready;

  always_comb begin
    for (int tag = 0; tag < int'(NumTags); tag++) begin
      same_key[tag] = live[tag] && (key[tag] == op_key);
      due[tag] = live[tag] && !owned[tag] && (ahead[tag] == '0);
    end
  end

  // Queue of each key in arrival order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live  <= '0;
      owned <= '0;
      key   <= '0;
      ahead <= '0;
    end else begin
      if (grant_valid && grant_ready) owned[grant_index] <= 1'b1;
      if (op_valid && !op_release) begin
        live[op_index]  <= 1'b1;
        key[op_index]   <= op_key;
        ahead[op_index] <= same_key;
      end
      if (op_valid && op_release) begin
        live[op_index]  <= 1'b0;
        owned[op_index] <= 1'b0;
        for (int tag = 0; tag < int'(NumTags); tag++) ahead[tag][op_index] <= 1'b0;
      end
    end
  end

  // Wait of a tag at the head of its key, counted in cycles the grant register can move
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_count <= '0;
    end else begin
      for (int tag = 0; tag < int'(NumTags); tag++) begin
        if (!due[tag]) wait_count[tag] <= '0;
        else if (grant_moves && wait_count[tag] != '1) wait_count[tag] <= wait_count[tag] + 1'b1;
      end
    end
  end

  // Contract of the table's users
`ifdef FORMAL
  assume property (@(posedge clk) !rst_n || !op_valid || op_in_range);
  assume property (@(posedge clk) !rst_n || !op_valid || op_release || !live[op_index]);
  assume property (@(posedge clk) !rst_n || !op_valid || !op_release || owned[op_index]);
  assume property (@(posedge clk) !rst_n || !op_valid || !op_release || op_key == key[op_index]);
`else
  assert property (@(posedge clk) disable iff (!rst_n) op_valid |-> op_in_range)
  else $error("digest operation on tag %0d, outside the table", op_tag);
  assert property (@(posedge clk) disable iff (!rst_n) op_valid && !op_release |-> !live[op_index])
  else $error("digest acquire by tag %0d, which is already in the table", op_tag);
  assert property (@(posedge clk) disable iff (!rst_n) op_valid && op_release |-> owned[op_index])
  else $error("digest release by tag %0d, which does not own its key", op_tag);
  assert property (@(posedge clk) disable iff (!rst_n) op_valid && op_release |-> op_key == key[op_index])
  else $error("digest release by tag %0d with another key", op_tag);
`endif

  // Grants in arrival order, so one owner per key
  logic owner_clash;

  always_comb begin
    owner_clash = 1'b0;
    for (int first = 0; first < int'(NumTags); first++) begin
      for (int second = first + 1; second < int'(NumTags); second++) begin
        if (owned[first] && owned[second] && (key[first] == key[second])) owner_clash = 1'b1;
      end
    end
  end

  assert property (@(posedge clk) !rst_n || !grant_valid || (grant_in_range && due[grant_index]));
  assert property (@(posedge clk) !rst_n || !owner_clash);

  // Bounded wait
  for (genvar tag = 0; tag < NumTags; tag++) begin : g_wait
    assert property (@(posedge clk) !rst_n || 32'(wait_count[tag]) <= WaitBound);
  end

`ifndef FORMAL
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> grant_in_range && due[grant_index])
  else $error("digest grant of tag %0d, which is not at the head of its key", grant_tag);
  assert property (@(posedge clk) disable iff (!rst_n) !owner_clash)
  else $error("two owners of one digest key");
  for (genvar tag = 0; tag < NumTags; tag++) begin : g_wait_sva
    assert property (@(posedge clk) disable iff (!rst_n) due[tag] |-> 32'(wait_count[tag]) <= WaitBound)
    else $error("digest tag %0d waited past %0d cycles for its grant", tag, WaitBound);
  end
`endif

endmodule
