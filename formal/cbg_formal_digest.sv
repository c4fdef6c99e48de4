// Digest table with free inputs for the prover
module cbg_formal_digest
  import cbg_pkg::*;
#(
    parameter int unsigned NumTags = 4,
    parameter int unsigned KeyW = 2
) (
    input logic            clk,
    input logic            rst_n,
    input logic            op_valid,
    input logic            op_release,
    input tag_t            op_tag,
    input logic [KeyW-1:0] op_key,
    input logic            grant_ready
);

  logic grant_valid;
  tag_t grant_tag;
  logic grant_waited;

  cbg_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  cbg_inflight_digest #(
      .NumTags(NumTags),
      .KeyW   (KeyW)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .op_valid    (op_valid),
      .op_release  (op_release),
      .op_tag      (op_tag),
      .op_key      (op_key),
      .grant_valid (grant_valid),
      .grant_ready (grant_ready),
      .grant_tag   (grant_tag),
      .grant_waited(grant_waited)
  );

  cbg_digest_check #(
      .NumTags(NumTags),
      .KeyW   (KeyW)
  ) u_check (
      .clk        (clk),
      .rst_n      (rst_n),
      .op_valid   (op_valid),
      .op_release (op_release),
      .op_tag     (op_tag),
      .op_key     (op_key),
      .grant_valid(grant_valid),
      .grant_ready(grant_ready),
      .grant_tag  (grant_tag)
  );

endmodule
