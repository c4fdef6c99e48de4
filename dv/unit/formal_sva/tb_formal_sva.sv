// Random legal traffic for the digest table, free ring and SQ arbiter under their formal checks
module tb_formal_sva;
  import cbg_pkg::*;

  localparam int unsigned Cycles = 20000;
  localparam int unsigned SmallTags = 3;
  localparam int unsigned LargeTags = 8;
  localparam int unsigned KeyW = 2;
  localparam int unsigned RingDepth = 16;
  localparam int unsigned MaxEntries = 12;
  localparam int unsigned SmallQueues = 5;
  localparam int unsigned FullQueues = 129;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  string test_name;
  int seed;
  int mode_arg;

  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Digest tables, one at the proof's size and one larger
  // ---------------------------------------------------------------------------

  logic            digest_op_valid    [2];
  logic            digest_op_release  [2];
  tag_t            digest_op_tag      [2];
  logic [KeyW-1:0] digest_op_key      [2];
  logic            digest_grant_valid [2];
  logic            digest_grant_ready [2];
  tag_t            digest_grant_tag   [2];
  logic            digest_grant_waited[2];

  for (genvar table_index = 0; table_index < 2; table_index++) begin : g_digest
    localparam int unsigned Tags = (table_index == 0) ? SmallTags : LargeTags;
    localparam int unsigned Keys = (table_index == 0) ? 1 : KeyW;

    cbg_inflight_digest #(
        .NumTags(Tags),
        .KeyW   (Keys)
    ) u_dut (
        .clk         (clk),
        .rst_n       (rst_n),
        .op_valid    (digest_op_valid[table_index]),
        .op_release  (digest_op_release[table_index]),
        .op_tag      (digest_op_tag[table_index]),
        .op_key      (digest_op_key[table_index][Keys-1:0]),
        .grant_valid (digest_grant_valid[table_index]),
        .grant_ready (digest_grant_ready[table_index]),
        .grant_tag   (digest_grant_tag[table_index]),
        .grant_waited(digest_grant_waited[table_index])
    );

    cbg_digest_check #(
        .NumTags(Tags),
        .KeyW   (Keys)
    ) u_check (
        .clk        (clk),
        .rst_n      (rst_n),
        .op_valid   (digest_op_valid[table_index]),
        .op_release (digest_op_release[table_index]),
        .op_tag     (digest_op_tag[table_index]),
        .op_key     (digest_op_key[table_index][Keys-1:0]),
        .grant_valid(digest_grant_valid[table_index]),
        .grant_ready(digest_grant_ready[table_index]),
        .grant_tag  (digest_grant_tag[table_index])
    );
  end

  // ---------------------------------------------------------------------------
  // Free ring
  // ---------------------------------------------------------------------------

  dram_addr_t ring_base;
  block_t     ring_entries;
  logic       ring_load_valid;
  block_t     ring_load_head;
  block_t     ring_load_tail;
  block_t     ring_head;
  block_t     ring_tail;
  logic       ring_push_commit;
  block_t     ring_push_block;
  logic       ring_pop_valid;
  block_t     ring_pop_block;
  logic       ring_pop;
  logic       ring_empty;
  logic       ring_fetch_valid;
  logic       ring_fetch_ready;
  dram_addr_t ring_fetch_addr;
  logic       ring_fill_valid;
  block_t     ring_fill_junk;
  line_t      ring_fill_line;

  cbg_map_ring #(
      .Depth(RingDepth)
  ) u_ring (
      .clk         (clk),
      .rst_n       (rst_n),
      .ring_base   (ring_base),
      .ring_entries(ring_entries),
      .load_valid  (ring_load_valid),
      .load_head   (ring_load_head),
      .load_tail   (ring_load_tail),
      .head        (ring_head),
      .tail        (ring_tail),
      .push_commit (ring_push_commit),
      .pop_valid   (ring_pop_valid),
      .pop_block   (ring_pop_block),
      .pop         (ring_pop),
      .empty       (ring_empty),
      .fetch_valid (ring_fetch_valid),
      .fetch_ready (ring_fetch_ready),
      .fetch_addr  (ring_fetch_addr),
      .fill_valid  (ring_fill_valid),
      .fill_line   (ring_fill_line)
  );

  cbg_ring_model #(
      .MaxEntries(MaxEntries)
  ) u_ring_model (
      .clk         (clk),
      .rst_n       (rst_n),
      .ring_base   (ring_base),
      .ring_entries(ring_entries),
      .load_valid  (ring_load_valid),
      .load_head   (ring_load_head),
      .load_tail   (ring_load_tail),
      .head        (ring_head),
      .tail        (ring_tail),
      .push_commit (ring_push_commit),
      .push_block  (ring_push_block),
      .pop_valid   (ring_pop_valid),
      .pop_block   (ring_pop_block),
      .pop         (ring_pop),
      .empty       (ring_empty),
      .fetch_valid (ring_fetch_valid),
      .fetch_ready (ring_fetch_ready),
      .fetch_addr  (ring_fetch_addr),
      .fill_valid  (ring_fill_valid),
      .fill_junk   (ring_fill_junk),
      .fill_line   (ring_fill_line)
  );

  // ---------------------------------------------------------------------------
  // SQ arbiters, reduced and full size
  // ---------------------------------------------------------------------------

  logic      [FullQueues-1:0] arb_req;
  sq_prio_e                   arb_prio        [FullQueues];
  arb_mode_e                  arb_mode;
  logic                       arb_enable;
  logic                       arb_charge_valid[         2];
  sq_prio_e                   arb_charge_prio [         2];
  logic      [           3:0] arb_charge_count[         2];
  logic                       arb_grant_valid [         2];
  qid_t                       arb_grant_qid   [         2];

  for (genvar arb_index = 0; arb_index < 2; arb_index++) begin : g_arb
    localparam int unsigned Queues = (arb_index == 0) ? SmallQueues : FullQueues;
    sq_prio_e prio[Queues];

    for (genvar queue = 0; queue < Queues; queue++) begin : g_prio
      assign prio[queue] = arb_prio[queue];
    end

    cbg_sq_arb #(
        .NumQueues (Queues),
        .BurstWidth(4)
    ) u_dut (
        .clk          (clk),
        .rst_n        (rst_n),
        .req          (arb_req[Queues-1:0]),
        .prio         (prio),
        .mode         (arb_mode),
        .weight_high  (8'd8),
        .weight_medium(8'd4),
        .weight_low   (8'd2),
        .enable       (arb_enable),
        .charge_valid (arb_charge_valid[arb_index]),
        .charge_prio  (arb_charge_prio[arb_index]),
        .charge_count (arb_charge_count[arb_index]),
        .grant_valid  (arb_grant_valid[arb_index]),
        .grant_qid    (arb_grant_qid[arb_index])
    );

    cbg_arb_check #(
        .NumQueues(Queues)
    ) u_check (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (arb_req[Queues-1:0]),
        .prio       (prio),
        .mode       (arb_mode),
        .enable     (arb_enable),
        .grant_valid(arb_grant_valid[arb_index]),
        .grant_qid  (arb_grant_qid[arb_index])
    );
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  // Shadow state of the digest users
  logic [LargeTags-1:0] digest_live[2];
  logic [LargeTags-1:0] digest_owned[2];
  logic [LargeTags-1:0][KeyW-1:0] digest_key[2];
  int digest_grants[2];
  int digest_waited[2];
  int digest_quick_reacquire[2];
  int ring_pops;
  int ring_loads;
  int ring_empty_seen;
  int arb_grants[2];
  logic [KeyW-1:0] last_release_key[2];
  logic last_was_release[2];

  function automatic int pick(input int limit);
    return $urandom_range(limit - 1, 0);
  endfunction

  task automatic drive_digest(input int table_index);
    int tags;
    int keys;
    int choice;
    tags = (table_index == 0) ? SmallTags : LargeTags;
    keys = (table_index == 0) ? 2 : (1 << KeyW);
    digest_op_valid[table_index] = 1'b0;
    digest_op_release[table_index] = 1'b0;
    digest_op_tag[table_index] = '0;
    digest_op_key[table_index] = '0;
    digest_grant_ready[table_index] = pick(10) < 7;
    choice = pick(tags);
    if (pick(4) == 0) return;
    if (digest_owned[table_index][choice] && pick(2) == 0) begin
      digest_op_valid[table_index] = 1'b1;
      digest_op_release[table_index] = 1'b1;
      digest_op_tag[table_index] = tag_t'(choice);
      digest_op_key[table_index] = digest_key[table_index][choice];
    end else if (!digest_live[table_index][choice]) begin
      digest_op_valid[table_index] = 1'b1;
      digest_op_tag[table_index]   = tag_t'(choice);
      digest_op_key[table_index]   = KeyW'(pick(keys));
      if (last_was_release[table_index] && pick(2) == 0) begin
        digest_op_key[table_index] = last_release_key[table_index];
      end
    end
  endtask

  task automatic update_digest(input int table_index);
    if (digest_grant_valid[table_index] && digest_grant_ready[table_index]) begin
      digest_owned[table_index][digest_grant_tag[table_index]] = 1'b1;
      digest_grants[table_index]++;
      if (digest_grant_waited[table_index]) digest_waited[table_index]++;
    end
    if (digest_op_valid[table_index] && !digest_op_release[table_index] && last_was_release[table_index] &&
        digest_op_key[table_index] == last_release_key[table_index]) begin
      digest_quick_reacquire[table_index]++;
    end
    last_was_release[table_index] = digest_op_valid[table_index] && digest_op_release[table_index];
    if (digest_op_valid[table_index]) begin
      if (digest_op_release[table_index]) begin
        digest_live[table_index][digest_op_tag[table_index]] = 1'b0;
        digest_owned[table_index][digest_op_tag[table_index]] = 1'b0;
        last_release_key[table_index] = digest_op_key[table_index];
      end else begin
        digest_live[table_index][digest_op_tag[table_index]] = 1'b1;
        digest_key[table_index][digest_op_tag[table_index]]  = digest_op_key[table_index];
      end
    end
  endtask

  task automatic drive_ring();
    ring_load_valid = 1'b0;
    ring_push_commit = 1'b0;
    ring_pop = 1'b0;
    ring_push_block = {$urandom(), $urandom()};
    ring_fill_junk = {$urandom(), $urandom()};
    ring_load_head = block_t'(pick(int'(ring_entries)));
    ring_load_tail = block_t'(pick(int'(ring_entries)));
    ring_fetch_ready = pick(4) != 0;
    ring_fill_valid = u_ring_model.read_pending && pick(3) == 0;
    if (pick(500) == 0) begin
      ring_load_valid = 1'b1;
    end else begin
      ring_pop = ring_pop_valid && pick(3) != 0;
      ring_push_commit = (u_ring_model.occupancy + 2 <= ring_entries) && pick(2) == 0;
    end
  endtask

  task automatic drive_arb();
    // A granted queue may drop its request while its SQEs are fetched
    if (arb_grant_valid[1] && arb_grant_qid[1] != '0) arb_req[arb_grant_qid[1]] = pick(2) == 0;
    arb_enable = pick(20) != 0;
    arb_req[0] = pick(30) == 0;
    for (int queue = 1; queue < int'(FullQueues); queue++) begin
      if (arb_req[queue] && pick(50) == 0) arb_req[queue] = 1'b0;
      else if (!arb_req[queue] && pick(4) == 0) arb_req[queue] = 1'b1;
    end
    for (int arb_index = 0; arb_index < 2; arb_index++) begin
      arb_charge_valid[arb_index] = arb_grant_valid[arb_index] && arb_grant_qid[arb_index] != '0;
      arb_charge_prio[arb_index]  = arb_prio[arb_grant_qid[arb_index]];
      arb_charge_count[arb_index] = 4'(pick(8) + 1);
    end
  endtask

  task automatic update_arb();
    for (int arb_index = 0; arb_index < 2; arb_index++) begin
      if (arb_grant_valid[arb_index] && arb_grant_qid[arb_index] != '0) arb_grants[arb_index]++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "digest";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("mode=%d", mode_arg)) mode_arg = 0;
    void'($urandom(seed));

    ring_base = dram_addr_t'(8 * pick(16));
    ring_entries = block_t'(pick(MaxEntries - 3) + 4);
    arb_mode = arb_mode_e'(mode_arg);
    arb_req = '0;
    for (int queue = 0; queue < int'(FullQueues); queue++) arb_prio[queue] = sq_prio_e'(pick(4));
    for (int table_index = 0; table_index < 2; table_index++) begin
      digest_live[table_index] = '0;
      digest_owned[table_index] = '0;
      digest_key[table_index] = '0;
      digest_grants[table_index] = 0;
      digest_waited[table_index] = 0;
      digest_quick_reacquire[table_index] = 0;
      last_was_release[table_index] = 1'b0;
      last_release_key[table_index] = '0;
      arb_grants[table_index] = 0;
      digest_op_valid[table_index] = 1'b0;
      digest_op_release[table_index] = 1'b0;
      digest_op_tag[table_index] = '0;
      digest_op_key[table_index] = '0;
      digest_grant_ready[table_index] = 1'b0;
      arb_charge_valid[table_index] = 1'b0;
      arb_charge_prio[table_index] = PrioHigh;
      arb_charge_count[table_index] = '0;
    end
    ring_load_valid = 1'b0;
    ring_load_head = '0;
    ring_load_tail = '0;
    ring_push_commit = 1'b0;
    ring_push_block = '0;
    ring_pop = 1'b0;
    ring_fetch_ready = 1'b0;
    ring_fill_valid = 1'b0;
    ring_fill_junk = '0;
    arb_enable = 1'b0;
    ring_pops = 0;
    ring_loads = 0;
    ring_empty_seen = 0;

    repeat (3) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;

    for (int cycle = 0; cycle < int'(Cycles); cycle++) begin
      @(negedge clk);
      case (test_name)
        "digest": begin
          drive_digest(0);
          drive_digest(1);
        end
        "ring":  drive_ring();
        "arb":   drive_arb();
        default: $fatal(1, "unknown test %s", test_name);
      endcase
      @(posedge clk);
      case (test_name)
        "digest": begin
          update_digest(0);
          update_digest(1);
        end
        "ring": begin
          if (ring_pop) ring_pops++;
          if (ring_load_valid) ring_loads++;
          if (ring_empty && u_ring_model.occupancy == '0) ring_empty_seen++;
        end
        default: update_arb();
      endcase
    end

    // Traffic must have reached the cases the properties are about
    case (test_name)
      "digest": begin
        for (int table_index = 0; table_index < 2; table_index++) begin
          $display(
              "digest table %0d: %0d grants, %0d after a wait, %0d acquires right after a release of the key",
              table_index, digest_grants[table_index], digest_waited[table_index],
              digest_quick_reacquire[table_index]);
          if (digest_waited[table_index] == 0 || digest_quick_reacquire[table_index] == 0) begin
            $fatal(1, "digest traffic reached no wait or no acquire after a release");
          end
        end
      end
      "ring": begin
        $display("ring of %0d entries at %0h: %0d pops, %0d loads, empty %0d cycles", ring_entries,
                 ring_base, ring_pops, ring_loads, ring_empty_seen);
        if (ring_pops < 100 || ring_empty_seen == 0) $fatal(1, "ring traffic too thin");
      end
      default: begin
        $display("arbiters: %0d and %0d I/O grants", arb_grants[0], arb_grants[1]);
        if (arb_grants[0] < 100 || arb_grants[1] < 100) $fatal(1, "arbiter traffic too thin");
      end
    endcase
    $display("TEST PASSED");
    $finish;
  end

  // Watchdog
  initial begin
    #(10 * (Cycles + 1000));
    $fatal(1, "watchdog expired");
  end

endmodule
