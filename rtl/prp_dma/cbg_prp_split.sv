// Per-namespace command queues and chunk task creation. Commands wait in a
// small queue per namespace, and the splitter takes the head command of a
// namespace picked round robin among those with a tag and, where needed, a
// buffer. It creates one task per cycle and parks the command's progress when
// its namespace runs out of resources while another namespace could go ahead.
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
    parameter logic [HostIdW-2:0] RangeReadId = '1
) (
    input logic clk,
    input logic rst_n,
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
  localparam int unsigned ProgressWidth = 17;
  localparam int unsigned PageBits = 12;
  localparam int unsigned XferWidth = 28;
  localparam int unsigned EntryCountWidth = 17;
  localparam int unsigned BeatBits = 6;

  typedef logic [SlotWidth-1:0] qslot_t;
  typedef logic [CountWidth-1:0] qcount_t;
  typedef logic [ProgressWidth-1:0] progress_t;

  typedef enum logic [3:0] {
    StIdle,
    StRead,
    StCheck,
    StRun,
    StRangeFetch,
    StRangeWait,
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

  // Range list reads
  logic         [                8:0] range_index;
  logic         [                6:0] range_beat;
  logic         [                6:0] fetch_beat;
  logic                               fetch_hi;
  logic                               window_lo_valid;
  logic                               window_hi_valid;
  line_t                              window_lo;
  line_t                              window_hi;
  logic         [               12:0] range_rel;
  logic         [                6:0] range_target_beat;
  logic         [                5:0] range_lane;
  logic         [               63:0] range_slba;
  logic         [               31:0] range_length;
  logic         [       PageBits+1:0] beat_pos;
  logic                               range_error;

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
      end
    end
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
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data)
  );

  // Namespace pick
  always_comb begin
    for (int ns = 0; ns < int'(Cfg.NumNs); ns++) begin
      eligible[ns] = count[ns] != '0 && tag_ns_ok[ns] &&
          (buf_ns_ok[ns] || !entry_buf[{NsWidth'(ns), head[ns]}]);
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
  assign record_tag = tag_alloc_tag;

  // Range i sits at byte s + 16i of the aligned beats that start at PRP1's beat
  assign range_rel = {7'd0, active.prp1[BeatBits-1:0]} + {range_index, 4'd0};
  assign range_target_beat = range_rel[12:BeatBits];
  assign range_lane = range_rel[BeatBits-1:0];

  // Context attributes in the first dword of a range are ignored
  always_comb begin
    logic [2*LineW-1:0] window;
    window = {window_hi, window_lo};
    range_length = window[{1'b0, range_lane, 3'd0}+32+:32];
    range_slba = window[{1'b0, range_lane, 3'd0}+64+:64];
  end

  assign beat_pos = {2'b0, active.prp1[PageBits-1:BeatBits], 6'd0} + {1'b0, fetch_beat, 6'd0};

  always_comb begin
    range_ar = '0;
    range_ar.id = {1'b0, RangeReadId};
    range_ar.len = '0;
    if (beat_pos[PageBits]) begin
      range_ar.addr = {active.prp2[HostAddrW-1:PageBits], beat_pos[PageBits-1:0]};
    end else begin
      range_ar.addr = {active.prp1[HostAddrW-1:PageBits], beat_pos[PageBits-1:0]};
    end
  end

  assign range_ar_valid = state == StRangeFetch;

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
      state           <= StIdle;
      active          <= '0;
      active_ns       <= '0;
      cur_lba         <= '0;
      remaining       <= '0;
      lbas_done       <= '0;
      tasks           <= '0;
      split_status    <= StsSuccess;
      xfer_offset     <= '0;
      list_entries    <= '0;
      is_4k           <= 1'b0;
      range_index     <= '0;
      range_beat      <= '0;
      fetch_beat      <= '0;
      fetch_hi        <= 1'b0;
      window_lo_valid <= 1'b0;
      window_hi_valid <= 1'b0;
      window_lo       <= '0;
      window_hi       <= '0;
      range_error     <= 1'b0;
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
          lbas_done <= 32'(parked_lbas[active_ns]);
          tasks <= 32'(parked_tasks[active_ns]);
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
          range_index <= '0;
          range_beat <= '0;
          window_lo_valid <= 1'b0;
          window_hi_valid <= 1'b0;
          range_error <= 1'b0;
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
            end else begin
              state <= StRangeFetch;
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
            if (last_task) state <= is_range_cmd ? StRangeNext : StSplit;
          end else if (others_ready && !is_range_cmd) begin
            parked_lbas[active_ns]  <= ProgressWidth'(lbas_done);
            parked_tasks[active_ns] <= ProgressWidth'(tasks);
            state                   <= StIdle;
          end
        end

        StRangeFetch: begin
          if (range_ar_ready) state <= StRangeWait;
        end

        StRangeWait: begin
          if (range_r_valid) begin
            if (range_r.resp != 2'b00) range_error <= 1'b1;
            if (fetch_hi) begin
              window_hi       <= range_r.data;
              window_hi_valid <= 1'b1;
            end else begin
              window_lo       <= range_r.data;
              window_lo_valid <= 1'b1;
              window_hi_valid <= 1'b0;
              range_beat      <= fetch_beat;
            end
            state <= StRangeNext;
          end
        end

        StRangeNext: begin
          if (range_error) begin
            split_status <= StsDataTransferError;
            state        <= StSplit;
          end else if (range_index == {1'b0, active.dsm_ranges} + 9'd1) begin
            state <= StSplit;
          end else if (!window_lo_valid || range_target_beat != range_beat) begin
            if (window_hi_valid && range_target_beat == range_beat + 1'b1) begin
              window_lo       <= window_hi;
              window_hi_valid <= 1'b0;
              range_beat      <= range_beat + 1'b1;
            end else begin
              fetch_beat <= range_target_beat;
              fetch_hi   <= 1'b0;
              state      <= StRangeFetch;
            end
          end else if (range_lane > 6'd48 && !window_hi_valid) begin
            // The range runs into the next beat
            fetch_beat <= range_beat + 1'b1;
            fetch_hi   <= 1'b1;
            state      <= StRangeFetch;
          end else begin
            range_index <= range_index + 1'b1;
            cur_lba     <= range_slba;
            remaining   <= range_length;
            lbas_done   <= '0;
            if (range_length != 0) state <= StRun;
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
      idle <= !queued && !push && state == StIdle && task_fifo_count == '0 &&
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
      state == StRangeWait && range_r_valid |-> range_r.last)
  else $error("range read longer than one beat");
  assert property (@(posedge clk) disable iff (!rst_n)
      range_r_valid |-> range_r.id[HostIdW-2:0] == RangeReadId)
  else $error("range read data with a foreign ID");
`endif

endmodule
