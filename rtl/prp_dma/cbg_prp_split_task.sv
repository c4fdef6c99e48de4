// Task output of the splitter: the task messages, their records and the split
// results, and with SGL built the walks that give SGL tasks their cursors.
// When an SGL command of more than one task heads its namespace queue, we
// read it from the queue RAM in a cycle the splitter leaves free and start its
// walk. Each later task of the active command reads the head entry of its
// namespace's cursor queue, holds it until the task is created and only then
// pops it, so a parked command loses nothing. Commands queued behind the head
// are read the same way and offered to the walker, which prefetches their
// first list beat.
module cbg_prp_split_task
  import cbg_pkg::*;
  import cbg_sgl_pkg::*;
#(
    parameter cbg_cfg_t Cfg = CbgCfgFull,
    parameter type cmd_t = cbg_pkg::cmd_t,
    parameter type cmd_split_t = cbg_pkg::cmd_split_t,
    parameter type task_new_t = cbg_pkg::task_new_t,
    parameter type sgl_walk_start_t = cbg_sgl_pkg::sgl_walk_start_t,
    parameter type sgl_walk_entry_t = cbg_sgl_pkg::sgl_walk_entry_t,
    parameter type sgl_record_t = cbg_sgl_pkg::sgl_record_t,
    parameter type sgl_prefetch_t = cbg_sgl_pkg::sgl_prefetch_t,
    parameter int unsigned RecordWidth = 192,
    parameter int unsigned QueueDepth = 8,
    localparam int unsigned NsWidth = $clog2(Cfg.NumNs),
    localparam int unsigned SlotWidth = $clog2(QueueDepth),
    localparam int unsigned CountWidth = $clog2(QueueDepth + 1),
    localparam int unsigned EntryWidth = NsWidth + SlotWidth,
    localparam int unsigned XferWidth = 28,
    localparam int unsigned EntryCountWidth = 17
) (
    input logic clk,
    input logic rst_n,
    // The queue keeps whole commands, whose sqid and cid are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input cmd_t active,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic grant,
    input tag_t tag,
    input logic needs_buf,
    input buf_id_t buf_id,
    input chunk_t chunk,
    input sector_mask_t sectors,
    output logic task_ready,
    output logic task_new_valid,
    input logic task_new_ready,
    output task_new_t task_new,
    input logic split_wait,
    input logic [31:0] tasks,
    input status_t split_status,
    output logic pop,
    output logic cmd_split_valid,
    input logic cmd_split_ready,
    output cmd_split_t cmd_split,
    output logic empty,
    input logic [XferWidth-1:0] xfer_offset,
    input logic [12:0] length,
    input line_idx_t first_line,
    input logic [EntryCountWidth-1:0] list_entries,
    output logic [RecordWidth-1:0] record,
    // Read only with Cfg.Sgl set
    /* verilator lint_off UNUSEDSIGNAL */
    input logic active_sgl,
    input logic active_walk,
    input logic [Cfg.NumNs-1:0] queued,
    input logic [Cfg.NumNs-1:0] head_walk,
    input logic [SlotWidth-1:0] head[Cfg.NumNs],
    input logic [CountWidth-1:0] count[Cfg.NumNs],
    input logic [Cfg.NumNs*QueueDepth-1:0] entry_walk,
    input logic queue_busy,
    input cmd_t queue_rd_data,
    input logic [NsWidth-1:0] active_ns,
    input logic run,
    input logic walk_end,
    input logic entry_clear,
    input logic start_ready,
    input logic [Cfg.NumNs-1:0] entry_avail,
    input sgl_walk_entry_t entry_rd_data,
    input logic prefetch_ready,
    input logic [Cfg.NumNs-1:0] prefetch_ok,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic launch,
    output logic [EntryWidth-1:0] launch_entry,
    output logic start_valid,
    output sgl_walk_start_t start,
    output logic prefetch_valid,
    output sgl_prefetch_t prefetch,
    output logic cursor_ready,
    output logic cursor_end,
    output logic entry_pending,
    output logic entry_loaded,
    output status_t walk_status,
    output logic entry_rd_en,
    output ns_t entry_rd_ns,
    output logic entry_pop,
    output ns_t entry_pop_ns,
    output logic busy
);

  typedef struct packed {
    host_addr_t                 prp1;
    host_addr_t                 prp2;
    logic [XferWidth-1:0]       xfer_offset;
    logic [12:0]                length;
    line_idx_t                  first_line;
    logic [EntryCountWidth-1:0] list_entries;
  } record_t;

  record_t          prp_record;
  task_new_t        task_fifo_in;
  logic       [1:0] task_fifo_count;
  logic             split_fifo_in_valid;
  logic             split_fifo_ready;
  cmd_split_t       split_fifo_in;
  logic       [1:0] split_fifo_count;

  // Task message
  always_comb begin
    task_fifo_in = '0;
    task_fifo_in.tag = tag;
    task_fifo_in.slot = active.slot;
    task_fifo_in.kind = active.kind;
    task_fifo_in.ns = active.ns;
    task_fifo_in.domain = active.domain;
    task_fifo_in.lba_fmt = active.lba_fmt;
    task_fifo_in.chunk = chunk;
    task_fifo_in.sectors = sectors;
    task_fifo_in.dedup = active.dedup;
    task_fifo_in.verify = active.verify;
    task_fifo_in.const_time = active.const_time;
    task_fifo_in.fua = active.fua;
    task_fifo_in.has_buf = needs_buf;
    task_fifo_in.buf_id = needs_buf ? buf_id : '0;
  end

  cbg_fifo #(
      .payload_t(task_new_t),
      .Depth    (2)
  ) u_task_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (grant),
      .in_ready (task_ready),
      .in_data  (task_fifo_in),
      .out_valid(task_new_valid),
      .out_ready(task_new_ready),
      .out_data (task_new),
      .count    (task_fifo_count)
  );

  // The split result waits for the command's last task to leave the task FIFO
  assign split_fifo_in_valid = split_wait && task_fifo_count == '0;
  assign pop = split_fifo_in_valid && split_fifo_ready;

  always_comb begin
    split_fifo_in            = '0;
    split_fifo_in.slot       = active.slot;
    split_fifo_in.task_count = tasks;
    split_fifo_in.status     = split_status;
  end

  cbg_fifo #(
      .payload_t(cmd_split_t),
      .Depth    (2)
  ) u_split_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (split_fifo_in_valid),
      .in_ready (split_fifo_ready),
      .in_data  (split_fifo_in),
      .out_valid(cmd_split_valid),
      .out_ready(cmd_split_ready),
      .out_data (cmd_split),
      .count    (split_fifo_count)
  );

  assign empty = task_fifo_count == '0 && split_fifo_count == '0;

  // PRP record
  always_comb begin
    prp_record.prp1         = active.prp1;
    prp_record.prp2         = active.prp2;
    prp_record.xfer_offset  = xfer_offset;
    prp_record.length       = length;
    prp_record.first_line   = first_line;
    prp_record.list_entries = list_entries;
  end

  if (Cfg.Sgl != 0) begin : g_sgl
    localparam int unsigned Entries = Cfg.NumNs * QueueDepth;

    logic            [ Cfg.NumNs-1:0] started;
    logic            [ Cfg.NumNs-1:0] start_need;
    logic                             pick_valid;
    // One-hot grants are not needed beside their index
    /* verilator lint_off UNUSEDSIGNAL */
    logic            [ Cfg.NumNs-1:0] pick_gnt;
    logic            [ Cfg.NumNs-1:0] prefetch_gnt;
    /* verilator lint_on UNUSEDSIGNAL */
    logic            [   NsWidth-1:0] launch_ns;
    logic                             walk_launch;
    logic                             launch_reading;
    logic            [   Entries-1:0] prefetched;
    logic            [   Entries-1:0] first_taken;
    logic            [ Cfg.NumNs-1:0] prefetch_need;
    logic            [ SlotWidth-1:0] prefetch_slot       [Cfg.NumNs];
    logic                             prefetch_pick_valid;
    logic            [   NsWidth-1:0] prefetch_pick_ns;
    logic                             prefetch_launch;
    logic                             prefetch_reading;
    logic            [EntryWidth-1:0] prefetch_entry;
    logic                             prefetch_list;
    logic                             prefetch_reaches;
    logic                             offer_second;
    logic                             follow_second;
    logic                             entry_reading;
    logic                             needs_cursor;
    logic                             first_task;
    logic                             entry_want;
    sgl_walk_entry_t                  entry;

    assign first_task = tasks == '0;

    // SGL record, flagged in its top bit. The first task starts at SGL1
    // itself, as if it were the only descriptor of a last segment.
    always_comb begin
      sgl_record_t value;
      value.ns         = active.ns;
      value.length     = length;
      value.first_line = first_line;
      if (first_task) begin
        value.cursor          = '0;
        value.cursor.desc     = {active.prp2, active.prp1};
        value.cursor.seg_last = 1'b1;
      end else begin
        value.cursor = entry.cursor;
      end
      if (active_sgl) record = {1'b1, (RecordWidth - 1)'(value)};
      else record = RecordWidth'(prp_record);
    end

    // Walk starts at the queue heads
    always_comb begin
      for (int ns = 0; ns < int'(Cfg.NumNs); ns++) begin
        start_need[ns] = queued[ns] && head_walk[ns] && !started[ns];
      end
    end

    cbg_rr_arb #(
        .Requesters(Cfg.NumNs)
    ) u_start_pick (
        .clk      (clk),
        .rst_n    (rst_n),
        .req      (start_need),
        .hold     (1'b0),
        .accept   (walk_launch),
        .gnt_valid(pick_valid),
        .gnt      (pick_gnt),
        .gnt_index(launch_ns)
    );

    assign walk_launch = pick_valid && !queue_busy && !launch_reading && !start_valid;

    // Prefetch candidates: the first command at queue position 1 to 3 that
    // walks and was not offered yet. Later positions share a window with a
    // command ahead of them.
    always_comb begin
      for (int ns = 0; ns < int'(Cfg.NumNs); ns++) begin
        prefetch_need[ns] = 1'b0;
        prefetch_slot[ns] = '0;
        for (int position = int'(SglWalkFrames) - 1; position >= 1; position--) begin
          logic [SlotWidth-1:0] slot;
          slot = head[ns] + SlotWidth'(position);
          if (position < int'(count[ns]) && entry_walk[{NsWidth'(ns), slot}] &&
              !prefetched[{NsWidth'(ns), slot}]) begin
            prefetch_need[ns] = prefetch_ok[ns];
            prefetch_slot[ns] = slot;
          end
        end
      end
    end

    cbg_rr_arb #(
        .Requesters(Cfg.NumNs)
    ) u_prefetch_pick (
        .clk      (clk),
        .rst_n    (rst_n),
        .req      (prefetch_need),
        .hold     (1'b0),
        .accept   (prefetch_launch),
        .gnt_valid(prefetch_pick_valid),
        .gnt      (prefetch_gnt),
        .gnt_index(prefetch_pick_ns)
    );

    assign prefetch_launch = prefetch_pick_valid && !queue_busy && !walk_launch && !launch_reading &&
        !prefetch_reading && !prefetch_valid;

    // One queue RAM read serves walk starts and prefetch offers
    assign launch = walk_launch || prefetch_launch;
    assign launch_entry = walk_launch ? {launch_ns, head[launch_ns]} :
        {prefetch_pick_ns, prefetch_slot[prefetch_pick_ns]};

    // SGL1 points to a list the walker can read, maybe reaching into a second beat
    always_comb begin
      // The reserved bytes of SGL1 are not looked at
      /* verilator lint_off UNUSEDSIGNAL */
      sgl_desc_t sgl1;
      /* verilator lint_on UNUSEDSIGNAL */
      sgl1 = {queue_rd_data.prp2, queue_rd_data.prp1};
      prefetch_list = sgl1.subtype == SglSubAddress &&
          (sgl1.sgl_type == SglSegment || sgl1.sgl_type == SglLastSegment) &&
          sgl1.addr[2:0] == '0 && sgl1.length[3:0] == '0 && sgl1.length != '0;
      prefetch_reaches = 33'(sgl1.addr[5:0]) + 33'(sgl1.length) > 33'd64;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        prefetched       <= '0;
        first_taken      <= '0;
        offer_second     <= 1'b0;
        follow_second    <= 1'b0;
        prefetch_reading <= 1'b0;
        prefetch_entry   <= '0;
        prefetch_valid   <= 1'b0;
        prefetch         <= '0;
      end else begin
        prefetch_reading <= prefetch_launch;
        prefetch_valid   <= 1'b0;
        if (prefetch_launch) prefetch_entry <= launch_entry;

        // Offers the walker does not take are made again later. Where the
        // first segment reaches into the next beat, that beat is offered
        // right after the first one was taken.
        if (prefetch_reading) begin
          if (prefetch_list) begin
            prefetch_valid <= 1'b1;
            offer_second <= first_taken[prefetch_entry];
            follow_second <= !first_taken[prefetch_entry] && prefetch_reaches;
            prefetch.ns <= queue_rd_data.ns;
            prefetch.frame <= sgl_frame_t'(prefetch_entry[SlotWidth-1:0]);
            prefetch.tag <= queue_rd_data.slot;
            prefetch.addr <= {
              queue_rd_data.prp1[HostAddrW-1:6] + (HostAddrW - 6)'(first_taken[prefetch_entry]),
              6'd0
            };
          end else begin
            prefetched[prefetch_entry] <= 1'b1;
          end
        end
        if (prefetch_valid && prefetch_ready) begin
          if (offer_second || !follow_second) prefetched[prefetch_entry] <= 1'b1;
          if (!offer_second) first_taken[prefetch_entry] <= 1'b1;
          if (follow_second) begin
            prefetch_valid <= 1'b1;
            offer_second   <= 1'b1;
            follow_second  <= 1'b0;
            prefetch.addr  <= {prefetch.addr[HostAddrW-1:6] + 1'b1, 6'd0};
          end
        end
        if (pop) begin
          prefetched[{active_ns, head[active_ns]}]  <= 1'b0;
          first_taken[{active_ns, head[active_ns]}] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        started        <= '0;
        launch_reading <= 1'b0;
        start_valid    <= 1'b0;
        start          <= '0;
      end else begin
        launch_reading <= walk_launch;
        if (walk_launch) started[launch_ns] <= 1'b1;
        if (pop) started[active_ns] <= 1'b0;

        if (launch_reading) begin
          start_valid     <= 1'b1;
          start.ns        <= queue_rd_data.ns;
          start.frame     <= sgl_frame_t'(head[NsWidth'(queue_rd_data.ns)]);
          start.tag       <= queue_rd_data.slot;
          start.no_bucket <= queue_rd_data.kind == KindWrite;
          start.sgl1      <= {queue_rd_data.prp2, queue_rd_data.prp1};
          if (queue_rd_data.lba_fmt == LbaFmt4k) begin
            start.xfer_bytes <= 32'({17'(queue_rd_data.nlb) + 17'd1, 12'd0});
            start.first_len  <= 13'd4096;
          end else begin
            start.xfer_bytes <= 32'({17'(queue_rd_data.nlb) + 17'd1, 9'd0});
            start.first_len  <= {4'd8 - {1'b0, queue_rd_data.slba[2:0]}, 9'd0};
          end
        end else if (start_valid && start_ready) begin
          start_valid <= 1'b0;
        end
      end
    end

    // Cursor of the active command's next task
    assign needs_cursor = active_walk && !first_task;
    assign entry_want = (run && needs_cursor) || walk_end;
    assign cursor_ready = !needs_cursor || (entry_loaded && !entry.walk_end);
    assign cursor_end = run && needs_cursor && entry_loaded && entry.walk_end;
    assign walk_status = entry.status;

    assign entry_rd_en = entry_want && !entry_loaded && !entry_reading && entry_avail[active_ns];
    assign entry_rd_ns = ns_t'(active_ns);
    assign entry_pending = entry_want && !entry_loaded && (entry_reading || entry_avail[active_ns]);
    assign entry_pop = (grant && needs_cursor) || (entry_loaded && (walk_end || cursor_end));
    assign entry_pop_ns = ns_t'(active_ns);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_reading <= 1'b0;
        entry_loaded  <= 1'b0;
        entry         <= '0;
      end else begin
        entry_reading <= entry_rd_en;
        if (entry_reading) begin
          entry_loaded <= 1'b1;
          entry        <= entry_rd_data;
        end
        if (entry_pop || entry_clear) begin
          entry_loaded  <= 1'b0;
          entry_reading <= 1'b0;
        end
      end
    end

    assign busy = start_valid || launch_reading || prefetch_reading || prefetch_valid;

