// Host DMA master shared by two read clients and two write clients. Each
// channel pair is arbitrated round robin, and the client number replaces bit 7
// of the AXI ID so that R and B beats can be steered back. An order queue
// records the granted AWs, and W beats follow it without waiting for the
// host's AWREADY. With HostRegs every host-side channel passes through a skid
// buffer, and without them an AW is recorded on the first cycle it is offered,
// so its W beats may leave before it. ReadBeatLimit, when not 0, enables a
// bound on the read beats that client 0 has outstanding, because a host that
// returns reads in order makes client 1 wait for every beat requested ahead
// of it. The bound follows the host's read latency up to ReadBeatLimit, and
// the room left is given to client 0, so that it offers only reads that fit.
module cbg_host_axi_mux #(
    parameter type ar_t = cbg_pkg::haxi_ar_t,
    parameter type r_t = cbg_pkg::haxi_r_t,
    parameter type aw_t = cbg_pkg::haxi_aw_t,
    parameter type w_t = cbg_pkg::haxi_w_t,
    parameter type b_t = cbg_pkg::haxi_b_t,
    parameter int unsigned WriteOrderDepth = 8,
    parameter bit HostRegs = 1'b1,
    parameter int unsigned ReadBeatLimit = 0,
    parameter int unsigned ReadBeatFloor = 64,
    parameter int unsigned ReadBeatSlack = 32,
    localparam int unsigned Clients = 2,
    localparam int unsigned AxiBurstBeats = 256,
    localparam int unsigned ReadRoomWidth = $clog2(
        ((ReadBeatLimit != 0) ? ReadBeatLimit : AxiBurstBeats) + 1
    )
) (
    input logic clk,
    input logic rst_n,

    // Read clients
    input  logic [      Clients-1:0] client_ar_valid,
    output logic [      Clients-1:0] client_ar_ready,
    input  ar_t                      client_ar      [Clients],
    output logic [      Clients-1:0] client_r_valid,
    input  logic [      Clients-1:0] client_r_ready,
    output r_t                       client_r,
    output logic [ReadRoomWidth-1:0] client_ar_room,

    // Write clients
    input  logic [Clients-1:0] client_aw_valid,
    output logic [Clients-1:0] client_aw_ready,
    input  aw_t                client_aw      [Clients],
    input  logic [Clients-1:0] client_w_valid,
    output logic [Clients-1:0] client_w_ready,
    input  w_t                 client_w       [Clients],
    output logic [Clients-1:0] client_b_valid,
    input  logic [Clients-1:0] client_b_ready,
    output b_t                 client_b,

    // Host master
    output logic host_ar_valid,
    input  logic host_ar_ready,
    output ar_t  host_ar,
    input  logic host_r_valid,
    output logic host_r_ready,
    input  r_t   host_r,
    output logic host_aw_valid,
    input  logic host_aw_ready,
    output aw_t  host_aw,
    output logic host_w_valid,
    input  logic host_w_ready,
    output w_t   host_w,
    input  logic host_b_valid,
    output logic host_b_ready,
    input  b_t   host_b
);

  localparam int unsigned IdWidth = $bits(host_ar.id);
  localparam int unsigned ClientBit = IdWidth - 1;

  typedef logic [0:0] client_t;

  // Host-side channels before or after their registers
  logic                                    ar_valid;
  logic                                    ar_ready;
  ar_t                                     ar;
  logic                                    r_valid;
  logic                                    r_ready;
  r_t                                      r;
  logic                                    aw_valid;
  logic                                    aw_ready;
  aw_t                                     aw;
  logic                                    w_valid;
  logic                                    w_ready;
  w_t                                      w;
  logic                                    b_valid;
  logic                                    b_ready;
  b_t                                      b;

  logic    [                  Clients-1:0] ar_request;
  logic                                    ar_gnt_valid;
  logic    [                  Clients-1:0] ar_gnt;
  client_t                                 ar_client;

  logic                                    aw_gnt_valid;
  logic    [                  Clients-1:0] aw_gnt;
  client_t                                 aw_client;
  logic                                    aw_accept;
  logic                                    aw_offered;
  logic                                    order_push;

  logic                                    order_ready;
  logic                                    order_valid;
  client_t                                 order_client;
  // The order queue's count is not needed, since AW is throttled by its ready.
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [$clog2(WriteOrderDepth+1)-1:0] order_count;
  /* verilator lint_on UNUSEDSIGNAL */

  client_t                                 r_client;
  client_t                                 b_client;

  // Host R and B after the port opens
  logic                                    active;
  logic                                    host_r_open_valid;
  logic                                    host_r_open_ready;
  logic                                    host_b_open_valid;
  logic                                    host_b_open_ready;

  // Client 0 read beat bound
  if (ReadBeatLimit != 0) begin : g_read_limit
    logic read_fits;
    logic read_taken;
    logic read_waiting;
    logic read_beat_back;
    logic pin_ar_fire;
    logic pin_r_fire;
    logic pin_r_taken;

    // The room only shrinks when client 0's own AR is taken, so a request
    // that fits stays eligible until then
    assign read_fits = 32'(client_ar[0].len) < 32'(client_ar_room);
    assign read_taken = client_ar_valid[0] && client_ar_ready[0];
    assign read_waiting = ar_request[0] && !client_ar_ready[0];
    assign read_beat_back = r_valid && r_ready && r_client == client_t'(0);
    assign pin_ar_fire = host_ar_valid && host_ar_ready && host_ar.id[ClientBit] == 1'b0;
    assign pin_r_taken = host_r_open_valid && host_r_open_ready;
    assign pin_r_fire = pin_r_taken && host_r.id[ClientBit] == 1'b0;

    cbg_host_read_bound #(
        .IdWidth(ClientBit),
        .Limit  (ReadBeatLimit),
        .Floor  (ReadBeatFloor),
        .Slack  (ReadBeatSlack)
    ) u_read_bound (
        .clk         (clk),
        .rst_n       (rst_n),
        .read_taken  (read_taken),
        .read_len    (client_ar[0].len),
        .read_waiting(read_waiting),
        .beat_back   (read_beat_back),
        .room        (client_ar_room),
        .pin_ar_fire (pin_ar_fire),
        .pin_ar_id   (host_ar.id[ClientBit-1:0]),
        .pin_r_fire  (pin_r_fire),
        .pin_r_id    (host_r.id[ClientBit-1:0]),
        .pin_r_last  (host_r.last),
        .pin_r_any   (pin_r_taken)
    );

    always_comb begin
      ar_request = client_ar_valid;
      ar_request[0] = client_ar_valid[0] && read_fits;
    end
  end else begin : g_read_open
    assign ar_request = client_ar_valid;
    assign client_ar_room = ReadRoomWidth'(AxiBurstBeats);
  end

  // Read request arbitration
  cbg_rr_arb #(
      .Requesters(Clients)
  ) u_ar_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (ar_request),
      .hold     (1'b0),
      .accept   (ar_ready),
      .gnt_valid(ar_gnt_valid),
      .gnt      (ar_gnt),
      .gnt_index(ar_client)
  );

  always_comb begin
    ar = client_ar[ar_client];
    ar.id[ClientBit] = ar_client;
  end

  assign ar_valid = ar_gnt_valid;
  assign client_ar_ready = ar_gnt & {Clients{ar_ready}};

  // Read data steering
  assign r_client = r.id[ClientBit];

  always_comb begin
    client_r = r;
    client_r.id[ClientBit] = 1'b0;
  end

  always_comb begin
    client_r_valid = '0;
    client_r_valid[r_client] = r_valid;
  end

  assign r_ready = client_r_ready[r_client];

  // Write request arbitration
  cbg_rr_arb #(
      .Requesters(Clients)
  ) u_aw_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (client_aw_valid),
      .hold     (1'b0),
      .accept   (aw_accept),
      .gnt_valid(aw_gnt_valid),
      .gnt      (aw_gnt),
      .gnt_index(aw_client)
  );

  always_comb begin
    aw = client_aw[aw_client];
    aw.id[ClientBit] = aw_client;
  end

  // An AW is first offered only while the order queue has room for it, and
  // once offered it stays valid until taken, whatever the queue does.
  assign aw_valid = aw_gnt_valid && (aw_offered || order_ready);
  assign aw_accept = aw_valid && aw_ready;
  assign client_aw_ready = aw_gnt & {Clients{aw_accept}};

  // The wired form records the AW while the host still holds AWREADY low,
  // because a host may wait for WVALID before it raises AWREADY.
  assign order_push = HostRegs ? aw_accept : aw_valid && !aw_offered;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) aw_offered <= 1'b0;
    else aw_offered <= !HostRegs && aw_valid && !aw_ready;
  end

  // Write order
  cbg_fifo #(
      .payload_t(client_t),
      .Depth    (WriteOrderDepth)
  ) u_write_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (order_push),
      .in_ready (order_ready),
      .in_data  (aw_client),
      .out_valid(order_valid),
      .out_ready(w_valid && w_ready && w.last),
      .out_data (order_client),
      .count    (order_count)
  );

  // Write data selection
  assign w = client_w[order_client];
  assign w_valid = order_valid && client_w_valid[order_client];

  always_comb begin
    client_w_ready = '0;
    client_w_ready[order_client] = order_valid && w_ready;
  end

  // Write response steering
  assign b_client = b.id[ClientBit];

  always_comb begin
    client_b = b;
    client_b.id[ClientBit] = 1'b0;
  end

  always_comb begin
    client_b_valid = '0;
    client_b_valid[b_client] = b_valid;
  end

  assign b_ready = client_b_ready[b_client];

  // The host's R and B channels open one cycle after reset, so that no
  // response is taken while the mux is in reset
  cbg_port_open u_active (
      .clk  (clk),
      .rst_n(rst_n),
      .open (active)
  );

  assign host_r_open_valid = active && host_r_valid;
  assign host_r_ready = active && host_r_open_ready;
  assign host_b_open_valid = active && host_b_valid;
  assign host_b_ready = active && host_b_open_ready;

  // Host-side registers
  if (HostRegs) begin : g_host_regs
    cbg_skid #(
        .payload_t(ar_t)
    ) u_ar_skid (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (ar_valid),
        .in_ready (ar_ready),
        .in_data  (ar),
        .out_valid(host_ar_valid),
        .out_ready(host_ar_ready),
        .out_data (host_ar)
    );

    cbg_skid #(
        .payload_t(r_t)
    ) u_r_skid (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (host_r_open_valid),
        .in_ready (host_r_open_ready),
        .in_data  (host_r),
        .out_valid(r_valid),
        .out_ready(r_ready),
        .out_data (r)
    );

    cbg_skid #(
        .payload_t(aw_t)
    ) u_aw_skid (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (aw_valid),
        .in_ready (aw_ready),
        .in_data  (aw),
        .out_valid(host_aw_valid),
        .out_ready(host_aw_ready),
        .out_data (host_aw)
    );

    cbg_skid #(
        .payload_t(w_t)
    ) u_w_skid (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (w_valid),
        .in_ready (w_ready),
        .in_data  (w),
        .out_valid(host_w_valid),
        .out_ready(host_w_ready),
        .out_data (host_w)
    );

    cbg_skid #(
        .payload_t(b_t)
    ) u_b_skid (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (host_b_open_valid),
        .in_ready (host_b_open_ready),
        .in_data  (host_b),
        .out_valid(b_valid),
        .out_ready(b_ready),
        .out_data (b)
    );
  end else begin : g_host_wires
    assign host_ar_valid = ar_valid;
    assign ar_ready = host_ar_ready;
    assign host_ar = ar;
    assign r_valid = host_r_open_valid;
    assign host_r_open_ready = r_ready;
    assign r = host_r;
    assign host_aw_valid = aw_valid;
    assign aw_ready = host_aw_ready;
    assign host_aw = aw;
    assign host_w_valid = w_valid;
    assign w_ready = host_w_ready;
    assign host_w = w;
    assign b_valid = host_b_open_valid;
    assign host_b_open_ready = b_ready;
    assign b = host_b;
  end

