// Write order of the host AXI mux: W bursts leave in AW order, whole, with
// every client beat sent exactly once and in order, and W does not wait for
// the host's AWREADY
module cbg_axi_mux_check #(
    parameter type aw_t = cbg_pkg::haxi_aw_t,
    parameter type w_t = cbg_pkg::haxi_w_t,
    parameter int unsigned QueueDepth = 8,
    parameter int unsigned WaitBound = 2,
    parameter bit Wired = 1'b0,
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
    aw_t  aw;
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

  // A burst joins the write order when its client's AW is taken or when the
  // host is first offered its AW, whichever comes first. The wired mux offers
  // an AW to the host before the client sees AWREADY, and the registered one
  // takes it from the client before the host sees it. The other side's event
  // is matched against the pending queue later.
  logic   aw_announced;
  logic   aw_announce;
  burst_t host_burst;
  aw_t    announced_aw;

  assign aw_announce = host_aw_valid && !aw_announced;
  always_comb begin
    host_burst = '{client: host_aw.id[ClientBit], aw: host_aw};
    host_burst.aw.id[ClientBit] = 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) aw_announced <= 1'b0;
    else aw_announced <= host_aw_valid && !host_aw_ready;
  end

  always_ff @(posedge clk) begin
    if (aw_announce) announced_aw <= host_aw;
  end

  // Queues: AW events of one side not yet seen on the other, bursts whose
  // data has not been taken from the client, bursts whose last beat has not
  // left on the host W channel, and beats taken but not yet on the host W
  // channel
  burst_t pending_queue  [QueueDepth];
  count_t pending_count;
  logic   host_leads;
  burst_t client_w_queue [QueueDepth];
  count_t client_w_count;
  burst_t host_w_queue   [QueueDepth];
  count_t host_w_count;
  sent_t  beat_queue     [QueueDepth];
  count_t beat_count;
  len_t   client_beat;

  burst_t aw_burst;
  sent_t  w_sent;

  always_comb begin
    aw_burst = '{client: aw_client, aw: aw_in_data};
    aw_burst.aw.id[ClientBit] = 1'b0;
  end
  assign w_sent = '{client: w_client, beat: w_in_data};

  logic   client_ahead;
  logic   host_ahead;
  logic   commit;
  burst_t commit_burst;
  logic   pending_push;
  logic   pending_pop;
  burst_t pending_in;
  logic   aw_match;
  burst_t match_expect;
  burst_t match_actual;

  assign client_ahead = pending_count != '0 && !host_leads;
  assign host_ahead = pending_count != '0 && host_leads;
  assign commit = (aw_in && !host_ahead) || (aw_announce && !client_ahead);
  assign commit_burst = (aw_in && !host_ahead) ? aw_burst : host_burst;

  // Pending queue
  assign pending_pop = (aw_announce && client_ahead) || (aw_in && host_ahead);
  assign pending_push = (aw_in && !host_ahead && !(pending_count == '0 && aw_announce)) ||
      (aw_announce && !client_ahead && !(pending_count == '0 && aw_in));
  assign pending_in = (aw_in && !host_ahead) ? aw_burst : host_burst;

  // Both sides must name the same client and AW for a burst
  assign aw_match = pending_pop || (aw_in && aw_announce && pending_count == '0);
  assign match_expect = pending_pop ? pending_queue[0] : aw_burst;
  assign match_actual = (aw_in && host_ahead) ? aw_burst : host_burst;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_count  <= '0;
      host_leads     <= 1'b0;
      client_w_count <= '0;
      host_w_count   <= '0;
      beat_count     <= '0;
      client_beat    <= '0;
    end else begin
      pending_count <= pending_count + count_t'(pending_push) - count_t'(pending_pop);
      if (pending_pop) begin
        for (int entry = 0; entry + 1 < int'(QueueDepth); entry++) begin
          pending_queue[entry] <= pending_queue[entry+1];
        end
      end
      if (pending_push) begin
        pending_queue[pending_count-count_t'(pending_pop)] <= pending_in;
        host_leads <= !(aw_in && !host_ahead);
      end

      client_w_count <= client_w_count + count_t'(commit) - count_t'(w_in && w_in_data.last);
      if (w_in && w_in_data.last) begin
        for (int entry = 0; entry + 1 < int'(QueueDepth); entry++) begin
          client_w_queue[entry] <= client_w_queue[entry+1];
        end
      end
      if (commit) client_w_queue[client_w_count-count_t'(w_in&&w_in_data.last)] <= commit_burst;
      if (w_in) client_beat <= w_in_data.last ? '0 : client_beat + 1'b1;

      host_w_count <= host_w_count + count_t'(commit) - count_t'(w_out && host_w.last);
      if (w_out && host_w.last) begin
        for (int entry = 0; entry + 1 < int'(QueueDepth); entry++) begin
          host_w_queue[entry] <= host_w_queue[entry+1];
        end
      end
      if (commit) host_w_queue[host_w_count-count_t'(w_out&&host_w.last)] <= commit_burst;

      // A wired mux passes a beat to the host in the cycle it takes it
      beat_count <= beat_count + count_t'(w_in) - count_t'(w_out);
      if (w_out && beat_count != '0) begin
        for (int entry = 0; entry + 1 < int'(QueueDepth); entry++) begin
          beat_queue[entry] <= beat_queue[entry+1];
        end
      end
      if (w_in && !(w_out && beat_count == '0)) beat_queue[beat_count-count_t'(w_out)] <= w_sent;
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
          client_w[client].last != (client_beat == client_w_queue[0].aw.len)) begin
        w_contract = 1'b0;
      end
    end
  end

  assign fits = 32'(pending_count) < QueueDepth && 32'(client_w_count) < QueueDepth &&
      32'(host_w_count) < QueueDepth && 32'(beat_count) < QueueDepth;

  // Clients hold AW and W until they are taken. A wired mux passes both to
  // the host, so only then is this needed for the host side to hold.
  logic [Clients-1:0] client_aw_waiting;
  aw_t                client_aw_held    [Clients];
  logic [Clients-1:0] client_w_waiting;
  w_t                 client_w_held     [Clients];
  logic               hold_contract;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      client_aw_waiting <= '0;
      client_w_waiting  <= '0;
    end else begin
      client_aw_waiting <= client_aw_valid & ~client_aw_ready;
      client_w_waiting  <= client_w_valid & ~client_w_ready;
    end
  end

  always_ff @(posedge clk) begin
    for (int client = 0; client < int'(Clients); client++) begin
      client_aw_held[client] <= client_aw[client];
      client_w_held[client]  <= client_w[client];
    end
  end

  always_comb begin
    hold_contract = 1'b1;
    for (int client = 0; client < int'(Clients); client++) begin
      if (client_aw_waiting[client] &&
          !(client_aw_valid[client] && client_aw[client] == client_aw_held[client])) begin
        hold_contract = 1'b0;
      end
      if (client_w_waiting[client] &&
          !(client_w_valid[client] && client_w[client] == client_w_held[client])) begin
        hold_contract = 1'b0;
      end
    end
  end

`ifdef FORMAL
  assume property (@(posedge clk) !rst_n || w_contract);
  assume property (@(posedge clk) !rst_n || !Wired || hold_contract);
`else
  assert property (@(posedge clk) disable iff (!rst_n) w_contract)
  else $error("client W burst does not match its AW length");
  assert property (@(posedge clk) disable iff (!rst_n) hold_contract)
  else $error("client AW or W withdrawn or changed before it was taken");
`endif

  // Queues of the checker stay inside their depth
  assert property (@(posedge clk) !rst_n || fits);

  // AW leaves whole and in order, and only a wired mux offers it to the host
  // before the client's handshake
  logic aw_ok;
  assign aw_ok = (!aw_match || match_expect == match_actual) &&
      (Wired || !aw_announce || client_ahead || aw_in);
  assert property (@(posedge clk) !rst_n || aw_ok);

  // The host AW and W channels hold until taken
  logic host_w_waiting;
  w_t   host_w_held;
  logic host_hold_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) host_w_waiting <= 1'b0;
    else host_w_waiting <= host_w_valid && !host_w_ready;
  end

  always_ff @(posedge clk) host_w_held <= host_w;

  assign host_hold_ok = (!aw_announced || (host_aw_valid && host_aw == announced_aw)) &&
      (!host_w_waiting || (host_w_valid && host_w == host_w_held));
  assert property (@(posedge clk) !rst_n || host_hold_ok);

  // Data is taken from the client whose AW is oldest
  logic w_in_ok;
  assign w_in_ok = client_w_count != '0 && w_client == client_w_queue[0].client;
  assert property (@(posedge clk) !rst_n || !w_in || w_in_ok);

  // Host beats are the client beats, once each and in order, and a burst is
  // never interleaved with another
  logic  w_out_ok;
  sent_t beat_head;

  assign beat_head = (beat_count != '0) ? beat_queue[0] : w_sent;
  assign w_out_ok = (beat_count != '0 || w_in) && host_w == beat_head.beat &&
      host_w_count != '0 && beat_head.client == host_w_queue[0].client;
  assert property (@(posedge clk) !rst_n || !w_out || w_out_ok);

  // W does not wait for AWREADY. While the client of the oldest burst without
  // its last beat offers data, the host W channel is empty for fewer than
  // WaitBound cycles in a row, whatever the host does with AWREADY.
  localparam int unsigned WaitW = $clog2(WaitBound + 1);

  logic             w_starved;
  logic [WaitW-1:0] starved_cycles;
  logic             w_wait_ok;

  assign w_starved = !host_w_valid && client_w_count != '0 &&
      client_w_valid[client_w_queue[0].client];
  assign w_wait_ok = 32'(starved_cycles) < WaitBound;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) starved_cycles <= '0;
    else if (!w_starved) starved_cycles <= '0;
    else if (w_wait_ok) starved_cycles <= starved_cycles + 1'b1;
  end

  assert property (@(posedge clk) !rst_n || w_wait_ok);

`ifndef FORMAL
  assert property (@(posedge clk) disable iff (!rst_n) fits)
  else $error("write order checker queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n) aw_ok)
  else $error("host AW out of order, changed or ahead of its client");
  assert property (@(posedge clk) disable iff (!rst_n) host_hold_ok)
  else $error("host AW or W withdrawn or changed before it was taken");
  assert property (@(posedge clk) disable iff (!rst_n) w_in |-> w_in_ok)
  else $error("W taken from client %0d out of AW order", w_client);
  assert property (@(posedge clk) disable iff (!rst_n) w_out |-> w_out_ok)
  else $error("host W beat lost, duplicated, reordered or interleaved");
  assert property (@(posedge clk) disable iff (!rst_n) w_wait_ok)
  else $error("host W held back for %0d cycles while client data waits", starved_cycles);
`endif

endmodule