`ifndef SYNTHESIS
    // Queue RAM and cursor handshakes
    assert property (@(posedge clk) disable iff (!rst_n) launch |-> !queue_busy)
    else $error("walk start read beside a queue read");
    assert property (@(posedge clk) disable iff (!rst_n) !(walk_launch && prefetch_launch))
    else $error("walk start and prefetch read the queue together");
    assert property (@(posedge clk) disable iff (!rst_n)
        prefetch_valid |-> entry_walk[prefetch_entry] && !prefetched[prefetch_entry])
    else $error("prefetch offered for a command without a walk or after its last beat");
    assert property (@(posedge clk) disable iff (!rst_n)
        prefetch_valid && !offer_second |-> !first_taken[prefetch_entry])
    else $error("first beat of a command offered after it was taken");
    assert property (@(posedge clk) disable iff (!rst_n) entry_pop |-> entry_loaded)
    else $error("cursor taken before it was read");
    assert property (@(posedge clk) disable iff (!rst_n)
        pop |-> !(start_valid && start.ns == ns_t'(active_ns)))
    else $error("command left its queue before its walk started");
    assert property (@(posedge clk) disable iff (!rst_n)
        start_valid && !start_ready |=> start_valid && $stable(
        start
    ))
    else $error("walk start withdrawn");
    assert property (@(posedge clk) disable iff (!rst_n) walk_end && entry_loaded |-> entry.walk_end)
    else $error("cursor left over after the last task of a walk");
    assert property (@(posedge clk) disable iff (!rst_n) cursor_end |-> entry.status != StsSuccess)
    else $error("walk ended with success before the last task");
`endif
  end else begin : g_prp
    assign record         = RecordWidth'(prp_record);
    assign launch         = 1'b0;
    assign launch_entry   = '0;
    assign start_valid    = 1'b0;
    assign start          = '0;
    assign prefetch_valid = 1'b0;
    assign prefetch       = '0;
    assign cursor_ready   = 1'b1;
    assign cursor_end     = 1'b0;
    assign entry_pending  = 1'b0;
    assign entry_loaded   = 1'b0;
    assign walk_status    = StsSuccess;
    assign entry_rd_en    = 1'b0;
    assign entry_rd_ns    = '0;
    assign entry_pop      = 1'b0;
    assign entry_pop_ns   = '0;
    assign busy           = 1'b0;
  end

endmodule
