// SQ arbiter with free inputs for the prover
module cbg_formal_sq_arb
  import cbg_pkg::*;
#(
    parameter int unsigned NumQueues  = 5,
    parameter int unsigned BurstWidth = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic      [ NumQueues-1:0] req,
    input sq_prio_e                   prio         [NumQueues],
    input arb_mode_e                  mode,
    input logic      [           7:0] weight_high,
    input logic      [           7:0] weight_medium,
    input logic      [           7:0] weight_low,
    input logic                       enable,
    input logic                       charge_valid,
    input sq_prio_e                   charge_prio,
    input logic      [BurstWidth-1:0] charge_count
);

  logic grant_valid;
  qid_t grant_qid;

  cbg_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  cbg_sq_arb #(
      .NumQueues (NumQueues),
      .BurstWidth(BurstWidth)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .req          (req),
      .prio         (prio),
      .mode         (mode),
      .weight_high  (weight_high),
      .weight_medium(weight_medium),
      .weight_low   (weight_low),
      .enable       (enable),
      .charge_valid (charge_valid),
      .charge_prio  (charge_prio),
      .charge_count (charge_count),
      .grant_valid  (grant_valid),
      .grant_qid    (grant_qid)
  );

  cbg_arb_check #(
      .NumQueues(NumQueues)
  ) u_check (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (req),
      .prio       (prio),
      .mode       (mode),
      .enable     (enable),
      .grant_valid(grant_valid),
      .grant_qid  (grant_qid)
  );

endmodule
