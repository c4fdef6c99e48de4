// Host read beat bound, checked at the host AXI pins
module cbg_top_read_bound_check
  import cbg_pkg::*;
#(
    parameter int unsigned HostReadBeats = 1024
) (
    input logic               clk,
    input logic               rst_n,
    input logic               arvalid,
    input logic               arready,
    input logic [HostIdW-1:0] arid,
    input logic [        7:0] arlen,
    input logic               rvalid,
    input logic               rready,
    input logic [HostIdW-1:0] rid,
    input logic               rlast
);
  // Figures of the Host DMA section
  localparam int unsigned Slack = 32;
  localparam int unsigned Floor = 64;
  localparam int unsigned SampleLimit = HostReadBeats - Slack;
  localparam int unsigned CountedIds = 128;
  localparam int unsigned ReadsBack = 3;
  localparam int unsigned ReadsPerId = 7;
  localparam int unsigned ErrorsShown = 8;

  // Results of the whole test, kept across resets
  longint unsigned cycle = 0;
  int unsigned timed = 0;
  int unsigned samples = 0;
  int unsigned violations = 0;
  int unsigned largest_count = 0;
  int largest_excess = 0;
  int unsigned resets = 0;
  int unsigned reused_ids = 0;

  // Pin events of the cycle
  logic any_beat;
  logic dma_address;
  logic dma_beat;
  int unsigned address_id;
  int unsigned beat_id;
  int unsigned address_beats;
  assign address_id = int'(arid);
  assign beat_id = int'(rid);
  assign any_beat = rvalid === 1'b1 && rready === 1'b1;
  assign dma_address = arvalid === 1'b1 && arready === 1'b1 && address_id < CountedIds;
  assign dma_beat = any_beat && beat_id < CountedIds;
  assign address_beats = int'(arlen) + 1;

  // Beats outstanding on IDs 0 to 127, in all and by ID, and reads by ID
  int unsigned count;
  int unsigned id_beats[CountedIds];
  int unsigned id_reads[CountedIds];
  int unsigned count_next;
  int unsigned count_with_read;
  logic read_ends;
  assign count_next = count + (dma_address ? address_beats : 0) - (dma_beat ? 1 : 0);
  assign count_with_read = count + address_beats;
  assign read_ends = dma_beat && rlast === 1'b1;

  // F, E in use and the bound
  int unsigned scaled;
  int unsigned estimate;
  int unsigned bound;
  logic sampled_once;

  // Timed read waiting for its first beat
  logic waiting;
  int unsigned waiting_id;
  longint unsigned waiting_since;
  logic beat_before;

  // Largest bound of the cycles since each of the last three counted
  // addresses, nearest first, with this cycle included
  int unsigned recent_bound[ReadsBack];
  int unsigned recent_allowed[ReadsBack];
  always_comb begin
    foreach (recent_bound[i]) begin
      recent_allowed[i] = recent_bound[i] > bound ? recent_bound[i] : bound;
    end
  end

  // Timing rule
  logic first_beat;
  logic timing;
  int unsigned sample_cycles;
  assign first_beat = waiting && dma_beat && beat_id == waiting_id;
  assign timing = dma_address && id_beats[address_id] == 0 && !waiting;
  assign sample_cycles = cycle - waiting_since > longint'(SampleLimit) ?
      SampleLimit : int'(cycle - waiting_since);

  // A read taken in the cycle its ID's previous read returns its last beat
  // is not timed, and the report counts such reads
  logic reused_id;
  assign reused_id = dma_address && id_beats[address_id] == 1 && dma_beat &&
      beat_id == address_id && !waiting;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= 0;
      foreach (id_beats[i]) id_beats[i] <= 0;
      foreach (id_reads[i]) id_reads[i] <= 0;
      scaled <= 0;
      estimate <= 0;
      bound <= Floor;
      sampled_once <= 0;
      waiting <= 0;
      waiting_id <= 0;
      waiting_since <= 0;
      beat_before <= 0;
      foreach (recent_bound[i]) recent_bound[i] <= Floor;
    end else begin
      cycle <= cycle + 1;

      // Count
      count <= count_next;
      if (dma_address) begin
        id_beats[address_id] <= id_beats[address_id] + address_beats -
            ((dma_beat && beat_id == address_id) ? 1 : 0);
      end
      if (dma_beat && !(dma_address && beat_id == address_id)) begin
        id_beats[beat_id] <= id_beats[beat_id] - 1;
      end
      // A read whose last beat is taken in the cycle of a new address on its
      // ID still counts against the new one
      if (dma_address) begin
        id_reads[address_id] <= id_reads[address_id] + 1 -
            ((read_ends && beat_id == address_id) ? 1 : 0);
        if (id_reads[address_id] >= ReadsPerId) begin
          $error("read bound: %0d reads outstanding on ID %0d at cycle %0d, above %0d",
                 id_reads[address_id] + 1, address_id, cycle, ReadsPerId);
          violations <= violations + 1;
        end
      end
      if (read_ends && !(dma_address && beat_id == address_id)) begin
        id_reads[beat_id] <= id_reads[beat_id] - 1;
      end
      if (dma_beat && id_beats[beat_id] == 0) begin
        $error("read bound: beat on ID %0d at cycle %0d with no read outstanding", beat_id, cycle);
        violations <= violations + 1;
      end

      // A sample counts when no beat was taken in the cycle before its first
      // beat. E is in use from the second cycle after that beat, and the
      // bound one cycle after E.
      beat_before <= any_beat;
      if (first_beat) begin
        if (!beat_before) begin
          scaled <= sampled_once ? scaled - scaled / 8 + sample_cycles : 8 * sample_cycles;
          sampled_once <= 1;
          samples <= samples + 1;
        end
        waiting <= 0;
      end
      estimate <= scaled / 8;
      bound <= estimate + Slack > Floor ? estimate + Slack : Floor;
      if (timing) begin
        waiting <= 1;
        waiting_id <= address_id;
        waiting_since <= cycle;
        timed <= timed + 1;
      end
      if (reused_id) reused_ids <= reused_ids + 1;

      // The count at the start of the cycle, with the new read, fits the
      // largest bound since the counted address three before it. A beat
      // taken in the same cycle is still counted.
      if (dma_address) begin
        if (count_with_read > recent_allowed[ReadsBack-1]) begin
          if (violations < ErrorsShown) begin
            $error(
                "read bound: %0d beats outstanding with the read on ID %0d at cycle %0d, above %0d, the largest bound since the third read before it (bound now %0d, E %0d)",
                count_with_read, address_id, cycle, recent_allowed[ReadsBack-1], bound, estimate);
          end
          violations <= violations + 1;
        end
        recent_bound[0] <= bound;
        for (int i = 1; i < ReadsBack; i++) recent_bound[i] <= recent_allowed[i-1];
      end else begin
        foreach (recent_bound[i]) recent_bound[i] <= recent_allowed[i];
      end
      if (count_next > HostReadBeats) begin
        if (violations < ErrorsShown) begin
          $error("read bound: %0d beats outstanding at cycle %0d, above %0d", count_next, cycle,
                 HostReadBeats);
        end
        violations <= violations + 1;
      end

      // Statistics
      if (count_next > largest_count) largest_count <= count_next;
      if (int'(count) - int'(bound) > largest_excess) largest_excess <= int'(count) - int'(bound);
    end
  end

  always @(negedge rst_n) resets <= resets + 1;

  function automatic void report();
    $display(
        "read bound: E %0d (F %0d), bound %0d beats, largest count %0d beats (%0d over the bound), %0d samples of %0d timed reads, %0d resets, %0d violations",
        estimate, scaled, bound, largest_count, largest_excess, samples, timed, resets, violations);
    if (reused_ids != 0) begin
      $display(
          "read bound: %0d reads not timed because their ID's previous read ended in the same cycle",
          reused_ids);
    end
  endfunction
endmodule
