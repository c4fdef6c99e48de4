// Write-back slots of the metadata cache and its DRAM write channels
module cbg_meta_cache_wb #(
    parameter int unsigned Slots = 8,
    parameter int unsigned LineAddrW = 34,
    parameter int unsigned IdW = 6,
    parameter type daxi_aw_t = cbg_pkg::daxi_aw_t,
    parameter type daxi_w_t = cbg_pkg::daxi_w_t,
    parameter type daxi_b_t = cbg_pkg::daxi_b_t,
    localparam int unsigned SlotW = $clog2(Slots)
) (
    input logic clk,
    input logic rst_n,

    // Slot allocation from the compare stage
    output logic                 free_any,
    output logic [    SlotW-1:0] free_slot,
    input  logic                 alloc_valid,
    input  logic [LineAddrW-1:0] alloc_line,

    // Victim data from the data array
    input logic                       capture_valid,
    input logic           [SlotW-1:0] capture_slot,
    input cbg_pkg::line_t             capture_data,

    // Lines still on their way to DRAM
    input  logic [LineAddrW-1:0] probe_line,
    output logic [    Slots-1:0] probe_match,
    output logic [    Slots-1:0] busy,
    output logic                 done_valid,
    output logic [    SlotW-1:0] done_slot,
    output logic                 done_error,

    output logic     aw_valid,
    input  logic     aw_ready,
    output daxi_aw_t aw,
    output logic     w_valid,
    input  logic     w_ready,
    output daxi_w_t  w,
    input  logic     b_valid,
    output logic     b_ready,
    input  daxi_b_t  b
);

  typedef enum logic [1:0] {
    SendIdle,
    SendRead,
    SendWait,
    SendBurst
  } send_state_e;

  logic           [LineAddrW-1:0] slot_line   [Slots];
  logic           [    Slots-1:0] slot_busy;
  logic           [    Slots-1:0] slot_sent;
  logic           [    Slots-1:0] slot_after  [Slots];
  logic           [    Slots-1:0] alloc_match;

  logic                           order_valid;
  logic                           order_ready;
  logic           [    SlotW-1:0] order_slot;
  logic           [  SlotW+1-1:0] order_count;
  logic                           head_clear;

  send_state_e                    send_state;
  logic           [    SlotW-1:0] send_slot;
  logic                           aw_done;
  logic                           beat;
  logic                           data_done;
  logic                           aw_fire;
  logic                           last_fire;
  logic                           burst_end;
  cbg_pkg::line_t                 send_data;
  logic           [    SlotW-1:0] b_slot;
  logic                           b_fire;

  // Free slot search
  // A slot whose write response arrives in this cycle is left out of both
  // matches, because the waiters recorded now would never see it clear.
  always_comb begin
    free_any  = 1'b0;
    free_slot = '0;
    for (int slot = Slots - 1; slot >= 0; slot--) begin
      if (!slot_busy[slot]) begin
        free_any  = 1'b1;
        free_slot = SlotW'(slot);
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      probe_match[slot] = slot_busy[slot] && (slot_line[slot] == probe_line) &&
          !(b_fire && b_slot == SlotW'(slot));
      alloc_match[slot] = slot_busy[slot] && (slot_line[slot] == alloc_line) &&
          !(b_fire && b_slot == SlotW'(slot));
    end
  end

  assign busy   = slot_busy;
  assign b_slot = b.id[SlotW-1:0];
  assign b_fire = b_valid && b_ready;
  // Write responses are taken from the first clock edge after reset
  cbg_port_open u_b_open (
      .clk  (clk),
      .rst_n(rst_n),
      .open (b_ready)
  );

  // Slot state
  // A slot remembers which older slots hold the same line, because DRAM may
  // reorder writes of different IDs and the newer data must land last.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_busy <= '0;
      slot_sent <= '0;
      for (int slot = 0; slot < Slots; slot++) begin
        slot_line[slot]  <= '0;
        slot_after[slot] <= '0;
      end
    end else begin
      for (int slot = 0; slot < Slots; slot++) begin
        if (b_fire) slot_after[slot][b_slot] <= 1'b0;
      end
      if (alloc_valid) begin
        slot_busy[free_slot]  <= 1'b1;
        slot_sent[free_slot]  <= 1'b0;
        slot_line[free_slot]  <= alloc_line;
        slot_after[free_slot] <= alloc_match;
      end
      if (burst_end) slot_sent[send_slot] <= 1'b1;
      if (b_fire) slot_busy[b_slot] <= 1'b0;
    end
  end

  // Order of captured slots
  cbg_fifo #(
      .payload_t(logic [SlotW-1:0]),
      .Depth(Slots)
  ) u_order (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(capture_valid),
      .in_ready(order_ready),
      .in_data(capture_slot),
      .out_valid(order_valid),
      .out_ready(send_state == SendIdle && head_clear),
      .out_data(order_slot),
      .count(order_count)
  );

  assign head_clear = order_valid && ((slot_after[order_slot] & slot_busy) == '0);

  cbg_ram_1r1w #(
      .Depth(Slots),
      .Width(cbg_pkg::LineW),
      .OutputReg(1'b1)
  ) u_data (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(capture_valid),
      .wr_addr(capture_slot),
      .wr_data(capture_data),
      .rd_en(send_state == SendIdle && head_clear),
      .rd_addr(order_slot),
      .rd_data(send_data)
  );

  // Burst sender
  // The address and the two data beats are offered together and complete in
  // either order, because a slave may hold AWREADY until it sees WVALID.
  assign aw_fire   = aw_valid && aw_ready;
  assign last_fire = w_valid && w_ready && beat;
  assign burst_end = send_state == SendBurst && (aw_done || aw_fire) && (data_done || last_fire);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_state <= SendIdle;
      send_slot  <= '0;
      aw_done    <= 1'b0;
      beat       <= 1'b0;
      data_done  <= 1'b0;
    end else begin
      unique case (send_state)
        SendIdle: begin
          if (head_clear) begin
            send_state <= SendRead;
            send_slot  <= order_slot;
            aw_done    <= 1'b0;
            beat       <= 1'b0;
            data_done  <= 1'b0;
          end
        end
        SendRead: send_state <= SendWait;
        SendWait: send_state <= SendBurst;
        SendBurst: begin
          if (aw_fire) aw_done <= 1'b1;
          if (w_valid && w_ready) beat <= 1'b1;
          if (last_fire) data_done <= 1'b1;
          if (burst_end) send_state <= SendIdle;
        end
      endcase
    end
  end

  always_comb begin
    aw = '0;
    aw.id = $bits(aw.id)'(send_slot);
    aw.addr = {slot_line[send_slot], 6'b0};
    aw.len = 8'd1;
    w = '0;
    w.data = beat ? send_data[cbg_pkg::LineW-1:cbg_pkg::DramDataW] : send_data[cbg_pkg::DramDataW-1:0];
    w.strb = '1;
    w.last = beat;
  end

  assign aw_valid = send_state == SendBurst && !aw_done;
  assign w_valid = send_state == SendBurst && !data_done;

  assign done_valid = b_fire;
  assign done_slot = b_slot;
  assign done_error = b_fire && b.resp != 2'b00;

`ifndef SYNTHESIS
  // Channel handshakes
  assert property (@(posedge clk) disable iff (!rst_n) aw_valid && !aw_ready |=> aw_valid && $stable(
      aw
  ))
  else $error("AW changed before it was accepted");
  assert property (@(posedge clk) disable iff (!rst_n) w_valid && !w_ready |=> w_valid && $stable(
      w
  ))
  else $error("W changed before it was accepted");

  // Slot bookkeeping
  assert property (@(posedge clk) disable iff (!rst_n) b_valid |-> slot_busy[b_slot] && slot_sent[b_slot])
  else $error("B for a slot with no write outstanding");
  assert property (@(posedge clk) disable iff (!rst_n) capture_valid |-> order_ready && slot_busy[capture_slot])
  else $error("victim data for a free slot");
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> free_any)
  else $error("slot allocated while all are busy");
  assert property (@(posedge clk) disable iff (!rst_n) 32'(order_count) <= Slots)
  else $error("order queue overrun");
  assert property (@(posedge clk) disable iff (!rst_n) IdW >= SlotW)
  else $error("write IDs too narrow for the slots");
`endif

endmodule
