// Two read and two write clients through the host AXI mux to a host memory
// model that answers out of order across IDs, with back-pressure everywhere.
// The host can hold AWREADY until it sees write data, WREADY until AWVALID,
// or both. Client 0's read beats outstanding are counted here as well and
// checked against the mux's limit.
module tb_axi_mux_check #(
    parameter int unsigned Bursts = 400,
    parameter bit HostRegs = 1'b1,
    parameter int unsigned ReadBeatLimit = 0
) (
    input  logic       clk,
    input  logic       rst_n,
    input  logic       enable,
    input  int         seed,
    input  int         ready_percent,
    input  logic [1:0] host_mode,
    input  logic       long_reads,
    output logic       done
);

  import cbg_pkg::*;

  localparam int unsigned Clients = 2;
  localparam int unsigned DataWidth = $bits(line_t);

  typedef line_t data_t;

  typedef struct {
    int unsigned client;
    haxi_id_t    id;
    host_addr_t  addr;
    int unsigned len;
  } burst_t;

  logic     [Clients-1:0] client_ar_valid;
  logic     [Clients-1:0] client_ar_ready;
  haxi_ar_t               client_ar       [Clients];
  logic     [Clients-1:0] client_r_valid;
  logic     [Clients-1:0] client_r_ready;
  haxi_r_t                client_r;
  logic     [Clients-1:0] client_aw_valid;
  logic     [Clients-1:0] client_aw_ready;
  haxi_aw_t               client_aw       [Clients];
  logic     [Clients-1:0] client_w_valid;
  logic     [Clients-1:0] client_w_ready;
  haxi_w_t                client_w        [Clients];
  logic     [Clients-1:0] client_b_valid;
  logic     [Clients-1:0] client_b_ready;
  haxi_b_t                client_b;
  logic                   host_ar_valid;
  logic                   host_ar_ready;
  haxi_ar_t               host_ar;
  logic                   host_r_valid;
  logic                   host_r_ready;
  haxi_r_t                host_r;
  logic                   host_aw_valid;
  logic                   host_aw_ready;
  haxi_aw_t               host_aw;
  logic                   host_w_valid;
  logic                   host_w_ready;
  haxi_w_t                host_w;
  logic                   host_b_valid;
  logic                   host_b_ready;
  haxi_b_t                host_b;

  cbg_host_axi_mux #(
      .HostRegs     (HostRegs),
      .ReadBeatLimit(ReadBeatLimit)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .client_ar_valid(client_ar_valid),
      .client_ar_ready(client_ar_ready),
      .client_ar      (client_ar),
      .client_r_valid (client_r_valid),
      .client_r_ready (client_r_ready),
      .client_r       (client_r),
      .client_aw_valid(client_aw_valid),
      .client_aw_ready(client_aw_ready),
      .client_aw      (client_aw),
      .client_w_valid (client_w_valid),
      .client_w_ready (client_w_ready),
      .client_w       (client_w),
      .client_b_valid (client_b_valid),
      .client_b_ready (client_b_ready),
      .client_b       (client_b),
      .host_ar_valid  (host_ar_valid),
      .host_ar_ready  (host_ar_ready),
      .host_ar        (host_ar),
      .host_r_valid   (host_r_valid),
      .host_r_ready   (host_r_ready),
      .host_r         (host_r),
      .host_aw_valid  (host_aw_valid),
      .host_aw_ready  (host_aw_ready),
      .host_aw        (host_aw),
      .host_w_valid   (host_w_valid),
      .host_w_ready   (host_w_ready),
      .host_w         (host_w),
      .host_b_valid   (host_b_valid),
      .host_b_ready   (host_b_ready),
      .host_b         (host_b)
  );

  // Write order, AW payloads, beat data and W lead over AWREADY
  cbg_axi_mux_check #(
      .aw_t      (haxi_aw_t),
      .w_t       (haxi_w_t),
      .QueueDepth(16),
      .Wired     (!HostRegs)
  ) u_check (
      .clk            (clk),
      .rst_n          (rst_n),
      .client_aw_valid(client_aw_valid),
      .client_aw_ready(client_aw_ready),
      .client_aw      (client_aw),
      .client_w_valid (client_w_valid),
      .client_w_ready (client_w_ready),
      .client_w       (client_w),
      .host_aw_valid  (host_aw_valid),
      .host_aw_ready  (host_aw_ready),
      .host_aw        (host_aw),
      .host_w_valid   (host_w_valid),
      .host_w_ready   (host_w_ready),
      .host_w         (host_w)
  );

  // Beat data from the address, the beat and, for writes, the client
  function automatic data_t beat_data(input host_addr_t addr, input int unsigned beat,
                                      input int unsigned salt);
    data_t value;
    logic [31:0] word;
    word = addr[31:0] ^ {addr[63:32]} ^ (beat * 32'h9e37_79b9) ^ (salt * 32'h85eb_ca6b);
    for (int part = 0; part < int'(DataWidth / 32); part++) begin
      word = word ^ (word << 13);
      word = word ^ (word >> 17);
      word = word ^ (word << 5);
      value[part*32+:32] = word;
    end
    return value;
  endfunction

  function automatic bit chance(input int percent);
    return int'($urandom_range(99)) < percent;
  endfunction

  // Fire flags from the last clock edge, written by the monitor only
  logic        [Clients-1:0] ar_fired;
  logic        [Clients-1:0] aw_fired;
  logic        [Clients-1:0] w_fired;
  logic                      host_r_fired;
  logic                      host_b_fired;

  // Client expectations
  burst_t                    read_expect      [Clients] [128] [$];
  burst_t                    write_expect     [Clients] [128] [$];
  burst_t                    write_data_plan  [Clients] [  $];
  int unsigned               read_beat        [Clients] [128];
  int unsigned               write_beat       [Clients];
  int                        reads_issued     [Clients];
  int                        writes_issued    [Clients];
  int                        reads_done;
  int                        writes_done;

  // Client 0 read beats outstanding, the most seen, and the cycles in which
  // its waiting read did not fit
  int                        read_beats;
  int                        read_beats_most;
  int                        read_held_cycles;

  // Host model state
  burst_t                    host_reads       [      $];
  burst_t                    host_writes      [      $];
  haxi_w_t                   host_beats       [      $];
  burst_t                    host_responses   [      $];
  int                        host_read_pick;
  int unsigned               host_read_beat;

  // Client stimulus
  initial begin
    client_ar_valid = '0;
    client_aw_valid = '0;
    client_w_valid = '0;
    client_r_ready = '0;
    client_b_ready = '0;
    host_ar_ready = 1'b0;
    host_aw_ready = 1'b0;
    host_w_ready = 1'b0;
    host_r_valid = 1'b0;
    host_b_valid = 1'b0;
    host_r = '0;
    host_b = '0;
    foreach (client_ar[client]) client_ar[client] = '0;
    foreach (client_aw[client]) client_aw[client] = '0;
    foreach (client_w[client]) client_w[client] = '0;
    foreach (reads_issued[client]) reads_issued[client] = 0;
    foreach (writes_issued[client]) writes_issued[client] = 0;
    foreach (write_beat[client]) write_beat[client] = 0;
    host_read_pick = -1;
    host_read_beat = 0;
    done = 1'b0;
    wait (enable);
    void'($urandom(seed));
    while (reads_done < int'(Bursts * Clients) || writes_done < int'(Bursts * Clients)) begin
      @(negedge clk);

      for (int client = 0; client < int'(Clients); client++) begin
        // Read requests
        if (ar_fired[client]) client_ar_valid[client] = 1'b0;
        if (!client_ar_valid[client] && reads_issued[client] < int'(Bursts) && chance(40)) begin
          burst_t burst;
          burst.client = client;
          burst.id = haxi_id_t'($urandom);
          burst.addr = {$urandom, 26'($urandom), 6'b0};
          burst.len = (client == 0 && long_reads) ? 3 : $urandom_range(3);
          client_ar[client] = '{id: burst.id, addr: burst.addr, len: 8'(burst.len)};
          client_ar_valid[client] = 1'b1;
          burst.id[7] = 1'b0;
          read_expect[client][burst.id[6:0]].push_back(burst);
          reads_issued[client]++;
        end

        // Write requests and their data
        if (aw_fired[client]) client_aw_valid[client] = 1'b0;
        if (!client_aw_valid[client] && writes_issued[client] < int'(Bursts) && chance(40)) begin
          burst_t burst;
          burst.client = client;
          burst.id = haxi_id_t'($urandom);
          burst.addr = {$urandom, 26'($urandom), 6'b0};
          burst.len = $urandom_range(3);
          client_aw[client] = '{id: burst.id, addr: burst.addr, len: 8'(burst.len)};
          client_aw_valid[client] = 1'b1;
          burst.id[7] = 1'b0;
          write_expect[client][burst.id[6:0]].push_back(burst);
          write_data_plan[client].push_back(burst);
          writes_issued[client]++;
        end
        if (w_fired[client]) begin
          client_w_valid[client] = 1'b0;
          if (client_w[client].last) begin
            void'(write_data_plan[client].pop_front());
            write_beat[client] = 0;
          end else begin
            write_beat[client]++;
          end
        end
        if (!client_w_valid[client] && write_data_plan[client].size() != 0 && chance(70)) begin
          automatic burst_t burst = write_data_plan[client][0];
          client_w[client].data  = beat_data(burst.addr, write_beat[client], client + 1);
          client_w[client].strb  = '1;
          client_w[client].last  = write_beat[client] == burst.len;
          client_w_valid[client] = 1'b1;
        end

        client_r_ready[client] = chance(ready_percent);
        client_b_ready[client] = chance(ready_percent);
      end

      // Host read data, one burst at a time in random order across IDs
      if (host_r_fired) begin
        host_r_valid = 1'b0;
        if (host_r.last) begin
          host_reads.delete(host_read_pick);
          host_read_pick = -1;
          host_read_beat = 0;
        end else begin
          host_read_beat++;
        end
      end
      if (host_read_pick < 0 && host_reads.size() != 0) begin
        automatic int pick = $urandom_range(host_reads.size() - 1);
        // The oldest burst of that ID goes first
        for (int older = 0; older < pick; older++) begin
          if (host_reads[older].id == host_reads[pick].id) begin
            pick = older;
            break;
          end
        end
        host_read_pick = pick;
      end
      if (!host_r_valid && host_read_pick >= 0 && chance(ready_percent)) begin
        automatic burst_t burst = host_reads[host_read_pick];
        host_r.id = burst.id;
        host_r.data = beat_data(burst.addr, host_read_beat, 0);
        host_r.resp = 2'(host_read_beat);
        host_r.last = host_read_beat == burst.len;
        host_r_valid = 1'b1;
      end

      // Host write responses in random order across IDs
      if (host_b_fired) host_b_valid = 1'b0;
      if (!host_b_valid && host_responses.size() != 0 && chance(ready_percent)) begin
        automatic int pick = $urandom_range(host_responses.size() - 1);
        for (int older = 0; older < pick; older++) begin
          if (host_responses[older].id == host_responses[pick].id) begin
            pick = older;
            break;
          end
        end
        host_b.id   = host_responses[pick].id;
        host_b.resp = 2'(host_responses[pick].len);
        host_responses.delete(pick);
        host_b_valid = 1'b1;
      end

      // Host readies, after the mux outputs have settled
      #1;
      host_ar_ready = chance(ready_percent);
      host_aw_ready = chance(ready_percent) &&
          (!host_mode[0] || host_w_valid || host_beats.size() != 0);
      host_w_ready = chance(ready_percent) &&
          (!host_mode[1] || host_aw_valid || host_writes.size() != 0);
    end
    @(negedge clk);
    client_r_ready = '0;
    client_b_ready = '0;
    if (ReadBeatLimit != 0) begin
      if (read_beats_most != int'(ReadBeatLimit))
        $error(
            "client 0 read beats reached %0d, never their limit of %0d",
            read_beats_most,
            ReadBeatLimit
        );
      if (read_held_cycles == 0) $error("client 0 read never held at its beat limit");
    end
    done = 1'b1;
  end

  // No response is taken in reset or at the first edge after it, and with
  // host registers the channels are open from the second edge on. The first
  // edge of the simulation is skipped, because the reset flops start from a
  // random value and are only cleared then.
  int edges_out_of_reset = 0;
  int edges_in_reset = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      edges_out_of_reset <= 0;
      edges_in_reset <= edges_in_reset + 1;
      if (edges_in_reset > 0 && (host_r_ready || host_b_ready))
        $error("mux takes a host response in reset");
    end else begin
      if (edges_out_of_reset < 2) edges_out_of_reset <= edges_out_of_reset + 1;
      if (edges_out_of_reset == 0 && (host_r_ready || host_b_ready))
        $error("mux takes a host response at the first edge after reset");
      if (HostRegs && edges_out_of_reset == 1 && !(host_r_ready && host_b_ready))
        $error("mux host channels not open at the second edge after reset");
    end
  end

  // Monitor
  always @(posedge clk) begin
    if (!rst_n) begin
      ar_fired = '0;
      aw_fired = '0;
      w_fired = '0;
      host_r_fired = 1'b0;
      host_b_fired = 1'b0;
      reads_done = 0;
      writes_done = 0;
      read_beats = 0;
      read_beats_most = 0;
      read_held_cycles = 0;
      host_beats.delete();
      foreach (read_beat[client, id]) read_beat[client][id] = 0;
    end else if (enable && !done) begin
      ar_fired = client_ar_valid & client_ar_ready;
      aw_fired = client_aw_valid & client_aw_ready;
      w_fired = client_w_valid & client_w_ready;
      host_r_fired = host_r_valid && host_r_ready;
      host_b_fired = host_b_valid && host_b_ready;

      // Client 0 read beat limit
      if (ReadBeatLimit != 0) begin
        if (client_ar_valid[0] && !client_ar_ready[0] &&
            read_beats + int'(client_ar[0].len) + 1 > int'(ReadBeatLimit))
          read_held_cycles++;
        if (ar_fired[0]) read_beats += int'(client_ar[0].len) + 1;
        if (client_r_valid[0] && client_r_ready[0]) read_beats--;
        if (read_beats > int'(ReadBeatLimit))
          $error("client 0 has %0d read beats outstanding, limit %0d", read_beats, ReadBeatLimit);
        if (read_beats < 0) $error("client 0 got more read beats than it asked for");
        if (read_beats > read_beats_most) read_beats_most = read_beats;
      end

      // Host side requests carry the client in ID bit 7
      if (host_ar_valid && host_ar_ready) begin
        burst_t burst;
        burst.client = host_ar.id[7];
        burst.id = host_ar.id;
        burst.addr = host_ar.addr;
        burst.len = host_ar.len;
        host_reads.push_back(burst);
      end
      if (host_aw_valid && host_aw_ready) begin
        burst_t burst;
        burst.client = host_aw.id[7];
        burst.id = host_aw.id;
        burst.addr = host_aw.addr;
        burst.len = host_aw.len;
        host_writes.push_back(burst);
      end

      // The checker above owns the W order, so the host only pairs beats
      // with bursts here to answer them. A beat can reach the host ahead of
      // its AW, so beats wait for their AW.
      if (host_w_valid && host_w_ready) host_beats.push_back(host_w);
      while (host_writes.size() != 0 && host_beats.size() != 0) begin
        automatic haxi_w_t beat = host_beats.pop_front();
        if (beat.last) begin
          // The length rides back in resp so that the client can check B order
          host_responses.push_back(host_writes.pop_front());
        end
      end

      // Read data back at the clients
      if (!$onehot0(client_r_valid)) $error("mux R valid to two clients");
      for (int client = 0; client < int'(Clients); client++) begin
        if (client_r_valid[client] && client_r_ready[client]) begin
          automatic int unsigned id = client_r.id[6:0];
          if (client_r.id[7] !== 1'b0) $error("mux R id bit 7 not cleared");
          if (read_expect[client][id].size() == 0) begin
            $error("mux R beat to client %0d for id %0d with nothing outstanding", client, id);
          end else begin
            automatic burst_t burst = read_expect[client][id][0];
            if (client_r.data !== beat_data(burst.addr, read_beat[client][id], 0))
              $error(
                  "mux R data wrong for client %0d id %0d beat %0d",
                  client,
                  id,
                  read_beat[client][id]
              );
            if (client_r.last != (read_beat[client][id] == burst.len))
              $error("mux R last wrong for client %0d id %0d", client, id);
            if (client_r.last) begin
              void'(read_expect[client][id].pop_front());
              read_beat[client][id] = 0;
              reads_done++;
            end else begin
              read_beat[client][id]++;
            end
          end
        end
        if (client_b_valid[client] && client_b_ready[client]) begin
          automatic int unsigned id = client_b.id[6:0];
          if (client_b.id[7] !== 1'b0) $error("mux B id bit 7 not cleared");
          if (write_expect[client][id].size() == 0) begin
            $error("mux B to client %0d for id %0d with nothing outstanding", client, id);
          end else begin
            if (32'(client_b.resp) != (write_expect[client][id][0].len & 3))
              $error("mux B for client %0d id %0d out of order", client, id);
            void'(write_expect[client][id].pop_front());
            writes_done++;
          end
        end
      end
    end
  end

endmodule
