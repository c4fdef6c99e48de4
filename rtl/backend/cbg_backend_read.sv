// Read side of the back end, with read beats, verify compares and zero fills
// sharing one buffer write port
module cbg_backend_read #(
    parameter int unsigned Contexts = 256,
    parameter type fdata_t = cbg_pkg::fdata_t,
    parameter type cb_rd_req_t = cbg_pkg::cb_rd_req_t,
    parameter type cb_rd_rsp_t = cbg_pkg::cb_rd_rsp_t,
    parameter type cb_wr_req_t = cbg_pkg::cb_wr_req_t,
    localparam int unsigned ContextW = $clog2(Contexts)
) (
    input logic clk,
    input logic rst_n,

    input  logic   flash_rd_valid,
    output logic   flash_rd_ready,
    input  fdata_t flash_rd,

    // Context of the beat at the head
    output logic                  [ContextW-1:0] beat_context,
    input  logic                                 beat_known,
    input  logic                                 beat_verify,
    input  cbg_pkg::buf_id_t                     beat_buf,
    input  cbg_pkg::sector_mask_t                beat_sectors,

    // Per-context state seen by completions
    input  logic [ContextW-1:0] query_context,
    output logic                query_busy,
    output logic                query_mismatch,
    input  logic                clear_valid,
    input  logic [ContextW-1:0] clear_context,

    // Zero fills
    input  logic                                 zero_valid,
    output logic                                 zero_ready,
    input  logic                  [ContextW-1:0] zero_context,
    input  cbg_pkg::buf_id_t                     zero_buf,
    input  cbg_pkg::sector_mask_t                zero_sectors,
    output logic                                 zero_done_valid,
    input  logic                                 zero_done_ready,
    output logic                  [ContextW-1:0] zero_done_context,

    output logic       cb_cmp_valid,
    input  logic       cb_cmp_ready,
    output cb_rd_req_t cb_cmp,
    input  logic       cb_cmp_rsp_valid,
    input  cb_rd_rsp_t cb_cmp_rsp,

    output logic       cb_in_valid,
    input  logic       cb_in_ready,
    output cb_wr_req_t cb_in,

    output logic busy
);

  localparam int unsigned Latency = cbg_pkg::CbReadLatency;
  localparam int unsigned PendingW = 3;

  logic                                 head_valid;
  logic                                 head_ready;
  fdata_t                               head;
  cbg_pkg::line_idx_t                   line;
  logic                  [ContextW-1:0] line_context;
  logic                                 wanted;
  logic                                 head_write;
  logic                                 head_compare;
  logic                                 head_done;
  logic                  [ Latency-1:0] compare_valid;
  logic                  [ContextW-1:0] compare_context      [ Latency];
  cbg_pkg::line_t                       compare_data         [ Latency];
  logic                  [PendingW-1:0] pending              [Contexts];
  logic                  [Contexts-1:0] mismatch;
  logic                                 arrive;
  logic                                 leave;
  logic                  [ContextW-1:0] leave_context;
  logic                                 compare_done;

  logic                                 zero_active;
  logic                  [ContextW-1:0] zero_current;
  cbg_pkg::buf_id_t                     zero_current_buf;
  cbg_pkg::sector_mask_t                zero_current_sectors;
  cbg_pkg::line_idx_t                   zero_line;
  logic                                 zero_finished;
  logic                                 zero_wanted;
  logic                                 zero_write;
  logic                                 zero_step;
  logic                                 zero_holding;

  // Read data is taken from the first clock edge after reset
  logic                                 rd_open;
  logic                                 input_ready;

  cbg_port_open u_rd_open (
      .clk  (clk),
      .rst_n(rst_n),
      .open (rd_open)
  );

  assign flash_rd_ready = rd_open && input_ready;

  // Input register keeps flash_rd_ready off the buffer port's ready
  cbg_skid #(
      .payload_t(fdata_t)
  ) u_input (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(flash_rd_valid && rd_open),
      .in_ready(input_ready),
      .in_data(flash_rd),
      .out_valid(head_valid),
      .out_ready(head_ready),
      .out_data(head)
  );

  assign beat_context = head.id[ContextW-1:0];

  // Beats of one command are contiguous, so one line counter serves all
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line         <= '0;
      line_context <= '0;
    end else if (head_valid && head_ready) begin
      line         <= head.last ? '0 : line + 1'b1;
      line_context <= beat_context;
    end
  end

  // A zero write left waiting on the port keeps it, so that the request does
  // not change under the buffer's back-pressure.
  assign wanted = beat_sectors[line[cbg_pkg::LineIdxW-1-:3]];
  assign head_write = head_valid && !beat_verify && wanted && !zero_holding;
  assign head_compare = head_valid && beat_verify;
  assign head_ready = beat_verify ? cb_cmp_ready : (!wanted || (cb_in_ready && !zero_holding));
  assign head_done = head_valid && head_ready;

  assign cb_cmp_valid = head_compare;
  assign cb_cmp.buf_id = beat_buf;
  assign cb_cmp.line = line;

  // Compare pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compare_valid <= '0;
    end else begin
      compare_valid <= {compare_valid[Latency-2:0], head_compare && cb_cmp_ready};
    end
  end

  always_ff @(posedge clk) begin
    compare_context[0] <= beat_context;
    compare_data[0] <= head.data;
    for (int stage = 1; stage < Latency; stage++) begin
      compare_context[stage] <= compare_context[stage-1];
      compare_data[stage] <= compare_data[stage-1];
    end
  end

  assign compare_done = compare_valid[Latency-1];

  // Beats per context still on their way through
  assign arrive = flash_rd_valid && flash_rd_ready;
  assign leave = head_done && !beat_verify;
  assign leave_context = beat_context;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < Contexts; index++) pending[index] <= '0;
      mismatch <= '0;
    end else begin
      for (int index = 0; index < Contexts; index++) begin
        pending[index] <= pending[index] +
            PendingW'(arrive && flash_rd.id[ContextW-1:0] == ContextW'(index)) -
            PendingW'(leave && leave_context == ContextW'(index)) -
            PendingW'(compare_done && compare_context[Latency-1] == ContextW'(index));
      end
      if (clear_valid) mismatch[clear_context] <= 1'b0;
      if (compare_done && cb_cmp_rsp.data != compare_data[Latency-1]) begin
        mismatch[compare_context[Latency-1]] <= 1'b1;
      end
    end
  end

  assign query_busy = pending[query_context] != '0;
  assign query_mismatch = mismatch[query_context];

  // Zero fill, in the cycles the read beats leave the write port free
  assign zero_ready = !zero_active;
  assign zero_wanted = zero_current_sectors[zero_line[cbg_pkg::LineIdxW-1-:3]];
  assign zero_write = zero_active && !zero_finished && zero_wanted &&
      (zero_holding || !(head_valid && !beat_verify && wanted));
  assign zero_step = zero_active && !zero_finished && (!zero_wanted || (zero_write && cb_in_ready));
  assign zero_done_valid = zero_active && zero_finished;
  assign zero_done_context = zero_current;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zero_active          <= 1'b0;
      zero_finished        <= 1'b0;
      zero_current         <= '0;
      zero_current_buf     <= '0;
      zero_current_sectors <= '0;
      zero_line            <= '0;
      zero_holding         <= 1'b0;
    end else begin
      zero_holding <= zero_write && !cb_in_ready;
      if (zero_valid && zero_ready) begin
        zero_active          <= 1'b1;
        zero_finished        <= 1'b0;
        zero_current         <= zero_context;
        zero_current_buf     <= zero_buf;
        zero_current_sectors <= zero_sectors;
        zero_line            <= '0;
      end
      if (zero_step) begin
        zero_line <= zero_line + 1'b1;
        if (zero_line == cbg_pkg::line_idx_t'(cbg_pkg::LinesPerChunk - 1)) zero_finished <= 1'b1;
      end
      if (zero_done_valid && zero_done_ready) zero_active <= 1'b0;
    end
  end

  // Buffer write port
  always_comb begin
    cb_in_valid = head_write || zero_write;
    cb_in = '0;
    if (head_write) begin
      cb_in.buf_id = beat_buf;
      cb_in.line   = line;
      cb_in.data   = head.data;
    end else begin
      cb_in.buf_id = zero_current_buf;
      cb_in.line   = zero_line;
    end
  end

  assign busy = head_valid || zero_active || compare_valid != '0;

`ifndef SYNTHESIS
  // Read beats
  assert property (@(posedge clk) disable iff (!rst_n) head_valid |-> beat_known)
  else $error("flash read beat with an unknown tag");
  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid && line != '0 |-> beat_context == line_context)
  else $error("flash read beats of two tags interleaved");
  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid && head.last |-> line == cbg_pkg::line_idx_t'(cbg_pkg::LinesPerChunk - 1))
  else $error("flash read burst is not 64 beats");
  assert property (@(posedge clk) disable iff (!rst_n) cb_cmp_rsp_valid == compare_done)
  else $error("verify read response out of step with its request");
  assert property (@(posedge clk) disable iff (!rst_n) cb_in_valid && !cb_in_ready |=> cb_in_valid && $stable(
      cb_in
  ))
  else $error("buffer write changed before it was accepted");
  assert property (@(posedge clk) disable iff (!rst_n) cb_cmp_valid && !cb_cmp_ready |=> cb_cmp_valid && $stable(
      cb_cmp
  ))
  else $error("verify read changed before it was accepted");
`endif

endmodule
