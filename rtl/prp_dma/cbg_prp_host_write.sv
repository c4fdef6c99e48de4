// Host writes from chunk buffers, or of zeros. Tasks stream their W beats one
// after another, in the order of their AW requests, and their B responses are
// counted per write ID so several tasks can wait for responses at once. Each
// host beat joins the tail of the previous buffer line with the head of the
// current one, shifted to the host byte lanes. The engine asks for its next
// task only near the end of the current one, so that the namespace queues
// choose it as late as they can.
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

  typedef enum logic [1:0] {
    WrIdle,
    WrRun,
    WrFlush
  } wr_state_e;

  // Response slots
  logic      [      Slots-1:0] slot_busy;
  logic                        slot_admin      [Slots];
  tag_t                        slot_tag        [Slots];
  logic      [            1:0] slot_expect     [Slots];
  logic      [            1:0] slot_got        [Slots];
  logic                        slot_error      [Slots];
  logic                        slot_found;
  wid_t                        slot_free;

  // Current task
  wr_state_e                   state;
  logic                        cur_zero;
  buf_id_t                     cur_buf;
  line_idx_t                   cur_first_line;
  logic      [            5:0] cur_shift;
  logic      [           12:0] cur_len;
  beats_t                      cur_lines;
  beats_t                      cur_beats;
  beats_t                      cur_first_beats;
  beats_t                      issued;
  beats_t                      received;
  line_t                       prev_line;
  logic      [            3:0] in_flight;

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

  assign desc_ready = state == WrIdle && slot_found && aw_fifo_ready;
  assign next_want = state != WrRun || 32'(cur_lines - issued) <= Lookahead;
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

  // Buffer reads hold a W FIFO entry each, because read data cannot be stalled
  assign credit = 32'(wfifo_count) + 32'(in_flight) + 3 <= WFifoDepth;
  assign issue = state == WrRun && issued != cur_lines && credit && (cur_zero || cb_rd_ready);
  assign cb_rd_valid = state == WrRun && issued != cur_lines && credit && !cur_zero;
  assign cb_rd.buf_id = cur_buf;
  assign cb_rd.line = cur_first_line + line_idx_t'(issued);

  assign line_valid = cur_zero ? issue : cb_rd_rsp_valid;
  assign line_data = cur_zero ? '0 : cb_rd_rsp.data;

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
    head_line = (state == WrFlush) ? '0 : line_data;
    joined = {head_line, prev_line};
    beat = '0;
    beat.data = joined[{7'd64-{1'b0, cur_shift}, 3'd0}+:LineW];

    // Stream byte of lane l in beat j is 64j + l - shift
    start_lane = (index == '0) ? {1'b0, cur_shift} : 7'd0;
    end_byte = 14'(cur_shift) + 14'(cur_len) - {index, 6'd0};
    end_lane = (end_byte >= 14'd64) ? 7'd64 : 7'(end_byte);
    lower = (start_lane == 7'd64) ? '0 : ('1 << start_lane);
    upper = (end_lane == 7'd64) ? '1 : ~('1 << end_lane);
    beat.strb = lower & upper;
    beat.last = index + 1'b1 == cur_first_beats || index + 1'b1 == cur_beats;
    beat_push = (state == WrRun && line_valid) || (state == WrFlush && wfifo_ready);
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

  // Task sequencing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state           <= WrIdle;
      cur_zero        <= 1'b0;
      cur_buf         <= '0;
      cur_first_line  <= '0;
      cur_shift       <= '0;
      cur_len         <= '0;
      cur_lines       <= '0;
      cur_beats       <= '0;
      cur_first_beats <= '0;
      issued          <= '0;
      received        <= '0;
      prev_line       <= '0;
      in_flight       <= '0;
    end else begin
      in_flight <= in_flight + 4'(cb_rd_valid && cb_rd_ready) - 4'(cb_rd_rsp_valid);
      case (state)
        WrIdle: begin
          if (accept) begin
            cur_zero <= desc.zero;
            cur_buf <= desc.buf_id;
            cur_first_line <= desc.first_line;
            cur_shift <= desc.addr0[5:0];
            cur_len <= desc.len0 + desc.len1;
            cur_lines <= beats_t'((14'(desc.len0) + 14'(desc.len1) + 14'd63) >> 6);
            cur_beats       <= beats_t'((14'(desc.addr0[5:0]) + 14'(desc.len0) + 14'(desc.len1) + 14'd63) >> 6);
            cur_first_beats <= beats_t'((14'(desc.addr0[5:0]) + 14'(desc.len0) + 14'd63) >> 6);
            issued <= '0;
            received <= '0;
            prev_line <= '0;
            state <= WrRun;
          end
        end
        WrRun: begin
          if (issue) issued <= issued + 1'b1;
          if (line_valid) begin
            prev_line <= line_data;
            received  <= received + 1'b1;
            if (received + 1'b1 == cur_lines) state <= (cur_beats != cur_lines) ? WrFlush : WrIdle;
          end
        end
        WrFlush: begin
          if (wfifo_ready) state <= WrIdle;
        end
        default: state <= WrIdle;
      endcase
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
      idle <= slot_busy == '0 && state == WrIdle && aw_count == '0 && wfifo_count == '0 &&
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
`endif

endmodule
