// Round-robin arbiter against a pointer model, with a bound on waiting
module tb_arb_check #(
    parameter int unsigned Requesters = 5,
    parameter int unsigned Grants = 4000
) (
    input  logic clk,
    input  logic rst_n,
    input  logic enable,
    input  int   seed,
    input  int   request_percent,
    input  int   accept_percent,
    input  int   hold_percent,
    output logic done
);

  localparam int unsigned IndexWidth = (Requesters > 1) ? $clog2(Requesters) : 1;

  logic [Requesters-1:0] req;
  logic                  hold;
  logic                  accept;
  logic                  gnt_valid;
  logic [Requesters-1:0] gnt;
  logic [IndexWidth-1:0] gnt_index;

  int                    start;
  int                    granted;
  int                    last_winner;
  bit                    last_open;
  int                    waited      [Requesters];
  logic [Requesters-1:0] taken;

  cbg_rr_arb #(
      .Requesters(Requesters)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (req),
      .hold     (hold),
      .accept   (accept),
      .gnt_valid(gnt_valid),
      .gnt      (gnt),
      .gnt_index(gnt_index)
  );

  // Requests stay up until granted, as on a valid/ready channel
  initial begin
    req = '0;
    hold = 1'b0;
    accept = 1'b0;
    done = 1'b0;
    granted = 0;
    wait (enable);
    void'($urandom(seed));
    while (granted < int'(Grants)) begin
      @(negedge clk);
      req = req & ~taken;
      for (int index = 0; index < int'(Requesters); index++) begin
        if (!req[index]) req[index] = int'($urandom_range(99)) < request_percent;
      end
      accept = int'($urandom_range(99)) < accept_percent;
      hold   = int'($urandom_range(99)) < hold_percent;
    end
    @(negedge clk);
    req = '0;
    accept = 1'b0;
    hold = 1'b0;
    done = 1'b1;
  end

  // Expected winner
  function automatic int expected_winner(input logic [Requesters-1:0] requests);
    for (int offset = 0; offset < int'(Requesters); offset++) begin
      int index = (start + offset) % int'(Requesters);
      if (requests[index]) return index;
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    taken = '0;
    if (!rst_n) begin
      start = 0;
      last_open = 1'b0;
      foreach (waited[index]) waited[index] = 0;
    end else if (enable && !done) begin
      automatic int winner = expected_winner(req);
      if (gnt_valid != (winner >= 0))
        $error("arbiter valid %0b, expected winner %0d", gnt_valid, winner);
      if (winner >= 0 && int'(gnt_index) != winner)
        $error("arbiter granted %0d, expected %0d", gnt_index, winner);
      if (winner >= 0 && gnt != (Requesters'(1) << winner))
        $error("arbiter one-hot grant %h wrong", gnt);
      if (last_open && req[last_winner] && int'(gnt_index) != last_winner)
        $error("arbiter grant moved before accept");
      if (winner >= 0) begin
        if (accept) begin
          taken[winner] = 1'b1;
          granted++;
          start = hold ? winner : (winner + 1) % int'(Requesters);
          // Without hold no requester may be passed over more than once by each other requester
          for (int index = 0; index < int'(Requesters); index++) begin
            if (index == winner) waited[index] = 0;
            else if (req[index]) waited[index]++;
            if (hold_percent == 0 && waited[index] >= int'(Requesters))
              $error("requester %0d waited %0d grants", index, waited[index]);
          end
        end else begin
          start = winner;
        end
        last_open   = !accept;
        last_winner = winner;
      end else begin
        last_open = 1'b0;
      end
    end
  end

endmodule
