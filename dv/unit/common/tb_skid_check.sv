// Skid buffer against a queue model, with a throughput check
module tb_skid_check #(
    parameter int unsigned Transfers = 3000
) (
    input  logic clk,
    input  logic rst_n,
    input  logic enable,
    input  int   seed,
    input  int   push_percent,
    input  int   pop_percent,
    output logic done
);

  typedef logic [31:0] payload_t;

  logic     in_valid;
  logic     in_ready;
  payload_t in_data;
  logic     out_valid;
  logic     out_ready;
  payload_t out_data;
  payload_t model     [$];
  int       popped;
  logic     in_fired;
  int       cycles;

  cbg_skid #(
      .payload_t(payload_t)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
  );

  initial begin
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    done = 1'b0;
    popped = 0;
    cycles = 0;
    wait (enable);
    void'($urandom(seed));
    while (popped < int'(Transfers)) begin
      @(negedge clk);
      if (!in_valid || in_fired) begin
        in_valid = int'($urandom_range(99)) < push_percent;
        in_data  = $urandom;
      end
      out_ready = int'($urandom_range(99)) < pop_percent;
    end
    @(negedge clk);
    in_valid  = 1'b0;
    out_ready = 1'b0;
    // With both sides always willing, one word must pass every cycle.
    if (push_percent == 100 && pop_percent == 100 && cycles > int'(Transfers) + 4)
      $error("skid took %0d cycles for %0d words", cycles, Transfers);
    done = 1'b1;
  end

  always @(posedge clk) begin
    in_fired = in_valid && in_ready;
    if (rst_n && enable && !done) begin
      cycles++;
      if (model.size() > 2) $error("skid holds %0d words", model.size());
      if (out_valid != (model.size() != 0))
        $error("skid valid %0b with %0d words", out_valid, model.size());
      if (out_valid && out_ready) begin
        if (out_data !== model[0]) $error("skid data %h, expected %h", out_data, model[0]);
        void'(model.pop_front());
        popped++;
      end
      if (in_valid && in_ready) model.push_back(in_data);
    end
  end

endmodule
