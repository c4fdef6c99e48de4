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
  line_t    mem                [line_addr_t];
  longint   line_due           [line_addr_t];
  pending_t pending            [          $];
  int       latency_max = 20;
  int       latency_min = 1;
  int       stall_percent = 10;
  longint   now = 0;
  int       reads = 0;
  int       writes = 0;

  function automatic line_t read_line(input dram_addr_t addr);
    line_addr_t line = addr[DramAddrW-1:6];
    return mem.exists(line) ? mem[line] : '0;
  endfunction

  function automatic void write_line(input dram_addr_t addr, input line_t data);
    mem[addr[DramAddrW-1:6]] = data;
  endfunction

  // Answers to one line keep their order, others may pass them
  function automatic void accept(input mc_req_t request);
    pending_t   entry;
    line_addr_t line = request.addr[DramAddrW-1:6];
    longint     due = now + longint'($urandom_range(latency_max, latency_min));
    if (line_due.exists(line) && (due <= line_due[line])) due = line_due[line] + 1;
    line_due[line] = due;
    entry.due = due;
    entry.rsp = '0;
    entry.rsp.id = request.id;
    entry.rsp.op = request.op;
    if (request.op == McWrite) begin
      mem[line] = request.wdata;
      writes++;
    end else begin
      entry.rsp.rdata = read_line(request.addr);
      reads++;
    end
    pending.push_back(entry);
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
