// Bound on the read beats that one client of the host port has outstanding,
// set from the host's own read latency. We time one read at a time at the
// pins, from its address to its first beat, and keep a running estimate E of
// that latency. The bound is E plus a slack, so a host that answers in order
// holds about a slack's worth of beats ahead of any later read, while a slow
// host still gets enough reads to stream at full rate. A timed read must be
// the only one outstanding on its ID, so that its first beat is known, and
// its time counts only if the read channel was idle in the cycle before that
// beat, so that a read that queued behind others does not inflate E.
module cbg_host_read_bound #(
    parameter int unsigned IdWidth = 7,
    parameter int unsigned Limit = 1024,
    parameter int unsigned Floor = 64,
    parameter int unsigned Slack = 32,
    parameter int unsigned GainShift = 3,
    parameter int unsigned IdReadsWidth = 3,
    localparam int unsigned RoomWidth = $clog2(Limit + 1)
) (
    input logic clk,
    input logic rst_n,

    // Client side of the port registers
    input  logic                 read_taken,
    input  logic [          7:0] read_len,
    input  logic                 read_waiting,
    input  logic                 beat_back,
    output logic [RoomWidth-1:0] room,

    // Host pins: the client's own addresses and beats, and any read beat
    input logic               pin_ar_fire,
    input logic [IdWidth-1:0] pin_ar_id,
    input logic               pin_r_fire,
    input logic [IdWidth-1:0] pin_r_id,
    input logic               pin_r_last,
    input logic               pin_r_any
);

  localparam int unsigned Ids = 2 ** IdWidth;
  localparam int unsigned Cap = Limit - Slack;
  localparam int unsigned LatencyWidth = $clog2(Cap + 1);
  localparam int unsigned EstimateWidth = LatencyWidth + GainShift;

  typedef logic [RoomWidth-1:0] beats_t;
  typedef logic [LatencyWidth-1:0] latency_t;
  typedef logic [EstimateWidth-1:0] estimate_t;
  typedef logic [IdWidth-1:0] id_t;
  typedef logic [IdReadsWidth-1:0] id_reads_t;
  // One bit wider than the count, so that a bound below it shows as negative
  typedef logic [RoomWidth:0] room_wide_t;

  // Pin events, registered
  logic                 ar_event;
  id_t                  ar_event_id;
  logic                 r_event;
  id_t                  r_event_id;
  logic                 r_event_last;
  logic                 r_any_event;
  logic                 r_any_before;

  // Reads outstanding on each ID
  id_reads_t  [Ids-1:0] id_reads;

  // Timed read and estimate
  logic                 probe_busy;
  id_t                  probe_id;
  latency_t             probe_time;
  logic                 probe_start;
  logic                 probe_end;
  logic                 probe_clean;
  logic                 estimate_seeded;
  estimate_t            estimate_scaled;
  latency_t             estimate;

  // Bound and room
  beats_t               target;
  beats_t               bound;
  beats_t               bound_next;
  beats_t               beats;
  beats_t               beats_spent;
  beats_t               beats_next;
  room_wide_t           room_base;
  room_wide_t           room_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_event     <= 1'b0;
      ar_event_id  <= '0;
      r_event      <= 1'b0;
      r_event_id   <= '0;
      r_event_last <= 1'b0;
      r_any_event  <= 1'b0;
      r_any_before <= 1'b0;
    end else begin
      ar_event     <= pin_ar_fire;
      ar_event_id  <= pin_ar_id;
      r_event      <= pin_r_fire;
      r_event_id   <= pin_r_id;
      r_event_last <= pin_r_last;
      r_any_event  <= pin_r_any;
      r_any_before <= r_any_event;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_reads <= '0;
    end else begin
      for (int id = 0; id < int'(Ids); id++) begin
        id_reads[id] <= id_reads[id] + id_reads_t'(ar_event && ar_event_id == id_t'(id)) -
            id_reads_t'(r_event && r_event_last && r_event_id == id_t'(id));
      end
    end
  end

  // Timed read
  assign probe_start = ar_event && !probe_busy && id_reads[ar_event_id] == '0;
  assign probe_end   = probe_busy && r_event && r_event_id == probe_id;
  assign probe_clean = probe_end && !r_any_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_busy <= 1'b0;
      probe_id   <= '0;
      probe_time <= '0;
    end else begin
      if (probe_start) begin
        probe_busy <= 1'b1;
        probe_id   <= ar_event_id;
        probe_time <= latency_t'(1);
      end else begin
        if (probe_end) probe_busy <= 1'b0;
        if (probe_busy && 32'(probe_time) < Cap) probe_time <= probe_time + 1'b1;
      end
    end
  end

  // Estimate in units of 1/2^GainShift cycle. It starts at 0, which puts the
  // bound at its floor, so that reads leave idle cycles on the channel and an
  // early sample counts. That sample replaces the estimate outright, so that
  // a slow host is not held near the floor for the dozens of samples a
  // gradual approach would take.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      estimate_seeded <= 1'b0;
      estimate_scaled <= '0;
    end else if (probe_clean) begin
      estimate_seeded <= 1'b1;
      if (estimate_seeded) begin
        estimate_scaled <= estimate_scaled - (estimate_scaled >> GainShift) +
            estimate_t'(probe_time);
      end else begin
        estimate_scaled <= estimate_t'(probe_time) << GainShift;
      end
    end
  end

  assign estimate = latency_t'(estimate_scaled >> GainShift);

  // Bound. A lower bound waits while the client's read is offered and not
  // taken, because that read was offered against the room it saw.
  assign target = (32'(estimate) + Slack > Floor) ? beats_t'(32'(estimate) + Slack) :
      beats_t'(Floor);
  assign bound_next = (target >= bound || !read_waiting) ? target : bound;

  // Beats outstanding on the client side, and the room they leave. The room
  // is formed from the bound and the old count first, so that the read taken
  // this cycle passes through one adder only on its way to the register.
  assign beats_spent = read_taken ? beats_t'(read_len) + 1'b1 : '0;
  assign beats_next = beats + beats_spent - beats_t'(beat_back);
  assign room_base = room_wide_t'(bound_next) - room_wide_t'(beats) + room_wide_t'(beat_back);
  assign room_next = room_base - room_wide_t'(beats_spent);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound <= beats_t'(Floor);
      beats <= '0;
      room  <= beats_t'(Floor);
    end else begin
      bound <= bound_next;
      beats <= beats_next;
      room  <= room_next[RoomWidth] ? '0 : beats_t'(room_next);
    end
  end

`ifndef SYNTHESIS
  // Shadows rather than $past, which Verilator mishandles in modules that sit
  // inside a generate block
  beats_t room_seen;
  logic   read_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_seen <= '0;
      read_held <= 1'b0;
    end else begin
      room_seen <= room;
      read_held <= read_waiting && !read_taken;
    end
  end

  initial begin
    assert (Floor > 0 && Floor <= Limit && Slack < Limit && IdReadsWidth > 0)
    else $fatal(1, "read bound parameters out of range");
  end

  assert property (@(posedge clk) disable iff (!rst_n) 32'(bound) <= Limit && 32'(bound) >= Floor)
  else $error("read bound outside its range");
  assert property (@(posedge clk) disable iff (!rst_n) read_taken |-> 32'(read_len) < 32'(room))
  else $error("read taken past the room left");
  assert property (@(posedge clk) disable iff (!rst_n) beat_back |-> beats != '0)
  else $error("read beat back with none outstanding");
  assert property (@(posedge clk) disable iff (!rst_n) read_held |-> room >= room_seen)
  else $error("room shrank under an offered read");
  assert property (@(posedge clk) disable iff (!rst_n)
      r_event && r_event_last |-> id_reads[r_event_id] != '0)
  else $error("read beat at the pins on an ID with no read outstanding");
  assert property (@(posedge clk) disable iff (!rst_n) ar_event |-> id_reads[ar_event_id] != '1)
  else $error("more reads outstanding on one ID than the bound counts");
  assert property (@(posedge clk) disable iff (!rst_n) r_event |-> r_any_event)
  else $error("client read beat not seen on the read channel");
`endif

endmodule
