// Interrupt coalescing per MSI-X vector. Each CQE whose write response came
// back counts toward its CQ's vector, in a state entry that the vector keeps
// while it has unsignalled CQEs. The entry is the one whose vector matches,
// else the entry of the CQ itself, so CQs that share a vector share one count
// and one timer. A vector is requested once its count passes the smallest
// coalescing count of the CQs counted, or once its oldest CQE has waited the
// shortest nonzero coalescing time of them in ticks of 256 cycles.
module cbg_cq_post_irq
  import cbg_pkg::*;
#(
    parameter cbg_cfg_t Cfg = CbgCfgFull
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     written_valid,
    input  qid_t                     written_cqid,
    input  logic                     rewritten_valid,
    input  qid_t                     rewritten_cqid,
    input  logic [Cfg.NumQueues-1:0] irq_enabled,
    input  logic [      VectorW-1:0] vector         [Cfg.NumQueues],
    input  logic [              7:0] coalesce_count [Cfg.NumQueues],
    input  logic [              7:0] coalesce_time  [Cfg.NumQueues],
    output logic                     msix_valid,
    input  logic                     msix_ready,
    output logic [      VectorW-1:0] msix_vector,
    output logic                     msix_sent
);

  localparam int unsigned NumCq = Cfg.NumQueues;
  localparam int unsigned CqIndexW = $clog2(NumCq);

  // Arrays indexed by a CQ number are padded to a power of two, so that no
  // read passes their end; the padding entries are constants.
  localparam int unsigned NumIndex = 1 << CqIndexW;

  typedef logic [CqIndexW-1:0] cq_index_t;
  typedef logic [VectorW-1:0] vector_t;

  logic    [NumIndex-1:0] enabled_padded;
  vector_t                vector_padded  [NumIndex];
  logic    [         7:0] count_padded   [NumIndex];
  logic    [         7:0] time_padded    [NumIndex];

  for (genvar cq = 0; cq < NumIndex; cq++) begin : g_pad
    if (cq < NumCq) begin : g_used
      assign enabled_padded[cq] = irq_enabled[cq];
      assign vector_padded[cq]  = vector[cq];
      assign count_padded[cq]   = coalesce_count[cq];
      assign time_padded[cq]    = coalesce_time[cq];
    end else begin : g_unused
      assign enabled_padded[cq] = 1'b0;
      assign vector_padded[cq]  = '0;
      assign count_padded[cq]   = '0;
      assign time_padded[cq]    = '0;
    end
  end

  logic [7:0] prescale;
  logic       tick;
  logic       accepted;
  logic       load;

  assign tick = prescale == 8'hFF;
  assign accepted = msix_valid && msix_ready;
  assign msix_sent = accepted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) prescale <= '0;
    else prescale <= prescale + 8'd1;
  end

  // ---------------------------------------------------------------------------
  // Arrival stage
  // ---------------------------------------------------------------------------

  logic            arrive_valid;
  cq_index_t       arrive_cq;
  vector_t         arrive_vector;
  logic      [7:0] arrive_count;
  logic      [7:0] arrive_time;
  logic            flush_valid;
  cq_index_t       flush_cq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrive_valid <= 1'b0;
      arrive_cq <= '0;
      arrive_vector <= '0;
      arrive_count <= '0;
      arrive_time <= '0;
      flush_valid <= 1'b0;
      flush_cq <= '0;
    end else begin
      arrive_valid <= written_valid && enabled_padded[cq_index_t'(written_cqid)];
      arrive_cq <= cq_index_t'(written_cqid);
      arrive_vector <= vector_padded[cq_index_t'(written_cqid)];
      arrive_count <= count_padded[cq_index_t'(written_cqid)];
      arrive_time <= time_padded[cq_index_t'(written_cqid)];
      flush_valid <= rewritten_valid;
      flush_cq <= cq_index_t'(rewritten_cqid);
    end
  end

  // ---------------------------------------------------------------------------
  // Vector state entries
  // ---------------------------------------------------------------------------

  logic    taken_last;
  vector_t taken_vector;
  logic    arrive_counted;

  // The host mux's B register delays every write response by a cycle, so a
  // CQE whose response reached the pins two cycles before a take arrives here
  // one cycle after it. Drop such an arrival, because the taken request has
  // already signalled it.
  assign arrive_counted = arrive_valid && !(taken_last && arrive_vector == taken_vector);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_last   <= 1'b0;
      taken_vector <= '0;
    end else begin
      taken_last <= accepted;
      if (accepted) taken_vector <= msix_vector;
    end
  end

  logic      [NumIndex-1:0] active;
  logic      [NumIndex-1:0] matching;
  logic      [   NumCq-1:0] due;
  logic      [   NumCq-1:0] cleared;
  vector_t                  entry_vector  [NumIndex];
  logic      [         8:0] unsignalled   [NumIndex];
  logic                     any_match;
  cq_index_t                request_entry;
  logic                     grant_valid;
  logic      [   NumCq-1:0] grant;
  cq_index_t                grant_index;

  assign any_match = matching != '0;

  for (genvar entry = 0; entry < NumIndex; entry++) begin : g_entry
    if (entry < NumCq) begin : g_used
      logic [7:0] count_limit;
      logic [7:0] time_limit;
      logic [7:0] waited;
      logic       forced;
      logic       counting;
      logic       starting;

      // A CQE that arrives in the cycle its vector's request is taken joins
      // the signalled group rather than starting a new one
      assign cleared[entry] = accepted && 32'(request_entry) == entry;
      assign matching[entry] = arrive_counted && active[entry] &&
          entry_vector[entry] == arrive_vector;
      assign counting = matching[entry] ||
          (arrive_counted && !any_match && 32'(arrive_cq) == entry);
      assign starting = counting && !active[entry];
      assign due[entry] = active[entry] && (forced || unsignalled[entry] > 9'(count_limit) ||
          (time_limit != '0 && waited >= time_limit));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          active[entry] <= 1'b0;
          entry_vector[entry] <= '0;
          unsignalled[entry] <= '0;
          count_limit <= '0;
          time_limit <= '0;
          waited <= '0;
          forced <= 1'b0;
        end else if (starting) begin
          active[entry] <= 1'b1;
          entry_vector[entry] <= arrive_vector;
          unsignalled[entry] <= 9'd1;
          count_limit <= arrive_count;
          time_limit <= arrive_time;
          waited <= '0;
          forced <= 1'b0;
        end else if (cleared[entry]) begin
          active[entry] <= 1'b0;
          unsignalled[entry] <= '0;
          forced <= 1'b0;
        end else if (active[entry]) begin
          if (counting) begin
            if (unsignalled[entry] != '1) unsignalled[entry] <= unsignalled[entry] + 9'd1;
            if (arrive_count < count_limit) count_limit <= arrive_count;
            if (arrive_time != '0 && (time_limit == '0 || arrive_time < time_limit)) begin
              time_limit <= arrive_time;
            end
          end
          if (tick && waited != '1) waited <= waited + 8'd1;
          if (flush_valid && 32'(flush_cq) == entry) forced <= 1'b1;
        end
      end
    end else begin : g_unused
      assign active[entry] = 1'b0;
      assign matching[entry] = 1'b0;
      assign entry_vector[entry] = '0;
      assign unsignalled[entry] = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Vector request
  // ---------------------------------------------------------------------------

  assign load = !msix_valid && grant_valid;

  cbg_rr_arb #(
      .Requesters(NumCq)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(due),
      .hold(1'b0),
      .accept(load),
      .gnt_valid(grant_valid),
      .gnt(grant),
      .gnt_index(grant_index)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msix_valid <= 1'b0;
      msix_vector <= '0;
      request_entry <= '0;
    end else if (load) begin
      msix_valid <= 1'b1;
      msix_vector <= entry_vector[grant_index];
      request_entry <= grant_index;
    end else if (accepted) begin
      msix_valid <= 1'b0;
    end
  end

`ifndef SYNTHESIS
  // MSI-X handshake
  assert property (@(posedge clk) disable iff (!rst_n)
      msix_valid && !msix_ready |=> msix_valid && $stable(
      msix_vector
  ))
  else $error("MSI-X request dropped before ready");
  assert property (@(posedge clk) disable iff (!rst_n) msix_valid |-> active[request_entry])
  else $error("MSI-X request with nothing to signal");
  assert property (@(posedge clk) disable iff (!rst_n) msix_valid |-> msix_vector == entry_vector[request_entry])
  else $error("vector of a requested entry changed");

  // No new group from the CQEs a take covered
  assert property (@(posedge clk) disable iff (!rst_n)
      accepted |=> ##2 !(msix_valid && msix_vector == taken_vector))
  else $error("vector requested again before a new CQE could arrive");

  // One entry per vector
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(matching))
  else $error("two entries hold one vector");
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~due) == '0)
  else $error("grant without a due vector");
`endif

endmodule
