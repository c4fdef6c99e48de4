// Byte and command token buckets of every namespace. A free-running 8-bit
// tick walks the namespaces during its first NumNs cycles, so each bucket gets
// its rate added exactly once every 256 cycles, capped at its burst. A
// dispatch takes its bytes and one command out a cycle after it arrives, and a
// bucket may go below zero, which is how a command larger than the burst gets
// through. A rate of zero leaves the bucket unlimited.
module cbg_qos_buckets
  import cbg_pkg::*;
#(
    parameter cbg_cfg_t Cfg = CbgCfgFull,
    parameter type dispatch_t = cbg_pkg::dispatch_t,
    localparam int unsigned NsIndexW = (Cfg.NumNs > 1) ? $clog2(Cfg.NumNs) : 1
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      dispatch_valid,
    input  dispatch_t                 dispatch,
    input  logic      [         31:0] byte_rate     [Cfg.NumNs],
    input  logic      [         31:0] byte_burst    [Cfg.NumNs],
    input  logic      [         31:0] cmd_rate      [Cfg.NumNs],
    input  logic      [         31:0] cmd_burst     [Cfg.NumNs],
    input  logic      [Cfg.NumNs-1:0] reload,
    output logic      [         31:0] byte_level    [Cfg.NumNs],
    output logic      [         31:0] cmd_level     [Cfg.NumNs],
    output logic      [Cfg.NumNs-1:0] ns_eligible
);

  // Two bits of headroom above the 32-bit burst, and a floor far below any
  // dispatch, keep the arithmetic free of wrap.
  localparam int unsigned LevelW = 36;
  typedef logic signed [LevelW-1:0] level_t;
  localparam level_t Floor = -(level_t'(1) <<< (LevelW - 2));

  logic   [         7:0] tick;
  logic   [NsIndexW-1:0] refill_ns;
  logic                  refill_active;
  logic                  collide;

  level_t                byte_tokens      [Cfg.NumNs];
  level_t                cmd_tokens       [Cfg.NumNs];

  // Refill stage registers
  logic                  refill_q;
  logic   [NsIndexW-1:0] refill_ns_q;
  logic                  collide_q;
  level_t                byte_addend_q;
  level_t                byte_cap_q;
  level_t                byte_threshold_q;
  logic                  byte_limited_q;
  level_t                cmd_addend_q;
  level_t                cmd_cap_q;
  level_t                cmd_threshold_q;
  logic                  cmd_limited_q;

  // Dispatch stage registers
  logic                  take_q;
  logic   [NsIndexW-1:0] take_ns_q;
  level_t                take_bytes_q;

  level_t                byte_refilled;
  level_t                cmd_refilled;
  level_t                byte_taken;
  level_t                cmd_taken;

  function automatic level_t widen(input logic [31:0] value);
    return level_t'({4'b0, value});
  endfunction

  function automatic level_t floored(input level_t value);
    return (value < Floor) ? Floor : value;
  endfunction

  // Refill walk
  assign refill_active = 32'(tick) < Cfg.NumNs;
  assign refill_ns = NsIndexW'(tick);
  assign collide = refill_active && dispatch_valid && (dispatch.ns == ns_t'(refill_ns));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tick <= '0;
    else tick <= tick + 8'd1;
  end

  // Refill operands
  // We fold a colliding dispatch into the refill as min(t + r - b, c - b),
  // which keeps one add and one compare in the update cycle, because
  // t + r > c holds exactly when t > c - r.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refill_q <= 1'b0;
      refill_ns_q <= '0;
      collide_q <= 1'b0;
      byte_addend_q <= '0;
      byte_cap_q <= '0;
      byte_threshold_q <= '0;
      byte_limited_q <= 1'b0;
      cmd_addend_q <= '0;
      cmd_cap_q <= '0;
      cmd_threshold_q <= '0;
      cmd_limited_q <= 1'b0;
    end else begin
      refill_q <= refill_active;
      refill_ns_q <= refill_ns;
      collide_q <= collide;
      byte_limited_q <= byte_rate[refill_ns] != '0;
      cmd_limited_q <= cmd_rate[refill_ns] != '0;
      byte_threshold_q <= widen(byte_burst[refill_ns]) - widen(byte_rate[refill_ns]);
      cmd_threshold_q <= widen(cmd_burst[refill_ns]) - widen(cmd_rate[refill_ns]);
      if (collide) begin
        byte_addend_q <= widen(byte_rate[refill_ns]) - widen(dispatch.bytes);
        byte_cap_q <= widen(byte_burst[refill_ns]) - widen(dispatch.bytes);
        cmd_addend_q <= widen(cmd_rate[refill_ns]) - level_t'(1);
        cmd_cap_q <= widen(cmd_burst[refill_ns]) - level_t'(1);
      end else begin
        byte_addend_q <= widen(byte_rate[refill_ns]);
        byte_cap_q <= widen(byte_burst[refill_ns]);
        cmd_addend_q <= widen(cmd_rate[refill_ns]);
        cmd_cap_q <= widen(cmd_burst[refill_ns]);
      end
    end
  end

  // Dispatch operands
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_q <= 1'b0;
      take_ns_q <= '0;
      take_bytes_q <= '0;
    end else begin
      take_q <= dispatch_valid && !collide;
      take_ns_q <= NsIndexW'(dispatch.ns);
      take_bytes_q <= widen(dispatch.bytes);
    end
  end

  // Update arithmetic
  always_comb begin
    level_t byte_current;
    level_t cmd_current;

    byte_current = byte_tokens[refill_ns_q];
    cmd_current = cmd_tokens[refill_ns_q];
    byte_refilled = (byte_current > byte_threshold_q) ? byte_cap_q :
        floored(byte_current + byte_addend_q);
    cmd_refilled = (cmd_current > cmd_threshold_q) ? cmd_cap_q :
        floored(cmd_current + cmd_addend_q);
    byte_taken = floored(byte_tokens[take_ns_q] - take_bytes_q);
    cmd_taken = floored(cmd_tokens[take_ns_q] - level_t'(1));
  end

  // Buckets
  for (genvar ns = 0; ns < Cfg.NumNs; ns++) begin : g_bucket
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        byte_tokens[ns] <= '0;
        cmd_tokens[ns]  <= '0;
      end else if (reload[ns]) begin
        byte_tokens[ns] <= widen(byte_burst[ns]);
        cmd_tokens[ns]  <= widen(cmd_burst[ns]);
      end else if (refill_q && 32'(refill_ns_q) == ns) begin
        if (byte_limited_q) byte_tokens[ns] <= byte_refilled;
        if (cmd_limited_q) cmd_tokens[ns] <= cmd_refilled;
      end else if (take_q && 32'(take_ns_q) == ns) begin
        if (byte_rate[ns] != '0) byte_tokens[ns] <= byte_taken;
        if (cmd_rate[ns] != '0) cmd_tokens[ns] <= cmd_taken;
      end
    end

    assign byte_level[ns] = byte_tokens[ns][31:0];
    assign cmd_level[ns]  = cmd_tokens[ns][31:0];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) ns_eligible[ns] <= 1'b0;
      else
        ns_eligible[ns] <= (byte_rate[ns] == '0 || byte_tokens[ns] > 0) &&
            (cmd_rate[ns] == '0 || cmd_tokens[ns] > 0);
    end
  end

`ifndef SYNTHESIS
  // Bucket bounds
  for (genvar ns = 0; ns < Cfg.NumNs; ns++) begin : g_check
    level_t byte_now;
    level_t byte_cap;
    level_t byte_now_last;
    level_t byte_cap_last;
    level_t byte_cap_before;

    assign byte_now = byte_tokens[ns];
    assign byte_cap = widen(byte_burst[ns]);

    // We keep the last two cycles ourselves, because Verilator gave $past of
    // a signal inside the generate loop the first namespace's value.
    always_ff @(posedge clk) begin
      byte_now_last   <= byte_now;
      byte_cap_last   <= byte_cap;
      byte_cap_before <= byte_cap_last;
    end

    // A refill computed before a burst write can land once, and the reload
    // that the write starts replaces it a cycle later.
    assert property (@(posedge clk) disable iff (!rst_n)
        byte_now > byte_cap && byte_cap_last == byte_cap && byte_cap_before == byte_cap |->
        byte_now <= byte_now_last || byte_rate[ns] == '0)
    else $error("byte bucket grew past its burst");
    assert property (@(posedge clk) disable iff (!rst_n) byte_now >= Floor)
    else $error("byte bucket under its floor");
  end

  // A colliding dispatch is folded into the refill, never applied twice
  assert property (@(posedge clk) disable iff (!rst_n) collide_q |-> refill_q && !take_q)
  else $error("colliding dispatch taken twice");
`endif

endmodule
