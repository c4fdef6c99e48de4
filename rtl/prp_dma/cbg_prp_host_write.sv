// Host writes from chunk buffers, or of zeros. Tasks stream their W beats one
// after another, in the order of their AW requests, and their B responses are
// counted per write ID so several tasks can wait for responses at once. Each
// host beat joins the tail of the previous buffer line with the head of the
// current one, shifted to the host byte lanes. Buffer reads of the next task
// start while the current task's last lines are still on their way, and the
// engine asks for that task only near the end of the current one, so that the
// namespace queues choose it as late as they can.
module cbg_prp_host_write
  import cbg_pkg::*;
#(
    parameter type desc_t = logic,
    parameter type done_t = logic,
    parameter type haxi_aw_t = cbg_pkg::haxi_aw_t,
    parameter type haxi_w_t = cbg_pkg::haxi_w_t,
    parameter type haxi_b_t = cbg_pkg::haxi_b_t,
    parameter type cb_rd_req_t = cbg_pkg::cb_rd_req_t,
    parameter type cb_rd_rsp_t = cbg_pkg::cb_rd_rsp_t,
    parameter int unsigned Slots = 16,
    parameter int unsigned Lookahead = 4
) (
    input logic clk,
    input logic rst_n,
    output logic next_want,
    input logic desc_valid,
    output logic desc_ready,
    input desc_t desc,
    output logic aw_valid,
    input logic aw_ready,
    output haxi_aw_t aw,
    output logic w_valid,
    input logic w_ready,
    output haxi_w_t w,
    input logic b_valid,
    output logic b_ready,
    input haxi_b_t b,
    output logic cb_rd_valid,
    input logic cb_rd_ready,
    output cb_rd_req_t cb_rd,
    input logic cb_rd_rsp_valid,
    input cb_rd_rsp_t cb_rd_rsp,
    output logic done_valid,
    input logic done_ready,
    output done_t done,
    output logic idle
);

  localparam int unsigned SlotWidth = $clog2(Slots);
  localparam int unsigned BeatWidth = 7;
  localparam int unsigned WFifoDepth = 8;
  localparam int unsigned WCountWidth = $clog2(WFifoDepth + 1);

  typedef logic [SlotWidth-1:0] wid_t;
  typedef logic [BeatWidth-1:0] beats_t;

  typedef struct packed {
    wid_t       id;
    host_addr_t addr0;
    logic [7:0] len0;
    host_addr_t addr1;
    logic [7:0] len1;
    logic       second;
  } aw_entry_t;

  // What the beat side needs of a task
  typedef struct packed {
    logic [5:0]  shift;
    logic [12:0] len;
    beats_t      lines;
    beats_t      beats;
    beats_t      first_beats;
  } shape_t;

  // Response slots
  logic      [      Slots-1:0] slot_busy;
  logic                        slot_admin      [Slots];
  tag_t                        slot_tag        [Slots];
  logic      [            1:0] slot_expect     [Slots];
  logic      [            1:0] slot_got        [Slots];
  logic                        slot_error      [Slots];
  logic                        slot_found;
  wid_t                        slot_free;

  // Buffer read side
  logic                        reading;
  logic                        read_zero;
  buf_id_t                     read_buf;
  line_idx_t                   read_first_line;
  beats_t                      read_lines;
  beats_t                      issued;
  logic                        read_may_issue;
  logic      [            3:0] in_flight;

  // Beat side, and the shape of the next task while the beat side finishes
  // the one before
  logic                        forming;
  shape_t                      form;
  beats_t                      received;
  logic                        form_flush;
  logic                        form_finish;
  logic                        form_free;
  line_t                       prev_line;
  logic                        queued_valid;
  shape_t                      queued;
  shape_t                      desc_shape;

  logic                        aw_fifo_ready;
  aw_entry_t                   aw_fifo_in;
  logic                        aw_fifo_valid;
  aw_entry_t                   aw_head;
  logic                        aw_pop;
  logic                        aw_second_phase;
  logic      [            2:0] aw_count;

  logic                        issue;
  logic                        line_valid;
  line_t                       line_data;
  logic                        beat_push;
  haxi_w_t                     beat;
  logic                        wfifo_ready;
  logic      [WCountWidth-1:0] wfifo_count;
  logic                        credit;
  logic                        accept;

  logic                        done_fifo_ready;
  done_t                       done_in;
  logic                        b_finish;
  wid_t                        b_id;
  logic      [            1:0] done_count;

  // Slot pool
  always_comb begin
    slot_found = 1'b0;
    slot_free  = '0;
    for (int slot = Slots - 1; slot >= 0; slot--) begin
      if (!slot_busy[slot]) begin
        slot_found = 1'b1;
        slot_free  = wid_t'(slot);
      end
    end
  end

  assign desc_ready = !reading && !queued_valid && slot_found && aw_fifo_ready;
  assign next_want = !reading || 32'(read_lines - issued) <= Lookahead;
  assign accept = desc_valid && desc_ready;

  // Address requests
  always_comb begin
    aw_fifo_in = '0;
    aw_fifo_in.id = slot_free;
    aw_fifo_in.addr0 = desc.addr0;
    aw_fifo_in.len0 = 8'((14'(desc.addr0[5:0]) + 14'(desc.len0) + 14'd63) >> 6) - 8'd1;
    aw_fifo_in.addr1 = desc.addr1;
    aw_fifo_in.len1 = 8'((14'(desc.len1) + 14'd63) >> 6) - 8'd1;
    aw_fifo_in.second = desc.len1 != 0;
  end

  cbg_fifo #(
      .payload_t(aw_entry_t),
      .Depth    (4)
  ) u_aw_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (accept),
      .in_ready (aw_fifo_ready),
      .in_data  (aw_fifo_in),
      .out_valid(aw_fifo_valid),
      .out_ready(aw_pop),
      .out_data (aw_head),
      .count    (aw_count)
  );

  assign aw_valid = aw_fifo_valid;
  assign aw_pop   = aw_valid && aw_ready && (!aw_head.second || aw_second_phase);

  always_comb begin
    aw = '0;
    aw.id = HostIdW'(aw_head.id);
    aw.addr = aw_second_phase ? aw_head.addr1 : aw_head.addr0;
    aw.len = aw_second_phase ? aw_head.len1 : aw_head.len0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) aw_second_phase <= 1'b0;
    else if (aw_valid && aw_ready) aw_second_phase <= aw_head.second && !aw_second_phase;
  end

  // A task's reads may start while the beat side still finishes the task
  // before it, unless that one ends with a flush beat, which needs a cycle
  // without a line. Zero lines appear at issue, so they wait until the beat
  // side is on their own task.
  assign read_may_issue = !queued_valid || (!read_zero && form.beats == form.lines);

  // Buffer reads hold a W FIFO entry each, because read data cannot be stalled
  assign credit = 32'(wfifo_count) + 32'(in_flight) + 3 <= WFifoDepth;
  assign issue = reading && read_may_issue && credit && (read_zero || cb_rd_ready);
  assign cb_rd_valid = reading && read_may_issue && credit && !read_zero;
  assign cb_rd.buf_id = read_buf;
  assign cb_rd.line = read_first_line + line_idx_t'(issued);

  assign line_valid = (read_zero && issue) || cb_rd_rsp_valid;
  assign line_data = cb_rd_rsp_valid ? cb_rd_rsp.data : '0;

  // Beat side sequencing
  assign form_finish = forming && (form_flush ? wfifo_ready :
      line_valid && received + 1'b1 == form.lines && form.beats == form.lines);
  assign form_free = !forming || form_finish;

  always_comb begin
    desc_shape = '0;
    desc_shape.shift = desc.addr0[5:0];
    desc_shape.len = desc.len0 + desc.len1;
    desc_shape.lines = beats_t'((14'(desc.len0) + 14'(desc.len1) + 14'd63) >> 6);
    desc_shape.beats       = beats_t'((14'(desc.addr0[5:0]) + 14'(desc.len0) + 14'(desc.len1) + 14'd63) >> 6);
    desc_shape.first_beats = beats_t'((14'(desc.addr0[5:0]) + 14'(desc.len0) + 14'd63) >> 6);
  end

  // Beat j takes the tail of line j-1 and the head of line j
  always_comb begin
    logic   [  2*LineW-1:0] joined;
    logic   [          6:0] start_lane;
    logic   [         13:0] end_byte;
    logic   [          6:0] end_lane;
    beats_t                 index;
    line_t                  head_line;
    logic   [LineBytes-1:0] lower;
    logic   [LineBytes-1:0] upper;

    index = received;
    head_line = form_flush ? '0 : line_data;
    joined = {head_line, prev_line};
    beat = '0;
    beat.data = joined[{7'd64-{1'b0, form.shift}, 3'd0}+:LineW];

    // Stream byte of lane l in beat j is 64j + l - shift
    start_lane = (index == '0) ? {1'b0, form.shift} : 7'd0;
    end_byte = 14'(form.shift) + 14'(form.len) - {index, 6'd0};
    end_lane = (end_byte >= 14'd64) ? 7'd64 : 7'(end_byte);
    lower = (start_lane == 7'd64) ? '0 : ('1 << start_lane);
    upper = (end_lane == 7'd64) ? '1 : ~('1 << end_lane);
    beat.strb = lower & upper;
    beat.last = index + 1'b1 == form.first_beats || index + 1'b1 == form.beats;
    beat_push = (forming && !form_flush && line_valid) || (form_flush && wfifo_ready);
  end

  cbg_fifo #(
      .payload_t(haxi_w_t),
      .Depth    (WFifoDepth)
  ) u_w_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beat_push),
      .in_ready (wfifo_ready),
      .in_data  (beat),
      .out_valid(w_valid),
      .out_ready(w_ready),
      .out_data (w),
      .count    (wfifo_count)
  );

  // Buffer reads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading         <= 1'b0;
      read_zero       <= 1'b0;
      read_buf        <= '0;
      read_first_line <= '0;
      read_lines      <= '0;
      issued          <= '0;
      in_flight       <= '0;
    end else begin
      in_flight <= in_flight + 4'(cb_rd_valid && cb_rd_ready) - 4'(cb_rd_rsp_valid);
      if (accept) begin
        reading         <= 1'b1;
        read_zero       <= desc.zero;
        read_buf        <= desc.buf_id;
        read_first_line <= desc.first_line;
        read_lines      <= desc_shape.lines;
        issued          <= '0;
      end else if (issue) begin
        issued <= issued + 1'b1;
        if (issued + 1'b1 == read_lines) reading <= 1'b0;
      end
    end
  end

  // Beats
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forming      <= 1'b0;
      form         <= '0;
      received     <= '0;
      form_flush   <= 1'b0;
      prev_line    <= '0;
      queued_valid <= 1'b0;
      queued       <= '0;
    end else begin
      if (forming && !form_flush && line_valid) begin
        prev_line <= line_data;
        received  <= received + 1'b1;
        if (received + 1'b1 == form.lines && form.beats != form.lines) form_flush <= 1'b1;
      end
      if (form_finish) begin
        forming    <= 1'b0;
        form_flush <= 1'b0;
      end

      // The next task's shape moves in once the beat side is free
      if (form_free && (queued_valid || accept)) begin
        forming    <= 1'b1;
        form       <= queued_valid ? queued : desc_shape;
        received   <= '0;
        form_flush <= 1'b0;
        prev_line  <= '0;
      end
      if (form_free) queued_valid <= 1'b0;
      if (accept && (!form_free || queued_valid)) begin
        queued_valid <= 1'b1;
        queued       <= desc_shape;
      end
    end
  end

  // Write responses
  assign b_id = wid_t'(b.id);
  assign b_ready = done_fifo_ready;
  assign b_finish = b_valid && b_ready && slot_got[b_id] + 1'b1 == slot_expect[b_id];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_busy <= '0;
      for (int slot = 0; slot < int'(Slots); slot++) begin
        slot_admin[slot]  <= 1'b0;
        slot_tag[slot]    <= '0;
        slot_expect[slot] <= '0;
        slot_got[slot]    <= '0;
        slot_error[slot]  <= 1'b0;
      end
    end else begin
      if (accept) begin
        slot_busy[slot_free]   <= 1'b1;
        slot_admin[slot_free]  <= desc.admin;
        slot_tag[slot_free]    <= desc.tag;
        slot_expect[slot_free] <= (desc.len1 != 0) ? 2'd2 : 2'd1;
        slot_got[slot_free]    <= '0;
        slot_error[slot_free]  <= 1'b0;
      end
      if (b_valid && b_ready) begin
        slot_got[b_id] <= slot_got[b_id] + 1'b1;
        if (b.resp != 2'b00) slot_error[b_id] <= 1'b1;
        if (b_finish) slot_busy[b_id] <= 1'b0;
      end
    end
  end

  always_comb begin
    done_in        = '0;
    done_in.admin  = slot_admin[b_id];
    done_in.tag    = slot_tag[b_id];
    done_in.status = (slot_error[b_id] || b.resp != 2'b00) ? StsDataTransferError : StsSuccess;
  end

  cbg_fifo #(
      .payload_t(done_t),
      .Depth    (2)
  ) u_done (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (b_finish),
      .in_ready (done_fifo_ready),
      .in_data  (done_in),
      .out_valid(done_valid),
      .out_ready(done_ready),
      .out_data (done),
      .count    (done_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) idle <= 1'b1;
    else
      idle <= slot_busy == '0 && !reading && !forming && !queued_valid && aw_count == '0 &&
          wfifo_count == '0 &&
        done_count == '0;
  end

`ifndef SYNTHESIS
  // Flow control
  assert property (@(posedge clk) disable iff (!rst_n) beat_push |-> wfifo_ready)
  else $error("W FIFO overflow");
  assert property (@(posedge clk) disable iff (!rst_n) b_valid |-> slot_busy[b_id])
  else $error("write response for an idle ID");
  assert property (@(posedge clk) disable iff (!rst_n) cb_rd_rsp_valid |-> in_flight != '0)
  else $error("buffer read data without a read");
  assert property (@(posedge clk) disable iff (!rst_n) cb_rd_valid && !cb_rd_ready |=> cb_rd_valid)
  else $error("buffer read dropped");
  assert property (@(posedge clk) disable iff (!rst_n) line_valid |-> forming && !form_flush)
  else $error("buffer line with no task to take it");
  assert property (@(posedge clk) disable iff (!rst_n) !(read_zero && issue && cb_rd_rsp_valid))
  else $error("zero line and buffer line in one cycle");
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !queued_valid)
  else $error("task accepted over a queued shape");
`endif

endmodule
