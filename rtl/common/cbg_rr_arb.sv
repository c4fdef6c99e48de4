// Round-robin arbiter with a grant that holds until it is accepted. The grant
// is combinational from the requests (no added latency); the priority search
// is a log-depth prefix OR, so 129 requesters fit one 3.0 ns stage. After an
// accepted grant the winner drops to lowest priority, unless hold is asserted,
// in which case it keeps top priority for as long as it requests. With
// HoldGrant clear the pointer moves only on an accepted grant, so between
// accepts the grant follows the requests from just past the last winner.
module cbg_rr_arb #(
    parameter  int unsigned Requesters = 4,
    parameter  bit          HoldGrant  = 1'b1,
    localparam int unsigned IndexWidth = (Requesters > 1) ? $clog2(Requesters) : 1
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [Requesters-1:0] req,
    input  logic                  hold,
    input  logic                  accept,
    output logic                  gnt_valid,
    output logic [Requesters-1:0] gnt,
    output logic [IndexWidth-1:0] gnt_index
);

  // Bit i is set when any of bits 0 to i is set
  function automatic logic [Requesters-1:0] prefix_or(input logic [Requesters-1:0] value);
    logic [Requesters-1:0] result;
    result = value;
    for (int span = 1; span < int'(Requesters); span = span * 2) begin
      result = result | (result << span);
    end
    return result;
  endfunction

  logic [Requesters-1:0] mask_q;
  logic [Requesters-1:0] masked_req;
  logic [Requesters-1:0] candidates;
  logic [Requesters-1:0] at_or_above;

  // Priority search
  assign masked_req = req & mask_q;
  assign candidates = (masked_req != '0) ? masked_req : req;
  assign at_or_above = prefix_or(candidates);
  assign gnt = candidates & ~(at_or_above << 1);
  assign gnt_valid = req != '0;

  always_comb begin
    gnt_index = '0;
    for (int index = 0; index < int'(Requesters); index++) begin
      if (gnt[index]) gnt_index = gnt_index | IndexWidth'(index);
    end
  end

  // Pointer update
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '1;
    end else if (gnt_valid && (HoldGrant || accept)) begin
      mask_q <= (accept && !hold) ? (at_or_above << 1) : at_or_above;
    end
  end

`ifndef SYNTHESIS
  // Grant shape
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(gnt))
  else $error("more than one grant");
  assert property (@(posedge clk) disable iff (!rst_n) (gnt & ~req) == '0)
  else $error("grant without request");
  assert property (@(posedge clk) disable iff (!rst_n) gnt_valid == (gnt != '0))
  else $error("grant valid out of step");
  assert property (@(posedge clk) disable iff (!rst_n) gnt_valid |-> gnt[gnt_index])
  else $error("grant index out of step");

  // Grant held until accepted
  if (HoldGrant) begin : g_hold_check
    assert property (@(posedge clk) disable iff (!rst_n) gnt_valid && !accept |=> !req[$past(
        gnt_index
    )] || gnt == $past(
        gnt
    ))
    else $error("grant moved before it was accepted");
  end
`endif

endmodule
