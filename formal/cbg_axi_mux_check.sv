// Write order of the host AXI mux: W bursts leave in AW order, whole, with
// every client beat sent exactly once and in order
module cbg_axi_mux_check #(
    parameter type aw_t = cbg_pkg::haxi_aw_t,
    parameter type w_t = cbg_pkg::haxi_w_t,
    parameter int unsigned QueueDepth = 8,
    localparam int unsigned Clients = 2,
    localparam int unsigned CountW = $clog2(QueueDepth + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic [Clients-1:0] client_aw_valid,
    input logic [Clients-1:0] client_aw_ready,
    input aw_t                client_aw      [Clients],
    input logic [Clients-1:0] client_w_valid,
    input logic [Clients-1:0] client_w_ready,
    input w_t                 client_w       [Clients],
    input logic               host_aw_valid,
    input logic               host_aw_ready,
    input aw_t                host_aw,
    input logic               host_w_valid,
    input logic               host_w_ready,
    input w_t                 host_w
);

  localparam int unsigned ClientBit = $bits(host_aw.id) - 1;
  localparam int unsigned LenW = $bits(host_aw.len);

  typedef logic [CountW-1:0] count_t;
  typedef logic [LenW-1:0] len_t;

  typedef struct packed {
    logic client;
    len_t len;
  } burst_t;

  typedef struct packed {
    logic client;
    w_t   beat;
  } sent_t;

  // AW and W events at the client side, at most one of each per cycle
  logic aw_in;
  logic aw_client;
  aw_t  aw_in_data;
  logic w_in;
  logic w_client;
  w_t   w_in_data;
  logic aw_out;
  logic w_out;

  always_comb begin
    aw_in = 1'b0;
    aw_client = 1'b0;
    aw_in_data = client_aw[0];
    w_in = 1'b0;
    w_client = 1'b0;
    w_in_data = client_w[0];
    for (int client = Clients - 1; client >= 0; client--) begin
      if (client_aw_valid[client] && client_aw_ready[client]) begin
        aw_in = 1'b1;
        aw_client = client[0];
        aw_in_data = client_aw[client];
      end
      if (client_w_valid[client] && client_w_ready[client]) begin
        w_in = 1'b1;
        w_client = client[0];
        w_in_data = client_w[client];
      end
    end
  end

  assign aw_out = host_aw_valid && host_aw_ready;
  assign w_out  = host_w_valid && host_w_ready;

  // Three queues: AW bursts not yet on the host AW channel, AW bursts whose
  // data has not been taken from the client, and beats taken but not yet on
  // the host W channel
  burst_t host_aw_queue  [QueueDepth];
  count_t host_aw_count;
  burst_t client_w_queue [QueueDepth];
  count_t client_w_count;
  burst_t host_w_queue   [QueueDepth];
  count_t host_w_count;
  sent_t  beat_queue     [QueueDepth];
  count_t beat_count;
  len_t   client_beat;

  burst_t aw_burst;
  sent_t  w_sent;

  assign aw_burst = '{client: aw_client, len: aw_in_data.len};
  assign w_sent   = '{client: w_client, beat: w_in_data};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_aw_count  <= '0;
      client_w_count <= '0;
      host_w_count   <= '0;
      beat_count     <= '0;
      client_beat    <= '0;
    end else begin
      host_aw_count <= host_aw_count + count_t'(aw_in) - count_t'(aw_out);
      if (aw_out) begin
        for (int entry = 0; entry + 1 < int'(QueueDepth); entry++) begin
          host_aw_queue[entry] <= host_aw_queue[entry+1];
        end
      end
      if (aw_in) host_aw_queue[host_aw_count-count_t'(aw_out)] <= aw_burst;

      client_w_count <= client_w_count + count_t'(aw_in) - count_t'(w_in && w_in_data.last);
      if (w_in && w_in_data.last) begin
        for (int entry = 0; entry + 1 < int'(QueueDepth); entry++) begin
          client_w_queue[entry] <= client_w_queue[entry+1];
        end
      end
      if (aw_in) client_w_queue[client_w_count-count_t'(w_in&&w_in_data.last)] <= aw_burst;
      if (w_in) client_beat <= w_in_data.last ? '0 : client_beat + 1'b1;

      host_w_count <= host_w_count + count_t'(aw_in) - count_t'(w_out && host_w.last);
      if (w_out && host_w.last) begin
        for (int entry = 0; entry + 1 < int'(QueueDepth); entry++) begin
          host_w_queue[entry] <= host_w_queue[entry+1];
        end
      end
      if (aw_in) host_w_queue[host_w_count-count_t'(w_out&&host_w.last)] <= aw_burst;

      beat_count <= beat_count + count_t'(w_in) - count_t'(w_out);
      if (w_out) begin
        for (int entry = 0; entry + 1 < int'(QueueDepth); entry++) begin
          beat_queue[entry] <= beat_queue[entry+1];
        end
      end
      if (w_in) beat_queue[beat_count-count_t'(w_out)] <= w_sent;
    end
  end

  // Contract of the clients: a burst has len + 1 beats with last on the final
  // one, and a client sends no data for a burst it has not requested
  logic w_contract;
  logic fits;

  always_comb begin
    w_contract = 1'b1;
    for (int client = 0; client < int'(Clients); client++) begin
      if (client_w_valid[client] && client_w_ready[client] && client_w_count != '0 &&
          client_w_queue[0].client == client[0] &&
          client_w[client].last != (client_beat == client_w_queue[0].len)) begin
        w_contract = 1'b0;
      end
    end
  end

  assign fits = 32'(host_aw_count) < QueueDepth && 32'(client_w_count) < QueueDepth &&
      32'(host_w_count) < QueueDepth && 32'(beat_count) < QueueDepth;

`ifdef FORMAL
  assume property (@(posedge clk) !rst_n || w_contract);
`else
  assert property (@(posedge clk) disable iff (!rst_n) w_contract)
  else $error("client W burst does not match its AW length");
`endif

  // Queues of the checker stay inside their depth
  assert property (@(posedge clk) !rst_n || fits);

  // AW leaves whole and in order
  logic aw_ok;
  assign aw_ok = host_aw_count != '0 && host_aw.id[ClientBit] == host_aw_queue[0].client &&
      host_aw.len == host_aw_queue[0].len;
  assert property (@(posedge clk) !rst_n || !aw_out || aw_ok);

  // Data is taken from the client whose AW is oldest
  logic w_in_ok;
  assign w_in_ok = client_w_count != '0 && w_client == client_w_queue[0].client;
  assert property (@(posedge clk) !rst_n || !w_in || w_in_ok);

  // Host beats are the client beats, once each and in order, and a burst is
  // never interleaved with another
  logic w_out_ok;
  assign w_out_ok = beat_count != '0 && host_w == beat_queue[0].beat &&
      host_w_count != '0 && beat_queue[0].client == host_w_queue[0].client;
  assert property (@(posedge clk) !rst_n || !w_out || w_out_ok);

`ifndef FORMAL
  assert property (@(posedge clk) disable iff (!rst_n) fits)
  else $error("write order checker queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n) aw_out |-> aw_ok)
  else $error("host AW out of order or changed");
  assert property (@(posedge clk) disable iff (!rst_n) w_in |-> w_in_ok)
  else $error("W taken from client %0d out of AW order", w_client);
  assert property (@(posedge clk) disable iff (!rst_n) w_out |-> w_out_ok)
  else $error("host W beat lost, duplicated, reordered or interleaved");
`endif

endmodule
