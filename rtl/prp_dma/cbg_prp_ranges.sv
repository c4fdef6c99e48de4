// Dataset Management range lists. The checker reads a whole list in one or two
// bursts and compares every range's end with the namespace size, four ranges
// per beat, before the splitter may create any task of the command. The
// fetcher later reads single ranges for task creation into one range slot per
// namespace. Neither engine ever waits on task creation, so a namespace's
// list reads hold up no other namespace. Ranges of a list over SGL are loaded
// into the same slots from its chunk buffer.
module cbg_prp_ranges
  import cbg_pkg::*;
#(
    parameter cbg_cfg_t Cfg = CbgCfgFull,
    parameter type haxi_ar_t = cbg_pkg::haxi_ar_t,
    parameter type haxi_r_t = cbg_pkg::haxi_r_t,
    parameter logic [HostIdW-2:0] CheckId = 7'd126,
    parameter logic [HostIdW-2:0] FetchId = 7'd127
) (
    input logic clk,
    input logic rst_n,
    input logic check_valid,
    output logic check_ready,
    input ns_t check_ns,
    input host_addr_t check_prp1,
    // A second list page always starts at its page base, and a range beat's
    // last flag is implied by its context
    /* verilator lint_off UNUSEDSIGNAL */
    input host_addr_t check_prp2,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [7:0] check_last,
    input logic [47:0] check_size,
    output logic check_done_valid,
    output ns_t check_done_ns,
    output status_t check_done_status,
    input logic fetch_valid,
    output logic fetch_ready,
    input ns_t fetch_ns,
    input logic [7:0] fetch_index,
    input host_addr_t fetch_prp1,
    /* verilator lint_off UNUSEDSIGNAL */
    input host_addr_t fetch_prp2,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic clear_valid,
    input ns_t clear_ns,
    input logic load_valid,
    input ns_t load_ns,
    input logic [63:0] load_slba,
    input logic [31:0] load_length,
    output logic [Cfg.NumNs-1:0] range_valid,
    output logic [Cfg.NumNs-1:0] range_error,
    output logic [63:0] range_slba[Cfg.NumNs],
    output logic [31:0] range_length[Cfg.NumNs],
    output logic range_ar_valid,
    input logic range_ar_ready,
    output haxi_ar_t range_ar,
    input logic range_r_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input haxi_r_t range_r,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic busy
);

  localparam int unsigned PageBits = 12;
  localparam int unsigned BeatBits = 6;
  localparam int unsigned PosWidth = 14;
  localparam int unsigned PerBeat = 4;
  localparam int unsigned Contexts = 4;
  localparam int unsigned CheckDrain = 3;

  typedef logic [PosWidth-1:0] pos_t;

  typedef enum logic [1:0] {
    FetchOne,
    FetchPair,
    FetchSplit
  } fetch_mode_e;

  typedef struct packed {
    ns_t                         ns;
    logic [HostAddrW-1:BeatBits] first;
    logic [HostAddrW-1:PageBits] next_page;
    logic [BeatBits-1:0]         lane;
    fetch_mode_e                 mode;
  } fetch_req_t;

  typedef struct packed {
    ns_t                 ns;
    logic [BeatBits-1:0] lane;
    logic                two_beats;
  } context_t;

  typedef enum logic [2:0] {
    ChkIdle,
    ChkFirst,
    ChkSecond,
    ChkData,
    ChkDrain
  } check_state_e;

  logic                                ar_turn;
  logic                                ar_pick_check;
  logic                                ar_held;
  logic                                ar_held_check;

  // ---------------------------------------------------------------------------
  // Checker
  // ---------------------------------------------------------------------------

  check_state_e                        chk_state;
  ns_t                                 chk_ns;
  logic         [HostAddrW-1:BeatBits] chk_first;
  logic         [HostAddrW-1:PageBits] chk_second;
  logic         [                 6:0] chk_beats_first;
  logic         [                 6:0] chk_beats_second;
  logic         [                 6:0] chk_beat;
  logic         [                 6:0] chk_beats_total;
  pos_t                                chk_low;
  pos_t                                chk_high;
  logic         [                 3:0] chk_skew;
  logic         [                47:0] chk_size;
  logic                                chk_error;
  logic                                chk_over;
  logic         [                 1:0] chk_drain;
  line_t                               chk_prev;
  logic                                chk_ar_valid;
  haxi_ar_t                            chk_ar;
  logic                                chk_beat_in;

  // Range pipeline: extract, add, compare
  logic         [         PerBeat-1:0] ext_valid;
  logic         [                63:0] ext_slba         [PerBeat];
  logic         [                31:0] ext_length       [PerBeat];
  logic         [         PerBeat-1:0] sum_valid;
  logic         [                64:0] sum_end          [PerBeat];

  assign check_ready = chk_state == ChkIdle;
  assign chk_beat_in = range_r_valid && range_r.id[HostIdW-2:0] == CheckId;
  assign chk_beats_total = chk_beats_first + chk_beats_second;

  always_comb begin
    chk_ar = '0;
    chk_ar.id = {1'b0, CheckId};
    chk_ar_valid = 1'b0;
    if (chk_state == ChkFirst) begin
      chk_ar_valid = 1'b1;
      chk_ar.addr  = {chk_first, 6'd0};
      chk_ar.len   = 8'(chk_beats_first - 1'b1);
    end else if (chk_state == ChkSecond) begin
      chk_ar_valid = 1'b1;
      chk_ar.addr  = {chk_second, 12'd0};
      chk_ar.len   = 8'(chk_beats_second - 1'b1);
    end
  end

  // Candidates of a beat. Range k of beat b starts at stream byte
  // 64b + 16k - skew, where the stream begins at PRP1's beat.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ext_valid <= '0;
      sum_valid <= '0;
    end else begin
      for (int k = 0; k < int'(PerBeat); k++) begin
        pos_t start_plus;
        start_plus = {1'b0, chk_beat, 6'd0} + pos_t'(16 * k + 16) - pos_t'(chk_skew);
        ext_valid[k] <= chk_beat_in && start_plus >= chk_low + pos_t'(16) &&
            start_plus <= chk_high + pos_t'(16);
      end
      sum_valid <= ext_valid;
    end
  end

  always_ff @(posedge clk) begin
    logic [2*LineW-1:0] window;
    logic [2*LineW-1:0] aligned;
    window = {range_r.data, chk_prev};
    case (chk_skew)
      4'd4: aligned = window >> (8 * 60);
      4'd8: aligned = window >> (8 * 56);
      4'd12: aligned = window >> (8 * 52);
      default: aligned = window >> (8 * 64);
    endcase
    for (int k = 0; k < int'(PerBeat); k++) begin
      ext_length[k] <= aligned[8*(16*k+4)+:32];
      ext_slba[k]   <= aligned[8*(16*k+8)+:64];
    end
    for (int k = 0; k < int'(PerBeat); k++) begin
      sum_end[k] <= {1'b0, ext_slba[k]} + 65'(ext_length[k]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_state         <= ChkIdle;
      chk_ns            <= '0;
      chk_first         <= '0;
      chk_second        <= '0;
      chk_beats_first   <= '0;
      chk_beats_second  <= '0;
      chk_beat          <= '0;
      chk_low           <= '0;
      chk_high          <= '0;
      chk_skew          <= '0;
      chk_size          <= '0;
      chk_error         <= 1'b0;
      chk_over          <= 1'b0;
      chk_drain         <= '0;
      chk_prev          <= '0;
      check_done_valid  <= 1'b0;
      check_done_ns     <= '0;
      check_done_status <= StsSuccess;
    end else begin
      check_done_valid <= 1'b0;

      // The compare runs in every state, so the last beat's ranges are counted
      // during the drain
      for (int k = 0; k < int'(PerBeat); k++) begin
        if (sum_valid[k] && sum_end[k] > 65'(chk_size)) chk_over <= 1'b1;
      end

      if (chk_beat_in) begin
        chk_prev <= range_r.data;
        chk_beat <= chk_beat + 1'b1;
        if (range_r.resp != 2'b00) chk_error <= 1'b1;
      end

      case (chk_state)
        ChkIdle: begin
          if (check_valid) begin
            logic [  PageBits:0] offset;
            logic [PageBits+1:0] list_end;
            logic [PageBits+1:0] page_end;
            offset   = {1'b0, check_prp1[PageBits-1:0]};
            list_end = {1'b0, offset} + 14'({check_last, 4'd0}) + 14'd16;
            page_end = (list_end > 14'd4096) ? 14'd4096 : list_end;
            chk_ns <= check_ns;
            chk_first <= check_prp1[HostAddrW-1:BeatBits];
            chk_second <= check_prp2[HostAddrW-1:PageBits];
            chk_beats_first <= 7'((page_end + 14'd63) >> BeatBits) - 7'(offset >> BeatBits);
            chk_beats_second <= (list_end > 14'd4096) ? 7'((list_end - 14'd4096 + 14'd63) >> BeatBits)
                : 7'd0;
            chk_beat <= '0;
            chk_low <= pos_t'(check_prp1[BeatBits-1:0]);
            chk_high <= pos_t'(check_prp1[BeatBits-1:0]) + pos_t'({check_last, 4'd0});
            chk_skew <= 4'(5'd16 - {1'b0, check_prp1[3:0]});
            chk_size <= check_size;
            chk_error <= 1'b0;
            chk_over <= 1'b0;
            chk_state <= ChkFirst;
          end
        end

        ChkFirst: begin
          if (range_ar_ready && ar_pick_check) begin
            chk_state <= (chk_beats_second != '0) ? ChkSecond : ChkData;
          end
        end

        ChkSecond: begin
          if (range_ar_ready && ar_pick_check) chk_state <= ChkData;
        end

        ChkData: begin
          if (chk_beat_in && chk_beat + 1'b1 == chk_beats_total) begin
            chk_drain <= 2'(CheckDrain);
            chk_state <= ChkDrain;
          end
        end

        ChkDrain: begin
          chk_drain <= chk_drain - 1'b1;
          if (chk_drain == 2'd1) begin
            check_done_valid <= 1'b1;
            check_done_ns <= chk_ns;
            check_done_status <= chk_error ? StsDataTransferError :
                chk_over ? StsLbaOutOfRange : StsSuccess;
            chk_state <= ChkIdle;
          end
        end

        default: chk_state <= ChkIdle;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Fetcher
  // ---------------------------------------------------------------------------

  fetch_req_t                           req_in;
  fetch_req_t                           req;
  logic                                 req_valid;
  logic                                 req_pop;
  logic       [$clog2(Cfg.NumNs+1)-1:0] req_count;
  logic                                 fetch_second;
  logic                                 fetch_take;
  logic                                 ctx_push;
  logic                                 fetch_ar_valid;
  haxi_ar_t                             fetch_ar;
  logic                                 ctx_in_ready;
  logic                                 ctx_valid;
  context_t                             ctx_in;
  context_t                             ctx;
  logic       [ $clog2(Contexts+1)-1:0] ctx_count;
  logic                                 ctx_pop;
  logic                                 fetch_beat_in;
  logic                                 have_low;
  logic                                 low_error;
  line_t                                low_beat;

  // Range i sits at byte offset(PRP1) + 16i of the list
  always_comb begin
    logic [PageBits+1:0] position;
    logic [PageBits+1:0] last_byte;
    position = {2'b0, fetch_prp1[PageBits-1:0]} + {2'b0, fetch_index, 4'd0};
    last_byte = position + 14'd15;
    req_in.ns = fetch_ns;
    req_in.lane = position[BeatBits-1:0];
    req_in.next_page = fetch_prp2[HostAddrW-1:PageBits];
    if (position[PageBits]) begin
      req_in.first = {fetch_prp2[HostAddrW-1:PageBits], position[PageBits-1:BeatBits]};
    end else begin
      req_in.first = {fetch_prp1[HostAddrW-1:PageBits], position[PageBits-1:BeatBits]};
    end
    if (last_byte[PageBits+1:BeatBits] == position[PageBits+1:BeatBits]) req_in.mode = FetchOne;
    else if (last_byte[PageBits] != position[PageBits]) req_in.mode = FetchSplit;
    else req_in.mode = FetchPair;
  end

  // One request per namespace at most, so the queue never fills
  cbg_fifo #(
      .payload_t(fetch_req_t),
      .Depth    (Cfg.NumNs)
  ) u_requests (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fetch_valid),
      .in_ready (fetch_ready),
      .in_data  (req_in),
      .out_valid(req_valid),
      .out_ready(req_pop),
      .out_data (req),
      .count    (req_count)
  );

  always_comb begin
    fetch_ar = '0;
    fetch_ar.id = {1'b0, FetchId};
    fetch_ar_valid = 1'b0;
    if (fetch_second) begin
      fetch_ar_valid = 1'b1;
      fetch_ar.addr  = {req.next_page, 12'd0};
    end else if (req_valid && ctx_in_ready) begin
      fetch_ar_valid = 1'b1;
      fetch_ar.addr  = {req.first, 6'd0};
      fetch_ar.len   = (req.mode == FetchPair) ? 8'd1 : 8'd0;
    end
  end

  // A split range sends its second read right after the first. Its context is
  // queued with the first read, whose beat may come back before the second
  // read is taken.
  assign fetch_take = fetch_ar_valid && range_ar_ready && !ar_pick_check;
  assign ctx_push = fetch_take && !fetch_second;
  assign req_pop = fetch_take && (fetch_second || req.mode != FetchSplit);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_second <= 1'b0;
    end else if (fetch_take) begin
      fetch_second <= !fetch_second && req.mode == FetchSplit;
    end
  end

  assign ctx_in.ns = req.ns;
  assign ctx_in.lane = req.lane;
  assign ctx_in.two_beats = req.mode != FetchOne;

  cbg_fifo #(
      .payload_t(context_t),
      .Depth    (Contexts)
  ) u_contexts (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ctx_push),
      .in_ready (ctx_in_ready),
      .in_data  (ctx_in),
      .out_valid(ctx_valid),
      .out_ready(ctx_pop),
      .out_data (ctx),
      .count    (ctx_count)
  );

  assign fetch_beat_in = range_r_valid && range_r.id[HostIdW-2:0] == FetchId;
  assign ctx_pop = fetch_beat_in && (!ctx.two_beats || have_low);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      have_low  <= 1'b0;
      low_error <= 1'b0;
      low_beat  <= '0;
    end else if (fetch_beat_in) begin
      have_low  <= ctx.two_beats && !have_low;
      low_error <= range_r.resp != 2'b00;
      low_beat  <= range_r.data;
    end
  end

  // Range slots
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_valid <= '0;
      range_error <= '0;
      for (int ns = 0; ns < int'(Cfg.NumNs); ns++) begin
        range_slba[ns]   <= '0;
        range_length[ns] <= '0;
      end
    end else begin
      if (clear_valid) range_valid[clear_ns] <= 1'b0;
      if (load_valid) begin
        range_valid[load_ns]  <= 1'b1;
        range_error[load_ns]  <= 1'b0;
        range_length[load_ns] <= load_length;
        range_slba[load_ns]   <= load_slba;
      end
      if (ctx_pop) begin
        logic [2*LineW-1:0] window;
        window = ctx.two_beats ? {range_r.data, low_beat} : {{LineW{1'b0}}, range_r.data};
        range_valid[ctx.ns]  <= 1'b1;
        range_error[ctx.ns]  <= range_r.resp != 2'b00 || (ctx.two_beats && low_error);
        range_length[ctx.ns] <= window[{ctx.lane, 3'd0}+32+:32];
        range_slba[ctx.ns]   <= window[{ctx.lane, 3'd0}+64+:64];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read address
  // ---------------------------------------------------------------------------

  // Alternate when both engines have a read, and keep a split pair together.
  // A read that waits for ARREADY keeps its engine, because the other engine
  // may raise its own read meanwhile.
  assign ar_pick_check = ar_held ? ar_held_check :
      chk_ar_valid && !fetch_second && (!fetch_ar_valid || ar_turn);
  assign range_ar_valid = chk_ar_valid || fetch_ar_valid;
  assign range_ar = ar_pick_check ? chk_ar : fetch_ar;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_turn       <= 1'b0;
      ar_held       <= 1'b0;
      ar_held_check <= 1'b0;
    end else begin
      if (range_ar_valid && range_ar_ready) ar_turn <= !ar_pick_check;
      ar_held       <= range_ar_valid && !range_ar_ready;
      ar_held_check <= ar_pick_check;
    end
  end

  assign busy = chk_state != ChkIdle || req_count != '0 || ctx_count != '0 || fetch_second;

`ifndef SYNTHESIS
  // Every fetched beat has its context, and requests never overflow
  assert property (@(posedge clk) disable iff (!rst_n) !fetch_beat_in || ctx_valid)
  else $error("range beat without a context");
  assert property (@(posedge clk) disable iff (!rst_n) !fetch_valid || fetch_ready)
  else $error("range request queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n) !chk_beat_in || chk_state != ChkIdle)
  else $error("list check beat while idle");
  assert property (@(posedge clk) disable iff (!rst_n) !(load_valid && ctx_pop && ctx.ns == load_ns))
  else $error("range slot loaded from host and buffer at once");
  assert property (@(posedge clk) disable iff (!rst_n)
      range_ar_valid && !range_ar_ready |=> range_ar_valid && $stable(
      range_ar
  ))
  else $error("range read dropped or changed before it was taken");
`endif

endmodule
