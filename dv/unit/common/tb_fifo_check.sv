// Random push and pop against a queue model, with a reset in mid-traffic
module tb_fifo_check #(
    parameter int unsigned Width = 16,
    parameter int unsigned Depth = 5,
    parameter int unsigned Transfers = 3000
) (
    input  logic clk,
    input  logic rst_n,
    input  logic enable,
    input  int   seed,
    input  int   push_percent,
    input  int   pop_percent,
    input  bit   mid_reset,
    input  bit   prefill,
    output logic done
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);
  // Flop FIFOs show an entry in the next cycle, RAM FIFOs a few cycles later
  localparam bit Immediate = (Depth <= 8) || ((Depth * Width) <= 4096);
  localparam int unsigned MaxHidden = 6;

  typedef logic [Width-1:0] payload_t;

  logic                      dut_rst_n;
  logic                      local_reset;
  logic                      in_valid;
  logic                      in_ready;
  payload_t                  in_data;
  logic                      out_valid;
  logic                      out_ready;
  payload_t                  out_data;
  logic     [CountWidth-1:0] count;

  payload_t                  model       [$];
  int                        popped;
  logic                      in_fired;
  int                        full_seen;
  int                        cycles;
  int                        hidden;

  assign dut_rst_n = rst_n && !local_reset;

  cbg_fifo #(
      .payload_t(payload_t),
      .Depth    (Depth)
  ) u_dut (
      .clk      (clk),
      .rst_n    (dut_rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  // Stimulus
  initial begin
    int reset_at;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    local_reset = 1'b0;
    done = 1'b0;
    popped = 0;
    full_seen = 0;
    cycles = 0;
    wait (enable);
    void'($urandom(seed));
    reset_at = mid_reset ? int'($urandom_range(Transfers / 4, Transfers / 2)) : -1;
    while (popped < int'(Transfers)) begin
      @(negedge clk);
      if (popped == reset_at && !local_reset) begin
        local_reset = 1'b1;
        in_valid = 1'b0;
        out_ready = 1'b0;
        reset_at = -1;
        @(negedge clk);
        local_reset = 1'b0;
        // Test an access in the first cycle after reset
        in_valid = 1'b1;
        in_data = payload_t'({$urandom, $urandom, $urandom});
        out_ready = 1'b1;
        continue;
      end
      if (!in_valid || in_fired) begin
        in_valid = int'($urandom_range(99)) < push_percent;
        in_data  = payload_t'({$urandom, $urandom, $urandom});
      end
      // With prefill nothing is popped until the FIFO has been full once
      out_ready = int'($urandom_range(99)) < pop_percent && (!prefill || full_seen != 0);
    end
    @(negedge clk);
    in_valid  = 1'b0;
    out_ready = 1'b0;
    if (full_seen == 0 && push_percent > pop_percent) $error("fifo never filled");
    // With both sides always willing, one entry must pass every cycle after the first few.
    if (push_percent == 100 && pop_percent == 100 && cycles > int'(Transfers + Depth) + 8)
      $error("fifo took %0d cycles for %0d entries", cycles, Transfers);
    done = 1'b1;
  end

  // Model and checks
  always @(posedge clk) begin
    in_fired = in_valid && in_ready;
    if (!dut_rst_n) begin
      model.delete();
      hidden = 0;
    end else if (enable && !done) begin
      cycles++;
      if (32'(count) != model.size()) $error("fifo count %0d, model %0d", count, model.size());
      if (out_valid && model.size() == 0) $error("fifo valid while empty");
      if (Immediate && !out_valid && model.size() != 0)
        $error("fifo not valid with %0d entries", model.size());
      hidden = (!out_valid && model.size() != 0) ? hidden + 1 : 0;
      if (hidden > int'(MaxHidden)) $error("fifo entry hidden for %0d cycles", hidden);
      if (model.size() == int'(Depth)) full_seen++;
      if (in_ready != (model.size() < int'(Depth)))
        $error("fifo ready %0b with %0d entries", in_ready, model.size());
      if (out_valid && out_ready) begin
        if (out_data !== model[0]) $error("fifo data %h, expected %h", out_data, model[0]);
        void'(model.pop_front());
        popped++;
      end
      if (in_valid && in_ready) model.push_back(in_data);
    end
  end

endmodule
