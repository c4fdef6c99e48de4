// One host command with its PRP layout and data

class cbg_host_cmd;
  static int unsigned next_serial;
  int unsigned serial;
  int unsigned sqid;
  int unsigned cid;
  logic [7:0] opcode = 0;
  int unsigned nsid;
  longint unsigned slba;
  int unsigned nlb;
  bit fua;
  logic [1:0] psdt = 0;
  logic [1:0] fuse = 0;
  int unsigned lba_bytes = 4096;
  content_t content[$];

  // PRP layout
  longint unsigned bytes;
  int unsigned offset;
  longint unsigned prp1;
  longint unsigned prp2;
  longint unsigned pages[$];
  longint unsigned list_pages[$];

  // Admin commands carry their dwords here
  logic [31:0] cdw10 = 0;
  logic [31:0] cdw11 = 0;
  logic [31:0] cdw12 = 0;
  bit admin;

  longint unsigned submit_cycle;
  longint unsigned complete_cycle;
  bit done;
  cbg_pkg::status_t status;
  logic [31:0] dw0 = 0;
  cbg_pkg::status_t expected[$];

  function new();
    serial = next_serial++;
  endfunction

  function bit is_write();
    return opcode == cbg_pkg::OpcWrite;
  endfunction

  function bit is_read();
    return opcode == cbg_pkg::OpcRead;
  endfunction

  function bit moves_data();
    return !admin && (opcode == cbg_pkg::OpcWrite || opcode == cbg_pkg::OpcRead);
  endfunction

  function int unsigned chunks();
    return int'((bytes + 4095) / 4096);
  endfunction

  // Host address of byte `position` of the transfer, and the bytes left in
  // its page
  function longint unsigned host_addr(longint unsigned position);
    longint unsigned linear = offset + position;
    return pages[linear/4096] + linear % 4096;
  endfunction

  function int unsigned page_room(longint unsigned position);
    return 4096 - int'((offset + position) % 4096);
  endfunction

  function cbg_pkg::sqe_t sqe();
    cbg_pkg::sqe_t entry = '0;
    entry.opcode = opcode;
    entry.fuse = fuse;
    entry.psdt = psdt;
    entry.cid = cid[15:0];
    entry.nsid = nsid;
    entry.prp1 = prp1;
    entry.prp2 = prp2;
    if (admin || opcode == cbg_pkg::OpcDsm) begin
      entry.cdw10 = cdw10;
      entry.cdw11 = cdw11;
      entry.cdw12 = cdw12;
    end else begin
      entry.cdw10 = slba[31:0];
      entry.cdw11 = slba[63:32];
      entry.cdw12 = {1'b0, fua, 14'd0, nlb[15:0]};
    end
    return entry;
  endfunction

  function string describe();
    return $sformatf(
        "cmd#%0d sq%0d cid %0d opc %02h ns %0d slba %0d nlb %0d",
        serial,
        sqid,
        cid,
        opcode,
        nsid,
        slba,
        nlb
    );
  endfunction
endclass
