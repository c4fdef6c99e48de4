// Two read and two write clients through the host AXI mux to a host memory
// model, with back-pressure everywhere. The host answers out of order across
// IDs, or after a set latency, in order or with the first beat of each read on
// time. It can hold AWREADY until it sees write data, WREADY until AWVALID, or
// both. Client 0's read room is checked every cycle against a model of the
// latency estimate and read beat bound of the Host DMA section of the
// interface specification, built from that text at the mux's host pins.
module tb_axi_mux_check #(
    parameter int unsigned Bursts = 400,
    parameter bit HostRegs = 1'b1,
    parameter int unsigned ReadBeatLimit = 0,
    parameter int unsigned ReadBeatFloor = 64,
    parameter int unsigned ReadBeatSlack = 32
) (
    input  logic       clk,
    input  logic       rst_n,
    input  logic       enable,
    input  int         seed,
    input  int         ready_percent,
    input  logic [1:0] host_mode,
    input  logic       long_reads,
    input  logic       mid_reset,
    output logic       done
);

  import cbg_pkg::*;

  localparam int unsigned Clients = 2;
  localparam int unsigned DataWidth = $bits(line_t);
  localparam int unsigned AxiBurstBeats = 256;
  localparam int unsigned RoomWidth = $clog2(
      ((ReadBeatLimit != 0) ? ReadBeatLimit : AxiBurstBeats) + 1
  );
  localparam bit Bounded = ReadBeatLimit != 0;
  localparam int unsigned ClientIds = 128;

  // The specification's numbers in the mux's terms: the largest sample is
  // the limit less the slack, and the gain is 1/8. The estimate starts at 0,
  // so the bound starts at the floor.
  localparam int unsigned LatencyCap = ReadBeatLimit - ReadBeatSlack;
  localparam int unsigned GainDivisor = 8;

  localparam int unsigned MaxPhases = 3;
  localparam int unsigned Resets = 2;

  // Client 0 puts most reads on a few IDs, so that a read often meets an
  // earlier one on its ID, and never more than two on one ID
  localparam int unsigned BusyIds = 8;
  localparam int unsigned IdReads = 2;

  typedef line_t data_t;

  typedef struct {
    int unsigned client;
    haxi_id_t    id;
    host_addr_t  addr;
    int unsigned len;
    longint      due;
    int unsigned beat;
  } burst_t;

  logic                     dut_rst_n;
  logic                     local_reset;
  logic     [  Clients-1:0] client_ar_valid;
  logic     [  Clients-1:0] client_ar_ready;
  haxi_ar_t                 client_ar       [Clients];
  logic     [  Clients-1:0] client_r_valid;
  logic     [  Clients-1:0] client_r_ready;
  haxi_r_t                  client_r;
  logic     [RoomWidth-1:0] client_ar_room;
  logic     [  Clients-1:0] client_aw_valid;
  logic     [  Clients-1:0] client_aw_ready;
  haxi_aw_t                 client_aw       [Clients];
  logic     [  Clients-1:0] client_w_valid;
  logic     [  Clients-1:0] client_w_ready;
  haxi_w_t                  client_w        [Clients];
  logic     [  Clients-1:0] client_b_valid;
  logic     [  Clients-1:0] client_b_ready;
  haxi_b_t                  client_b;
  logic                     host_ar_valid;
  logic                     host_ar_ready;
  haxi_ar_t                 host_ar;
  logic                     host_r_valid;
  logic                     host_r_ready;
  haxi_r_t                  host_r;
  logic                     host_aw_valid;
  logic                     host_aw_ready;
  haxi_aw_t                 host_aw;
  logic                     host_w_valid;
  logic                     host_w_ready;
  haxi_w_t                  host_w;
  logic                     host_b_valid;
  logic                     host_b_ready;
  haxi_b_t                  host_b;

  assign dut_rst_n = rst_n && !local_reset;

  cbg_host_axi_mux #(
      .HostRegs     (HostRegs),
      .ReadBeatLimit(ReadBeatLimit),
      .ReadBeatFloor(ReadBeatFloor),
      .ReadBeatSlack(ReadBeatSlack)
  ) u_dut (
      .clk            (clk),
      .rst_n          (dut_rst_n),
      .client_ar_valid(client_ar_valid),
      .client_ar_ready(client_ar_ready),
      .client_ar      (client_ar),
      .client_r_valid (client_r_valid),
      .client_r_ready (client_r_ready),
      .client_r       (client_r),
      .client_ar_room (client_ar_room),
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
      .rst_n          (dut_rst_n),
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

  function automatic int unsigned at_least(input int unsigned value, input int unsigned low);
    return (value > low) ? value : low;
  endfunction

  function automatic int unsigned at_most(input int unsigned value, input int unsigned high);
    return (value < high) ? value : high;
  endfunction

  // Options
  int unsigned               host_latency;
  int unsigned               switch_latency;
  int unsigned               latency_jitter;
  int unsigned               phase_cycles;
  int unsigned               switch_cycles;
  int unsigned               max_len;
  int unsigned               own_reads;
  int unsigned               other_reads;
  bit                        in_order;
  bit                        pace;
  bit                        room_client;
  bit                        same_id;
  bit                        phased;
  bit                        exact;

  // Fire flags from the last clock edge, written by the monitor only
  logic        [Clients-1:0] ar_fired;
  logic        [Clients-1:0] aw_fired;
  logic        [Clients-1:0] w_fired;
  logic                      host_r_fired;
  logic                      host_b_fired;

  // Client expectations and counts, which survive a reset
  burst_t                    read_expect       [  Clients] [ClientIds] [$];
  burst_t                    write_expect      [  Clients] [ClientIds] [$];
  burst_t                    write_data_plan   [  Clients] [        $];
  int unsigned               read_beat         [  Clients] [ClientIds];
  int unsigned               write_beat        [  Clients];
  int                        reads_issued      [  Clients];
  int                        writes_issued     [  Clients];
  int                        reads_done        [  Clients];
  int                        writes_done       [  Clients];
  bit                        traffic_over;

  // Client 0's read waiting for room, as the DMA unit holds one
  bit                        pending_valid;
  burst_t                    pending_read;

  // Client 0 read beats outstanding at the client side at the start of the
  // cycle, and the cycles in which its waiting read did not fit
  int                        read_beats;
  int                        read_held_cycles;
  int                        room_empty_cycles;

  // Host model state
  burst_t                    host_reads        [        $];
  burst_t                    host_writes       [        $];
  haxi_w_t                   host_beats        [        $];
  burst_t                    host_responses    [        $];
  int                        host_read_pick;
  int unsigned               current_latency;
  int unsigned               pace_hold;
  longint                    cycle = 0;
  int                        resets_done;

  // Model state at the host pins: client 0's beats outstanding, its reads
  // outstanding on each ID, and whether a read beat of any ID was taken in
  // the cycle before
  int                        pin_beats;
  int                        id_reads          [ClientIds];
  bit                        beat_before;

  // Timed read, F and E in use. The bound holds a fall while a read that fits
  // waits, and the unheld bound (E plus the slack, at least the floor, one
  // cycle after E) is what the pins are held to.
  bit                        probe_busy;
  int unsigned               probe_id;
  longint                    probe_start;
  bit                        seeded;
  int unsigned               scaled;
  int unsigned               estimate;
  bit                        estimate_due;
  int unsigned               estimate_next;
  int unsigned               bound;
  int unsigned               unheld_bound;
  int                        samples;

  // Largest unheld bound since each of the last three client 0 read
  // addresses at the pins, newest first
  int unsigned               bound_since       [        3];
  bit                        model_failed;

  // Model statistics, to see what a run exercised
  int                        phase_samples;
  int                        same_id_refusals;
  int                        same_cycle_ends;
  int                        unfit_falls;
  int                        held_falls;
  int                        bound_falls;
  int                        clipped_samples;
  int                        dropped_samples;

  function automatic int unsigned target_of(input int unsigned value);
    return at_least(ReadBeatFloor, value + ReadBeatSlack);
  endfunction

  function automatic int model_room();
    return (int'(bound) > read_beats) ? int'(bound) - read_beats : 0;
  endfunction

  // Like the DMA unit, which puts the two pieces of a task on one data ID,
  // client 0 has at most two reads outstanding on one ID
  function automatic int unsigned client0_id();
    for (int attempt = 0; attempt < 16; attempt++) begin
      automatic int unsigned id;
      if (same_id) id = $urandom_range(1);
      else if (chance(75)) id = $urandom_range(BusyIds - 1);
      else id = $urandom_range(ClientIds - 1);
      if (read_expect[0][id].size() < IdReads) return id;
    end
    for (int id = 0; id < int'(ClientIds); id++) begin
      if (read_expect[0][id].size() < IdReads) return id;
    end
    $fatal(1, "client 0 has no ID left");
    return 0;
  endfunction

  function automatic burst_t new_read(input int unsigned client);
    burst_t burst;
    burst.client = client;
    burst.id = haxi_id_t'($urandom);
    burst.addr = {$urandom, 26'($urandom), 6'b0};
    burst.len = $urandom_range(3);
    if (client == 0) begin
      burst.id[6:0] = 7'(client0_id());
      burst.len = long_reads ? max_len : $urandom_range(max_len);
    end
    burst.due  = 0;
    burst.beat = 0;
    return burst;
  endfunction

  task automatic offer_read(input burst_t burst);
    automatic burst_t expect_burst = burst;
    client_ar[burst.client] = '{id: burst.id, addr: burst.addr, len: 8'(burst.len)};
    client_ar_valid[burst.client] = 1'b1;
    expect_burst.id[7] = 1'b0;
    read_expect[burst.client][expect_burst.id[6:0]].push_back(expect_burst);
    reads_issued[burst.client]++;
  endtask

  task automatic offer_write(input int unsigned client);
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
  endtask

  task automatic offer_write_beat(input int unsigned client);
    automatic burst_t burst = write_data_plan[client][0];
    client_w[client].data  = beat_data(burst.addr, write_beat[client], client + 1);
    client_w[client].strb  = '1;
    client_w[client].last  = write_beat[client] == burst.len;
    client_w_valid[client] = 1'b1;
  endtask

  function automatic bit can_issue(input int unsigned client, input bit write);
    if (traffic_over) return 1'b0;
    if (phased) return 1'b1;
    return (write ? writes_issued[client] : reads_issued[client]) < int'(Bursts);
  endfunction

  function automatic bit drained();
    if (pending_valid) return 1'b0;
    for (int client = 0; client < int'(Clients); client++) begin
      if (reads_done[client] != reads_issued[client]) return 1'b0;
      if (writes_done[client] != writes_issued[client]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // The next read beat of a host with a set latency. A burst waits for
  // every older burst on its ID, and in order for every older burst. A first
  // beat that falls due in this cycle goes first, so a read that has no
  // older read on its ID sees exactly the latency while R is not stalled.
  function automatic int latency_pick();
    bit seen[int];
    int on_time = -1;
    int going = -1;
    int late = -1;
    for (int index = 0; index < host_reads.size(); index++) begin
      automatic int id = int'(host_reads[index].id);
      automatic bit blocked = seen.exists(id) || (in_order && index != 0);
      seen[id] = 1'b1;
      if (blocked || host_reads[index].due > cycle) continue;
      if (host_reads[index].beat == 0 && host_reads[index].due == cycle) begin
        if (on_time < 0) on_time = index;
      end else if (host_reads[index].beat != 0) begin
        if (going < 0) going = index;
      end else if (late < 0) begin
        late = index;
      end
    end
    if (on_time >= 0) return on_time;
    if (going >= 0) return going;
    return late;
  endfunction

  // Reset in mid-traffic. Everything in flight is forgotten, and the clients
  // offer fresh requests in the first cycle after the reset.
  task automatic reset_in_traffic();
    int unsigned held;
    held = $urandom_range(1, 3);
    local_reset = 1'b1;
    for (int client = 0; client < int'(Clients); client++) begin
      for (int id = 0; id < int'(ClientIds); id++) begin
        read_expect[client][id].delete();
        write_expect[client][id].delete();
        read_beat[client][id] = 0;
      end
      write_data_plan[client].delete();
      write_beat[client] = 0;
      reads_issued[client] = reads_done[client];
      writes_issued[client] = writes_done[client];
      client_ar_valid[client] = 1'b0;
      client_aw_valid[client] = 1'b0;
      client_w_valid[client] = 1'b0;
    end
    pending_valid = 1'b0;
    host_reads.delete();
    host_writes.delete();
    host_beats.delete();
    host_responses.delete();
    host_read_pick = -1;
    host_r_valid = 1'b0;
    host_b_valid = 1'b0;
    pace_hold = 0;
    host_ar_ready = 1'b1;
    host_aw_ready = 1'b1;
    host_w_ready = 1'b1;
    repeat (held) @(negedge clk);
    local_reset = 1'b0;
    resets_done++;
    phase_samples = 0;
    for (int client = 0; client < int'(Clients); client++) begin
      automatic burst_t burst = new_read(client);
      // Client 0 reads ID 0, short enough to fit the first room
      if (client == 0) begin
        burst.id[6:0] = 7'd0;
        burst.len = at_most(burst.len, ReadBeatFloor - 1);
      end
      offer_read(burst);
      offer_write(client);
      offer_write_beat(client);
      client_r_ready[client] = 1'b1;
      client_b_ready[client] = 1'b1;
    end
  endtask

  // Settled estimate and bound at the end of a phase. With an exact host
  // every sample that counts is the latency, so both are known; otherwise a
  // sample is never below the latency. The estimate starts at 0 after each
  // reset, so a sample must have counted since the phase began and since the
  // last reset.
  task automatic end_phase(input int phase, input int unsigned latency);
    automatic int unsigned settled = at_most(latency, LatencyCap);
    automatic int unsigned bound_expect = target_of(settled);
    if (phase_samples == 0 || !seeded)
      $error(
          "no sample counted in phase %0d at latency %0d since its start or the last reset",
          phase,
          latency
      );
    $display("phase %0d: latency %0d, %0d samples, estimate %0d, bound %0d, room %0d", phase,
             latency, phase_samples, estimate, bound, client_ar_room);
    if (exact && (estimate != settled || bound != bound_expect))
      $error(
          "phase %0d at latency %0d: estimate %0d and bound %0d, settled values %0d and %0d",
          phase,
          latency,
          estimate,
          bound,
          settled,
          bound_expect
      );
    if (!exact && estimate < settled)
      $error("phase %0d at latency %0d: estimate %0d below the latency", phase, latency, estimate);
    // The mux's own bound shows as its room plus the beats outstanding
    if (exact && client_ar_room != 0 && int'(client_ar_room) + read_beats != int'(bound_expect))
      $error(
          "phase %0d: mux room %0d with %0d beats outstanding, settled bound %0d",
          phase,
          client_ar_room,
          read_beats,
          bound_expect
      );
  endtask

  // Client stimulus and host model
  initial begin
    int unsigned phase_latency[MaxPhases];
    int unsigned phase_length[MaxPhases];
    int phases;
    int phase;
    longint phase_start;
    int reset_after[Resets];
    int reset_wait;
    if (!$value$plusargs("host_latency=%d", host_latency)) host_latency = 0;
    if (!$value$plusargs("switch_latency=%d", switch_latency)) switch_latency = 0;
    if (!$value$plusargs("latency_jitter=%d", latency_jitter)) latency_jitter = 0;
    if (!$value$plusargs("phase_cycles=%d", phase_cycles)) phase_cycles = 3000;
    if (!$value$plusargs("switch_cycles=%d", switch_cycles)) switch_cycles = phase_cycles;
    if (!$value$plusargs("max_len=%d", max_len)) max_len = 3;
    if (!$value$plusargs("own_reads=%d", own_reads)) own_reads = 40;
    if (!$value$plusargs("other_reads=%d", other_reads)) other_reads = 40;
    in_order = $test$plusargs("in_order");
    pace = $test$plusargs("pace");
    room_client = $test$plusargs("room_client");
    same_id = $test$plusargs("same_id");
    phased = host_latency != 0;
    exact = phased && latency_jitter == 0 && ready_percent >= 100;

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
    local_reset = 1'b0;
    foreach (client_ar[client]) client_ar[client] = '0;
    foreach (client_aw[client]) client_aw[client] = '0;
    foreach (client_w[client]) client_w[client] = '0;
    foreach (reads_issued[client]) reads_issued[client] = 0;
    foreach (writes_issued[client]) writes_issued[client] = 0;
    foreach (reads_done[client]) reads_done[client] = 0;
    foreach (writes_done[client]) writes_done[client] = 0;
    foreach (write_beat[client]) write_beat[client] = 0;
    foreach (read_beat[client, id]) read_beat[client][id] = 0;
    host_read_pick = -1;
    current_latency = host_latency;
    pace_hold = 0;
    pending_valid = 1'b0;
    traffic_over = 1'b0;
    resets_done = 0;
    done = 1'b0;
    wait (enable);
    void'($urandom(seed));
    if (Bounded && max_len >= ReadBeatLimit)
      $fatal(1, "+max_len=%0d does not fit the limit", max_len);

    phases = 1;
    phase_latency[0] = host_latency;
    phase_length[0] = phase_cycles;
    if (switch_latency != 0) begin
      phases = 3;
      phase_latency[1] = switch_latency;
      phase_length[1] = switch_cycles;
      phase_latency[2] = host_latency;
      phase_length[2] = phase_cycles;
    end
    phase = 0;
    phase_start = cycle;
    phase_samples = 0;

    // Resets fall after a share of the reads, or of the first phase, and
    // wait a while for a timed read to be outstanding
    for (int index = 0; index < int'(Resets); index++) begin
      reset_after[index] = phased ?
          int'(phase_cycles) * (index + 1) / 3 : int'(Bursts * Clients) * (index + 1) / 3;
    end
    reset_wait = 0;

    while (!traffic_over || !drained()) begin
      @(negedge clk);

      // Phases of the host latency
      if (phased && !traffic_over && cycle - phase_start >= longint'(phase_length[phase])) begin
        if (Bounded) end_phase(phase, phase_latency[phase]);
        phase++;
        phase_samples = 0;
        phase_start   = cycle;
        if (phase == phases) traffic_over = 1'b1;
        else current_latency = phase_latency[phase];
      end
      if (!phased && !traffic_over) begin
        automatic bit left = 1'b0;
        for (int client = 0; client < int'(Clients); client++) begin
          if (can_issue(client, 1'b0) || can_issue(client, 1'b1)) left = 1'b1;
        end
        traffic_over = !left;
      end

      if (mid_reset && resets_done < int'(Resets) && !traffic_over &&
          (phased ? int'(cycle - phase_start) >= reset_after[resets_done] && phase == 0 :
           reads_done[0] + reads_done[1] >= reset_after[resets_done])) begin
        if ((Bounded && probe_busy) || reset_wait > 4 * int'(ReadBeatLimit + 8)) begin
          reset_in_traffic();
          reset_wait = 0;
        end else begin
          reset_wait++;
        end
      end

      // A read offered because it fitted must go on fitting until it is taken
      if (Bounded && room_client && client_ar_valid[0] && !ar_fired[0] &&
          int'(client_ar[0].len) >= int'(client_ar_room))
        $error(
            "client 0 read of %0d beats offered, room has fallen to %0d",
            client_ar[0].len + 1,
            client_ar_room
        );

      for (int client = 0; client < int'(Clients); client++) begin
        // Read requests. Client 0 can offer only reads that fit its room, as
        // the DMA unit does, and then holds a read until it fits.
        automatic
        bit
        wanted = can_issue(
            client, 1'b0
        ) && chance(
            client == 0 ? own_reads : other_reads
        );
        if (ar_fired[client]) client_ar_valid[client] = 1'b0;
        if (client == 0 && room_client && Bounded) begin
          if (!client_ar_valid[0] && !pending_valid && wanted) begin
            pending_read  = new_read(0);
            pending_valid = 1'b1;
          end
          if (!client_ar_valid[0] && pending_valid &&
              int'(pending_read.len) < int'(client_ar_room)) begin
            offer_read(pending_read);
            pending_valid = 1'b0;
          end
        end else if (!client_ar_valid[client] && wanted) begin
          offer_read(new_read(client));
        end

        // Write requests and their data
        if (aw_fired[client]) client_aw_valid[client] = 1'b0;
        if (!client_aw_valid[client] && can_issue(client, 1'b1) && chance(40)) offer_write(client);
        if (w_fired[client]) begin
          client_w_valid[client] = 1'b0;
          if (client_w[client].last) begin
            void'(write_data_plan[client].pop_front());
            write_beat[client] = 0;
          end else begin
            write_beat[client]++;
          end
        end
        if (!client_w_valid[client] && write_data_plan[client].size() != 0 && chance(70))
          offer_write_beat(client);

        client_r_ready[client] = chance(ready_percent);
        client_b_ready[client] = chance(ready_percent);
      end

      // Host read data. Without a latency one burst at a time in random order
      // across IDs, with one beat by beat.
      if (host_r_fired) begin
        host_r_valid = 1'b0;
        if (host_reads[host_read_pick].beat == host_reads[host_read_pick].len) begin
          host_reads.delete(host_read_pick);
          host_read_pick = -1;
        end else begin
          host_reads[host_read_pick].beat++;
          if (phased) host_read_pick = -1;
        end
      end
      if (!phased && host_read_pick < 0 && host_reads.size() != 0) begin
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
      if (phased && !host_r_valid) host_read_pick = latency_pick();
      if (!host_r_valid && host_read_pick >= 0 && (phased || chance(ready_percent))) begin
        automatic burst_t burst = host_reads[host_read_pick];
        host_r.id = burst.id;
        host_r.data = beat_data(burst.addr, burst.beat, 0);
        host_r.resp = 2'(burst.beat);
        host_r.last = burst.beat == burst.len;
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

      // Host readies, after the mux outputs have settled. A pacing host takes
      // read addresses at no more than one beat a cycle.
      #1;
      host_ar_ready = chance(ready_percent) && pace_hold == 0;
      if (pace_hold != 0) pace_hold--;
      host_aw_ready = chance(ready_percent) &&
          (!host_mode[0] || host_w_valid || host_beats.size() != 0);
      host_w_ready = chance(ready_percent) &&
          (!host_mode[1] || host_aw_valid || host_writes.size() != 0);
    end
    @(negedge clk);
    client_r_ready = '0;
    client_b_ready = '0;
    if (mid_reset && resets_done == 0) $error("no reset was applied in traffic");
    if (Bounded) begin
      $display(
          "read bound: %0d samples (%0d clipped, %0d dropped), estimate %0d, bound %0d, %0d same-ID refusals, %0d same-cycle ends, %0d falls (%0d held, %0d with an unfit read), room empty %0d cycles, read held %0d cycles",
          samples, clipped_samples, dropped_samples, estimate, bound, same_id_refusals,
          same_cycle_ends, bound_falls, held_falls, unfit_falls, room_empty_cycles,
          read_held_cycles);
      // A host that streams beats without a gap gives no sample that counts,
      // so only the runs with a set latency must have one
      if (phased && samples == 0) $error("no sample counted");
      if (!room_client && read_held_cycles == 0) $error("client 0 read never held at its room");
      if (same_id && same_id_refusals == 0)
        $error("no read went untimed for an earlier read on its ID");
    end
    done = 1'b1;
  end

  // No response is taken in reset or at the first edge after it, and with
  // host registers the channels are open from the second edge on. Nothing is
  // offered to the host in reset. The first edge of the simulation is skipped, because the reset flops start
  // from a random value and are only cleared then.
  int edges_out_of_reset = 0;
  int edges_in_reset = 0;

  always @(posedge clk) begin
    if (!dut_rst_n) begin
      edges_out_of_reset <= 0;
      edges_in_reset <= edges_in_reset + 1;
      if (edges_in_reset > 0 && (host_r_ready || host_b_ready))
        $error("mux takes a host response in reset");
      if (edges_in_reset > 0 && (host_ar_valid || host_aw_valid || host_w_valid))
        $error("mux offers a host transfer in reset");
    end else begin
      if (edges_out_of_reset < 2) edges_out_of_reset <= edges_out_of_reset + 1;
      if (edges_out_of_reset == 0 && (host_r_ready || host_b_ready))
        $error("mux takes a host response at the first edge after reset");
      if (HostRegs && edges_out_of_reset == 1 && !(host_r_ready && host_b_ready))
        $error("mux host channels not open at the second edge after reset");
    end
  end

  // Model of the estimate and the bound
  task automatic model_reset();
    pin_beats   = 0;
    read_beats  = 0;
    beat_before = 1'b0;
    foreach (id_reads[id]) id_reads[id] = 0;
    probe_busy = 1'b0;
    seeded = 1'b0;
    scaled = 0;
    estimate = 0;
    estimate_due = 1'b0;
    bound = ReadBeatFloor;
    unheld_bound = ReadBeatFloor;
    foreach (bound_since[index]) bound_since[index] = ReadBeatFloor;
  endtask

  initial begin
    model_failed = 1'b0;
    samples = 0;
    same_id_refusals = 0;
    same_cycle_ends = 0;
    unfit_falls = 0;
    held_falls = 0;
    bound_falls = 0;
    clipped_samples = 0;
    dropped_samples = 0;
    model_reset();
  end

  // One cycle of the model, from what the cycle's handshakes show: the room
  // of the cycle is checked, and the state moves on to the next
  task automatic model_step();
    automatic bit pin_ar = host_ar_valid && host_ar_ready && host_ar.id[7] == 1'b0;
    automatic bit pin_r = host_r_valid && host_r_ready && host_r.id[7] == 1'b0;
    automatic int unsigned ar_id = host_ar.id[6:0];
    automatic int unsigned r_id = host_r.id[6:0];
    automatic bit client_waiting = client_ar_valid[0] && !client_ar_ready[0];
    automatic int unsigned target;
    automatic int unsigned unheld_now;
    automatic bit fits;
    automatic bit waiting;
    automatic bit start = 1'b0;

    if (!Bounded || model_failed) return;

    // The room of this cycle. The first difference stops the model, because
    // its state no longer follows the mux.
    if (model_room() != int'(client_ar_room)) begin
      model_failed = 1'b1;
      $error("client 0 read room %0d at cycle %0d, model bound %0d less %0d beats outstanding",
             client_ar_room, cycle, bound, read_beats);
      return;
    end

    // At the pins, a read address is taken with its beats and those
    // outstanding at the start of the cycle within the largest unheld bound
    // since the read address three before it. A beat taken in the same cycle
    // still counts.
    if (pin_ar) begin
      automatic int count = pin_beats + int'(host_ar.len) + 1;
      if (count > int'(bound_since[2]))
        $error(
            "client 0 read address on ID %0d at the pins at cycle %0d with %0d beats outstanding, above %0d, the largest bound since the third read before it",
            ar_id,
            cycle,
            count,
            bound_since[2]
        );
    end

    target = target_of(estimate);
    unheld_now = unheld_bound;
    fits = int'(client_ar[0].len) < model_room();
    waiting = client_waiting && fits;

    // A read is timed when no earlier read on its ID is outstanding and no
    // timed read waits for its first beat. An earlier read whose last beat is
    // taken in this cycle is still outstanding.
    if (pin_ar) begin
      automatic bit ending = pin_r && host_r.last && r_id == ar_id;
      start = id_reads[ar_id] == 0 && !probe_busy;
      if (!probe_busy && id_reads[ar_id] != 0) same_id_refusals++;
      if (!probe_busy && ending && id_reads[ar_id] == 1) same_cycle_ends++;
    end

    // A new estimate is in use from the second cycle after the first beat.
    // A sample counts only if no read beat was taken in the cycle before
    // that beat.
    if (estimate_due) begin
      estimate = estimate_next;
      estimate_due = 1'b0;
    end
    if (probe_busy && pin_r && r_id == probe_id) begin
      automatic longint latency = cycle - probe_start;
      automatic longint clipped = (latency > longint'(LatencyCap)) ? LatencyCap : latency;
      automatic int unsigned sample = 32'(clipped);
      probe_busy = 1'b0;
      if (beat_before) dropped_samples++;
      if (!beat_before) begin
        if (latency > longint'(LatencyCap)) clipped_samples++;
        if (seeded) scaled = scaled - scaled / GainDivisor + sample;
        else scaled = GainDivisor * sample;
        seeded = 1'b1;
        estimate_next = scaled / GainDivisor;
        estimate_due = 1'b1;
        samples++;
        phase_samples++;
      end
    end
    if (start) begin
      probe_busy  = 1'b1;
      probe_id    = ar_id;
      probe_start = cycle;
    end

    // The bound follows the estimate one cycle later, but a fall waits
    // while client 0's read that fits is offered and not taken
    if (target < bound) begin
      if (waiting) held_falls++;
      else bound_falls++;
      if (client_waiting && !fits) unfit_falls++;
    end
    if (!(target < bound && waiting)) bound = target;
    unheld_bound = target;

    // Largest unheld bounds since the last three read addresses, each from
    // the cycle of its address on
    if (pin_ar) begin
      bound_since[2] = bound_since[1];
      bound_since[1] = bound_since[0];
      bound_since[0] = unheld_now;
    end
    foreach (bound_since[index]) begin
      if (unheld_bound > bound_since[index]) bound_since[index] = unheld_bound;
    end

    // Beats and reads outstanding at the pins and at the client side
    if (pin_ar) begin
      pin_beats += int'(host_ar.len) + 1;
      id_reads[ar_id]++;
    end
    if (pin_r) begin
      pin_beats--;
      if (host_r.last) id_reads[r_id]--;
    end
    if (client_ar_valid[0] && client_ar_ready[0]) read_beats += int'(client_ar[0].len) + 1;
    if (client_r_valid[0] && client_r_ready[0]) read_beats--;
    beat_before = host_r_valid && host_r_ready;
  endtask

  // Monitor
  always @(posedge clk) begin
    if (!dut_rst_n) begin
      ar_fired = '0;
      aw_fired = '0;
      w_fired = '0;
      host_r_fired = 1'b0;
      host_b_fired = 1'b0;
      model_reset();
    end else begin
      ar_fired = client_ar_valid & client_ar_ready;
      aw_fired = client_aw_valid & client_aw_ready;
      w_fired = client_w_valid & client_w_ready;
      host_r_fired = host_r_valid && host_r_ready;
      host_b_fired = host_b_valid && host_b_ready;

      // Client 0's reads within the room and the limit
      if (Bounded) begin
        if (client_ar_valid[0] && !client_ar_ready[0] &&
            int'(client_ar[0].len) >= int'(client_ar_room))
          read_held_cycles++;
        if (client_ar_room == 0) room_empty_cycles++;
        if (ar_fired[0] && int'(client_ar[0].len) >= int'(client_ar_room))
          $error(
              "mux takes a client 0 read of %0d beats with a room of %0d",
              client_ar[0].len + 1,
              client_ar_room
          );
      end
      model_step();
      if (Bounded) begin
        if (read_beats > int'(ReadBeatLimit))
          $error("client 0 has %0d read beats outstanding, limit %0d", read_beats, ReadBeatLimit);
        if (read_beats < 0) $error("client 0 got more read beats than it asked for");
      end

      // Host side requests carry the client in ID bit 7
      if (host_ar_valid && host_ar_ready) begin
        burst_t burst;
        burst.client = host_ar.id[7];
        burst.id = host_ar.id;
        burst.addr = host_ar.addr;
        burst.len = host_ar.len;
        burst.due = cycle + longint'(current_latency) +
            longint'(latency_jitter != 0 ? $urandom_range(latency_jitter) : 0);
        burst.beat = 0;
        host_reads.push_back(burst);
        if (pace) pace_hold = host_ar.len;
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
              reads_done[client]++;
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
            writes_done[client]++;
          end
        end
      end
    end
    cycle++;
  end

endmodule
