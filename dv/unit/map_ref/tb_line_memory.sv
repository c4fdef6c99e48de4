// Metadata cache stand-in: a flat line memory that answers after a random delay
module tb_line_memory
  import cbg_pkg::*;
(
    input  logic    clk,
    input  logic    rst_n,
    input  logic    req_valid,
    output logic    req_ready,
    input  mc_req_t req,
    output logic    rsp_valid,
    input  logic    rsp_ready,
    output mc_rsp_t rsp
);

  typedef logic [DramAddrW-7:0] line_addr_t;

  typedef struct {
    longint  due;
    mc_rsp_t rsp;
  } pending_t;

  // Memory survives a reset, so a test can restart the unit on the same image
  line_t    mem                        [line_addr_t];
  longint   line_due                   [line_addr_t];
  pending_t pending                    [          $];
  int       latency_max = 20;
  int       latency_min = 1;
  int       stall_percent = 10;
  longint   now = 0;
  int       reads = 0;
  int       writes = 0;
  int       errors_sent = 0;

  // Failing lines: every access to a read-poisoned line fails, and writes
  // and write-backs of a write-poisoned line fail
  bit       poison_read                [line_addr_t];
  bit       poison_write               [line_addr_t];
  bit       writeback_all_fails = 1'b0;
  int       writebacks                 [line_addr_t];
  int       writebacks_all = 0;

  function automatic line_t read_line(input dram_addr_t addr);
    line_addr_t line = addr[DramAddrW-1:6];
    return mem.exists(line) ? mem[line] : '0;
  endfunction

  function automatic void write_line(input dram_addr_t addr, input line_t data);
    mem[addr[DramAddrW-1:6]] = data;
  endfunction

  function automatic bit line_fails(input dram_addr_t addr, input bit write);
    line_addr_t line = addr[DramAddrW-1:6];
    return (poison_read.exists(
        line
    ) && poison_read[line]) || (write && poison_write.exists(
        line
    ) && poison_write[line]);
  endfunction

  // Answers to one line keep their order, others may pass them. A write-back
  // of every line comes after everything accepted before it.
  function automatic void accept(input mc_req_t request);
    pending_t   entry;
    line_addr_t line = request.addr[DramAddrW-1:6];
    longint     due = now + longint'($urandom_range(latency_max, latency_min));
    if (request.op == McWriteBackAll) begin
      foreach (line_due[other]) if (due <= line_due[other]) due = line_due[other] + 1;
    end else begin
      if (line_due.exists(line) && (due <= line_due[line])) due = line_due[line] + 1;
      line_due[line] = due;
    end
    entry.due = due;
    entry.rsp = '0;
    entry.rsp.id = request.id;
    entry.rsp.op = request.op;
    case (request.op)
      McWrite: begin
        entry.rsp.error = line_fails(request.addr, 1'b1);
        if (!entry.rsp.error) mem[line] = request.wdata;
        writes++;
      end
      McWriteBack: begin
        entry.rsp.error = line_fails(request.addr, 1'b1);
        if (writebacks.exists(line)) writebacks[line]++;
        else writebacks[line] = 1;
      end
      McWriteBackAll: begin
        entry.rsp.error = writeback_all_fails;
        writebacks_all++;
      end
      default: begin
        entry.rsp.error = line_fails(request.addr, 1'b0);
        // A failed read returns garbage, so a design that uses it is seen
        if (entry.rsp.error) begin
          for (int word = 0; word < LineW / 32; word++) entry.rsp.rdata[32*word+:32] = $urandom;
        end else begin
          entry.rsp.rdata = read_line(request.addr);
        end
        reads++;
      end
    endcase
    if (entry.rsp.error) errors_sent++;
    pending.push_back(entry);
  endfunction

  function automatic int writebacks_of(input dram_addr_t addr);
    line_addr_t line = addr[DramAddrW-1:6];
    return writebacks.exists(line) ? writebacks[line] : 0;
  endfunction

  logic    sending;
  mc_rsp_t current;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending.delete();
      line_due.delete();
      sending = 1'b0;
      rsp_valid <= 1'b0;
      req_ready <= 1'b0;
    end else begin
      int pick;
      now++;
      if (rsp_valid && rsp_ready) sending = 1'b0;
      if (req_valid && req_ready) accept(req);

      // Oldest due answer first
      if (!sending) begin
        pick = -1;
        for (int index = 0; index < pending.size(); index++) begin
          if (pending[index].due <= now && (pick < 0 || pending[index].due < pending[pick].due)) begin
            pick = index;
          end
        end
        if (pick >= 0) begin
          current = pending[pick].rsp;
          pending.delete(pick);
          sending = 1'b1;
        end
      end

      rsp_valid <= sending;
      rsp <= current;
      req_ready <= $urandom_range(99) >= stall_percent;
    end
  end

endmodule
