// Per-namespace command queues and chunk task creation. Commands wait in a
// small queue per namespace, and the splitter takes the head command of a
// namespace picked round robin among those with a tag and, where needed, a
// buffer. It creates one task per cycle and parks the command's progress when
// its namespace runs out of resources while another namespace could go ahead.
// A deallocate waits at its queue head until its whole range list has been
// checked (an SGL list after it was moved into a chunk buffer), and then
// parks whenever its next range has not been read yet. An SGL task takes its
// cursor from the namespace's walk and parks while the cursor has not arrived.
module cbg_prp_split
  import cbg_pkg::*;
#(
    parameter cbg_cfg_t Cfg = CbgCfgFull,
    parameter type cmd_t = cbg_pkg::cmd_t,
    parameter type cmd_split_t = cbg_pkg::cmd_split_t,
    parameter type task_new_t = cbg_pkg::task_new_t,
    parameter type haxi_ar_t = cbg_pkg::haxi_ar_t,
    parameter type haxi_r_t = cbg_pkg::haxi_r_t,
    parameter type sgl_walk_start_t = cbg_sgl_pkg::sgl_walk_start_t,
    parameter type sgl_walk_entry_t = cbg_sgl_pkg::sgl_walk_entry_t,
    parameter type sgl_record_t = cbg_sgl_pkg::sgl_record_t,
    parameter type sgl_prefetch_t = cbg_sgl_pkg::sgl_prefetch_t,
    parameter type sgl_req_t = cbg_sgl_pkg::sgl_req_t,
    parameter type sgl_done_t = cbg_sgl_pkg::sgl_done_t,
    parameter type cb_rd_req_t = cbg_pkg::cb_rd_req_t,
    parameter type cb_rd_rsp_t = cbg_pkg::cb_rd_rsp_t,
    parameter type buf_ref_t = cbg_pkg::buf_ref_t,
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
    output logic walk_start_valid,
    output sgl_walk_start_t walk_start,
    output logic walk_entry_rd_en,
    output ns_t walk_entry_rd_ns,
    output logic walk_entry_pop,
    output ns_t walk_entry_pop_ns,
    output logic prefetch_valid,
    output sgl_prefetch_t prefetch,
    // Read only with Cfg.Sgl set
    /* verilator lint_off UNUSEDSIGNAL */
    input logic walk_start_ready,
    input logic [Cfg.NumNs-1:0] walk_entry_avail,
    input sgl_walk_entry_t walk_entry_rd_data,
    input logic prefetch_ready,
    input logic [Cfg.NumNs-1:0] prefetch_ok,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic list_req_valid,
    input logic list_req_ready,
    output sgl_req_t list_req,
    input logic list_done_valid,
    output logic list_done_ready,
    input sgl_done_t list_done,
    output logic list_cb_rd_valid,
    input logic list_cb_rd_ready,
    output cb_rd_req_t list_cb_rd,
    input logic list_cb_rsp_valid,
    input cb_rd_rsp_t list_cb_rsp,
    output logic buf_ref_valid,
    input logic buf_ref_ready,
    output buf_ref_t buf_ref,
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

  typedef logic [SlotWidth-1:0] qslot_t;
  typedef logic [CountWidth-1:0] qcount_t;
  typedef logic [ProgressWidth-1:0] progress_t;

  typedef enum logic [3:0] {
    StIdle,
    StRead,
    StCheck,
    StRun,
    StRangeNext,
    StSplit,
    StWalkEnd
  } state_e;

  state_e                             state;
  qslot_t                             head               [Cfg.NumNs];
  qslot_t                             tail               [Cfg.NumNs];
  qcount_t                            count              [Cfg.NumNs];
  logic         [        Entries-1:0] entry_buf;
  logic         [        Entries-1:0] entry_list;
  logic         [        Entries-1:0] entry_walk;
  logic         [        Entries-1:0] entry_move;
  progress_t                          parked_lbas        [Cfg.NumNs];
  progress_t                          parked_tasks       [Cfg.NumNs];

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
  logic         [     EntryWidth-1:0] queue_rd_addr;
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
  logic         [      Cfg.NumNs-1:0] list_ready;
  logic         [      Cfg.NumNs-1:0] queued;
  logic         [      Cfg.NumNs-1:0] head_list;
  logic                               check_launch;
  logic         [        NsWidth-1:0] check_pick_ns;
  logic                               active_checked;
  status_t                            active_list_status;
  logic                               ranges_done;
  logic                               active_range_valid;
  logic                               active_range_error;
  logic         [               63:0] active_range_slba;
  logic                               consume;
  logic                               lists_busy;
  logic                               list_needs_check;
  logic                               list_needs_move;
  logic         [      Cfg.NumNs-1:0] head_move;
  logic                               split_alloc;
  logic                               move_alloc_valid;
  ns_t                                move_alloc_ns;
  logic         [               31:0] range_left;

  // SGL walks
  logic                               push_walk;
  logic         [      Cfg.NumNs-1:0] head_walk;
  logic         [      Cfg.NumNs-1:0] parked_end;
  logic         [      Cfg.NumNs-1:0] cursor_ok;
  logic                               active_sgl;
  logic                               active_walk;
  logic                               cursor_ready;
  logic                               cursor_end;
  logic                               walk_launch;
  logic         [     EntryWidth-1:0] walk_launch_entry;
  logic                               entry_loaded;
  logic                               entry_pending;
  status_t                            walk_status;
  logic                               walk_busy;

  // Task output
  chunk_t                             task_chunk;
  logic                               task_ready;
  logic                               out_empty;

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
      entry_walk   <= '0;
      entry_move   <= '0;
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
        entry_walk[{push_ns, tail[push_ns]}] <= push_walk;
        entry_move[{push_ns, tail[push_ns]}] <= list_needs_move;
      end
    end
  end

  // A deallocate whose PRPs pass the offset checks has its list checked
  always_comb begin
    logic [PageBits+1:0] list_end;
    list_end = {2'b0, cmd.prp1[PageBits-1:0]} + 14'({cmd.dsm_ranges, 4'd0}) + 14'd16;
    list_needs_check = cmd.kind == KindDealloc && cmd.deallocate && cmd.prp1[1:0] == '0 &&
        !(list_end > 14'd4096 && cmd.prp2[PageBits-1:0] != '0) && !(Cfg.Sgl != 0 && cmd.sgl);
    list_needs_move = Cfg.Sgl != 0 && cmd.sgl && cmd.kind == KindDealloc && cmd.deallocate;
  end

  // An SGL read or write of more than one task walks its list
  always_comb begin
    logic [16:0] last_sector;
    last_sector = {14'd0, cmd.slba[2:0]} + 17'(cmd.nlb);
    push_walk = Cfg.Sgl != 0 && cmd.sgl && (cmd.kind == KindWrite || cmd.kind == KindRead) &&
        (cmd.lba_fmt == LbaFmt4k ? cmd.nlb != '0 : last_sector >= 17'd8);
  end

  always_comb begin
    if (check_launch) queue_rd_addr = {check_pick_ns, head[check_pick_ns]};
    else if (walk_launch) queue_rd_addr = walk_launch_entry;
    else queue_rd_addr = ram_rd_addr;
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
      .rd_en  (ram_rd_en || check_launch || walk_launch),
      .rd_addr(queue_rd_addr),
      .rd_data(ram_rd_data)
  );

  // Namespace pick
  always_comb begin
    for (int ns = 0; ns < int'(Cfg.NumNs); ns++) begin
      head_walk[ns] = entry_walk[{NsWidth'(ns), head[ns]}];
      cursor_ok[ns] = !(head_walk[ns] && parked_tasks[ns] != '0) || walk_entry_avail[ns];
      eligible[ns] = count[ns] != '0 && ((tag_ns_ok[ns] &&
          (buf_ns_ok[ns] || !entry_buf[{NsWidth'(ns), head[ns]}]) && list_ready[ns] && cursor_ok[ns]) ||
          (parked_end[ns] && walk_entry_avail[ns]));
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
      task_ready && cursor_ready;
  assign grant = can_task;

  // Range-list moves take a buffer only in cycles without a task's
  assign tag_alloc_valid = can_task;
  assign tag_alloc_ns = active.ns;
  assign split_alloc = can_task && needs_buf;
  assign buf_alloc_valid = split_alloc || move_alloc_valid;
  assign buf_alloc_ns = split_alloc ? active.ns : move_alloc_ns;

  assign record_valid = grant;
  assign record_tag = tag_alloc_tag;

  // Range lists of deallocates
  always_comb begin
    for (int ns = 0; ns < int'(Cfg.NumNs); ns++) begin
      queued[ns]    = count[ns] != '0;
      head_list[ns] = entry_list[{NsWidth'(ns), head[ns]}];
      head_move[ns] = entry_move[{NsWidth'(ns), head[ns]}];
    end
  end

  cbg_prp_split_lists #(
      .Cfg         (Cfg),
      .cmd_t       (cmd_t),
      .haxi_ar_t   (haxi_ar_t),
      .haxi_r_t    (haxi_r_t),
      .sgl_req_t   (sgl_req_t),
      .sgl_done_t  (sgl_done_t),
      .cb_rd_req_t (cb_rd_req_t),
      .cb_rd_rsp_t (cb_rd_rsp_t),
      .buf_ref_t   (buf_ref_t),
      .RangeReadId (RangeReadId),
      .RangeCheckId(RangeCheckId)
  ) u_lists (
      .clk               (clk),
      .rst_n             (rst_n),
      .ns_cfg            (ns_cfg),
      .queued            (queued),
      .head_list         (head_list),
      .head_move         (head_move),
      .list_ready        (list_ready),
      .pick              (pick),
      .check_launch      (check_launch),
      .check_pick_ns     (check_pick_ns),
      .queue_rd_data     (cmd_t'(ram_rd_data)),
      .active            (active),
      .active_ns         (active_ns),
      .range_next        (state == StRangeNext),
      .range_last_task   (state == StRun && grant && last_task && is_range_cmd),
      .pop               (pop),
      .lbas_done         (lbas_done),
      .active_checked    (active_checked),
      .active_status     (active_list_status),
      .ranges_done       (ranges_done),
      .active_range_valid(active_range_valid),
      .active_range_error(active_range_error),
      .active_range_slba (active_range_slba),
      .range_left        (range_left),
      .consume           (consume),
      .range_ar_valid    (range_ar_valid),
      .range_ar_ready    (range_ar_ready),
      .range_ar          (range_ar),
      .range_r_valid     (range_r_valid),
      .range_r           (range_r),
      .buf_ns_ok         (buf_ns_ok),
      .alloc_busy        (split_alloc),
      .alloc_id          (buf_alloc_id),
      .list_req_ready    (list_req_ready),
      .list_done_valid   (list_done_valid),
      .list_done         (list_done),
      .list_cb_rd_ready  (list_cb_rd_ready),
      .list_cb_rsp_valid (list_cb_rsp_valid),
      .list_cb_rsp       (list_cb_rsp),
      .buf_ref_ready     (buf_ref_ready),
      .move_alloc_valid  (move_alloc_valid),
      .move_alloc_ns     (move_alloc_ns),
      .list_req_valid    (list_req_valid),
      .list_req          (list_req),
      .list_done_ready   (list_done_ready),
      .list_cb_rd_valid  (list_cb_rd_valid),
      .list_cb_rd        (list_cb_rd),
      .buf_ref_valid     (buf_ref_valid),
      .buf_ref           (buf_ref),
      .busy              (lists_busy)
  );

  // Task output, records and SGL walks
  assign active_sgl = Cfg.Sgl != 0 && active.sgl && (moves_data || is_range_cmd);
  assign active_walk = head_walk[active_ns];

  assign task_chunk = (active.kind == KindFlush) ? '0 : is_4k ? chunk_t'(cur_lba) : chunk_t'(cur_lba >> 3);

  cbg_prp_split_task #(
      .Cfg             (Cfg),
      .cmd_t           (cmd_t),
      .cmd_split_t     (cmd_split_t),
      .task_new_t      (task_new_t),
      .sgl_walk_start_t(sgl_walk_start_t),
      .sgl_walk_entry_t(sgl_walk_entry_t),
      .sgl_record_t    (sgl_record_t),
      .sgl_prefetch_t  (sgl_prefetch_t),
      .RecordWidth     (RecordWidth),
      .QueueDepth      (QueueDepth)
  ) u_task (
      .clk            (clk),
      .rst_n          (rst_n),
      .active         (active),
      .grant          (grant),
      .tag            (tag_alloc_tag),
      .needs_buf      (needs_buf),
      .buf_id         (buf_alloc_id),
      .chunk          (task_chunk),
      .sectors        (sectors),
      .task_ready     (task_ready),
      .task_new_valid (task_new_valid),
      .task_new_ready (task_new_ready),
      .task_new       (task_new),
      .split_wait     (state == StSplit),
      .tasks          (tasks),
      .split_status   (split_status),
      .pop            (pop),
      .cmd_split_valid(cmd_split_valid),
      .cmd_split_ready(cmd_split_ready),
      .cmd_split      (cmd_split),
      .empty          (out_empty),
      .xfer_offset    (xfer_offset),
      .length         (is_4k ? 13'd4096 : {chunk_lbas, 9'd0}),
      .first_line     (is_4k ? '0 : {first_sector, 3'd0}),
      .list_entries   (list_entries),
      .record         (record),
      .active_sgl     (active_sgl),
      .active_walk    (active_walk),
      .queued         (queued),
      .head_walk      (head_walk),
      .head           (head),
      .count          (count),
      .entry_walk     (entry_walk),
      .queue_busy     (pick || check_launch),
      .queue_rd_data  (cmd_t'(ram_rd_data)),
      .active_ns      (active_ns),
      .run            (state == StRun),
      .walk_end       (state == StWalkEnd),
      .entry_clear    (pick),
      .start_ready    (walk_start_ready),
      .entry_avail    (walk_entry_avail),
      .entry_rd_data  (walk_entry_rd_data),
      .prefetch_ready (prefetch_ready),
      .prefetch_ok    (prefetch_ok),
      .launch         (walk_launch),
      .launch_entry   (walk_launch_entry),
      .start_valid    (walk_start_valid),
      .start          (walk_start),
      .prefetch_valid (prefetch_valid),
      .prefetch       (prefetch),
      .cursor_ready   (cursor_ready),
      .cursor_end     (cursor_end),
      .entry_pending  (entry_pending),
      .entry_loaded   (entry_loaded),
      .walk_status    (walk_status),
      .entry_rd_en    (walk_entry_rd_en),
      .entry_rd_ns    (walk_entry_rd_ns),
      .entry_pop      (walk_entry_pop),
      .entry_pop_ns   (walk_entry_pop_ns),
      .busy           (walk_busy)
  );

  // Splitter
  assign is_range_cmd = active.kind == KindDealloc;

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
      parked_end   <= '0;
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
            end else if (!active_sgl && (active.prp1[1:0] != 0 ||
                         (range_pages != 0 && active.prp2[PageBits-1:0] != 0))) begin
              split_status <= StsInvalidPrpOffset;
              state        <= StSplit;
            end else if (active_list_status != StsSuccess) begin
              // A range past the end or a failed list read: no task at all
              split_status <= active_list_status;
              state        <= StSplit;
            end else begin
              state <= StRangeNext;
            end
          end else if (moves_data && !active_sgl && (active.prp1[1:0] != 0 ||
                       (list_entries == 17'd1 && active.prp2[PageBits-1:0] != 0) ||
                       (list_entries > 17'd1 && active.prp2[2:0] != 0))) begin
            split_status <= StsInvalidPrpOffset;
            state        <= StSplit;
          end else if (parked_end[active_ns]) begin
            state <= StWalkEnd;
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
              state <= is_range_cmd ? StRangeNext : active_walk ? StWalkEnd : StSplit;
              if (is_range_cmd) lbas_done <= '0;
            end
          end else if (cursor_end) begin
            // The walk failed: the tasks created so far still run
            split_status <= walk_status;
            state        <= StSplit;
          end else if (others_ready && !entry_pending) begin
            parked_lbas[active_ns]  <= lbas_done;
            parked_tasks[active_ns] <= tasks;
            state                   <= StIdle;
          end
        end

        StRangeNext: begin
          if (ranges_done) begin
            state <= StSplit;
          end else if (!active_range_valid) begin
            // Park until the range has been read, so other namespaces go on
            parked_lbas[active_ns]  <= lbas_done;
            parked_tasks[active_ns] <= tasks;
            state                   <= StIdle;
          end else if (active_range_error) begin
            split_status <= StsDataTransferError;
            state        <= StSplit;
          end else if (consume) begin
            lbas_done <= '0;
          end else begin
            cur_lba   <= active_range_slba + 64'(lbas_done);
            remaining <= range_left;
            state     <= StRun;
          end
        end

        StSplit: begin
          if (pop) state <= StIdle;
        end

        StWalkEnd: begin
          if (entry_loaded) begin
            split_status <= walk_status;
            state        <= StSplit;
          end else if (others_ready && !entry_pending) begin
            parked_lbas[active_ns]  <= lbas_done;
            parked_tasks[active_ns] <= tasks;
            state                   <= StIdle;
            // Kept constant without SGL, so that synthesis removes the flags
            if (Cfg.Sgl != 0) parked_end[active_ns] <= 1'b1;
          end
        end

        default: state <= StIdle;
      endcase

      if (pop) begin
        parked_lbas[active_ns]  <= '0;
        parked_tasks[active_ns] <= '0;
        parked_end[active_ns]   <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle <= 1'b1;
    end else begin
      idle <= queued == '0 && !push && state == StIdle && !lists_busy && !walk_busy && out_empty;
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
      state == StRun && is_range_cmd |-> active_checked && active_list_status == StsSuccess)
  else $error("deallocate task before its list passed the check");
  assert property (@(posedge clk) disable iff (!rst_n) !(split_alloc && move_alloc_valid))
  else $error("range-list buffer taken in a cycle of a task's");
`endif

endmodule
