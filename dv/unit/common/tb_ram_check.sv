// Random reads and writes on one RAM wrapper against an array model
module tb_ram_check #(
    parameter bit DualPort = 1'b0,
    parameter int unsigned Depth = 32,
    parameter int unsigned Width = 16,
    parameter bit OutputReg = 1'b0,
    parameter int unsigned Operations = 3000
) (
    input  logic clk,
    input  logic rst_n,
    input  logic enable,
    input  int   seed,
    output logic done
);

  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned Latency = OutputReg ? 2 : 1;

  typedef logic [Width-1:0] word_t;

  logic                  req;
  logic                  we;
  logic  [AddrWidth-1:0] addr;
  logic                  wr_en;
  logic  [AddrWidth-1:0] wr_addr;
  logic                  rd_en;
  logic  [AddrWidth-1:0] rd_addr;
  word_t                 wr_data;
  word_t                 rd_data;

  word_t                 model       [    Depth];
  bit                    written     [    Depth];
  bit                    expect_read [Latency+1];
  bit                    expect_valid[Latency+1];
  word_t                 expect_data [Latency+1];
  bit                    hold_valid;
  word_t                 hold_data;
  int                    checked;

  if (DualPort) begin : g_1r1w
    cbg_ram_1r1w #(
        .Depth    (Depth),
        .Width    (Width),
        .OutputReg(OutputReg)
    ) u_dut (
        .clk    (clk),
        .rst_n  (rst_n),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data)
    );
  end else begin : g_sp
    cbg_ram_sp #(
        .Depth    (Depth),
        .Width    (Width),
        .OutputReg(OutputReg)
    ) u_dut (
        .clk    (clk),
        .rst_n  (rst_n),
        .req    (req),
        .we     (we),
        .addr   (addr),
        .wr_data(wr_data),
        .rd_data(rd_data)
    );
  end

  function automatic word_t random_word();
    logic [511:0] bits;
    for (int part = 0; part < 16; part++) bits[part*32+:32] = $urandom;
    return word_t'(bits);
  endfunction

  // Stimulus
  initial begin
    req = 1'b0;
    we = 1'b0;
    addr = '0;
    wr_en = 1'b0;
    wr_addr = '0;
    rd_en = 1'b0;
    rd_addr = '0;
    wr_data = '0;
    done = 1'b0;
    wait (enable);
    void'($urandom(seed));
    // Fill the array first, then mix reads and writes
    for (int index = 0; index < int'(Depth); index++) begin
      @(negedge clk);
      req = 1'b1;
      we = 1'b1;
      addr = AddrWidth'(index);
      wr_en = 1'b1;
      wr_addr = AddrWidth'(index);
      rd_en = 1'b0;
      wr_data = random_word();
    end
    for (int operation = 0; operation < int'(Operations); operation++) begin
      @(negedge clk);
      req = $urandom_range(3) != 0;
      we = $urandom_range(2) == 0;
      addr = AddrWidth'($urandom_range(Depth - 1));
      wr_en = $urandom_range(1) == 0;
      wr_addr = AddrWidth'($urandom_range(Depth - 1));
      rd_en = $urandom_range(3) != 0;
      rd_addr = AddrWidth'($urandom_range(Depth - 1));
      wr_data = random_word();
    end
    @(negedge clk);
    req   = 1'b0;
    wr_en = 1'b0;
    rd_en = 1'b0;
    repeat (Latency + 1) @(negedge clk);
    if (checked < int'(Operations) / 4) $error("ram checked only %0d reads", checked);
    done = 1'b1;
  end

  // Model and checks
  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (written[index]) written[index] = 1'b0;
      foreach (expect_valid[index]) expect_valid[index] = 1'b0;
      foreach (expect_read[index]) expect_read[index] = 1'b0;
      hold_valid = 1'b0;
      checked = 0;
    end else if (enable && !done) begin
      // Read data holds until the next read returns
      if (expect_read[Latency]) begin
        hold_valid = expect_valid[Latency];
        hold_data  = expect_data[Latency];
        if (hold_valid) checked++;
      end
      if (hold_valid && rd_data !== hold_data)
        $error("ram read %h, expected %h", rd_data, hold_data);
      for (int stage = Latency; stage > 1; stage--) begin
        expect_read[stage]  = expect_read[stage-1];
        expect_valid[stage] = expect_valid[stage-1];
        expect_data[stage]  = expect_data[stage-1];
      end
      expect_read[1]  = DualPort ? rd_en : (req && !we);
      expect_valid[1] = 1'b0;
      if (DualPort) begin
        // A read of the word written in the same cycle is undefined
        if (rd_en && written[rd_addr] && !(wr_en && wr_addr == rd_addr)) begin
          expect_valid[1] = 1'b1;
          expect_data[1]  = model[rd_addr];
        end
        if (wr_en) begin
          model[wr_addr]   = wr_data;
          written[wr_addr] = 1'b1;
        end
      end else if (req) begin
        if (we) begin
          model[addr]   = wr_data;
          written[addr] = 1'b1;
        end else if (written[addr]) begin
          expect_valid[1] = 1'b1;
          expect_data[1]  = model[addr];
        end
      end
    end
  end

endmodule