`ifndef SYNTHESIS
  // Client handshakes
  for (genvar client = 0; client < Clients; client++) begin : g_client_checks
    assert property (@(posedge clk) disable iff (!rst_n)
        client_ar_valid[client] && !client_ar_ready[client] |=> client_ar_valid[client])
    else $error("client AR valid dropped before ready");
    assert property (@(posedge clk) disable iff (!rst_n)
        client_aw_valid[client] && !client_aw_ready[client] |=> client_aw_valid[client])
    else $error("client AW valid dropped before ready");
    assert property (@(posedge clk) disable iff (!rst_n)
        client_w_valid[client] && !client_w_ready[client] |=> client_w_valid[client])
    else $error("client W valid dropped before ready");
  end

  // Host handshakes
  assert property (@(posedge clk) disable iff (!rst_n)
      host_ar_valid && !host_ar_ready |=> host_ar_valid && $stable(
      host_ar
  ))
  else $error("host AR changed before ready");
  assert property (@(posedge clk) disable iff (!rst_n)
      host_aw_valid && !host_aw_ready |=> host_aw_valid && $stable(
      host_aw
  ))
  else $error("host AW changed before ready");
  assert property (@(posedge clk) disable iff (!rst_n)
      host_w_valid && !host_w_ready |=> host_w_valid && $stable(
      host_w
  ))
  else $error("host W changed before ready");

  // Routing
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(client_ar_ready))
  else $error("two AR grants");
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(client_aw_ready))
  else $error("two AW grants");
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(client_w_ready))
  else $error("W ready to two clients");
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_valid && ar_ready |-> ar_gnt[ar.id[ClientBit]])
  else $error("AR tagged with the wrong client");
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_valid && aw_ready |-> aw_gnt[aw.id[ClientBit]])
  else $error("AW tagged with the wrong client");

  // Write data follows AW order
  assert property (@(posedge clk) disable iff (!rst_n) w_valid |-> order_valid)
  else $error("W beat without a granted AW");
  assert property (@(posedge clk) disable iff (!rst_n)
      w_valid && w_ready |-> client_w_valid[order_client] && client_w_ready[order_client])
  else $error("W beat from a client out of AW order");
  assert property (@(posedge clk) disable iff (!rst_n) order_push |-> order_ready)
  else $error("AW recorded with the order queue full");
  assert property (@(posedge clk) disable iff (!rst_n) aw_offered |-> aw_gnt_valid)
  else $error("client withdrew an AW already offered to the host");
  assert property (@(posedge clk) disable iff (!rst_n) aw_valid && !aw_ready |=> aw_valid && $stable(
      aw_client
  ))
  else $error("AW withdrawn or switched client before it was taken");

  // Client 0 read beat bound
  if (ReadBeatLimit != 0) begin : g_read_limit_checks
    assert property (@(posedge clk) disable iff (!rst_n)
        client_ar_valid[0] |-> 32'(client_ar[0].len) < ReadBeatFloor)
    else $error("client 0 burst longer than the lowest read bound");
    assert property (@(posedge clk) disable iff (!rst_n)
        ar_request[0] && !client_ar_ready[0] |=> ar_request[0])
    else $error("client 0 read lost its room before it was taken");
  end
`endif

endmodule
