// AXI4-Lite master for BAR0 and the management port

class cbg_axil_master;
  virtual cbg_axil_if vif;
  string name;
  semaphore lock;
  bit in_reset;
  int unsigned timeout = 2000;

  function new(string name, virtual cbg_axil_if vif);
    this.name = name;
    this.vif = vif;
    lock = new(1);
  endfunction

  // A thread cut off by a reset may still hold the old lock
  function void reset();
    lock = new(1);
    vif.awvalid = 0;
    vif.wvalid = 0;
    vif.bready = 0;
    vif.arvalid = 0;
    vif.rready = 0;
    vif.awaddr = '0;
    vif.wdata = '0;
    vif.wstrb = '0;
    vif.araddr = '0;
  endfunction

  // Both channels are presented in the same cycle; the access starts at the
  // next falling edge unless the caller already sits on one
  task write(logic [15:0] addr, logic [31:0] data, bit aligned = 0);
    bit address_done = 0;
    bit data_done = 0;
    int unsigned waited = 0;
    int unsigned epoch = tb_epoch;
    semaphore held = lock;
    held.get();
    if (!aligned) @(negedge vif.clk);
    vif.awvalid = 1;
    vif.awaddr  = addr;
    vif.wvalid  = 1;
    vif.wdata   = data;
    vif.wstrb   = 4'hf;
    while (!(address_done && data_done)) begin
      #1;
      if (vif.awvalid && vif.awready) address_done = 1;
      if (vif.wvalid && vif.wready) data_done = 1;
      @(negedge vif.clk);
      if (address_done) vif.awvalid = 0;
      if (data_done) vif.wvalid = 0;
      if (epoch != tb_epoch) begin
        reset();
        held.put();
        return;
      end
      if (++waited > timeout)
        $fatal(1, "%s write %h: no handshake in %0d cycles", name, addr, timeout);
    end
    vif.bready = 1;
    waited = 0;
    forever begin
      #1;
      if (vif.bvalid) begin
        if (vif.bresp != 2'b00) $error("%s write %h: response %0d", name, addr, vif.bresp);
        @(negedge vif.clk);
        break;
      end
      @(negedge vif.clk);
      if (epoch != tb_epoch) break;
      if (++waited > timeout)
        $fatal(1, "%s write %h: no response in %0d cycles", name, addr, timeout);
    end
    vif.bready = 0;
    held.put();
  endtask

  task read(logic [15:0] addr, output logic [31:0] data, input bit aligned = 0);
    int unsigned waited = 0;
    int unsigned epoch = tb_epoch;
    semaphore held = lock;
    data = 'x;
    held.get();
    if (!aligned) @(negedge vif.clk);
    vif.arvalid = 1;
    vif.araddr  = addr;
    forever begin
      #1;
      if (vif.arready) begin
        @(negedge vif.clk);
        break;
      end
      @(negedge vif.clk);
      if (epoch != tb_epoch) begin
        reset();
        held.put();
        return;
      end
      if (++waited > timeout)
        $fatal(1, "%s read %h: no handshake in %0d cycles", name, addr, timeout);
    end
    vif.arvalid = 0;
    vif.rready = 1;
    waited = 0;
    forever begin
      #1;
      if (vif.rvalid) begin
        data = vif.rdata;
        if (vif.rresp != 2'b00) $error("%s read %h: response %0d", name, addr, vif.rresp);
        @(negedge vif.clk);
        break;
      end
      @(negedge vif.clk);
      if (epoch != tb_epoch) break;
      if (++waited > timeout) $fatal(1, "%s read %h: no data in %0d cycles", name, addr, timeout);
    end
    vif.rready = 0;
    held.put();
  endtask
endclass
