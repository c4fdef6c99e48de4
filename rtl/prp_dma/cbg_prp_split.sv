// Per-namespace command queues and chunk task creation. Commands wait in a
// small queue per namespace, and the splitter takes the head command of a
// namespace picked round robin among those with a tag and, where needed, a
// buffer. It creates one task per cycle and parks the command's progress when
// its namespace runs out of resources while another namespace could go ahead.
// A deallocate waits at its queue head until its whole range list has been
// checked, and then parks whenever its next range has not been read yet.
module cbg_prp_split
  import cbg_pkg::*;
#(
    parameter cbg_cfg_t Cfg = CbgCfgFull,
    parameter type cmd_t = cbg_pkg::cmd_t,
    parameter type cmd_split_t = cbg_pkg::cmd_split_t,
    parameter type task_new_t = cbg_pkg::task_new_t,
    parameter type haxi_ar_t = cbg_pkg::haxi_ar_t,
    parameter type haxi_r_t = cbg_pkg::haxi_r_t,
    parameter int unsigned QueueDepth = 8,
    // Commands the dispatcher of cbg_sq_fetch may still send after
    // cmd_ns_ready falls, because it samples the bit when it picks
    parameter int unsigned DispatchSlack = 4,
    parameter int unsigned RecordWidth = 64,
    parameter logic [HostIdW-2:0] RangeReadId = '1,
    parameter logic [HostIdW-2:0] RangeCheckId = RangeReadId - 1'b1
) (
    input logic clk,
    input logic rst_n,
    // Only the namespace sizes are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input ns_cfg_t ns_cfg[Cfg.NumNs],
    /* verilator lint_on UNUSEDSIGNAL */
    input logic cmd_valid,
    output logic cmd_ready,
    input cmd_t cmd,
    output logic [Cfg.NumNs-1:0] cmd_ns_ready,
    output logic cmd_split_valid,
    input logic cmd_split_ready,
    output cmd_split_t cmd_split,
    input logic [Cfg.NumNs-1:0] tag_ns_ok,
    output logic tag_alloc_valid,
    output ns_t tag_alloc_ns,
    input logic tag_alloc_ready,
    input tag_t tag_alloc_tag,
    input logic [Cfg.NumNs-1:0] buf_ns_ok,
    output logic buf_alloc_valid,
    output ns_t buf_alloc_ns,
    input logic buf_alloc_ready,
    input buf_id_t buf_alloc_id,
    output logic task_new_valid,
    input logic task_new_ready,
    output task_new_t task_new,
    output logic record_valid,
    output tag_t record_tag,
    output logic [RecordWidth-1:0] record,
    output logic range_ar_valid,
    input logic range_ar_ready,
    output haxi_ar_t range_ar,
    input logic range_r_valid,
    input haxi_r_t range_r,
    output logic idle
);

  localparam int unsigned Entries = Cfg.NumNs * QueueDepth;
  localparam int unsigned SlotWidth = $clog2(QueueDepth);
  localparam int unsigned EntryWidth = $clog2(Entries);
  localparam int unsigned NsWidth = $clog2(Cfg.NumNs);
  localparam int unsigned CountWidth = $clog2(QueueDepth + 1);
  localparam int unsigned CmdWidth = $bits(cmd_t);
  localparam int unsigned ProgressWidth = 32;
  localparam int unsigned PageBits = 12;
  localparam int unsigned XferWidth = 28;
  localparam int unsigned EntryCountWidth = 17;
  localparam int unsigned RangeIndexWidth = 9;

  typedef logic [SlotWidth-1:0] qslot_t;
  typedef logic [CountWidth-1:0] qcount_t;
  typedef logic [ProgressWidth-1:0] progress_t;
  typedef logic [RangeIndexWidth-1:0] range_index_t;

  typedef enum logic [3:0] {
    StIdle,
    StRead,
    StCheck,
    StRun,
    StRangeNext,
    StSplit
  } state_e;

  // Record of a task for the DMA engines
  typedef struct packed {
    host_addr_t                 prp1;
    host_addr_t                 prp2;
    logic [XferWidth-1:0]       xfer_offset;
    logic [12:0]                length;
    line_idx_t                  first_line;
    logic [EntryCountWidth-1:0] list_entries;
  } record_t;

  state_e                             state;
  qslot_t                             head                [Cfg.NumNs];
  qslot_t                             tail                [Cfg.NumNs];
  qcount_t                            count               [Cfg.NumNs];
  logic         [        Entries-1:0] entry_buf;
  logic         [        Entries-1:0] entry_list;
  progress_t                          parked_lbas         [Cfg.NumNs];
  progress_t                          parked_tasks        [Cfg.NumNs];

  logic                               push;
  logic                               pop;
  logic         [        NsWidth-1:0] push_ns;
  logic         [      Cfg.NumNs-1:0] eligible;
  logic                               pick_valid;
  // One-hot grant is not needed beside its index
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [      Cfg.NumNs-1:0] pick_gnt;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [        NsWidth-1:0] pick_ns;
  logic                               pick;

  logic                               ram_rd_en;
  logic         [     EntryWidth-1:0] ram_rd_addr;
  logic         [       CmdWidth-1:0] ram_rd_data;

  // Active command. The queue keeps whole commands, whose sqid and cid are
  // not needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  cmd_t                               active;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [        NsWidth-1:0] active_ns;
  logic         [               63:0] cur_lba;
  logic         [               31:0] remaining;
  logic         [               31:0] lbas_done;
  logic         [               31:0] tasks;
  status_t                            split_status;
  logic         [      XferWidth-1:0] xfer_offset;
  logic         [EntryCountWidth-1:0] list_entries;
  logic                               is_4k;
  logic                               is_range_cmd;

  // Chunk of the current task
  logic         [                3:0] chunk_lbas;
  logic         [                2:0] first_sector;
  sector_mask_t                       sectors;
  logic                               last_task;
  logic                               needs_buf;
  logic                               moves_data;
  logic                               can_task;
  logic                               grant;
  logic                               others_ready;

  // Range lists
  logic         [      Cfg.NumNs-1:0] list_checked;
  status_t                            list_status         [Cfg.NumNs];
  logic         [      Cfg.NumNs-1:0] list_waiting;
  range_index_t                       list_index          [Cfg.NumNs];
  logic         [      Cfg.NumNs-1:0] list_ready;
  logic         [      Cfg.NumNs-1:0] check_need;
  logic                               check_busy;
  logic                               check_launch;
  logic                               check_reading;
  logic         [        NsWidth-1:0] check_ns;
  logic                               check_pick_valid;
  // One-hot grant is not needed beside its index
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [      Cfg.NumNs-1:0] check_pick_gnt;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [        NsWidth-1:0] check_pick_ns;
  // Only the list fields of a command under check are read
  /* verilator lint_off UNUSEDSIGNAL */
  cmd_t                               check_cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                               check_ready;
  logic                               check_done_valid;
  ns_t                                check_done_ns;
  status_t                            check_done_status;
  logic                               fetch_valid;
  logic                               fetch_ready;
  range_index_t                       fetch_index;
  logic                               consume;
  logic         [      Cfg.NumNs-1:0] range_valid;
  logic         [      Cfg.NumNs-1:0] range_error;
  logic         [               63:0] range_slba          [Cfg.NumNs];
  logic         [               31:0] range_length        [Cfg.NumNs];
  logic                               ranges_busy;
  logic                               list_needs_check;
  logic         [               31:0] range_left;

  // Output FIFOs
  logic                               task_fifo_ready;
  task_new_t                          task_fifo_in;
  logic         [                1:0] task_fifo_count;
  logic                               split_fifo_in_valid;
  logic                               split_fifo_ready;
  cmd_split_t                         split_fifo_in;
  logic         [                1:0] split_fifo_count;

  // Queue push
  assign push_ns = NsWidth'(cmd.ns);
  assign cmd_ready = 32'(count[push_ns]) < QueueDepth;
  assign push = cmd_valid && cmd_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int ns = 0; ns < int'(Cfg.NumNs); ns++) begin
        head[ns]  <= '0;
        tail[ns]  <= '0;
        count[ns] <= '0;
      end
      entry_buf    <= '0;
      entry_list   <= '0;
      cmd_ns_ready <= '0;
    end else begin
      for (int ns = 0; ns < int'(Cfg.NumNs); ns++) begin
        qcount_t next_count;
        logic    ns_push;
        logic    ns_pop;
        ns_push = push && push_ns == NsWidth'(ns);
        ns_pop = pop && active_ns == NsWidth'(ns);
        next_count = count[ns] + qcount_t'(ns_push) - qcount_t'(ns_pop);
        if (ns_push) tail[ns] <= tail[ns] + 1'b1;
        if (ns_pop) head[ns] <= head[ns] + 1'b1;
        count[ns] <= next_count;
        cmd_ns_ready[ns] <= 32'(next_count) + DispatchSlack < QueueDepth;
      end
      if (push) begin
        entry_buf[{
          push_ns, tail[push_ns]
        }] <= cmd.kind == KindWrite || cmd.kind == KindRead || cmd.kind == KindZeroes;
        entry_list[{push_ns, tail[push_ns]}] <= list_needs_check;
      end
    end
  end

  // A deallocate whose PRPs pass the offset checks has its list checked
  always_comb begin
    logic [PageBits+1:0] list_end;
    list_end = {2'b0, cmd.prp1[PageBits-1:0]} + 14'({cmd.dsm_ranges, 4'd0}) + 14'd16;
    list_needs_check = cmd.kind == KindDealloc && cmd.deallocate && cmd.prp1[1:0] == '0 &&
        !(list_end > 14'd4096 && cmd.prp2[PageBits-1:0] != '0);
  end

  cbg_ram_1r1w #(
      .Depth    (Entries),
      .Width    (CmdWidth),
      .OutputReg(1'b0)
  ) u_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (push),
      .wr_addr({push_ns, tail[push_ns]}),
      .wr_data(cmd),
      .rd_en  (ram_rd_en || check_launch),
      .rd_addr(check_launch ? {check_pick_ns, head[check_pick_ns]} : ram_rd_addr),
      .rd_data(ram_rd_data)
  );

  // Namespace pick
  always_comb begin
    for (int ns = 0; ns < int'(Cfg.NumNs); ns++) begin
      eligible[ns] = count[ns] != '0 && tag_ns_ok[ns] &&
          (buf_ns_ok[ns] || !entry_buf[{NsWidth'(ns), head[ns]}]) && list_ready[ns];
    end
  end

  cbg_rr_arb #(
      .Requesters(Cfg.NumNs)
  ) u_pick (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (eligible),
      .hold     (1'b0),
      .accept   (pick),
      .gnt_valid(pick_valid),
      .gnt      (pick_gnt),
      .gnt_index(pick_ns)
  );

  assign pick = state == StIdle && pick_valid;
  assign ram_rd_en = pick;
  assign ram_rd_addr = {pick_ns, head[pick_ns]};

  always_comb begin
    logic [Cfg.NumNs-1:0] others;
    others = eligible;
    others[active_ns] = 1'b0;
    others_ready = others != '0;
  end

  // Current chunk
  always_comb begin
    if (is_4k) begin
      first_sector = '0;
      chunk_lbas   = 4'd1;
      sectors      = '1;
    end else begin
      first_sector = cur_lba[2:0];
      chunk_lbas   = 4'd8 - {1'b0, cur_lba[2:0]};
      if (remaining < 32'(chunk_lbas)) chunk_lbas = 4'(remaining);
      sectors = sector_mask_t'(((9'd1 << chunk_lbas) - 9'd1) << first_sector);
    end
    if (active.kind == KindFlush) begin
      chunk_lbas = 4'd1;
      sectors    = '0;
    end
    last_task = remaining == 32'(chunk_lbas);
  end

  // A partial chunk of Write Zeroes is merged like a partial write, so it
  // needs a buffer too
  assign moves_data = active.kind == KindWrite || active.kind == KindRead;
  assign needs_buf = moves_data || (active.kind == KindZeroes && sectors != '1);
  assign can_task = state == StRun && tag_ns_ok[active_ns] && (buf_ns_ok[active_ns] || !needs_buf) &&
      task_fifo_ready;
  assign grant = can_task;

  assign tag_alloc_valid = can_task;
  assign tag_alloc_ns = active.ns;
  assign buf_alloc_valid = can_task && needs_buf;
  assign buf_alloc_ns = active.ns;

  always_comb begin
    task_fifo_in = '0;
    task_fifo_in.tag = tag_alloc_tag;
    task_fifo_in.slot = active.slot;
    task_fifo_in.kind = active.kind;
    task_fifo_in.ns = active.ns;
    task_fifo_in.domain = active.domain;
    task_fifo_in.lba_fmt = active.lba_fmt;
    task_fifo_in.chunk      = (active.kind == KindFlush) ? '0 : is_4k ? chunk_t'(cur_lba) : chunk_t'(cur_lba >> 3);
    task_fifo_in.sectors = sectors;
    task_fifo_in.dedup = active.dedup;
    task_fifo_in.verify = active.verify;
    task_fifo_in.const_time = active.const_time;
    task_fifo_in.fua = active.fua;
    task_fifo_in.has_buf = needs_buf;
    task_fifo_in.buf_id = needs_buf ? buf_alloc_id : '0;
  end

  // Task record
  always_comb begin
    record_t value;
    value.prp1         = active.prp1;
    value.prp2         = active.prp2;
    value.xfer_offset  = xfer_offset;
    value.length       = is_4k ? 13'd4096 : {chunk_lbas, 9'd0};
    value.first_line   = is_4k ? '0 : {first_sector, 3'd0};
    value.list_entries = list_entries;
    record             = RecordWidth'(value);
  end

  assign record_valid = grant;
  assign record_tag   = tag_alloc_tag;

  // List checks, one at a time, of deallocates at their queue heads. The
  // command is read from the queue RAM in a cycle without a pick.
  always_comb begin
    for (int ns = 0; ns < int'(Cfg.NumNs); ns++) begin
      check_need[ns] = count[ns] != '0 && entry_list[{NsWidth'(ns), head[ns]}] && !list_checked[ns];
      list_ready[ns] = !entry_list[{NsWidth'(ns), head[ns]}] ||
          (list_checked[ns] && (!list_waiting[ns] || range_valid[ns]));
    end
  end

  cbg_rr_arb #(
      .Requesters(Cfg.NumNs)
  ) u_check_pick (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (check_need),
      .hold     (1'b0),
      .accept   (check_launch),
      .gnt_valid(check_pick_valid),
      .gnt      (check_pick_gnt),
      .gnt_index(check_pick_ns)
  );

  assign check_launch = check_pick_valid && !check_busy && !pick;
  assign check_cmd = cmd_t'(ram_rd_data);

  // Range of the active deallocate, and the fetch of its next one
  assign range_left = range_length[active_ns] - lbas_done;
  assign fetch_index = list_index[active_ns] + RangeIndexWidth'(consume);

  always_comb begin
    fetch_valid = 1'b0;
    consume = 1'b0;
    if (state == StRangeNext && list_index[active_ns] != {1'b0, active.dsm_ranges} + 1'b1) begin
      if (range_valid[active_ns] && !range_error[active_ns] && range_left == '0) consume = 1'b1;
      else if (!range_valid[active_ns] && !list_waiting[active_ns]) fetch_valid = 1'b1;
    end
    if (state == StRun && grant && last_task && is_range_cmd) consume = 1'b1;
    // Read the next range as soon as this one is used up
    if (consume && fetch_index != {1'b0, active.dsm_ranges} + 1'b1) fetch_valid = 1'b1;
  end

  cbg_prp_ranges #(
      .Cfg      (Cfg),
      .haxi_ar_t(haxi_ar_t),
      .haxi_r_t (haxi_r_t),
      .CheckId  (RangeCheckId),
      .FetchId  (RangeReadId)
  ) u_ranges (
      .clk              (clk),
      .rst_n            (rst_n),
      .check_valid      (check_reading),
      .check_ready      (check_ready),
      .check_ns         (ns_t'(check_ns)),
      .check_prp1       (check_cmd.prp1),
      .check_prp2       (check_cmd.prp2),
      .check_last       (check_cmd.dsm_ranges),
      .check_size       (ns_cfg[check_ns].size_lbas),
      .check_done_valid (check_done_valid),
      .check_done_ns    (check_done_ns),
      .check_done_status(check_done_status),
      .fetch_valid      (fetch_valid),
      .fetch_ready      (fetch_ready),
      .fetch_ns         (ns_t'(active_ns)),
      .fetch_index      (8'(fetch_index)),
      .fetch_prp1       (active.prp1),
      .fetch_prp2       (active.prp2),
      .clear_valid      (consume || pop),
      .clear_ns         (ns_t'(active_ns)),
      .range_valid      (range_valid),
      .range_error      (range_error),
      .range_slba       (range_slba),
      .range_length     (range_length),
      .range_ar_valid   (range_ar_valid),
      .range_ar_ready   (range_ar_ready),
      .range_ar         (range_ar),
      .range_r_valid    (range_r_valid),
      .range_r          (range_r),
      .busy             (ranges_busy)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_busy    <= 1'b0;
      check_reading <= 1'b0;
      check_ns      <= '0;
      list_checked  <= '0;
      list_waiting  <= '0;
      for (int ns = 0; ns < int'(Cfg.NumNs); ns++) begin
        list_status[ns] <= StsSuccess;
        list_index[ns]  <= '0;
      end
    end else begin
      check_reading <= check_launch;
      if (check_launch) begin
        check_busy <= 1'b1;
        check_ns   <= check_pick_ns;
      end
      if (check_done_valid) begin
        check_busy                  <= 1'b0;
        list_checked[check_done_ns] <= 1'b1;
        list_status[check_done_ns]  <= check_done_status;
      end
      if (fetch_valid) list_waiting[active_ns] <= 1'b1;
      else if (consume) list_waiting[active_ns] <= 1'b0;
      if (consume) list_index[active_ns] <= list_index[active_ns] + 1'b1;
      if (pop) begin
        list_checked[active_ns] <= 1'b0;
        list_waiting[active_ns] <= 1'b0;
        list_index[active_ns]   <= '0;
      end
    end
  end

  // Splitter
  assign is_range_cmd = active.kind == KindDealloc;
  // The split result waits for the command's last task to leave the task FIFO
  assign split_fifo_in_valid = state == StSplit && task_fifo_count == '0;
  assign pop = split_fifo_in_valid && split_fifo_ready;

  always_comb begin
    split_fifo_in            = '0;
    split_fifo_in.slot       = active.slot;
    split_fifo_in.task_count = tasks;
    split_fifo_in.status     = split_status;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state        <= StIdle;
      active       <= '0;
      active_ns    <= '0;
      cur_lba      <= '0;
      remaining    <= '0;
      lbas_done    <= '0;
      tasks        <= '0;
      split_status <= StsSuccess;
      xfer_offset  <= '0;
      list_entries <= '0;
      is_4k        <= 1'b0;
      for (int ns = 0; ns < int'(Cfg.NumNs); ns++) begin
        parked_lbas[ns]  <= '0;
        parked_tasks[ns] <= '0;
      end
    end else begin
      case (state)
        StIdle: begin
          if (pick) begin
            active_ns <= pick_ns;
            state     <= StRead;
          end
        end

        StRead: begin
          cmd_t loaded;
          logic [47:0] total_bytes;
          logic [47:0] span;
          loaded = cmd_t'(ram_rd_data);
          active <= loaded;
          is_4k <= loaded.lba_fmt == LbaFmt4k;
          lbas_done <= parked_lbas[active_ns];
          tasks <= parked_tasks[active_ns];
          split_status <= StsSuccess;
          total_bytes = (loaded.lba_fmt == LbaFmt4k) ? {19'd0, 17'(loaded.nlb) + 17'd1, 12'd0} :
              {22'd0, 17'(loaded.nlb) + 17'd1, 9'd0};
          span = total_bytes + 48'(loaded.prp1[PageBits-1:0]) + 48'd4095;
          list_entries <= EntryCountWidth'((span >> PageBits) - 48'd1);
          state <= StCheck;
        end

        StCheck: begin
          logic [EntryCountWidth-1:0] range_pages;
          remaining <= 32'(active.nlb) + 32'd1 - lbas_done;
          cur_lba <= active.slba + 64'(lbas_done);
          xfer_offset <= is_4k ? XferWidth'({lbas_done, 12'd0}) : XferWidth'({lbas_done, 9'd0});
          range_pages = ({8'd0, active.dsm_ranges, 4'd0} + 20'd16 +
              20'(active.prp1[PageBits-1:0]) > 20'd4096) ? 17'd1 : 17'd0;
          if (active.kind == KindFlush) begin
            remaining <= 32'd1;
            state     <= StRun;
          end else if (is_range_cmd) begin
            if (!active.deallocate) begin
              state <= StSplit;
            end else if (active.prp1[1:0] != 0 ||
                         (range_pages != 0 && active.prp2[PageBits-1:0] != 0)) begin
              split_status <= StsInvalidPrpOffset;
              state        <= StSplit;
            end else if (list_status[active_ns] != StsSuccess) begin
              // A range past the end or a failed list read: no task at all
              split_status <= list_status[active_ns];
              state        <= StSplit;
            end else begin
              state <= StRangeNext;
            end
          end else if (moves_data && (active.prp1[1:0] != 0 ||
                       (list_entries == 17'd1 && active.prp2[PageBits-1:0] != 0) ||
                       (list_entries > 17'd1 && active.prp2[2:0] != 0))) begin
            split_status <= StsInvalidPrpOffset;
            state        <= StSplit;
          end else begin
            state <= StRun;
          end
        end

        StRun: begin
          if (grant) begin
            tasks <= tasks + 1'b1;
            cur_lba <= cur_lba + 64'(chunk_lbas);
            remaining <= remaining - 32'(chunk_lbas);
            lbas_done <= lbas_done + 32'(chunk_lbas);
            xfer_offset <= xfer_offset + (is_4k ? XferWidth'(4096) : XferWidth'({chunk_lbas, 9'd0}));
            if (last_task) begin
              state <= is_range_cmd ? StRangeNext : StSplit;
              if (is_range_cmd) lbas_done <= '0;
            end
          end else if (others_ready) begin
            parked_lbas[active_ns]  <= lbas_done;
            parked_tasks[active_ns] <= tasks;
            state                   <= StIdle;
          end
        end

        StRangeNext: begin
          if (list_index[active_ns] == {1'b0, active.dsm_ranges} + 1'b1) begin
            state <= StSplit;
          end else if (!range_valid[active_ns]) begin
            // Park until the range has been read, so other namespaces go on
            parked_lbas[active_ns]  <= lbas_done;
            parked_tasks[active_ns] <= tasks;
            state                   <= StIdle;
          end else if (range_error[active_ns]) begin
            split_status <= StsDataTransferError;
            state        <= StSplit;
          end else if (consume) begin
            lbas_done <= '0;
          end else begin
            cur_lba   <= range_slba[active_ns] + 64'(lbas_done);
            remaining <= range_left;
            state     <= StRun;
          end
        end

        StSplit: begin
          if (pop) state <= StIdle;
        end

        default: state <= StIdle;
      endcase

      if (pop) begin
        parked_lbas[active_ns]  <= '0;
        parked_tasks[active_ns] <= '0;
      end
    end
  end

  // Outputs
  cbg_fifo #(
      .payload_t(task_new_t),
      .Depth    (2)
  ) u_task_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (grant),
      .in_ready (task_fifo_ready),
      .in_data  (task_fifo_in),
      .out_valid(task_new_valid),
      .out_ready(task_new_ready),
      .out_data (task_new),
      .count    (task_fifo_count)
  );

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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle <= 1'b1;
    end else begin
      logic queued;
      queued = 1'b0;
      for (int ns = 0; ns < int'(Cfg.NumNs); ns++) queued = queued | (count[ns] != '0);
      idle <= !queued && !push && state == StIdle && !check_busy && !ranges_busy &&
          task_fifo_count == '0 &&
          split_fifo_count == '0;
    end
  end

`ifndef SYNTHESIS
  // Allocation handshakes
  assert property (@(posedge clk) disable iff (!rst_n) tag_alloc_valid |-> tag_alloc_ready)
  else $error("tag requested for a namespace without tag_ns_ok");
  assert property (@(posedge clk) disable iff (!rst_n) buf_alloc_valid |-> buf_alloc_ready)
  else $error("buffer requested for a namespace without buf_ns_ok");
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid |-> cmd_ready)
  else $error("command for a namespace whose queue is full");
  assert property (@(posedge clk) disable iff (!rst_n) pick |-> count[pick_ns] != '0)
  else $error("pick of an empty queue");
  assert property (@(posedge clk) disable iff (!rst_n) state == StRun |-> remaining != '0)
  else $error("task with no blocks left");
  assert property (@(posedge clk) disable iff (!rst_n)
      range_r_valid |-> range_r.id[HostIdW-2:0] == RangeReadId
      || range_r.id[HostIdW-2:0] == RangeCheckId)
  else $error("range read data with a foreign ID");
  assert property (@(posedge clk) disable iff (!rst_n) !fetch_valid || fetch_ready)
  else $error("range fetch refused");
  assert property (@(posedge clk) disable iff (!rst_n) !check_reading || check_ready)
  else $error("list check started while one runs");
  assert property (@(posedge clk) disable iff (!rst_n)
      state == StRun && is_range_cmd |-> list_checked[active_ns]
      && list_status[active_ns] == StsSuccess)
  else $error("deallocate task before its list passed the check");
`endif

endmodule
