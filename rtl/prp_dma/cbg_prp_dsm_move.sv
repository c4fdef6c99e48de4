// Dataset Management range lists over SGL. A deallocate at the head of its
// queue takes a chunk buffer of its namespace, and its whole list is moved
// into it by an SGL request that the resolver and the read engine handle like
// any DmaToBuffer. The ranges are then checked from the buffer, one list at a
// time, and task creation reads them from there one by one, so nothing here
// ever waits on host memory. The buffer goes back when the command leaves
// the splitter.
module cbg_prp_dsm_move
  import cbg_pkg::*;
  import cbg_sgl_pkg::*;
#(
    parameter cbg_cfg_t Cfg = CbgCfgFull,
    parameter type cmd_t = cbg_pkg::cmd_t,
    parameter type sgl_req_t = cbg_sgl_pkg::sgl_req_t,
    parameter type sgl_done_t = cbg_sgl_pkg::sgl_done_t,
    parameter type cb_rd_req_t = cbg_pkg::cb_rd_req_t,
    parameter type cb_rd_rsp_t = cbg_pkg::cb_rd_rsp_t,
    parameter type buf_ref_t = cbg_pkg::buf_ref_t
) (
    input logic clk,
    input logic rst_n,
    // Only the namespace sizes are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input ns_cfg_t ns_cfg[Cfg.NumNs],
    /* verilator lint_on UNUSEDSIGNAL */

    // Start, with the command read from the queue RAM
    output logic                 start_ready,
    output logic [Cfg.NumNs-1:0] start_allowed,
    input  logic                 start_valid,
    input  ns_t                  start_ns,
    // Only SGL1 and the range count are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  cmd_t                 start_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                 retry_valid,
    output ns_t                  retry_ns,

    // Buffer allocation on the splitter's port
    input  logic    [Cfg.NumNs-1:0] buf_ns_ok,
    input  logic                    alloc_busy,
    output logic                    alloc_valid,
    output ns_t                     alloc_ns,
    input  buf_id_t                 alloc_id,

    // Move through the resolver and the read engine
    output logic      req_valid,
    input  logic      req_ready,
    output sgl_req_t  req,
    input  logic      done_valid,
    output logic      done_ready,
    // The context of an answer is freed outside
    /* verilator lint_off UNUSEDSIGNAL */
    input  sgl_done_t done,
    /* verilator lint_on UNUSEDSIGNAL */

    // List results
    output logic    fail_valid,
    output ns_t     fail_ns,
    output status_t fail_status,
    output logic    checked_valid,
    output ns_t     checked_ns,
    output status_t checked_status,

    // Single ranges for task creation
    input  logic        fetch_valid,
    output logic        fetch_ready,
    input  ns_t         fetch_ns,
    input  logic [ 7:0] fetch_index,
    output logic        load_valid,
    output ns_t         load_ns,
    output logic [63:0] load_slba,
    output logic [31:0] load_length,

    // Buffer reads
    output logic       cb_rd_valid,
    input  logic       cb_rd_ready,
    output cb_rd_req_t cb_rd,
    input  logic       cb_rd_rsp_valid,
    input  cb_rd_rsp_t cb_rd_rsp,

    // Buffer return
    input  logic     release_valid,
    input  ns_t      release_ns,
    output logic     buf_ref_valid,
    input  logic     buf_ref_ready,
    output buf_ref_t buf_ref,

    output logic busy
);

  localparam int unsigned NsWidth = $clog2(Cfg.NumNs);
  localparam int unsigned PerLine = 4;
  localparam int unsigned RangeBytes = 16;
  localparam int unsigned InflightDepth = CbReadLatency + 1;
  localparam int unsigned InflightCountW = $clog2(InflightDepth + 1);
  localparam int unsigned FetchCountW = $clog2(Cfg.NumNs + 1);

  typedef logic [NsWidth-1:0] ns_index_t;

  typedef enum logic [1:0] {
    HoldEmpty,
    HoldAlloc,
    HoldSend
  } hold_state_e;

  typedef enum logic [1:0] {
    ChkIdle,
    ChkRead,
    ChkDrain
  } check_state_e;

  typedef struct packed {
    ns_t        ns;
    logic [7:0] index;
  } fetch_req_t;

  // Buffer read in flight: a check line, or one range for a namespace slot
  typedef struct packed {
    logic       check;
    line_idx_t  line;
    ns_t        ns;
    logic [1:0] lane;
  } inflight_t;

  // Namespace state
  buf_id_t                           buf_of             [Cfg.NumNs];
  logic         [               7:0] last_of            [Cfg.NumNs];
  logic         [     Cfg.NumNs-1:0] moving;
  logic         [     Cfg.NumNs-1:0] check_wait;
  logic         [     Cfg.NumNs-1:0] release_pending;

  // Start register
  hold_state_e                       hold_state;
  ns_t                               hold_ns;
  host_addr_t                        hold_prp1;
  host_addr_t                        hold_prp2;
  logic         [               7:0] hold_last;
  buf_id_t                           hold_buf;
  logic                              alloc_fire;

  // Check pass
  check_state_e                      chk_state;
  logic                              chk_pick_valid;
  // One-hot grant is not needed beside its index
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [     Cfg.NumNs-1:0] chk_pick_gnt;
  logic         [     Cfg.NumNs-1:0] release_gnt;
  /* verilator lint_on UNUSEDSIGNAL */
  ns_index_t                         chk_pick_ns;
  logic                              chk_launch;
  ns_t                               chk_ns;
  buf_id_t                           chk_buf;
  logic         [               7:0] chk_last;
  line_idx_t                         chk_line;
  logic         [              47:0] chk_size;
  logic                              chk_over;
  logic         [       PerLine-1:0] ext_valid;
  logic         [              63:0] ext_slba           [  PerLine];
  logic         [              31:0] ext_length         [  PerLine];
  logic         [       PerLine-1:0] sum_valid;
  logic         [              64:0] sum_end            [  PerLine];

  // Buffer reads
  logic                              fetch_head_valid;
  logic                              fetch_pop;
  fetch_req_t                        fetch_in;
  fetch_req_t                        fetch_head;
  logic         [   FetchCountW-1:0] fetch_count;
  logic                              rd_check_want;
  logic                              rd_pick_check;
  logic                              rd_turn;
  logic                              rd_held;
  logic                              rd_held_check;
  logic                              rd_fire;
  logic                              inflight_in_ready;
  logic                              inflight_valid;
  inflight_t                         inflight_in;
  inflight_t                         inflight_head;
  logic         [InflightCountW-1:0] inflight_count;
  logic         [InflightCountW-1:0] check_reads;
  logic                              rsp_check;
  logic                              rsp_fetch;

  // Buffer return
  logic                              release_pick_valid;
  ns_index_t                         release_pick_ns;
  logic                              release_load;

  // Start and allocation. The allocation goes in a cycle the splitter leaves
  // free. A namespace that has lost its buffer right meanwhile gives up the
  // start register and is launched again later.
  assign start_ready   = hold_state == HoldEmpty;
  assign start_allowed = ~release_pending;
  assign alloc_valid   = hold_state == HoldAlloc && !alloc_busy && buf_ns_ok[hold_ns];
  assign alloc_ns      = hold_ns;
  assign alloc_fire    = alloc_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_state  <= HoldEmpty;
      hold_ns     <= '0;
      hold_prp1   <= '0;
      hold_prp2   <= '0;
      hold_last   <= '0;
      hold_buf    <= '0;
      retry_valid <= 1'b0;
      retry_ns    <= '0;
    end else begin
      retry_valid <= 1'b0;
      case (hold_state)
        HoldEmpty: begin
          if (start_valid) begin
            hold_state <= HoldAlloc;
            hold_ns    <= start_ns;
            hold_prp1  <= start_cmd.prp1;
            hold_prp2  <= start_cmd.prp2;
            hold_last  <= start_cmd.dsm_ranges;
          end
        end

        HoldAlloc: begin
          if (alloc_fire) begin
            hold_buf   <= alloc_id;
            hold_state <= HoldSend;
          end else if (!buf_ns_ok[hold_ns]) begin
            retry_valid <= 1'b1;
            retry_ns    <= hold_ns;
            hold_state  <= HoldEmpty;
          end
        end

        HoldSend: begin
          if (req_ready) hold_state <= HoldEmpty;
        end

        default: hold_state <= HoldEmpty;
      endcase
    end
  end

  // The move is a request like the first task of an SGL command: the cursor
  // is SGL1 as the only descriptor of a last segment. The tag field carries
  // the namespace, since a move has no task tag.
  always_comb begin
    req                     = '0;
    req.tag                 = tag_t'(hold_ns);
    req.op                  = DmaListToBuffer;
    req.buf_id              = hold_buf;
    req.rec.ns              = hold_ns;
    req.rec.length          = {({1'b0, hold_last} + 9'd1), 4'd0};
    req.rec.first_line      = '0;
    req.rec.cursor          = '0;
    req.rec.cursor.desc     = {hold_prp2, hold_prp1};
    req.rec.cursor.seg_last = 1'b1;
  end

  assign req_valid  = hold_state == HoldSend;
  assign done_ready = 1'b1;

  // Moves in flight and their answers. A failed move is reported at once and
  // its list is never checked.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      moving      <= '0;
      check_wait  <= '0;
      fail_valid  <= 1'b0;
      fail_ns     <= '0;
      fail_status <= StsSuccess;
      for (int ns = 0; ns < int'(Cfg.NumNs); ns++) begin
        buf_of[ns]  <= '0;
        last_of[ns] <= '0;
      end
    end else begin
      fail_valid <= 1'b0;
      if (req_valid && req_ready) begin
        moving[hold_ns]  <= 1'b1;
        buf_of[hold_ns]  <= hold_buf;
        last_of[hold_ns] <= hold_last;
      end
      if (done_valid) begin
        moving[ns_index_t'(done.tag)] <= 1'b0;
        if (done.status == StsSuccess) begin
          check_wait[ns_index_t'(done.tag)] <= 1'b1;
        end else begin
          fail_valid  <= 1'b1;
          fail_ns     <= ns_t'(done.tag);
          fail_status <= done.status;
        end
      end
      if (chk_launch) check_wait[chk_pick_ns] <= 1'b0;
    end
  end

  // Check pass, one list at a time in round robin
  cbg_rr_arb #(
      .Requesters(Cfg.NumNs)
  ) u_check_pick (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (check_wait),
      .hold     (1'b0),
      .accept   (chk_launch),
      .gnt_valid(chk_pick_valid),
      .gnt      (chk_pick_gnt),
      .gnt_index(chk_pick_ns)
  );

  assign chk_launch = chk_pick_valid && chk_state == ChkIdle;
  assign rd_check_want = chk_state == ChkRead;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_state      <= ChkIdle;
      chk_ns         <= '0;
      chk_buf        <= '0;
      chk_last       <= '0;
      chk_line       <= '0;
      chk_size       <= '0;
      chk_over       <= 1'b0;
      checked_valid  <= 1'b0;
      checked_ns     <= '0;
      checked_status <= StsSuccess;
    end else begin
      checked_valid <= 1'b0;

      // The compare runs in every state, so the last line's ranges are
      // counted during the drain
      for (int k = 0; k < int'(PerLine); k++) begin
        if (sum_valid[k] && sum_end[k] > 65'(chk_size)) chk_over <= 1'b1;
      end

      case (chk_state)
        ChkIdle: begin
          if (chk_launch) begin
            chk_ns    <= ns_t'(chk_pick_ns);
            chk_buf   <= buf_of[chk_pick_ns];
            chk_last  <= last_of[chk_pick_ns];
            chk_line  <= '0;
            chk_size  <= ns_cfg[chk_pick_ns].size_lbas;
            chk_over  <= 1'b0;
            chk_state <= ChkRead;
          end
        end

        ChkRead: begin
          if (rd_fire && rd_pick_check) begin
            chk_line <= chk_line + 1'b1;
            if (chk_line == line_idx_t'(chk_last >> 2)) chk_state <= ChkDrain;
          end
        end

        ChkDrain: begin
          if (check_reads == '0 && !rsp_check && ext_valid == '0 && sum_valid == '0) begin
            checked_valid  <= 1'b1;
            checked_ns     <= chk_ns;
            checked_status <= chk_over ? StsLbaOutOfRange : StsSuccess;
            chk_state      <= ChkIdle;
          end
        end

        default: chk_state <= ChkIdle;
      endcase
    end
  end

  // Range pipeline: extract, add, compare. Range k of line l is range 4l + k.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ext_valid <= '0;
      sum_valid <= '0;
    end else begin
      for (int k = 0; k < int'(PerLine); k++) begin
        ext_valid[k] <= rsp_check && {inflight_head.line, 2'(k)} <= chk_last;
      end
      sum_valid <= ext_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < int'(PerLine); k++) begin
      ext_length[k] <= cb_rd_rsp.data[8*(RangeBytes*k+4)+:32];
      ext_slba[k]   <= cb_rd_rsp.data[8*(RangeBytes*k+8)+:64];
      sum_end[k]    <= {1'b0, ext_slba[k]} + 65'(ext_length[k]);
    end
  end

  // Range requests of task creation, at most one per namespace
  assign fetch_in.ns    = fetch_ns;
  assign fetch_in.index = fetch_index;

  cbg_fifo #(
      .payload_t(fetch_req_t),
      .Depth    (Cfg.NumNs)
  ) u_fetches (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fetch_valid),
      .in_ready (fetch_ready),
      .in_data  (fetch_in),
      .out_valid(fetch_head_valid),
      .out_ready(fetch_pop),
      .out_data (fetch_head),
      .count    (fetch_count)
  );

  // Buffer reads. Check lines and single ranges alternate when both wait, and
  // a read that waits for its grant keeps its source.
  assign rd_pick_check = rd_held ? rd_held_check : rd_check_want && (!fetch_head_valid || rd_turn);
  assign cb_rd_valid = (rd_check_want || fetch_head_valid) && inflight_in_ready;
  assign rd_fire = cb_rd_valid && cb_rd_ready;
  assign fetch_pop = rd_fire && !rd_pick_check;

  always_comb begin
    cb_rd = '0;
    if (rd_pick_check) begin
      cb_rd.buf_id = chk_buf;
      cb_rd.line   = chk_line;
    end else begin
      cb_rd.buf_id = buf_of[ns_index_t'(fetch_head.ns)];
      cb_rd.line   = line_idx_t'(fetch_head.index >> 2);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_turn       <= 1'b0;
      rd_held       <= 1'b0;
      rd_held_check <= 1'b0;
    end else begin
      if (rd_fire) rd_turn <= !rd_pick_check;
      rd_held       <= cb_rd_valid && !cb_rd_ready;
      rd_held_check <= rd_pick_check;
    end
  end

  always_comb begin
    inflight_in       = '0;
    inflight_in.check = rd_pick_check;
    inflight_in.line  = chk_line;
    inflight_in.ns    = fetch_head.ns;
    inflight_in.lane  = fetch_head.index[1:0];
  end

  // Responses come back in order, a fixed time after their reads
  cbg_fifo #(
      .payload_t(inflight_t),
      .Depth    (InflightDepth)
  ) u_inflight (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rd_fire),
      .in_ready (inflight_in_ready),
      .in_data  (inflight_in),
      .out_valid(inflight_valid),
      .out_ready(cb_rd_rsp_valid),
      .out_data (inflight_head),
      .count    (inflight_count)
  );

  assign rsp_check = cb_rd_rsp_valid && inflight_head.check;
  assign rsp_fetch = cb_rd_rsp_valid && !inflight_head.check;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_reads <= '0;
    end else begin
      check_reads <= check_reads + InflightCountW'(rd_fire && rd_pick_check) -
          InflightCountW'(rsp_check);
    end
  end

  // Range slot loads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_valid  <= 1'b0;
      load_ns     <= '0;
      load_slba   <= '0;
      load_length <= '0;
    end else begin
      load_valid <= rsp_fetch;
      if (rsp_fetch) begin
        load_ns     <= inflight_head.ns;
        load_length <= cb_rd_rsp.data[8*(RangeBytes*inflight_head.lane+4)+:32];
        load_slba   <= cb_rd_rsp.data[8*(RangeBytes*inflight_head.lane+8)+:64];
      end
    end
  end

  // Buffer return. A namespace starts no new move while its last buffer
  // waits here, because the buffer id is kept per namespace.
  cbg_rr_arb #(
      .Requesters(Cfg.NumNs)
  ) u_release_pick (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (release_pending),
      .hold     (1'b0),
      .accept   (release_load),
      .gnt_valid(release_pick_valid),
      .gnt      (release_gnt),
      .gnt_index(release_pick_ns)
  );

  assign release_load = release_pick_valid && (!buf_ref_valid || buf_ref_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_pending <= '0;
      buf_ref_valid   <= 1'b0;
      buf_ref         <= '0;
    end else begin
      if (buf_ref_valid && buf_ref_ready) buf_ref_valid <= 1'b0;
      if (release_load) begin
        release_pending[release_pick_ns] <= 1'b0;
        buf_ref_valid                    <= 1'b1;
        buf_ref.buf_id                   <= buf_of[release_pick_ns];
        buf_ref.op                       <= BufRelease;
      end
      if (release_valid) release_pending[ns_index_t'(release_ns)] <= 1'b1;
    end
  end

  assign busy = hold_state != HoldEmpty || moving != '0 || check_wait != '0 ||
      chk_state != ChkIdle || fetch_count != '0 || inflight_count != '0 || load_valid ||
      release_pending != '0 || buf_ref_valid || fail_valid || checked_valid;

`ifndef SYNTHESIS
  // Starts, moves and answers
  assert property (@(posedge clk) disable iff (!rst_n) start_valid |-> start_ready)
  else $error("move started while the start register is full");
  assert property (@(posedge clk) disable iff (!rst_n)
      start_valid |-> !moving[ns_index_t'(start_ns)] && !check_wait[ns_index_t'(start_ns)] &&
      !release_pending[ns_index_t'(start_ns)])
  else $error("second move of a namespace");
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> moving[ns_index_t'(done.tag)])
  else $error("range-list answer with no move in flight");
  assert property (@(posedge clk) disable iff (!rst_n) req_valid && !req_ready |=> req_valid)
  else $error("move request dropped");
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid |-> req.rec.length != '0 && req.rec.length <= 13'd4096)
  else $error("range list longer than a buffer");

  // Buffer reads
  assert property (@(posedge clk) disable iff (!rst_n) cb_rd_rsp_valid |-> inflight_valid)
  else $error("buffer read response with no read");
  assert property (@(posedge clk) disable iff (!rst_n) fetch_valid |-> fetch_ready)
  else $error("range request queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n)
      cb_rd_valid && !cb_rd_ready |=> cb_rd_valid && $stable(
      cb_rd
  ))
  else $error("buffer read changed before it was taken");
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_head_valid |-> fetch_head.index <= last_of[ns_index_t'(fetch_head.ns)])
  else $error("range read past the end of its list");

  // Buffer return
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid |-> !release_pending[ns_index_t'(release_ns)] &&
      !moving[ns_index_t'(release_ns)] && !check_wait[ns_index_t'(release_ns)])
  else $error("buffer returned while its list is still in use");
  assert property (@(posedge clk) disable iff (!rst_n)
      buf_ref_valid && !buf_ref_ready |=> buf_ref_valid && $stable(
      buf_ref
  ))
  else $error("buffer return changed before it was taken");
`endif

endmodule
