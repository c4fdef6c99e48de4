// Host reads into chunk buffers. Each task gets one AXI ID, and both of its
// page pieces are read on that ID, so its beats arrive in stream order even
// though IDs interleave. A buffer line is assembled from the tail of the
// previous beat of the same ID, kept in a small RAM, and the head of the
// current beat, which realigns data whose host address is only dword aligned.
module cbg_prp_host_read
  import cbg_pkg::*;
#(
    parameter type desc_t = logic,
    parameter type done_t = logic,
    parameter type haxi_ar_t = cbg_pkg::haxi_ar_t,
    parameter type haxi_r_t = cbg_pkg::haxi_r_t,
    parameter type cb_wr_req_t = cbg_pkg::cb_wr_req_t,
    parameter int unsigned Ids = 64
) (
    input logic clk,
    input logic rst_n,
    input logic desc_valid,
    output logic desc_ready,
    input desc_t desc,
    output logic ar_valid,
    input logic ar_ready,
    output haxi_ar_t ar,
    input logic r_valid,
    output logic r_ready,
    input haxi_r_t r,
    output logic cb_wr_valid,
    input logic cb_wr_ready,
    output cb_wr_req_t cb_wr,
    output logic done_valid,
    input logic done_ready,
    output done_t done,
    output logic idle
);

  localparam int unsigned IdWidth = $clog2(Ids);
  localparam int unsigned BeatWidth = 7;
  localparam int unsigned FifoDepth = 8;
  localparam int unsigned FifoCountWidth = $clog2(FifoDepth + 1);

  typedef logic [IdWidth-1:0] rid_t;
  typedef logic [BeatWidth-1:0] beats_t;

  typedef struct packed {
    logic       admin;
    tag_t       tag;
    buf_id_t    buf_id;
    logic [5:0] shift;
    line_idx_t  first_line;
  } dest_t;

  typedef struct packed {
    dest_t  dest;
    beats_t beats;
    beats_t lines;
    beats_t received;
    logic   error;
  } ctx_t;

  typedef struct packed {
    logic      write;
    logic      last;
    logic      admin;
    tag_t      tag;
    logic      error;
    buf_id_t   buf_id;
    line_idx_t line;
    line_t     data;
  } line_entry_t;

  // The id travels beside each line so the finished task frees it
  typedef struct packed {
    rid_t        id;
    line_entry_t entry;
  } tagged_entry_t;

  typedef enum logic [1:0] {
    ArIdle,
    ArFirst,
    ArSecond
  } ar_state_e;

  ctx_t                               ctx              [Ids];
  logic          [           Ids-1:0] id_busy;
  logic                               id_found;
  rid_t                               id_free;
  ar_state_e                          ar_state;
  rid_t                               ar_id;
  host_addr_t                         ar_addr1;
  logic          [               7:0] ar_len1;
  logic                               ar_has_second;
  host_addr_t                         desc_second_addr;
  logic          [              12:0] desc_second_len;
  tagged_entry_t                      tagged_in;
  tagged_entry_t                      tagged_out;
  rid_t                               finish_id;

  // Beat stage
  logic                               take_beat;
  rid_t                               r_id;
  ctx_t                               r_ctx;
  logic                               r1_valid;
  logic                               r1_second;
  rid_t                               r1_id;
  line_t                              r1_data;
  logic                               r1_normal;
  logic                               r1_extra;
  logic                               r1_last;
  logic                               r1_error;
  dest_t                              r1_dest;
  beats_t                             r1_index;
  line_t                              residue_ram;
  line_t                              residue;
  logic                               wrote_valid;
  rid_t                               wrote_id;
  line_t                              wrote_data;

  logic                               fifo_in_valid;
  logic                               fifo_in_ready;
  line_entry_t                        fifo_in;
  logic                               fifo_out_valid;
  logic                               fifo_out_ready;
  line_entry_t                        fifo_out;
  logic          [FifoCountWidth-1:0] fifo_count;
  logic                               done_fifo_ready;
  done_t                              done_in;
  logic          [               1:0] done_count;
  logic                               finish;

  function automatic line_t realign(input line_t low, input line_t high, input logic [5:0] shift);
    logic [2*LineW-1:0] joined;
    joined = {high, low};
    return joined[{1'b0, shift, 3'd0}+:LineW];
  endfunction

  // ID pool
  always_comb begin
    id_found = 1'b0;
    id_free  = '0;
    for (int id = Ids - 1; id >= 0; id--) begin
      if (!id_busy[id]) begin
        id_found = 1'b1;
        id_free  = rid_t'(id);
      end
    end
  end

  assign desc_ready = ar_state == ArIdle && id_found;

  // Address channel
  always_comb begin
    ar = '0;
    ar.id = HostIdW'(ar_id);
    ar_valid = ar_state != ArIdle;
    ar.addr = ar_addr1;
    ar.len = ar_len1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_state      <= ArIdle;
      ar_id         <= '0;
      ar_addr1      <= '0;
      ar_len1       <= '0;
      ar_has_second <= 1'b0;
    end else begin
      case (ar_state)
        ArIdle: begin
          if (desc_valid && desc_ready) begin
            ar_id         <= id_free;
            ar_addr1      <= desc.addr0;
            ar_len1       <= 8'((14'(desc.addr0[5:0]) + 14'(desc.len0) + 14'd63) >> 6) - 8'd1;
            ar_has_second <= desc.len1 != 0;
            ar_state      <= ArFirst;
          end
        end
        ArFirst: begin
          if (ar_ready) begin
            ar_addr1 <= desc_second_addr;
            ar_len1  <= 8'((14'(desc_second_len) + 14'd63) >> 6) - 8'd1;
            ar_state <= ar_has_second ? ArSecond : ArIdle;
          end
        end
        ArSecond: begin
          if (ar_ready) ar_state <= ArIdle;
        end
        default: ar_state <= ArIdle;
      endcase
    end
  end

  // Second piece, offered after the first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_second_addr <= '0;
      desc_second_len  <= '0;
    end else if (desc_valid && desc_ready) begin
      desc_second_addr <= desc.addr1;
      desc_second_len  <= desc.len1;
    end
  end

  // Beat intake
  assign r_id = rid_t'(r.id);
  assign r_ctx = ctx[r_id];
  assign r_ready = 32'(fifo_count) <= FifoDepth - 3 && !(r1_valid && r1_normal && r1_extra && !r1_second);
  assign take_beat = r_valid && r_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int id = 0; id < int'(Ids); id++) ctx[id] <= '0;
      id_busy <= '0;
    end else begin
      if (desc_valid && desc_ready) begin
        ctx[id_free].dest.admin <= desc.admin;
        ctx[id_free].dest.tag <= desc.tag;
        ctx[id_free].dest.buf_id <= desc.buf_id;
        ctx[id_free].dest.shift <= desc.addr0[5:0];
        ctx[id_free].dest.first_line <= desc.first_line;
        ctx[id_free].beats <= beats_t'((14'(desc.addr0[5:0]) + 14'(desc.len0) + 14'(desc.len1) + 14'd63) >> 6);
        ctx[id_free].lines <= beats_t'((14'(desc.len0) + 14'(desc.len1) + 14'd63) >> 6);
        ctx[id_free].received <= '0;
        ctx[id_free].error <= 1'b0;
        id_busy[id_free] <= 1'b1;
      end
      if (take_beat) begin
        ctx[r_id].received <= r_ctx.received + 1'b1;
        if (r.resp != 2'b00) ctx[r_id].error <= 1'b1;
      end
      if (finish) id_busy[finish_id] <= 1'b0;
    end
  end

  // Which lines a beat completes: with a shift, beat j finishes line j-1, and
  // the last beat also carries the final line when the data ends within it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid  <= 1'b0;
      r1_second <= 1'b0;
      r1_id     <= '0;
      r1_data   <= '0;
      r1_normal <= 1'b0;
      r1_extra  <= 1'b0;
      r1_last   <= 1'b0;
      r1_error  <= 1'b0;
      r1_dest   <= '0;
      r1_index  <= '0;
    end else begin
      if (take_beat) begin
        logic last_beat;
        logic normal;
        last_beat = r_ctx.received + 1'b1 == r_ctx.beats;
        normal = r_ctx.dest.shift == '0 || r_ctx.received != '0;
        r1_valid  <= 1'b1;
        r1_second <= 1'b0;
        r1_id     <= r_id;
        r1_data   <= r.data;
        r1_normal <= normal;
        r1_extra  <= last_beat && r_ctx.dest.shift != '0 && r_ctx.beats == r_ctx.lines;
        r1_last   <= last_beat;
        r1_error  <= r_ctx.error || r.resp != 2'b00;
        r1_dest   <= r_ctx.dest;
        r1_index  <= r_ctx.received;
      end else if (r1_valid && r1_normal && r1_extra && !r1_second) begin
        r1_second <= 1'b1;
      end else begin
        r1_valid <= 1'b0;
      end
    end
  end

  cbg_ram_1r1w #(
      .Depth    (Ids),
      .Width    (LineW),
      .OutputReg(1'b0)
  ) u_residue (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (r1_valid && !r1_second),
      .wr_addr(r1_id),
      .wr_data(r1_data),
      .rd_en  (take_beat),
      .rd_addr(r_id),
      .rd_data(residue_ram)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrote_valid <= 1'b0;
      wrote_id    <= '0;
      wrote_data  <= '0;
    end else begin
      wrote_valid <= r1_valid && !r1_second;
      wrote_id    <= r1_id;
      wrote_data  <= r1_data;
    end
  end

  // A beat read its residue in the cycle the previous beat of its ID was written
  assign residue = (wrote_valid && wrote_id == r1_id) ? wrote_data : residue_ram;

  always_comb begin
    logic extra_now;
    line_idx_t line;
    extra_now = r1_extra && (!r1_normal || r1_second);
    fifo_in_valid = r1_valid && (r1_normal || r1_extra);
    line = line_idx_t'((r1_dest.shift == '0 || extra_now) ? r1_index : r1_index - 1'b1);
    fifo_in = '0;
    fifo_in.write = !r1_error;
    fifo_in.last = r1_last && (!r1_extra || extra_now);
    fifo_in.admin = r1_dest.admin;
    fifo_in.tag = r1_dest.tag;
    fifo_in.error = r1_error;
    fifo_in.buf_id = r1_dest.buf_id;
    fifo_in.line = r1_dest.first_line + line;
    if (r1_dest.shift == '0) fifo_in.data = r1_data;
    else if (extra_now) fifo_in.data = realign(r1_data, '0, r1_dest.shift);
    else fifo_in.data = realign(residue, r1_data, r1_dest.shift);
  end

  assign tagged_in.id = r1_id;
  assign tagged_in.entry = fifo_in;

  cbg_fifo #(
      .payload_t(tagged_entry_t),
      .Depth    (FifoDepth)
  ) u_lines (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fifo_in_valid),
      .in_ready (fifo_in_ready),
      .in_data  (tagged_in),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_out_ready),
      .out_data (tagged_out),
      .count    (fifo_count)
  );

  assign fifo_out = tagged_out.entry;
  assign finish_id = tagged_out.id;

  // Buffer writes and completions
  assign cb_wr_valid = fifo_out_valid && fifo_out.write && (!fifo_out.last || done_fifo_ready);
  assign cb_wr.buf_id = fifo_out.buf_id;
  assign cb_wr.line = fifo_out.line;
  assign cb_wr.data = fifo_out.data;
  assign fifo_out_ready = (!fifo_out.last || done_fifo_ready) && (!fifo_out.write || cb_wr_ready);
  assign finish = fifo_out_valid && fifo_out_ready && fifo_out.last;

  always_comb begin
    done_in        = '0;
    done_in.admin  = fifo_out.admin;
    done_in.tag    = fifo_out.tag;
    done_in.status = fifo_out.error ? StsDataTransferError : StsSuccess;
  end

  cbg_fifo #(
      .payload_t(done_t),
      .Depth    (2)
  ) u_done (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (finish),
      .in_ready (done_fifo_ready),
      .in_data  (done_in),
      .out_valid(done_valid),
      .out_ready(done_ready),
      .out_data (done),
      .count    (done_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) idle <= 1'b1;
    else idle <= id_busy == '0 && ar_state == ArIdle && done_count == '0;
  end

`ifndef SYNTHESIS
  // Beats and lines
  assert property (@(posedge clk) disable iff (!rst_n) take_beat |-> id_busy[r_id])
  else $error("read data for an idle ID");
  assert property (@(posedge clk) disable iff (!rst_n) take_beat |-> r_ctx.received < r_ctx.beats)
  else $error("more beats than requested");
  assert property (@(posedge clk) disable iff (!rst_n) take_beat |-> r.last == (r_ctx.received + 1'b1 == r_ctx.beats) || r_ctx.received + 1'b1 != r_ctx.beats)
  else $error("last beat of a task without last");
  assert property (@(posedge clk) disable iff (!rst_n) desc_valid |-> !desc.zero)
  else $error("zero fill sent to the read engine");
  assert property (@(posedge clk) disable iff (!rst_n) fifo_in_valid |-> fifo_in_ready)
  else $error("line FIFO overflow");
  assert property (@(posedge clk) disable iff (!rst_n) cb_wr_valid && !cb_wr_ready |=> cb_wr_valid && $stable(
      cb_wr
  ))
  else $error("buffer write changed before it was accepted");
`endif

endmodule
