// Write data streamer of the back end, from buffer lines to flash_wr
module cbg_backend_write #(
    parameter int unsigned Contexts = 256,
    parameter type fdata_t = cbg_pkg::fdata_t,
    parameter type cb_rd_req_t = cbg_pkg::cb_rd_req_t,
    parameter type cb_rd_rsp_t = cbg_pkg::cb_rd_rsp_t,
    localparam int unsigned ContextW = $clog2(Contexts)
) (
    input logic clk,
    input logic rst_n,

    // Write commands in the order flash took them
    input logic                            push_valid,
    input logic             [ContextW-1:0] push_context,
    input cbg_pkg::buf_id_t                push_buf,

    output logic       cb_out_valid,
    input  logic       cb_out_ready,
    output cb_rd_req_t cb_out,
    input  logic       cb_out_rsp_valid,
    input  cb_rd_rsp_t cb_out_rsp,

    output logic   flash_wr_valid,
    input  logic   flash_wr_ready,
    output fdata_t flash_wr,

    output logic busy
);

  localparam int unsigned Latency = cbg_pkg::CbReadLatency;
  localparam int unsigned BeatDepth = 8;
  localparam int unsigned BeatCountW = $clog2(BeatDepth + 1);
  localparam int unsigned QueueCountW = $clog2(Contexts + 1);

  typedef struct packed {
    logic [ContextW-1:0] context_index;
    cbg_pkg::buf_id_t    buf_id;
  } stream_t;

  typedef struct packed {
    logic                valid;
    logic                last;
    logic [ContextW-1:0] context_index;
  } beat_tag_t;

  stream_t                              stream_head;
  logic                                 stream_valid;
  logic                                 stream_pop;
  logic                                 stream_ready;
  logic               [QueueCountW-1:0] stream_count;
  cbg_pkg::line_idx_t                   line;
  beat_tag_t                            in_flight       [Latency];
  logic               [            1:0] reads_in_flight;
  logic               [ BeatCountW-1:0] beat_count;
  logic                                 beat_ready;
  logic                                 room;
  logic                                 read_fire;
  fdata_t                               beat;

  // Commands waiting for their data
  cbg_fifo #(
      .payload_t(stream_t),
      .Depth(Contexts)
  ) u_stream (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(push_valid),
      .in_ready(stream_ready),
      .in_data({push_context, push_buf}),
      .out_valid(stream_valid),
      .out_ready(stream_pop),
      .out_data(stream_head),
      .count(stream_count)
  );

  // Line reads, throttled so that every response finds room
  always_comb begin
    reads_in_flight = '0;
    for (int stage = 0; stage < Latency; stage++) begin
      reads_in_flight = reads_in_flight + 2'(in_flight[stage].valid);
    end
  end

  assign room = 32'(beat_count) + 32'(reads_in_flight) < BeatDepth;
  assign cb_out_valid = stream_valid && room;
  assign cb_out.buf_id = stream_head.buf_id;
  assign cb_out.line = line;
  assign read_fire = cb_out_valid && cb_out_ready;
  assign stream_pop = read_fire && line == cbg_pkg::line_idx_t'(cbg_pkg::LinesPerChunk - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line <= '0;
      for (int stage = 0; stage < Latency; stage++) in_flight[stage] <= '0;
    end else begin
      if (read_fire) line <= line + 1'b1;
      in_flight[0].valid <= read_fire;
      in_flight[0].last <= stream_pop;
      in_flight[0].context_index <= stream_head.context_index;
      for (int stage = 1; stage < Latency; stage++) in_flight[stage] <= in_flight[stage-1];
    end
  end

  // Beats toward flash
  always_comb begin
    beat                  = '0;
    beat.data             = cb_out_rsp.data;
    beat.last             = in_flight[Latency-1].last;
    beat.id[ContextW-1:0] = in_flight[Latency-1].context_index;
  end

  cbg_fifo #(
      .payload_t(fdata_t),
      .Depth(BeatDepth)
  ) u_beats (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(cb_out_rsp_valid),
      .in_ready(beat_ready),
      .in_data(beat),
      .out_valid(flash_wr_valid),
      .out_ready(flash_wr_ready),
      .out_data(flash_wr),
      .count(beat_count)
  );

  // Queue depth not needed
  logic unused_count;
  assign unused_count = ^stream_count;

  assign busy = stream_valid || reads_in_flight != '0 || beat_count != '0;

`ifndef SYNTHESIS
  // Read responses arrive exactly on time and always find room
  assert property (@(posedge clk) disable iff (!rst_n) cb_out_rsp_valid == in_flight[Latency-1].valid)
  else $error("buffer read response out of step with its request");
  assert property (@(posedge clk) disable iff (!rst_n) cb_out_rsp_valid |-> beat_ready)
  else $error("write beat queue overrun");
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> stream_ready)
  else $error("write stream queue overrun");
  assert property (@(posedge clk) disable iff (!rst_n) cb_out_valid && !cb_out_ready |=> cb_out_valid && $stable(
      cb_out
  ))
  else $error("buffer read request changed before it was accepted");
`endif

endmodule
